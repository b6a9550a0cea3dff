Verification
============

Lalitpur-MIMO is verified against one transaction-level reference model,
written in C++ from the interface and numerics chapters without reading the
RTL. The hardest units have testbenches of their own that call the model's
unit routines through DPI-C, and a C++ testbench drives the whole top level
through its ports and compares every result with the model's job-level
class. Queue ordering and the bank states are also proved formally, 48
planted faults check that the unit tests and the top-level tests catch real
bugs, and line and branch coverage is measured in Verilator.

====================  ========================================================
Make target           What it runs
====================  ========================================================
``make lint``         Verilator ``-Wall`` and slang on every module and on
                      ``lm_top``, in the simulation and the macro build
``make test``         every unit and top-level test below, then
                      ``N passed, N failed``
``make elab``         synthesis reads every module and refuses latches, loops,
                      undriven and multiply driven nets
``make formal``       the two formal proofs
``make mutants``      the mutation rows of the units enabled in
                      ``dv/mutants/units.tsv``, then the eqy proofs of the
                      equivalent rows
``make mutants-top``  the mutation rows against the top-level tests (by hand)
``make coverage``     line and branch coverage of the unit and top-level tests
                      in Verilator, failing below 90 % in any unit (run
                      with ``make test``, it counts that target's runs)
``make test-long``    the 500-job random-size run
``make gatesim``      gate_dma, gate_gram, gate_egress and gate_seq on unit
                      netlists (Synthesis, section Gate-level simulation), by
                      hand
``make gatesim-top``  gate_top_ul and gate_top_dl on the netlist of
                      ``lm_top`` (Gate-level replay, below), by hand
``make portpaths``    every unit read by Yosys with the RAM wrappers as black
                      boxes, failing on a path from an input port to an output
                      port that passes no flop, a latch, a loop or a unit that
                      cannot be read
====================  ========================================================

Unit tests
----------

Every unit test is a SystemVerilog testbench run in the simulator, checks
its outputs bit for bit against the model (or, for the control units,
against the rules of the interface and microarchitecture chapters) and has
a cycle watchdog.

=====================  =====================================================
Test                   Stimulus and checks
=====================  =====================================================
fifo_basic,            random push and pop with back-pressure, behavioural
fifo_macros            memory and macro models
ram_basic, ram_macros  both RAM wrappers against a reference array
fma_vectors            100,000 random and 8,127 directed FMA vectors from an
                       independent SoftFloat implementation of the recipe
sfu_vectors            50,000 random and 5,174 directed reciprocal and
                       inverse square root vectors, tags and latency
sfu_accuracy           error of both SFU operations against the correctly
                       rounded value, at most 1 ulp
gram_random,           hundreds of blocks of random M and K, dead layers,
gram_macros            poisoned and cancelled blocks, garbage in reused
                       slots, concurrent H store reads, every value of the
                       unloaded diagonal; 136 cycles per 64x16 block
chol_random,           random loaded Grams for every K, identity, dead
chol_macros            layers, the four retry outcomes, poisoned and
                       cancelled blocks, back-pressure
chol_throughput        steady-state cycles per K = 16 matrix, at most 240
wbuild_random          G^-1 from the model into words, sideband and records,
                       all algorithms and directions, weak, dead, failed,
                       poisoned and cancelled blocks, blocks with one and
                       two retries, downlink copies under light RZF that
                       only the built-column or only the spread test
                       excludes, copies under ZF that one retry rescues,
                       the column weights of every downlink block with
                       the diagonal queue as full as the slots allow, at
                       most 240 cycles per 64x16 block
wbpost_random          ``lm_wbuild_post`` on G^-1 from the model, 60 random
                       blocks with dead and nearly dependent layers, then 16
                       back to back: operand words and exponents, downlink
                       spreads ``S_k^2`` and ``g_k``, at most 240 cycles per
                       block
wbfactor_random        ``lm_wbuild_factor`` on 20,000 random layer sums with
                       rounding ties, the weak boundary ``A_k = 4 |B_k|``,
                       flushed downlink values, faint columns and spreads on
                       and one ulp either side of their limit, then 12 blocks
                       back to back: factors, weak and dead bits and record
                       values against the model
wbgain_random          the uplink gain and ``base_exp`` of every significand
                       from 2^23 to 2^24 - 1 at random exponents, and zero
                       factors, against the model's store, which must
                       include all 128 gain carries
wbprobe_random,        ``lm_wbuild_probe`` against exact sums formed in the
wbprobe_macros         testbench, 200 blocks with the corner shapes first,
                       garbage beyond M and K, output stalls
wbprobe_throughput     steady-state cycles per 64x16 uplink block, at most
                       160
wbprobe_trip_random,   the three tests above with ``READ_LAT = HRD_TRIP``,
wbprobe_trip_macros,   the latency of the registered H store port in
wbprobe_trip_rate      ``lm_wbuild``, and the testbench's H store
                       returning each word that many cycles after its
                       grant
array_random           all three modes, exponent alignment, both build
                       passes, drains beside filter beats from a random
                       first row, swaps with loads, word 0 of every load
                       held until ``o_swap_done``; in this test and the
                       four below, every pulse exactly
                       ``ARRAY_SWAP_DONE_LAT`` (4) cycles after its swap
                       beat reaches the input, every result and drain word
                       in the one cycle its latency gives, and a count per
                       group of the results and drains whose lanes of that
                       group were nonzero, which must not be 0
array_narrow           one RE per block, so every RE swaps and the loads run
                       at full rate, with whole shadow sets reloaded before
                       their swap
array_tight            pass pairs exactly ``ARRAY_BUILD_GAP`` after the last
                       drain, with filter beats just before and after them,
                       and drains exactly ``ARRAY_DRAIN_OFFSET`` after the
                       last step in both drain modes and beside beats;
                       fails unless every group was drained at that
                       earliest cycle beside a beat in both modes
array_order            word 0 of a load in the cycle of its swap and the
                       load at full rate, which the column keeps in order
                       although ``lm_wstore`` waits for ``o_swap_done``; the
                       input's ``a_load_after_swap_done`` is turned off
array_reset            random traffic cut by nine resets, seven of them one
                       edge long, in a drain run beside filter beats, in a
                       run of build steps or while a swap waits for
                       ``o_swap_done``, with random inputs at the reset
                       edges and a build from the first edge after every
                       other reset; what was in flight leaves the expected
                       queues, so anything from before a reset fails as
                       unexpected, and the traffic after it must be exact
wstore_normal,         bank sequences including the early open at a time
wstore_rules           block boundary, and wrong sequences that must raise
                       the bank-rule flags; ``o_wr_ready`` against a
                       reference in every cycle, loads that wait for a late
                       swap-done pulse (200 cycles in wstore_rules)
ingress_random,        framing rules, job numbers, drops, short and excess
ingress_macros         symbols, clipping, timeouts, line-rate intake, with
                       models of the table read port and of the sequencer's
                       issues: tags within their credits, every filter beat
                       ``ISSUE_LAT`` after its issue and equal to its tag
ingress_ring           jobs of one or two REs, so the walk goes round the
                       ring ahead of the issues; fails unless it met an
                       entry that still held its old job
ingress_rate           a full FIFO, then one issue per cycle; fails on any
                       cycle without a tag to issue
ingress_other          stale beats on the other input while a job waits,
                       an uplink job aborted and timed out in the queue
                       whose stream is then dropped while a downlink job
                       waits, and a skipped downlink entry that passes the
                       layer record on; DROPPED checked exactly per input
ingress_abort          directed aborts in the seek with and without a late
                       stream, in the middle of an RE and between REs, in
                       the queue, a late stream after the entry is free, a
                       second start of job of a cut job, late streams 31
                       and 32 jobs behind the walk; flags and counts exact
ingress_reset          a reset of one edge in mid-traffic, then traffic
                       that must be exact, with every assertion on
egress_random,         rounding and saturation against the model, lane
egress_macros          zeroing, tuser and tlast, markers, one credit for
                       every entry, the job view answered
                       ``EGRESS_VIEW_LAT`` cycles after the job is shown,
                       and the first credit 11 cycles after its result;
                       egress_macros also holds the output for 1,000
                       cycles at one result per cycle
seq_smoke, seq_random  44 and 160 jobs with short, missing and aborted
                       streams, tag reuse, flush tokens, bank rules, swap
                       counts of the loads, no build step meeting a filter
                       beat at the array; in every seq test, both passes of
                       a downlink RE at M > 32 in order with a credit each,
                       the first only with two credits in hand, and a head
                       that waited for credits alone issued within 3 cycles
                       of the pulse
seq_rate               a 64x16 uplink time block: filter cycles per RE and
                       the stall at every block boundary
seq_issue              the time block of seq_rate, failing when a beat
                       inside a block waits for the tag loop
seq_cross              a 64x16 uplink job of two time blocks with nb = 4,
                       held until both banks are full; the stall before
                       the first block of the second bank is held to the
                       same limit as every other boundary
seq_credit             48 jobs with the egress output stopped for long
                       holds; fails unless every credit was in use and the
                       egress never held more than ``EGRESS_CREDITS``
seq_wide               48 jobs at M = 64, three in four on the downlink,
                       with credits returned at half rate in every other
                       500 cycles; fails unless downlink pairs started on
                       exactly two credits, first passes were held on one
                       and such waits were timed
seq_wide_credit        the jobs of seq_wide with the egress holds of
                       seq_credit
seq_abort_head         160 jobs, aborted ones of one or two time blocks
                       holding their first RE until the weight path has
                       ended and cancelled 0 to 9 cycles after it reaches
                       the head, around the open of its full bank; the
                       store model fails on an open and a free of one job
                       in the same cycle, and the run fails unless some
                       abort met a full bank of built weights
regs_jobq_basic        register map, fetch, every malformed rule, completion
                       order, ring full, abort, watchdog, interrupts, races;
                       the table read through its ports, including an entry
                       read in the cycle it is freed
dma_basic              burst splitting, 4 KiB rule, routing, outstanding
                       limit, error containment, throughput
regs_jobq_sva,         the formally proved properties as concurrent
wstore_sva             assertions in simulation
=====================  =====================================================

The checks of the array column were run against planted faults, deliberate
test bugs applied to copies of the RTL, each built and run alone:

==========================================  ============  ======================================
Fault                                       Test          Result
==========================================  ============  ======================================
group 2 puts its drain lanes into the       array_tight   fails, a mode 1 drain word with zeros
chain one cycle late                                      in lane 8, group 2's first lane
the same                                    array_random  fails, ``a_drain_lane_free`` in
                                                          group 1
the same, with every assertion of the       array_random  fails, a mode 1 drain word with zeros
array turned off in the testbench                         in lane 8
group 3 takes the drain request from        array_tight   fails, ``a_drain_after_build`` in
group 2, one cycle early                                  group 3 at an earliest drain
the same                                    array_random  fails, a drain word one cycle early
group 2 takes its load words from           array_order   fails, ``a_load_after_reads`` in groups
group 0, one cycle ahead of its beats                     2 and 3, then an uplink gain
the same                                    array_random  passes, its loads trail their swaps
                                                          by 5 cycles or more
``o_swap_done`` one cycle late              all four      fails, a pulse missing in its cycle
the result and drain output valids reset    array_reset   fails, a result in the first cycle
by the wave alone                                         after a one-edge reset, with
                                                          ``a_result_after_reset``
group 1 reset from the wave bit of group 2  array_reset   fails, ``a_group_input`` in group 2,
                                                          then a drain word
==========================================  ============  ======================================

Reference model
---------------

The reference model is C++ written from the interface and numerics
chapters alone. It has two levels. The unit routines in
``dv/model/lm_model.h`` follow the numerics recipe step by step (Gram,
decomposition, post-processing, block floating point, array build, drain,
filter and egress) and are called through DPI-C by the unit testbenches of
``lm_gram``, ``lm_chol``, ``lm_wbuild`` and three of its stages,
``lm_array`` and ``lm_egress``. The job model in
``dv/model/lm_job_model.h`` is a class that the top-level harness fills
with the memory image, the descriptor ring, the injected error responses
and the input beats. It returns every expected output beat, block record,
completion record and counter.

Fixed-point arithmetic is exact in 64-bit integers. Every FP32 operation
goes through one function, ``lm_fma``, which flushes subnormal inputs,
calls the C library's ``fmaf``, flushes a subnormal result and returns
the canonical NaN. The model aborts if the host does not round to nearest
or has flush-to-zero or denormals-are-zero set, because ``fmaf`` would then
no longer be the recipe. It is built with ``-O2 -std=c++17
-ffp-contract=off`` and never for the build machine's own instruction set.
The seed tables of the reciprocal and inverse square root are computed in
binary64 from the formulas when the model loads.

Timing decides some job-level results (an abort, a watchdog timeout, and
how far the weight path ran ahead of a job whose stream ended early). The
harness reports an abort or timeout after the fact with ``set_outcome``.
That job's status code is then forced and its flags, outputs and records
are not compared, while the other jobs are compared exactly. A block
record that may or may not be written is marked optional, status flags
that may or may not be set are cleared from the completion's care mask,
and counters are given as a minimum and a maximum.

Where the test knows it, it also tells the model where such a job's stream
ended (``set_stream_end``): after some beats of its own stream, before its
start of job, or once the whole stream was in. An aborted job that ingress
ends takes its input's dropped-beat record, and the later part of its
stream is discarded without a count, so DROPPED and DROP_COUNT stay exact.
For an abort before the stream, the test gives the least and most beats
its input may have taken when ingress ended the job (``set_end_input``),
and beats dropped between the two leave DROPPED of that job and of the
next job of its input open. An abort that met the job's watchdog timeout is
marked with ``set_timeout_stream``, because the rest of its stream is then
dropped and counted.

The job model reads ingress as serving one job at a time in ring order,
on the stream of that job's direction, with the other input stream held
by back-pressure. A test may offer a job's stream before its descriptor
is fetched, because ingress holds a start of job that names a job not yet
in the queue until that job is there.

Model tests
-----------

=====================  ===================================================  ==============================
Test                   Check                                                Result
=====================  ===================================================  ==============================
model_fma              ``lm_fma`` against Berkeley SoftFloat on 210,865     all equal, 1,192 results kept
                       vectors: specials, flushed inputs, random and        at 2^-126
                       cancelling operands, and the window just below
                       2^-126 that rounds up to 2^-126
model_sfu              ``lm_recip`` and ``lm_rsqrt`` against the recipe     all equal, worst 0.58 ulp
                       evaluated with SoftFloat on 105,391 inputs, every    (reciprocal) and 0.84 ulp
                       seed index at 14 exponents                           (inverse square root)
model_decomp           500 random loaded Grams: G^-1 A against I in         worst 8.9e-7
                       float64, and the four retry outcomes of a ZF block   outcomes as listed below
                       whose second layer is c times the first
model_zf_residual      500 clean ZF blocks with a loaded condition          worst 2.8e-4 (2^-11.8),
                       number up to 10^3: max ``|W H - I|`` from the store   bound 2^-8
                       words, gains and exponents
model_precoder         500 MMSE and RZF downlink blocks: column power of    worst 4.2e-5 and 3.6e-5
                       P and P against a float64 column-normalized
                       precoder
model_store            store words, shifts, exponents and gains of 400      all equal, uplink
                       random and 68 extreme blocks rebuilt from the        ``base_exp`` 29 to 51 and
                       numerics chapter, with set factors for the gain      ``|y|`` up to 2^37, egress
                       carry and ``base_exp`` 15 and 53, the largest        exact for ``|u| < 2^53``
                       ``|y|`` and ``|u|`` under extreme samples, and the
                       egress against an exact reference
model_accuracy         uplink accuracy, below                               passed
model_job              one uplink, one malformed and one downlink job at    passed
                       small M and K against the unit routines, then
                       framing across a job number wrap
=====================  ===================================================  ==============================

The retry outcomes of the constructed ZF block (second layer equal to c
times the first, K = 2 and 4) are as the numerics chapter intends:

=======  =======  ======
c        retries  failed
=======  =======  ======
none     0        0
1/16     1        0
1/4      2        0
1        2        1
=======  =======  ======

Accuracy
--------

``dv/scripts/accuracy.py`` builds 64x16 channels as ``U diag(sv) V^H``
with random unitary ``U`` and ``V`` and singular values spread over twice
the target condition number, scales them to int16 full scale and sets the
MMSE noise variance so that the loaded Gram has the target condition
number. Each layer carries random QPSK or 16QAM symbols, noise of that
variance is added, and the antenna samples are rounded to int16. The
model runs the whole uplink chain for the block and its 256 REs, and the
result, scaled back by the output shift, is compared with the unbiased
float64 MMSE of the same integers. The error of each layer is its mean
error power relative to its mean symbol power, over 16 channels and 16
layers at each condition number. These figures were measured by ``make
test-model_accuracy``.

=========================  ======  ======  ================  ======  ======
Loaded condition number    Min     Median  90th percentile   Max     Limit
=========================  ======  ======  ================  ======  ======
10^3                       -76.5   -74.0   -71.7             -69.3   -40
10^5                       -68.8   -58.2   -52.1             -47.5   -30
=========================  ======  ======  ================  ======  ======

All values are in dB, and the test fails if any layer is above its limit.

``top_accuracy`` runs the same comparison on the RTL. It builds channels,
symbols and samples in the same way, 192 channels at each condition
number, and sends each channel as one uplink MMSE job of a single block of
16 subcarriers by 14 symbols. The harness compares every output with the
reference model bit for bit, and the script then compares the unbiased
layer symbols with the float64 MMSE of the same H and samples. It prints
the figures below and a histogram of the layer errors in 5 dB bins, and
takes about two minutes. These figures were measured on this RTL by
``make test-top_accuracy``:

=========================  ======  ======  ================  ======  ======
Loaded condition number    Layers  Median  99th percentile   Max     Limit
=========================  ======  ======  ================  ======  ======
10^3                       3,072   -73.7   -70.3             -68.3   -40
10^5                       3,072   -58.0   -48.6             -45.2   -30
=========================  ======  ======  ================  ======  ======

At 10^5 the errors spread from -75 to -45 dB, and 86 of the 3,072 layers
lie above -50 dB.

Weight-path cases
-----------------

The block measures its factors, SINRs and column powers on its own rounded
filter rows. ``dv/scripts/sr_cases.py`` checks them on directed channels
against float64, evaluated on the weights as stored and scaled by their
gains and exponents. Every case is held to these bounds:

* uplink, every live layer that is not weak: the record SINR lies within
  1 dB of the true SINR of the stored row, ``|(W H)kk|^2 / (sum_{j!=k}
  |(W H)kj|^2 + noise_var ||w_k||^2)``, and ``|(W H)kk - 1| <= min(0.25,
  1/sqrt(true SINR))``;
* uplink: a live layer whose stored weights are all zero must be excluded
  as weak and never given a finite SINR, and an excluded layer has no
  weights and a record value of 0;
* downlink: every live column of the stored P has power 1 within 0.1 dB,
  so the columns are equal within 0.1 dB;
* a failed block has no weights and every record value 0.

``model_sr4_dl_column_power`` is stricter on its own case. It allows
neither layer to be dead and holds both columns within 1e-3 of unit power
and of each other. Each case runs 4 blocks per shape with seed 1.

============================  ===========================================  ==========================
Test                          Channels                                     Result
============================  ===========================================  ==========================
model_sr3_zf_retry_sinr       uplink ZF, M = 32, K = 2 and 4, second       passed, no dependent layer
                              layer 1/16 of the first (one retry)          weak, SINR error below
                                                                           0.01 dB
model_sr4_dl_column_power     downlink RZF, M = 32, K = 2, two equal       passed, powers within
                              columns, loading 2e-4 of the diagonal        1e-5 of 1
model_sr_identical_layers     uplink MMSE and downlink RZF, layers 0 and   passed, 144 layers, SINR
                              1 equal, loading 1e-3 of the largest         error below 0.001 dB,
                              diagonal, 64x16 and 8x2                      power within 0.0001 dB
model_sr_loaded_condition     uplink MMSE and downlink RZF, loaded         passed, 432 layers, SINR
                              condition numbers 1e4, 1e5 and 1e6, 64x16    error below 0.001 dB, gain
                              and 8x2                                      error 0.05 of its bound,
                                                                           power within 0.0001 dB
model_sr_zf_singular          uplink ZF, layer 1 equal to layer 0 over     passed, 144 layers, none
                              16, 4 and 1 (one retry, two retries,         weak, SINR error below
                              failure), 64x16 and 8x2                      0.001 dB, gain error 0.003
                                                                           of its bound
model_sr_rzf_dependent        downlink RZF, column 1 equal to column 0     passed, 144 layers, power
                              plus 1e-2 or 1e-3 of its size in noise,      within 0.0001 dB
                              regularization 1e-5 of the largest
                              diagonal, 64x16 and 8x2
model_sr_zf_store_rounding    uplink ZF, noise variance 0, layer 1 equal   passed, SINR error below
                              to layer 0 over 64 at 8x2 and over 32 at     0.01 dB, stored gain error
                              64x16, 40 blocks per shape                   0.0316, the measured one
model_dl_direction            downlink ZF and RZF (regularization 2^-32    passed, 480 live columns,
                              of the largest diagonal), layer 1 equal to   the worst 30 dB below its
                              layer 0 over 16 or 4, exactly or plus        bound, ``t`` keeps 10 to
                              integer noise up to 1 or 4, at 64x16, 32x8,  15 bits, power within
                              16x4 and 8x2, 2 blocks each; column power    0.0001 dB, no layer
                              and direction against float64                dropped
model_dl_faint_direction      as model_dl_direction, with layer 1 an       passed, every block
                              exact copy of layer 0 over 64, 256 or 1024   retried once, of 48 copy
                              and layer 0 on a grid of the divisor         columns 31 within the
                                                                           bound and 17 excluded as
                                                                           weak (fewer than 7 bits),
                                                                           power within 0.0001 dB,
                                                                           no layer dropped
model_dl_faint_rzf_direction  the copies of model_dl_faint_direction,      passed, of 144 copy
                              RZF only, at regularizations of 2^-20 to     columns 33 within the
                              2^-15 of the largest diagonal                bound, 110 excluded as
                                                                           weak (4 by the FP32
                                                                           inverse test alone), 1
                                                                           dead for a zero power
model_dl_copy_rzf_direction   as model_dl_faint_rzf_direction, with        passed, of 144 copy
                              layer 1 equal to layer 0 over 1, 2 or 4      columns 72 within the
                                                                           bound and 72 excluded as
                                                                           weak, all by the FP32
                                                                           inverse test alone
model_dl_ordinary_columns     downlink MMSE, RZF and ZF, 576 blocks at     passed, 5,616 columns,
                              loaded condition numbers 10^3 to 10^5,       none excluded, fewest
                              eight shapes from 8x2 to 64x16, peak         bits 16 against 7,
                              amplitudes 32000, 4000 and 1000              largest squared spread
                                                                           2^18.3 against 2^36
============================  ===========================================  ==========================

``model_dl_direction`` also holds every live column to the direction bound
of the numerics chapter (section Filter rows), ``1 - |cos| <= M 2^-13``
against the float64 precoder ``H (G + lam I)^-1`` of the integer Gram with
the loading of the attempt that succeeded. For each column it prints the
same error for ``H G^-1`` and for ``H C`` rebuilt from the array operands,
and the bits that ``t`` keeps, so a failure can be placed in the
decomposition, the downlink scaling and block floating point, or the
rounding of ``t``. A layer reported dead whose float64 column is not zero
fails the test. ``model_dl_direction`` also fails if a shape and
algorithm gives no block with one retry or none with two. The copy tests
(``model_dl_faint_direction`` and the two RZF tests) accept a column
excluded by the downlink column tests of the numerics chapter, or dead for
a zero measured power, in place of one within the bound. They check that
such a column has no weights and a record value of 0, and print how many
columns of each kind they saw. ``model_dl_copy_rzf_direction`` fails if
no column was excluded by the FP32 inverse test alone, and
``model_dl_ordinary_columns`` fails on any exclusion.

Top-level testbench
-------------------

Testbench
~~~~~~~~~

The testbench runs one clock. In each cycle every model first samples the
outputs and records the transfers that complete on the rising edge, then the
edge is evaluated, then every model drives its inputs for the next cycle, so
no input depends combinationally on an output of the same cycle. Registers of
the design start from random values with a fixed seed (``--x-initial
unique``) and assertions are compiled in.

======================  ======================================================
Part                    Role
======================  ======================================================
APB master              one access at a time, setup then access phase; can
                        start an access in the first cycle after reset
AXI memory              sparse memory behind the AXI master, with read
                        latency, random ready and valid gaps, in-order
                        responses, and SLVERR or DECERR on chosen addresses
                        (random data in the error beats)
Stream source           antenna and layer beats from one ordered list of job
                        streams, with idle cycles, a fixed RE period (3.8
                        cycles per RE for the line-rate test) and a hold
Stream sinks            ``mant`` and ``mlyr`` with random back-pressure
Driver                  rings, descriptors, H and record areas, doorbell,
                        completions on the interrupt, ``CPL_TAIL``
Reference               the job-level model, fed with the memory image, the
                        ring, the injected faults and the beats that the
                        block accepted
Watchdog                fails a run at a cycle limit per test, or after
                        200,000 cycles without a transfer on AXI or a stream
======================  ======================================================

Checks
~~~~~~

Every test ends by comparing, against the reference:

* every output beat on both streams (all lanes, ``tlast`` and ``tuser``), in
  order, skipping only jobs whose outcome depends on timing;
* every block record, where a record that the model marks optional must be
  either correct or never written;
* every completion record under the model's care mask;
* every counter from ``SAT_COUNT0`` to ``DL_SAT_COUNT``, within the model's
  range.

The first mismatch stops the test with a one-line case: test, seed, job
(ring index and shape), stream beat with its symbol and RE, or record with
its block, then expected and got.

These rules are checked in every cycle or on every transfer:

* AXI: ARID and AWID 0, INCR bursts of 32-byte beats, at most 16 beats, no
  4 KiB crossing, AxCACHE 0b0011, AxPROT, AxLOCK and AxQOS 0, all strobes
  set, WLAST on the last beat only, at most 32 read bursts outstanding, and
  no request or beat changed or withdrawn before it is accepted;
* streams: no output beat changed or withdrawn before it is accepted;
* writes go only to a block record of a running job (each exactly once) or a
  completion slot;
* APB: ``o_pready`` high in every cycle out of reset;
* reset: ``o_pready``, every ``tready`` and every AXI valid low in every
  cycle with ``i_rst_n`` low;
* one output RE for every input RE, per job, in order;
* ZF residual: for uplink ZF blocks with no retry, no dead or weak layer, no
  failure or DMA error and a Gram condition number of at most 10^3,
  ``max |(W H - I)[k][j]| <= 2^-8``. It is checked on the model's stored
  weights and on the block's own outputs: probe REs carry column ``j`` of the
  block's H, and with an output shift of 14 they must come out within
  ``2^14 * 2^-8 + 2`` of ``2^14`` on layer ``j`` and of 0 elsewhere.

Test plan
~~~~~~~~~

Seeds are fixed. ``make test`` runs every test below. All tests share one
build of the top.

=====================  ===========================================  ==============
Test                   Stimulus                                     Covers
=====================  ===========================================  ==============
top_regs               reset value and access type of every         register map,
                       register, writes to read-only and            reset
                       write-only registers, PSLVERR and read 0
                       outside the map, an access in the first
                       cycle after each of two resets
top_ul_small           uplink MMSE, M = 8, K = 2, nb = 4, nt = 2,   end to end
                       10 and 6 subcarriers, back-pressure
top_ul_64x16           uplink MMSE 64x16, six frequency blocks      band edge,
                       (last 4 wide), time blocks of 3, 3, 1        time blocks
top_dl_small           downlink RZF, M = 8, K = 2, layer powers     DR-01, DR-05
                       30 dB apart, neighbouring blocks one
                       binade apart in their largest diagonal
top_dl_64x16           the same at 64x16 with 5 frequency blocks    DR-01, DR-05
top_ul_dl_mix          uplink, then a 40-block downlink job whose   DR-02, mode
                       stream follows at full rate before its       switch
                       weights can be ready, then uplink ZF
top_reset_mid          reset with the source between the two        DR-07, reset
                       beats of an RE in mid-symbol, STATUS read
                       in the first cycle after reset, a new job
top_reset_short        24 resets of 1, 2 and 3 to 12 edges, each    reset
                       cutting an uplink or a downlink 64x16 MMSE
                       job in its first weight build, in its
                       stream past the ingress FIFO, with 48 to 60
                       outputs out, or with an output held; a
                       STATUS read and a stream beat offered in
                       the first cycle after reset, ``o_pready``
                       high from the second cycle with
                       ``i_rst_n`` high and ``tready`` from the
                       fourth, no stream or AXI handshake
                       before, no output
                       while no job is queued for 300 cycles,
                       then an uplink and a downlink job with the
                       outputs ready in 2 % of cycles, each output
                       starting at its new job's first RE, exact
                       against the model
top_reset_ports        24 resets, six each of 1, 2, 3 and 4 to 8    reset at the
                       edges, dropped at random points into jobs    ports
                       of both directions (a ZF job that retries,
                       clipped samples, stray beats and saturating
                       outputs), with reads or writes outstanding,
                       an output held or flowing and an APB write,
                       doorbell, ABORT or read in its setup or
                       access phase. While ``i_rst_n`` is low, no
                       ready or AXI valid named in the Interface
                       chapter, section Reset, may be high, and no
                       output beat, R beat or B response may be
                       taken. From the first cycle after reset a
                       read-only register is read, or a register
                       written and read back, and then the whole
                       register map must read its reset values
                       back to back. No AXI request, output
                       ``tvalid`` or ``o_irq`` may follow until
                       the next doorbell, and then an uplink and a
                       downlink job must match the model. The test
                       prints the cycles from ``i_rst_n`` rising
                       to the first high of ``o_pready``, both
                       input ``tready``, ``o_axi_rready`` and
                       ``o_axi_bready``.
top_sizes              32 jobs of random M, K, nb, nt, nsc, nsym,   case 4, DR-04
                       direction and algorithm, large and small
                       alternating, random lanes beyond M and K,
                       back-pressure and AXI gaps changing
                       between batches of 8
top_sizes_100          100 jobs drawing M from 8 to 64 in steps of  case 4
                       8, K from 1 to min(M, 16), nb from 1 to
                       16, nt from 1 to 14, direction and
                       algorithm, with nsc and nsym at random;
                       memory timing and back-pressure drawn
                       again for every batch of 10; fails unless
                       every value of each field and every
                       direction and algorithm pair is reached
top_sizes_500          the same with 500 jobs (``make test-long``)  case 4
top_faults             18 malformed descriptors, a descriptor       case 3,
                       read error with its stream still sent,       DR-08 to
                       SLVERR and DECERR on H beats, zero layer     DR-10, SR-1
                       columns, singular ZF Grams, clipped
                       samples, short and overlong symbols; then
                       the unfaulted jobs again alone after a
                       reset, which must give the same outputs
top_precode_207        downlink RZF 64x16 with 207 frequency        case 2, DR-12
                       blocks, cycles from the doorbell to
                       ``PROGRESS`` first time block ready, at
                       most 54,000
top_linerate_slot      uplink MMSE 64x16, 3300 subcarriers, 14      case 1, DR-03,
                       symbols, nt = 5, one RE every 3.8 cycles     DR-11, PS-1
                       once the first time block is ready; no
                       cycle with ``tvalid`` high and ``tready``
                       low on the antenna input
top_abort_switch       abort of a 4-time-block uplink job during    case 5, DR-06
                       its weight build with a downlink and an
                       uplink job behind it, and of a job before
                       its stream; the first gives exactly the
                       REs it took and its later beats nothing,
                       the second no beat; followers against a
                       fault-free run
top_watchdog           a job cut off mid-symbol times out, its      DR-07, SR-5
                       completion comes after the timeout cycle,
                       its late beats are dropped, the next job's
                       output starts with start of job; a queued
                       job and a job waiting for completion-ring
                       room do not time out
top_short_stream       four jobs whose streams end after 3 of 14    SR-2
                       symbols with a later time block already
                       built, each followed by a job that must
                       match a fault-free run
top_errors             SLVERR on a record and a completion write,   errors, IRQ
                       DECERR on an H read, interrupt coalescing
                       by count and timer, TB_READY and PROGRESS
top_robust_shardN      1,250 single-block jobs with the faults of   case 3
                       the robustness case injected at random,
                       from seeds 1600 + 50N to 1649 + 50N for N
                       = 0 to 7; statuses equal to the model and
                       unfaulted jobs identical to a fault-free
                       run
top_robust             the eight shards added up; fails if one is   case 3
                       missing or failed, if two share a seed or
                       if they do not come to 10,000 jobs
top_num_ul             uplink blocks at loaded condition numbers    SR-3, SINR
                       up to 10^6, identical, scaled and nearly     and gain
                       equal layers, retried and failed ZF, at
                       64x16, 16x4 and 8x2, weights read at the
                       ports and judged in float64
top_num_store          uplink ZF blocks whose layer 1 is layer 0    SR-6, SINR
                       divided by 16 to 128, at noise variance 0    and gain of
                       and 1, at 64x16, 16x4 and 8x2, weights       the stored
                       read at the ports and judged in float64      rows
top_num_dl             the same blocks on the downlink; column      SR-4, column
                       powers read at the ports                     power
top_dl_direction       the 64 blocks of model_dl_direction as       SR-4,
                       downlink jobs that read every precoder       precoder
                       word exactly; words and records against      direction
                       the model, column power and direction
                       against float64
top_dlcol_faint        exact copies of layer 0 in layer 1, read     downlink
                       word by word like top_dl_direction: ZF       column tests
                       copies over 16 that a retry rescues, which
                       must stay live; RZF at 2^-15.5 of the
                       largest diagonal with copies over 1024 and
                       layer 0 at 1, 1/2 and 1/4 of full scale;
                       copies over 1 to 1024 at RZF 2^-20 to
                       2^-15. Every live column must keep the
                       direction bound, every exclusion must be
                       weak with the WEAK job flag, and both must
                       agree with the column tests in float64
top_dlcol_ordinary     576 single-block downlink jobs, MMSE, RZF    downlink
                       and ZF at eight shapes from 64x16 to 8x8     column tests
                       and peak amplitudes 32000, 4000 and 1000,
                       loaded condition numbers 10^3 to 10^5; no
                       column may be excluded, and the largest
                       squared spread and fewest built bits are
                       printed against their thresholds
top_dlcol_own_diag     downlink 32x8 copies of layer 0 in a layer   downlink
                       that changes with every block, ZF copies     column tests
                       rescued by a retry and RZF copies that the   across aborts
                       spread test excludes, among uplink jobs,
                       two aborted downlink jobs and a short
                       stream; fails unless 45 blocks would change
                       their weak mask with the previous block's
                       diagonal
top_accuracy           384 uplink MMSE blocks at 64x16, loaded      accuracy
                       condition numbers 10^3 and 10^5, against a
                       float64 MMSE
top_gain               uplink MMSE, ZF and RZF blocks at 8x4,       SR-6, egress
                       40x6 and 64x16 whose layer gains carry to    gains
                       2^15 or end at 65535, a weak and a dead
                       layer, output shifts that give d > 0,
                       d = 0, d < 0 and d past 63, filter sums on
                       rounding ties and at both rails, and two
                       downlink jobs. Every output is also
                       derived from the numerics recipe.
top_pack_shapes        six rounds of 44 queued jobs, each job       job table
                       differing in every descriptor field from     read ports
                       the one before, directions alternating;
                       per round one job aborted mid-stream, one
                       aborted while queued and one uplink job
                       ended by the watchdog
top_backpressure_ul,   outputs held off for 200 to 900 cycles and   PS-4
top_backpressure_dl    then released at one beat per cycle, with
                       the inputs full, 64x16 and small jobs and
                       one of the other direction; fails unless
                       the holds stall the input for at least
                       1,000 cycles and one release sends at
                       least 16 beats in consecutive cycles
top_grant_spacing,     nb = 1 and 2 with band-edge blocks and at    PS-2, PS-3,
top_grant_spacing_dl   least three time blocks, streams at full     PS-5
                       rate, so a beat waits at every grant; then
                       single-time-block jobs with nb = 1, so a
                       swap and a load come at every RE; uplink
                       and downlink
top_issue_tags         a poisoned block among narrow blocks,        PS-1, PS-3
                       excess REs, a short symbol, an abort
                       mid-stream, and two-pass downlink REs at
                       M = 40 and 64
top_swap_reset         reset between the two beats of an RE in a    PS-3
                       narrow-block stream, then narrow jobs
top_narrow_blocks      uplink MMSE jobs of two time blocks, 48      narrow blocks,
                       subcarriers by 4 symbols, nb = 1 to 16 at    PS-11
                       64x16 and at 32x4, offered back to back
                       once both banks are full; every block
                       visit is timed on the layer output and
                       must take exactly 37 + S = 41 cycles from
                       swap to swap, the visit into the second
                       bank included, and the REs of a visit
                       must leave b cycles apart for REs of b
                       beats
top_apb_strobes        every read-write register written with each  register map
                       of the 16 strobe patterns, ID and
                       IRQ_COAL_TIMER at addresses with bits [1:0]
                       set, IRQ_STATUS written with the strobe of
                       byte 0 low, ABORT without its go byte or
                       its job number byte and then aborting a
                       queued job, COUNTER_CLEAR with no strobe
                       after dropped beats
top_idle_drop          beats on both inputs while no job waits for  stream framing
                       a stream, after reset and after an uplink
                       and a downlink job, with a start of job
                       naming an ended job; all must be taken and
                       counted in DROP_COUNT
top_ring_control       a descriptor ring of four entries, filled    descriptor
                       to DESC_TAIL = DESC_HEAD + 4 in three        ring, CTRL
                       rounds of mixed jobs, then CTRL.ENABLE
                       cleared two accesses after a doorbell;
                       DESC_HEAD must stay put for 3,000 cycles
                       short of the tail, and the jobs run once
                       fetching is enabled again
top_desc_garbage       8 jobs of mixed shapes whose descriptors     descriptor
                       hold random bits in every word and field
                       position that the block ignores, against
                       the model
top_watchdog_cycle     uplink jobs of one-beat REs stopped          watchdog
                       mid-symbol, with ABORT written from 3        timeout
                       cycles before to 3 after the timeout,        cycle, PS-10
                       which comes WDOG_LIMIT + 3 cycles after
                       the last RE: ABORTED up to it, TIMEOUT
                       after it; the late beats discarded after
                       an abort before the timeout's cycle and
                       dropped after one in it or a timeout;
                       then a job that waits ten
                       limits for completion-ring room must
                       complete OK
top_watchdog_late      the same jobs with the stream resumed        watchdog
                       WDOG_LIMIT - 3 to WDOG_LIMIT + 4 cycles      restart,
                       after the last output RE: the job must go    PS-10
                       on up to WDOG_LIMIT - 1, whose RE reaches
                       the watchdog in the cycle of the timeout,
                       and time out from WDOG_LIMIT, and then
                       the late beats taken before the timeout
                       must come out and the rest be dropped
regs_header            a script reads the register, descriptor,     register
                       completion and block record tables of the    header
                       interface chapter and compares them with
                       ``sw/include/lm_regs.h`` as the C compiler
                       evaluates it: offsets, field positions and
                       widths, reset values, codes, flags and the
                       layout of the structures
top_apb_error_phase    every word of the 4 KiB APB window read and  PSLVERR
                       written in random order, back to back or     timing
                       with up to three idle cycles between, the
                       first access with its setup phase in the
                       first cycle out of reset; ``o_pslverr``
                       must be set in exactly the access phases of
                       accesses outside the map and hold its value
                       in idle cycles up to the next setup phase
top_irq_enable         COMPLETE, ERROR and TB_READY made pending    ``o_irq``
                       with IRQ_ENABLE at 0, then each bit and all  timing
                       enabled and disabled; ``o_irq`` must change
                       exactly 2 cycles after the access phase of
                       an IRQ_ENABLE write and 1 cycle after that
                       of a W1C, and agree in every setup cycle
                       with back-to-back IRQ_STATUS reads while
                       new events arrive
top_same_cycle         the table of two requests in one cycle,      same-cycle
                       each request swept cycle by cycle across     requests
                       the event it meets: a DROP_COUNT read and a
                       COUNTER_CLEAR against a dropped beat, a W1C
                       of ERROR against an ERROR completion, a
                       DESC_TAIL write against a descriptor read
                       from its issue to its return, ABORT against
                       the last record response, the end of the
                       stream and a watchdog timeout, and ABORT of
                       job numbers not in the queue
top_cancel_h_read      uplink jobs of 56 blocks aborted while the   cancel
                       third time block waits for a bank, one with  fetch
                       an error response on the closing read; the
                       AR channel must then carry every beat of
                       the first H block once and nothing else of
                       the job, and a job aborted with every block
                       fetched gets no read
top_other_direction    an uplink job with its stream held and a     stream hold
                       downlink job behind it whose layer beats
                       are offered at once, then the directions
                       swapped; at most two beats of the other
                       input may enter before the first job's
                       stream has ended
top_other_input_drop   five beats naming an ended job before a      stream hold,
                       job's start, on its own input and on the     DROPPED
                       other input while an uplink job waits; on
                       its own input the job must have DROPPED,
                       and on the other input the downlink job
                       behind the waiting uplink job must have it
                       and the uplink job must not
top_column_stress      uplink 64x16 at line rate with later time    array column,
                       blocks and jobs of both directions built     PS-5
                       meanwhile (0 input stalls), two queues of
                       12 jobs alternating direction at full rate
                       with M = 8 to 64 and K = 1 to 16, and
                       visits bound by their loads timed at 41
                       cycles on the downlink, with neighbouring
                       blocks three binades apart
top_drop_abort         loose beats on both inputs around an abort   DROPPED,
                       mid-stream and one in the queue, whose       DROP_COUNT
                       late beats and a later start of job
                       naming the first must not count, timeouts
                       mid-stream and before a stream, a job ended
                       as missing and a stream ended short by the
                       next job of its input while a job of the
                       other direction waits, each case led by
                       either direction; every job's DROPPED and
                       DROP_COUNT against the model
top_robust_events      800 random jobs of both directions, each     aborts,
                       drawing one event: an abort in the queue,    timeouts,
                       at its descriptor read, in the weight        cut streams,
                       path, mid-stream or after its stream, an     stale beats
                       abort mid-stream or before its stream
                       with the rest sent after its completion,
                       a timeout mid-stream or before its stream,
                       a stream cut short or missing, or a bad
                       descriptor; stale beats on both inputs,
                       held outputs and a held completion ring
                       (section Events among random jobs)
top_abort_first_re     ABORT swept cycle by cycle over 0 to 24      abort at the
                       cycles after the first 1, 2 or 3 beats of    first RE
                       an uplink 48x4 job whose weights are
                       built, its rest then discarded, a downlink
                       job behind it each time
top_abort_stream       with the watchdog off, for a first job of    abort ends
                       each direction: an abort 50 cycles after     the stream
                       its descriptor read of a job whose stream
                       never comes, with a job of the other
                       direction or of its own behind it; an
                       abort inside an uplink RE, whose rest,
                       beats without a start of job and a later
                       start of job naming it must be discarded;
                       an abort in the queue with the stream late
                       or never sent; late streams after the
                       job's completion among beats of ended
                       jobs; the jobs behind an abort mid-stream
                       and before a late stream equal bit for bit
                       to a run without the abort
=====================  ===========================================  ==============

In top_same_cycle the two requests of a row of the Interface chapter's
table (section Registers) cannot be seen to meet at the ports, because the
events inside the block (an increment, a done event, a timeout) follow
their port events by delays that the chapter does not give. The test
therefore sweeps each request over every cycle around the event and judges
the outcomes together. The first DROP_COUNT read (by its setup phase) that
sees a dropped beat must come exactly one cycle after the first
COUNTER_CLEAR (by its access phase) that loses it, since both rules name
the cycle of the increment. A W1C in the cycle before ERROR shows on
``o_irq`` must leave the bit set. Every ABORT outcome must change exactly
once along its sweep, from ABORTED to OK or TIMEOUT, be ABORTED up to the
last record response or input beat that the job still needed, and be OK
from the first cycle in which the completion write is valid. The rest of
the stream of a job aborted before its timeout's cycle must be discarded,
and only after an abort in that cycle, the last that wins, dropped and
counted. The test prints the delays it found. They moved by one or two
cycles between two versions of the RTL, and the rules held on both.

Cover points
~~~~~~~~~~~~

Each of these is reached by the test named:

* back-to-back jobs of both directions and a switch in each direction
  (top_ul_dl_mix, top_sizes);
* a band-edge frequency block and a short last time block (top_ul_64x16,
  top_linerate_slot);
* a normalization exponent that changes by one between neighbouring blocks
  (top_dl_small, top_dl_64x16);
* every malformed-descriptor rule of the interface specification
  (top_faults);
* beats dropped by job number for a job without a stream, and the
  ``DROPPED`` flag on the next job (top_faults);
* a poisoned block from SLVERR and from DECERR (top_faults);
* dead layers in both directions, retried and failed decompositions
  (top_faults);
* clipped samples on both inputs, short and overlong symbols (top_faults);
* a reset between the beats of an RE, and the drop of its remainder
  (top_reset_mid);
* H reads split at a 4 KiB boundary (every test places H off the 4 KiB grid);
* read latency up to 40 cycles with ready and valid gaps, and output
  back-pressure (every test but the two throughput tests);
* every value of M, K, nb and nt and every direction and algorithm pair
  in one run (top_sizes_100, which fails if one is never reached).

Results
~~~~~~~

Every top-level test in the table below passes on the integrated top with
the seeds in the test list. The table gives the simulated cycles and the
CPU time of one run, without the build of the top, which takes about seven
minutes. Each row was measured by
``make test-<name>``, on a machine shared with other jobs, on the RTL
with the uplink layer gains.

==================  ======  ===========  ========  ===========================
Test                Result  Cycles       CPU (s)   Measured
==================  ======  ===========  ========  ===========================
top_regs            pass    1,307        0.3
top_ul_small        pass    2,217        0.7
top_ul_64x16        pass    6,002        1.8
top_dl_small        pass    1,883        0.6
top_dl_64x16        pass    4,430        1.3
top_ul_dl_mix       pass    12,288       3.7       ZF residual on 3 blocks,
                                                   24 probe REs
top_reset_mid       pass    4,840        1.3
top_reset_short     pass    805,671      112       RTL with the one-edge
                                                   reset fixes, 24 resets
top_sizes           pass    42,078       11.1      ZF residual on 2 blocks,
                                                   20 probe REs
top_faults          pass    9,329        2.5       9 unfaulted jobs identical
                                                   to the fault-free run
top_precode_207     pass    54,711       8.7       present RTL, 45,996 cycles
                                                   to the first time block
                                                   (limit 54,000)
top_linerate_slot   pass    221,765      35        present RTL, 46,200 REs in
                                                   175,559 cycles, 0 stall
                                                   cycles
top_abort_switch    pass    15,846       2.4       RTL of ``c022871``, the
                                                   aborted job's 74 REs
                                                   exact, 4 followers
                                                   identical to a fault-free
                                                   run
top_watchdog        pass    33,110       4.9       present RTL, completion
                                                   4,776 cycles after the
                                                   last input beat
top_short_stream    pass    19,473       5.7
top_errors          pass    24,381       4.8
top_sizes_100       pass    155,347      40        every value reached, ZF
                                                   residual on 118 blocks
top_sizes_500       pass    759,498      194       ``make test-long``, ZF
                                                   residual on 575 blocks
top_robust_shardN   pass    461,946 to   102 to    1,250 jobs each, N = 0 to
                            470,130      118       7
top_robust          pass                           10,000 jobs of the eight
                                                   shards
top_num_ul          pass    55,738       17        see below
top_num_store       pass    200,694      49        see below
top_num_dl          pass    24,151       6         see below
top_dl_direction    pass    30,660       10        136 jobs, words and
                                                   records equal the model's
top_dlcol_faint     pass    88,890       18        RTL with the column tests,
                                                   379 jobs, 134 weak columns
top_dlcol_ordinary  pass    140,575      23        RTL with the column tests,
                                                   576 jobs, none excluded
top_accuracy        pass    242,523      128       worst layer -68.3 dB at
                                                   10^3, -45.2 dB at 10^5
top_gain            pass    47,714       19        58 carried gains, ties and
                                                   both rails in 154 jobs
top_narrow_blocks   pass    210,870      32        present RTL, 1,328 visits
                                                   of 41 cycles, the 32 into
                                                   the second bank included
top_apb_strobes     pass    5,783        0.9       RTL of ``c022871``, 208
                                                   partial writes
top_idle_drop       pass    1,843        0.4       present RTL, 24 beats
                                                   dropped
top_ring_control    pass    17,666       4.5       present RTL, 16 jobs, the
                                                   fetch held at 2 of 4
top_desc_garbage    pass    10,673       2.2       present RTL, 8 jobs
top_watchdog_cycle  pass    30,726       4.4       RTL of ``c022871``, ABORT
                                                   wins up to 1,003 cycles
                                                   after the last RE with a
                                                   limit of 1,000, the late
                                                   beats counted only from
                                                   1,003
top_watchdog_late   pass    24,271       4.0       present RTL, an RE taken
                                                   in up to 1,002 cycles
                                                   after the last output RE
                                                   saves the job at a limit
                                                   of 1,003
top_robust_events   pass    1,158,235    168       RTL of ``c022871``, 800
                                                   jobs, 205 ABORTED and 72
                                                   TIMEOUT, see Events among
                                                   random jobs
top_pack_shapes     pass    213,533      31        RTL of ``c022871``
top_issue_tags      pass    12,056       1.8       RTL of ``c022871``
top_same_cycle      pass    109,876      16        RTL of ``c022871``, the
                                                   last abort that wins 571
                                                   cycles after the last
                                                   input beat, its late
                                                   beats counted
top_cancel_h_read   pass    24,051       3.3       RTL of ``c022871``
top_dlcol_own_diag  pass    41,104       5.7       RTL of ``c022871``
top_drop_abort      pass    29,282       4.1       RTL of ``c022871``,
                                                   DROP_COUNT 1 to 59 per
                                                   case, all exact
top_abort_first_re  pass    120,935      17        RTL of ``c022871``, 75
                                                   aborts
top_abort_stream    pass    51,166       7.0       RTL of ``c022871``, 20
                                                   cases; the RTL of
                                                   ``f9301f7`` gives no
                                                   completion of the first
                                                   job in 30,000 cycles
regs_header         pass                           170 comparisons, no
                                                   mismatch
==================  ======  ===========  ========  ===========================

Beyond the fixed seeds, seeds 100 to 115 of top_sizes, top_faults,
top_ul_dl_mix, top_dl_64x16, top_reset_mid and top_ul_64x16 were run once
and all passed.

top_reset_short also passed with seeds 92 to 99. Before the one-edge reset
fixes it stopped at its third cut, a reset of one edge in the uplink
stream, on ``a_group_in_reset`` in lm_array. With the assertions off, a
beat of the cut job left 12 cycles after the reset edge on seeds 91 to
98. With the array fixed alone it stopped one edge after that reset on
``a_filt_on_time`` in lm_ingress_fifo.

Random sizes
~~~~~~~~~~~~

``top_sizes_100`` and ``top_sizes_500`` count the jobs that reach each
value of M, K, nb and nt and each direction and algorithm pair, sampled
from the descriptors as written to the ring, and print the counts like a
covergroup report. For each field half of the draws take a legal value that
no job has reached yet, and the rest are uniform, so 100 jobs reach every
value while most jobs stay fully random. Each job must also get status OK
from the model, because a shape that the block refuses would leave its
outputs unchecked.

Robustness shards
~~~~~~~~~~~~~~~~~

``make test`` runs all 10,000 jobs of the robustness case in eight shards
of 1,250 that run in parallel. Batch b of a shard (25 jobs) reseeds the
random stream with the shard's first seed plus b, so shard N draws from
seeds 1600 + 50N to 1649 + 50N, and the shards never repeat a batch. Each
shard prints its jobs per condition and per status code and a total line.
``top_robust_shardN`` checks that run, and ``top_robust`` checks all eight
and adds them up. A shard runs in a make rule that always succeeds and
keeps the exit code, because a failed shard would otherwise keep make from
running ``top_robust`` at all.

The eight shards gave these totals (``make test-top_robust`` on the
present RTL, inside one ``make test`` run with eight jobs at once):

=====================  ======
Condition              Jobs
=====================  ======
none                   4,971
rank-deficient H       546
all-zero layer column  523
clipped samples        549
singular ZF Gram       581
short symbol           594
overlong symbol        595
SLVERR on an H fetch   515
malformed descriptor   560
dependent columns      566
=====================  ======

A dependent-column job makes one layer an exact or near copy of another,
over 1, 4, 16, 64, 256 or 1,024 (near copies only up to 16), in either
direction and with ZF, RZF or MMSE. Its status is checked against the
model's record, whether the block retries or not. Of the 10,000 jobs,
9,440 completed OK and 560 MALFORMED, none hung, every status equalled
the model's, and all 4,971 unfaulted jobs were identical to a fault-free
run. The shards took 1,189 s of CPU in all and at most 168 s of wall
time. On 2 cores they take about 8 minutes.

Events among random jobs
~~~~~~~~~~~~~~~~~~~~~~~~

``top_robust_events`` runs random jobs of both directions and all three
algorithms, up to 64x16 and 14 symbols, in batches of 4 to 20 jobs and two
closing jobs, one of each direction, that take the dropped-beat records the
batch leaves. Each job draws one event: an abort in the queue, at its
descriptor read, in the weight path or mid-stream, an abort once its whole
stream is in, an abort mid-stream or before its stream whose rest comes
after the job's completion, a watchdog timeout mid-stream or before its
stream, a stream cut short by the next job's start of job or missing
altogether, a malformed or unreadable descriptor, a pause in its stream
shorter than the limit, or nothing. Cuts may fall inside an uplink RE.
Between jobs, beats that name an ended job or carry no start of job arrive
on either input, and ABORT is written for job numbers that are not in the
queue. Memory timing, output back-pressure and holds of up to a third of
the limit, the watchdog limit (off in one batch of five, whose pauses then
run to 9,000 cycles) and interrupt coalescing are drawn for each batch.
Every fourth batch stops taking completions until the four-entry ring is
full and the jobs behind it have finished, aborts those jobs, which must
keep status OK, and holds them past the limit, while a job behind them
with a stopped stream must time out only a whole limit after the ring is
released. Batch b reseeds with the seed plus b, and the test prints each
batch's plan and the cycle of every abort.

The test tells the model the status of every aborted or timed-out job and
where its stream ended, so DROP_COUNT and every other job are compared
exactly. A job aborted before its stream takes its input's record where
ingress ends it, at the later of the abort and ingress reaching it, which
the ports do not show. The model is given the beats its input had taken at
the ABORT write, less the two that the input buffer may hold, and by the
job's completion (by 16 cycles after the abort when every job ahead of it
had completed). Stale beats dropped between the two leave DROPPED of that
job and of the next job of its input open. An aborted or timed-out job must
give the model's beats up to some point and zero beats with the aborted
flag after it, no beat at all after an abort that came before its stream,
at most the REs it took before an abort, and one RE out for every RE it
took before a timeout. A timeout's completion must come at
least the limit after the job's last RE in or out, counting an output RE
from its first cycle on the port. The upper bound we check is loose (twice
the limit and 3,000 cycles) because later blocks of the job and its
cancelled weight path may still delay the completion. After each batch
STATUS must read idle, PROGRESS 0, DESC_HEAD and CPL_HEAD the ring tail, and
ERROR must have been seen exactly in the batches with an error completion.
Decomposition and build cannot be told apart at the ports, so an abort in
the weight path is only sorted by the H reads and by ``PROGRESS``.

