Microarchitecture
=================

The block has two halves that meet at a two-bank weight store. The weight
path (``lm_seq`` fetch, ``lm_dma``, ``lm_gram``, ``lm_chol``,
``lm_wbuild``) turns every coherence block's channel estimate into a
filter in the bank that is being filled. The stream path (``lm_ingress``,
``lm_array``, ``lm_egress``) filters REs with the bank that is being read.
``lm_regs_jobq`` holds the jobs, and ``lm_seq`` keeps both halves busy and
in order. Types and fixed latencies are in ``rtl/lm_pkg.sv``.

Jobs and tags
-------------

A job's tag is its queue entry, and entries are taken in ring order, so
tag = ring index mod 32. Every unit that walks jobs in order (``lm_seq``
for fetches, ``lm_ingress`` for streams, ``lm_egress``) keeps its own
pointer, waits while the entry is ``JOB_EMPTY`` or ``JOB_FETCH``, skips
``JOB_SKIP`` entries (malformed or unreadable descriptors) and works on
``JOB_READY`` entries. ``lm_regs_jobq`` publishes per entry the state, the
decoded shape (``job_cfg_t``), the loading terms (``job_load_t``), the
addresses (``job_addr_t``) and two flags: ``cancel`` (aborted, timed out or
stream ended short) and ``drop`` (timed out: its remaining input beats are
dropped). An entry is freed only when its completion is written, which is
after every walker has passed it.

