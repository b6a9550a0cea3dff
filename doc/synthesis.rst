Synthesis
=========

We synthesize every unit on its own and the whole ``lm_top`` at full size,
in the macro build (``LM_MACROS`` defined), at the slow corner of ASAP7
with the RVT cells and the RAM macros. The RAM wrappers turn into
``fakeram7`` and ``fakeregfile`` macros, and everything else into standard
cells. The target is one 360 MHz clock (2,778 ps).

Running it
----------

``make synth SYNTH_TOP=<module>`` synthesizes one module and writes the
netlist and the log to ``build/synth/<module>/``. A unit is read from the
packages, its own file and the ``rtl`` folder for the modules below it.
``lm_top`` is read from ``rtl/lm_top.f``. The target is not part of CI.
Which tool runs it, and notes on reading its log, are in ``tools/``.

Slack is measured against an estimate of the layout (wire loads from the
area, a clock tree and buffers at the ports). Synthesis trades time that a
path does not need for area, so a met clock usually shows a slack of only a
few picoseconds. Hold is not timed by synthesis and is left to the layout.

Constraints
-----------

All runs use ``syn/lm_top.sdc``, the same file that the layout flow reads.

===================== ======================================================
Item                  Value
===================== ======================================================
clock ``core_clock``  2,778 ps on ``i_clk``
setup uncertainty     60 ps
hold uncertainty      20 ps
input delay (max)     30 % of the period (833.4 ps) on every input
input delay (min)     40 ps
output delay (max)    30 % of the period on every output
output delay (min)    -20 ps
driving cell          ``BUFx2_ASAP7_75t_R`` on every input
output load           2 fF
reset ``i_rst_n``     synchronous, timed as an ordinary input
===================== ======================================================

The port budgets assume that both sides of every port are registered. That
holds inside ``lm_top`` for most unit ports, but a unit that passes a port
combinationally to another port (``lm_seq``) is left 40 % of the period
for that path, so its unit slack is pessimistic.

Cells with the ``x1p`` and ``xp`` drive suffixes, scan flip-flops (``SDF*``)
and clock gates (``ICG*``) are not used.

Unit results
------------

Each row was measured by ``make synth SYNTH_TOP=<unit>``. Area is in µm²
and includes the macros, whose count is given separately. Register counts
are flip-flop bits after synthesis removed constant and duplicate bits.

============== ========= ========== ====== ========== ========
Unit           Cells     Registers  Macros Area       Slack
============== ========= ========== ====== ========== ========
lm_regs_jobq   41,072    11,330     0      5,934.8    +4 ps
lm_dma         9,466     2,634      0      1,400.3    +443 ps
lm_seq         4,172     324        0      538.1      +377 ps
lm_gram        182,085   26,115     40     56,460.5   +1 ps
lm_chol        376,860   64,588     48     64,323.0   +69 ps
lm_sfu         22,098    3,814      0      3,000.5    +38 ps
lm_fp32_fma    4,222     545        0      562.6      +6 ps
lm_wbuild      239,957   46,645     24     39,365.8   +93 ps
lm_wstore      33,571    2,660      216    599,298.1  +504 ps
lm_array       see below                                     +2 ps
lm_ingress     20,372    5,430      17     7,675.7    +250 ps
lm_egress      56,716    10,177     17     11,447.0   +343 ps
============== ========= ========== ====== ========== ========

``lm_array`` was measured before the accumulator change described under
paths to fix.

The macros are ``fakeram7_256x256`` (8 in ``lm_gram``, 216 in
``lm_wstore``), ``fakeregfile_128x64`` (16 in ``lm_chol``, 17 in
``lm_ingress``) and ``fakeregfile_64x64`` (the rest). ``lm_wstore`` is
almost all macro area.

The latest path of each unit is listed below. Where the clock is met with
under 100 ps, the path is also the one that a change in the unit will hit
first.

============== ============================================ ====================================================
Unit           Start and end                                Logic
============== ============================================ ====================================================
lm_regs_jobq   ``u_decode.stage2_r`` to                     second half of the unrolled block count division
               ``u_decode.o_done_cfg``                      (``rtl/lm_regs_jobq_decode.sv:263-268``)
lm_dma         ``i_rst_n`` to ``u_read.u_tags`` entries     reset into the tag FIFO write enables
lm_seq         ``i_beat_tag`` to ``o_filt_swap``            combinational, FIFO head to the array issue
                                                            (``rtl/lm_seq_filt.sv``, ``use_swap``)
lm_gram        ``tag_r[0]`` to ``u_mac.re_re_r``            ``tag_r[0].diag`` selects 2,048 bits of column a
                                                            (``rtl/lm_gram.sv:515``), then the 16 x 16 products
lm_chol        ``u_second_re.product_r`` to                 add stage of an FMA (``rtl/lm_fp32_fma.sv:200-203``)
               ``u_second_re.magnitude_r``
lm_sfu         ``u_fma.addend_r`` to ``u_fma.magnitude_r``  add stage of an FMA
lm_fp32_fma    ``i_a`` to ``part_hi_r``                     operand zero test, then a 24 x 12 partial product
lm_wbuild      ``u_drain.align_r`` to ``u_drain.biased_r``  ``half_unit`` decode and a 41-bit add
                                                            (``rtl/lm_wbuild_drain.sv:95``)
lm_wstore      ``i_load_valid`` to ``wload_data_r``         load request into the enable of the 1,024-bit
                                                            weight load register (``stage_word``)
lm_array       row 9 alignment                              uplink alignment shift of a row sum
lm_ingress     ``dir_r`` to ``u_ant_skid`` data             take logic into the load enable of the 1,041-bit
                                                            antenna skid buffer