``make test-top_robust_events`` runs 800 jobs from seed 81 (batch seeds 81
to 167) in 1,158,235 cycles. On the RTL of ``c022871`` the jobs drew 400
without an event, 45 aborts in the queue, 15 at the descriptor read (23
aborts in all landed while a descriptor read was under way), 36 in the
weight path, 43 mid-stream and 34 after the whole stream (all took effect),
16 aborts mid-stream and 16 before the stream whose rest came after the
completion, 59 timeouts mid-stream and 13 before the stream, 41 cut and 23
missing streams, 14 malformed descriptors, 12 descriptor read errors and 33
aborts of jobs waiting for ring room. They completed 497 OK, 205 ABORTED
and 72 TIMEOUT, and with 386 stale beats 146 jobs had DROPPED, while 62 had
it left open. Every other code, flag, output, record and counter equalled
the model or the event's rule. In the test's version before the abort ended
the stream, copies of the model that let an aborted job pass its
dropped-beat record on, that drop the RE a start of job cuts open instead
of completing it with zero lanes, or that let a job skipped by a newer
start of job leave the record to the named job, and a copy of the testbench
that expects the zero-block bit on aborted REs, each failed the default
run. These are deliberate test bugs in copies outside the repository.

While the test was being written, a run with seed 16000 stopped at cycle
579,221 on the top's assertion that a weight bank is never opened and freed
in one cycle, two cycles after an ABORT of an uplink job whose first beats
had just been taken. The present version draws its batches differently and
passes that seed, and ``top_abort_first_re`` repeats the failure in a few
seconds. It sweeps the ABORT cycle by cycle across the first RE of a job
whose weights are built and fails with the cut after half of the first RE
and the abort taking effect 7 cycles after that beat. With the assertion
switched off at run time in a copy of the testbench, all 75 cases of the
sweep pass, with the aborted and the following jobs equal to the model, so
at the ports the failure shows as the assertion only. The sequencer had
opened the bank of a job in the cycle in which its cancel freed that bank.
It now checks the cancel before it opens a bank (Microarchitecture chapter,
section Jobs and tags), ``make test-top_abort_first_re`` passes (75
aborts, 120,785 cycles), and seq_abort_head repeats the window in the
sequencer's own testbench, where ``a_open_free_apart`` and
``a_banks_agree`` in ``lm_seq`` also check it. A build of the RTL before
the fix still fails at cycle 5,901.

