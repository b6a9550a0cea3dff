Design review
=============

The plan was reviewed before design work by working concrete cases
through it: ordinary operation, limits, errors and mode changes, and the
budgets. Each finding below was shown with a failing case and the plan
was fixed. A second set of cases, found later by reading the plan against
the requirements, is listed with the prefix SR, and the cases found when
the physical structure was read against the RTL with the prefix PS. The
last column names the test or run that covers the case, or says that none
does yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - high
     - Downlink P build summed terms of different scale because G^-1
       carried one exponent per row j while the cell sums over j.
     - One exponent per output layer k (row of diag(g) G^-1 for W, column
       of G^-1 diag(d) for P). The P drain realigns an antenna's 16 layers
       to the largest layer exponent.
     - top_dl_small and top_dl_64x16 (layer powers 30 dB apart), wbuild_random
   * - DR-02
     - high
     - A downlink stream that arrives before its weights fills the FIFO,
       and a filter that keeps priority without being able to issue locks
       out the builds it waits for.
     - The filter claims the array only when the head RE can issue.
       Otherwise pending build passes get the array.
     - top_ul_dl_mix (downlink stream before its weights)
   * - DR-03
     - medium
     - At a time-block boundary the first preload must come from a bank
       that is only full.
     - A full bank turns reading when the sequencer opens it for the head
       RE's time block, which it does once no bank is reading.
     - seq_random, wstore_normal, formal proof of lm_wstore, top_linerate_slot
   * - DR-04
     - medium
     - A small job after a large one reused stale antennas and layers in a
       slot or context.
     - Antennas at or beyond M are zero in the H store and the Gram,
       positions at or beyond K are zero, input lanes beyond M or K are
       ignored and output lanes are 0.
     - top_sizes (random lanes beyond M and K), gram_random (stale slots)
   * - DR-05
     - medium
     - The normalization exponent s was lost, leaving a 2^(s/2) error in
       downlink column scaling for odd s and a 2^s error on the uplink.
     - s travels with the block. The downlink doubles the column power for
       odd s and puts 2^-floor(s/2) into the exponents.
     - top_dl_small and top_dl_64x16 (one binade apart), wbuild_random (odd and even s)
   * - DR-06
     - high
     - An aborted or timed-out job kept its banks and H slots, hanging
       every later job.
     - Every block releases its slot once, a cancelled job's blocks drain
       in order, a flush token ends its weight path, and its banks return
       to free.
     - top_abort_switch, seq_random (flush, banks and slots free), wbuild_random (cancel while waiting for a bank)
   * - DR-07
     - high
     - After a timeout or reset the late symbols of a job were credited to
       the next one, and a queued job could time out.
     - Start of job with the job number on input tuser, dropping until it,
       and a watchdog that counts only for the oldest job and pauses while
       it waits for completion-ring space.
     - top_reset_mid, top_watchdog, ingress_random, regs_jobq_basic
   * - DR-08
     - high
     - A weak layer made mu or the column power cancel to zero or a few
       ulps, giving inf or NaN gains and shared exponents.
     - Gains and column powers are measured with exact integers on the
       rounded filter rows. An uplink layer with ``A_k <= 4 |B_k|`` (gain
       turned by more than about 14 degrees) is excluded as weak, and a
       downlink column with zero measured power is excluded and reported
       dead.
     - wbuild_random (one-LSB layer under large loading), model_sr_zf_singular, model_sr_identical_layers, top_num_ul, top_num_dl
   * - DR-09
     - medium
     - An error response made undefined H data drive checks and statuses
       that the model cannot predict.
     - The block is poisoned at its first error beat and passes through
       without checks. Its record has only the DMA error flag.
     - top_faults (error beats carry random data), gram_random
   * - DR-10
     - medium
     - The ZF residual check fired on correct retried, dead-layer, failed
       and poisoned blocks.
     - The residual bound applies to clean ZF blocks only. The others are
       checked bit for bit.
     - residual check of the top-level testbench on clean ZF blocks only, model_zf_residual
   * - DR-11
     - high
     - An ingress FIFO on single-port banks collides reads and writes at
       line rate.
     - The FIFO uses one-read-one-write macros.
     - top_linerate_slot (no cycle with tvalid high and tready low)
   * - DR-12
     - medium
     - Run one phase after another, the decomposition takes about 268
       cycles per matrix and misses the downlink budget.
     - L^-1 and X^H X run as a wavefront behind the pivots, with a stated
       schedule for K = 16.
     - chol_throughput (214.75 cycles per matrix), top_precode_207 (45,996 cycles against 54,000)
   * - DR-13
     - medium
     - The Gram column buffer needed two reads per cycle and was too large
       for registers.
     - Row-order Gram with column a held in a register, one read per
       cycle from a one-read-one-write buffer.
     - gram_random (136 cycles per block), synthesis chapter, section Unit
       results (macros of lm_gram)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-1
     - high
     - A job that runs nothing (unreadable or malformed descriptor) still
       has its slot sent by the source. A start of job that names no job
       lets the next job take that slot, and every later job shifts.
     - Input tuser carries the low 8 bits of the job's ring index with the
       start of job. Ingress drops a stream whose job has ended and
       matches the others by number.
     - top_faults (descriptor read error with its stream still sent), ingress_random
   * - SR-2
     - high
     - A stream that ends early leaves the job's banks occupied, blocking
       and then damaging the next job.
     - A short stream cancels the rest of the job. Its blocks drain, its
       filling or full bank is freed by the sequencer and its reading bank
       is closed by its end marker. A timeout drops only that job's beats.
     - top_short_stream, seq_random
   * - SR-3
     - high
     - A ZF block rescued by a retry reported SINR 1/(sigma^2 g) although
       the loading leaves each output a mix of layers.
     - The SINR and the unbiasing gain are measured on the stored row of
       every block: ``W H`` and the row power are summed exactly, and the
       SINR is evaluated once in FP32 from those sums. A layer whose
       measured gain is turned by more than about 14 degrees is excluded,
       which holds its gain error below 0.25 on the measured row (see
       SR-6 for the stored row).
     - model_sr3_zf_retry_sinr, model_sr_zf_singular, model_sr_loaded_condition
   * - SR-4
     - high
     - The downlink column power g - lambda q cancels in FP32 for nearly
       dependent columns, so a valid layer is excluded or mis-scaled.
     - The power of every drained precoder column is measured exactly and
       its factor is its inverse square root, so only a column with no
       power is excluded, and it is reported dead.
     - model_sr4_dl_column_power, model_sr_rzf_dependent, model_sr_identical_layers, top_num_dl
   * - SR-5
     - medium
     - A job cut off in mid-symbol merges its output with the next job's
       first symbol.
     - Output tuser carries start of job on the first beat of every job,
       which also closes a symbol left open.
     - top_watchdog (job cut off mid-symbol, then start of job on the output), egress_random
   * - SR-6
     - medium
     - ZF uplink at M = 8 and K = 2 with layer 1 equal to layer 0 divided
       by 64 and a noise variance of 0. The record gives 1.27 dB for a
       layer whose stored weights reach -4.39 dB, and high-SINR layers
       are off by up to 12 dB. At 64x16 with a copy divided by 32 a stored
       gain error reaches 0.2503 while the measured row gives 0.2395. The
       probe measures the rows t, but the store words round ``t m_k`` a
       second time, and where a row cancels strongly against H that
       rounding moves ``W H`` about as much as the first. With a noise
       variance of at least 10^-8 of the largest diagonal the record
       stays within 1 dB.
     - Store the measured row itself. The uplink word holds ``t`` with
       shift 0, the sideband carries a 16-bit gain ``g_k = RHU(m_k, 8)``
       per layer, and the egress multiplies each layer's sum by ``g_k``
       before its rounding. The stored weights differ from ``f_k t`` by a
       scale of at most ``2^-16``, which leaves the SINR unchanged.
       Measuring the store words a second time in the probe would also
       work but doubles its steps per block.
     - model_sr_zf_store_rounding (record within 0.01 dB, stored gain
       error 0.2395 as measured), model_store, wbgain_random,
       egress_random, array_random, top_num_store (the RTL before the
       change missed by up to 12.3 dB at 8x2), top_gain
   * - SR-7
     - low
     - A ZF job whose descriptor leaves the noise variance at 0, because
       ZF does not load with it, gets +inf for every uplink layer at
       K = 1 and about 90 to 100 dB at 64x16 from the rounding residual
       alone. The interface chapter said neither that the SINR uses the
       noise variance for every algorithm nor that +inf can occur.
     - Specification clarification, made in the interface chapter under
       Block record.
     - wbuild_random (three +inf records against the model)

