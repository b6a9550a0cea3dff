Microarchitecture
=================

The block has two halves that meet at a two-bank weight store. The weight
path (``lm_seq`` fetch, ``lm_dma``, ``lm_gram``, ``lm_chol``,
``lm_wbuild``) turns every coherence block's channel estimate into a
filter in the bank that is being filled. The stream path (``lm_ingress``,
``lm_array``, ``lm_egress``) filters REs with the bank that is being read.
``lm_regs_jobq`` holds the jobs, and ``lm_seq`` keeps both halves busy and
in order. Types and fixed latencies are in ``rtl/lm_pkg.sv``.

Every unit is laid out as a block of its own, and the array's groups of
four rows are blocks inside ``lm_array``. Every output of a unit leaves a
flop, no path runs from an input port of a unit to one of its output
ports, and every loop between units is closed by credits or a handshake. Where two streams
must meet in a fixed cycle relation, the relation is checked where they
meet and the skew between their paths is a named package constant.

Jobs and tags
-------------

A job's tag is its queue entry, and entries are taken in ring order, so
tag = ring index mod 32. The table of the 32 entries stays inside
``lm_regs_jobq`` and no other unit sees it whole. A unit gets the job
fields it needs in one of three ways: through a read port of the table,
with the work it receives (the weight-path token), or from the two bit
vectors that every unit may see, ``cancel`` (aborted, timed out or stream
ended short) and ``drop`` (timed out, its remaining input beats are
dropped).

A read port takes a tag and returns the entry ``TAB_LAT`` (1) cycle later.
The requester drives the tag from a flop, and in cycle n+1 the port shows
the entry as it stood in cycle n, with the tag echoed in ``job``. The
fetch port returns the whole entry (``job_entry_t``: state, shape
``job_cfg_t``, loading terms ``job_load_t`` and addresses ``job_addr_t``).
The four view ports return the state and the shape (``job_view_t``).

================  ==============  ==========================================
Port              Requester       Used for
================  ==============  ==========================================
fetch             ``lm_seq``      the job that the fetch walk starts
``VIEW_INGRESS``  ``lm_ingress``  the job that the ingress walk waits for
``VIEW_HEAD``     ``lm_seq``      the shape of every tag entering the tag
                                  queue
``VIEW_NEXT``     ``lm_seq``      the job of the next full bank
``VIEW_EGRESS``   ``lm_egress``   ``out_shift``, K and M of a result
================  ==============  ==========================================

A walker that moves on sees one more response for the tag it left, so
every requester uses a response only when the echoed tag is the one it
wants. For example, when the ingress walk moves from tag 4 to tag 5 in
cycle n, the port still shows tag 4 in cycle n+1, and ingress acts on the
entry of tag 5 from cycle n+2.

The fetch walk of ``lm_seq`` and the ingress walk each keep their own
pointer. They wait while the entry is ``JOB_EMPTY`` or ``JOB_FETCH``, skip
``JOB_SKIP`` entries (malformed or unreadable descriptors) and work on
``JOB_READY`` entries. An entry keeps its old job until its completion is
written, so a walk that has gone round the ring can meet the previous
occupant of a tag. Ingress therefore takes an entry only when its job
number is the one it expects next.

An entry is freed when the write of its completion record is
acknowledged, which is after every walker has passed it. In the next
cycle, the first in which the entry is empty, ``lm_regs_jobq`` pulses
``o_retire_valid`` with the tag in ``o_retire_job``. From that cycle on a
read of the tag may show the next occupant. The fetch walk clears the
state it keeps per tag on this pulse, so it need not scan the states of
all 32 entries.

The fetch walk reads a job's entry when it starts the job and fills the
``cfg`` field of every block token (``blk_cfg_t``: direction, algorithm,
M, K, nfb, job number, loading terms and record base) from it.
``lm_gram``, ``lm_chol`` and ``lm_wbuild`` take every job field from the
token of the block they work on and pass the token on unchanged apart from
the fields they fill in (``s``, ``poison``, ``dead_mask``, ``retries`` and
``failed``).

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
freed when its last RE has been issued, as always. The free follows the cancel bit
itself, while the filter sees the head job's cancel a cycle late, so ``lm_seq`` also
checks the cancel bit before it opens a bank and never opens one for a cancelled job.
Otherwise an open and a free could reach a full bank together, and the store lets
the free win. On the stream, an aborted job's REs still pass and come out as zeros
with the aborted flag.

Weight path
-----------

=======================  ============================================
Step                     Interface
=======================  ============================================
fetch request            ``lm_seq`` to ``lm_dma``: address, beats,
                         slot; token (``blk_info_t``, with the job's
                         ``cfg``) to ``lm_gram``
H beats                  ``lm_dma`` to ``lm_gram``, slot and index,
                         in order, with back-pressure
matrix                   ``lm_gram`` to ``lm_chol``: 136 beats in
                         row order, FP32 complex, token on the first
inverse                  ``lm_chol`` to ``lm_wbuild``: 136 beats,
                         same format
unloaded diagonal        ``lm_gram`` to ``lm_wbuild``: 16 values
                         ``N_j`` (FP32) per block, one per cycle,
                         the last one marked, no back-pressure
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

The unloaded diagonal does not pass ``lm_chol``. ``lm_gram`` sends
exactly one diagonal of ``K_MAX`` values for every block that it hands to
``lm_chol``, and sends it before the matrix's last beat. Value ``j`` is
``N_j`` of section Downlink column tests in the numerics chapter, and it
is +0 for a dead layer, a layer at or beyond K and every layer of a
cancelled or poisoned block. ``lm_wbuild`` pops exactly one diagonal for
every block that it receives, at the block's first inverse beat, whether
the block is flushed, cancelled, poisoned or failed, and whatever its
direction. ``lm_chol`` neither drops nor adds blocks and keeps them in
order across retries, so the two streams stay in step. A retried block
keeps its diagonal, because ``N_j`` does not depend on the attempt.
Assertions in both units check the count and the position of the
block-last marker.

A block's diagonal must also be complete when ``lm_wbuild`` starts the
block, because each start resets the pop count of the queue. This is
ordered by two rules rather than by matching path lengths. ``lm_gram``
sends a block's last diagonal value before the matrix's last beat leaves,
and ``lm_chol`` sends no block's first inverse beat before the matrix's
last beat has entered, a cancelled or K = 0 block included (section
Order, retries and special blocks of the decomposition chapter). Both
rules are asserted in their units, and ``lm_top`` asserts that every
block reaching ``lm_wbuild`` finds its diagonal sent.

The margin is 5 cycles. If the matrix's last beat leaves ``lm_gram`` in
cycle ``L``, the last diagonal value leaves by ``L - 1``, passes the
register at ``lm_wbuild``'s input and is in the queue from ``L + 1``. A
zero block at the head of an idle ``lm_chol`` presents its first inverse
beat in ``L + 6`` at the earliest (input register, retire entry, drain
start, buffer read, output FIFO and output register), which ``make
test-chol_random`` measures. A computed block takes far longer.

Every block between the two units holds an H slot, which ``lm_wbuild``
releases only after the block's first inverse beat, so at most
``HSLOTS`` (16) diagonals wait at any time. The queue in
``lm_wbuild_energy`` therefore has ``DIAG_QUEUE_DEPTH = HSLOTS x K_MAX``
(256) entries and never needs a ready. The bundle has no register stage
in ``lm_top``, and each stage added there would take one cycle off the
margin above.

Every handshake of the weight path has a ready that leaves a flop. A
unit either puts a register slice on the interface or sets its ready a
cycle ahead from the next state of what receives the data. ``lm_wstore``
answers a write with a ready that refers to the job and time block of the
cycle before. ``lm_wbuild`` holds both from its commit to the block's
sideband word, and a bank that is ready for a block stays ready until the
block's last word, so the one-cycle-old answer is always right.

A build pass pair is one antenna half: the low pass of ``K`` cycles then
the high pass of ``K`` cycles. ``lm_wbuild`` raises ``bld_req`` with the
length ``2K`` once its operands are ready. ``lm_seq`` answers with a
one-cycle ``bld_grant`` from a flop, and ``lm_wbuild`` drives its first
step ``BLD_GRANT_LAT`` (1) cycle after it sees the grant and the other
steps in the following cycles, so ``bld_valid`` is high for ``2K``
consecutive cycles. A drain request issued ``ARRAY_DRAIN_OFFSET`` cycles
after the last step or later sees the final accumulators, and the next
pass pair's first step must trail the last drain request by
``ARRAY_BUILD_GAP`` cycles or more (see Array column). Words are drained
one per cycle, each returned ``ARRAY_DRAIN_LAT`` cycles after its
request. A drain can overlap filter work but not another build.

Weight build
------------

``lm_wbuild`` turns each block's G^-1 into its 32 weight words, the
sideband word and the record. The rounding, measurement and factors are
defined in the numerics chapter (Filter rows, Measurement and factors,
Downlink column tests, Store words). The work is split into stages that
each hold a different block, with small queues between them:

=============  ============================  ===============================
Stage          Modules                       Work per block
=============  ============================  ===============================
post           ``lm_wbuild_post``,           G^-1 into the column stores,
               ``lm_wbuild_energy``          then the hi and lo operands
                                             into the operand store, and
                                             on the downlink the column
                                             weights ``w_j`` and spreads
                                             ``S_k^2``
build          ``lm_wbuild_build``           array passes of each antenna
                                             half, raw accumulators into
                                             the hold RAM, row shifts
                                             ``Z_k``, faint downlink
                                             columns