Weights read at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~

Both filters are linear, so the weights that a block applies can be read
back through the streams. On the uplink an RE whose antenna samples are
column ``j`` of the block's H comes out as column ``j`` of ``W H``, and an
RE with the sample 16384 on antenna ``a`` alone comes out as 16384 times
column ``a`` of W, both times ``2^out_shift``. On the downlink a symbol of
16384 on layer ``k`` alone comes out as 16384 times column ``k`` of P.
``top_num_ul`` and ``top_num_dl`` use this to judge the applied weights in
float64, after the harness has compared every output, record and
completion with the reference model bit for bit.

Each case is one block, sent as several jobs that differ only in the
output shift, and every job carries all the probe REs. Each entry is taken
from the job with the largest shift in which neither of its components is
above 30,000, so no reading is saturated and its rounding error is known
(half an output step per component). The uplink shifts are 13 and 7,
which suit ``W H``, and four shifts 6 apart for the impulses, the largest
of which puts the smallest possible row of W (norm ``1/||h_k||``) near
8,192. The downlink uses shifts 0 and -5. One more job at output shift
127 makes the egress shift left, so an output is 0 exactly when the stored
weight is 0. That is how we recognize an all-zero row or column.

The true SINR of uplink layer ``k`` is ``|(WH)kk|^2 / (sum_{j != k}
|(WH)kj|^2 + noise_var ||w_k||^2)``, where ``w_k`` is row ``k`` of W and
``noise_var`` the descriptor's noise variance in Gram units.

