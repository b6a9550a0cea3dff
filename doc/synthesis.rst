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
clock ``port_clock``  virtual, 2,778 ps, the reference of every port delay
setup uncertainty     60 ps
hold uncertainty      20 ps
input delay (max)     30 % of the period (833.4 ps) on every input
input delay (min)     40 ps
output delay (max)    30 % of the period on every output
output delay (min)    -20 ps
driving cell          ``BUFx2_ASAP7_75t_R`` on every input
output load           2 fF
reset ``i_rst_n``     synchronous, not timed before the clock tree stage of
                      the layout, then timed with the input budgets
===================== ======================================================

``port_clock`` stands for the registers of the neighbouring blocks, which
sit on the same clock tree. In synthesis it is ideal, like ``core_clock``.
From the clock tree stage on, the router gives it the latency of the tree,
so a port path is checked as a path between two registers on that tree.
Without this, every input bit of a unit missed hold by about the insertion
delay of its tree (about 140 ps in ``lm_dma``), which the neighbour's
register would not see.

The port budgets assume that both sides of every port are registered. That
holds inside ``lm_top`` for most unit ports, but a unit that passes a port
combinationally to another port (``lm_seq``) is left 40 % of the period
for that path, so its unit slack is pessimistic.

Cells with the ``x1p`` and ``xp`` drive suffixes, scan flip-flops (``SDF*``)
and clock gates (``ICG*``) are not used.

Unit results
------------

Each row was measured by ``make synth SYNTH_TOP=<unit>`` with the
constraints above, on the RTL with the job table read ports, registered
unit outputs and the pipelined array. ``lm_sfu`` and ``lm_fp32_fma`` did
not change and keep their earlier rows. ``lm_array`` was synthesized with
its 16 rows as blocks (``make synth SYNTH_TOP=lm_array
SYNTH_BLOCKS=lm_array_row``), so its row counts the logic outside the rows
and its area includes the 16 row blocks. Area is in µm² and includes the
macros, whose count is given separately. Register counts are flip-flop bits
after synthesis removed constant and duplicate bits.

============== ========= ========== ====== ========== ========
Unit           Cells     Registers  Macros Area       Slack
============== ========= ========== ====== ========== ========
lm_regs_jobq   50,402    11,881     0      7,268.2    +21 ps
lm_dma         11,957    3,447      0      1,783.9    +143 ps
lm_seq         4,418     979        0      601.4      +578 ps
lm_gram        195,822   30,834     40     58,778.3   +1 ps
lm_chol        383,463   67,293     48     65,525.3   +53 ps
lm_sfu         22,117    3,814      0      2,999.6    +19 ps
lm_fp32_fma    4,235     545        0      563.8      +2 ps
lm_wbuild      756,870   123,985    128    141,224.6  +43 ps
lm_wstore      34,200    2,917      216    599,422.8  +58 ps
lm_array       142,401   44,189     0      356,795.3  +358 ps
lm_array_row   124,273   16,863     0      17,713.8   +10 ps
lm_ingress     16,538    4,431      18     7,342.8    +403 ps
lm_egress      109,899   15,108     17     18,986.5   +39 ps
============== ========= ========== ====== ========== ========

Against the rows before this change, the read ports and the registered
outputs add about 9,000 cells to ``lm_regs_jobq`` and 650 registers to
``lm_seq`` (mostly its tag queue). The array's stages add about 36,900
register bits outside the rows (counted on the elaborated RTL before and
after), and ``lm_egress`` gains its output register and the stage that
waits for the job table read.

The macros are ``fakeram7_256x256`` (8 in ``lm_gram``, 216 in
``lm_wstore``), ``fakeregfile_128x64`` (16 in ``lm_chol``, 18 in
``lm_ingress``) and ``fakeregfile_64x64`` (the rest, 128 of them in
``lm_wbuild``). ``lm_wstore`` is almost all macro area.

The latest path of each unit is listed below. Where the clock is met with
under 100 ps, the path is also the one that a change in the unit will hit
first.

============== ============================================ ====================================================
Unit           Start and end                                Logic
============== ============================================ ====================================================
lm_regs_jobq   ``cpl_next_r`` to ``wdog_count_r``           completion ring pointer into the watchdog counter
lm_dma         ``i_cwr_valid`` to ``u_write.beat_r``        completion write request into the beat counter
lm_seq         ``u_filt.u_tagq.rd_ptr_r`` to                tag queue head into the load request of the
               ``u_filt.load_dir_r``                        filter side
lm_gram        ``u_columns.read_row_r`` to                  column read select, then the 16 x 16 products
               ``u_mac.re_im_r``
lm_chol        ``u_first_re.addend_r`` to                   add stage of an FMA (``rtl/lm_fp32_fma.sv``)
               ``u_first_re.magnitude_r``
lm_sfu         ``u_fma.addend_r`` to ``u_fma.magnitude_r``  add stage of an FMA
lm_fp32_fma    ``i_a`` to ``part_hi_r``                     operand zero test, then a 24 x 12 partial product
lm_wbuild      ``u_scale.blk_r`` to ``u_scale.product_r``   block context into the scaling product
lm_wstore      ``g_bank[0].u_ram.row_r`` to                 read select of the 54 macros of a bit into the
               ``wload_data_r``                             load data register
lm_array       ``bld_valid_r`` to ``op_half_r``             select of the shared operand bus into a half
                                                            stage
lm_array_row   ``shift_first_r`` to ``res_r``               uplink alignment shift of a row sum
lm_ingress     ``dir_r`` to ``u_ant_slice`` data            take logic into the load enable of the 1,041-bit
                                                            antenna skid buffer
lm_egress      ``gain2_r`` to ``scaled3_r``                 40 x 17 gain product of an uplink lane
============== ============================================ ====================================================

Whole design
------------

``make synth SYNTH_TOP=lm_top`` synthesizes the full-size design in 11 to
18 minutes on 8 threads and needs 20 to 22.5 GB of memory. It was run three
times as the array RTL changed, once on the measured-factor weight build,
once on the stored uplink rows and once on the present RTL with the job
table read ports, registered unit outputs and the pipelined array.

================== ========= ========== ====== ============ ========
Run                Cells     Registers  Macros Area         Slack
================== ========= ========== ====== ============ ========
lm_top, present    3,615,870 552,876    467    1,197,660.8  **-23 ps**
lm_top, stored     3,534,703 499,685    466    1,182,449.6  +15 ps
lm_top, measured   3,471,239 497,541    466    1,174,759.8  +35 ps
lm_top, final      2,968,022 422,079    362    1,074,313.5  +82 ps
lm_top, second     2,952,173 422,087    362    1,072,248.0  +20 ps
lm_top, first      2,869,784 422,331    362    1,066,581.5  **-12 ps**
================== ========= ========== ====== ============ ========

The present run took 17.5 minutes and peaked at 22.5 GB, beside a layout
and a test run. Against the stored run it adds 81,000 cells and 53,000
registers, most of them in the array's fan-out and gather stages, and one
register-file macro for the ingress tags. The estimate misses the clock
by 23 ps (0.8 %) on the accumulator loop of one array cell
(``u_array.g_group[1].u_group.g_row[6].u_row.g_group[0].g_cell[1].u_cell.acc_r``,
bit 1 to bit 38), the same loop as in the stored run. The row synthesized
alone meets the clock by 10 ps, and its layout (section Hierarchical
layout) meets setup by 107 ps at the slow corner. The top is laid out with
its rows as blocks, so the row's layout is the figure that holds for this
path, and the flat estimate is listed as a known issue.