measurement    ``lm_wbuild_measure``,        rows ``t`` from the hold RAM,
               ``lm_wbuild_probe``,          uplink sums in the probe,
               ``lm_wbuild_probe_sums``      downlink powers ``Pw_k``
factors        ``lm_wbuild_factor``          ``m_k``, ``x_k``, record value
                                             and weak or dead bit per
                                             layer
scaling        ``lm_wbuild_scale``,          store words (``t`` on the
               ``lm_wbuild_drain``           uplink, ``t m_k`` rounded on
                                             the downlink), sideband,
                                             record
exit           ``lm_wbuild_exit``            record write and completion
=============  ============================  ===============================

Downlink spreads
~~~~~~~~~~~~~~~~

The spread test needs the unloaded Gram diagonal. ``lm_gram`` has summed
it exactly for every block, because the 16 diagonal entries pass its MAC
tree like the others. A third converter there takes them without the
loading and with the block's ``s``, which is the conversion that the
numerics chapter defines for ``N_j``, and sends the values on the
unloaded diagonal bundle. ``lm_wbuild_energy`` registers them into its
queue. At the first G^-1 beat of any block it pops the block's 16 values,
and for a downlink block it turns each into ``w_j = mul(N_j,
rsqrt(N_j))`` with its own SFU and FMA, keeping 0 where the layer is not
live. With its values queued, a block's weights are ready 56 cycles after
its first beat (16 pops, ``SFU_LAT``, ``FMA_LAT`` and three registers),
long before its 136 beats are in, and post-processing waits for them
before it starts the block. ``lm_wbuild`` reads no H and squares no
sample for the test.

Each lane of ``lm_wbuild_post`` has a second FMA for the chain ``S_k =
fma(w_j, |Ginv[j][k]|, S_k)``. The chain feeds its result straight back to
the addend, so a step takes ``FMA_LAT`` (5) cycles and the 32 steps over
``j``, in the order that the numerics chapter binds, take 160 cycles.
Entry ``j`` of every column is read once, at cycle ``1 + 10 j`` of the
block, and both components are held for the two steps. Where such a read meets the scan
or scale pass, the pass waits a cycle, seven times per block, and still
ends before the chain. ``S_k^2`` follows the last step, and the lane also
keeps ``g_k`` from its diagonal read. A downlink block therefore stays 169
cycles in post-processing instead of 131. The chain always runs over all
16 entries, whatever K is, with ``w_j = 0`` for a layer ``j`` that is not
live, because ``fma(0, x, S)`` is ``S`` exactly for a finite ``x``.

The built-column test needs nothing new. The build already ORs the
magnitudes of every layer's components for ``Z_k``, and the bit length of
that OR is ``b_k``, so the build marks a live downlink column with ``b_k <
DL_COL_BITS`` as faint. The faint mark, ``S_k^2`` and ``g_k`` travel with
the block and the factor feed to ``lm_wbuild_factor``.

Synthesized on its own at the slow corner with ``make synth``,
``lm_wbuild_post`` has 159,353 cells in 25,563 µm² against 80,431 cells
in 14,931 µm² without the chain, and meets the 2,778 ps clock with 40 ps
to spare, its latest path inside a chain FMA. The whole of ``lm_wbuild``
with the diagonal queue synthesizes to 880,639 cells in 159,823 µm² and
meets the clock with 62 ps to spare (synthesis chapter, section Unit
results). ``lm_wbuild_energy`` with the queue was not synthesized on its
own.

Build
~~~~~

The build prefetches the first operands, asks ``lm_seq`` for the array and
drives the passes as described under Weight path. It does not wait for
the weight store bank, because the store words are written by the scaling
stage much later. Each half's 16 words are drained with antennas at or
beyond M, layers at or beyond K and layers that are not live masked to
zero, and written to the hold RAM ``ARRAY_DRAIN_LAT + 2`` cycles after
the drain request. On the way we OR the magnitudes of every layer's
components, so the row shifts ``Z_k`` are known as soon as the last word
is in. The first drain of a block waits for a free hold slot, and the
array keeps its accumulators meanwhile.

The build and the probe share one H read port. Their requests are merged
and registered on the way out, and the words that ``lm_gram`` returns
pass one more register (``hrd_data_r``) at the input of ``lm_wbuild``
before either reader sees them. That register is there for the layout.
Without it the 1,024 data bits ran from the pins across the unit straight
into the probe's H buffer RAMs and missed setup at the slow corner
(synthesis chapter, section Layout). A read therefore takes ``HRD_TRIP``
(``HRD_LAT + 2``) cycles, which is 4 with ``HRD_LAT`` at 2:

=====  ======================================================
Cycle  H read
=====  ======================================================
c      the build or the probe asks for a word
c + 1  the merged request leaves ``lm_wbuild``
c + 3  ``lm_gram`` returns the word on ``i_hrd_data``
c + 4  the word is in ``hrd_data_r`` and its reader takes it
=====  ======================================================

The grant can come in any cycle, so the build reads nothing while it
waits for it. It prefetches the H words of its first ``HRD_TRIP + 1``
steps (five) before it asks, which takes ``2 HRD_TRIP + 1`` cycles (9)
per half, and from the first step on each read leaves ``HRD_TRIP`` steps
ahead of its load. The probe writes each word into its H buffers
``HRD_TRIP`` cycles after the grant of its read (its ``READ_LAT``). Both
ends are asserted against the requests (``a_hrd_trip`` in ``lm_wbuild``
and in ``lm_wbuild_build``). The register and the fifth prefetched word
add 2,048 flops, which the synthesis figures in this chapter do not
include.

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

A live downlink layer with ``Pw_k = 0`` leaves with its dead bit. One with
power leaves weak when it was marked faint or when ``S_k^2`` exceeds
``mul(mul(g_k, value_k), 2^36)``. The FMA, which the downlink used for
nothing before, forms ``g_k value_k`` in the layer's own denominator slot,
and the exact scaling by ``2^36`` and the comparison of the two
non-negative bit patterns come five cycles later. A weak or dead layer
gets a zero factor and value, so the scaling stage writes zero words for
it, leaves it out of ``Xmax`` and sets its bit in the weak or dead mask.
The exit stage sends one status event per block that carries both flags,
because a downlink block can have both kinds.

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
and a block that skips the array releases it at once. A built
uplink block releases it when its last probe sum goes to the factor stage,
because the probe has read every H word of the block by then. The build
and the measurement share the release port, and a release that meets one
from the build waits a cycle.

The H store has one port. The build's reads come at fixed steps of the
passes and have priority, and the probe's reads wait for a cycle without
one. ``lm_gram`` serves every read ``HRD_LAT`` cycles later and holds its
own writes back while reads come. Per 64 x 16 uplink block the port sees
64 reads of the build, 32 of the probe and the 32 writes of the next
blocks' H. A 64 x 16 downlink block has no probe reads.

A block whose job is cancelled when it enters the build skips the array
and the measurement, and releases its slot and operand bank at once. A
later cancel is acted on by the scaling stage, which checks the flag until
the block commits to the store. A block cancelled after its build still
runs through the measurement and the factors, so that its probe work and
slot release happen as for any other block, and then leaves without
writing.

Throughput and memories
~~~~~~~~~~~~~~~~~~~~~~~

``make test-wbuild_random`` measures 172.0 cycles per 64 x 16 block in
steady state, against the requirement of one block per 240 cycles. The
pace is set by the hold slots. A 64 x 16 uplink block holds its slot from
its first drain through its second half, the probe, the factors and the
scaling reads, about 320 cycles, so two slots give one block in about 160
cycles. A 64 x 16 downlink block spends 169 cycles in post-processing,
which sets its pace, and ``make test-wbpost_random`` takes a streamed
block every 148 cycles on average and every 231 at most, with uplink and
downlink blocks mixed.

=================  ======================  ================  ===============
Memory             Module                  Words x bits      Kind
=================  ======================  ================  ===============
column stores      ``lm_wbuild_lane``      16 of 32 x 64     ``lm_ram_1r1w``
operand store      ``lm_wbuild``           64 x 512          ``lm_ram_1r1w``
hold RAM           ``lm_wbuild_hold``      64 x 2,560        ``lm_ram_1r1w``
probe H copy       ``lm_wbuild_probe``     4 of 16 x 1,024   ``lm_ram_1r1w``
row queue          ``lm_wbuild_measure``   4 x 1,024         flops
factor feed queue  ``lm_wbuild_measure``   2 x 1,834         flops
block queues       ``lm_wbuild``           2 of 2 x 1,587    flops
probe starts       ``lm_wbuild``           2 x 16            flops
column weights     ``lm_wbuild_energy``,   2 of 16 x 32      flops
                   ``lm_wbuild_post``
diagonal queue     ``lm_wbuild_energy``    256 x 33          ``lm_ram_1r1w``
=================  ======================  ================  ===============

In the macro build the first four RAMs take 16, 8, 40 and 64
``fakeregfile_64x64`` macros, and the diagonal queue takes two
``fakeregfile_128x64``.

Stream path
-----------

Tags ahead, data behind
~~~~~~~~~~~~~~~~~~~~~~~

