Interface
=========

Lalitpur-MIMO is one clock domain, ``i_clk`` at 360 MHz, with one
synchronous active-low reset, ``i_rst_n``. Software programs it over APB4,
places 64-byte job descriptors in a ring in memory and rings a doorbell.
The block fetches each descriptor, channel estimates and writes results
over one 256-bit AXI4 master, takes antenna samples or layer symbols on an
AXI4-Stream input and returns layer symbols or antenna samples on an
AXI4-Stream output. Completions are written to a second ring and signalled
on ``o_irq``.

Ports
-----

==================  ====  =======  ==============================================
Port                Dir   Width    Use
==================  ====  =======  ==============================================
i_clk               in    1        clock
i_rst_n             in    1        synchronous reset, active low
i_psel              in    1        APB4 select
i_penable           in    1        APB4 enable
i_pwrite            in    1        APB4 write
i_paddr             in    12       APB4 byte address
i_pwdata            in    32       APB4 write data
i_pstrb             in    4        APB4 write strobes
i_pprot             in    3        APB4 protection (ignored)
o_prdata            out   32       APB4 read data
o_pready            out   1        APB4 ready
o_pslverr           out   1        APB4 error
o_axi_aw*           out            AXI4 write address: id 4, addr 40, len 8,
                                   size 3, burst 2, lock 1, cache 4, prot 3,
                                   qos 4, valid; ``i_axi_awready``
o_axi_w*            out            write data: data 256, strb 32, last,
                                   valid; ``i_axi_wready``
i_axi_b*            in             write response: id 4, resp 2, valid;
                                   ``o_axi_bready``
o_axi_ar*           out            read address, same fields as aw;
                                   ``i_axi_arready``
i_axi_r*            in             read data: id 4, data 256, resp 2, last,
                                   valid; ``o_axi_rready``
i_sant_t*           in             antenna samples in: tdata 1024, tlast,
                                   tuser 16, tvalid; ``o_sant_tready``
i_slyr_t*           in             layer symbols in: tdata 512, tlast,
                                   tuser 16, tvalid; ``o_slyr_tready``
o_mant_t*           out            antenna samples out: tdata 1024, tlast,
                                   tuser 16, tvalid; ``i_mant_tready``
o_mlyr_t*           out            layer symbols out: tdata 512, tlast,
                                   tuser 16, tvalid; ``i_mlyr_tready``
o_irq               out   1        interrupt, level, active high
==================  ====  =======  ==============================================

Streams
-------

Each lane of a stream is one complex int16 sample, I in bits [15:0] and Q
in bits [31:16] of the lane. An antenna beat carries 32 lanes, antenna
``32b + n`` in lane ``n`` of beat ``b``, so an RE takes ``ceil(M/32)``
beats. A layer beat carries layer ``k`` in lane ``k``. ``tlast`` is set on
the last beat of the last RE of every OFDM symbol.

An uplink job reads antenna beats on ``sant`` and writes layer beats on
``mlyr``. A downlink job reads layer beats on ``slyr`` and writes antenna
beats on ``mant``. Input lanes at or beyond M (antenna) or K (layer) are
ignored. Output lanes at or beyond K or M are 0. A sample is clipped when
its I or Q is -32768 or 32767, in a lane below M (antenna) or K (layer).

``tuser`` on the inputs:

=========  ========================================================
Bits       Meaning
=========  ========================================================
0          start of job, on the first beat of a job's first symbol
15:8       job number of that job, low 8 bits of its ring index
=========  ========================================================

``tuser`` on the outputs, valid on every beat of an RE:

=========  ========================================================
Bits       Meaning
=========  ========================================================
0          start of job, on the first beat of a job's first RE
1          excess RE (after the nsc-th RE of its symbol), lanes 0
2          zeroed block (failed or poisoned weights), lanes 0
3          job cancelled by an abort or a watchdog timeout, lanes 0
4          at least one input sample of this RE was clipped
15:8       job number
=========  ========================================================

A start of job on an output ends any symbol that the previous job left
open, so a consumer must treat it as a symbol boundary.

Jobs on the stream
------------------

Jobs consume their streams in ring order. Ingress keeps the oldest job
that has not yet taken its stream, and compares the job number of every
start of job with it, modulo 256:

* equal: the job's stream starts;
* older (difference 128 to 255): the beats belong to a job that has
  already ended and are dropped up to the next start of job;
* newer (difference 1 to 127): the jobs in between get no stream and end
  short, then the stream starts for the named job once it is in the queue.

A job takes exactly ``nsym`` symbols, counted by ``tlast``. A start of job
before that ends the job short. REs after the ``nsc``-th and before
``tlast`` are excess. Beats that arrive while no job is waiting for a
stream, or before the first start of job, are dropped and counted, except
that a start of job that names the next job in ring order or a newer one
is held, with the beats behind it, until that job is in the queue. A job
whose descriptor is malformed or could not be read takes no stream.

Only the stream of the waiting job's direction is read. The other input
is held by back-pressure once up to two of its beats have entered its
input buffer, except that beats on it whose start of job names an ended
job or the waiting job are dropped. A start of job on the other input
never ends the waiting job, because the two sources may legitimately
overlap. A job's stream therefore ends early only at a start of job on its
own input, an abort or a watchdog timeout. Some further rules, with the
outcome:

=======================================  =====================================
Case                                     Outcome
=======================================  =====================================
``tlast``, a start of job, an abort or   the RE is completed with zero
a timeout in the middle of an uplink RE  samples for its missing antennas
(after half 0)                           and is filtered as one RE
an excess RE with a clipped sample       it is flagged and counted as clipped
beats dropped before a job's start       DROPPED is set for the next job of
                                         that input to meet a start of job,
                                         as described below
a job skipped by a newer job number      MISSING is set for it, not SHORT
an RE of an aborted or timed-out job     lanes 0, tuser bit 3 with its own
that is filtered after the cancel takes  start-of-job, excess and clip bits,
effect                                   bit 2 clear
=======================================  =====================================

Each input keeps its own record of dropped beats, whatever the reason for
the drop: no job waiting, no start of job yet since reset, the number of
an ended job, or the rest of a stream that a timeout ended. The record is
charged to the next job of that input's direction that meets a start of
job on that input, either its own, which starts its stream, or a newer
one, which ends it as missing. That job completes with DROPPED, and the
record is cleared. A job of the other direction never takes it, so beats
dropped on the other input while a job waits never flag the waiting job.

A job that leaves without meeting a start of job on its input passes the
record on to the next job of that input. This happens to a job whose
descriptor was malformed or unreadable, and to a job that a watchdog
timeout ends before its stream starts. A job that ingress ends because
of its abort takes the record of its input at that point, as a start of
job would, so a set record gives the aborted job DROPPED. Cancelling a job's weight path, after an abort, a timeout or a short
stream, touches neither record, and a change of direction between jobs
moves or clears nothing, so a record waits for the next job of its own
direction. Reset clears both records.

An abort ends the job's stream as soon as it takes effect, so an aborted
job never waits for its stream or for the watchdog. A job that waits for
its stream ends at once, a job that is taking its stream ends after its
open RE has been completed, and a job that ingress reaches after its
abort ends without a stream. Beats of the job that wait in its input
buffer when the abort takes effect, at most two, are discarded with the
rest, however early the port took them. Its blocks then drain and it
completes ABORTED. The part of its stream that arrives later is taken and
discarded: the rest of a stream that the abort cut, up to the next start
of job, and a start of job that names the aborted job with the beats
behind it. Ingress knows the aborted job by its number until it takes up
the job 32 numbers later, which uses the same queue entry. These beats
are not counted in DROP_COUNT, touch neither record and flag no job, so
the jobs behind an aborted job see the same outcome whether its stream
comes or not. Each of them counts as progress for the job that ingress
waits for (section Registers, watchdog).

Only a job that ingress ends because of its abort is known this way. A
job whose stream ended short, missing or by a timeout before the abort,
and a job whose descriptor turned out malformed or unreadable, keep the
usual rules for beats that arrive later. Where an abort and a start of
job that names a newer job reach ingress close together, either may end
the aborted job, so its flags may include MISSING. The jobs behind it see
the same outcome either way.

For example, take uplink job 4 and downlink job 5, with job 4's antenna
stream late. Five beats of ended job 3 that arrive on the layer input
while job 4 waits are dropped and counted. Job 4 completes without
DROPPED and job 5 with it. If job 4 had instead timed out before its
stream arrived, that stream would be dropped and counted as the beats of
an ended job, and the next uplink job, not job 5, would get DROPPED. Had
job 4 been aborted, its late stream would be discarded without a count and
no job would get DROPPED for it.