The stored run is on the RTL that stores the measured uplink rows with a
gain per layer and multiplies by it in the egress, with the present
constraints. It took 11 minutes and peaked at about 20.7 GB. Its latest
path is the accumulator loop of one array cell
(``u_array.g_row[2].u_row.g_group[3].g_cell[0].u_cell.acc_r``, bit 40 to
bit 70 of the packed pair). The row marked measured is the run before
that change, on the RTL with the measured-factor weight build and the
present constraints. The weight build's probe, factor stage and hold
RAM add about 500,000 cells, 75,000 registers and 104 register-file
macros (224 ``fakeram7_256x256``, 33 ``fakeregfile_128x64`` and 209
``fakeregfile_64x64`` in all). Its latest path lies inside the array, from
the alignment shift of row 8 into that row's result register.

The run marked final was on the RTL before the measured factors, after the array
accumulator and sequencer changes, but with the earlier constraints (ports
on ``core_clock`` and the reset timed from the start). Its latest path is
the add stage of an FMA in ``lm_chol`` (lane 15).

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

Equivalence
-----------

``make equiv EQ_UNIT=<unit>`` proves the netlist of ``make synth`` against
the RTL of the same unit, and ``make equiv-pnr EQ_UNIT=<unit>`` proves the
routed netlist of ``make pnr`` against the synthesized one. Synthesis
merges, copies and moves registers, so the checker does not pair registers
one to one. It shows instead that the netlist, from any state it can power
up in, behaves as the RTL does from some state of the RTL's choosing. No
reset is assumed, so a reset in the RTL does not narrow the states that the
netlist may start in. The checker may not use an X of the RTL (the default
of a ``unique case``, for example) to simplify the netlist, and it compares
the RAM macros at their pins. Only a proof is a pass. A run that ends
without an answer fails.

Every row below was run on the RTL of commit ``b5141ea``, on the netlists
and layouts made from it. Time is the wall time of the target, run under
``nice`` with two threads (``EQ_THREADS=2``) beside the unit layouts. Peak
is the largest sum of the resident memory of the run's processes, sampled
every 3 s, or the largest single process where a run was too short to be
sampled.

============== ================= ======= ============= ======== ========
Unit           Check             RTL     Result        Time     Peak
============== ================= ======= ============= ======== ========
lm_seq         netlist vs RTL    b5141ea proved        6 s      0.3 GB
lm_seq         routed vs netlist b5141ea proved        6 s      0.1 GB
lm_dma         netlist vs RTL    b5141ea proved        9 s      0.4 GB
lm_dma         routed vs netlist b5141ea proved        3 s      0.1 GB
lm_regs_jobq   netlist vs RTL    b5141ea proved        31 s     1.2 GB
lm_regs_jobq   routed vs netlist b5141ea proved        13 s     0.4 GB
lm_ingress     netlist vs RTL    b5141ea proved        13 s     0.5 GB
lm_ingress     routed vs netlist b5141ea proved        6 s      0.2 GB
lm_egress      netlist vs RTL    b5141ea proved        77 s     1.8 GB
lm_egress      routed vs netlist b5141ea proved        9 s      0.5 GB
lm_gram        netlist vs RTL    b5141ea proved        366 s    4.2 GB
lm_gram        routed vs netlist b5141ea proved        19 s     0.9 GB
lm_chol        netlist vs RTL    b5141ea proved        405 s    6.2 GB
lm_chol        routed vs netlist b5141ea proved        37 s     1.4 GB
lm_wbuild      netlist vs RTL    b5141ea proved        948 s    13.3 GB
lm_wbuild      routed vs netlist b5141ea proved        51 s     2.6 GB
lm_wstore      netlist vs RTL    b5141ea proved        40 s     1.6 GB
lm_wstore      routed vs netlist b5141ea proved        13 s     0.5 GB
lm_array_row   netlist vs RTL    b5141ea no answer     482 s    2.8 GB
lm_array_row   netlist vs RTL    c44adb9 proved        245 s    2.2 GB
lm_array_row   routed vs netlist c44adb9 proved        9 s      0.3 GB
lm_top         netlist vs RTL    b5141ea proved        82 s     1.7 GB
============== ================= ======= ============= ======== ========

``lm_sfu`` and ``lm_fp32_fma`` have no rows of their own, because the flat
checks of ``lm_chol`` and ``lm_wbuild`` contain them. Nor has
``lm_array``, whose logic between the rows is checked as part of the
``lm_top`` netlist, which keeps the rows as blocks.

The array and the top are too large to check flat (2 and 3.5 million
cells), so we check them in pieces, the same way they are laid out
(section Hierarchical layout). The parent is synthesized with its children
as blocks, and ``make equiv EQ_UNIT=<parent> EQ_BLOCKS="<child> .."`` keeps
the same children as black boxes in the RTL. Both designs take the ports
of a box from its RTL module, and the checker compares the parent's logic
up to the pins of every block, as it does at the RAM macros. Each child is
proved on its own with ``make equiv EQ_UNIT=<child>`` and
``make equiv-pnr EQ_UNIT=<child>``. The proofs together cover the chip only
if the block placed in the parent's layout has exactly the ports of its
module and holds the routed netlist that was proved for that child. The
checker cannot see either. For the first, both targets run
``syn/block_ports.py``, which compares the pins of each abstract in
``BLOCK_DIR`` with the port bits of the module by name and direction, and
fails on any difference. A block without an abstract is reported as not
checked. The second is taken from the layout flow. An earlier run showed
that the block pins are really compared: two bits swapped at a row's input
or output in a copy of the array's netlist were each found as a
difference.

On the RTL of ``b5141ea`` the standard check of ``lm_array_row`` ended
with no answer, although that RTL resets ``shift_less_r`` and
``shift_any_r``. The checker found no relation between the registers of
the two designs, and the stage-by-stage search ran out of its budget with
104,122 points open. The cause was the read of the rounding bit,
``shift_in_re[shift_less_r]`` and the same of ``shift_in_im``. The 6-bit
index can hold 41 to 63, past the end of ``[40:0]``, where the RTL reads
X. Synthesis filled those entries with bit ``shift_less_r - 32``, because
its mux tree drops the top bit of the index. The open case was a netlist
that powers up with ``shift_any_r`` set and ``shift_less_r`` at 41 or
above, and that takes an uplink result into ``res_r[0]`` before a reset or
an ``i_filt_stage[6]`` cycle has loaded the index. The reset cannot close
the case, because the check assumes none.

Commit ``c44adb9`` therefore reads the rounding bit from copies of
``shift_in_re`` and ``shift_in_im`` sign-extended to ``2**SHIFT_AMOUNT_W``
(64) bits, which read the same bits as before for every index up to 40.
The row was synthesized again (124,372 cells) and laid out again (the row
of section Layout), and both checks above prove it. This is the row whose
abstract and netlist the top uses from this release on, while the top's
own check and the top's layout attempts below used the abstract of the
``b5141ea`` row, whose pins and outline are the same.