``lm_ingress`` writes every accepted beat into its FIFO of 128 beats with
a tag (``re_tag_t``: job, time block, frequency block and the RE's flags)
and sends the tag ahead to ``lm_seq`` as a ``beat_tag_t`` (the tag with
the beat's half, first and last bits). The data stay in ingress.
``lm_seq`` decides every array beat from its queue of these tags and sends
the decision back as an issue (``filt_issue_t``), and ingress then puts
the head beat on the filter port of ``lm_array``. The decision never
waits for the FIFO head to come round a loop between the two units, and
the data follow it by a fixed number of cycles.

Ingress starts with ``TAGQ_DEPTH`` (8) credits and sends a tag only while
it holds one. Every issue with ``pop`` set returns a credit. A beat's tag
leaves ingress 3 cycles after the beat is pushed at the earliest. The tag
queue of ``lm_seq`` (``lm_seq_tagq``) has ``TAGQ_DEPTH`` entries, so it
never overflows. As a tag enters the queue, its job is looked up on the
``VIEW_HEAD`` port, and the job's shape (direction, M above 32 or not,
last frequency block, nt, nsym and the number of time blocks) is in the
entry two cycles later, normally long before the tag reaches the head. A
head whose lookup came back for another job is looked up again. A tag that
enters ``lm_seq`` in cycle p can issue from cycle p+3, and the 8 credits
cover the whole loop, so the filter keeps one beat per cycle.

The head issues when it has an egress credit and its block's weights are
in the active set, or fully loaded in the shadow set, in which case its
first beat carries ``swap``. Markers and REs that come out as zeros need
no weights. One issue is one array beat. An uplink RE at M > 32 is two
FIFO beats. A downlink RE at M > 32 is one FIFO beat that is issued twice,
once per antenna half, the first time without ``pop``. The first beat of
each new job waits one cycle for its cancel bit.

Ingress reads its data RAM at the head address in every cycle in which it
holds a beat, so the read in the cycle of an issue returns the issued
beat. One more register puts it on ``o_filt_*`` exactly ``ISSUE_LAT`` (2)
cycles after the issue reaches ingress, with the issue's ``dir``,
``half``, ``first``, ``last`` and ``swap``, and with the issue's ``zero``
and ``zero_block`` in place of the FIFO tag's. Control and data therefore
reach the array in the same cycle by construction. A filter beat reaches
the array ``FILT_PATH_LAT`` = 1 + ``ISSUE_LAT`` = 3 cycles after
``lm_seq`` decides it.

``o_fifo_level`` is registered and only sets the build threshold, so a few
cycles of age do no harm. Build pass pairs get the array whenever the
filter cannot issue or the FIFO holds fewer than ``BUILD_LEVEL`` (32)
beats.

Aborts at ingress
~~~~~~~~~~~~~~~~~

Ingress sees the job it walks through that job's ``cancel`` and ``drop``
bits, each registered once. While a job waits for its stream or takes it,
only an abort or a timeout can set its cancel bit, because a short stream
is cancelled after its end marker has left. A timeout sets both bits and
an abort sets cancel alone, so both bits in the same cycle are taken as a
timeout, also when an abort came in that cycle. Cancel seen alone is kept
in ``abort_r`` until the job ends, so a timeout that follows while the end
marker waits for FIFO room changes nothing.

Either bit ends the stream. A job in its seek pushes its end marker at
once, and a job in its stream first completes an open uplink RE with a
zero half. After a timeout the rest of the stream is dropped and counted,
as before. A job that its abort ends takes the dropped-beat record of its
input at that point, as a start of job would, and the part of its stream
that comes later is discarded. A discarded beat is taken, but is neither
counted in ``DROP_COUNT`` nor written into a record, and it is reported as
activity of the job that ingress walks, so a long discarded stream keeps
the watchdog of the job behind it quiet. Ingress keeps two things per
input for this:

* a discard flag, set when an abort cuts a stream on that input, which
  discards every beat up to the next start of job
* a 32-bit mask with one bit per entry, set when an abort ends a job of
  that input, in its seek or in its stream

A start of job is late when it names a job 1 to 31 behind the walk whose
bit is set in the mask of its input. A late start of job is discarded and
sets the discard flag for the beats behind it. Any other start of job
taken from the input clears its flag. The walk clears the bit of an entry
when it takes up that entry's next job (load or skip), which is 32 jobs
later, and the window keeps a start of job that names an older job of the
same entry, or a number that has wrapped at 256, from matching it.
Discarded beats are taken wherever a beat would otherwise be dropped, so
they never hold up the walk.

For example, take uplink job 4, aborted while it waits for its stream,
and uplink job 6 behind it. Job 4 ends at once, takes the antenna record
and sets bit 4 of the antenna mask. When its start of job arrives while
the walk waits for job 6, it is 2 jobs behind and its bit is set, so it
and its beats are discarded, and job 6 sees the same record as if they
had never come.

Build windows
~~~~~~~~~~~~~

Filter beats and build steps share the array's operand bus, so they must
never reach the array input in the same cycle. The two paths from a
decision in ``lm_seq`` differ. A filter beat takes ``FILT_PATH_LAT`` (the
issue flop, then ``ISSUE_LAT`` in ingress) and a build step
``BLD_PATH_LAT`` = 1 + ``BLD_GRANT_LAT`` (the grant flop, then
``lm_wbuild``). ``BUILD_SKEW`` = ``FILT_PATH_LAT - BLD_PATH_LAT`` is +1,
and ``lm_seq`` uses only these constants:

* A grant decided in cycle g holds filter decisions off from
  g - ``BUILD_SKEW`` to g + 2K - ``BUILD_SKEW`` - 1.
* No grant is decided within ``BUILD_SKEW`` cycles after an issue, so a
  beat decided just before a grant never lands on its first steps.

For example, a grant decided in cycle 100 for K = 16 puts its steps on
the array input in cycles 102 to 133. A beat decided in cycle 99 would
also land in 102, so there is no grant in cycle 100 after an issue in
cycle 99. The first beat after the build is decided in cycle 131 and
lands in 134. The filter thus loses exactly 2K decision cycles per grant.

``lm_array`` asserts at its operand input that ``i_filt_valid`` and
``i_bld_valid`` are never high together (``a_one_owner``), and
``lm_seq_filt`` asserts the same on its own copy of both paths
(``a_array_one_owner``).

Loads and swaps
~~~~~~~~~~~~~~~

While a block filters, ``lm_seq`` has ``lm_wstore`` load the next block's
32 words into the shadow set, and the first beat of the next block's
first RE swaps the sets. A load reads the sideband word first and sends
each weight word with its exponent ``F`` and, on the uplink, the gain
``g_k`` of its layer (0 with downlink words).

The order of a swap and the next load's first word does not rest on path
lengths. Every load request carries ``o_load_swaps``, the number of issues
with ``swap`` that ``lm_seq`` has sent up to and including the cycle in
which it first presents the request, modulo 2^``SWAP_SEQ_W`` (8).
``lm_array`` returns ``o_swap_done``, a registered pulse from its input
end, ``ARRAY_SWAP_DONE_LAT`` (4) cycles after the swap beat reaches the
array input, a delay we call S below. ``lm_wstore`` counts the pulses
modulo 8 and holds word 0 of a load until its count equals the load's
``i_load_swaps``. Word 0 leaves 2 cycles after the pulse and the last
word 33 cycles after it.

The store registers each load request at its input before it forms a bank
address, so the request of ``lm_seq`` never reaches the address pins of
the 108 macros of a bank in the cycle it arrives. In the cycle after the
request the store either
finds the block in its read-ahead (a hit), or reads the sideband word and
then words 0 and 1 (a miss). After the last word of a load it reads ahead
the slot that follows in the same bank, block 0 after the last block of
the time block.

A visit bound by its load is then one turn of this loop, where ``lm_seq``
decides the swap into a block in cycle d and starts the next block's load
in the same cycle:

======  ============================================================
Cycle   Event
======  ============================================================
d       ``lm_seq`` decides the swap and starts the next load
d + 1   the load request reaches ``lm_wstore`` and is accepted
d + 2   the request leaves its register: a hit, or the sideband read
d + 3   the beat with the swap reaches the array input
d + 7   the swap-done pulse reaches ``lm_wstore`` (d + 3 + S)
d + 8   the pulse count reaches ``i_load_swaps`` and word 0 is released
d + 9   word 0 leaves for the array
d + 40  word 31 leaves, with ``o_load_done``
d + 41  ``lm_seq`` decides the next swap
======  ============================================================

The visit takes 3 + S + 2 + 31 + 1 = 37 + S cycles, which is 41 with
S = 4. The request register and the three reads of a miss are done by
d + 4, inside the wait for the pulse, so they do not lengthen the visit.
The first load from the next bank at the end of a time block misses the
read-ahead. ``lm_seq`` opens that bank at d + 1, in the cycle after it
decides the swap into the last block of the bank before, and starts the
load at d + 2. The request reaches the store at d + 3 and its reads end
at d + 6, so it waits for the pulse as well. The bank before is closed
once its last RE has issued, and the close does not wait for this load,
because the load does not read that bank. The first RE of the next bank
waits for the close, so a close held until the load is done would put
the swap into the next bank at d + 42.

A load that misses the read-ahead when no swap is outstanding pays for
the register, for example the first block of a job. If ``lm_seq``
decides such a load in cycle r, the request reaches the store at r + 1,
the sideband is read at r + 2 and words 0 and 1 at r + 3 and r + 4, word
0 leaves at r + 5 and word 31 at r + 36, and the swap is decided at
r + 37. That is 37 cycles from the decision to the swap, one more than
without the register.

The pulse does not wait for the swap to reach the rows. Loads and swaps
travel down the array column on the same chain, one register per group,
so a load word that enters the array after a swap reaches every group
after it, and writes the set that the swap freed only when every beat
that read that set has passed (see Array column). A shorter delay would
therefore be safe as well. We keep S at 4, the delay that ``lm_wstore``,
``lm_seq`` and the budget below were built on.

The rows hold two weight sets with their exponents and read the active
set with the operands, so the exponents travel down the pipeline with the
beat. The gains are needed only at the output, so the output stage behind
the last group keeps them, two sets of 16, and every beat carries the bit
of its set to pick them there. Each load word carries its layer's gain
down the chain, and the output stage writes it into a staging register by
row. When the swap reaches the output stage, which it sees as a change of
the last group's active bit, the staging is copied into the newly active
set. The staging is needed because beats of the old set are still in the
rows when the next load starts, and they read the old gains at the
output.

Four assertions check the order. In ``lm_array``,
``a_load_after_swap_done`` fires on a load word between a swap and its
pulse, and ``a_swap_whole_set`` on a swap to a set that does not hold one
whole load. Each group checks with ``a_load_after_reads`` that a load
word never writes the set that the group's beats still read. The array
cannot tell an early load from a restarted one, so ``lm_top`` keeps
``a_swap_whole_load``, which checks at every swap that the last load into
the array is whole and is the block being swapped in.

Array column
~~~~~~~~~~~~

The 16 rows stand in one column of four groups of four, group 0 (rows 0
to 3) at the input end beside ``lm_wbuild`` and ``lm_wstore`` and group 3
(rows 12 to 15) at the output end towards ``lm_egress``. Each group is an
``lm_array_group``, a hard block laid out once for all four. The input
stage of ``lm_array`` registers the array's inputs in front of group 0.
It shares the operand bus between filter samples and build columns,
decodes each load word into its row, register, exponents and weight set,
and toggles the active set on a swap. The output stage behind group 3
picks the result lanes and the layer gains. Only the input stage meets
the first group and only the output stage the last, and both belong to
``lm_array``'s own block.

Every group registers what it takes from the group before (the shared
operands, the build row operands, the beat and step controls, the load
words with their set and gain, the active set and the drain requests) and
passes the registered copies on to the next group. Group g therefore sees
a beat, a step, a load or a swap ``ARRAY_IN_LAT`` + g + 1 cycles after it
reached the array input, in the order the array took them. The group
stage is the rows' first stage, and a row's result register is
``ARRAY_ROW_LAT`` (8) stages later. Each group derives its bias, round,
load and alignment controls from its own copy of the beat and step
pipelines, and decodes its load enables against its place in the column,
which comes in on ``i_group`` and is tied by ``lm_array``. The build row
operands move down by four places at every group, so each group finds
its own four rows first.

Results run in a chain the same way. A group's rows finish one cycle
after those of the group before, which is the cycle in which the chain
brings that group's results, so every group registers the chain with its
own rows added. It drops the four places it receives first, moves the
other twelve down by four and puts its own rows last, and the rows leave
group 3 in order. The chain holds 2,816 bits (two 80-bit lanes and their
8-bit exponents per row), and group 0 takes zeros. Rows never send their
accumulators out of a group.

Drain requests go the other way round. A request passes the input stage
and rides the forward chain out to group 3, 6 bits per hop, where
``lm_array`` turns it into the drain chain. Each group registers the
request as it passes back and reads its accumulators in the next cycle,
because the lane select is the longest path of a group and must start
from a flop. It ORs the lanes of its own rows (a row in mode 0, columns
``2 index`` and ``2 index + 1`` of every row in mode 1) into the word of
the group after, which arrives in that cycle, one cycle behind its
request, and registers the word for the group before. Every lane of a
drain word comes from exactly one group, and the word leaves group 0
beside ``lm_wbuild``, where a register puts the valid back beside it. The
far end of the column thus takes only the results, and no bundle runs
past a group.

=======================  =====  ============================================
Constant                 Value  Depth
=======================  =====  ============================================
``ARRAY_FILT_LAT``       14     1 + (g + 1) + 7 + (4 - g) + 1 for group g
                                (input stage, group stages up to g, the
                                other row stages, the chain registers of
                                groups g to 3 and the output stage)
``ARRAY_DRAIN_LAT``      10     input stage, 4 hops out, 4 hops back and the
                                word's lag behind its request
``ARRAY_BLD_LAT``        4      a step's group stage to its accumulator
                                write, both counted
``ARRAY_DRAIN_OFFSET``   3      last build step to the first drain request
``ARRAY_BUILD_GAP``      4      last drain request to the next pass pair's
                                first step
``ARRAY_SWAP_DONE_LAT``  4      swap beat to ``o_swap_done`` (S)
=======================  =====  ============================================

All cycles are counted at the array input. A step that enters in cycle s
is in group g's stage in cycle s + 2 + g, and its accumulator write can
be read from cycle s + 6 + g. A drain request that enters in cycle r
reaches group 3 in cycle r + 5, and group g reads in cycle r + 9 - g. A
drain therefore reads after the last step when r - s >= 2g - 3, which is
tightest at group 3, r - s >= 3. Because the request follows the steps
out along the same chain, the last group is bound as one group alone
would be, and the other groups read with cycles to spare, group 0 with
six. The price is paid in the drain latency and in the build gap. The
next pass pair's first step writes at the end of cycle s' + 5 + g, and it
loads rather than adds, so group g must have read by then. That gives
s' - r >= 4 - 2g, which is tightest at group 0, s' - r >= 4.

For example, a K = 16 pass pair whose steps enter in cycles 100 to 131
may send its first drain request in cycle 134. Group 3 holds the last
step in cycle 136 and has written it by cycle 140, in which it reads for
that request. With one request per cycle the last one enters in 149,
group 0 reads it in 158 and its word leaves in 159. The next pass pair
may enter from cycle 153, and its first step reaches group 0 in 155 and
writes at the end of 158, after group 0 has read.

``lm_wbuild_build`` sends the first drain exactly ``ARRAY_DRAIN_OFFSET``
cycles after the last step and asserts both relations at its ports
(``a_drain_offset`` and ``a_build_gap``). Its prefetch of the next half
keeps the gap by itself: the next step comes at least ``2 HRD_TRIP + 3``
cycles after the last drain. Each group asserts three rules:

=======================  =====================================================
Assertion                Rule
=======================  =====================================================
``a_drain_after_build``  A drain reads no row that a build step is still
                         writing: the oldest step that has not written yet
                         must be the first step of a new pass pair.
``a_load_after_reads``   A load word writes its set only after this group
                         has taken the swap away from that set, so every
                         beat that read the set as active has read it.
``a_drain_lane_free``    Lanes that the group owns arrive at zero, and every
                         lane is zero when no drain passes.
=======================  =====================================================

The reset follows the beats along the column. ``lm_array`` gives each
group its reset from a register of its own (``rst_wave_r``), so the
port's reset wire reaches across the column only to those flops, and each
group's own reset tree starts beside the group. When ``i_rst_n`` falls,
every group is in reset from the next cycle on, one cycle after the input
stage. When it rises, the input stage leaves reset at once and group g
``g + 1`` cycles later, which is the cycle in which the first beat, step,
load or drain request taken after reset can reach it. The drain register
at group 0 leaves reset one cycle after the input stage and the output
stage five cycles after it, each with the group that feeds it. Because
every group is in reset before the first one leaves it, a drain word that
a later group sent just before its reset cannot reach a group that has
already left reset, whatever the length of the reset.

A reset that holds for a single edge needs one more step. At that edge
the wave is still high, so every group and the output stage load once
more from the stage before them. For example, with ``i_rst_n`` low only
at the edge of cycle t, group 2 finds in cycle t + 1 a beat that group 1
registered at t. Every group and the output stage are in reset at the
edge of t + 1 and drop what they loaded, but ``lm_egress`` and
``lm_wbuild`` already run again from that edge and would take a result or
drain word shown in cycle t + 1. The two output valids
(``res_valid_r`` and ``drain_out_valid_r``) therefore take the port reset
as well as their wave bit. They sit beside the first and last flops of
the wave, which take the port reset anyway, and the data registers and
the rest of the output stage stay on the wave alone. The array asserts
the reset rules at every group and at its outputs:

========================  ====================================================
Assertion                 Rule
========================  ====================================================
``a_group_in_reset``      No beat, step, load or request taken after the last
                          reset reaches a group that is still in reset.
``a_group_input``         A group out of reset sees a valid input exactly
                          when one was taken after the last reset, g + 1
                          cycles earlier.
``a_result_after_reset``  A result leaves exactly ``ARRAY_FILT_LAT`` cycles
                          after every downlink beat, marker and last uplink
                          beat, and only for beats taken after the last
                          reset.
``a_drain_after_reset``   A drain word leaves exactly ``ARRAY_DRAIN_LAT``
                          cycles after its request, and only for requests
                          taken after the last reset.
========================  ====================================================

Inputs cut off by a reset of one edge may still reach a group in its
reset, which drops them, so the group rules look only at inputs taken
after the reset.

``lm_array`` stops at elaboration if the package latencies do not match
its stages or if the drain offset or build gap is too short for any
group. The group stage registers carry keep attributes, because each
holds the same value as a later stage of the group before it, and
synthesis of the whole array could otherwise merge them across the block
edge.

Egress
~~~~~~

``lm_egress`` takes each result through five registers into its result
FIFO, and between the first two the result waits for its job's view:

========  ====================================================================
Register  Holds
========  ====================================================================
1         the result as it left the array, its job sent to ``VIEW_EGRESS``
wait      the result again in each of ``EGRESS_VIEW_LAT - 1`` registers (2)
2         the result again, in the cycle the job's ``out_shift``, K and M
          come back
3         uplink layer lanes times ``g_k`` (40 by 16 bits, exact in 56),
          shift amounts and lane masks
4         the lanes shifted and clamped to 18 bits
5         the lanes rounded, saturated to int16 and cleared where not live
========  ====================================================================

The view answers ``EGRESS_VIEW_LAT`` cycles after register 1 shows the
job. That is the table's read (``TAB_LAT``, 1) plus the
``EGRESS_VIEW_STAGES`` stages that ``lm_top`` puts on each direction of
the view (1 each, so 3 cycles). Register 2 therefore uses the answer
directly, and egress asserts that it belongs to the job of the result in
register 2 (``a_view_echo``). We let the raw result wait rather than the
products of register 3, because it is the narrowest form of the result
before the view is needed. An uplink result has no live lane at or above
``K_MAX``, so from register 1 on its 16 gains ride in the low 16 bits of
the real parts of lanes 16 to 31, and registers 1, 2 and the waits hold no
gains of their own. Each wait register then holds 2,846 bits, and the two
waits add 5,692 flops, while the gains leave 512 flops of registers 1
and 2. Egress asserts that an uplink job has K of at most ``K_MAX``
(``a_layers_below_lanes``), which the descriptor check already enforces.

Downlink lanes and lanes 16 to 31 pass the multipliers by, so there are
32 of them (16 layers, real and imaginary). The shift takes ``u 2^16``
right by ``15 + d`` when ``d > 0`` or by ``16 + d`` otherwise, and the
last step rounds off one bit. For example, with ``d = 3`` a value ``u =
44`` becomes ``44 2^16 >> 18 = 11`` and then ``(11 + 1) >> 1 = 6``, which
is ``RHU(44, 3)``.

The FIFO holds ``EGRESS_CREDITS`` (32) entries of 1,048 bits (data,
marker, direction, job, ``tlast`` and ``tuser``). Behind it an output
register drives ``tvalid``, ``tdata``, ``tlast`` and ``tuser`` of both
output streams. A marker leaves the FIFO only when the output register is
free, so the stream done event never overtakes the job's last beat.

``lm_seq`` starts with ``EGRESS_CREDITS`` credits and spends one for every
issue that makes an entry in the result FIFO: the last beat of an RE or of
a marker, and each pass of a two-pass downlink RE, which starts only with
two credits in hand. ``lm_egress`` returns one with a registered pulse on
``o_credit`` for every entry that leaves the FIFO, whether sent or dropped
as a marker. The FIFO therefore never overflows, whatever the depth of the
array and of the five registers, and egress asserts it
(``a_never_full``). A head that waits for a credit alone issues 3 cycles
after the pulse reaches ``lm_seq``: the count, the registered credit test
and the issue register. The sequencer tests hold the RTL to that delay.

The credits must also cover the loop, so that the array can take one
result-making beat in every cycle. A credit spent by an issue in cycle 0
comes back to the issue 32 cycles later: 2 through ingress
(``ISSUE_LAT``), 14 through the array (``ARRAY_FILT_LAT``), 11 from the
egress input to ``o_credit`` (5 registers, 2 waits, 3 cycles through the
FIFO and its prefetch when it is empty, and the credit register), 2 in
``CREDIT_STAGES`` and 3 in ``lm_seq``. ``EGRESS_CREDITS`` (32) covers this
loop exactly. Each further cycle in the loop, for example from more view
or credit stages, would leave the array idle for one more cycle in every
round trip while the output keeps up at full rate. The uplink line rate of one RE
every 3.8 cycles would still be far inside it. The egress testbench
checks the 11 cycles from its input to ``o_credit``.

Memories of the stream path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ===================  =============  ===============  ======
Memory          Module               Words x bits   Kind             Macros
==============  ===================  =============  ===============  ======
ingress data    ``lm_ingress_fifo``  128 x 1,053    ``lm_ram_1r1w``  17
ingress tags    ``lm_ingress_fifo``  128 x 29       ``lm_ram_1r1w``  1
egress results  ``lm_egress``        32 x 1,048     ``lm_ram_1r1w``  17
tag queue       ``lm_seq_tagq``      8 entries      flops
==============  ===================  =============  ===============  ======

An ingress data word holds the beat and its ``beat_tag_t``. The tag RAM
holds the tag alone, because the tags leave the FIFO ahead of the data.
The ingress RAMs are tiled from ``fakeregfile_128x64`` macros. The
egress FIFO uses half the depth of its ``fakeregfile_64x64`` macros, and
a two-entry prefetch behind it and the output register are flops.

Array budget
~~~~~~~~~~~~

At 64x16 with nb = 16 and nt = 5 an uplink time block carries 16,500 REs
(3,300 subcarriers by 5 symbols) and lasts 62,700 cycles at one RE every
3.8 cycles. Its REs visit each of the 207 frequency blocks once per
symbol, which makes 1,035 block visits, and each visit loads the next
block's weights into the shadow set. Meanwhile the array builds the next
time block, 207 blocks of two antenna halves, which is 414 build pass
pairs.

A visit bound by its load takes 37 + S cycles from one swap to the next,
41 with S = 4 (see Loads and swaps). A visit filters 16 REs of two beats,
32 cycles (8 at the 4-subcarrier band edge), so the load and not the
filter sets the length of a visit. A build pass pair holds the filter off
for at most 2K + ``BUILD_SKEW`` = 33 cycles, and the load goes on during
it. We therefore count 1,035 visits of 41 cycles (42,435 cycles) and 414
pass pairs of 33 cycles (13,662 cycles), 56,097 of the 62,700 cycles in
all. The count is an upper bound, because a build granted while the
filter waits for a load overlaps that wait. Within a time block
``lm_seq`` loads the block after the one it swaps in, which is the slot
that the store has read ahead, and the first load from the next bank
waits for a swap, so the store's request register adds nothing to this
count.

``make test-top_narrow_blocks`` measures 41 cycles for every one of its
1,328 visits bound by their load, at 64x16 and 32x4 with 1 to 16
subcarriers per block, the visit into the second bank included. That
visit would take 42 cycles if the close of a bank waited for the next
bank's first load (see Loads and swaps). In the same test the shortest
passage of an RE from the input port to the output port is 70 cycles,
and the first RE of every job takes no longer.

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

Bundles between units
---------------------

Every unit, ``lm_array`` included, is a block of the top's floorplan.
Every bundle below leaves a flop in its source unit. ``lm_top`` holds wires, the reset chains
of the units, the reset gate of the port handshakes, the masks on the
events into ``lm_regs_jobq`` (section Reset between units), and
register stages with no logic on the narrow bundles that run more than
about 1 mm and whose loops allow a delay. The Top column counts those
stages, where there are any. The Sink column counts the registers that the
bundle passes in its sink before it meets any logic other than a select or
a mask, where that is not 0. Every ``lm_sfu`` sits inside ``lm_chol`` or
``lm_wbuild`` and is not listed. A ready that answers a valid of the same
bundle is listed with it. Widths are the ``$bits`` of the package types
and of the port declarations.

The top's floorplan (``syn/top_place.tcl``) is built around the array
column, and everything that talks to the column's input end is packed
around that end. ``lm_array`` (about 0.9 mm wide and 1.7 mm high) stands
with its input end down on top of ``lm_wbuild``, which sits 21 µm right
of the column's centre. ``lm_gram`` and ``lm_chol`` stand in the bottom
row at the left, and ``lm_wstore`` (about 1.2 mm a side) stands on them,
its right edge facing the array's left edge along the input stage. A
narrow column between ``lm_chol`` and ``lm_wbuild`` holds ``lm_dma`` at
the die edge, ``lm_regs_jobq`` above it and ``lm_seq`` at the top, under
the array's lower left corner. ``lm_ingress`` stands beside the input
stage on the right and ``lm_egress`` above the output end. The weight
path then flows from left to right along the bottom, from ``lm_gram``
through ``lm_chol`` and the job control into the left edge of
``lm_wbuild``, and the sequencer is within 0.9 mm of the ingress, the
weight build and the store. The die is about 2.4 mm by 2.6 mm.

Each unit puts the pins of a partner on the edge that faces it, as
``LM_PIN_EDGES`` in ``syn/unit_<unit>.mk`` sets them. On this floorplan
the store's write, bank and time block full pins belong on its bottom
edge, above ``lm_gram`` and ``lm_chol``, and the store must be laid out
again with them there. Every other unit keeps its pin edges. The
Floorplan column says whether the two ends are neighbours, and otherwise
gives the gap between the two blocks' nearest edges, measured with the
abstract sizes of the last layouts. A bundle also runs along the edges
to its pins, so its wires are longer than the gap. For example the block
token leaves the right edge of ``lm_seq`` and enters the left edge of
``lm_gram``, so its wires cross ``lm_chol`` and ``lm_gram`` and run about
1.1 mm, where the gap is 0.6 mm.

Job table and job events:

======================  ================  ===================  =====  ====  =====  ==============================
Bundle                  From              To                   Bits   Sink  Top    Floorplan
======================  ================  ===================  =====  ====  =====  ==============================
fetch tag               ``lm_seq``        ``lm_regs_jobq``     5                   neighbours
fetch entry             ``lm_regs_jobq``  ``lm_seq``           243                 neighbours
head view tag, entry    ``lm_seq``        ``lm_regs_jobq``     5, 75               neighbours
                        and back
next view tag, entry    ``lm_seq``        ``lm_regs_jobq``     5, 75               neighbours
                        and back
ingress view            ``lm_ingress``    ``lm_regs_jobq``     5, 75               0.9 mm
                        and back
egress view             ``lm_egress``     ``lm_regs_jobq``     5, 75        1, 1   2.0 mm
                        and back
retire                  ``lm_regs_jobq``  ``lm_seq``           6                   neighbours
cancel                  ``lm_regs_jobq``  ``lm_seq``,          32                  ``lm_seq``, ``lm_chol`` and
                                          ``lm_gram``,                             ``lm_wbuild`` neighbours,
                                          ``lm_chol``,                             ``lm_gram`` 0.5 mm across
                                          ``lm_wbuild``,                           ``lm_chol``, ``lm_ingress``
                                          ``lm_ingress``                           0.9 mm
drop                    ``lm_regs_jobq``  ``lm_ingress``       32                  0.9 mm
status event            each of           ``lm_regs_jobq``     23                  ``lm_gram`` 0.5 mm across
                        ``lm_gram``,                                  0            ``lm_chol``, ``lm_chol`` and
                        ``lm_chol``,                                  0            ``lm_wbuild`` neighbours,
                        ``lm_wbuild``,                                0            ``lm_ingress`` 0.9 mm,
                        ``lm_ingress``,                               1            ``lm_egress`` 2.0 mm
                        ``lm_egress``                                 2
weight path done        ``lm_wbuild``     ``lm_regs_jobq``     6                   neighbours
stream done             ``lm_egress``     ``lm_regs_jobq``     6            2      2.0 mm
short stream            ``lm_seq``        ``lm_regs_jobq``     6                   neighbours
time block full         ``lm_wstore``     ``lm_regs_jobq``     10           1      neighbours, from the store's
                                                                                   pins along its 1.2 mm
                                                                                   bottom edge
RE activity             ``lm_ingress``    ``lm_regs_jobq``     6      1     1      0.9 mm
result activity         ``lm_egress``     ``lm_regs_jobq``     6      1     2      2.0 mm
block activity          ``lm_wbuild``     ``lm_regs_jobq``     6      1            neighbours
matrix activity         ``lm_gram``,      ``lm_regs_jobq``     8      1            ``lm_gram`` 0.5 mm,
                        ``lm_chol``                                                ``lm_chol`` neighbours
counter increments      ``lm_ingress``,   ``lm_regs_jobq``     2, 2,        1, 0,  ``lm_chol`` neighbours,
                        ``lm_chol``,                           22           2      ``lm_ingress`` 0.9 mm,
                        ``lm_egress``                                              ``lm_egress`` 2.0 mm
descriptor request      ``lm_regs_jobq``  ``lm_dma``           46                  0.3 mm
descriptor beats        ``lm_dma``        ``lm_regs_jobq``     264                 0.3 mm
completion write        ``lm_regs_jobq``  ``lm_dma``           297                 0.3 mm
completion response     ``lm_dma``        ``lm_regs_jobq``     2                   0.3 mm
======================  ================  ===================  =====  ====  =====  ==============================

Weight path:

======================  ================  ===================  =====  ====  =====  ==============================
Bundle                  From              To                   Bits   Sink  Top    Floorplan
======================  ================  ===================  =====  ====  =====  ==============================
H request               ``lm_seq``        ``lm_dma``           58                  0.5 mm, past ``lm_regs_jobq``
H beats                 ``lm_dma``        ``lm_gram``          270    1            0.5 mm, across ``lm_chol``
block token             ``lm_seq``        ``lm_gram``          186    1            0.6 mm, across ``lm_chol``
matrix                  ``lm_gram``       ``lm_chol``          252    1            neighbours
inverse                 ``lm_chol``       ``lm_wbuild``        252                 0.2 mm, across the job
                                                                                   control column
H store read            ``lm_wbuild``     ``lm_gram``          10                  0.6 mm, across ``lm_chol``
H store data            ``lm_gram``       ``lm_wbuild``        1,024  1            0.6 mm, across ``lm_chol``
unloaded diagonal       ``lm_gram``       ``lm_wbuild``        34     1            0.6 mm, across ``lm_chol``
build request           ``lm_wbuild``     ``lm_seq``           7                   0.1 mm
build grant             ``lm_seq``        ``lm_wbuild``        1                   0.1 mm
slot release            ``lm_wbuild``     ``lm_seq``           5                   0.1 mm
block done              ``lm_wbuild``     ``lm_seq``           186                 0.1 mm
build steps             ``lm_wbuild``     ``lm_array``         1,540  2            neighbours
drain request           ``lm_wbuild``     ``lm_array``         6      5            neighbours
drain words             ``lm_array``      ``lm_wbuild``        2,561  1            neighbours
weight writes           ``lm_wbuild``     ``lm_wstore``        1,049  1            0.2 mm, past the job control
                                                                                   column to the store's pins
                                                                                   along its 1.2 mm bottom edge
record writes           ``lm_wbuild``     ``lm_dma``           1,070               0.1 mm
record response         ``lm_dma``        ``lm_wbuild``        7                   0.1 mm
======================  ================  ===================  =====  ====  =====  ==============================

Weight store and stream path:

======================  ================  ===================  =====  ====  =====  ==============================
Bundle                  From              To                   Bits   Sink  Top    Floorplan
======================  ================  ===================  =====  ====  =====  ==============================
bank states             ``lm_wstore``     ``lm_seq``           22                  neighbours
bank commands           ``lm_seq``        ``lm_wstore``        24                  neighbours
load status             ``lm_wstore``     ``lm_seq``           3                   neighbours
load words              ``lm_wstore``     ``lm_array``         1,063  2            neighbours
swap done               ``lm_array``      ``lm_wstore``        1                   neighbours
beat tags               ``lm_ingress``    ``lm_seq``           30                  0.9 mm
FIFO level              ``lm_ingress``    ``lm_seq``           8                   0.9 mm
issues                  ``lm_seq``        ``lm_ingress``       9                   0.9 mm
filter beats            ``lm_ingress``    ``lm_array``         1,056  2            neighbours
results                 ``lm_array``      ``lm_egress``        3,102  1            neighbours
egress credit           ``lm_egress``     ``lm_seq``           1            2      2.0 mm
======================  ================  ===================  =====  ====  =====  ==============================

The bank commands are
``rd_open`` (2 bits), the load request with its swap count (14),
``rd_close`` (2) and ``free_job`` (6). In the weight writes only the data
are registered at the sink, because the store decides on ``i_wr_valid``
in the same cycle.

Inside ``lm_array`` the four groups are blocks of their own, each with
its four rows, and they abut along their long edges in one column. A
group takes 5,460 bits on its input edge from the group before (from the
input stage for group 0) and passes the same 5,460 bits on from flops at
the mirrored places of its output edge: the shared operands (1,024), the
build row operands (512), the load words with their set, row, register,
exponents and gain (1,063), the beat and step controls with the tag (38),
the active set, the drain requests (6) and the result chain (2,816). The
drain chain runs the other way, 2,566 bits (the word with its request) in
on the output edge and out on the input edge. The 2-bit group index is
the only other input. These hops are the one exception to the width
limit of about 3,000 bits, because each crosses only the gap between two
abutting blocks, straight. Group 3 ends the result chain at the output
stage and turns the drain requests round, and group 0 sends the drain
words to ``lm_wbuild``.

Between units, the widest bundle is the result bundle from ``lm_array``
to ``lm_egress`` at 3,102 bits: 32 lanes of 80-bit sums, 32 exponents, 16
gains and the tag. It is just above 3,000 bits. The drain words (2,561)
come next, and every other bundle between units is at most 1,540 bits.
The bundles of more than 1,000 bits meet these edges:

================  =====  ===================================  ===================================
Bundle            Bits   Leaves                               Arrives at
================  =====  ===================================  ===================================
build steps       1,540  top edge of ``lm_wbuild``            bottom edge of the array, its
                                                              input stage
drain words       2,561  group 0 at the column's input end    top edge of ``lm_wbuild``
load words        1,063  right edge of ``lm_wstore``          left edge of the array beside its
                                                              input stage
filter beats      1,056  left edge of ``lm_ingress``          right edge of the array beside its
                                                              input stage
results           3,102  top edge of the array, at its        bottom edge of ``lm_egress``
                         output stage
H store data      1,024  right edge of ``lm_gram``            left edge of ``lm_wbuild``
weight writes     1,049  left edge of ``lm_wbuild``           bottom edge of ``lm_wstore``
record writes     1,070  left edge of ``lm_wbuild``           right edge of ``lm_dma``
group chain       5,460  output edge of a group, or the       input edge of the next group, or
                         input stage                          the output stage
drain chain       2,566  input edge of a group                output edge of the group before
================  =====  ===================================  ===================================

Every input of the array passes the input stage at the column's input
end, and only the results reach its output end. Two wide bundles do not
join neighbours, though both stay short. The H store data run about
0.6 mm from the right edge of ``lm_gram`` across ``lm_chol`` and the job
control column to ``lm_wbuild``, which registers them at its input
(section Build). The weight writes leave the left edge of
``lm_wbuild`` for the store's write pins, which spread along its whole
bottom edge above ``lm_gram`` and ``lm_chol``. The record writes cross
only the channel between ``lm_dma`` and ``lm_wbuild``.

The watchdog counts four kinds of activity: an RE taken in by
``lm_ingress``, a result sent by ``lm_egress``, a block leaving
``lm_wbuild`` and the first beat of a matrix taken by ``lm_chol`` from
``lm_gram``. ``lm_regs_jobq`` registers all four at its input and
decodes them there against the oldest job. Each of the first three units
sends its status events, done events and counter increments through the
same pipe as its activity (``INGRESS_EVENT_STAGES``,
``EGRESS_EVENT_STAGES`` and ``WBUILD_EVENT_STAGES`` in the package), so
they reach ``lm_regs_jobq`` in the order they left. The time block full
passes ``TB_FULL_STAGES``, the egress credits ``CREDIT_STAGES`` and the
record write responses ``RECORD_DONE_STAGES``. We size each count at one
stage per about 1 mm of gap, so ``lm_egress`` gets 2 on its events and
credits, ``lm_ingress`` 1 on its events, and ``lm_wbuild`` and the record
responses none, because they join neighbours. The time block full keeps 1,
because the store's pins spread along its 1.2 mm edge. A credit in a
stage is one that has not come back yet, so the stages lengthen only the
credit round trip, which ``EGRESS_CREDITS`` still covers (section
Egress). Each
bundle passes its stages in an ``lm_pipe`` of its own
(``u_ingress_event_pipe`` and so on), a chain of reset registers with
nothing between them, which is a plain wire when its count is 0. Each
pipe resets with a unit at one of its ends, never with ``i_rst_n``
(section Reset between units). A
change of the event counts moves the watchdog's timeout cycles in the
interface chapter.

The interface chapter bounds the gap between two progress reports of a
job whose ports are not held. The longest gap is a block that passes
``lm_chol`` and ``lm_wbuild`` alone while its job's REs wait for its
weights, as in a job with one frequency block. Nothing reports for the
job from the matrix's first beat into ``lm_chol`` to the block's exit from
``lm_wbuild``. At K = 16, with two retries that both fail at the check of
the last pivot, that takes:

===================================================  ======
Step                                                 Cycles
===================================================  ======
matrix in, context start and drain start (136        181
beats and about 45 cycles of registers)
two failed attempts, each 809 cycles from its L0 to  1,648
the check of ``d_15`` and 15 more to the next L0
the attempt that succeeds (decomposition chapter)    857
weight build from the first G^-1 beat to the exit    700
(136 beats, up to 169 in post-processing, two pass
pairs with their drains, measurement, factors and
the scaling walk)
total                                                3,386
===================================================  ======

The other gaps are shorter. A job's first matrix enters ``lm_chol`` about
200 cycles plus the memory's read latency after the job is decoded, the
first RE of a full bank reaches the output about 80 cycles after the
bank's last block has left (sections Loads and swaps and Egress), and the
last record write response follows the last block by the memory's write
latency. With the memory answering within 3,000 cycles, the interface
chapter's 4,000 cycles leave about 600 to spare over the table.

The egress view runs about 2 mm, because ``lm_regs_jobq`` must stay with
the job control at the input end, and it passes ``EGRESS_VIEW_STAGES``
(1) each way in ``u_egress_view_job_pipe`` and ``u_egress_view_pipe``.
The job table answers a view port one cycle after its tag, so
``lm_egress`` gets the answer ``EGRESS_VIEW_LAT`` (3) cycles after it
shows the job and holds each result that long before it uses the answer
(section Egress). The latency is derived in the package from the stage
count, so a change of the count moves both ends together.

The narrow bundles of about 0.9 mm between the job control and
``lm_ingress`` have no stage, for these reasons:

* ``cancel`` and ``drop`` are levels that ``lm_regs_jobq`` clears when it
  frees an entry, in the cycle that it sends the retire pulse to
  ``lm_seq``. With a stage, a unit would still see a freed entry's cancel
  after ``lm_seq`` may reuse the tag. The cancel bits reach five units and
  are the only bundle with such a fan-out.
* ``lm_ingress`` checks each view answer against its tag, so its view
  could take stages, but that was not tried.
* The beat tags, the FIFO level and the issues close the tag queue's
  loop, whose depth ``TAGQ_DEPTH`` covers the present round trip, and the
  issue path sets ``ISSUE_LAT`` and with it ``BUILD_SKEW``.

Reset between units
-------------------

``lm_regs_jobq`` takes ``i_rst_n`` straight from the port, because its
APB timing after reset is part of the interface. Every other unit,
``lm_array`` included, takes its reset from a chain of ``RESET_STAGES``
(2) flops of its own in ``lm_top`` (an ``lm_reset_chain``), fed by
``i_rst_n``. The chain flops carry the reset, so they have no reset term.
They are marked keep, because the nine chains hold equal values and
synthesis would otherwise merge them into one, and the last flop of each
chain can then be placed beside its unit, where the unit's own reset tree
starts. Each unit that sends events to ``lm_regs_jobq`` (every unit but
the array) has a second run of the same length, its event tail, which
also takes ``i_rst_n`` and ends at ``lm_regs_jobq``. The units with port
handshakes (``lm_dma``, ``lm_ingress`` and ``lm_egress``) have a third
run, their port tail, which ends at the reset gate of those handshakes.
The runs of a unit share no flop, so each can stand at its own end while
the chain stands at its unit. Apart from ``lm_regs_jobq``, ``i_rst_n``
reaches only the first flop of each chain and tail and the reset gate of
the port handshakes. The other registers of ``lm_top`` reset as
follows:

===================================  ==========================================
Registers                            Reset from
===================================  ==========================================
event pipes of ``lm_ingress``,       the event tail of the sending unit
``lm_egress`` and ``lm_wbuild``,
time block full pipe, egress view
tag pipe
egress credit pipe, egress view      the chain of ``lm_egress``
answer pipe
record response pipe                 the chain of ``lm_dma``
===================================  ==========================================

Take a reset with ``i_rst_n`` low in cycles 0 to L - 1. The chains and
the registers behind them then follow this table:

=============================================  ==============================
Signal or register                             Low or at reset in cycles
=============================================  ==============================
``i_rst_n``                                    0 to L - 1
first flop of every chain and tail             1 to L
last flop of every chain and tail              2 to L + 1
registers of ``lm_regs_jobq``                  1 to L
registers of the other units                   3 to L + 2
reset gate of the stream and AXI handshakes    0 to L + 1
``o_pready``                                   0 to L
masks on the events into ``lm_regs_jobq``      1 to L + 1
=============================================  ==============================

A unit takes inputs again at the end of cycle L + 2, the first cycle in
which it holds its reset values with ``i_rst_n`` high. Until its reset
arrives, in cycles 0 to 2, it runs on with its old state.

The reset gate ANDs each stream and AXI handshake with ``i_rst_n`` and
with every flop of the port tail of the unit behind it (``lm_dma``,
``lm_ingress`` or ``lm_egress``), which releases in the same cycle as the
unit's chain. The ``i_rst_n`` term closes the ports in cycle 0, which the
tails have not seen yet, and the tail flops keep them closed until the
unit holds its reset values, so the only
combinational path from a port to a port is still ``i_rst_n`` through one
AND gate. ``o_pready`` comes from ``lm_regs_jobq`` and takes ``i_rst_n``
alone. For example, a reset of one cycle closes the stream and AXI
handshakes in cycles 0 to 2. In cycle 3 the units still drive them low,
being just out of reset, and ingress raises ``tready`` in cycle 4, which
is the fourth cycle with ``i_rst_n`` high. ``o_pready`` is low in cycles 0
and 1. A reset of three cycles closes the handshakes in cycles 0 to 4,
``tready`` rises in cycle 6 and ``o_pready`` in cycle 4.

``lm_regs_jobq`` runs again from cycle L, two cycles before the units,
which may still show it an event, a done, a count, an activity or a DMA
response from their old state. The units and their pipes reset from the
end of cycle 2, so such an event can reach ``lm_regs_jobq`` up to cycle
2, where it would, for example, count into a counter that must read
zero. Every valid into ``lm_regs_jobq`` is therefore ANDed with every
flop of the event tail of its unit, which together are low in cycles 1
to L + 1.
For L = 1 the masks cover cycles 1 and 2, for L = 2 cycle 2, and from
L = 3 on ``lm_regs_jobq`` is still in reset in cycle 2. In cycle 0 it is
in reset itself. The masks use the tail rather than the chain, so no flop
of a chain drives anything at ``lm_regs_jobq``. In the first layout of
the top with the chains, the tails branched off after the first chain
flop, and the masks of the ``lm_egress`` events took that flop across
the die: the path into ``lm_regs_jobq`` missed setup by 2,154 ps after
the clock tree.

No bundle from ``lm_regs_jobq`` needs a mask. It sends a unit nothing
before software has written both ``CTRL`` and ``DESC_TAIL``, whose
accesses end in cycle L + 3 at the earliest, so the first descriptor
request leaves in cycle L + 5, after the units have left reset in cycle
L + 2. This holds for up to five stages. Retire pulses follow only
completion write responses, which are masked, and the cancel and drop
bits belong to entries that do not exist yet. The bundles between the
other units need no mask either, because those units and the pipes
between them reset in the same cycles. The memory behind the AXI master
is reset by ``i_rst_n`` and is empty from cycle L, and the gate keeps
every AXI handshake low until ``lm_dma`` has left reset too, so neither
side can see a transfer that the other has dropped.

In simulation every chain and tail flop starts in reset, a start value
that synthesis does not read, as the array's reset wave does, because
each unit's checks look only at its own reset. ``lm_top`` holds its own
checks between units off while any chain is low and asserts the reset
rules:

========================  ====================================================
Assertion                 Rule
========================  ====================================================
``a_reset_quiet``         ``o_pready`` is low while ``i_rst_n`` is low, and
                          every stream and AXI handshake is low while
                          ``i_rst_n`` is low or any chain has not released.
``a_events_after_reset``  No valid reaches ``lm_regs_jobq`` from a unit whose
                          own chain has not released.
========================  ====================================================

top_reset_short checks at the ports, after each of its resets of 1, 2 and
3 to 12 cycles, that no stream or AXI handshake is high in the first three
cycles with ``i_rst_n`` high, that ``tready`` rises in the fourth and that
``o_pready`` rises in the second.

Unit ports
----------

Ports use the house prefixes. Vectors indexed by job tag have one bit per
queue entry, ``[JOBS]``. The top's own ports are in the interface chapter.

lm_regs_jobq
~~~~~~~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
APB4 slave                  in   ``i_psel`` ... ``o_pslverr`` as the top,
                                 ``o_pready`` before the top's reset gate
o_dreq_valid/ready/addr     out  descriptor read (2 beats), ``o_dreq_job``
i_dbeat_valid/job/index     in   descriptor beats, ``i_dbeat_data``,
                                 ``i_dbeat_err``
o_cwr_valid/ready/addr      out  completion write, ``o_cwr_data`` (256)
i_cwr_done_valid/err        in   its response
i_fetch_job, o_fetch        --   fetch port, ``job_entry_t``
i_view_job, o_view          --   ``[VIEW_PORTS]`` view ports,
                                 ``job_view_t``
o_retire_valid/job          out  an entry was freed
o_job_cancel, o_job_drop    out  ``[JOBS]``
i_stat_valid/job/flags      in   ``[NSTAT]`` events ORed into job status
i_wpath_done_valid/job      in   from ``lm_wbuild``
i_stream_done_valid/job     in   from ``lm_egress``
i_stream_short_valid/job    in   from ``lm_seq``: cancel the rest
i_tb_full_valid/job/t       in   from ``lm_wstore``
i_ingress_activity_*,       in   watchdog activity, each a valid and a
i_egress_activity_*,             job: RE in, result out, block done
i_blk_done_valid/job
i_mat_valid/ready/first/    in   the matrix handshake, whose first beat
job                              taken is activity
i_cnt_*                     in   counter increments
o_irq                       out  interrupt
==========================  ===  ==========================================

lm_dma
~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
AXI4 master                 out  ``o_axi_*`` / ``i_axi_*`` as the top, the
                                 valids and readies before the top's reset
                                 gate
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
o_fetch_job, i_fetch        --   fetch port of the job table
o_head_view_job,            --   ``VIEW_HEAD`` port, for the tag queue
i_head_view
o_next_view_job,            --   ``VIEW_NEXT`` port, for the next bank
i_next_view
i_retire_valid/job          in   freed entry
i_job_cancel                in   ``[JOBS]``
o_hreq_*                    out  H fetch to ``lm_dma``
o_blk_valid/ready/info      out  token to ``lm_gram``, ``cfg`` filled
i_slot_free_valid/slot      in   from ``lm_wbuild``
i_blk_done_valid/info       in   from ``lm_wbuild``
i_bld_req/len               in   from ``lm_wbuild``
o_bld_grant                 out  one cycle
i_tag_valid/tag             in   ``beat_tag_t`` from ``lm_ingress``
i_fifo_level                in   ingress FIFO level
o_issue_valid/issue         out  ``filt_issue_t`` to ``lm_ingress``
i_egress_credit             in   one pulse per entry leaving egress
i_bank_state/job/t          in   ``[BANKS]`` from ``lm_wstore``
o_rd_open_valid/bank        out  FULL to READING
o_load_valid/ready          out  load block: ``bank``, ``f``, ``dir``,
                                 ``swaps``
i_load_zero_valid/zero      in   loaded block failed or poisoned
i_load_done                 in   last word of the load sent to the array
o_rd_close_valid/bank       out  READING to FREE
o_free_job_valid/job        out  free a cancelled job's banks
o_stream_short_valid/job    out  short job's end marker issued
==========================  ===  ==========================================

lm_gram, lm_chol, lm_wbuild
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three units take their job fields from the token and have no port to
the job table. Each sees ``i_job_cancel``.

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
i_blk_* / o_blk_ready       --   ``lm_gram``: token from ``lm_seq``
i_hbeat_* / o_hbeat_ready   --   ``lm_gram``: H beats from ``lm_dma``
o_mat_valid/ready           --   ``lm_gram`` out, ``lm_chol`` in:
                                 ``first``, ``last``, ``info``, ``data``
o_inv_valid/ready           --   ``lm_chol`` out, ``lm_wbuild`` in, same
o_diag_valid/beat           --   ``lm_gram`` out, ``lm_wbuild`` in:
                                 ``N_j`` and the block-last marker
i_hrd_valid/slot/layer/     in   ``lm_gram`` H store read, ``o_hrd_data``
half                             after ``HRD_LAT``
o_bld_req/len, i_bld_grant  --   ``lm_wbuild`` build request and grant
o_bld_*                     out  ``lm_wbuild`` to ``lm_array``: valid,
                                 first, high, conj, row (16), col (32)
o_drain_valid/mode/index    out  ``lm_wbuild`` to ``lm_array``, and
                                 ``i_drain_valid/data`` back
o_wr_*                      out  ``lm_wbuild`` to ``lm_wstore``: valid,
                                 job, t, f, index, data, tb_last;
                                 ``i_wr_ready``
o_rwr_*                     out  ``lm_wbuild`` record writes to ``lm_dma``
o_slot_free_*,              out  ``lm_wbuild`` to ``lm_seq``
o_blk_done_*
o_wpath_done_valid/job      out  ``lm_wbuild`` to ``lm_regs_jobq``
o_retry_inc, o_fail_inc     out  ``lm_chol`` counter increments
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
o_swap_done                 out  pulse ``ARRAY_SWAP_DONE_LAT`` cycles
                                 after a swap beat entered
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

Each of the four groups is an ``lm_array_group``. Every forward input
``i_<name>`` has an output ``o_<name>`` of the same type, its registered
copy for the next group, and every drain chain input ``i_drain_<name>``
from the next group has an output ``o_drain_<name>`` to the group before:

==============================  =======  ======================================
Port                            Dir      Meaning
==============================  =======  ======================================
i_group                         in       the group's place in the column (0 to
                                         3, rows ``4 i_group`` to
                                         ``4 i_group + 3``), tied by
                                         ``lm_array``
