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
``lm_wbuild`` checks the cancel flag until the block's first word goes to
the store, writes nothing for a cancelled block and releases its slot. ``lm_seq``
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
length ``2K`` once the bank for the block's time block accepts writes and
its operands are ready. ``lm_seq`` answers with a one-cycle ``bld_grant``
and treats the array as busy for the next ``2K`` cycles, in which
``lm_wbuild`` drives ``bld_valid`` every cycle. A drain request issued
more than ``ARRAY_BLD_LAT`` cycles after the last step sees the final
accumulators. Words are drained one per cycle, each returned
``ARRAY_DRAIN_LAT`` cycles after its request. A
drain can overlap filter work but not another build.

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
sends each weight word with its exponent ``F``.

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
                                 (32 lanes of signed ``EXP_W``)
i_wload_*                   in   valid, dir, index, data, ``exp`` (2 lanes)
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
o_wload_*                   out  ``lm_wstore`` to ``lm_array``
o_tb_full_valid/job/t       out  ``lm_wstore``: a bank turned full
i_sant_*, i_slyr_*          in   ``lm_ingress`` stream inputs
o_beat_*                    out  ``lm_ingress`` FIFO head, data and tag
o_stream_short_*            out  ``lm_seq``: short job's end marker issued
i_res_*                     in   ``lm_egress`` results
o_mant_*, o_mlyr_*          out  ``lm_egress`` stream outputs
o_room                      out  ``lm_egress`` room for ``EGRESS_ROOM``
o_stream_done_valid/job     out  ``lm_egress``: end marker left
==========================  ===  ==========================================