==============================================  ==============================
Check                                           Bound
==============================================  ==============================
uplink record value against the true SINR of    within 1 dB
the applied weights
uplink ``|(WH)kk - 1|``                         ``min(0.25, 1/sqrt(SINR))``
                                                with the true SINR
uplink ``W H`` from the impulses and H,         the rounding of both readings
against the columns of ``W H``
uplink layer, not dead, with all-zero weights   excluded (weak bit, value 0)
downlink power of column k of P, every layer    1 within 0.1 dB, and the layer
that is not dead                                not excluded
failed block                                    outputs 0 with the zero-block
                                                bit, record values 0
==============================================  ==============================

The cases run at 64x16, 16x4 and 8x2 in each direction, 12 blocks per
shape:

* MMSE with a loaded condition number of 10^4, 10^5 and 10^6, on
  ``U diag(sv) V^H`` channels as in the accuracy check
* ZF with a condition number of 10^4 and 10^6, the noise variance giving
  the best layer an SINR of 40 dB
* MMSE and RZF with two identical layers
* ZF with layer 1 equal to layer 0 divided by 16 or by 4, which the
  decomposition retries, and ZF with two identical layers, which fails
* RZF with layer 1 equal to layer 0 plus noise at 10^-3 and 10^-2 of its
  amplitude