Registers
---------

All registers are 32 bits wide and word aligned, and address bits [1:0]
are ignored. An access to an address outside this map completes with
``o_pslverr`` set and reads 0. A write to a read-only register is ignored
without error, and a write-only register reads 0. Bits outside the named
fields read 0 and ignore writes. ``o_pready`` is low in the first cycle
after reset and high in every cycle after that, so every access takes two
cycles, also one whose setup phase is that first cycle.
``o_pslverr`` is valid in the access phase and keeps its value until the
next setup phase. Read data is sampled in the setup phase and a write
takes effect at the end of the access phase.

=======  ================  ======  ===========  ===================================
Offset   Name              Access  Reset        Fields
=======  ================  ======  ===========  ===================================
0x000    ID                RO      0x4C4D0100   block and version
0x004    CONFIG            RO      0xCF201040   [7:0] M_MAX, [15:8] K_MAX,
                                                [23:16] queue depth, [31:24] max
                                                frequency blocks
0x008    CTRL              RW      0            [0] ENABLE descriptor fetch
0x00C    STATUS            RO      0x100        [5:0] jobs in the queue,
                                                [8] idle
0x010    DESC_BASE_LO      RW      0            ring base [31:6], [5:0] read 0
0x014    DESC_BASE_HI      RW      0            ring base [39:32] in [7:0]
0x018    DESC_SIZE         RW      0            [3:0] log2 of entries
0x01C    DESC_HEAD         RO      0            [15:0] descriptors taken
0x020    DESC_TAIL         RW      0            [15:0] doorbell
0x030    CPL_BASE_LO       RW      0            ring base [31:5], [4:0] read 0
0x034    CPL_BASE_HI       RW      0            ring base [39:32] in [7:0]
0x038    CPL_SIZE          RW      0            [3:0] log2 of entries
0x03C    CPL_HEAD          RO      0            [15:0] completions written
0x040    CPL_TAIL          RW      0            [15:0] completions consumed
0x050    IRQ_STATUS        W1C     0            [0] COMPLETE, [1] ERROR,
                                                [2] TB_READY
0x054    IRQ_ENABLE        RW      0            same bits
0x058    IRQ_COAL_COUNT    RW      1            [7:0] completions per interrupt
0x05C    IRQ_COAL_TIMER    RW      0            [23:0] cycles, 0 is off
0x060    ABORT             WO      0            [7:0] job number, [31] go
0x064    WDOG_LIMIT        RW      0            cycles without progress, 0 is off
0x070    PROGRESS          RO      0            [7:0] oldest job number,
                                                [8] oldest job valid,
                                                [9] its first time block ready,
                                                [19:16] its time blocks ready
0x080    SAT_COUNT0..15    RO      0            uplink saturations of layer k,
                                                at 0x080 + 4k
0x0C0    CLIP_COUNT        RO      0            clipped input REs
0x0C4    DROP_COUNT        RO      0            dropped input beats
0x0C8    RETRY_COUNT       RO      0            decomposition retries (a block
                                                that fails counts 2)
0x0CC    FAIL_COUNT        RO      0            blocks that failed after two
                                                retries (poisoned blocks do not
                                                count)
0x0D0    DL_SAT_COUNT      RO      0            downlink antenna saturations
0x0FC    COUNTER_CLEAR     WO      0            any write clears 0x080-0x0D0
=======  ================  ======  ===========  ===================================

A write to a read-write register changes only the bytes whose ``i_pstrb``
bit is set. For IRQ_STATUS and ABORT a byte whose strobe is low is taken
as 0, and any write to COUNTER_CLEAR clears the counters whatever its
strobes. The counters saturate at 2^32 - 1, and DL_SAT_COUNT adds the
number of saturated antennas that the egress reports in each cycle.