i_filt_*, o_filt_*              in, out  valid, dir, half, first, last, tag
i_bld_*, o_bld_*                in, out  valid, first, high, conj
i_op_data, o_op_data            in, out  shared operands (1024)
i_row, o_row                    in, out  build row operands (16 x 32), this
                                         group's rows first
i_active, o_active              in, out  active weight set
i_load_*, o_load_*              in, out  valid, set, row, reg, data, ``exp``
                                         (2 lanes), gain
i_request_*, o_request_*        in, out  drain request on its way out: valid,
                                         mode, index
i_res, i_exp, o_res, o_exp      in, out  result chain, two lanes and their
                                         exponents for each of 16 places
i_drain_*, o_drain_*            in, out  drain chain: valid, mode, index and
                                         the word, zero in the lanes of groups
                                         not yet passed
==============================  =======  ======================================

lm_wstore, lm_ingress, lm_egress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================  ===  ==========================================
Port                        Dir  Meaning
==========================  ===  ==========================================
i_wr_* / o_wr_ready         --   ``lm_wstore`` writes from ``lm_wbuild``
o_bank_state/job/t          out  ``lm_wstore`` state per bank
i_rd_open/load/rd_close/    in   ``lm_wstore`` commands from ``lm_seq``,
free_job                         ``i_load_swaps`` with every load
i_swap_done                 in   ``lm_wstore``: swap pulse from
                                 ``lm_array``