``lm_top`` was checked on the netlist of ``make synth SYNTH_TOP=lm_top``
with the nine other units and the 16 array rows as blocks (141,305 cells
and 25 blocks), made from the abstracts of this RTL's unit layouts.
``make equiv EQ_UNIT=lm_top`` with the same ten block modules and a copy
of those abstracts as ``BLOCK_DIR`` proved it in 82 s, comparing 47,580
block pins. The pins of all ten abstracts matched the ports of their
modules. The abstract of ``lm_wbuild`` was written from its layout after
the clock tree, before routing, and the LEF written later from the routed
layout is the same file byte for byte. This proof covers the logic of
``lm_top`` and ``lm_array`` between the blocks. The chip is covered only
as far as each block's own checks are, and the array row's netlist is not
proved under the standard check.

``make equiv EQ_UNIT=lm_wbuild`` proved the netlist (758,265 cells) in
948 s with a peak of 13.3 GB, more than the 10.6 GB seen on the earlier
RTL. Four earlier runs beside the unit layouts were stopped for memory
before an answer, so the check needs most of the machine to itself.
``make equiv-pnr EQ_UNIT=lm_wbuild`` then proved the routed netlist
(934,605 cells) against it in 51 s, with a peak of 2.6 GB.

Layout
------

``make pnr PNR_UNIT=<unit>`` lays out the netlist of
``make synth SYNTH_TOP=<unit>`` from the same build folder with the stock
OpenROAD-flow-scripts flow on asap7, set up by ``syn/config.mk``. The
flow's own synthesis step is skipped. Timing is checked at two corners,
WC (slow) and BC (fast), with the RAM macros' own Liberty files at both.
At the end, ``syn/pnr_final.tcl`` writes the worst setup and hold paths of
every corner, the worst reset paths, the area and the cell counts to
``6_lm_summary.rpt``, and ``syn/pnr_report.py`` prints them with the
violations left by the detailed router. The script fails if a report or a
section is missing or a line cannot be read, and it exits 1 when a slack
is negative or a routing violation is left.

A unit is laid out alone at full size. It routes on M2 to M6 and keeps its
pins on M4 to M6, because the abstract of a block obstructs every layer
that the unit uses and the top runs its supply straps and its own wires
over the block from M7 up (section Hierarchical layout). Each unit puts
its pins on the edges that face its partners on the top's floorplan.
``LM_PIN_EDGES`` in ``syn/unit_<unit>.mk`` lists the port patterns of each
edge, and ``syn/block_pins.tcl`` turns them into pin constraints before
the pins are placed:

============== ===================================================================
Unit           Pin edges
============== ===================================================================
lm_seq         left: H requests to the DMA. Top: job table and retire. Bottom:
               bank traffic of the store. Right: the rest (gram, weight build,
               ingress, egress)
lm_dma         left: AXI. Top: descriptors and completions. Right: H requests and
               beats, record writes
lm_regs_jobq   left: APB and the interrupt. Bottom: descriptors and completions.
               Right: job table, events and counters
lm_gram        right: matrices and the H store reads. Left: the rest
lm_chol        right: inverses. Left: the rest
lm_wbuild      bottom: build steps and drains. Left: the rest
lm_wstore      right: load words and the swap pulse. Top: the rest
lm_ingress     bottom: filter beats. Right: input streams. Left: the rest
lm_egress      bottom: results. Right: output streams. Left: the rest
lm_array_row   left: all inputs. Right: all outputs
============== ===================================================================

Units have thousands of port bits, so those with one crowded edge get a
lower core utilization: 20 % for ``lm_seq``, 30 % for ``lm_dma``,
``lm_ingress`` and ``lm_egress`` (``syn/config.mk``), against 40 % for
the others. The port paths of a unit layout carry wires to the edge that
the same paths inside ``lm_top`` would not have.

Each row was measured by ``make pnr PNR_UNIT=<unit>`` on the RTL of this
release.
Slacks are in ps. The reset columns give the worst path from ``i_rst_n``.

============== ======== ======= ======== ======= ============= =============
Unit           WC setup WC hold BC setup BC hold Reset setup   Reset hold
                                                 WC / BC       WC / BC
============== ======== ======= ======== ======= ============= =============
lm_seq         +730.3   +7.3    +1343.0  +1.6    +1347 / +1556 +68 / +69
lm_dma         +587.7   +5.0    +1362.9  +12.0   +1456 / +1587 +32 / +58
lm_regs_jobq   +470.3   +1.3    +1112.6  +9.8    +959 / +1329  +72 / +88
lm_ingress     +1040.6  +17.1   +1375.4  +6.3    +1267 / +1485 +48 / +67
lm_egress      +241.7   +24.1   +1084.3  +7.1    +1207 / +1448 +35 / +64
lm_gram        +306.0   +30.8   +1142.3  -65.4   +1170 / +1342 +56 / +106
lm_chol        +231.6   +50.9   +1150.0  +8.0    +804 / +1188  +81 / +120
lm_wbuild      +107.8   +15.0   +845.0   -69.0   +292 / +879   +106 / +140
lm_wstore      -441.5   +6.1    +112.4   -8.5    +506 / +788   +290 / +328
lm_array_row   +139.9   +2.8    +1054.5  +10.0   +1202 / +1445 +43 / +77
============== ======== ======= ======== ======= ============= =============

============== ========= ====== ========== =========== ========== ======== ===========
Unit           Cells     Macros Area (µm²) Utilization Violations Run time Peak memory
============== ========= ====== ========== =========== ========== ======== ===========
lm_seq         6,539     0      793        27 %        0          5 min    0.4 GB
lm_dma         23,600    0      2,779      47 %        0          18 min   0.5 GB
lm_regs_jobq   61,505    0      8,276      46 %        0          26 min   1.0 GB
lm_ingress     34,386    18     9,120      37 %        0          24 min   0.7 GB
lm_egress      144,887   17     22,181     35 %        0          47 min   2.2 GB
lm_gram        227,873   40     62,475     42 %        0          59 min   3.9 GB
lm_chol        434,616   48     70,489     43 %        0          79 min   5.9 GB
lm_wbuild      934,605   128    157,769    44 %        0          79 min   10.9 GB
lm_wstore      145,032   216    623,768    41 %        0          99 min   7.2 GB
lm_array_row   160,270   0      20,728     47 %        0          11 min   2.6 GB
============== ========= ====== ========== =========== ========== ======== ===========

Cells are counted without fillers and tap cells and include the buffers
that the flow added. Area is the area of those cells and the macros, and
utilization is its share of the core. Violations are those that the
detailed router left. The run time is the wall time of the whole flow,
with up to nine layouts and the coverage and mutation runs sharing the
8 cores at a load of 15 to 35, and the peak is the largest resident size
of one step (``/usr/bin/time -v``). ``make pnr-abstract`` took 2 to 26
minutes per unit, nearly all of it in writing the two timing models.

Six units and the row meet both corners with no violation. Three units miss:

* ``lm_gram`` misses hold at the fast corner by 65.4 ps on its outputs
  ``o_hrd_data`` to the weight build, against ``port_clock``. Paths that
  end at a register or a macro meet hold there by 7.7 ps. This is the
  mismatch of corners described below, which the top does not have.