The ring pointers are free-running 16-bit counts and the entry used is the
count modulo the ring size, so a ring is full when the two counts differ by
its size. While CTRL.ENABLE is set, the queue has a free entry and fewer
descriptors have been fetched than DESC_TAIL names, the block reads the
next descriptor. Several reads can be under way. DESC_HEAD counts the
descriptors whose read has returned, so software may rewrite a slot once
DESC_HEAD has passed it, and DESC_TAIL must never run more than the ring
size ahead of DESC_HEAD. Clearing ENABLE stops new reads while the reads
under way complete. The ring bases and sizes should only change while
STATUS shows idle. STATUS counts every queue entry in use, from the start
of its descriptor read until the write response of its completion, and
idle is set when that count is 0.

A job number is the low 8 bits of the descriptor's ring index, and its low
5 bits name the queue entry. Writing ABORT with go set cancels the named
job if it is in the queue and its weight path or stream is still running.
Ingress stops taking the job's stream at once (section Jobs on the
stream), its blocks drain without computing and it completes with status
ABORTED. An abort of a job number that is not in the queue, of a job whose
descriptor was malformed or unreadable, or of a job that has finished its
work and only waits for its completion, is ignored. If the descriptor of an
aborted job turns out malformed or unreadable, that status is reported
instead.

The watchdog watches the oldest job whose completion has not yet been
issued. While WDOG_LIMIT is not 0, that job is decoded, and its weight
path or its stream is still running, the watchdog counts the cycles in
which no unit reports progress for it and restarts at every report.
Progress is an RE taken in or sent out for that job, a matrix entering
the decomposition, a block leaving the weight build, or, while ingress
waits for the job's stream, a beat of an aborted job's stream that
ingress discards. At the
limit the job is cancelled, its remaining input beats are dropped and it
completes with status TIMEOUT (or ABORTED, if it was aborted first). A job
that is merely queued behind the oldest one, or that has finished and
waits for room in the completion ring, is never counted, so it never
times out. The count restarts when the oldest job changes.

A job whose ports are not held reports progress at least every 4,000
cycles, so a WDOG_LIMIT of at least 4,000 never ends it. The ports are
not held when the job's stream is offered and its output taken without
pause, and the memory accepts every transfer at once and answers within
3,000 cycles. The longest gap is one block with two late retries passing
the decomposition and the weight build alone (microarchitecture chapter,
section Bundles between units).

Each unit reports progress from a register, and the report passes
further registers on its way to the watchdog, whose count restarts in the
cycle the report arrives. The registers from an RE at the port to the
watchdog are not the same on the two sides:

==============  ======================================================  ======
Progress        Registers on the way                                    Cycles
==============  ======================================================  ======
RE sent out     report (loaded with the output register), 2 stages      3
                between the units, watchdog input
RE taken in     input slice, report (loaded when framing takes the      4
                beat), 1 stage between the units, watchdog input
==============  ======================================================  ======

The cycles are counted from the first cycle in which the RE is on the
output port, or from the transfer at the input port. An RE taken in waits
longer while the FIFO is full. A block leaving the weight build and a
matrix entering the decomposition each pass 1 register after the report.

A job whose last progress is an RE sent out therefore times out
WDOG_LIMIT + 3 cycles after that RE, and one whose last progress is an
RE taken in, WDOG_LIMIT + 4 cycles after it. A report that arrives in the
cycle of the timeout still restarts the count. For example, with
WDOG_LIMIT = 1003 and the last output RE in cycle 0, the timeout falls in
cycle 1006, so an RE taken in by cycle 1002 keeps the job running and
one taken in at cycle 1003 comes too late. Between two REs on the same
side the delays cancel, so the stages do not change how long the input
may pause without a timeout.

A completion is counted for the interrupt when its write response returns.
IRQ_STATUS.COMPLETE is set when IRQ_COAL_COUNT completions are pending (a
count of 0 acts as 1), or IRQ_COAL_TIMER cycles after the first pending
completion when the timer is not 0. Either event clears the pending count
and the timer. A new IRQ_COAL_COUNT takes effect at the next completion.
ERROR is set at once for a completion whose code is not OK or whose flags
include PIVOT_FAIL, H_ERR or REC_ERR, and for an error response on a
completion write. TB_READY is set every time a weight bank turns full. ``o_irq`` leaves a register that follows the status as it is
written, so it rises and falls in the same cycle as the IRQ_STATUS bits
that set or clear it. A write to IRQ_ENABLE shows on ``o_irq`` one cycle
after the register takes it.