o_wload_*                   out  ``lm_wstore`` to ``lm_array``, each word
                                 with its exponents and its layer's gain
o_load_zero_*, o_load_done  out  ``lm_wstore`` to ``lm_seq``
o_tb_full_valid/job/t       out  ``lm_wstore``: a bank turned full
o_view_job, i_view          --   ``lm_ingress`` and ``lm_egress``: view
                                 port of the job table
i_job_cancel, i_job_drop    in   ``lm_ingress``
i_sant_*, i_slyr_*          in   ``lm_ingress`` stream inputs, the
                                 ``tready`` before the top's reset gate
o_tag_valid/tag             out  ``lm_ingress`` beat tags to ``lm_seq``
i_issue_valid/issue         in   ``lm_ingress`` issues from ``lm_seq``
o_fifo_level                out  ``lm_ingress`` FIFO level
o_filt_*                    out  ``lm_ingress`` filter beats to the array
i_res_*                     in   ``lm_egress`` results, with
                                 ``gain`` (``g_k`` per layer lane)
o_credit                    out  ``lm_egress`` one entry left its FIFO
o_mant_*, o_mlyr_*          out  ``lm_egress`` stream outputs, the
                                 ``tvalid`` before the top's reset gate
o_stream_done_valid/job     out  ``lm_egress``: end marker left
o_activity_*, o_cnt_*       out  ``lm_ingress`` and ``lm_egress``
                                 watchdog activity and counters
==========================  ===  ==========================================