lm_egress      ``i_mlyr_tready`` to ``u_fifo`` head         output ready into the FIFO head enable
============== ============================================ ====================================================

Whole design
------------

``make synth SYNTH_TOP=lm_top`` synthesizes the full-size design in 11 to
13 minutes on 8 threads. It was run three times as the array RTL changed.

================== ========= ========== ====== ============ ========
Run                Cells     Registers  Macros Area         Slack
================== ========= ========== ====== ============ ========
lm_top, final      2,968,022 422,079    362    1,074,313.5  +82 ps
lm_top, second     2,952,173 422,087    362    1,072,248.0  +20 ps
lm_top, first      2,869,784 422,331    362    1,066,581.5  **-12 ps**
================== ========= ========== ====== ============ ========

The final run is on the RTL of this landing, after the array accumulator
and sequencer changes, and its latest path is the add stage of an FMA in
``lm_chol`` (lane 15).

The MAC array holds about two thirds of the cells. In the latest run the
clock is met, and synthesis reports that a build for speed would keep
about 860 ps. The latest path runs from a multiplier operand register in
row 0 of the array into a product register of row 3
(``g_cell[1].u_cell.b_im_for_re_r`` to ``g_cell[1].u_cell.ri_r``), because
cells of one column hold equal operand copies in every row and synthesis
merges them. In the earlier run the latest path ran inside one array cell,
from the accumulator back to itself
(``u_array.g_row[12].u_row.g_cell[14].u_cell.acc_r``, imaginary bit 0 to
bit 32). A third run, between these two, ran out of memory while other
synthesis jobs shared the machine.

Paths to fix
------------

The array accumulator was the only path that missed the clock, by 12 ps in
the earlier top run and 14 ps in ``lm_array`` alone, which was measured on
the same RTL. There the loop in ``rtl/lm_array_cell.sv`` held a 40-bit add
of three operands (``acc_r``, ``sum_*_r`` and the rounding carry) and then
the load select, the enable select and the rounding shift select, all in
one cycle. In ``lm_array`` alone the path starts at ``acc_load_r`` of row 0
(``rtl/lm_array_row.sv``) and ends in row 15. The 16 rows hold equal copies
of that register, and synthesis merges them into one that drives the load
select of all 512 cells.

The array has been changed accordingly. The rounding bias now enters in
the product-combine stage, so the accumulator is a plain two-input add
with the load, enable and rounding selects after it, and each group of
four cells has its own copy of the build controls, kept apart for
synthesis. ``make synth SYNTH_TOP=lm_array`` on that version met the clock
with 2 ps (its first version had 1,950,285 cells and 254,008 registers),
``lm_array_row`` with 11 ps and ``lm_array_cell`` with 13 ps. The final
top run above includes this change.

If the accumulator misses again after layout, the next step is to split
each 40-bit accumulator into two 20-bit halves with a registered carry
between them and to read the drain one cycle later (``ARRAY_BLD_LAT``
grows by one).

The paths met by under 10 ps (``lm_gram``, ``lm_regs_jobq``,
``lm_fp32_fma``) are not failures. Synthesis reports that a build for speed
would keep 800 ps or more on each of them. If one of them fails after
layout, the ``lm_gram`` select at ``rtl/lm_gram.sv:515`` is the first to
look at, because its select has a fan-out of 2,048.

Other findings
--------------

No unit or the top has latches, combinational loops, undriven nets or nets
with several drivers. The same reading that ``make elab`` does passed on
every unit and on ``lm_top``, and the netlists contain no latch cells.

``lm_array_row`` draws a warning that the 6-bit index ``shift_less_r``
could pass the end of ``shift_in_re`` and ``shift_in_im`` (``[40:0]``).
The shift it comes from is clamped to 40, so the index never exceeds 39.

Arrays that synthesis builds from registers are all within the 4,096-bit
limit. Besides ``lm_fifo`` and a few arrays of under 500 bits in
``lm_chol_drain``, two of them are not behind a wrapper:

=============================== ================ ============================================
Array                           Size             Note
=============================== ================ ============================================
``broadcast_r``                 4 x 1,024 bits   ``rtl/lm_chol.sv:162``, 16 write ports,
                                                 exactly at the limit
``u_pivot.thr_r``               4 x 512 bits     ``rtl/lm_chol_pivot.sv``, 8 write ports
=============================== ================ ============================================

Because both have several write ports, neither fits a macro. Any growth of
``broadcast_r`` (more contexts or wider words) will stop synthesis.

Some inputs are read by nothing that synthesis keeps. Each of them is read
only by assertions or gathered into an ``unused_inputs`` signal:

============== ==================================================================
Unit           Inputs
============== ==================================================================
lm_regs_jobq   ``i_pprot``
lm_dma         ``i_axi_bid``, ``i_axi_rid``, ``i_axi_rlast``, ``i_hreq_job``
lm_gram        ``i_hbeat_slot``, ``i_hbeat_index``, ``i_hbeat_last``
lm_chol        ``i_mat_first``, ``i_mat_last``
lm_wbuild      ``i_inv_first``
============== ==================================================================

What was not run
----------------

* Hold timing, and timing after placement and routing.
* The fast corner.
* Equivalence between the netlists and the RTL.
* ``lm_array`` alone on the latest array RTL.
* A list of every endpoint of ``lm_array`` and ``lm_top`` by slack. Only
  their latest paths were read.
* Synthesis at a higher effort or for speed.

Several units were still being changed while these figures were taken,
``lm_array`` among them. The rows of ``lm_seq``, ``lm_chol``,
``lm_wbuild`` and ``lm_wstore`` were taken last. Rerun the target to
refresh a row.