The measured-factor change to the weight build was reviewed against these
cases, which showed no fault beyond SR-6 and SR-7: all-zero rows and a
downlink block with every layer dead, full-scale -32768 H at 64x1 and
64x16, M = 8 with K = 1, a one-LSB layer beside a strong one, failed and
poisoned blocks, a block cancelled at the build, after it and while
waiting for its bank, full probe-start, factor-feed and hold queues,
out-of-order H slot releases between uplink and downlink blocks, the
ranges of ``x_k``, ``sh``, ``F`` and the value exponent over 3,000 random
and extreme model blocks, the bounds of the probe's 44-bit sums, the
240-cycle weight build, the H store port per 64x16 block, the precoding
of 207 blocks against 54,000 cycles and the line-rate uplink slot. On the
present RTL ``make test-wbuild_random`` measures 172.0 cycles per 64x16
block, ``make test-top_precode_207`` 45,996 cycles for the precoding and
``make test-top_linerate_slot`` 0 stall cycles on the slot.

Physical structure
------------------

The units are laid out as blocks, so every unit output leaves a flop,
no input reaches an output in the same cycle, and the array distributes
and gathers through registered stages. These registers use up margins of
0 to 6 cycles that the RTL relied on. PS-1 to PS-5 were found by
reading the planned structure against the RTL and the budgets, and PS-6
to PS-8 by the layout of the top with its units as blocks. PS-9 to PS-11
were found by reading the planned fixes against the budgets: the downlink
column test against the faint copies of the direction tests, and the
fixes for PS-7 and PS-8 against the floorplan and the load loop.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - PS-1
     - high
     - The sequencer decided each filter beat from the head of the ingress
       FIFO in the same cycle. With registered ports in both directions
       the next head is known only 4 cycles after a pop, which gives 8
       cycles per 64-antenna RE against 3.8 on the line, so the slot is
       back-pressured. A skid buffer does not help, because the pop
       depends on the head's tag.
     - Ingress sends the tag of every beat ahead into a queue of
       ``TAGQ_DEPTH`` entries in the sequencer, on credits. The sequencer
       decides from that queue and returns registered issues, and ingress
       puts the beat on the array exactly ``ISSUE_LAT`` cycles after each
       issue.
     - seq_issue, ingress_rate, top_linerate_slot, top_issue_tags,
       ``a_tagq_no_overflow`` and ``a_filt_on_time``
   * - PS-2
     - high
     - The build grant and the next filter beat met at the array with no
       margin. A registered grant adds two flops on the build path but
       one on the filter path, so the last build step and the first
       filter beat land in one cycle and one of them is lost on the
       shared operand bus. An RE and a block of weights are then wrong
       with no error.
     - The sequencer holds the filter off for the build steps and keeps
       the beats decided just before a grant off its first steps, both
       from ``BUILD_SKEW``, which the package derives from the two path
       latencies. The array checks for one owner at its operand input.
     - top_grant_spacing, top_grant_spacing_dl, array_tight,
       ``a_one_owner`` in the array and ``a_array_one_owner`` in the
       sequencer
   * - PS-3
     - high
     - The next block's load starts in the swap cycle and its word 0
       reached the array one cycle after the swap. With more flops on
       the swap path than on the load path, word 0 arrives while the old
       set is still active and overwrites word 0 and the staged gain of
       the block about to be used. Layer 0 then takes the next block's
       weights and gain at every visit.
     - The array returns a registered swap-done pulse
       ``ARRAY_SWAP_DONE_LAT`` (S = 4) cycles after the swap beat enters
       it, and the weight store holds word 0 of each load until it has
       counted the swaps that the load names. In the array column (AC-1)
       a load word follows its swap down the same chain, so no group
       writes a set that its beats still read. A load-bound visit takes
       37 + S = 41 cycles (PS-11), which the array budget in the
       Microarchitecture chapter accounts for.
     - array_narrow, array_order (``a_load_after_reads``), wstore_normal,
       wstore_rules, the formal proof of lm_wstore, top_grant_spacing,
       top_grant_spacing_dl, top_issue_tags, top_swap_reset,
       ``a_load_after_swap_done``, ``a_swap_whole_set`` and
       ``a_swap_whole_load``
   * - PS-4
     - high
     - Egress raised its room flag while reserved + 16 <= 32, which
       covered a loop of 10 cycles. The pipelined path adds 7 to 9, so
       with the output held off 17 to 19 results arrive for 16 free
       entries and one is dropped. A lost end marker hangs the job.
     - Credits. The sequencer spends one on every beat that makes an
       egress entry and gets one back with a registered pulse for every
       entry that leaves the FIFO, which holds ``EGRESS_CREDITS``
       entries.
     - seq_credit, egress_random, egress_macros, top_backpressure_ul,
       top_backpressure_dl, ``a_never_full``
   * - PS-5
     - high
     - A drain was issued a fixed 5 cycles after the last build step. With
       the build operands staged per group and the drain request not, a
       downlink drain word, which takes two columns of every row, reads a
       deep group before its last step has landed. Unequal group depths
       also break the fixed drain latency. Whole blocks get wrong W or P,
       which only the ZF residual check would see.
     - Drain requests and the round, load and bias controls ride the
       same per-group stages as the build steps, every group returns
       through the same depth, and the package takes the build and drain
       latencies from those depths. Each group checks that no drain
       reads it during a build. In the array column (AC-1) the request
       follows the steps out to the last group and the word returns on the
       drain chain, so the offset is ``ARRAY_DRAIN_OFFSET`` (3) and the
       latency ``ARRAY_DRAIN_LAT`` (10).
     - array_tight, top_grant_spacing, top_grant_spacing_dl,
       ``a_drain_after_build``
   * - PS-6
     - high
     - The layout of the top with its units and rows as blocks. Every row
       turns its 2,736 result and accumulator pins to the middle channel,
       where the group selects of the gather stand, so at rows 5 and 13
       29,791 nets must cross the channel against 28,713 tracks. Global
       routing stopped at 2.25 million tracks of overflow even with the
       channel widened from 150 to 250 µm.
     - The group of four rows is the array's hard block, with its drain
       select inside, and one layout serves all four groups (its index is
       a port). No row's accumulators leave a group. The groups first
       stood in two columns of two and each returned one 2,560-bit drain
       word and the results of its four rows. The column of AC-1 replaced
       that array.
     - array_tight (earliest drains in both orders beside filter beats,
       ``a_drain_lane_free``), the top-level tests bit-exact. The group of
       the two-column array met both corners in ``make pnr
       PNR_UNIT=lm_array_group``, and ``make pnr PNR_UNIT=lm_array`` with
       four groups as blocks stopped in global routing in two attempts
       (4.0 million tracks of overflow at best, between the groups of a
       column). The layouts of the column are under AC-1.
   * - PS-7
     - medium
     - The watchdog activity is decoded in ``lm_top`` from unit outputs,
       with no register between the blocks, and runs about 1.8 mm from
       ``lm_ingress`` to ``lm_regs_jobq``. After the clock tree it was the
       worst path between registers of the top (a chain of 32 buffers,
       2.7 ns).
     - ``lm_regs_jobq`` registers the activity at its input and decodes
       it there, and ``lm_top`` passes the activity of ``lm_ingress``,
       ``lm_egress`` and ``lm_wbuild`` through 1, 2 and 0 register stages
       on the floorplan that puts the job control at the array's input
       end (PS-10). The interface chapter gives the timeout's exact cycles
       with these stages.
     - top_watchdog, top_watchdog_cycle and top_watchdog_late (the
       timeout cycles), regs_jobq_basic, regs_jobq_sva, top_faults,
       top_abort_switch, top_robust_shard0. The top's layouts on
       ``9d77960`` and ``6470d36`` hold this change (synthesis chapter,
       section Whole top).
   * - PS-8
     - medium
     - ``lm_wstore`` uses the load request of ``lm_seq`` in the cycle it
       arrives. The bank address add then drives 108 macros over its
       1.2 mm die, and the unit layout misses setup by 441.5 ps on that
       path.
     - ``lm_wstore`` registers the load request at its input, with the
       slot's base address and its read-ahead compare, before it forms a
       bank address. The register sits inside the wait for the swap-done
       pulse, so a load-bound block visit stays at 41 cycles (PS-11).
     - wstore_normal, wstore_rules, wstore_sva, the formal proof of
       ``lm_wstore`` (``a_hit_held``, ``a_request_idle``),
       top_narrow_blocks, top_ul_64x16, top_linerate_slot. ``make pnr
       PNR_UNIT=lm_wstore`` meets both corners with no routing violation
       (+83.8 ps of setup at the slow corner on ``cea0f98``, synthesis
       chapter, section Layout).
   * - PS-9
     - high
     - One FP32 cancellation ratio per downlink column cannot tell a held
       column from a lost one. An exact copy ``b = a/16`` under ZF,
       rescued by the first retry, reaches a ratio near 2^34 and holds
       its direction, while the same channel under RZF at 2^-15.5 with
       ``b = a/1024`` passes the first attempt with a similar ratio and
       misses the direction bound, because its built column is only a
       few accumulator LSBs per antenna.
     - Two tests, each judged where its precision acts (numerics chapter,
       section Downlink column tests). The built column is excluded when
       its largest accumulator component has fewer than 7 bits, and the
       FP32 inverse when the squared spread of its positive terms
       exceeds 2^36 times the column power. An excluded column is weak,
       with zero weights and its mask bit.
     - model_dl_faint_rzf_direction, model_dl_copy_rzf_direction,
       model_dl_ordinary_columns, top_dlcol_faint (the rescued ZF copy
       stays live, the RZF copy at 2^-15.5 is excluded),
       top_dlcol_ordinary (576 blocks, none excluded), wbuild_random,
       wbfactor_random
   * - PS-10
     - high
     - Moving the watchdog decode into ``lm_regs_jobq`` alone leaves the
       worst path of the top as it was: a flop in ``lm_ingress``, 1.9 mm
       of wire (2.7 ns through 32 buffers) and a flop in
       ``lm_regs_jobq``. The activity of ``lm_egress`` (1.6 mm) and the
       block done of ``lm_wbuild`` (1 mm) are alike, and the
       Microarchitecture chapter allowed no register in ``lm_top``.
     - ``lm_top`` holds register stages with no logic on the narrow
       bundles of about 1 mm or more whose loops allow a delay, named in
       the package and counted in the Top column of the bundle tables:
       the job events of ``lm_ingress`` (1 stage) and ``lm_egress`` (2),
       the time block full (1), the egress credit (2) and the egress view
       (1 each way, with ``lm_egress`` waiting for its view). On the
       floorplan with the job control at the array's input end the events
       of ``lm_wbuild`` and the record write response join neighbours and
       pass none. ``lm_regs_jobq`` registers the activity again at its
       input. The bundles left without a stage are listed with their reason in the
       Microarchitecture chapter.
     - top_watchdog, top_faults, top_abort_switch, top_robust_shard0,
       top_linerate_slot, regs_jobq_basic, ``make portpaths``, ``make pnr
       PNR_UNIT=lm_regs_jobq``. The top's layouts on ``9d77960`` and
       ``6470d36`` hold this change (synthesis chapter, section Whole
       top).
   * - PS-11
     - medium
     - The Microarchitecture chapter counted 36 + S = 40 cycles for a
       block visit bound by its load, and the fix of PS-8 was expected to
       make it 42. Worked through the loop (swap decided at d, beat at
       the array d + 3, pulse at the store d + 7, word 0 out d + 9, word
       31 d + 40, next swap d + 41), the visit is 41 cycles, and the
       request register sits inside the wait for the pulse.
     - The Microarchitecture chapter derives 37 + S = 41 cycles from the
       loop, gives separately a load that misses the read-ahead with no
       swap outstanding (37 cycles from its decision to the swap, one for
       the register), and counts the array budget again: 1,035 x 41 +
       414 x 33 = 56,097 of 62,700 cycles.
     - top_narrow_blocks (41 cycles for every one of its 1,328 visits
       bound by their load, the visit into the next bank included, once a
       bank closes without waiting for the next bank's first load),
       top_linerate_slot with 0 stall cycles, wstore_normal

The job table read ports showed no fault of this kind. An entry is freed
only after both the stream and the weight path of its job are done, so
every read finds its job still in the table, and the fetch walk
learns of freed entries from the retire pulse instead of scanning all 32
job states (top_pack_shapes, regs_jobq_basic).

Array column
------------

The array with four group blocks in two columns of two stopped in global
routing twice, in the gaps between the groups of a column and in the
middle channel, where the gather took 13,056 wires from the groups and
sent 5,663 to the edge. The plan replaced the distribution and the drain
of the array by a systolic column of identical group blocks with one
register per group. The change was read against the whole plan and the
budgets, which showed the order of beats, swaps, loads and drains sound
at every group, the swap-done pulse safe at the chain entry, and the
41-cycle visit and both budgets unchanged. The reading found one fault,
and a wrong sum in the plan's text.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - AC-1
     - high
     - With results and drains both running to the last group, the
       column's input end needs the build operands of ``lm_wbuild`` and
       the loads of ``lm_wstore``, and its output end sends 2,560-bit
       drain words back to ``lm_wbuild`` and about 5,400 wires into the
       output stage. Either ``lm_wbuild`` touches both ends of the column
       or a bundle of at least 1,024 bits runs its whole length, past
       every group, which is how the two-column floorplan failed.
     - Drain words run the other way. A drain request rides the forward
       chain out to the last group, 6 bits per hop, and comes back on the
       drain chain, into which every group ORs its own lanes, so every
       group's lanes leave the first group, beside ``lm_wbuild``, after
       ``ARRAY_DRAIN_LAT`` (10). Because the request follows the steps
       out, the drain offset does not grow (``ARRAY_DRAIN_OFFSET``, 3)
       and the cost moves into the drain latency and ``ARRAY_BUILD_GAP``
       (4), the cycles by which the next pass pair trails the last drain.
       Both are package constants, and every group asserts that no drain
       reads a row that a build step is still writing. Only the results
       reach the far end.
     - array_tight (every group drained at the earliest cycle in both
       modes, next pass pair at the build gap, results and drains of
       every group in the same cycle), the planted faults of the Unit
       tests section, wbuild_random (172.0 cycles per 64x16 block against
       240), top_precode_207 (45,996 cycles against 54,000), ``make
       portpaths``, top_column_stress. The first layout of the group on this
       change (``make pnr PNR_UNIT=lm_array_group``) stopped in global
       routing with 345,623 tracks of overflow, most of it vertical
       across the group where the 8,023 chain wires pass. The second, on
       a group of 864 µm by 388.8 µm, meets both corners with no routing
       violation. The first layout of the array with the four groups
       (``216aca8``) routed with no violation but missed setup at the
       slow corner by 1,018.9 ps, and a try with placement fences stopped
       in global routing. With the present hold repair the array meets
       both corners with no violation (``cea0f98``). The top routed three
       times and still misses, mostly on the reset (synthesis chapter,
       sections Array row and array and Whole top).
   * - AC-2
     - low
     - The plan counted the load-bound visit as 3 + 4 + 2 + 32 + 1, which
       is 42, while the loop gives 41.
     - The plan gives 37 + S with S = 4, as the Microarchitecture
       chapter derives it, and S is the package constant
       ``ARRAY_SWAP_DONE_LAT``.
     - top_narrow_blocks against the derived count (41 cycles for every
       one of its 1,328 visits bound by their load), top_linerate_slot
       with 0 stall cycles

Abort at ingress and reset of one cycle
---------------------------------------

The change lets an abort end a job's stream at ingress at once, with a
mask per input of aborted jobs ended before their start of job and a
discard flag per input for the rest of a cut stream. It also puts the
port reset back on the valids of the array's output stage and relaxes
two assertions that look one or ``ISSUE_LAT`` cycles back at the reset.
The plan was read against the interface chapter and the present RTL of
``lm_ingress``, ``lm_regs_jobq`` and ``lm_array``.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - AB-1
     - high
     - Uplink job 4 of 14 symbols at 3,300 subcarriers is aborted in
       symbol 1, with WDOG_LIMIT = 20,000 and a single-block uplink job 5
       behind it. Job 4 completes long before the rest of its stream,
       about 160,000 cycles of beats, has been discarded. A discarded
       beat is no progress, so job 5 times out while it waits, its own
       stream is then dropped and counted, and job 6 gets DROPPED. Before
       the change job 4 took that stream as zero REs, and its progress
       kept the watchdog quiet.
     - Ingress reports every discarded beat as progress of the job it
       waits for, and the interface chapter adds such beats to the list
       of progress.
     - ``a_late_is_progress`` in ``lm_ingress``, in every test that
       discards beats (ingress_abort, top_abort_stream). No test runs a
       long discarded stream under a watchdog limit.
   * - AB-2
     - medium
     - A full ring holds jobs 4 to 35, and uplink job 4 is aborted while
       it waits, with uplink job 5 behind it. Job 4 completes, and its
       entry is freed and refilled with job 36 at once. Its stream, one
       symbol late, then names a job whose entry holds a later job, so by
       the interface it is dropped and counted and job 5 gets DROPPED,
       which it would not without that stream. The cycle of the reuse
       follows the completion write and the descriptor read, which no
       port of ``lm_ingress`` shows and the model does not follow. The
       plan also clears no mask bit, so a bit left from job 4 would
       discard the late stream of a timed-out job 36.
     - Bound the window by the ingress walk, which ingress and the model
       both know. A start of job is an aborted job's when its entry's
       mask bit is set and it is 1 to 31 older than the job that ingress
       waits for, and the walk clears the bit when it reaches that entry
       again. The interface chapter says so in place of the queue entry.
       Done as proposed.
     - ingress_abort (late streams 31 and 32 jobs behind the walk)
   * - AB-3
     - medium
     - ABORT of uplink job 4 takes effect in the cycle of its watchdog
       timeout while it waits for its stream. ``lm_regs_jobq`` sets cancel
       and drop, as for a timeout alone, and ingress sees nothing else,
       so it ends the job as timed out, drops and counts its late stream
       and charges it to job 5. The table of requests that meet says
       that stream is discarded. A timeout one cycle after the abort does
       the same if the end marker waits for FIFO room and ingress tests
       drop first, as ``ST_SEEK`` does now.
     - The interface chapter leaves the stream of a job whose abort and
       timeout meet in one cycle to the timeout's rules, so
       ``lm_regs_jobq`` is unchanged. Ingress keeps an abort once it has
       seen it, so a drop that follows while the end marker waits for
       room changes nothing.
     - top_same_cycle (abort in the cycle of the timeout),
       ``a_abort_kept`` in ``lm_ingress``
   * - AB-4
     - medium
     - Uplink jobs 4 and 5, and five beats of ended job 3 dropped on the
       antenna input while job 4 waits. ABORT of job 4 is written near
       the cycle in which job 5's start of job arrives. If the abort
       reaches ingress first, job 4 ends without a stream and job 5 gets
       DROPPED. If the start of job comes first, job 4 ends MISSING and
       takes DROPPED, and job 5 has none. The interface chapter gives no
       cycle at which an abort takes effect at ingress, so the testbench
       cannot tell which outcome of job 5, which is compared exactly, is
       right. Before the change job 4 always ended MISSING.
     - An aborted job takes its input's record when ingress ends it, as
       a start of job would, so job 5 has no DROPPED in either order.
       The chapter says that either may end job 4, whose flags may then
       include MISSING. No latency is given, so where stray beats fall
       around the end of an aborted job, DROPPED of that job and of the
       next job of its input stay open (verification chapter, Known
       issues).
     - top_abort_stream, top_robust_events, top_drop_abort
   * - AB-5
     - low
     - Uplink jobs 4 and 6 and downlink job 5. Job 4 is aborted in the
       queue and ends without a stream. While job 5 waits, five beats of
       ended job 2 are dropped and counted on the antenna input, and
       then job 4's late start of job clears that input's record. Job 6
       completes without DROPPED, and with it if job 4's stream never
       comes, against the chapter's aim that the jobs behind an aborted
       job see the same outcome. The five counted beats flag no job.
     - A late start of job of an aborted job touches neither record, and
       the aborted job takes the record when ingress ends it (AB-4).
     - top_abort_stream (late streams with beats of ended jobs before and
       after them), ingress_abort
   * - AB-6
     - low
     - Job 4 is aborted during its descriptor read, the read returns an
       error and it completes DESC_ERR, while the source still sends its
       stream (SR-1). The chapter now discards an aborted job's late
       stream but drops and counts that of a job with an unreadable
       descriptor, and a mask per input cannot hold a job whose direction
       is unknown. Job 5 of that input gets DROPPED under one reading and
       not the other. A job that ends MISSING or by a timeout and is
       aborted later reads both ways too, and a second start of job of a
       stream cut by its abort is discarded by the chapter but not by a
       mask of jobs ended before their start of job.
     - The chapter limits the discard to a job that ingress ended because
       of its abort and whose descriptor was read and well formed, on the
       input of its direction, and every other job keeps the rules of an
       ended job. The mask bit is also set for a job whose stream the
       abort cut. Done as proposed.
     - ingress_abort (a second start of job of a cut job), top_abort_stream
       (a late start of job naming a job that the abort cut). An aborted
       job whose descriptor read fails is not in a test.
   * - AB-7
     - medium
     - ``i_rst_n`` is low for one edge, in cycle c, and a filter beat,
       build step, load word or drain request entered ``lm_array`` in
       cycle c - 1. In cycle c + 1 group 0 still drives that valid to
       group 1, because its outputs took it at the edge while its wave
       bit was still high, and group 1's ``rst_wave_r`` bit is low with
       ``i_rst_n`` high. ``a_group_in_reset`` fails. It is held off only by
       ``i_rst_n`` in the same cycle and is not one of the two assertions
       that the plan relaxes.
     - ``a_group_in_reset`` now checks that nothing taken after the last
       port reset reaches a group in its reset, because holding it off
       for one cycle still fails on two one-edge resets two cycles apart.
       ``a_group_input``, ``a_result_after_reset`` and
       ``a_drain_after_reset`` check that a group and the outputs see
       exactly what was taken since the reset.
     - array_reset, top_reset_short

These cases showed no fault beyond the rows above: an abort of a waiting
job, of a job in the middle of a two-beat uplink RE and of a job in the
queue, two aborted jobs in a row, the rest of a cut stream on the job's
own input and on the other input while a job of the other direction
waits, job numbers wrapping at 256 under the number check of AB-2, and
the end marker of an aborted job with a full FIFO. With the port reset on
the two output valids, a reset of one edge lets no result, drain word or
swap-done pulse from before it leave the array, the drain chain is clear
before the first drain request after it can reach any group, and a stale
load word or build step written during the group's reset is overwritten
by the first whole load or first step of a pass pair.