PROGRESS describes the oldest job whose completion has not been issued.
Bit 9 is set once the first time block (t = 0) of that job is in a full
bank, and bits [19:16] count the time blocks of that job that have turned
full so far, saturating at 15. The
register reads 0 while every job in the queue has issued its completion,
so also while the queue is empty.

When two requests meet in one cycle, the outcome is:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests
     - Outcome
   * - DESC_TAIL write while descriptor reads are under way
     - The reads complete, and fetching goes on up to the new tail from the next cycle.
   * - ABORT of a job in the cycle in which its last done event arrives
     - The abort takes effect and the job completes ABORTED.
   * - ABORT of a job whose completion record is issued in that cycle or earlier
     - The abort is ignored and the record keeps the job's status.
   * - ABORT and a watchdog timeout of the same job
     - The job completes ABORTED, and the rest of its stream is dropped and counted as after a timeout.
   * - ABORT of a job number that is not in the queue
     - Ignored.
   * - Counter read whose setup phase is the cycle of an increment
     - The read returns the value before the increment.
   * - W1C write to IRQ_STATUS in the cycle of a new event for the same bit
     - The bit stays set.
   * - COUNTER_CLEAR in the cycle of an increment
     - The counter reads 0 and the increment is lost.
   * - Status event for a job whose completion record is issued in that cycle or earlier
     - The event is not reported.

Descriptor
----------

A descriptor is 64 bytes, little endian, at ``DESC_BASE + 64 * (index mod
size)``.

=======  =========  =================================================
Word     Bits       Field
=======  =========  =================================================
0        0          direction, 0 uplink, 1 downlink
0        2:1        algorithm, 0 MMSE, 1 ZF, 2 RZF
0        14:8       M, antennas
0        20:16      K, layers
0        28:24      nb, subcarriers per frequency block
1        11:0       nsc, subcarriers
1        19:16      nsym, symbols
1        27:24      nt, symbols per time block
2        31:0       noise variance, unsigned, Gram units
3        31:0       regularization term, unsigned, Gram units
4        7:0        output shift, signed
6        31:0       H base address [31:0]
7        7:0        H base address [39:32]
8        23:0       H block stride, bytes
10       31:0       record base address [31:0]
11       7:0        record base address [39:32]
12       31:0       cookie, copied into the completion
=======  =========  =================================================

Other words and bits are ignored. A descriptor is malformed, and its job
runs nothing and takes no stream, when any of these holds:

* algorithm 3,
* M not a multiple of 8 in 8 to 64,
* K outside 1 to 16 or above M,
* nb outside 1 to 16, nt outside 1 to 14 or nsym outside 1 to 14,
* nsc zero, or more than 207 frequency blocks (``ceil(nsc/nb) > 207``),
* H base not a multiple of 32, or H stride not a multiple of 32 or below
  ``4 K M`` bytes,
* record base not a multiple of 128.

H for block ``(t, f)`` is at ``H_base + (t nfb + f) stride``, layer-major,
layer ``j`` occupying ``M/8`` beats of 32 bytes with antenna ``8b + n`` in
lane ``n`` of beat ``b``.

Completion record
-----------------

A completion is 32 bytes at ``CPL_BASE + 32 * (CPL_HEAD mod size)``,
written as one beat. Completions are written in ring order, oldest queue
entry first. A job whose descriptor was malformed or unreadable completes
as soon as it is the oldest. Any other job completes once its weight path
has finished (every block built and every record write acknowledged) and
its stream has finished (its last output beat has been transferred), in
whichever order those two arrive. A completion is issued when the block
queues its write, which can be before its address is on the bus. From
then on it takes its place in the ring and PROGRESS no longer describes
its job. The ring is full when the records issued, counting those still
waiting for their write response, run the size of the ring ahead of
CPL_TAIL. The block then waits, and a job that waits for room does not
time out. CPL_HEAD advances and the queue entry is freed when the write
response returns, also for an error response, which sets
IRQ_STATUS.ERROR.

=======  ==========  ================================================
Word     Bits        Field
=======  ==========  ================================================
0        7:0         job number
0        11:8        status code
0        31:16       status flags
1        15:0        ring index of the descriptor
2        31:0        cookie
3-7                  0
=======  ==========  ================================================