The RZF regularization is 2e-4 of the largest Gram diagonal. A test also
fails if none of its blocks was retried or none failed.

``top_num_store`` runs the faint copies of the design review's SR-6: ZF
with layer 1 equal to layer 0 divided by 16, 32, 64 or 128, each channel
at a noise variance of 0 and of 1. There are six channels per divisor at
8x2, three at 16x4 and two at 64x16, 88 blocks in all. Without noise the
SINR rests on off-diagonal entries of ``W H`` far below the step of shift
13, so these jobs add the output shifts 19, 25, 31, 37 and 43. The checks
are those of the table above, except that ``|(WH)kk - 1|`` is only held to
0.25. A faint layer's row keeps the turn ``B_k / A_k`` of its measured
row, which can exceed ``1/sqrt(SINR)`` at such low noise, and the
numerics chapter only excludes a layer above 0.25. The test fails if no
block was retried or no faint layer was measured. It counts the faint
layers that are excluded, but every block of these channels fails the
first pivot check and the retry loadings leave every faint copy
measurable, so none is.

All three tests pass the comparison with the model and the float64 bounds:

=============  ==============================================================
Test           Result
=============  ==============================================================
top_num_ul     36 blocks, 242 live layers measured, 6 retried and 3 failed
               blocks. The worst SINR difference is 0.004 dB and the worst
               ``|(WH)kk - 1|`` is 0.44 of its bound.
top_num_store  88 blocks, 448 live layers measured, every block retried
               and no faint layer excluded. The worst SINR difference is
               0.004 dB and the worst ``|(WH)kk - 1|`` is 0.0018. On the RTL
               before the stored-row fix the test failed 21 checks at 8x2 and
               16x4, with a record of 90.0 dB for weights of 77.7 dB at its
               worst (8x2, divisor 64, noise 0).
top_num_dl     36 blocks, 242 live layers measured, 6 retried and 3 failed
               blocks. Every column power lies within -0.0004 to +0.0005 dB,
               and no layer is reported dead.
=============  ==============================================================

They were measured with ``make test-top_num_ul``, ``make
test-top_num_store`` and ``make test-top_num_dl``.

``top_dl_direction`` reads the precoder words themselves. A symbol of 1 on
layer ``k`` gives ``y = w_a[k]`` at antenna ``a``, which leaves the egress
unchanged when the output shift equals the antenna's exponent ``F``. Each
block therefore runs as one job per exponent that occurs among its
antennas, with the exponents taken from the model, and every word is read
from the job whose shift matches. The words, the block record and the
completion code must equal the model's, and the precoder in true units is
then judged like ``model_dl_direction``. The harness runs the job file
under its file-driven test ``top_num_dl``.

``top_dlcol_faint`` reads the words of 176 blocks with exact copies in
the same way, and the harness runs its jobs under the file-driven test
``top_dlcol_faint_jobs``. Besides the comparison with the model, the script
forms both column tests of the numerics chapter in float64 from the model's
accumulators and G^-1 (``b_k`` and ``S_k^2 / (g_k value_k)`` with ``|re| +
|im|``), and a column that the block excludes must fail one of them, while
a live column must pass both. A squared spread within 2^0.05 of
``DL_SPREAD_MAX`` is not called, because the block forms it in FP32. A
copy column may also be reported dead when its measured power is zero,
which the job's dead-layer flag must then show. The test fails unless
some column is excluded by each test alone.

======================================  ======  ========  =====  ======
Copy columns (layer 1)                  Blocks  Live      Weak   Dead
======================================  ======  ========  =====  ======
ZF, copy over 16, rescued by a retry    8       8         0      0
RZF 2^-15.5, copy over 1024             24      0         24     0
RZF 2^-20 to 2^-15, over 64 to 1024     72      16        54     2
RZF 2^-20 to 2^-15, over 1 to 4         72      33        39     0
======================================  ======  ========  =====  ======

Every live column keeps the direction bound and lies within 0.0002 dB of
unit power. Of the 134 weak columns (117 copies and 17 of layer 0, whose
column cancels in the same way), 76 have fewer than 7 bits and 58 are
excluded by the squared spread alone. The rescued copies reach a squared
spread of 2^33.6 and keep at least 10 bits.

``top_dlcol_ordinary`` runs 576 ordinary blocks as single-block jobs, each
with its own loading, under ``top_dlcol_ordinary_jobs``. None of their 5,616
live columns is excluded. The largest squared spread is 2^18.5 against
2^36 (RZF 64x16 at 10^5) and the fewest bits of a built column are 16
against 7, and every column keeps the direction bound by 38 dB.

Both tests were checked against planted faults in copies of the RTL, each
built and run alone:

=========================================  ====================  ==========================================
Fault                                      Test                  Result
=========================================  ====================  ==========================================
``DL_COL_BITS`` 1 (bits test off)          top_dlcol_faint       fails, a completion without WEAK
``DL_SPREAD_EXP`` 60 (spread test off)     top_dlcol_faint       fails, a completion without WEAK
both off                                   top_dlcol_faint       fails, a completion without WEAK
both off, in the model as well             top_dlcol_faint       fails, 28 copy columns above the bound
                                                                 and every column that the float64 tests
                                                                 exclude left live
``DL_SPREAD_EXP`` 16                       top_dlcol_ordinary    fails, a completion with WEAK
``DL_SPREAD_EXP`` 16, in the model as      top_dlcol_ordinary    fails, 1,355 columns of 162 blocks
well                                                             excluded
=========================================  ====================  ==========================================

Gate-level replay
~~~~~~~~~~~~~~~~~

The C++ testbench runs on a two-state build, so it cannot show an X. We
check the netlist of ``lm_top`` instead by replaying top-level tests on
it. ``make test-gate_top_ul`` and ``make test-gate_top_dl`` first run
top_ul_small and top_dl_small, with their seeds of ``make test``, on the
RTL with ``--port-trace``, and the harness writes every input and output
port once a cycle, just before the rising edge. The testbench
``tb_lm_top_gate`` then drives the netlist with those inputs in the
simulator, four-state, with the PDK's cell models and our macro models,
so every flop and RAM word starts at X. From the first reset edge on it
compares the valid and ready signals of AXI and the streams,
``o_pready`` and ``o_irq`` in every cycle, and the AXI, APB read and
stream payloads whenever the trace asserts their valid. An X where a bit
is compared fails. The RTL run was checked against the reference model
bit for bit, so a clean replay means the netlist's outputs match the
model too.

The replay does not react to the outputs. AXI latencies and back-pressure
come from the trace, so a netlist that is correct but a cycle later than
the RTL fails as well. ``make gatesim-top`` runs both tests one after the
other, because each needs 8 to 10 GB.

The top is laid out with its units and the array as blocks, and the
array with its four groups as blocks (Synthesis chapter, section
Hierarchical layout), so its final netlist comes in pieces.
``make synth SYNTH_TOP=lm_top SYNTH_BLOCKS="lm_seq lm_dma lm_regs_jobq
lm_ingress lm_egress lm_gram lm_chol lm_wbuild lm_wstore lm_array"``
gives the top's own cells with one cell for each of the ten blocks,
``make synth SYNTH_TOP=lm_array SYNTH_BLOCKS=lm_array_group`` gives the
array's input and output stages with one cell for each group, and
``make synth SYNTH_TOP=<unit>`` gives the netlist of every other block.
The replay reads the file ``blocks`` that synthesis writes beside the top
netlist, then the same file beside each block's netlist, and simulates
the top netlist together with the netlist of every block it finds, at
any depth. A top netlist without blocks is simulated alone.

=======================  ====================================================
Variable                 Meaning
=======================  ====================================================
``GATE_TOP_NETLIST``     The top netlist, ``build/synth/lm_top/lm_top.v``
                         unless given
``GATE_TOP_BLOCKS``      Its blocks, read from ``blocks`` beside it unless
                         given
``GATE_BLOCK_NETLISTS``  ``synth`` (the default) for
                         ``build/synth/<unit>/<unit>.v``, or ``routed`` for
                         the ``6_final.v`` of ``make pnr PNR_UNIT=<unit>``
``GATE_NETLIST_<unit>``  Another netlist for one block, such as a copy with a
                         planted fault
``GATE_BLOCKS_<unit>``   The blocks inside one block, where no file
                         ``blocks`` lies beside its netlist or its
                         synthesized netlist
=======================  ====================================================

Before the replays, ``dv/scripts/gate_wrapper.py assemble`` checks the
assembly and writes the list of netlists that the testbench reads
(``build/gate/lm_top.f``). It fails, and no replay runs, if a module is
defined twice among the netlists and the cell and macro models, if a
block has no netlist or no instance, or if a block instance, in the top
or in another block, has parameters, names a port that its block lacks,
or leaves an input port open or connects a port with a different number
of bits. We check this ourselves because the simulator keeps the last of
two definitions with only a warning, and leaves a port that is open or
connected to fewer bits at Z. On the assembly below it counted 14 block
instances of 11 blocks and 98,855 connected pin bits.

The replays were run on the RTL of commit ``6470d36``. The top netlist
is that of ``make synth SYNTH_TOP=lm_top`` with the ten blocks above
(675 cells), timed by the abstracts listed in the Synthesis chapter,
section Whole top. ``lm_array`` is its netlist of ``make synth
SYNTH_TOP=lm_array SYNTH_BLOCKS=lm_array_group`` on the same RTL (20,897
cells), and every other block is its netlist of ``make synth
SYNTH_TOP=<unit>``. The assembly holds 3,790,483 cells, 580,773 of them
registers. The four groups hold 2,061,968 of the cells. ``make
gatesim-top`` passed both replays in 6.5 minutes, of which the build of
the C++ harness took about 4.5 and each replay about one, with nothing
else large on the machine. The simulator's largest resident size was
8.3 GB (``/usr/bin/time -v``).

The same replays also pass on the routed netlist of the top's second
layout with the routed netlists of every block and group (``make
gatesim-top GATE_BLOCK_NETLISTS=routed`` with ``GATE_TOP_NETLIST`` and
``GATE_TOP_BLOCKS`` set, 1.9 minutes, 10.2 GB).

===========  ====================  ======  ===========  ======
Test         Run on the RTL        Cycles  Netlists     Result
===========  ====================  ======  ===========  ======
gate_top_ul  top_ul_small, seed 2  2,275   synthesized  pass
gate_top_dl  top_dl_small, seed 4  2,165   synthesized  pass
gate_top_ul  top_ul_small, seed 2  2,275   routed       pass
gate_top_dl  top_dl_small, seed 4  2,165   routed       pass
===========  ====================  ======  ===========  ======

No handshake or interrupt output was X after the first reset edge. The
AXI address, length and write data and the data, tlast and tuser of both
output streams were X in 39 to 1,291 cycles where their valid was low,
which the interfaces allow.

To see that the group netlists inside the array netlist are really
simulated, the flop behind ``o_filt_valid`` (``filt_stage_r[1]``) in a
copy of the ``lm_array_group`` netlist had its clock pin tied low, so
that it keeps its start value, and gate_top_ul ran with that copy
(``GATE_NETLIST_lm_array_group``). It failed with ``o_mant_tvalid`` and
``o_mlyr_tvalid`` at X from cycle 36 and 9,043 mismatches in all.

On the RTL of ``5db23a0``, with the 16 array rows as blocks of the top,
both replays also passed with the routed block netlists
(``GATE_BLOCK_NETLISTS=routed``, up to 9.4 GB).

The cells run without their specify blocks, so these runs say nothing of
timing. A register that reset misses is found only if its X reaches a
compared output within these two short jobs. The other top-level tests
and other seeds were not run at gate level.

Formal proofs
-------------