* ``lm_wstore`` misses setup at the slow corner by 441.5 ps from the input
  ``i_load_f`` through the bank address add to the address pins of the
  macros of bank 1, and hold at the fast corner by 8.5 ps on a port path.
  The input arrives at 833 ps (30 % of the period, the SDC's budget for a
  neighbour's wire), crosses about 0.7 mm of buffered wire to the add, and
  the address then fans out over the 1.2 mm die to 108 macros. The store
  uses the load request of ``lm_seq`` in the cycle it arrives. The fix is
  a register stage for the load request at the store's input, which costs
  one cycle per block load (a load-bound block visit of 42 cycles instead
  of 41, still within the 62,700 cycles of an uplink time block). It is
  not made in this release. Paths that start at a register meet setup.
* ``lm_wbuild`` misses hold at the fast corner by 69.0 ps on its outputs
  ``o_wr_data`` to the store, the same mismatch of corners. Paths that end
  at a register or a macro meet hold there by 8.1 ps.

The layouts that needed more than one run:

* ``lm_dma`` missed hold at the slow corner by 3.1 ps with the stock
  settings. It now has the 20 ps hold-repair margin of ``lm_chol`` and
  ``lm_wbuild`` (``LM_HOLD_MARGIN_lm_dma``), and the row above is that run.
* ``lm_ingress`` stopped in global routing. The macro placer had lined up
  the FIFO's 17 register files along the bottom edge, where the filter
  beats leave, and 620 nets had to pass a 2 µm gap between the last macro
  and the die edge. ``syn/macro_grid.tcl`` now puts them in a grid of nine
  columns in the middle of the core, and the unit runs at 30 %.
* ``lm_wbuild`` stopped at the end of global routing with an overflow of
  8,485 tracks in 2 % of the die, beside a cluster of 36 RAM macros at the
  right edge, after 62 minutes and 8.5 GB. ``syn/unit_lm_wbuild.mk`` now
  lets global routing finish with its overflow, and the flow went on from
  the clock tree database. The detailed router cleared the overflow with
  no violation. A full disk lost the first detailed route when it wrote
  its database, and the one after it took 17 minutes and 10.9 GB. The run
  time in the table is the sum of the runs that reached the end.

The table gives each layout as the flow checks it. The outputs of a unit
end at the registers of a neighbour on the same tree and at the same
corner, but ``port_clock`` follows the tree with one early and one late
latency over both corners. At the fast corner an output launched at the
fast corner's arrival is captured at an arrival of the slow corner, so
every output bit needs about 60 ps of hold buffers that the top does not
need. In ``lm_gram`` the output ``o_hrd_data[1007]`` leaves its register
at 233 ps and is captured at 440 ps. ``lm_top`` checks the real skew
between the blocks through their timing models. A ``port_clock`` latency
for each corner would remove this miss from every unit layout.

``lm_wstore`` is placed without timing weights
(``GPL_TIMING_DRIVEN = 0`` in ``syn/unit_lm_wstore.mk``). Its logic takes
under 1 % of the rows of a die of 216 macros and connects to pins spread
over 1.2 mm. At its first timing look the placer saw unbuffered nets of
about 2 mm, and its repair and net weights pulled the cells towards
macro pins that cannot move, so it never settled. The resize step after
placement and the repairs after the clock tree buffer those nets instead.
The read data path of the store is the one to watch: its select goes out
to the AND-OR gates at the outputs of the 54 macros that hold each bit,
and the OR tree comes back across the die to ``wload_data_r`` in one
cycle. It meets setup, but a larger macro array would need a register
stage there.

The units with ``fakeregfile_128x64`` macros (``lm_ingress``,
``lm_chol``) do not route with the platform's abstract of that macro. Its
M4 supply rects are 96 nm wide and start 24 nm inside the inner edge of
the signal pins, and 131 of its 210 signal pins lie within 72 nm of one of
them. The asap7 rules ask for 72 nm between a wire wider than 24 nm and any
other M4 wire, so the wire that enters such a pin breaks the rule at the
pin. ``make pnr`` therefore writes a corrected copy of the abstract into
``abstract/`` of the layout folder with ``syn/macro_abstract.py``, which
pulls the end of every M4 supply rect back until it is 72 nm from every
signal pin, and ``syn/config.mk`` passes that copy to the flow for this
macro alone. The pins, the size, the obstructions and the Liberty timing
are unchanged. Because the macros are fake (abstract and timing only),
nothing is drawn that the copy would contradict, but a real register file
would need the same clearance in its own abstract.

``lm_top`` (3.6 million cells after synthesis) and ``lm_array`` (about
2 million) are too large for a flat layout on this machine, so both are
laid out with their units or rows as blocks (section Hierarchical layout).

Hierarchical layout
-------------------

``lm_array`` (about 2 million cells) and ``lm_top`` (3.5 million) are too
large for a flat layout on our 23 GB machine, where the 949,000 cells of
``lm_wbuild`` already took 10.7 GB. We therefore lay out a unit once on
its own, reduce the result to a block, and place copies of that block in
the parent, which then lays out only its own logic between them.

A block is made in two steps. ``make pnr PNR_UNIT=<unit>`` lays the unit
out as in section Layout, and ``make pnr-abstract PNR_UNIT=<unit>`` writes
its abstract from the routed and extracted design into ``BLOCK_DIR``
(``build/blocks`` unless given):

======================= ==================================================
File                    Content
======================= ==================================================
``<unit>.lef``          Outline, signal pins, supply pins (the M6 straps
                        of the unit's grid) and an obstruction over the
                        whole outline on every layer that the unit uses
``<unit>_WC.lib``       Timing model at the slow corner: setup and hold
                        at each input and delay to each output, measured
                        from the clock pin with the unit's clock tree
                        inside, and the pin loads
``<unit>_BC.lib``       The same at the fast corner
======================= ==================================================

Because the obstruction covers every layer that a block uses, the parent
cannot cross a block below the block's top layer. Units therefore route
on M2 to M6 (the default in ``syn/config.mk``) and keep their pins on M4
to M6, which leaves M7 to the parent. The supply grid of a parent
(``syn/block_pdn.tcl``) has the platform's rails and M5 and M6 straps in
the channels between the blocks and M7 straps over the whole die, which
take the M6 supply straps of every block through a via wherever they
cross. The parent's own wires run in the channels and on M7 over the
blocks.

Where a block keeps its pins decides how long the parent's wires get.
``syn/block_pins.tcl`` puts all inputs on one edge and all outputs on
another, as set by ``LM_INPUT_EDGE`` and ``LM_OUTPUT_EDGE`` in the unit's
settings file (``syn/unit_<unit>.mk``).

The parent is synthesized with its blocks as black boxes, for example
``make synth SYNTH_TOP=lm_array SYNTH_BLOCKS=lm_array_row``. Each block
instance is one cell of the netlist, with the bus pins of the abstract,
and synthesis times the paths to and from it by the slow-corner model.
It stops if a model is missing, so a block is never timed by a guess. The
netlist stays in ``build/synth/<parent>/``, where the equivalence targets
find it, and the file ``blocks`` beside it names the black boxes. Then
``make pnr PNR_UNIT=lm_array PNR_BLOCKS=lm_array_row`` reads the LEF and
both models of every block. The parent's settings file must give:

======================== =================================================
Setting                  Value
======================== =================================================
``DIE_AREA``,            The die, with ``CORE_UTILIZATION`` left empty
``CORE_AREA``
``MACRO_PLACEMENT_TCL``  A script that places every block as fixed, so
                         that the macro placer leaves them
``MAX_ROUTING_LAYER``    M7 (the units' default is M6)
``IO_PLACER_V``          M5 and M7
======================== =================================================

Blocks should be placed on multiples of 1.728 µm across and 8.64 µm up,
the least steps that keep their pins on the routing tracks and their
edges on the sites and rows. The layout report adds the number of
instances of each block and fails if a block has none. The abstract of a
parent needs the same ``PNR_BLOCKS`` as its layout.

Array row and array
~~~~~~~~~~~~~~~~~~~

``lm_array_row`` has 5,881 pins: the shared operands ``i_x``, ``i_col``
and ``i_load_data`` (1,024 bits each) and the controls come in, and the
accumulators ``o_acc`` (2,560 bits) and the results go out. Its layout
has an aspect ratio of 0.5 (``syn/unit_lm_array_row.mk``), which gives
300.36 µm by 151.18 µm, with the inputs on the left edge and the outputs
on the right, about half of the M4 and M6 tracks of each edge.

In ``lm_array`` the 16 rows stand in one column, row 0 at the bottom,
155.52 µm apart (``syn/array_place.tcl``). The input registers, which
drive all 16 rows, fill a 120 µm channel on the left, and the drain and
result select, which read all 16 rows, a 155 µm channel on the right.
The array's own inputs enter on the left edge and its outputs leave on
the right. The die is 578.88 µm by 2,552 µm (``syn/unit_lm_array.mk``).

Slacks are in ps.

============== ================================ ======== ======= ======== ======= ============= =============
Unit           Measured by                      WC setup WC hold BC setup BC hold Reset setup   Reset hold
                                                                                  WC / BC       WC / BC
============== ================================ ======== ======= ======== ======= ============= =============
lm_array_row   ``make pnr PNR_UNIT=             +129     -10     +973     -1      +1250 / +1444 +52 / +94
               lm_array_row``
============== ================================ ======== ======= ======== ======= ============= =============

============== ========= ====== ========== =========== ========== ======== ===========
Unit           Cells     Blocks Area (µm²) Utilization Violations Run time Peak memory
============== ========= ====== ========== =========== ========== ======== ===========
lm_array_row   169,807   0      21,549     48 %        0          35 min   3.1 GB
============== ========= ====== ========== =========== ========== ======== ===========

Cells and area are those of the unit itself, with the buffers that the
flow added and without fillers and tap cells. The run time is the wall
time of the whole flow on a machine shared with other layouts, and
the peak memory is the largest resident size of one step
(``/usr/bin/time -v``). ``make pnr-abstract PNR_UNIT=lm_array_row`` took
6 minutes and 1.5 GB.

The row misses hold by 10 ps at the slow corner and by 1 ps at the fast
corner, both on port paths of the unit layout. At the slow corner,
``i_load_exp[12]`` is launched by ``port_clock`` at its early latency
(171 ps) plus the 40 ps input delay and reaches ``exp_r[1][4]`` after
152 ps, whose clock arrives at 329 ps. At the fast corner, ``o_acc[2252]``
leaves ``g_group[7].g_cell[0].u_cell.acc_r[12]`` at 188 ps and is
captured by ``port_clock`` at its late latency (336 ps). Register to
register paths meet hold at both corners (+2 ps at the fast corner). The
port checks stand for the neighbours that the SDC assumes, and in
``lm_array`` they are replaced by the array's own paths through the
row's timing model, which carries these delays. Hold repair found 4,898
endpoints that missed hold after the clock tree and added 21,575 buffers,
most of them on ``o_acc``, and 1,398 more after global routing.

``make synth SYNTH_TOP=lm_array SYNTH_BLOCKS=lm_array_row`` gives 59,626
cells (7,225 registers, 8,924 µm²) around the 16 row cells and took 31 s.
Its estimate meets the clock with 543 ps to spare, and the latest path
runs from ``drain_valid_r`` into ``drain_data_r[1157]`` through the drain
select.

The layout of ``lm_array`` (``make pnr PNR_UNIT=lm_array
PNR_BLOCKS=lm_array_row``) did not finish in two attempts, so it has no
routed figures. The floorplan, the supply grid and the pin placement ran
in about 4 minutes, and the supply check found every shape of VDD and VSS
connected, with 702 vias from the M7 straps onto the M6 straps of row 0.
The machine ran at a load of about 20 on its 8 cores throughout.

* The first attempt, timing and routability driven, was stopped after
  31 minutes of global placement at an overflow of 0.17, with a peak of
  4.9 GB. Each timing step of the placer buffers the long wires anew, and
  the first one added 28,332 µm² of buffers to the 9,376 µm² of cells,
  most of them on the 2.5 mm wires from the input registers to all 16
  rows. The routing estimate of the placer gave 19.2 for the worst 5 % of
  the die in the vertical direction and 1.8 in the horizontal one (the
  share of capacity that the wires ask for), which points at the channels.
* The second attempt, neither timing nor routability driven
  (``syn/unit_lm_array.mk``), took 36 minutes and 2.9 GB for global
  placement. Repair after placement then inserted 356,762 buffers on
  74,140 nets, 41,293 of them long wires, and still left the slew limit
  unmet at 5,786 drivers. Hold repair after the clock tree found 9,164
  endpoints that missed hold and stopped at its buffer limit after
  117,843 buffers. The attempt was stopped in global routing after
  56 minutes, to keep to the time of this landing. Its peak was 7.4 GB,
  in the clock tree stage.

The best figures are therefore those after the clock tree of the second
attempt (``4_cts_final.rpt``), with the row models and placement
parasitics:

================================ ======== ==================================================
Check                            Slack    Worst path
================================ ======== ==================================================
Setup, slow corner               -834 ps  ``g_row[15].u_row`` to output ``o_res_data[1277]``
Setup, slow corner, inside       -600 ps  ``load_index_r[2]`` to ``i_load_en`` of ``g_row[0]``
Hold, slow corner                -708 ps  Input ``i_wload_data[864]`` to ``load_data_r[864]``
Hold, fast corner                -675 ps  ``gain_r[0][223]`` to output ``o_res_gain[223]``
================================ ======== ==================================================

The setup misses add up to -1,476 ns. Before the clock tree, with an
ideal clock, the worst path ran from ``load_index_r[3]`` through the row
decode to ``i_load_en`` of row 15 at the far end of the column
(-2,259 ps), where one inverter drove 79 fF of wire with a slew of 3.7 ns.

The vertical load of the channels is the first thing to look at. Every
one of the 2,560 accumulator bits and of the 3,072 shared operand bits
spans the whole 2.5 mm column, on M3, M5 and M7 in the channels and on M7
alone over the rows. Two columns of eight rows, with the drain select
between them, would halve those wires.

Pipelined array
~~~~~~~~~~~~~~~

The figures above are of the array before its distribution and gather
were pipelined. With the stages by half and group of rows the row has one
shared operand port (``i_op_data``) instead of two, and 4,859 pins. Its
abstract is 299.6 µm by 150.8 µm.

The row of this release (124,372 cells after synthesis) is in the table
of section Layout. It meets both corners with no routing violation, and
``make pnr-abstract PNR_UNIT=lm_array_row`` wrote the abstract that the
top uses. An earlier layout of the row, before its rounding bit was read
from the widened shifter input, met both corners as well (+107.5 ps of
setup at the slow corner, +0.5 ps of hold at the fast one), and
``make synth SYNTH_TOP=lm_array SYNTH_BLOCKS=lm_array_row`` on that
version gave 142,401 cells (44,189 registers) around the 16 rows, with an
estimate that meets the clock by 358 ps.

``make pnr PNR_UNIT=lm_array PNR_BLOCKS=lm_array_row`` was tried twice
on the present RTL, with placement neither timing nor routability driven,
and both attempts were stopped in global routing:

* The first kept the single column of 16 rows. Repair after placement
  inserted 175,811 buffers on 79,487 nets. After the clock tree the worst
  setup slack was -140 ps (TNS -274 ps), on the reset from ``i_rst_n`` to
  row 15, and the worst hold slack -913 ps. The placer's routing estimate
  gave 13.8 for the worst 5 % of the die in the vertical direction, and
  the first global routes left 25.0 million tracks of overflow on 849,063
  gcell edges, still 21.1 million after three more iterations, when the
  run was stopped after about 30 minutes to free memory for the
  synthesis of the top.
* The second put the rows in two columns of eight, one per half, with a
  channel for each half's stages (``syn/array_place.tcl``, die 1,201 µm
  by 1,572 µm in ``syn/unit_lm_array.mk``). Repair after placement
  inserted 188,551 buffers on 76,606 nets, and the vertical estimate of
  the worst 5 % fell to 7.1. After the clock tree the worst setup slack
  was -305 ps on the reset to row 15 and -202 ps between registers (the
  half register of the drain gather into the drain output register), with
  a TNS of -14.3 ns, and the worst hold slack -882 ps, on the input
  ``i_filt_data[567]`` into the operand input register. The first global
  routes left 22.8 million tracks of overflow on 1,235,044 gcell edges,
  and the run was stopped after about 20 minutes.

Neither attempt reached a routed design, so the array has no figures
after routing. The overflow is still far beyond what the router can
repair, and it is the first thing to look at. The rows block M2 to M6,
so every bundle that crosses them runs on M7 alone, and the fan-out and
gather stages carry about 2,300 bits to each half and each group and
about 2,700 back.

Whole top
~~~~~~~~~

``lm_top`` is laid out with every unit as a block: ``lm_wstore``,
``lm_wbuild``, ``lm_chol``, ``lm_gram``, ``lm_seq``, ``lm_dma``,
``lm_regs_jobq``, ``lm_ingress``, ``lm_egress`` and the 16 rows of the
array. The top itself holds only ``lm_array`` without its rows (the
operand fan-out, the group stages and the drain and result gather), the
watchdog decode, the reset gate of the port handshakes and the wires
between the blocks. ``syn/top_place.tcl`` places every unit from its
abstract. It stops the layout if an abstract or an instance is missing,
or if the netlist holds any other macro, which is what a unit synthesized
into the top as cells and RAMs would bring. The places follow from the
sizes of the abstracts, so a unit that comes back with another size moves
its neighbours, and the log gives how far the blocks reach, from which
the die in ``syn/unit_lm_top.mk`` is set.

The store and the two columns of rows fill the lower part of the die, and
the units of the job control and the weight path stand in one row above
them. With the abstracts used below, the floorplan of the second attempt
is:

================ ==================== ================ ==========================================
Block            Size (µm)            Lower left (µm)  Place
================ ==================== ================ ==========================================
``lm_wstore``    1,235.2 x 1,235.2    20.7, 25.9       Lower left, loads to the left column
Rows 0 to 7      299.6 x 150.8 each   1,316.7, 25.9    Left column of the array
Rows 8 to 15     299.6 x 150.8 each   1,868.0, 25.9    Right column, mirrored
``lm_dma``       79.1 x 79.1          20.7, 1,296.0    Top left, AXI at the die edge
``lm_seq``       56.8 x 56.8          131.3, 1,296.0   Right of the DMA, over the store
``lm_regs_jobq`` 136.8 x 136.8        20.7, 1,408.3    Above the DMA, APB at the die edge
``lm_gram``      386.9 x 386.9        217.7, 1,296.0   Start of the weight path
``lm_chol``      407.5 x 407.5        634.2, 1,296.0   After ``lm_gram``
``lm_wbuild``    597.7 x 597.7        1,130.1, 1,296.0 Over the left column, its right edge over
                                                       the middle channel
``lm_egress``    254.1 x 254.1        1,757.4, 1,296.0 Over the middle channel and the right
                                                       column
``lm_ingress``   159.5 x 159.5        2,040.8, 1,296.0 Over the right column, input streams at
                                                       the die edge
================ ==================== ================ ==========================================

The die is 2,251.44 µm by 1,920.24 µm (4.32 mm²), of which the blocks
take 3.04 mm² (70 %). The rows stand 155.52 µm apart. The right column is
mirrored, so both columns turn their accumulator and result pins (2,736
per row) to the middle channel, where the drain and result gather sit,
and their operand and control inputs (2,121 per row) to the outer
channels, where the group stages sit. The middle channel is 250 µm wide
and the outer ones 60 µm, and the channels between the units are 30 µm.
Every block keeps 20 µm from the die edge and is snapped to 1.728 µm
across and 8.64 µm up.

The units' pins stand on the edges that face their partners
(``LM_PIN_EDGES`` in ``syn/unit_<unit>.mk``, placed by
``syn/block_pins.tcl``). In these abstracts they are:

================ ====== ======================================================= =====
Block            Edge   Pins                                                    Count
================ ====== ======================================================= =====
``lm_wstore``    Right  Load words and swap done                                1,064
``lm_wstore``    Top    All others                                              1,112
Array row        Left   Operands and controls                                   2,121
Array row        Right  Accumulators and results                                2,736
``lm_dma``       Left   AXI                                                     706
``lm_dma``       Top    Descriptor requests and beats, completion writes        611
``lm_dma``       Right  All others (H request and beats, record writes)         1,410
``lm_seq``       Left   H request                                               59
``lm_seq``       Top    Job table                                               452
``lm_seq``       Bottom Bank states and commands, load status                   50
``lm_seq``       Right  All others                                              436
``lm_regs_jobq`` Left   APB and interrupt                                       89
``lm_regs_jobq`` Bottom Descriptor requests and beats, completion writes        611
``lm_regs_jobq`` Right  All others                                              841
``lm_gram``      Right  Matrix, H store read and data                           1,287
``lm_gram``      Left   All others                                              515
``lm_chol``      Right  Inverse                                                 253
``lm_chol``      Left   All others                                              312
``lm_wbuild``    Bottom Build steps, drain requests and words                   4,107
``lm_wbuild``    Left   All others                                              3,677
``lm_egress``    Bottom Results                                                 3,102
``lm_egress``    Right  Output streams                                          1,574
``lm_egress``    Left   All others                                              140
``lm_ingress``   Bottom Filter beats                                            1,056
``lm_ingress``   Right  Input streams                                           1,574
``lm_ingress``   Left   All others                                              224
================ ====== ======================================================= =====

The five wide bundles at the array (load words, build steps, drain
words, filter beats and results) must join neighbours (section Physical
structure of the architecture). Each of them leaves or enters its unit on
the edge that faces the array across one channel: the store's right edge
faces the left outer channel, and the lower edges of ``lm_wbuild``,
``lm_egress`` and ``lm_ingress`` face the rows across the channel above
them. The other three bundles of more than 1,000 bits do not join
neighbours on this floorplan:

=============== ===== ============================================================
Bundle          Bits  Way on the floorplan
=============== ===== ============================================================
H store data    1,024 ``lm_gram`` right edge to ``lm_wbuild`` left edge, over
                      ``lm_chol``, about 530 µm
Weight writes   1,049 ``lm_wbuild`` left edge (pins 372 µm to 592 µm up the
                      edge) to the top edge of ``lm_wstore``, whose pins spread
                      along all 1,235 µm of it, so up to 1.1 mm across and
                      0.6 mm down
Record writes   1,070 ``lm_wbuild`` left edge to ``lm_dma`` right edge, over
                      ``lm_gram`` and ``lm_chol``, about 1.0 mm
=============== ===== ============================================================

The top's own ports leave at the die edges beside their units
(``LM_PIN_EDGES`` of ``syn/unit_lm_top.mk``): APB, AXI and the interrupt
on the left next to ``lm_regs_jobq`` and ``lm_dma``, the streams on the
right next to ``lm_ingress`` and ``lm_egress``, and the clock and the
reset at the top.

The top routes on M2 to M9. Every block obstructs M1 to M6, so the top
crosses the blocks on M7 to M9. The supply grid (``syn/top_pdn.tcl``)
has the platform's rails and M5 and M6 straps in the channels, M8 and M9
straps (0.48 µm wide, 21.6 µm pitch) over the whole die, and M7 straps
over every block, which take the block's M6 supply pins up to M8. A block
that obstructed M7 would stop the run, because the grid could not reach
its pins. The rails and the M5 and M6 straps come from
``syn/cell_grid.tcl``, which the grid of ``lm_array`` (``syn/block_pdn.tcl``)
shares. On a floorplan trial with the abstracts of ``lm_dma``,
``lm_seq``, ``lm_ingress``, ``lm_egress`` and ``lm_regs_jobq``, the grid
put between 126 (``lm_seq``) and 2,256 (``lm_egress``) vias from the M7
straps onto the M6 pins of each block.

Global placement is neither timing nor routability driven, and the
repair after placement buffers the wires between blocks
(``syn/unit_lm_top.mk``). The second attempt below also places the top's
cells at a density of 0.35 instead of 0.60.

Synthesis and layout were run on one copy of the ten abstracts, taken
when the last of them was written. The abstract of ``lm_wbuild`` in that
copy was written from its layout after the clock tree, because its routed
layout was still running. Its outline and pins are final, and its timing
models use placement parasitics.
``make synth SYNTH_TOP=lm_top SYNTH_BLOCKS="lm_array_row lm_seq lm_dma
lm_regs_jobq lm_ingress lm_egress lm_gram lm_chol lm_wbuild lm_wstore"``
took 18 s and 1.8 GB. It gives 141,305 cells (44,189 registers) around
the 25 blocks, and its estimate meets the clock with 179 ps to spare, on
the path from ``u_seq/o_load_f[6]`` to ``u_wstore/i_load_f[6]``.

Two attempts of ``make pnr PNR_UNIT=lm_top PNR_BLOCKS="lm_array_row lm_seq
lm_dma lm_regs_jobq lm_ingress lm_egress lm_gram lm_chol lm_wbuild
lm_wstore" PNR_CORES=6`` ran on that netlist, and neither reached a
routed design. The times are wall times on a machine shared with other
layouts and simulations, and the peak memory is the largest resident
size of one step.

The first attempt had a middle channel of 150 µm, the default density of
0.60 and a die 2,177.28 µm wide. It was stopped after 31 minutes in
global routing:

=========================== ========= =========== ================================================
Step                        Time      Peak memory Result
=========================== ========= =========== ================================================
Floorplan, blocks, grid     0.4 min   1.7 GB      Design area 3.06 mm², 74 % of the core
Pins, global placement      3.1 min   3.0 GB      Overflow 0.099, wire length 28.2 m
Repair after placement      0.8 min   2.7 GB      257,829 buffers on 87,870 nets (45,594 long
                                                  wires), slew limit still missed at 15,096
                                                  drivers, worst slack -10,967 ps
Detailed placement          5.3 min   2.8 GB      Buffers that had been put over blocks moved
                                                  up to 530 µm into the channels
Clock tree and repair       12.6 min  4.3 GB      1,422 clock buffers, insertion delay 299 ps to
                                                  1,258 ps, 107,883 buffers for setup and 81,322
                                                  for hold
Global routing              8 min     4.0 GB      Overflow of 11.06 million tracks on the first
                                                  routes and 3.66 million after 10 of 30 repair
                                                  iterations, when it fell by under 1 % an
                                                  iteration and the run was stopped
=========================== ========= =========== ================================================

After the clock tree (``4_cts_final.rpt``, slow corner, placement
parasitics) the worst setup slack was -1,895 ps and the total -1,252 ns,
on 3,550 endpoints. Hold was met but for 29 endpoints at ports, the worst
by 0.3 ps. The clock reached ``lm_wstore`` after 288 ps and
``u_array.swap_done_r`` after 1,242 ps, and the skew report gives
1,008 ps with the 60 ps of uncertainty. The worst path ran
from ``o_activity_job[3]`` of ``lm_ingress`` through the top's watchdog
decode into ``i_job_activity[3]`` of ``lm_regs_jobq``, about 1.8 mm across
the top row. Its wire was a chain of 32 buffers, most of them ``BUFx2``
and ``BUFx3``, that took 2.7 ns. A timing report of the placed design
before the clock tree counted 3,467 failing endpoints. 2,426 of them lay
inside the array, from the half stage selects (``bld_half_r``,
``filt_half_r``) into the group operand registers (``op_r``), 473 on the
weight writes into ``lm_wstore``, and about 270 on the job table and
event bundles between ``lm_regs_jobq`` and ``lm_ingress``, ``lm_egress``
and ``lm_wbuild``.

A global route of the same placed design without repair iterations
(12.65 million tracks of overflow) put most of the overflow in the middle
channel. In the 20,000 worst gcell edges of its congestion report,
2.6 million of the 3.1 million tracks of overflow were vertical and lay
in 30 µm strips along the edges of the rows, where the gather cells
stood. There the wires asked for up to 9 times the tracks, and 5.5 % of
the die was above 100 %. The middle of the channel had no overflow. The
second attempt therefore widened the middle channel to 250 µm and placed
the top's cells at a density of 0.35, so that the gather could spread
across the channel.

The second attempt ran on the floorplan of the table above and stopped in
global routing after about 32 minutes. At the end of the clock tree stage the
disk filled for a moment and the flow could not copy the stage's
database, so the run went on from that database into global routing:

=========================== ========= =========== ================================================
Step                        Time      Peak memory Result
=========================== ========= =========== ================================================
Floorplan, blocks, grid     0.6 min   1.5 GB      Design area 3.07 mm², 71 % of the core
Pins, global placement      2.0 min   3.2 GB      Overflow 0.100, wire length 28.4 m
Repair after placement      0.7 min   2.8 GB      257,029 buffers on 89,778 nets (44,157 long
                                                  wires), slew limit still missed at 13,704
                                                  drivers, worst slack -12,126 ps
Detailed placement          1.6 min   2.9 GB      Largest move 153 µm
Clock tree and repair       14.2 min  5.1 GB      2,080 clock buffers, insertion delay 306 ps to
                                                  1,269 ps, 119,429 buffers for setup and
                                                  103,436 for hold
Global routing              9.5 min   6.4 GB      Overflow of 10.83 million tracks on the first
                                                  routes and 2.25 million after 15 repair
                                                  iterations, when the router ended with
                                                  congestion
=========================== ========= =========== ================================================

After the clock tree the worst setup slack was -1,973 ps and the total
-1,569 ns, on 5,365 endpoints, and hold was met everywhere. The skew
report gives 1,005 ps, again from ``lm_wstore`` to
``u_array.swap_done_r``. The worst paths are the same as in the first
attempt: the reset from ``i_rst_n`` through the reset gate of the AXI
handshake to ``o_axi_wvalid`` (-1,973 ps), a path between ports that the
budgets of the SDC leave 40 % of the period, and the watchdog activity
from ``lm_ingress`` into ``lm_regs_jobq`` (-1,969 ps). The same global
route without repair iterations on the placed design gave 11.29 million
tracks of overflow (12.65 million in the first attempt), 4.7 % of the die
above 100 % and at most 648 %, and the vertical overflow still stood in
strips along the row edges of the middle channel, with the middle of
the wider channel free. At the end of global routing the router found
29,791 nets that had to cross the middle channel beside rows 5 and 13,
against 28,713 tracks there.

The best figures of the whole top are therefore those of the two tables
above. The step where both attempts stopped is global routing, and the
first thing to look at is the middle channel. The rows' 2,736 output
pins each meet the gather cells at the row edge, and a wider channel and
a lower density did not move their vertical wires away from it. The
second is timing between units that stand far apart in the top row
(``lm_regs_jobq`` and ``lm_seq`` at the left, ``lm_ingress`` and
``lm_egress`` at the right), the weight writes from ``lm_wbuild`` to the
whole top edge of ``lm_wstore``, and the 1 ns of skew between the clock
pin of ``lm_wstore`` and the latest flops of the array.

Not done:

* A routed layout of ``lm_top`` and its measurement by
  ``syn/pnr_report.py``, so there are no slacks at the fast corner, no
  reset slacks and no routing violations of the whole top.
* A layout with the routed abstract of ``lm_wbuild``.
* The equivalence check of the top's netlist with blocks.

Reset distribution
------------------

``i_rst_n`` is a synchronous reset. In ``lm_top`` it reaches about 420,000
flops, each through the reset term of its next-state logic, and no ideal
network is declared for it. Before placement its net has no buffers, so
its timing would mean nothing, and the SDC leaves it untimed. The flow
distributes it like any other high-fanout net. After global placement,
``repair_design`` builds a buffer tree for it by the fanout, slew and
capacitance limits of the library, and later steps resize that tree. At the
start of the clock tree stage, ``syn/pnr_reset.tcl`` lifts the cut, so
the timing repair after the tree and every later report check the
buffered reset with the input budgets of the SDC (arrival at 833.4 ps for
setup, 40 ps for hold). In ``lm_seq``, for example, the latest reset path
runs from the input buffer through four inverters, three of them added by
the repair, and then through the reset term of ``u_fetch.freed_r[17]``,
and it arrives at 1,340 ps against a required time of about 2,798 ps at
the slow corner.

The reset columns of the layout table show that the distributed reset
meets the clock at both corners in every unit that was laid out, with at
least 100 ps for setup and 14 ps for hold. For
``lm_top`` the same check has not been run, because the top was not laid
out. If its reset tree cannot meet the clock, the fix is a registered
reset distribution per unit, where each unit retimes ``i_rst_n`` through
one or two flops of its own before its fanout. That adds a cycle or two
of reset latency and is an RTL change.

Gate-level simulation
---------------------

``make gatesim`` runs unit testbenches on the netlists of ``make synth``
in the simulator, four-state, with the PDK's cell models and our macro
models. Every flop starts at X, so a flop that the reset misses and that
matters to the outputs shows as an X that the testbench catches, or as a
hang. The tests are registered in ``dv/tests/gate.mk`` and stay out of
``make test``, because CI does not synthesize. A unit whose ports include
unpacked arrays is wrapped by ``dv/scripts/gate_wrapper.py`` in its RTL
ports, because synthesis flattens those ports (element 0 in the top bits).

Each row was measured by ``make gatesim``.

============== ================ =========================== ======================================
Test           Netlist          Testbench run               Result
============== ================ =========================== ======================================
gate_dma       ``lm_dma``       ``+seed=1`` (as dma_basic)  pass
gate_gram      ``lm_gram``      ``+seed=2 +blocks=20``      pass
gate_egress    ``lm_egress``    ``+seed=2 +results=500``    pass, on the netlist with the gains
gate_seq       ``lm_seq``       ``+seed=1 +jobs=44``        pass
============== ================ =========================== ======================================

``gate_seq`` first hung, because the testbench drives X on ``i_beat_tag``
until the first beat arrives and ``lm_seq_filt`` loaded ``head_job_r`` and
``head_cancel_r`` from the tag in every cycle. In the netlist that X reached
the issue condition of the first beat and stayed in ``mid_r``, ``pass_r``
and ``busy_r``. The head registers now load only from a valid beat (the
held job's cancel bit is still followed between beats), and the run
passes on a netlist of that RTL (``make test-gate_seq``).

``make gatesim-top`` replays a small uplink and a small downlink job of
the top-level tests on the synthesized top from X and compares the outputs
cycle by cycle (verification chapter, section Gate-level replay). The top
is simulated as it is laid out: the netlist of
``make synth SYNTH_TOP=lm_top`` with the array rows and the nine other
units as blocks, together with each block's own netlist, of
``make synth SYNTH_TOP=<unit>`` or, with ``GATE_BLOCK_NETLISTS=routed``,
of its layout. A check before the replay fails if a module is defined
twice or a block port is left open or connected at another width. On the
RTL of commit ``5db23a0`` both replays pass with the synthesized blocks
and with the routed ones.

Every unit therefore runs at gate level inside the top. On their own,
``lm_array_row``, ``lm_chol``, ``lm_wbuild``, ``lm_ingress``,
``lm_wstore``, ``lm_regs_jobq``, ``lm_sfu`` and ``lm_fp32_fma`` were not
run at gate level. The testbenches of ``lm_chol``, ``lm_ingress`` and
``lm_wstore`` read internal signals, ``lm_regs_jobq`` and ``lm_sfu`` set
parameters of the unit, and the FMA testbench prints a fixed pass line.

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

* A complete layout of ``lm_top`` or ``lm_array``. Each was tried with
  its units or rows as blocks and stopped before detailed routing (section
  Hierarchical layout), and no routed netlist of either exists.
* Synthesis of ``lm_array`` alone as one flat netlist on the current RTL.
* The top-level gate-level runs on a routed top (the routed blocks ran
  inside the synthesized top), or with more than one small job per
  direction.
* A list of every endpoint of ``lm_array`` and ``lm_top`` by slack. Only
  their latest paths were read.
* Synthesis at a higher effort or for speed.
* Sign-off checks of the layouts beyond the router's own (DRC by another
  deck, LVS, IR drop).

The unit rows of synthesis, equivalence and layout were taken on the RTL
of this landing, except the row of ``lm_array`` and any row whose text
says otherwise. Rerun the target to refresh a row.