The flags are the OR of every status event that the units reported for
the job before its record was issued. The cookie of a DESC_ERR completion
is whatever the failed read returned and must be ignored.

=====  ==========  ====================================================
Code   Name        Meaning
=====  ==========  ====================================================
0      OK          the job ran, see the flags
1      MALFORMED   the descriptor broke a rule above, nothing ran
2      DESC_ERR    the descriptor read returned an error response,
                   whatever its fields
3      ABORTED     the job was aborted by software
4      TIMEOUT     the watchdog ended the job
=====  ==========  ====================================================

=====  ==============  ===============================================
Flag   Name            Set when
=====  ==============  ===============================================
0      DEAD            a layer of some block was dead
1      WEAK            a layer of some block was weak
2      RETRIED         some block needed a retry
3      PIVOT_FAIL      some block failed after two retries
4      H_ERR           an H read returned an error response
5      REC_ERR         a record write returned an error response
6      DROPPED         beats on this job's input were dropped ahead
                       of it, see Jobs on the stream
7      SHORT           a symbol or the whole stream ended early
8      EXCESS          some symbol had excess REs
9      CLIPPED         some input sample was clipped
10     OUT_SAT         some output saturated
11     MISSING         the stream never arrived for this job
=====  ==============  ===============================================

Block record
------------

Each coherence block of a job that runs gets a 128-byte record at
``record_base + 128 (t nfb + f)``, written when its weights are written.

=======  ==========================================================
Bytes    Field
=======  ==========================================================
0-63     16 FP32 values, layer k at 4k: uplink SINR, downlink
         column power (0 for excluded layers)
64-65    dead layer mask
66-67    weak layer mask
68       retries
69       [0] failed, [1] DMA error, [2] downlink
70       normalization exponent s
71       job number
72-73    time block t
74-75    frequency block f
76-127   0
=======  ==========================================================

A layer is dead when its H column is all zero, or on the downlink when
the measured power of its precoder column is zero. An uplink layer is weak
when its measured gain is turned too far, and a downlink layer when its
precoder column cannot be held in direction (numerics chapter, sections
Measurement and factors and Downlink column tests). Dead and weak layers
are excluded, with zero weights and a value of 0.

The uplink SINR is measured on the layer's filter row with the
descriptor's noise variance, whatever the algorithm, so a ZF job must give
it as well. With a noise variance of 0 the value is the SINR against the
residual interference of the rounded weights, and a layer that sees none
(K = 1, for example) reports +inf.

A poisoned block's record has only the DMA error flag and the identifying
fields set, so its values, masks, retries, downlink bit and ``s`` are 0.

AXI4 master
-----------

Every read uses ARID 0 and every write AWID 0, so responses return in
order. Bursts are INCR of 32-byte beats (size 5), at most 16 beats, and
never cross a 4 KiB boundary. AxCACHE is 0b0011, AxPROT 0b000, AxLOCK 0
and AxQOS 0. All write strobes are set. At most 32 read bursts are
outstanding. RREADY can stay low on H read data for as long as the weight
banks hold time blocks that wait for their streams, and every read issued
behind that data, descriptor reads included, waits with it.

=====================  ==========================================
Response error on      Effect
=====================  ==========================================
descriptor read        the job completes with DESC_ERR
H read beat            the block is poisoned, flag H_ERR
block record write     flag REC_ERR, the job completes
completion write       IRQ_STATUS.ERROR is set
=====================  ==========================================

A cancelled job whose last block was not fetched yet gets one more read of
its first H block, which ends its weight path. An error response on that
read is reported as H_ERR of the cancelled job like any other H error.

Reset
-----

While ``i_rst_n`` is low, ``o_pready``, every ``tready``,
``o_axi_arvalid``, ``o_axi_awvalid`` and ``o_axi_wvalid`` are low, so no
port accepts or starts a transfer. After reset the queue is empty, both
weight banks are free, every register holds its reset value and ingress
drops beats until a start of job. An APB access that starts in the first
cycle after reset completes normally. The stream and AXI handshakes
(every ``tvalid`` and ``tready``, and the AXI valids and readies that
the block drives) stay low for two more cycles after ``i_rst_n`` rises
while the reset reaches the units, so they are low in the first three
cycles with ``i_rst_n`` high and ``tready`` rises in the fourth. The
memory behind the AXI master is in the same reset domain.