A job completes when its weight path is done (``lm_wbuild`` reports its
last block and every record write acknowledged) and its stream is done
(``lm_egress`` has sent the end marker that ``lm_ingress`` put behind the
job's last RE). Ingress emits exactly one end marker for every ready job,
also for a job that is cancelled before its stream arrives.

A stream that ends short, or never arrives, must not disturb the REs that
did arrive. Ingress marks that job's end marker ``short_end``, and
``lm_seq`` reports the short stream to ``lm_regs_jobq`` only when it
issues that marker, after every RE of the job has been issued with its
weights. ``lm_regs_jobq`` then cancels the job, so the rest of its weight
path drains and its banks are freed.

A cancelled job's blocks still flow through the weight path in order, so
every H slot, matrix context and bank is released exactly once. A unit
that takes in a block of a cancelled job passes it on without computing.
``lm_wbuild`` checks the cancel flag until the block commits to the
store, writes nothing for a cancelled block and releases its slot. ``lm_seq``
stops fetching for the job. If the job's last block was not fetched yet,
``lm_seq`` sends one more token with ``flush`` and ``last_in_job`` set,
with an H slot and a read of the job's first block like any other, so
every unit passes it on like a block of a cancelled job and the job's
weight path always ends with a ``last_in_job`` block. Once that block has left
``lm_wbuild``, ``lm_seq`` frees the job's filling or full bank. Its reading bank is
freed when its last RE has been issued, as always. On the stream, an
aborted job's REs still pass and come out as zeros with the aborted flag.

Weight path
-----------

=======================  ============================================
Step                     Interface
=======================  ============================================
fetch request            ``lm_seq`` to ``lm_dma``: address, beats,
                         slot; token (``blk_info_t``) to ``lm_gram``
H beats                  ``lm_dma`` to ``lm_gram``, slot and index,
                         in order, with back-pressure
matrix                   ``lm_gram`` to ``lm_chol``: 136 beats in
                         row order, FP32 complex, token on the first
inverse                  ``lm_chol`` to ``lm_wbuild``: 136 beats,
                         same format
build passes             ``lm_wbuild`` asks ``lm_seq``, then drives
                         ``lm_array`` for ``2K`` cycles
H words                  ``lm_wbuild`` reads ``lm_gram``'s H store,
                         ``HRD_LAT`` cycles
weight words             ``lm_wbuild`` to ``lm_wstore``, 32 words and
                         the sideband word per block
records                  ``lm_wbuild`` to ``lm_dma``, 128 bytes
slot release             ``lm_wbuild`` to ``lm_seq``
=======================  ============================================

A matrix or inverse beat carries one upper-triangle position ``(a, b)``,
``a <= b``, in row order, so beat ``n`` is ``tri_index(a, b)``. All 136
beats are always sent, with zeros at and beyond K.

A build pass pair is one antenna half: the low pass of ``K`` cycles then
the high pass of ``K`` cycles. ``lm_wbuild`` raises ``bld_req`` with the
length ``2K`` once its operands are ready. ``lm_seq`` answers with a
one-cycle ``bld_grant`` and treats the array as busy for the next ``2K``
cycles, in which
``lm_wbuild`` drives ``bld_valid`` every cycle. A drain request issued
more than ``ARRAY_BLD_LAT`` cycles after the last step sees the final
accumulators. Words are drained one per cycle, each returned
``ARRAY_DRAIN_LAT`` cycles after its request. A
drain can overlap filter work but not another build.

Weight build
------------

``lm_wbuild`` turns each block's G^-1 into its 32 weight words, the
sideband word and the record. The rounding, measurement and factors are
defined in the numerics chapter (Filter rows, Measurement and factors,
Store words). The work is split into stages that each hold a different
block, with small queues between them:

=============  ============================  ===============================
Stage          Modules                       Work per block
=============  ============================  ===============================
post           ``lm_wbuild_post``            G^-1 into the column stores,
                                             then the hi and lo operands
                                             into the operand store
build          ``lm_wbuild_build``           array passes of each antenna
                                             half, raw accumulators into
                                             the hold RAM, row shifts
                                             ``Z_k``
measurement    ``lm_wbuild_measure``,        rows ``t`` from the hold RAM,
               ``lm_wbuild_probe``,          uplink sums in the probe,
               ``lm_wbuild_probe_sums``      downlink powers ``Pw_k``
factors        ``lm_wbuild_factor``          ``m_k``, ``x_k``, record value
                                             and weak bit per layer
scaling        ``lm_wbuild_scale``,          store words (``t`` on the
               ``lm_wbuild_drain``           uplink, ``t m_k`` rounded on
                                             the downlink), sideband,
                                             record
exit           ``lm_wbuild_exit``            record write and completion
=============  ============================  ===============================

Build
~~~~~

The build prefetches the first operands, asks ``lm_seq`` for the array and
drives the passes as described under Weight path. It no longer waits for
the weight store bank, because the store words are written by the scaling
stage much later. Each half's 16 words are drained with antennas at or
beyond M, layers at or beyond K and layers that are not live masked to
zero, and written to the hold RAM ``ARRAY_DRAIN_LAT + 2`` cycles after
the drain request. On the way we OR the magnitudes of every layer's
components, so the row shifts ``Z_k`` are known as soon as the last word
is in. The first drain of a block waits for a free hold slot, and the
array keeps its accumulators meanwhile.

A built uplink block starts the probe as it enters the build, through a
queue of two starts. The probe then reads the block's H words while the
array passes run, and the rows find them ready. The build waits at the
start of an uplink block while that queue is full.

Hold RAM
~~~~~~~~

The hold RAM (``lm_wbuild_hold``) has two slots of 32 words, each word the
32 raw accumulators of one drain (2,560 bits). A slot is taken at the
block's first drain and freed when the scaling stage has issued its last
read of the block, so the drain of one block overlaps the measurement and
scaling of the one before. Slots are taken and freed in block order. The
single read port serves the scaling stage first and the measurement in the
other cycles, and data comes one cycle after a granted read.

Measurement
~~~~~~~~~~~

The measurement reads each built block once and rounds every word to the
rows ``t`` (``lm_wbuild_row``), 3 cycles from the read. On the uplink it
reads row ``k`` half 0, then half 1 (only when M > 32), for ``k < K``, and
the rows go to the probe through a queue of four. A read is issued only
when the queue has room for it beside the reads in flight, so the probe
sets the pace. On the downlink every word of the halves in use is read at
full rate, and the squares of ``t`` are summed per layer 4 cycles later.

The factor stage must see the blocks in order, and on the uplink its input
comes from the probe. We keep a queue of two descriptors (direction, K, H
slot, noise variance, live layers and, on the downlink, ``Pw_k`` and the
value exponent). An uplink block pushes its descriptor when its reads
start, a downlink block when its powers are summed. The head descriptor
then passes the probe's K sums on to ``lm_wbuild_factor``, or sends the K
downlink beats itself. The value exponent ``2 (Z_k + E_k - 14 -
floor(s/2))`` is held to 8 bits, and its reachable range is about -110 to
46.

Effective-channel probe
~~~~~~~~~~~~~~~~~~~~~~~

``lm_wbuild_probe`` measures every uplink filter row against the block's
own H in exact integers. For row ``k`` it forms ``T[k][j]`` for all layers
``j < K`` and returns the diagonal ``T[k][k]``, the interference ``I_k``
and the row power ``N_k``. The factor stage squares the diagonal itself to
get ``S_k``.

When the probe accepts a block start it reads the block's H words from the
H store, each exactly once. That is ``K`` reads when ``M <= 32`` and ``2K``
otherwise. The words go into a local copy of four banks, with layer ``j``
in bank ``j mod 4``, so one address gives the four layers ``4g`` to ``4g +
3`` of group ``g``. The copy holds two blocks, so the next block's H is
read while the current block is being measured.

Row words are taken into two row slots, and lanes at or beyond ``M`` are
cleared on the way in. One step pairs a row word (row ``k``, half ``h``)
with the four H words of one layer group in the same half. This takes 128
complex 16 x 16 MACs per cycle (512 real multipliers), and 64 squarers form
``N_k`` from the same row word. A row takes ``ceil(K/4)`` steps per half,
with the half as the inner loop, so a 64 x 16 block takes 128 steps.

================  =============  ============================================
Stage             Cycle          Work
================  =============  ============================================
issue             0              read the four banks, select the row word
products          1              16 x 16 products, registered
pairs             2              complex products, lane powers
antenna sums      3 to 7         32-lane adder trees, one level per cycle
halves            8              add the two halves of each layer group
magnitudes        9              ``|T|`` per component, diagonal held apart
pieces            10             19 x 19 products of the magnitude halves
piece sums        11 to 13       8-term adder trees
row sums          14             accumulate over the groups of the row
join              15 and 16      two 44-bit adds give ``I_k``
push              17             the row's results enter the output FIFO
================  =============  ============================================

We never square a 38-bit magnitude at once. Each magnitude is split into
two 19-bit halves, ``|x|^2 = hi^2 2^38 + hi lo 2^20 + lo^2``, and the three
pieces are summed separately over the row. Two adds at the end join them,
so no adder in the probe is wider than 44 bits.

The probe starts a row only when its output FIFO (16 rows) has room for it
beside every row still in flight, so the step pipeline never stops. A
row's sums show on ``o_sum_valid`` 18 cycles after its last step issues.
The first step of a row issues at the earliest in the cycle after its last
word is taken, and never before the block's H words are all in.

Synthesized on its own at the slow corner with ``make synth
SYNTH_TOP=lm_wbuild_probe``, the probe (both modules) has 369,124 cells,
50,253 register bits and 64 ``fakeregfile_64x64`` macros in 69,719.6 µm²,
and meets the 2,778 ps clock with 0 ps to spare. Its latest path runs from
the row select of an H bank into a product register of
``lm_wbuild_probe_sums``.
``make test-wbprobe_throughput`` measures 128.0 cycles per 64 x 16 block
in steady state against the limit of 160.

Factors
~~~~~~~

``lm_wbuild_factor`` takes a layer every other cycle, so a block of 16
layers takes 32 cycles, and its result leaves 49 cycles after the input
when its output FIFO is empty. A layer that is not live gives a zero
factor, value and weak bit.

Scaling and store words
~~~~~~~~~~~~~~~~~~~~~~~

The scaling stage first collects the K factors of a built block. It then
forms the sideband fields in one cycle. On the uplink these are each
layer's gain ``g_k``, which rounds the top 16 bits of ``m_k`` and takes a
carry out as ``2^15`` with the exponent one up, and
``base_exp = 15 - x'_k``. On the downlink they are ``Xmax``, each layer's
realignment ``Xmax - x_k`` and ``23 - Xmax`` in entry 0, with every gain 0.
Once the weight store is ready for the block's time block, the block
commits and the stage walks the 32 word indices in order. A built word is
read from the hold RAM, rounded to ``t`` again with the same ``Z_k`` and
passed through the product and the six stages of ``lm_wbuild_drain``. A
downlink word is multiplied by ``m_k`` there and fitted per antenna. An
uplink word is multiplied by 1 (by 0 for a layer with ``g_k = 0``), so it
leaves as ``t`` with both shifts 0, and its gain is applied to the
filtered sums in the egress. Every other word (``k >= K`` on the uplink,
the second half when M <= 32, and every word of a failed or poisoned
block) goes down the same pipeline as zeros, so the words leave in index
order. The first word reaches the store 12 cycles after the commit, the
sideband word follows the last one, and the record goes to the
exit stage. A bank that is ready for a block stays ready until the block
has written, so a word out of the pipeline is always taken at once.

H slot release and cancel
~~~~~~~~~~~~~~~~~~~~~~~~~

Every block releases its H slot exactly once. A built downlink block
releases it when the last step of its last half is loaded into the array,
as before, and a block that skips the array releases it at once. A built
uplink block releases it when its last probe sum goes to the factor stage,
because the probe has read every H word of the block by then. The build
and the measurement share the release port, and a release that meets one
from the build waits a cycle.

The H store has one port. The build's reads come at fixed steps of the
passes and have priority, and the probe's reads wait for a cycle without
one. ``lm_gram`` serves every read ``HRD_LAT`` cycles later and holds its
own writes back while reads come. Per 64 x 16 uplink block the port sees
64 reads of the build, 32 of the probe and the 32 writes of the next
blocks' H.

A block whose job is cancelled when it enters the build skips the array
and the measurement, and releases its slot and operand bank at once. A
later cancel is acted on by the scaling stage, which checks the flag until
the block commits to the store. A block cancelled after its build still
runs through the measurement and the factors, so that its probe work and
slot release happen as for any other block, and then leaves without
writing.

Throughput and memories
~~~~~~~~~~~~~~~~~~~~~~~

``make test-wbuild_random`` measures 167.2 cycles per 64 x 16 block in
steady state, against the requirement of one block per 240 cycles. The
pace is set by the hold slots. A 64 x 16 uplink block holds its slot from
its first drain through its second half, the probe, the factors and the
scaling reads, about 320 cycles, so two slots give one block in about 160
cycles.

=================  ======================  ================  ===============
Memory             Module                  Words x bits      Kind
=================  ======================  ================  ===============
column stores      ``lm_wbuild_lane``      16 of 32 x 64     ``lm_ram_1r1w``
operand store      ``lm_wbuild``           64 x 512          ``lm_ram_1r1w``
hold RAM           ``lm_wbuild_hold``      64 x 2,560        ``lm_ram_1r1w``
probe H copy       ``lm_wbuild_probe``     4 of 16 x 1,024   ``lm_ram_1r1w``
row queue          ``lm_wbuild_measure``   4 x 1,024         flops
factor feed queue  ``lm_wbuild_measure``   2 x 794           flops
block queues       ``lm_wbuild``           2 of 2 x 412      flops
probe starts       ``lm_wbuild``           2 x 16            flops
=================  ======================  ================  ===============

In the macro build the four RAMs take 16, 8, 40 and 64
``fakeregfile_64x64`` macros.

Stream path
-----------

``lm_ingress`` writes beats into its FIFO with a tag per RE
(``re_tag_t``). ``lm_seq`` looks at the head beat and pops it into
``lm_array`` when it can issue: the RE's time block is in a reading bank
and its block's weights are in the active or shadow set, and ``lm_egress``
shows room (``EGRESS_ROOM`` results). REs that will come out as zeros
(excess, aborted, end markers) need no weights. Results leave
``lm_array`` ``ARRAY_FILT_LAT`` cycles after the RE's last beat.

While a block filters, ``lm_seq`` has ``lm_wstore`` stream the next
block's 32 words into the shadow set and swaps the sets on the first beat
of the next block's first RE. A load reads the sideband word first and
sends each weight word with its exponent ``F`` and, on the uplink, the
gain ``g_k`` of its layer (0 with downlink words).

The rows of ``lm_array`` hold two weight sets with their exponents and
read the active set with the operands, so the exponents travel down the
pipeline with the beat. The gains are needed only at the output, so we keep them
beside the rows, two sets of 16, and every beat carries the bit of its set
to pick them there. A load writes each row's gain into a staging register
first, which is copied into the newly active set one cycle after the swap.
The staging is needed because the next load may start in the swap cycle,
while beats of the old set are still in the pipeline and will read its
gains. This costs about 790 flip-flops, against about 2,300 if the gains
travelled with the beat like the exponents.

The copy sets one rule for the loads. The next block's first word may
reach the array in the swap cycle but not before it, or it would overwrite
a staged gain before the copy. ``lm_seq`` starts that load in the swap
cycle, and its first word arrives one cycle later at the earliest (a load
of the read-ahead slot), so the margin is one cycle. The array cannot tell
an early load from a restarted one, so the check sits in ``lm_top``, which
sees the load requests, the words into the array and the swaps. At every
swap it asserts that the last load into the array is whole and is the
block being swapped in.

``lm_egress`` takes each result through four register stages into its
result FIFO. The first registers the result with its exponents and
gains. The second looks up the job's ``out_shift``, K and M, and
multiplies each uplink layer lane by its gain ``g_k`` (40 by 16 bits,
exact in 56 bits). Downlink lanes and lanes 16 to 31 pass through, so
there are 32 multipliers (16 layers, real and imaginary). The third
stage shifts ``u 2^16`` right by ``15 + d`` when ``d > 0`` or by ``16 +
d`` otherwise and clamps it to 18 bits, and the fourth rounds off the
last bit, saturates to int16 and clears the lanes that are not live. For
example, with ``d = 3`` a value ``u = 44`` becomes ``44 2^16 >> 18 = 11``
and then ``(11 + 1) >> 1 = 6``, which is ``RHU(44, 3)``. The room flag
counts the four stages as taken, so the ``ARRAY_FILT_LAT + 2`` results
that can still arrive after it drops always fit.

Bank states
-----------

================  ==================================  ===========
From              Event                               To
================  ==================================  ===========
FREE              first write of a time block         FILLING
FILLING           sideband word of its last block     FULL
FULL              ``rd_open`` from ``lm_seq``         READING
READING           ``rd_close`` from ``lm_seq``        FREE
FILLING or FULL   ``free_job`` for its job            FREE
================  ==================================  ===========

``lm_seq`` opens a full bank when it issues the first load from it, which
it may do once the last load from the other bank is issued. Writes go only
to a filling bank and loads only from a reading bank.

Unit ports
----------

Ports use the house prefixes. Arrays indexed by job tag have one entry per
queue entry, ``[JOBS]``.

lm_regs_jobq
~~~~~~~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
APB4 slave                  in   ``i_psel`` ... ``o_pslverr`` as the top
o_dreq_valid/ready/addr     out  descriptor read (2 beats), ``o_dreq_job``
i_dbeat_valid/job/index     in   descriptor beats, ``i_dbeat_data``,
                                 ``i_dbeat_err``
o_cwr_valid/ready/addr      out  completion write, ``o_cwr_data`` (256)
i_cwr_done_valid/err        in   its response
o_job_state                 out  ``job_state_e [JOBS]``
o_job_cfg/load/addr         out  per entry
o_job_cancel, o_job_drop    out  ``[JOBS]``
i_stat_valid/job/flags      in   ``[NSTAT]`` events ORed into job status
i_wpath_done_valid/job      in   from ``lm_wbuild``
i_stream_done_valid/job     in   from ``lm_egress``
i_stream_short_valid/job    in   from ``lm_seq``: cancel the rest
i_tb_full_valid/job/t       in   from ``lm_wstore``
i_job_activity              in   ``[JOBS]`` progress for the watchdog
i_cnt_*                     in   counter increments
o_irq                       out  interrupt
==========================  ===  ==========================================

lm_dma
~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
AXI4 master                 out  ``o_axi_*`` / ``i_axi_*`` as the top
i_dreq_*, o_dbeat_*         --   descriptor reads for ``lm_regs_jobq``
i_hreq_valid/ready          in   H read: ``addr``, ``beats`` (1 to 128),
                                 ``slot``, ``job``
o_hbeat_valid/ready         out  ``slot``, ``index``, ``data``, ``err``,
                                 ``last``
i_rwr_valid/ready           in   record write: ``addr``, ``job``,
                                 ``data`` (1024, four beats)
o_rwr_done_valid/job/err    out  record write response
i_cwr_*, o_cwr_done_*       --   completion writes for ``lm_regs_jobq``
==========================  ===  ==========================================

lm_seq
~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
i_job_state/cfg/addr        in   job table, ``i_job_cancel``
o_hreq_*                    out  H fetch to ``lm_dma``
o_blk_valid/ready/info      out  token to ``lm_gram``
i_slot_free_valid/slot      in   from ``lm_wbuild``
i_blk_done_valid/info       in   from ``lm_wbuild``
i_bld_req/len               in   from ``lm_wbuild``
o_bld_grant                 out  one cycle
i_beat_*                    in   ingress head: valid, tag, half, first, last
o_beat_ready                out  pop into the array
o_filt_*                    out  array filter control: valid, dir, half,
                                 first, last, swap, tag
i_egress_room               in   from ``lm_egress``
i_bank_state/job/t          in   ``[BANKS]`` from ``lm_wstore``
o_rd_open_valid/bank        out  FULL to READING
o_load_valid/ready          out  load block: ``bank``, ``f``, ``dir``
i_load_zero_valid/zero      in   loaded block failed or poisoned
i_load_done                 in   last word of the load sent to the array
o_rd_close_valid/bank       out  READING to FREE
o_free_job_valid/job        out  free a cancelled job's banks
==========================  ===  ==========================================

lm_gram, lm_chol, lm_wbuild
~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
i_blk_* / o_blk_ready       --   ``lm_gram``: token from ``lm_seq``
i_hbeat_* / o_hbeat_rdy     --   ``lm_gram``: H beats from ``lm_dma``
o_mat_valid/ready           --   ``lm_gram`` out, ``lm_chol`` in:
                                 ``first``, ``last``, ``info``, ``data``
o_inv_valid/ready           --   ``lm_chol`` out, ``lm_wbuild`` in, same
i_hrd_valid/slot/layer/     in   ``lm_gram`` H store read, ``o_hrd_data``
half                             after ``HRD_LAT``
o_bld_*                     out  ``lm_wbuild`` to ``lm_array``: valid,
                                 first, high, conj, row (16), col (32)
o_drain_valid/mode/index    out  ``lm_wbuild`` to ``lm_array``, and
                                 ``i_drain_valid/data`` back
o_wr_*                      out  ``lm_wbuild`` to ``lm_wstore``: valid,
                                 job, t, f, index, data, tb_last;
                                 ``i_wr_ready``
o_rwr_*                     out  ``lm_wbuild`` record writes to ``lm_dma``
o_stat_valid/job/flags      out  every unit that finds a condition
==========================  ===  ==========================================

lm_array
~~~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
i_filt_*                    in   valid, dir, half, first, last, swap, tag,
                                 ``data`` (1024, layer beats in the low 512)
o_res_*                     out  valid, dir, half, last, tag, ``data``
                                 (32 lanes of ``cplx_acc_t``), ``exp``
                                 (32 lanes of signed ``EXP_W``), ``gain``
                                 (16 layer lanes of ``GAIN_W``, uplink)
i_wload_*                   in   valid, dir, index, data, ``exp`` (2
                                 lanes), ``gain``
i_bld_*                     in   as driven by ``lm_wbuild``
i_drain_*, o_drain_*        --   mode 0: row ``index``; mode 1: columns
                                 ``2 index`` (lanes 0 to 15) and
                                 ``2 index + 1`` (lanes 16 to 31)
==========================  ===  ==========================================

Uplink results carry layer ``k`` in lane ``k``. Downlink results carry
antenna ``32h + n`` of pass ``h`` in lane ``n``. Row ``r`` of the array
holds, on the downlink, antennas ``2r`` and ``2r + 1`` of each pass in its
two column halves, so store word ``w`` loads row ``w mod 16``, weight
register ``w / 16``. On the uplink word ``2k + h`` loads row ``k``,
register ``h``.

lm_wstore, lm_ingress, lm_egress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
i_wr_* / o_wr_ready         --   ``lm_wstore`` writes from ``lm_wbuild``
o_bank_state/job/t          out  ``lm_wstore`` state per bank
i_rd_open/load/rd_close/    in   ``lm_wstore`` commands from ``lm_seq``
free_job                    
o_wload_*                   out  ``lm_wstore`` to ``lm_array``, each word
                                 with its exponents and its layer's gain
o_tb_full_valid/job/t       out  ``lm_wstore``: a bank turned full
i_sant_*, i_slyr_*          in   ``lm_ingress`` stream inputs
o_beat_*                    out  ``lm_ingress`` FIFO head, data and tag
o_stream_short_*            out  ``lm_seq``: short job's end marker issued
i_res_*                     in   ``lm_egress`` results, with
                                 ``gain`` (``g_k`` per layer lane)
o_mant_*, o_mlyr_*          out  ``lm_egress`` stream outputs
o_room                      out  ``lm_egress`` room for ``EGRESS_ROOM``
o_stream_done_valid/job     out  ``lm_egress``: end marker left
==========================  ===  ==========================================