``make formal`` proves the job queue of ``lm_regs_jobq`` and the bank states of ``lm_wstore`` with
SymbiYosys and fails unless every task passes. It is not part of ``make test``. Each design has a
property module in ``dv/formal/`` that is bound into it and reads its internal nets, with the
properties as immediate assertions and the legal inputs as assumptions. The same properties are
written as concurrent SVA in a checker that the tests ``regs_jobq_sva`` and ``wstore_sva`` bind
into the simulation, where the assumptions are checked as assertions on the stimulus.

============  ==============================  ======  =====================================
Design        Properties                      Proof   Model
============  ==============================  ======  =====================================
lm_regs_jobq  ring order of allocation,       k = 1   full size (32 entries); decoder cut,
              issue and records; an entry     cover   its results assumed to name a
              issued and freed once; no       16      fetching entry; done events once per
              completion before both done             ready entry; write responses only
              events; a skipped or finished           for taken records
              oldest job issues at once
lm_wstore     writes to a filling bank,       k = 40  bank RAM read data cut; lm_wbuild
              reads from a reading bank,      cover   writes each time block once, word
              no read and write of one bank   16      first; lm_seq opens full banks, closes
              at once, one filling bank,              reading banks with no load in flight,
              legal transitions, close and            runs one load at a time and never opens
              free_job free the bank, no two          a bank that free_job hits in the same
              banks hold one (job, t)                 cycle
============  ==============================  ======  =====================================

Both proofs are unbounded (k-induction), and the cover tasks show that completions, skips,
timeouts, refills and frees are reachable within 16 cycles. The wstore window is 40 cycles
because a load is in flight for 36. ``wstore_sva`` drives lm_wstore with its own random model of
lm_wbuild and lm_seq, and ``regs_jobq_sva`` reuses the unit testbench of lm_regs_jobq.

Mutation tests
--------------

We check that the tests catch real faults by planting one-line faults in the RTL and running each
against a test that must fail. The faults are deliberate test bugs. They are kept in
``dv/mutants/mutants.tsv`` and applied only to copies of the repository, never to ``rtl/``.

``dv/scripts/mutants.py draw`` lists every line of the unit RTL that holds an operator from a fixed
list (``==``, ``!=``, ``<``, ``>=``, ``&&``, ``||``, ``&``, ``|``, ``+``, ``-``, ``~``, ``1'b0``,
``1'b1``, ``>>`` and ``+ 1``). Comments, declarations, port lists, assertions, code under
``ifndef SYNTHESIS`` and arithmetic inside brackets or between two constants are skipped. GNU
``shuf`` picks the lines of each class from a random stream made from the seed, so a draw can be
repeated, and a hash of the seed and the line picks one fault on each. A row holds the file, the
line number, the old and new text and the test that must catch the fault. Rows are only ever added,
and a line already in the table is never drawn again. Three options shape a draw: ``--exclude``
skips files that match a pattern, ``--every-unit`` first takes one line from each unit of a class
and draws the rest from the lines left, and ``--test`` names one test for all the new rows.
``--count`` is split evenly between control and datapath. When the rows that leave the table are not
split evenly, ``--class-count`` gives each class its own number of new rows instead.

``make mutants`` runs the rows of the units marked ``yes`` in ``dv/mutants/units.tsv`` against their
unit's own test, and a unit is marked in the landing where its own tests first pass. Each row is
copied to ``build/mutants/<id>/``, its old text is looked up within five lines of the recorded line,
and the mutated sources must elaborate in Verilator before ``make test-<test>`` runs. The unmutated
test runs first on its own copy and must pass. The target then reruns the eqy proof of every row
whose status names one (``make mutants-equiv``), so a change of the RTL that breaks an equivalence
fails the target.

============== ============================================ ==============
Outcome        Meaning                                      Fails the run
============== ============================================ ==============
killed         the test failed, its cycle watchdog included no
survived       the test passed                              yes, unless waived, equivalent
                                                            or a listed top-level survivor
does not build the mutated sources do not elaborate         no, the row is removed
line gone      the old text is no longer near its line      no, the row is removed
time-out       the wall-clock limit of the test was reached yes
crashed        the simulator or harness died on a signal    yes
============== ============================================ ==============

A survivor gets a new test or a proof of equivalence by eqy or mcy (status ``equivalent:`` with
the proof). At most two rows may be ``waived:``, each with a reason, and a row leaves the table only
as ``removed:`` when it does not build or its line is gone.

Unit rows
~~~~~~~~~

Every unit's tests pass, so every unit is marked ``yes``. The first draw (seed 20261220) gave 30
rows. m008 and m022 left as line gone when their lines were rewritten, and a second draw (seed
20261221) added m031 and m032 in their place.

When the units were changed to drive every output from a flop, most lines moved by more than the
five lines the run searches. We looked up each row's exact old text in its file and moved each unit
row to the nearest line that holds it. Two unit rows lost their text and were removed:

- m012, because ``o_axi_rready`` of lm_dma_read now comes from a flop
- m018, because the read step in lm_wbuild_build now adds ``HRD_TRIP``

A fourth draw (seed 20261223, ``--class-count control 1 --class-count datapath 2 --every-unit`` and
an ``--exclude`` for the files of every other unit) took one line each from lm_dma, lm_gram and
lm_wbuild, and added m053 (lm_dma_write), m054 (lm_gram_fill) and m055 (lm_wbuild_post). The table
was committed before these rows ran. m053 survived its first run and was proved equivalent with eqy
(see below), so no row is waived.

When the ingress took the shared skid buffer for its input slices, its seven rows moved two lines
down, and they were re-anchored in the table to the same text. The rows of lm_ingress moved again
with the per-input records of dropped beats, and m027 with the Gram diagonal, and they were
re-anchored the same way. m003 left as line gone, because beats dropped in the seek now go to the
record of their input and its line was rewritten. A fifth draw (seed 20261224, ``--class-count
control 1 --every-unit`` and an ``--exclude`` for the files of the other control units) took its
place with m056 (lm_ingress 357, ``&&`` to ``||``), and the table was committed before it ran.

The rows of lm_chol moved when zero blocks were made to leave lm_chol only after their last matrix
beat, and were re-anchored too. When lm_egress came to take its job view a set number of cycles
after it shows the job, its event block moved down 36 lines, and m031 was re-anchored from line 444
to 480 (and m034, a top-level row, from 446 to 482). The cancel check that lm_seq_filt now makes
before it opens a bank moved m009 from line 421 to 425. The abort rework of lm_ingress, which ends
an aborted job's stream at once and discards its late part, moved the ingress rows once more, and
they were re-anchored. m006 left as line gone, because its pad branch now tests ``cut`` (an abort or
``drop_r``) where it tested ``drop_r``. A sixth draw (seed 20261222, ``--class-count control 1
--every-unit`` and an ``--exclude`` for the files of the other control units and the weight build)
took its place with m057 (lm_ingress 461, ``&&`` to ``||``), and the table was committed before it
ran. On commit e718d02 every row holds its old text on its recorded line. We read each line in its context to check that the fault still changes the statement
it was drawn on, in particular the row adder of lm_array_row, now inside a group of the array
column, the diagonal registers of lm_gram, which now sends the unloaded diagonal, the counters of
lm_chol, the beat pushes, the drops of the other input and the job starts of lm_ingress, and the
event registers of lm_egress.

The table holds 31 unit rows, 15 control and 16 datapath. The last run of ``make mutants`` was the
one of ``.ci/run`` on commit e718d02 at four jobs. 27 rows were killed and the four equivalent rows
survived. Their four proofs passed, so the target passed. The table gives the lines of that run.

====  =========  ========  ==============================================  ==========
Row   Unit       Class     Line and fault                                  Outcome
====  =========  ========  ==============================================  ==========
m001  wstore     control   lm_wstore 228, ``==`` to ``!=``                 killed
m002  ingress    control   lm_ingress 269, ``==`` to ``!=``                killed
m004  regs_jobq  control   lm_regs_jobq_decode 236, ``1'b1`` to ``1'b0``   killed
m005  seq        control   lm_seq_fetch 237, ``+`` to ``-``                killed
m007  ingress    control   lm_ingress 437, ``&&`` to ``||``                killed
m009  seq        control   lm_seq_filt 425, ``1'b1`` to ``1'b0``           killed
m010  ingress    control   lm_ingress 672, ``<`` to ``<=``                 killed
m011  regs_jobq  control   lm_regs_jobq_counters 41, ``1'b0`` to ``1'b1``  killed
m013  ingress    control   lm_ingress 616, ``1'b0`` to ``1'b1``            killed
m014  ingress    control   lm_ingress 309, ``1'b1`` to ``1'b0``            equivalent
m015  regs_jobq  control   lm_regs_jobq_apb 233, ``1'b1`` to ``1'b0``      killed
m031  egress     control   lm_egress 480, ``1'b0`` to ``1'b1``             killed
m053  dma        control   lm_dma_write 165, ``+`` to ``-``                equivalent
m056  ingress    control   lm_ingress 399, ``&&`` to ``||``                killed
m057  ingress    control   lm_ingress 461, ``&&`` to ``||``                killed
m016  gram       datapath  lm_gram_energy 67, ``+`` to ``-``               killed
m017  gram       datapath  lm_gram_fill 180, ``1'b1`` to ``1'b0``          killed
m019  gram       datapath  lm_gram_fill 168, ``<`` to ``<=``               equivalent
m020  chol       datapath  lm_chol_intake 119, ``+`` to ``-``              killed
m021  wbuild     datapath  lm_wbuild_post 325, ``<`` to ``<=``             killed
m023  fp32_fma   datapath  lm_fp32_fma 122, ``<`` to ``<=``                equivalent
m024  chol       datapath  lm_chol_sched 108, ``&&`` to ``||``             killed
m025  fp32_fma   datapath  lm_fp32_fma 68, ``==`` to ``!=``                killed
m026  chol       datapath  lm_chol_sched 323, ``+`` to ``-``               killed
m027  gram       datapath  lm_gram 353, ``+`` to ``-``                     killed
m028  gram       datapath  lm_gram 336, ``&&`` to ``||``                   killed
m029  chol       datapath  lm_chol_drain 92, ``-`` to ``+``                killed
m030  chol       datapath  lm_chol_sched 196, ``1'b0`` to ``1'b1``         killed
m032  array      datapath  lm_array_row 204, ``+`` to ``-``                killed
m054  gram       datapath  lm_gram_fill 162, ``&&`` to ``||``              killed
m055  wbuild     datapath  lm_wbuild_post 117, ``1'b1`` to ``1'b0``        killed
====  =========  ========  ==============================================  ==========

Most kills are a mismatch against the model or a watchdog in the testbench. m016 and m054 are
caught earlier by concurrent assertions in lm_gram_energy and lm_gram_fill. m024, which only changes which context wins the lanes, is killed by the
decomposition test's check that an older matrix is never passed over. m057 turns a late beat that is taken, and every beat that is
not late, into a drop, and trips ``a_late_not_dropped`` in lm_ingress. m028 lets the diagonal
register of lm_gram take from its two queues while they are empty, and the Gram testbench fails on
a matrix beat for a block it never sent.

m053 counts the beats of a record down instead of up. The 2-bit count starts at 0 and the last beat
is 3, and WLAST is set for the next beat when the count plus one equals 3. Counting up, that happens
at a count of 2. Counting down it happens at -2, which is the same 2-bit value, so WLAST still comes
on the fourth beat. A completion is a single beat that starts with WLAST set, so it never looks at
the count. The proof (``dv/mutants/equiv/m053.eqy``) leaves the W state and the takes unmatched and
proves the partitions that read them with ABC's PDR. To check that it can fail, we ran it once
against a copy that adds 2 instead, and it failed on ``o_axi_wlast``.

Top-level rows
~~~~~~~~~~~~~~

The unit rows show that each unit's own test catches its faults. The rows
whose test is ``top`` ask whether the top-level tests alone would catch
them too. They came from a third draw (seed 20261222, ``--every-unit
--exclude 'rtl/lm_wbuild*' --test top``) and are m033 to m052, 10 in
control and 10 in datapath units, with at least one row in each of the
eleven units other than lm_wbuild. lm_wbuild is left out because it is
being redesigned and its lines will not last.

``make mutants-top`` runs them by hand, two rows at a time by default. Each
copy rebuilds the harness from the mutated RTL, at ``-O1`` and ``-O0``
to shorten the build, and runs every top-level test of ``make test``, 61
in all, in this order:

- the 16 tests of the top-level test list (top_regs to top_sizes_100)
- the seven structure tests (top_pack_shapes to top_swap_reset)
- the six interface tests (top_apb_error_phase to top_other_input_drop)
- the seven checks of what a user relies on (top_narrow_blocks to
  top_watchdog_late), then the abort sweep top_abort_first_re
- the script tests top_num_ul, top_num_store, top_num_dl,
  top_dl_direction, top_accuracy and top_gain, which run the same harness
  and compare every job bit for bit
- the tests of the array column, the Gram diagonal, the dropped-beat
  records and the stream after an abort (top_column_stress,
  top_dlcol_own_diag, top_drop_abort and top_abort_stream)
- the downlink column tests top_dlcol_faint and top_dlcol_ordinary
- the resets of one to twelve cycles of top_reset_short, then the ports
  around resets of top_reset_ports
- the random events of top_robust_events
- the eight robustness shards, then top_robust, which adds them up

On the unmutated copy of the run of 22 December the build and the 60
tests took 9 minutes at two jobs on the shared machine. Of the 23 tests that joined
the list with the interface tests, measured alone on commit ``216aca8``,
a shard took about 95 seconds, top_narrow_blocks 68 and each of the
others less than a minute. top_robust_events takes 168 CPU seconds
(Results table).

The one top-level test left out is top_sizes_500, because the list
follows ``make test`` and that test belongs to ``make test-long``. It
repeats the random sizes of top_sizes_100 over more jobs and took 152
seconds alone. It would run on the unmutated copy and on every row that
survives, so it would add about 5 minutes to a run, which still fits in
the hour. ``--top-tests`` runs a subset of the list.

Make starts no further test after the first failure, so a killed row
usually costs a build and a few short tests. The unmutated copy runs
first and must pass every test. It is not in CI because every row needs
its own build of the top.

m037 and m038 were removed when their lines went (``head_known`` in
lm_seq_filt now also checks the cancel register, and ``read_busy_r`` is
gone from lm_wstore), and the lines of the other rows moved several times.
They were re-anchored each time to the nearest line that holds the same
text, and we checked that each is still the same statement. The text of
m039 also stands on line 571, in the reset branch of lm_ingress, and the
row is the one on line 651 that starts the next job. The line of m052 left
the five-line window when the pivot check gained its attempt count and
the first-attempt floor. The same branch, which sets ``at_least`` to 0 for
a negative pivot against a positive threshold, now stands on line 169, and
the row was re-anchored to it. No row was redrawn.

The rows were run against all 60 tests of the list of that time on 22
December 2026, on commit ``0c7e761``, with ``make mutants-top
MUTANT_ROWS=2 MUTANT_BUILD_JOBS=2 MUTANT_TEST_JOBS=2``, and again with the
same command on 4 January 2027, on the RTL of commit ``0aff528``, which
adds the register on the H read data of lm_wbuild and the reset chains of
the units in lm_top. The second run took 57 minutes beside the layouts.
In both runs the unmutated copy passed all 60 tests and every row was
found on its recorded line, 17 rows were killed with the failing tests of
the table, and m047 passed all 60 tests and is equivalent (below).
top_reset_ports joined the list after the second run, as its 61st test,
and has not run against the rows. Since ``0aff528`` the RTL has changed
only in lm_reset_chain and in the reset chains, tails and port gates of
lm_top, where no row stands. A row that ran two tests at a time can fail
both of them, and the table gives each failing test:

=====  =========  ==============================  ========  ==================
Row    Unit       Line and fault                  Outcome   Failing tests
=====  =========  ==============================  ========  ==================
m033   dma        lm_dma_write 133, ``&&`` to     killed    top_ul_small
                  ``||``
m034   egress     lm_egress 482, ``1'b0`` to      killed    top_ul_64x16,
                  ``1'b1``                                  top_dl_64x16
m035   ingress    lm_ingress 606, ``||`` to       killed    top_faults
                  ``&&``
m036   regs_jobq  lm_regs_jobq 434, ``&&`` to     killed    top_ul_small,
                  ``||``                                    top_ul_64x16
m039   ingress    lm_ingress 651, ``1'b1`` to     killed    top_ul_small
                  ``1'b0``
m040   regs_jobq  lm_regs_jobq 497, ``1'b1`` to   killed    top_ul_small,
                  ``1'b0``                                  top_ul_64x16
m041   regs_jobq  lm_regs_jobq_decode 219, ``<``  killed    top_ul_small,
                  to ``<=``                                 top_ul_64x16
m042   ingress    lm_ingress 312, ``1'b0`` to     killed    top_regs,
                  ``1'b1``                                  top_ul_small
m043   array      lm_array_cell 133, ``+`` to     killed    top_ul_small,
                  ``-``                                     top_ul_64x16
m044   chol       lm_chol_drain 160, ``==`` to    killed    top_ul_small
                  ``!=``
m045   fp32_fma   lm_fp32_fma 201, ``-`` to       killed    top_ul_small,
                  ``+``                                     top_ul_64x16
m046   gram       lm_gram 424, ``||`` to ``&&``   killed    top_faults
m047   sfu        lm_sfu 57, ``1'b0`` to          survived  none (equivalent)
                  ``1'b1``
m048   gram       lm_gram 342, ``1'b1`` to        killed    top_ul_small,
                  ``1'b0``                                  top_ul_64x16
m049   array      lm_array_row 130, ``||`` to     killed    top_ul_small
                  ``&&``
m050   chol       lm_chol 250, ``&&`` to ``||``   killed    top_regs,
                                                            top_ul_small
m051   sfu        lm_sfu 111, ``-`` to ``+``      killed    top_ul_small,
                                                            top_ul_64x16
m052   chol       lm_chol_pivot 169, ``1'b0`` to  killed    top_faults
                  ``1'b1``
=====  =========  ==============================  ========  ==================

The run took 34 minutes on the shared machine beside a layout, and 9 of
them went to the unmutated copy. Every killed row fails within the first
nine tests, so the tests further down the list change no outcome, and
m047 is equivalent.

m047 passes every top-level test, and an exhaustive sweep of lm_sfu shows
that it cannot change a result. ``halve()`` halves y by its exponent and
flushes it to a signed zero when the biased exponent is at most 1, and the
row changes only the value returned on that flush branch. FMA 3 and FMA 6
take ``halve()`` of y0 and y1 only for the inverse square root. lm_sfu
keeps no state but its pipeline, and every value an FMA takes belongs to
the same input as its valid bit, so what those FMAs see depends on the
operation and x of one input alone.

``dv/mutants/equiv/m047_sweep.sv`` runs lm_sfu in Verilator with every
FP32 x as an inverse square root, one a cycle, and counts the valid inputs
of FMA 3 and FMA 6 whose y0 or y1 has a biased exponent of at most 1.
Outside that branch it checks that the FMA takes the watched value with
its exponent one lower, and it checks that the results leave in order
with their own x in the tag, so no input can be skipped. ``make
mutants-sweep JOBS=3`` runs the 2^32 values in three parts and fails
unless every part ends on its summary line with exit 0. It is kept out of
``make mutants-equiv`` because of its run time. A side-by-side run of
lm_sfu and the mutated copy over both operations would be the more direct
check, but it measured 4.7 us an input against 1.3 us for the sweep, or
about 11 CPU hours for the 2^33 inputs. To check that the sweep can fail,
we ran it on a copy whose inverse square root seed exponent was 69 lower.
It found the branch taken on y0 and on y1 for 33,554,432 of the
41,943,040 values of x from 0x77000000 to 0x797fffff.

The sweep ran on 21 December 2026 on the RTL of commit ``815eaf7``.
lm_sfu, lm_fp32_fma and lm_sfu_table have not changed since, and lm_pkg
only in the array's constants, the diagonal beat, the register stages of
lm_top and the egress view's latency. Each of the three parts compared
all of its 1,431,655,765 or 1,431,655,766 results in order, FMA 3 and
FMA 6 took ``halve()`` once for every x, and the flush branch was never
taken on y0 or on y1. The run took 63 minutes on the shared machine. The
outcome agrees with the argument that drew the row. y0 is the seed,
whose biased exponent stays between 62 and 191, and y1 approximates
x^-1/2, which stays between 2^-64 and 2^64.

m052 lets a negative pivot pass against a positive threshold, which
happens only when rounding takes a pivot below zero. On the present RTL it
fails top_faults, the ninth test, on job 30, where the reference retries
the block and then fails its pivot (``RETRIED|PIVOT_FAIL`` expected) and
the copy flags the layer weak instead (``WEAK|OUT_SAT`` read). In the run
before, when every pivot was checked against its own diagonal, it passed
the first 16 tests and was first caught by top_num_ul, on the 8x2 ZF
block whose layer 1 is layer 0 divided by 4.

The ingress now has its own beat FIFO with a data RAM and a tag RAM, so
the proof of m014 was rewritten for it. It still uses a 4-entry FIFO and
leaves the pushed tag unmatched, so that every word of both RAMs is
compared with its write enable in view. In the last run the four proofs
took 4 minutes at three jobs on the shared machine, m019 the longest. At
one job beside the layout of lm_wbuild they took 12 minutes, m014 2
minutes, m019 9, and m023 and m053 under a minute each. The proof of
m014 also fails as it should on a copy in which the last-beat flag of a
data beat is wrong.

Coverage
--------

Line and branch coverage is measured in Verilator, because the simulator
counts neither. ``make coverage`` runs every SystemVerilog unit test in
Verilator and every test of the top-level harness on a build of the top
with coverage compiled in, on the seeds they use in ``make test``. Each
build counts lines (which include branches) and user cover points. A test
is counted as a top-level test if it names the harness as its binary or
passes it to a script, so new top-level and script tests are picked up
without a change to the coverage rules. The counts are merged, and a
summary per module and per unit, the cover points of the test plan and
annotated sources are written under ``build/coverage/``. A top-level test
that fails still leaves its counts, because they are saved on every exit.

In CI the target runs as ``make test coverage``. There ``make test`` runs
the top-level tests on the coverage build of the top, so the top is built
once and each top-level test runs once, and it starts the Verilator runs
of the unit tests in the same pool of jobs, beside the simulator runs of
the same tests. ``coverage`` then only merges and reports. The unit tests
do run twice, once in the simulator for ``make test``, which is
four-state and runs the SVA checkers, and once in Verilator for the
counts. The Verilator runs use a build folder of their own
(``build/coverage/units/``), so the two runs never share a generated file
such as the FMA vectors. Tests with the same top, sources and C flags
share one Verilator build, which takes the 43 unit tests from 43 builds
to 31. Run alone, ``make coverage`` runs every counted test itself.

The top is built once for all its tests. The array cells, the FMA cores
and the adder trees of the Gram MAC are instanced hundreds of times, and
with their counters compiled in the build of the top did not finish in 50
minutes. ``dv/coverage/lm_coverage_top.vlt`` therefore leaves those three
files out of the top's build only, and their figures come from the unit
tests of the array, the Gram, the FMA, the SFU, the decomposition and the
weight build. The top's C++ is compiled at ``-O1`` and ``-O0``.

These tests are not counted:

==============================  ==============================================
Tests                           Reason
==============================  ==============================================
top_robust_shard1 to 7          They repeat the jobs of top_robust_shard0 with
                                other seeds. Under ``make test coverage`` they
                                still run on the coverage build, but their
                                counts are not merged, and ``make coverage``
                                alone does not run them.
top_robust                      It adds up the logs of the shards and runs no
                                RTL.
model_*, regs_header            They run the reference model or read the
                                documents, not the RTL.
top_sizes_500                   It belongs to ``make test-long``.
gate_*                          They simulate netlists in the simulator.
==============================  ==============================================

The target fails when a unit is below 90 % of its lines or of its
branches, with the unit and top-level tests counted together. It also
fails when a counted test leaves no counts (it did not run, its build
failed, it crashed or it timed out), when a counted test fails and is not
a known issue, when a module is in no build, when a cover property is
never hit, when an exclusion matches nothing, and when a cover point of
the test plan is not shown. Exclusions are kept in
``dv/coverage/exclusions.txt``, one a line with its reason, and there are
none.

The cover points of the test plan (section Cover points) are listed in
``dv/coverage/cover_points.txt`` with the tests that reach them. Each line
says how the run shows the point: the test checks it and fails without it
(``checked``), the test's fixed stimulus holds it (``stimulus``), or a
line of the test's log shows it (a pattern). Every test named there must
be counted and must pass, and a pattern must match. The summary prints
each point with its tests, their results and the matching log lines.

The unit tests' Verilator builds are compiled at ``-O0``. At ``-O2``
all 43 took 5,430 CPU seconds, much of it in the large generated
functions of the testbenches (one file of the decomposition testbench
alone took 343 CPU seconds), while every unit test ran in a few seconds.
At ``-O0`` the same 43 took 1,225 CPU seconds, builds and runs together,
and gave the same counts but for ``lm_wstore``, whose RTL changed between
the two runs. Each Verilator build of a unit test deletes its precompiled
headers when it is done, because with them the 31 builds filled about
4 GB of disk.

We estimated the time of the CI run from the pieces, measured on the
shared machine with other jobs running (load 15 to 37 on 8 cores), in CPU
time, which such a load stretches less than the wall time:

=========================================  =============  ===============
Piece                                      CPU (s)        Wall, shared
=========================================  =============  ===============
coverage build of the top, and top_regs    220            2 min at 4 jobs
44 harness tests on that build             about 805      45 min with the
                                                          build, one at a
                                                          time
the other seven robustness shards          about 735      not run
43 unit tests in Verilator, ``-O0``        1,225          12 min at 3 jobs
report (merge, summary, annotation)        about 3        7 s
=========================================  =============  ===============

The check command took about 20 minutes on 8 cores before coverage was
added. The coverage build of the top replaces the ``-O2`` build, which
took about seven minutes, and the harness tests take somewhat more CPU
time on it (805 s for the 44 tests, against about 530 s in the results
table for the 29 of them listed there). With the 1,225 s of the unit
tests that is about 25 minutes of CPU more, spread over the 8 jobs of
``make test`` beside its other runs, while the longest chain (the build
of the top, then the longest top-level test) does not grow. The estimate
for ``.ci/run`` on a clean clone with 8 cores was therefore about 25
minutes, and about 15 minutes more than before on 2 cores. The measured
run below took 14 minutes on 8 cores. With 65 minutes of CPU time, a
machine of 2 cores should take about 35 to 40 minutes, which was not
measured.

The coverage rules above were last run by ``.ci/run`` on a clean clone
of commit ``78bfa6b`` with an empty ``HOME`` on 8 cores, where the whole
command (``make lint test coverage elab formal mutants portpaths``) took
14 minutes 9 seconds of wall time and 65 minutes of CPU time. A run on
``c7fe3f8``, with a layout of ``lm_wstore`` on the same machine, took 15
minutes 15 seconds and gave the same counts. ``make test`` gave
118 passed and 0 failed, with top_other_input_drop failing as a known
issue. Every unit was above the bar, and every cover point of the test
plan was shown:

==========  ========================  ========================
Unit        Lines                     Branches
==========  ========================  ========================
array       389 of 389, 100 %         158 of 158, 100 %
chol        607 of 611, 99.3 %        174 of 174, 100 %
dma         153 of 153, 100 %         52 of 52, 100 %
egress      185 of 189, 97.9 %        50 of 54, 92.6 %
fifo        45 of 45, 100 %           26 of 26, 100 %
fp32        91 of 91, 100 %           30 of 30, 100 %
gram        293 of 293, 100 %         108 of 108, 100 %
ingress     285 of 285, 100 %         85 of 86, 98.8 %
pipe        8 of 8, 100 %             2 of 2, 100 %
ram         19 of 19, 100 %           12 of 12, 100 %
regs        435 of 435, 100 %         144 of 146, 98.6 %
seq         359 of 365, 98.4 %        145 of 146, 99.3 %
sfu         272 of 277, 98.2 %        31 of 34, 91.2 %
skid        28 of 28, 100 %           10 of 10, 100 %
top         10 of 10, 100 %           6 of 6, 100 %
wbuild      1,471 of 1,474, 99.8 %    540 of 560, 96.4 %
wstore      213 of 215, 99.1 %        71 of 72, 98.6 %
all RTL     4,863 of 4,887, 99.5 %    1,644 of 1,676, 98.1 %
==========  ========================  ========================

No point needed an exclusion or a new test. ``top`` is ``lm_top`` itself,
which is mostly wiring. The lowest units are egress in lines and sfu in
branches, and the modules lowest in branches are
``lm_regs_jobq_counters`` and ``lm_wbuild_row`` (3 of 4 and 6 of 8),
``lm_wbuild_drain`` (22 of 26) and ``lm_wbuild_factor`` (39 of 44). The
five cover properties of the weight-store checker were hit 86, 7,896, 11,
751 and 34 times.

The points left were studied on the run before, by hand on the RTL of
commit ``5db23a0`` (4,619 of 4,643 lines and 1,576 of 1,604 branches),
and the rest of this section gives that study. The new points of the
weight build (``lm_wbuild_factor``, ``lm_wbuild_energy``) have not been
studied yet.

Nine of the 28 branches left are counted wrongly by Verilator 5.052. In a
function, the taken side of an ``if`` whose body is a ``return`` is never
counted, and the return after it is counted on every call, as a small
function built alone also shows. These are the 18-bit clamp and the int16
saturation of ``lm_egress`` (lines 172 to 191), the flush of ``halve()``
in ``lm_sfu`` (line 56) and ``sat16()`` in ``lm_wbuild_drain`` and
``lm_wbuild_row``. We ran copies of these four files with the functions
written with ``else``. There egress_random and egress_macros took each of
the four clamps of ``lm_egress`` more than 300,000 times, and
wbuild_random took both saturations of ``sat16()`` in ``lm_wbuild_drain``
(129 and 64 times) and in ``lm_wbuild_row`` (96,719 and 88,419 times).
sfu_vectors still never flushes in ``halve()``, as row m047 (section
Top-level rows) argues it cannot. The top-level tests were not rerun on
the copies.

These points cannot be reached, and are left in the counts:

- the ``default`` arms of the state machines of ``lm_wstore``,
  ``lm_wbuild_build``, ``lm_wbuild_measure`` and ``lm_wbuild_scale``,
  because every state that the registers can hold has its own arm
- the ``default`` of ``lm_sfu_table`` (line 217), which covers addresses
  0x40 to 0x7f, a reciprocal with the parity bit set that ``lm_sfu`` never
  forms
- the pad stages of ``lm_sfu`` (lines 272 to 276), of which there are none
  with ``SFU_LAT`` = 32 and ``FMA_LAT`` = 5, because the result is
  registered in stage 32 already
- the end of a fetch without a read ahead in ``lm_wstore`` (line 372),
  which needs a written slot of ``NFB_MAX`` or more

The rest can be reached but no test does. In ``lm_seq_filt`` the preload
of the next frequency block into an empty shadow set outside a swap (lines
480 to 485) is never taken, and in ``lm_seq_tagq`` no head tag is looked
up a second time (line 75). In ``lm_top`` no word 0 reaches the array in
the cycle in which a load is accepted (line 812). In ``lm_chol_pivot`` no
threshold is taken from a base with a zero exponent (lines 148 to 150 and
162 to 164). Counters never saturate in ``lm_regs_jobq``,
``lm_regs_jobq_counters`` and ``lm_ingress``. In the weight build a layer
that is not kept is never masked in ``lm_wbuild_drain`` (lines 79 and 80),
the alignment gap never exceeds ``ALIGN_MAX`` in ``lm_wbuild_scale`` (line
159), and eight waits are never taken: ``lm_wbuild_build`` on probe room
and on the output (lines 205 and 258), ``lm_wbuild_measure`` on the feed
and on the output (lines 161 and 175) and the last four states of
``lm_wbuild_scale`` (lines 214 to 229).

Known issues
------------

A failing test stays in ``make test`` and is listed in
``dv/tests/known_issues.txt``, so it is reported but does not fail the
run. The items below are weaknesses or checks that were not run.

=============================  ===============================================
Item                           Reason
=============================  ===============================================
Short stream before a job of   A job's stream ends early only at a start of
the other direction            job on its own input or at a watchdog timeout.
                               An uplink stream cut short and followed by a
                               downlink job therefore waits for the watchdog.
Narrow frequency blocks        A block boundary after a block of n REs stalls
                               the filter while the next block's weights load
                               from the single-port bank. top_narrow_blocks
                               offers uplink jobs of two time blocks back to
                               back once both banks are full and times every
                               block visit on the layer output. Every visit
                               took 41 cycles from one swap to the next, the
                               37 + S that the microarchitecture chapter
                               (section Loads and swaps) derives, at 64x16
                               and at 32x4 and for every nb from 1 to 16, the
                               visit into the second bank included. At the
                               line rate a visit of 41 cycles keeps up only
                               for n of 11 or more. For the 16-subcarrier
                               slot, 1,035 visits of 41 cycles and the 414
                               pass pairs come to 56,097 of 62,700 cycles,
                               and ``make test-top_linerate_slot`` on the same
                               RTL reports 0 stall cycles.
Coverage                       The array cells, the FMA cores and the Gram
                               adder trees are counted in their unit tests
                               only, because the top's build with their
                               counters does not finish. Robustness shards 1
                               to 7 are not counted.
Top-level mutation rows        ``make mutants-top`` runs every top-level
                               test of ``make test`` but not top_sizes_500
                               of ``make test-long``. Every killed row
                               fails within the first nine tests and make
                               then stops, so the later tests have run
                               against m047 alone. The 18 rows were drawn
                               with lm_wbuild left out, so none of them
                               lies in the weight build.
Sweep of m047                  The sweep covers the inverse square root
                               only. That the reciprocal never takes the
                               result of ``halve()`` and that lm_sfu keeps no
                               state but its pipeline was read from the RTL
                               and is not checked by the sweep.
Downlink column bits           The threshold of 7 bits of the built column
                               rests on the error of the accumulators
                               measured over the faint and retried copies of
                               the direction tests (0.41 LSB rms at K = 16),
                               not on a worst-case bound, which would need
                               about 13 bits. Columns that held their
                               direction with 4 to 6 bits are now excluded
                               (17 of 48 in model_dl_faint_direction).
Column weights in lm_wbuild    The spread test takes ``N_j`` from ``lm_gram``
                               on a bundle of its own, and
                               ``lm_wbuild_energy`` keeps the values in a
                               queue of 256 entries, sized by the H slots,
                               that ``make test-wbuild_random`` keeps full.
                               The pairing of a diagonal with its block rests
                               on both units sending and popping exactly one
                               per block, which assertions check by count and
                               block-last marker. A diagonal that reached the
                               wrong block in step would be found only by its
                               values, in ``wbuild_random`` and the top-level
                               downlink tests. A cancelled block leaves
                               ``lm_chol`` only after its last matrix beat,
                               so every block reaches ``lm_wbuild`` after
                               its diagonal (decomposition chapter), which
                               ``a_diag_ahead_of_block`` in ``lm_top``
                               checks in simulation.
Uplink gains in the array      Loads carry their layer gains down the array
                               column, and the output stage copies the
                               staged gains into the new weight set when the
                               swap reaches it. The weight store holds word 0
                               of every load until the swaps that the load
                               names are done. The array checks the order at
                               its input (``a_load_after_swap_done``,
                               ``a_swap_whole_set``) and in every group
                               (``a_load_after_reads``), the store's hold is
                               proved (``a_word0_after_swaps``), and
                               ``lm_top`` still follows each load's block in
                               simulation (``a_swap_whole_load``). The four
                               array tests expect every pulse exactly
                               ``ARRAY_SWAP_DONE_LAT`` (4) cycles after its
                               swap beat reaches the input, and a copy whose
                               pulse comes one cycle late fails all four.
                               Only array_order brings a load close enough to
                               its swap for ``a_load_after_reads`` to see a
                               load that overtakes a beat by one cycle. In
                               the other tests and at the top, loads trail
                               their swap by 5 cycles or more, so such a
                               fault passes there (see the planted faults
                               under Unit tests).
Layout                         On this RTL every unit, ``lm_array_group``
                               and ``lm_array`` meet both corners with no
                               routing violation (synthesis chapter,
                               sections Layout and Array row and array).
                               The whole top routes with 9 minimum-step
                               faults on M8 and misses setup at the slow
                               corner by 761.7 ps on the egress view into
                               ``lm_egress``, by 497.7 ps on the reset
                               through the port gate and by 282.7 ps on
                               the reset into a chain, and hold at the
                               fast corner by 119.4 ps on the reset
                               through the port gate (section Whole top), so ``make pnr`` fails
                               at its last layout. IR drop was not
                               analysed.
gate_dma                       Fails on the netlist of ``lm_dma`` at the
                               reset in the middle of the run, with four
                               outputs still high in its second cycle. The
                               testbench drives ``rst_n`` with a blocking
                               assignment at a clock edge, a race that the
                               netlist's flops lose and the RTL's win. With
                               non-blocking assignments it passes (synthesis
                               chapter, section Gate-level simulation).
Result bundle                  The results from ``lm_array`` to ``lm_egress``
                               are 3,102 bits wide (32 lanes of accumulators,
                               exponents and gains), a little over the 3,000
                               bits that the architecture names as the limit
                               for a bundle between blocks.
Dropped-beat records           Each input keeps its own record of dropped
                               beats, charged to the next job of that input
                               (interface chapter, section Jobs on the
                               stream). top_robust has no aborts or
                               timeouts. top_robust_events checks the
                               records across aborts, timeouts and cut
                               streams with exact DROPPED flags and drop
                               counts, beside top_drop_abort,
                               top_pack_shapes, top_other_input_drop and the
                               ingress tests. Where a test does not tell the
                               model where a timed-out job's stream ended
                               (top_pack_shapes), DROPPED of the next job of
                               that input is not checked. Where stale beats
                               fall between an abort before a stream and the
                               point, not seen at the ports, where ingress
                               ends that job, top_robust_events leaves
                               DROPPED of the job and of the next job of its
                               input open (62 of 800 jobs).
Logic between blocks           ``lm_top`` holds register stages on the job
                               events of ``lm_ingress`` (1) and ``lm_egress``
                               (2), the egress credit (2), the time block
                               full (1) and the egress view (1 each way).
                               The events of ``lm_wbuild`` and the record
                               response join neighbours and pass no stage.
                               In the top's floorplan (``syn/top_place.tcl``)
                               the job control stands at the array's input
                               end, so every narrow bundle without a stage
                               runs at most about 0.9 mm between its blocks:
                               the cancel and drop bits, the ingress view,
                               and the beat tags, FIFO level and issues
                               between ``lm_ingress`` and ``lm_seq``, for the
                               reasons that the Microarchitecture chapter
                               gives (section Bundles between units). The
                               distances are gaps between block edges from
                               the abstract sizes, and wires run longer (the
                               block token about 1.1 mm, because the pins of
                               ``lm_gram`` sit on its far edge).
                               top_watchdog bounds the timeout from below
                               only, and top_watchdog_cycle and
                               top_watchdog_late check its exact cycle.
Sequencer credit return        The interface and Microarchitecture chapters do
                               not say how soon a returned egress credit lets
                               a waiting head issue. The seq tests allow 3
                               cycles from the pulse to the issue at the
                               sequencer's output, and the RTL takes exactly 3
                               in every wait they time (81 in seq_wide, 81 in
                               seq_wide_credit).
Probe read latency             The probe's own tests run at both ``HRD_LAT``
                               and ``HRD_TRIP``. Their H store stand-in grants
                               reads in random cycles, not in the cycles that
                               the build's reads leave free, and that
                               ``lm_wbuild`` gives the probe ``HRD_TRIP`` is
                               checked only by wbuild_random and the top-level
                               tests. A copy of the probe left at its default
                               ``HRD_LAT`` failed wbprobe_trip_random at the
                               first block and passed wbprobe_random, and a
                               copy one cycle later than its ``READ_LAT``
                               failed both.
Gate-level run of the top      ``make gatesim-top`` joins the top's netlist
                               with the array's netlist, its four group
                               netlists and every unit's own netlist. On
                               ``a6f7dc1`` one small uplink and one small
                               downlink job pass from X with the
                               synthesized top and blocks, and on
                               ``6470d36`` also with the routed ones. It
                               was not run on this version's netlists or
                               layouts. No other top-level test runs at
                               gate level.
Interface rules at the top     The last row of the table of two requests in
                               one cycle, a status event for a job whose
                               completion record is issued in that cycle or
                               earlier, is checked only by regs_jobq_basic,
                               because we found no status event that the
                               ports can make arrive after a job's last done
                               event. top_same_cycle places the other
                               requests against the port events around them,
                               not against the events inside the block.
Egress credit margin           The staged egress view lengthens the credit
                               round trip to 32 cycles, and
                               ``EGRESS_CREDITS`` is 32, so the line rate
                               holds with no credit to spare.
                               top_linerate_slot reports 0 stall cycles on
                               this RTL, and any further stage on that loop
                               needs a deeper egress FIFO.
Array reset wave               Each group leaves reset from a register of
                               its own, which powers up random. The groups'
                               assertions are held off only by that
                               register, so in simulation it starts in
                               reset (a start value that synthesis does not
                               read). Without it every top-level test
                               fails at cycle 0 on ``a_drain_lane_free``.
                               The gate-level run of the top starts that
                               register from X and passes.
Completion flags width         ``stat_flags_t`` in ``lm_pkg`` is 17 bits
                               (five reserved), while the flags field of a
                               completion record is 16 bits. ``lm_regs_jobq``
                               writes the flags into bits 16 to 32 of the
                               record and then sets bit 32 to the ring
                               index, so the top reserved bit never reaches
                               memory. No record is wrong while the reserved
                               bits stay zero. A struct of 16 bits would
                               also narrow the status-event bundle to 22
                               bits.
Aborts at ingress              The cycle at which an abort ends a job's stream
                               at ingress is not seen at the ports, and the
                               beats of the job that wait in its input buffer
                               at that cycle, at most two, are discarded with
                               the rest of its stream (interface chapter,
                               section Jobs on the stream). Besides the
                               DROPPED flags above, the random and packed
                               tests therefore bound the REs of a job aborted
                               in its stream from above only, whether or not
                               the outputs were held back before the abort.
                               top_abort_first_re keeps the outputs ready, so
                               ingress takes each beat out of the input buffer
                               soon after the port takes it. The test allows
                               the outputs of one beat fewer than the port
                               took when the abort comes within 4 cycles of
                               the last beat, and expects the outputs of every
                               beat otherwise. No test checks that the outputs
                               of no more than two beats go missing where the
                               outputs were held back. That discarded beats
                               keep the watchdog quiet for the job that
                               ingress waits for is checked by
                               ``a_late_is_progress`` in lm_ingress, and no
                               test discards a long stream under a watchdog
                               limit. No test aborts a job whose descriptor
                               read then fails.
One-edge resets in the         ``disable iff`` in the simulator sees a reset
simulator                      released at the same edge, so array_reset
                               moves ``i_rst_n`` one time unit after the
                               clock edge. The top-level harness runs in
                               Verilator, where top_reset_short fails on
                               the earlier RTL at the one-edge resets.
Register arrays in lm_chol     ``broadcast_r`` (4 x 1,024 bits) and the pivot
                               thresholds (2,048 bits) are flops with several
                               write ports, within the 4,096-bit limit but not
                               behind a wrapper.
=============================  ===============================================
