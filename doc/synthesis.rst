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
``lm_top`` is read from ``rtl/lm_top.f``. Plain ``make synth`` first
synthesizes the whole ``lm_top`` flat and at full size into
``build/synth/full/`` (section Whole design), which no layout reads, and
then each of the nine units and ``lm_array_group`` into its own folder,
which is what plain ``make pnr`` lays out (section Hierarchical layout).
It stops at the first run that fails. The target is not part of CI.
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

The neighbour's registers sit at the same corner as ours, so ``port_clock``
takes the tree of each corner separately. Every step of the layout times
each corner in a timing mode of its own, which holds the whole SDC and
the libraries of that corner only. In each mode the early latency of
``port_clock`` is the earliest clock arrival at a register of that corner
and the late latency is the latest of the early arrivals. In the layout
of ``lm_seq`` that gives 135 to 144 ps at WC and 71 to 79 ps at BC.

Before this, one pair of latencies spanned both corners (71 to 144 ps in
the earlier layout of the same unit). At BC an output launched at the arrival of the fast tree
was then captured at an arrival of the slow one, and at WC an input was
launched at an arrival of the fast tree. Both cost hold buffers on every
port bit that the top does not need. Only the latency of ``port_clock``
differs between the modes. The port budgets, the uncertainties and the
reset timing are the same in both, and register-to-register paths are
timed as before. The final layouts of ``lm_seq``, ``lm_dma`` and
``lm_gram``, each timed both ways, gave the same register-to-register
slacks at both corners. The hooks that build the modes are described in
``tools/README.rst``.

The port budgets assume that both sides of every port are registered. That
holds inside ``lm_top`` for most unit ports, but a unit that passes a port
combinationally to another port (``lm_seq``) is left 40 % of the period
for that path, so its unit slack is pessimistic.

Cells with the ``x1p`` and ``xp`` drive suffixes, scan flip-flops (``SDF*``)
and clock gates (``ICG*``) are not used.

Unit results
------------

Each row was measured by ``make synth SYNTH_TOP=<unit>`` with the
constraints above, on the RTL of the commit in the last column.
``cea0f98`` differs from ``d805565`` in ``lm_ingress`` and ``lm_array``
(the abort rules and the array's output valids that also take the port
reset, first in ``6470d36``), in ``lm_wbuild``, which registers its H
read data at the input, and in assertions. Later commits change only
``lm_top`` and checks that synthesis does not read. The rows
marked "earlier" were not run again, because ``lm_sfu`` and
``lm_fp32_fma`` did not change since. The row of ``lm_array_row`` is that
of the pipelined array of ``0feb996`` and was not run again either,
because the row is no longer laid out on its own. On ``c44adb9`` it gave
124,372 cells (section Equivalence).
``lm_array`` was synthesized with its four groups as blocks (``make synth
SYNTH_TOP=lm_array SYNTH_BLOCKS=lm_array_group``), so its row counts the
logic outside the groups and its area includes the four group blocks.
Area is in µm² and includes the macros, whose count is given separately.
Register counts are flip-flop bits after synthesis removed constant and
duplicate bits.

============== ========= ========== ====== ========== ========== =======
Unit           Cells     Registers  Macros Area       Slack      RTL
============== ========= ========== ====== ========== ========== =======
lm_regs_jobq   50,428    11,907     0      7,282.4    +10 ps     cea0f98
lm_dma         11,957    3,447      0      1,783.9    +143 ps    cea0f98
lm_seq         4,436     979        0      602.6      +575 ps    cea0f98
lm_gram        196,232   31,045     40     58,769.1   **-18 ps** cea0f98
lm_chol        384,296   67,296     48     65,567.5   +70 ps     cea0f98
lm_sfu         22,117    3,814      0      2,999.6    +19 ps     earlier
lm_fp32_fma    4,235     545        0      563.8      +2 ps      earlier
lm_wbuild      884,807   149,762    130    160,256.9  +41 ps     cea0f98
lm_wstore      34,249    2,942      216    599,436.2  +625 ps    cea0f98
lm_array       20,897    6,770      0      340,181.2  +453 ps    cea0f98
lm_array_group 515,492   70,920     0      73,597.2   +8 ps      cea0f98
lm_array_row   124,273   16,863     0      17,713.8   +10 ps     0feb996
lm_ingress     18,369    4,500      18     7,471.2    +367 ps    cea0f98
lm_egress      126,337   20,260     17     21,362.8   +12 ps     cea0f98
============== ========= ========== ====== ========== ========== =======

The rows of ``cea0f98`` other than ``lm_wbuild`` give the same figures as
their runs on ``d805565`` and ``6470d36``, and those the same as the
commits on which these units were last synthesized (``7b257f3`` for ``lm_seq``,
``7854321`` for ``lm_dma``, ``lm_regs_jobq`` and ``lm_wstore``,
``b5abb21`` for ``lm_gram`` and ``lm_wbuild``, ``f99469e`` for
``lm_egress`` and ``216aca8`` for the group), because their RTL has not
changed since. ``lm_chol`` has 833 cells more than its older row, which
was not synthesized again after the cancelled zero block of
``bd32f53``. ``lm_ingress`` gains 1,783 cells and 67 registers with the
abort rules of ``6470d36``. On ``d805565`` the eleven runs of this table
took 3.0 minutes in all, the longest ``lm_wbuild`` with 61 s and 5.5 GB.
``lm_wbuild`` gains 4,168 cells and 2,052 registers on ``cea0f98`` with
the register on its H read data, and its estimate meets the clock with
41 ps to spare.

The diagonal queue changes two units. ``lm_gram`` now sends each block's
unloaded diagonal ``N_j`` as FP32 beats, and ``lm_wbuild`` takes them into
a queue instead of reading H a second time to form them. The counts
before and after, each from ``make synth SYNTH_TOP=<unit>``:

============== ======= ========= ========== ========== ========
Unit           RTL     Cells     Registers  Area       Slack
============== ======= ========= ========== ========== ========
lm_gram        7854321 195,822   30,834     58,778.3   +1 ps
lm_gram        b5abb21 196,232   31,045     58,769.1   -18 ps
lm_wbuild      7854321 906,308   152,629    163,225.7  +31 ps
lm_wbuild      b5abb21 880,639   147,710    159,823.3  +62 ps
============== ======= ========= ========== ========== ========

``lm_gram`` gains 410 cells and 211 registers for the diagonal output.
``lm_wbuild`` loses 25,669 cells and 4,919 registers. Its figure after
also holds the array column's longer drain (``ARRAY_DRAIN_LAT`` from 6
to 10, four more stages of the drain word's metadata in
``lm_wbuild_build``), which was not synthesized apart, so the saving of
the diagonal queue alone is somewhat larger. The ``lm_gram`` netlist of
``b5abb21`` is the same file as that of ``dcc1db4``, the diagonal change
alone. The miss of ``lm_gram`` is in the estimate only. Its latest path
is now in the adder tree of the products (see below), not in the new
diagonal logic.

Against the rows before the job table change, the read ports and the registered
outputs add about 9,000 cells to ``lm_regs_jobq`` and 650 registers to
``lm_seq`` (mostly its tag queue). The array's stages add about 36,900
register bits outside the rows (counted on the elaborated RTL before and
after), and ``lm_egress`` gains its output register and the stage that
waits for the job table read.

The macros are ``fakeram7_256x256`` (8 in ``lm_gram``, 216 in
``lm_wstore``), ``fakeregfile_128x64`` (16 in ``lm_chol``, 18 in
``lm_ingress``, 2 in ``lm_wbuild``) and ``fakeregfile_64x64`` (the rest,
128 of them in ``lm_wbuild``). ``lm_wstore`` is almost all macro area.

The latest path of each unit is listed below. Where the clock is met with
under 100 ps, the path is also the one that a change in the unit will hit
first.

============== ============================================ ====================================================
Unit           Start and end                                Logic
============== ============================================ ====================================================
lm_regs_jobq   ``cpl_next_r`` to ``wdog_count_r``           completion ring pointer into the watchdog counter
lm_dma         ``i_cwr_valid`` to ``u_write.beat_r``        completion write request into the beat counter
lm_seq         ``u_filt.u_tagq.rd_ptr_r`` to                tag queue head into the shadow block register of
               ``u_filt.shadow_block_r``                    the filter side
lm_gram        ``u_mac.u_tree_im`` level 5 to level 6       one adder level of the imaginary product tree
lm_chol        ``u_first_re.addend_r`` to                   add stage of an FMA (``rtl/lm_fp32_fma.sv``)
               ``u_first_re.magnitude_r``
lm_sfu         ``u_fma.addend_r`` to ``u_fma.magnitude_r``  add stage of an FMA
lm_fp32_fma    ``i_a`` to ``part_hi_r``                     operand zero test, then a 24 x 12 partial product
lm_wbuild      ``u_factor.u_fma.sign_c_2_r`` to             add stage of the factor's FMA
               ``u_factor.u_fma.magnitude_r``
lm_wstore      ``data_index_r`` to ``wload_data_r``         word select of the 54 macros of a bit into the
                                                            load data register
lm_array       ``i_filt_valid`` to ``op_r``                 direction select of the filter beat into the
                                                            shared operand register of the input stage
lm_array_row   ``shift_first_r`` to ``res_r``               uplink alignment shift of a row sum
lm_ingress     ``dir_r`` to ``u_ant_slice`` data            take logic into the load enable of the 1,041-bit
                                                            antenna skid buffer
lm_egress      ``data2_r`` to ``scaled3_r``                 40 x 17 gain product of an uplink lane
============== ============================================ ====================================================

Whole design
------------

``make synth SYNTH_TOP=lm_top`` synthesizes the full-size design flat in
10.5 to 18 minutes on 8 threads, and plain ``make synth`` runs the same
synthesis first (section Running it). The earlier runs needed 20 to
22.5 GB of memory. The table gives the runs newest first. The present run
is on the RTL that ``make synth`` reads now, in which the array is a
column of four groups (section Array row and array). The pipelined run is
on the array of 16 rows with its fan-out and gather stages, the job table
read ports and the registered unit outputs, the stored run on the stored
uplink rows and the measured run on the measured-factor weight build.

================== ========= ========== ====== ============ ========
Run                Cells     Registers  Macros Area         Slack
================== ========= ========== ====== ============ ========
lm_top, present    3,748,568 574,877    469    1,217,279.5  **-25 ps**
lm_top, pipelined  3,615,870 552,876    467    1,197,660.8  **-23 ps**
lm_top, stored     3,534,703 499,685    466    1,182,449.6  +15 ps
lm_top, measured   3,471,239 497,541    466    1,174,759.8  +35 ps
lm_top, final      2,968,022 422,079    362    1,074,313.5  +82 ps
lm_top, second     2,952,173 422,087    362    1,072,248.0  +20 ps
lm_top, first      2,869,784 422,331    362    1,066,581.5  **-12 ps**
================== ========= ========== ====== ============ ========

The present run was made on the RTL of ``a6f7dc1``, whose reset chains
``5fa656b`` writes as one generated run with the same flops, and took
about 10.5 minutes. Its macros are 224 ``fakeram7_256x256``, 36 ``fakeregfile_128x64`` and 209
``fakeregfile_64x64``. The estimate misses the clock by 25 ps on the
accumulator loop of one array cell
(``u_array.g_group[0].u_group.g_row[0].u_row.g_group[7].g_cell[2].u_cell.acc_r``),
the loop that was also the latest path of the two runs before it. The
layouts never see this path flat, because the top is laid out with
``lm_array`` as a block and the array with its groups as blocks. The
group's own layout on ``d805565`` meets setup at the slow corner by
102.6 ps, and its worst path also ends in the accumulator of one MAC cell
(section Array row and array).

The pipelined run took 17.5 minutes and peaked at 22.5 GB, beside a
layout and a test run. Against the stored run it adds 81,000 cells and
53,000 registers, most of them in the array's fan-out and gather stages,
and one register-file macro for the ingress tags. The estimate misses the
clock by 23 ps (0.8 %) on the accumulator loop of one array cell
(``u_array.g_group[1].u_group.g_row[6].u_row.g_group[0].g_cell[1].u_cell.acc_r``,
bit 1 to bit 38), the same loop as in the stored run. On that RTL the
row synthesized alone meets the clock by 10 ps (the row of ``0feb996`` in
the unit table), and its layout met setup at the slow corner by 107 ps.
The top was then laid out with its rows as blocks, so the row's layout
was the figure that held for this path. The row's layout on ``c44adb9``
meets setup by 139.9 ps (section Layout).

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

The MAC array holds about two thirds of the cells. In the run marked
second the clock is met, and synthesis reports that a build for speed
would keep about 860 ps. The latest path runs from a multiplier operand
register in row 0 of the array into a product register of row 3
(``g_cell[1].u_cell.b_im_for_re_r`` to ``g_cell[1].u_cell.ri_r``), because
cells of one column hold equal operand copies in every row and synthesis
merges them. In the first run the latest path ran inside one array cell,
from the accumulator back to itself
(``u_array.g_row[12].u_row.g_cell[14].u_cell.acc_r``, imaginary bit 0 to
bit 32). A third run, between these two, ran out of memory while other
synthesis jobs shared the machine.

Paths to fix
------------

The array accumulator was the only path that missed the clock, by 12 ps in
the first top run and 14 ps in ``lm_array`` alone, which was measured on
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

The paths met by 10 ps or less (``lm_regs_jobq``, ``lm_fp32_fma``) are
not failures. Synthesis trades the spare time for area, and reports that a
build for speed would keep 800 ps or more on each of them. The 18 ps miss
of ``lm_gram`` (0.7 % of the period) lies within the 3 % by which the
layout usually parts from the estimate, so the layout decides (section
Layout). A synthesis at higher effort is the next step if it misses there.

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

Each row gives the commit whose RTL was checked, on the netlists and
layouts made from it. The units' RTL is that of ``cea0f98`` on this
version, and the rows of ``cea0f98`` and ``5fa656b`` check the netlists of
plain ``make synth`` and the layouts of this version (section Layout).
They ran on one machine (8 cores, 24 GB) with four threads, the default,
beside the layouts. Time is the wall time of the target, and peak is the
largest resident size of one process. The netlists of ``lm_wbuild`` and
``lm_array_group`` were not checked against their RTL again on this
version, because their checks need 15.2 GB and 9.5 GB and no layout could
be left out for them. Their rows give the checks of the same RTL on an
earlier synthesis, which gave the same cell and register counts (section
Unit results).

============== ================= ======= ============= ======== ========
Unit           Check             RTL     Result        Time     Peak
============== ================= ======= ============= ======== ========
lm_seq         netlist vs RTL    cea0f98 proved        3 s      0.2 GB
lm_seq         routed vs netlist cea0f98 proved        2 s      0.1 GB
lm_dma         netlist vs RTL    cea0f98 proved        4 s      0.4 GB
lm_dma         routed vs netlist cea0f98 proved        5 s      0.1 GB
lm_regs_jobq   netlist vs RTL    cea0f98 proved        17 s     1.2 GB
lm_regs_jobq   routed vs netlist cea0f98 proved        7 s      0.2 GB
lm_ingress     netlist vs RTL    cea0f98 proved        7 s      0.5 GB
lm_ingress     routed vs netlist cea0f98 proved        3 s      0.1 GB
lm_egress      netlist vs RTL    cea0f98 proved        56 s     2.2 GB
lm_egress      routed vs netlist cea0f98 proved        5 s      0.4 GB
lm_gram        netlist vs RTL    cea0f98 proved        112 s    4.5 GB
lm_gram        routed vs netlist cea0f98 proved        11 s     0.7 GB
lm_chol        netlist vs RTL    cea0f98 proved        196 s    6.6 GB
lm_chol        routed vs netlist cea0f98 proved        16 s     0.9 GB
lm_wbuild      netlist vs RTL    cea0f98 proved        964 s    15.2 GB
               (earlier run)
lm_wbuild      routed vs netlist cea0f98 proved        45 s     2.0 GB
lm_wstore      netlist vs RTL    cea0f98 proved        23 s     1.4 GB
lm_wstore      routed vs netlist cea0f98 proved        5 s      0.4 GB
lm_array_group netlist vs RTL    d805565 proved        426 s    9.5 GB
               (earlier run)
lm_array_group routed vs netlist cea0f98 proved        24 s     1.4 GB
lm_array       netlist vs RTL    cea0f98 proved        7 s      0.3 GB
lm_array       routed vs netlist cea0f98 proved        4 s      0.2 GB
lm_top         netlist vs RTL    5fa656b proved        2 s      0.1 GB
lm_top         routed vs netlist 5fa656b proved        4 s      0.2 GB
lm_array_row   netlist vs RTL    b5141ea no answer     482 s    2.8 GB
lm_array_row   netlist vs RTL    c44adb9 proved        245 s    2.2 GB
lm_array_row   routed vs netlist c44adb9 proved        9 s      0.3 GB
============== ================= ======= ============= ======== ========

The rows of ``lm_array_row`` are those of the pipelined array (section
Pipelined array), run with two threads under ``nice`` beside the unit
layouts of that time, and their peak is the largest sum of the resident
memory of the run's processes, sampled every 3 s. The row is no longer a
block of its own. Its logic is proved inside the flat checks of
``lm_array_group``.

``lm_sfu`` and ``lm_fp32_fma`` have no rows of their own, because the flat
checks of ``lm_chol`` and ``lm_wbuild`` contain them.

The array is built from four copies of ``lm_array_group``, and its rows
above are checked with the groups as blocks. ``make synth
SYNTH_TOP=lm_array SYNTH_BLOCKS=lm_array_group``, with the abstract of
the routed group in ``BLOCK_DIR``, gave the netlist (section Array row
and array), and ``make equiv EQ_UNIT=lm_array`` and ``make equiv-pnr
EQ_UNIT=lm_array`` proved it and its layout, comparing the four groups
at their pins. The 16,050 port pins of the group's abstract matched the
port bits of the module.

The array and the top are too large to check flat (about 2 and 3.7 million
cells), so we check them in pieces, the same way they are laid out
(section Hierarchical layout). The parent is synthesized with its children
as blocks, and ``make equiv EQ_UNIT=<parent> EQ_BLOCKS="<child> .."``
keeps the same children as black boxes in the RTL. Both designs take the
ports of a box from its RTL module, and the checker compares the parent's
logic up to the pins of every block, as it does at the RAM macros. Each
child is proved on its own with ``make equiv EQ_UNIT=<child>`` and ``make
equiv-pnr EQ_UNIT=<child>``. The proofs together cover the chip only if
the block placed in the parent's layout has exactly the ports of its
module and holds the routed netlist that was proved for that child. The
checker cannot see either. For the first, both targets run
``syn/block_ports.py``, which compares the pins of each abstract in
``BLOCK_DIR`` with the port bits of the module by name and direction, and
fails on any difference. A block without an abstract fails the check, and
so does a list of blocks that is not the one synthesis kept. The second is
taken from the layout flow. An earlier run showed that the block pins are
really compared: two bits swapped at a row's input or output in a copy of
the array's netlist were each found as a difference.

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
of section Layout), and both checks above prove it. The array no longer
takes the row as a block, and the group that holds four rows is proved
flat (the table).

``lm_top`` was checked on the netlist of ``make synth SYNTH_TOP=lm_top
SYNTH_BLOCKS="<the ten blocks>"``, with ``lm_array`` and the nine units as
blocks (675 cells, section Whole top), on the RTL of ``6470d36``. Plain
``make pnr`` writes the same netlist. ``make equiv EQ_UNIT=lm_top`` with
``BLOCK_DIR`` holding the abstracts of this round's layouts proved it in
3 s, comparing the ten blocks at their pins. The 34,655 pins of the ten
abstracts matched the port bits of their modules. This proof covers the
logic of ``lm_top`` between the blocks, and the ``lm_array`` rows above
cover the array's logic between its groups. The chip is covered only as
far as each block's own checks are. ``make equiv-pnr EQ_UNIT=lm_top``
proved the routed netlists of both top layouts against the synthesized
one, the second in the table and the first in 3 s. The proof of the top
on ``b5141ea``, when the 16 array rows were its blocks, took 82 s for
141,305 cells and 47,580 block pins. On ``a6f7dc1``, with the reset
chains, the top's netlist has 770 cells (277 registers), and ``make equiv
EQ_UNIT=lm_top`` proves it against the abstracts of ``cea0f98``, whose
34,655 pins again match the port bits of their modules. The chain flops
are registers of the top like any other, so the checker compares them
without pairing them one to one.

``make equiv EQ_UNIT=lm_wbuild`` needs most of the machine to itself. It
took 15.2 GB on ``cea0f98`` (the table) and 15.4 GB on ``d805565``, and on
the netlist of ``b5141ea`` four runs beside the unit layouts of that time
were stopped for memory before one proved it.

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
edge, or of a stretch of an edge given in µm from its left or lower
corner (``bottom@600-1230`` in ``syn/unit_lm_wstore.mk``), and
``syn/block_pins.tcl`` turns them into pin constraints before the pins
are placed:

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
lm_wbuild      top: build steps and drains. Left: the rest
lm_wstore      right: load words and the swap pulse. Bottom, from 600 µm to the
               right corner: the rest (writes, banks, time block full)
lm_ingress     right: input streams. Left: filter beats and the rest
lm_egress      bottom: results. Right: output streams. Left: the rest
lm_array_row   left: all inputs. Right: all outputs
============== ===================================================================

Units have thousands of port bits, so those with one crowded edge get a
lower core utilization: 20 % for ``lm_seq``, 30 % for ``lm_dma``,
``lm_ingress`` and ``lm_egress`` (``syn/config.mk``) and 35 % for
``lm_wbuild`` (its own settings), against 40 % for the others. The port paths of a unit layout carry wires to the edge that
the same paths inside ``lm_top`` would not have.

Each row was measured by ``make pnr PNR_UNIT=<unit>`` on the RTL of the
commit given in the second table, with a ``port_clock`` latency for each
corner (section Constraints). The row of ``lm_array_row`` is that of an
earlier layout, with one pair of latencies over both corners, and keeps
its figures. Slacks are in ps. The reset columns give the worst path
from ``i_rst_n``.

============== ======== ======= ======== ======= ============= =============
Unit           WC setup WC hold BC setup BC hold Reset setup   Reset hold
                                                 WC / BC       WC / BC
============== ======== ======= ======== ======= ============= =============
lm_seq         +721.0   +36.3   +1432.0  +11.6   +1321 / +1612 +116 / +64
lm_dma         +677.1   +29.6   +1491.7  +19.5   +1479 / +1674 +72 / +44
lm_regs_jobq   +634.1   +16.5   +1281.6  +8.2    +975 / +1411  +187 / +95
lm_ingress     +1109.9  +31.6   +1489.6  +4.0    +1187 / +1541 +143 / +62
lm_egress      +259.6   +2.6    +1239.8  +6.2    +1011 / +1485 +137 / +66
lm_gram        +357.6   +37.9   +1210.8  +6.9    +1077 / +1472 +293 / +148
lm_chol        +281.3   +43.2   +1278.1  +12.9   +738 / +1278  +82 / +55
lm_wbuild      +111.6   +42.6   +996.5   +7.1    +417 / +997   +476 / +287
lm_wstore      +83.8    +46.8   +1002.8  +15.8   +611 / +1228  +85 / +25
lm_array_row   +139.9   +2.8    +1054.5  +10.0   +1202 / +1445 +43 / +77
============== ======== ======= ======== ======= ============= =============

============== ========= ====== ========== =========== ========== ======== =========== =======
Unit           Cells     Macros Area (µm²) Utilization Violations Run time Peak memory RTL
============== ========= ====== ========== =========== ========== ======== =========== =======
lm_seq         5,264     0      689        23 %        0          2 min    0.4 GB      cea0f98
lm_dma         15,747    0      2,124      36 %        0          2 min    0.6 GB      cea0f98
lm_regs_jobq   55,460    0      7,807      43 %        0          3 min    1.3 GB      cea0f98
lm_ingress     24,419    18     8,265      33 %        0          2 min    0.9 GB      cea0f98
lm_egress      146,333   17     23,282     33 %        0          6 min    3.3 GB      cea0f98
lm_gram        220,863   40     61,766     42 %        0          10 min   5.6 GB      cea0f98
lm_chol        441,061   48     70,813     43 %        0          14 min   8.7 GB      cea0f98
lm_wbuild      1,077,994 130    177,200    39 %        0          32 min   21.3 GB     cea0f98
lm_wstore      135,201   216    623,154    41 %        0          25 min   9.2 GB      cea0f98
lm_array_row   160,270   0      20,728     47 %        0          11 min   2.6 GB      c44adb9
============== ========= ====== ========== =========== ========== ======== =========== =======

Cells are counted without fillers and tap cells and include the buffers
that the flow added. Area is the area of those cells and the macros, and
utilization is its share of the core. Violations are those that the
detailed router left. The run time is the wall time of the whole flow,
and the peak is the largest resident size that the flow logged for one
step, in every unit but ``lm_seq`` that of the detailed router.

The rows of ``cea0f98`` were laid out again on this version by the steps
of plain ``make pnr`` (``make pnr PNR_UNIT=<unit>``, ``make
pnr-abstract``, then ``make pnr-clean-stages``), from the netlists of
plain ``make synth``, whose figures are those of section Unit results.
The units' RTL is that of ``cea0f98``. The runs shared one machine with
8 cores and 24 GB, two layouts at a time where their peaks allowed, so
the run times are not those of a quiet machine. ``lm_wbuild`` ran alone
with eight threads (``PNR_CORES=8``), and every other unit with four,
``lm_seq`` to ``lm_gram`` one after the other beside ``lm_array_group``,
then ``lm_wstore`` beside ``lm_array`` and ``lm_chol``, and its last run
with six threads beside no other layout. Every unit came out with exactly
the figures of its earlier layout of the same netlist in every column but
the run time and the peak, and so did the group (section Array row and
array).

Two other pin settings of ``lm_wstore`` were laid out on this version,
to bring its load pins nearer to the array's. With the loads on the lower
500 µm of the right edge and the other pins from 1,000 µm on the bottom
edge, the detailed router left 102 violations (59 shorts) in the middle of
the die, and the final extraction refused the layout. With the loads on
the lower 800 µm and the same bottom stretch, the store met both corners
(WC setup +110.8 ps, BC hold +13.2 ps, no violation), but the top's
global routing on that abstract stopped (section Whole top). The row
above is the store on its earlier settings, laid out again.

``lm_ingress`` takes the abort rules of ``6470d36`` with 1,782 cells more
than its layout on ``67a414f``. Its die grew from 159.6 µm to 160.9 µm a
side, it meets both corners with no violation, and its worst setup path
at the slow corner has 87 ps less than before. Its filter beats leave on
the left edge.

The FIFO of ``lm_egress`` stands in a grid of 9 columns in the middle
(``syn/unit_lm_egress.mk``), because the first attempt on its unit, with
the macro placer's row along the right edge, failed in global routing
between two of the register files.

``lm_wbuild`` changed with the diagonal queue (``b5abb21``) and was laid
out twice on that netlist, both times with the build and drain pins on the
top edge, towards the array. The first attempt, on a square die of
635 µm at 40 % with the RAMs where the macro placer put them, met setup
after the repair that follows global routing (+157 ps in the repair's own
timing) with 28,264 hold buffers, but left 34,138 tracks of overflow on
20,046 gcell edges, four times the overflow of the earlier layout. Its
detailed router held up to 20 GB and still had 37,268 violations after
four iterations when it was stopped.

The overflow did not lie at the top pin field. Of the 38,841 tracks in
the final congestion report, 20,873 lay in the lower left corner, within
100 µm of both edges, on the H reads ``i_hrd_data``, the record writes
``o_rwr_data`` and their port buffers. Another 16,555 lay in the lower
right corner on internal nets, and 1,331 along the left edge between 250
and 450 µm. The violations of the detailed router sat in the same three
places. The macro placer had stood the 130 register files along all
four edges: a column of H buffers against the left edge, in the way of
the left pins, a row of operand, post and queue RAMs against the top
edge, under the top pins, and the 40 hold RAMs in the lower right corner
about 2 µm apart, so the pins on the left side of each faced the back of
its neighbour across a 2 µm gap.

The second attempt keeps the pin edges and changes the floorplan
(``syn/unit_lm_wbuild.mk``):

================ ========================== ===================================
Setting          First attempt              Second attempt
================ ========================== ===================================
Die              635.3 x 635.3 µm, 40 %     865.3 x 532.9 µm, 35 %
RAM macros       macro placer, 2 µm halos   ``syn/macro_grid.tcl``, 26 columns
                                            of 5 in the middle, 12 to 14 µm
                                            between columns and 15 to 24 µm
                                            between rows
Pins             one track apart            two tracks apart, 20 µm clear of
                                            the corners
================ ========================== ===================================

The grid keeps every RAM about 150 µm from the die edges, and the pins
on the left side of each macro face 12 to 14 µm of rows. The wide die
puts 865 µm of top edge under the 890 µm input end of the array, and it
keeps the column of weight build, array and egress inside the top's die.
With the present abstracts of the array and the egress, that column ends
65 µm below the top of the top's core. A square die at 35 % (677 µm)
would take it 73 µm past, and even the 635 µm of the first attempt would
take it 38 µm past. With these settings global routing ended with 6,597
tracks of overflow on 6,497 gcell edges, a fifth of the first attempt,
all of them on edges that still had free tracks, and 1.2 % of the die
above capacity against 2.9 %.

The detailed router cleared that overflow in six iterations, with no
violation left, in 8 minutes on the second attempt and in 4.6 minutes on
its repeat on ``d805565``. The layout meets hold at both corners
(+28.5 ps at WC, +3.1 ps at BC) with 36,566 hold buffers, so the hold miss
of the earlier layout, which came from one pair of ``port_clock``
latencies over both corners, is gone. It misses setup at the slow corner
by 118.0 ps, with a total of -140.3 ps over all endpoints. The worst path
runs from ``i_hrd_data[926]`` through five port buffers to an inverter
that drives 208 fF (limit 184 fF) to
``u_probe.g_bank[3].u_hbuf.g_row[0].g_column[14]``, 686 µm from the left
edge, and that last stage takes 1,459 ps. The final report also lists 319
pins over the 320 ps slew limit (up to 730 ps) and 23 drivers over their
load limit, most of them buffers and inverters that the repairs added.
The repair after global routing still saw +88.7 ps, so the routed wires
came out slower than their estimate. The grid puts the 64 H buffers in
its two top rows and the right half of the row below, 150 to 717 µm from
the left pins, where the first attempt had them against the left edge.
The fix is to register or buffer the H read data at the input, or to
place the H buffer RAMs next to the pins of ``i_hrd_data``.

``cea0f98`` registers that data at the input of ``lm_wbuild``
(microarchitecture chapter, section Build) and keeps the floorplan and
settings of the second attempt. Its layout, the row of the table, routes
with no violation and meets both corners. The input path now ends at the
new register (``i_hrd_data[849]`` to ``hrd_data_r[849]``), and the worst
setup path at the slow corner (+111.6 ps) runs inside the probe's adder
tree, from one level of ``u_probe.u_sums`` to the next.

All nine units and the row meet both corners with no violation in the
rows above.

``lm_wstore`` took two attempts on its registered load request. Before
that fix the store missed setup at the slow corner by 441.5 ps, from the
input ``i_load_f`` through the bank address add to the address pins of
the 108 macros of a bank. The first attempt, with one pair of
``port_clock`` latencies over both corners and a hold-repair margin of
20 ps, met setup (+115.4 ps) but missed hold on port paths by 11.3 ps at
the slow corner (``i_wr_data[249]`` to ``write_data_r[249]``) and 2.4 ps
at the fast one, after about 22,000 hold buffers. The second attempt, in
the table, had a latency for each corner and no extra margin, and meets
both corners. Its worst setup path at the slow corner runs from
``wload_data_r`` to the output ``o_wload_data``.

The store keeps its write, bank and time-block-full pins on the bottom
edge from 600 µm to its right corner, the part nearest to ``lm_wbuild``,
``lm_seq`` and ``lm_regs_jobq`` on the top's floorplan, because spread
over the whole edge its writes from ``lm_wbuild`` ran up to 1.6 mm in the
earlier layouts of the top. Its worst setup path at the slow corner runs
from the input ``i_wr_valid`` to ``write_data_r[464]`` (+83.8 ps), and the
worst path to ``o_wload_data`` has +540.4 ps.

The layouts that needed more than one run:

* ``lm_dma`` missed hold at the slow corner by 3.1 ps with the stock
  settings. It now has the 20 ps hold-repair margin of ``lm_chol`` and
  ``lm_wbuild`` (``LM_HOLD_MARGIN_lm_dma``), and the row above is a run
  with that margin.
* ``lm_ingress`` stopped in global routing. The macro placer had lined up
  the FIFO's 17 register files along the bottom edge, where the filter
  beats leave, and 620 nets had to pass a 2 µm gap between the last macro
  and the die edge. ``syn/macro_grid.tcl`` now puts them in a grid of nine
  columns in the middle of the core, and the unit runs at 30 %.
* ``lm_wbuild`` took the two attempts described above. Its layout on
  ``d805565`` repeats the second in one run. It takes about 27 GB of disk
  until ``make pnr`` deletes its stage databases, and an earlier run
  stopped when the disk filled in global routing.

The outputs of a unit end at the registers of a neighbour on the same
tree and at the same corner. In the rows laid out with one pair of
``port_clock`` latencies over both corners, an output launched at the
fast corner's arrival was captured at an arrival of the slow corner, so
every output bit needed about 60 ps of hold buffers that the top does not
need. ``lm_top`` checks
the real skew between the blocks through their timing models.

In the earlier layout of ``lm_gram`` the output ``o_hrd_data[1007]`` left
its register at 233 ps and was captured at 440 ps, a miss of 65.4 ps.
With a latency for each corner, ``port_clock`` in that unit has 389 to
425 ps at WC and 222 to 250 ps at BC, and the outputs meet hold at BC by
35.5 ps. The worst hold path at BC now ends at a macro (+7.3 ps, against
7.7 ps before), and the layout has 7,753 fewer cells. In ``lm_seq`` and
``lm_dma`` the change removed 1,328 and 7,853 cells, nearly all of them
hold buffers on port paths. The hold repair after the clock tree of
``lm_dma`` no longer reaches its buffer limit, so the unit has dropped
the second repair of ``syn/pnr_hold.tcl``.

The two modes cost memory. The same ``lm_gram`` netlist, laid out again
with one mode, peaked at 4.2 GB and reproduced the earlier row, while the
layout with a mode for each corner peaked at 5.5 GB, both in detailed
routing. ``lm_ingress``, ``lm_egress`` and ``lm_chol`` went from 0.7, 2.2
and 5.9 GB with one mode to 0.9, 3.2 and 8.7 GB with two. Every row of
the table was laid out with the two modes.
``lm_regs_jobq`` was laid out again once it registered the watchdog
activity at its input. It has 6,045 fewer cells than its earlier layout
and 164 ps more setup slack at the slow corner, where its worst path now
runs from the input ``i_cnt_sat`` into its counter.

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

The units with ``fakeregfile_128x64`` macros (``lm_ingress``, ``lm_chol``
and ``lm_wbuild``) do not route with the platform's abstract of that
macro. Its M4 supply rects are 96 nm wide and start 24 nm inside the inner
edge of the signal pins, and 131 of its 210 signal pins lie within 72 nm
of one of them. The asap7 rules ask for 72 nm between a wire wider than
24 nm and any other M4 wire, so the wire that enters such a pin breaks
the rule at the pin. ``make pnr`` therefore writes a corrected copy of the
abstract into ``abstract/`` of the layout folder with
``syn/macro_abstract.py``, which pulls the end of every M4 supply rect
back until it is 72 nm from every signal pin, and ``syn/config.mk`` passes
that copy to the flow for this macro alone. The pins, the size, the
obstructions and the Liberty timing are unchanged. Because the macros are
fake (abstract and timing only), nothing is drawn that the copy would
contradict, but a real register file would need the same clearance in its
own abstract.

``lm_top`` (about 3.7 million cells after synthesis) and ``lm_array``
(about 2 million) are too large for a flat layout on this machine, so
both are laid out with their units or groups as blocks (section
Hierarchical layout).

Hierarchical layout
-------------------

``lm_array`` (about 2 million cells) and ``lm_top`` (3.7 million) are too
large for a flat layout on our 24 GB machine, where the 1.07 million
cells of the ``lm_wbuild`` layout already take 19.2 GB. We therefore lay
out a unit once on its own, reduce the result to a block, and place
copies of that block in the parent, which then lays out only its own
logic between them.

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
``<unit>.gds``          The routed layout, which the parent's GDS takes in
======================= ==================================================

Because the obstruction covers every layer that a block uses, the parent
cannot cross a block below the block's top layer. Units therefore route
on M2 to M6 (the default in ``syn/config.mk``) and keep their pins on M4
to M6, which leaves M7 to the parent. In ``lm_array`` the supply grid
(``syn/block_pdn.tcl``) has the platform's rails and M5 and M6 straps in
the channels between the groups and M7 straps over the whole die, which
take the M6 supply straps of every group through a via wherever they
cross. The array's own wires run in the channels and on M7 over the
groups. ``lm_top`` has a grid of its own on M8 and M9 (section Whole
top).

Where a block keeps its pins decides how long the parent's wires get.
Each unit names its edges in ``LM_PIN_EDGES`` (section Layout), and
``syn/block_pins.tcl`` sends a pin that no pattern names to
``LM_INPUT_EDGE`` or ``LM_OUTPUT_EDGE`` by its direction, or to any edge
if those are not set. The group places its chain pins with
``syn/column_pins.tcl`` instead (section Array row and array).

The parent is synthesized with its blocks as black boxes. For example,
``make synth SYNTH_TOP=lm_array SYNTH_BLOCKS=lm_array_group`` keeps the
four groups as single cells. Each block instance is one cell of the
netlist, with the bus pins of the abstract, and synthesis times the paths
to and from it by the slow-corner model.
It stops if a model is missing, so a block is never timed by a guess. The
netlist stays in ``build/synth/<parent>/``, where the equivalence targets
find it, and the file ``blocks`` beside it names the black boxes. Then
``make pnr PNR_UNIT=lm_array PNR_BLOCKS=lm_array_group`` reads the LEF,
the GDS and both models of every block, and it stops if any of them is
missing. The parent's settings file must give:

======================== =================================================
Setting                  Value
======================== =================================================
``DIE_AREA``,            The die, with ``CORE_UTILIZATION`` left empty
``CORE_AREA``
``MACRO_PLACEMENT_TCL``  A script that places every block as fixed, so
                         that the macro placer leaves them
``MAX_ROUTING_LAYER``    M7 in ``lm_array``, M9 in ``lm_top`` (the units'
                         default is M6)
``IO_PLACER_V``          M5 and M7
======================== =================================================

Blocks should be placed on multiples of 1.728 µm across and 8.64 µm up,
the least steps that keep their pins on the routing tracks and their
edges on the sites and rows. The layout report adds the number of
instances of each block and fails if a block has none. The abstract of a
parent needs the same ``PNR_BLOCKS`` as its layout.

Plain ``make pnr``, after plain ``make synth``, lays out the whole
hierarchy in one run. It lays out the nine units and ``lm_array_group``
one after another, each alone and at full size, and writes the abstract
and the GDS of each into ``BLOCK_DIR``. It then synthesizes ``lm_array``
on the models of the group and lays it out with four group blocks, and
last synthesizes ``lm_top`` on the models of the nine units and
``lm_array`` and lays it out with those ten blocks. A parent's GDS takes
in the GDS of its blocks. A layout that misses still leaves its abstract,
so that its parent is laid out as well. Once a layout and its abstract
are written, ``make pnr-clean-stages`` deletes the databases between the
stages of that layout and keeps the final layout, its netlist, GDS,
parasitics and reports. We do this to avoid filling the disk, because
all of them together would take over 100 GB (27 GB for ``lm_wbuild``
alone). After plain ``make pnr`` no stage can be rerun from the one
before it, so a change means running the whole layout again. At the end
``syn/pnr_summary.py`` prints one line per layout from its report, also
into ``build/pnr/summary.txt``, and the target fails if any layout missed
timing at either corner, left a routing violation or stopped without a
report. The layouts run one at a time with ``PNR_CORES`` threads (4
unless given). The largest, ``lm_wbuild``, peaked at 21.3 GB on this version.

Array row and array
~~~~~~~~~~~~~~~~~~~

The array is laid out in two levels. ``lm_array_group`` (four rows and
the group's chain registers) is laid out flat as a block, and
``lm_array`` places four copies of its abstract in one column and lays
out only its input and output stages. One layout serves all four groups,
because a group takes its place in the column on the port ``i_group``,
which ``lm_array`` ties, and has no parameter.

Every group takes what its rows need from the group before it and passes
a registered copy to the next (section Bundles between units of the
microarchitecture). Its pins are placed for that chain by
``syn/column_pins.tcl``, which runs once the supply grid is in. Each
forward pair ``i_<name>`` and ``o_<name>`` takes one M5 track, the input
on the bottom edge and the output straight above it on the top edge, and
each drain pair ``i_drain_<name>`` and ``o_drain_<name>`` takes one track
the other way round. When two groups abut, every output pin of the lower
group touches the input pin of the upper one, so ``lm_array`` needs no
wire between them and nothing runs past a group. A bus is spread over the
whole edge, bit ``b`` of a ``W``-bit bus about ``b / W`` of the way
along, so that lane ``l`` of the operands, loads and drain words enters
and leaves at about the same place. The result chain, its exponents and
the row operands move on by four places at every group, so they are
interleaved by place instead (``LM_CHAIN_PLACES``), which puts input
place ``p + 4`` beside output place ``p``. Tracks under the group's own
M5 straps are left out. The clock, the reset and ``i_group`` go to the
left edge. The script stops if a pair has no partner of the same width or
if the two pins of a pair do not line up. The group has 8,023 pairs
(5,457 forward and 2,566 on the drain chain).

The group routes on M2 to M6 and keeps its pins and supply straps there,
like every unit, so ``lm_array`` and the top cross it on M7 and above.
Both sides of its die are whole steps of the parent's placement grid
(``syn/unit_lm_array_group.mk``), so the groups can abut with no gap and
still keep the rows and tracks of the parent.

In ``lm_array`` the groups abut in one column, group 0 at the bottom
(``syn/array_place.tcl``). The script stops if the group is not a whole
number of 8.64 µm steps high. The channel below group 0 (69.12 µm)
holds the input stage and the one above group 3 (51.84 µm) the output
stage. A 17.28 µm channel on the left takes the clock, the reset and the
group ties. The load words and the swap pulse use the left edge, which
faces ``lm_wstore`` on the top's floorplan, the filter beats the right
edge towards ``lm_ingress``, the results the top edge towards
``lm_egress``, and the build steps, drain requests and drain words the
bottom edge towards ``lm_wbuild`` (``LM_PIN_EDGES`` in
``syn/unit_lm_array.mk``). The block folder holds the GDS of the group,
which the merged GDS of the array takes in. The RAM macros stay empty
cells, because they are abstracts only.

A dry run checked these scripts on a stub group outside the repository,
whose 7,973 chain pairs are single registers with the widths of the
group's buses, on a 604.8 µm by 302.4 µm group. ``make pnr`` laid the
stub group out in 7 minutes at 3.7 GB with no routing violation, and
``make pnr PNR_BLOCKS=lm_array_group`` laid out a stub array with four
abutting copies in about 11 minutes at 3.3 GB with no routing violation.
``check_wiring`` on the routed array found no open, so the touching pins
connect without a wire. The hold slack of the chain between two groups
was +170 ps at the slow corner (a timing report of the routed array with
the group models), because a group's output leaves a flop behind its own
clock tree and its input has hold margin at the port. The stub array
missed hold by 56 ps on paths from its input ports into the input stage,
which the real layout must repair.

On ``216aca8``, ``make synth SYNTH_TOP=lm_array_group`` gives 515,492
cells (70,920 registers, 73,597 µm²) in 2.4 minutes at 3.0 GB. Its
estimate meets the clock with 8 ps to spare, on a path from ``ul6_r`` of
row 0 to ``lane0_im_r`` of row 3.

The first layout of the group, on 604.8 µm by 302.4 µm (the old group
turned on its side), stopped in global routing after 39 minutes with
345,623 tracks of overflow after 30 repair iterations and 38 % of the die
above capacity. The overflow was mostly vertical and lay in the middle of
the group, where M3 and M5 used 76 % and 78 % of their tracks against
50 % to 61 % on the other layers. The chain explains most of it. Its
8,023 wires cross the group from the bottom edge to the top, which took
over a third of the vertical tracks before any row wire, and the result
chain and the row operands, then in order of place, crossed a quarter of
the group between their input and output pins.

The second layout widens the group to 864 µm by 388.8 µm, which gives the
vertical layers 43 % more tracks and the horizontal ones 29 % more, and
interleaves the shifted chains by place. ``make pnr
PNR_UNIT=lm_array_group`` laid out the netlist of ``216aca8`` in 34
minutes with a peak of 15.0 GB:

========================== ========= =========== ================================================
Step                       Time      Peak memory Result
========================== ========= =========== ================================================
Floorplan, supply, pins    3.1 min   4.8 GB      8,023 pairs on 16,872 free M5 tracks, the pins
                                                 placed in 161 s
Global placement           1.5 min   5.2 GB      Overflow 0.098
Repair after placement     0.8 min   7.2 GB      35,123 slew violations, 54,563 buffers on 32,953
                                                 nets
Detailed placement         0.6 min   6.7 GB
Clock tree and repair      3.4 min   10.9 GB     2,987 clock buffers in 14 levels, skew 14 ps,
                                                 43,489 buffers for setup and 177 for hold, worst
                                                 setup slack +144 ps (placement parasitics)
Global routing and repair  15.0 min  10.7 GB     Overflow of 709,675 tracks on the first routes and
                                                 23,931 after 16 repair iterations, M3 and M5 at
                                                 47 % of their tracks, 10.6 % of the die above
                                                 capacity and 113 % at the worst place. The repair
                                                 on the routes took the worst setup slack from
                                                 -289 ps to +49 ps and added 11,270 hold buffers.
Detailed routing           5.4 min   15.0 GB     115,233 violations after the first routes, none
                                                 at the end
Fill, merge and reports    2.7 min   8.8 GB
========================== ========= =========== ================================================

``syn/pnr_report.py`` found the routed group meeting both corners:

====== ====== ============ ============
Corner Check  Worst slack  Reset slack
====== ====== ============ ============
WC     setup  +102.6 ps    +441.0 ps
WC     hold   +32.7 ps     +201.8 ps
BC     setup  +1,017.0 ps  +1,102.0 ps
BC     hold   +2.5 ps      +116.0 ps
====== ====== ============ ============

The detailed router left no violation and the antenna check none. The
group holds 633,266 cells without fill and taps, in 85,026 µm² (26 % of
its core). The worst setup path is the carry chain of one MAC cell
(``sum_re_r`` to ``acc_r``), and the worst hold path at the fast corner
leaves the group on the operand chain (``op_r[1023]`` to
``o_op_data[1023]``) against the port's 20 ps hold budget. ``make
pnr-abstract PNR_UNIT=lm_array_group`` then wrote the group's abstract
(16,050 signal pins and the two supply pins) in 1.4 minutes at 7.1 GB.

The group's RTL is the same on ``d805565``, and its layout there gave
the same netlist, cells and slacks to the last digit, in 19.7 minutes
with a peak of 14.8 GB in detailed routing. Its abstract took 1.1
minutes at 7.1 GB. The final report of the group lists output pins of
the chain over the 320 ps slew limit, and the array's report shows
them again at the abutted pins (up to 1.86 ns at
``o_drain_data[1591]`` and ``o_res[901]``), because the models carry the
transition of the group's own output wire. Setup and hold are met on
those pins in both layouts, but the slew was not repaired.

On ``216aca8``, ``make synth SYNTH_TOP=lm_array
SYNTH_BLOCKS=lm_array_group`` gave 20,927 cells (6,765 registers) around
the four group cells in 4 s. The first layout of the array, ``make pnr
PNR_UNIT=lm_array PNR_BLOCKS=lm_array_group`` on the netlist of
``216aca8`` (889.92 µm by 1,676.16 µm), took 5.3 minutes with a peak of
3.8 GB. Every net routed with no violation, but the array missed timing:

====== ====== ============ ============
Corner Check  Worst slack  Reset slack
====== ====== ============ ============
WC     setup  -1,018.9 ps  -528.5 ps
WC     hold   +8.7 ps      +113.8 ps
BC     setup  +535.8 ps    +535.8 ps
BC     hold   -68.5 ps     +55.4 ps
====== ====== ============ ============

There were three causes. First, the global placer starts every cell in
the middle of the die, which lies inside the groups, and pushes the cells
out sideways into the channels. It left most of the output stage's gain
and beat registers in the 17.28 µm and 8.64 µm channels beside the groups
(486 of the 512 ``gain_r`` bits, for example), up to 700 µm below the
output channel. The worst path, from ``out_stage_r[8]`` to
``res_gain_r[232]``, crossed the die twice through 3.6 ns of buffers.
Second, ``i_rst_n`` ran from the port straight to all four groups, 22
buffers (945 ps) up the left channel to group 3, whose timing model asks
for the reset 810 ps before its clock pin for the group's own reset tree.
Third, the clock tree, which balances the flops of both stages against
the groups' own insertion delay over the whole column, came out 46 levels
deep with 1.64 ns to 2.28 ns of latency and 634 ps of skew. The hold
repair then stopped at its buffer limit (17,492 buffers for 4,246
endpoints) and left the miss on the result ports. Global routing started
at 96,924 tracks of overflow and ended at 64, which the detailed router
cleared.

The second layout of the array kept the stage cells in their channels
with placement fences. A first try was stopped after global placement
with 9.5 million µm of wire, because the flow's port buffers, added after
the fences, started outside them, so the ports were left unbuffered. The
layout was then stopped in global routing, where the first routes had
11.1 million tracks of overflow. After its clock tree (skew 672 ps) the
worst setup slack was -12.9 ns and the worst hold slack -1.78 ns, on the
result chain into group 3. We did not find the cause, and no third layout
of the array was run.

Two changes came after these layouts. ``52d57f4`` replaces the fences
by a start of global placement (``syn/array_seed.tcl``). Each register
starts in the channel of its stage (the output stage's registers are
named by ``LM_ARRAY_OUTPUT_REGS`` in ``syn/unit_lm_array.mk``) and every
other cell with the register, group or port that it drives, and the
placer keeps that start. ``4412c74`` gives each group its reset from a
register of its own (section Array column of the microarchitecture), so
only the port's wire to that register crosses the column. In
``6470d36`` the two output valids (``drain_out_valid_r`` and
``res_valid_r``) take the port reset as well as the wave, so the port's
reset has to reach the output stage in one cycle again.

On ``6470d36``, ``make synth SYNTH_TOP=lm_array
SYNTH_BLOCKS=lm_array_group`` with the group's abstract of ``d805565``
gave 20,897 cells (6,770 registers) in 9 s, with 453 ps to spare in the
estimate. The array was laid out twice on that netlist, both times with
``make pnr PNR_UNIT=lm_array PNR_BLOCKS=lm_array_group PNR_CORES=4`` and
nothing else large on the machine. The first run had the settings as
committed before this round, and the second added a hold-repair margin
of 30 ps (``LM_HOLD_MARGIN_lm_array`` in ``syn/config.mk``):

====== ====== ================= ================= ================= =================
Corner Check  First, worst      First, reset      Second, worst     Second, reset
====== ====== ================= ================= ================= =================
WC     setup  +258.8 ps         +439.8 ps         +176.5 ps         +643.6 ps
WC     hold   +47.3 ps          +431.2 ps         +68.5 ps          +238.2 ps
BC     setup  +927.0 ps         +1,015.2 ps       +921.8 ps         +1,103.7 ps
BC     hold   **-25.6 ps**      +226.8 ps         **-18.6 ps**      +95.7 ps
====== ====== ================= ================= ================= =================

================== ========= ========= ========== ======== ===========
Layout             Cells     Hold      Violations Run time Peak memory
                             misses
================== ========= ========= ========== ======== ===========
First              95,270    873       0          5.6 min  3.9 GB
Second             88,493    342       0          4.9 min  3.6 GB
================== ========= ========= ========== ======== ===========

Cells are counted without fillers and taps, and hold misses are the
endpoints with negative hold slack at BC, counted on the final layout
with its extracted parasitics. The start of global placement put 11,309
cells in the input channel and 14,966 in the output channel, and it
works: the output stage stays in its channel and the setup miss of
``216aca8`` (-1,018.9 ps) is gone. The worst setup path at WC now runs
from the input ``i_bld_valid`` into the row operand register
``row_op_r`` of the input stage. The port reset reaches the output valid
``res_valid_r``, the latest of its endpoints, with 440 ps and 644 ps to
spare. Global routing ended with 44 and 48 tracks of overflow, and the
detailed router cleared its 16,000 first violations in both runs.

Both layouts miss hold at the fast corner on the result ports
(``o_res_data``, ``o_res_exp`` and ``o_res_gain``), and nowhere else.
The clock tree over the column has 1,270 to 1,907 ps of latency at WC
and 637 ps of skew, because it balances the flops of the two stages
against the insertion delay inside the groups. At BC the output stage's
registers get their clock at about 990 to 1,000 ps, while ``port_clock``,
which takes the latest early arrival over the array's own registers,
comes at 1,070 ps. Every result bit is then held against about 70 ps of
skew plus the 20 ps uncertainty and the 20 ps hold budget of the port.
In the first run, the repair after the clock tree stopped at its buffer
limit (16,751 buffers), and the repair after global routing added 19,703
buffers and ended with every endpoint met by its own estimate (+0.2 ps).
The final extraction then found 873 result ports short by up to 25.6 ps
(-9.3 ns in total). The second run aimed the repair 30 ps above zero,
more than that miss. It used 12,895 buffers after global routing and
left 342 ports short by up to 18.6 ps (-2.8 ns in total), because the
final extraction again gave the output paths about 50 ps less than the
repair had seen. Its setup slack at WC fell by 82 ps and stays met.

A fix would need the output registers to get their clock no earlier than
the rest of the array, or the hold repair to pad the result ports with
the routed parasitics. ``make equiv`` and ``make equiv-pnr`` prove both
the netlist and the second layout (section Equivalence).

The present settings (``syn/unit_lm_array.mk``) take the second way. The
hold repair after the clock tree runs a second time with an allowance of
50 % of the instances in new buffers (``syn/pnr_hold.tcl``), and after
global routing a second repair (``syn/pnr_hold_grt.tcl``) pads the paths
again with the parasitics of the global routes and the same allowance,
then places the new buffers and routes their nets again. The margin is
40 ps. A trial with a margin of 60 ps and neither second repair still
missed hold at the fast corner by 25.3 ps. ``make pnr PNR_UNIT=lm_array
PNR_BLOCKS=lm_array_group`` with these settings on the same netlist,
synthesized again on ``cea0f98`` (20,897 cells, as before) with the
group's abstract of that commit, meets both corners with no violation:

====== ====== ================= =================
Corner Check  Third, worst      Third, reset
====== ====== ================= =================
WC     setup  +114.9 ps         +258.0 ps
WC     hold   +95.4 ps          +695.5 ps
BC     setup  +925.8 ps         +927.7 ps
BC     hold   +26.0 ps          +359.1 ps
====== ====== ================= =================

It has 151,403 cells, 62,910 more than the second layout. The repairs
inserted 16,749 and 13,840 hold buffers after the clock tree and 7,438
and 54,491 after global routing, the last by the second repair, and the
cells with the four groups fill 92 % of the core. It took 14.3 minutes
with three threads beside the layout of ``lm_chol``, with a peak of
4.4 GB. On this version plain ``make pnr``'s steps laid the group and the
array out again from the same netlists. Both came out with exactly the
figures above, the group in 33.5 minutes with a peak of 14.8 GB and the
array in 10.4 minutes with 4.5 GB, each with four threads. The array's
abstract of this run is the one that the top uses, and ``make
equiv-pnr EQ_UNIT=lm_array`` proves its routed netlist (section
Equivalence).

The scripts also take a turned group, in case the column stops routing.
There the chain crosses the group horizontally on M4 and M6, and the
groups abut in a row (``LM_CHAIN_EDGES``, ``LM_CHAIN_LAYER`` and
``LM_SIDE_EDGE`` of the group, ``LM_ARRAY_AXIS=row`` of the array, which
``syn/column_pins.tcl``, ``syn/array_place.tcl`` and
``syn/array_seed.tcl`` take). On a group 388.8 µm wide and 864 µm high
the pairs have 29,564 free tracks on the left and right edges against
16,872 on the bottom edge. The stub ran this way with no routing
violation, and the top would then need a floorplan with the array lying
down.

Before the column, the groups stood in two columns of two, each turning
its results and drain words to a middle channel that held the gather and
the output stage. Two layouts of that array (1,028 µm by 1,400 µm) with
a group of 302.4 µm by 602.9 µm stopped in global routing: the first
when the disk filled, the second with 4.0 million tracks of overflow
after 20 repair iterations, in the 8.6 µm gaps between the groups of a
column and in the middle channel, where the gather took 13,056 wires from
the groups and sent 5,663 to the edge. The group of that array met both
corners with no routing violation (``make pnr PNR_UNIT=lm_array_group``,
596,650 cells, +134.7 ps WC setup, +7.0 ps BC hold, 47 minutes, 12.4 GB).

Pipelined array
~~~~~~~~~~~~~~~

Before the groups became blocks, the row was the array's block
(``lm_array_row``, 4,859 pins and 299.6 µm by 150.8 µm, whose layout is
the last row of the tables in section Layout). Two layouts of
``lm_array`` with 16 row blocks, in one column of 16 and in two columns
of eight, stopped in global routing with
25.0 and 22.8 million tracks of overflow after the first routes. The
whole top with the rows as blocks stopped there twice as well, mostly in
its middle channel, where each row turned its 2,736 result and
accumulator pins (section Whole top). A group sends out 3,264 bits for
four rows instead of 10,944, and its drain select and the accumulator
wires stay inside the block, where all of M2 to M6 is free for them.

Whole top
~~~~~~~~~

``lm_top`` is laid out with every unit as a block, ``lm_array`` among
them. The top itself holds the watchdog decode, the reset gate of the
port handshakes, the register stages of the narrow bundles and the wires
between the blocks. ``syn/top_place.tcl`` places every unit from its
abstract. It stops the layout if an abstract or an instance is missing,
or if the netlist holds any other macro, which is what a unit
synthesized into the top as cells and RAMs would bring. The places
follow from the sizes of the abstracts, so a unit that comes back with
another size moves its neighbours, and the log gives how far the blocks
reach, from which the die in ``syn/unit_lm_top.mk`` is set. Every block
keeps R0, because the track offsets of M4 to M6 are not symmetric in a
block, so a mirrored abstract would put its pins off the top's tracks.

The array column stands with its input end down on ``lm_wbuild``, which
starts right of the job control and reaches 143 µm past the column's
right edge. ``lm_gram`` and ``lm_chol`` stand in the
bottom row at the left, and ``lm_wstore`` stands on them, its right edge
facing the array's input stage. A narrow column between ``lm_chol`` and
``lm_wbuild`` holds the job control. ``lm_ingress`` stands to the right of
the input stage and ``lm_egress`` above the output end. The floorplan
stage of ``make pnr PNR_UNIT=lm_top`` placed the blocks as below, on the
abstracts of this version.

================ ==================== ================ ==========================================
Block            Size (µm)            Lower left (µm)  Place
================ ==================== ================ ==========================================
``lm_gram``      386.9 x 386.9        428.5, 25.9      Bottom row, start of the weight path
``lm_chol``      407.6 x 407.6        846.7, 25.9      Bottom row after ``lm_gram``, under the
                                                       store's right edge
``lm_wstore``    1,235.2 x 1,235.2    20.7, 466.6      On the row, load words to the array,
                                                       writes and bank traffic on its bottom edge
``lm_dma``       79.1 x 79.1          1,287.4, 25.9    Job control column, AXI at the die's
                                                       bottom edge
``lm_regs_jobq`` 136.9 x 136.9        1,287.4, 328.3   Above the DMA, APB at the die's bottom edge
``lm_seq``       56.9 x 56.9          1,287.4, 501.1   Top of the column, under the array's corner
``lm_wbuild``    865.3 x 532.9        1,455.0, 25.9    Below the array, build and drain pins on
                                                       its top edge
``lm_array``     889.9 x 1,676.2      1,287.4, 596.2   Input end down
``lm_ingress``   160.9 x 160.9        2,208.4, 596.2   Right of the input stage, filter beats on
                                                       its left edge
``lm_egress``    269.4 x 269.4        1,598.4, 2,306.9 Above the output end
================ ==================== ================ ==========================================

The blocks reach 2,369.3 µm across and 2,576.2 µm up. The die stays
2,388.10 µm by 2,643.84 µm (6.31 mm²), which leaves 67.6 µm above
``lm_egress`` and empty space above the store. Every bundle except the
egress view runs at most about 0.9 mm without a stage (section Bundles
between units of the microarchitecture).

The top routes on M2 to M9. A unit obstructs M1 to M6 and the array M1
to M7, so the top crosses the units on M7 to M9 and the array on M8 and
M9. The supply grid (``syn/top_pdn.tcl``) has the platform's rails and
M5 and M6 straps in the channels and M8 and M9 straps (0.48 µm wide,
21.6 µm pitch) over the whole die. M7 straps over every unit take its M6
supply pins up to M8. The array keeps its own M7 straps as supply pins,
which M8 takes directly. A block that obstructs M7 without supply pins
there stops the run. The rails and the M5 and M6 straps come from
``syn/cell_grid.tcl``, which the grid of ``lm_array``
(``syn/block_pdn.tcl``) shares.

The top's own ports leave at the die edges beside their units. APB, AXI
and the interrupt leave at the bottom below the DMA and the register
block, and the streams on the right by the ingress and the egress. The
port reset reaches each of the ten port handshakes through one AND gate
within the cycle, a path from port to port that both port budgets
charge, so ``i_rst_n`` and the ten handshakes stand together on the right
edge between 780 µm and 900 µm, just above the ingress. After global
placement ``syn/top_port_gates.tcl`` moves the gates and the port buffers
to those pins, and gives the gates a reset buffer of their own, so that
the hold repair pads their short paths and not the trunk. Each unit's
own handshake runs from its register to its gate within the output
budget, up to about 1.9 mm (the DMA and the egress). The hold repair of the top aims 60 ps above zero.

The top's own logic is small. ``make synth SYNTH_TOP=lm_top
SYNTH_BLOCKS="lm_seq lm_dma lm_regs_jobq lm_ingress lm_egress lm_gram
lm_chol lm_wstore lm_wbuild lm_array"``, which plain ``make pnr`` runs
once every abstract exists, gives 770 cells, 277 of them registers,
around the ten block cells. The estimate meets the clock with 212 ps to
spare, and its latest path is a wire between two blocks, from
``u_wstore/o_wload_data[25]`` to ``u_array/i_wload_data[25]``, timed by the
models of both. ``make equiv EQ_UNIT=lm_top`` proves this netlist
(section Equivalence). Every abstract in ``build/blocks`` comes from the
layouts of this version in section Layout and section Array row and
array.

The estimates of the placement, clock tree and routing repairs read
``syn/top_rc.tcl`` (``LAYER_PARASITICS_FILE``), which gives M8 and M9 the
resistance of the extraction rules and M7's capacitance scaled by the
rules' ratio of those layers to M7. The platform's parasitics script
sets no values for M8 and M9, on which the top's clock and signal wires
cross the blocks. In a layout of ``6470d36`` without it, the repairs
priced those wires far too low, and the final extraction found the clock
at the block pins 0.4 to 1.3 ns later than the estimate and hold misses
of up to 527.7 ps on 8,898 endpoints. ``syn/unit_lm_top.mk`` leaves the
supply voltages empty, which skips the flow's IR-drop analysis, because
that analysis stops on a grid with straps on M8 and M9, to which the
platform gives no resistance. The IR drop of the top's grid is therefore
not analysed.

``make pnr PNR_UNIT=lm_top PNR_BLOCKS="<the ten blocks>" PNR_CORES=8``,
the last step of plain ``make pnr``, laid this netlist out on this
version (``5b267ed``) in 52.8 minutes with a peak of 19.3 GB, beside a
run of ``.ci/run`` with two jobs. It routes every net and merges the
GDS of every block into the top's GDS, and ``syn/pnr_report.py`` finds
it missing timing at both corners and leaving 9 minimum-step faults on
M8:

====== ====== ============= =============
Corner Check  Worst slack   Reset slack
====== ====== ============= =============
WC     setup  **-761.7 ps** **-282.7 ps**
WC     hold   +54.6 ps      +481.1 ps
BC     setup  +103.2 ps     +521.3 ps
BC     hold   **-119.4 ps** +258.8 ps
====== ====== ============= =============

It has 158,097 cells without fillers and taps, on 3.94 mm² of placed
area (63 %). The clock tree has 1,156 to 2,866 ps of latency at WC and
1,709 ps of skew, because it balances the top's own registers and the
block pins against the insertion delay inside each block. The worst
paths:

* Setup at WC, -761.7 ps, from the egress view's stage in ``lm_top``
  (``u_egress_view_pipe``) into ``lm_egress``. The stage's clock arrives
  830 ps after the clock pin of ``lm_egress``.
* Setup at WC, -497.7 ps, from ``i_rst_n`` through the reset gate to
  ``o_sant_tready``, a path from port to port. ``port_clock`` launches it
  at its late latency (2,678 ps) and captures it at its early one
  (2,180 ps), which are the latest and earliest arrivals at the top's own
  registers, so the spread of the tree costs the path 498 ps.
* Setup at WC, -282.7 ps, from ``i_rst_n`` to the first flop of the
  reset chain of ``lm_gram``.
* Hold at BC, -119.4 ps, from ``i_rst_n`` through the reset gate to
  ``o_mant_tvalid``.
* Routing, 9 minimum-step faults on M8.

``make equiv-pnr EQ_UNIT=lm_top`` proves the routed netlist against the
synthesized one (section Equivalence).

Two more layouts of the top ran on this version and did not finish. The
first, on the same settings with the store's trial pins of section
Layout, was stopped after the clock tree, where its estimate missed
setup by 2,591 ps on the reset into ``lm_regs_jobq``: the reset's buffer
tree crossed the array in one span of 2.15 ns, where no buffer can
stand. The second also moved the first flop of every reset chain and
tail to the reset pin and led the net to ``lm_regs_jobq`` through fixed
buffers in the channels, and it stopped in global routing with 14,005
tracks of overflow at the upper right corner of ``lm_regs_jobq``. Neither
change is kept. The fixes we see are a stage on the egress view at each
end rather than one in the middle, which the credit loop has no room for
(verification chapter, section Known issues), a reset tree led through
the channels, and register stages on the bundles between blocks.

Not done:

* A layout of ``lm_top`` that meets timing and routes without
  violations, and the IR drop of its grid.
* ``make gatesim-top`` on the netlists of this version.

Reset distribution
------------------

``i_rst_n`` is a synchronous reset, and every flop takes it through the
reset term of its next-state logic. No ideal network is declared for it.
``lm_regs_jobq`` takes it from the top's port, and every other unit from
the last flop of a chain of ``RESET_STAGES`` (2) flops of its own in
``lm_top`` (microarchitecture chapter, section Reset between units).
Inside a unit the reset is the unit's input port in either case, and the
flow distributes it like any other high-fanout net. Before placement its
net has no buffers, so its timing would mean nothing, and the SDC leaves
it untimed. After global placement, ``repair_design`` builds a buffer tree
for it by the fanout, slew and capacitance limits of the library, and
later steps resize that tree. At the start of the clock tree stage,
``syn/pnr_reset.tcl`` lifts the cut, so the timing repair after the tree
and every later report check the buffered reset with the input budgets of
the SDC (arrival at 833.4 ps for setup, 40 ps for hold). In an earlier
layout of ``lm_seq``, for example, the latest reset path ran from the
input buffer through four inverters, three of them added by the repair,
and then through the reset term of ``u_fetch.freed_r[17]``, and it
arrived at 1,340 ps against a required time of about 2,798 ps at the slow
corner.

The reset columns of the layout table show that the distributed reset
meets the clock at both corners in every unit that was laid out, with at
least 417 ps for setup and 25 ps for hold in the present rows, and so do
the layouts of ``lm_array_group`` and ``lm_array``. The top's reset
paths are in section Whole top.

In ``lm_top`` the port's net reaches only the flops of ``lm_regs_jobq``,
the first flop of each of the nine chains, the eight event tails and the
three port tails, and the reset gate of the ten port handshakes. Each
chain or tail flop is a register of the top with no reset term, and its
stages carry the keep attribute, because the runs hold equal values and
synthesis would otherwise merge them. The router can then place the
last flop of a chain beside the reset pin of its block, an event tail
beside ``lm_regs_jobq`` and a port tail beside the port gates. The SDC's
cut on ``i_rst_n`` covers only the paths from the port. A path from a
chain or tail flop to the next flop, to a block's reset pin or through
the reset gate starts at a register, so it is timed from the start like
any other register path. The chains add ``RESET_STAGES`` cycles of reset
latency. The path from ``i_rst_n`` through the reset gate to the
handshake ports stays a path from port to port, because the interface
wants those handshakes low in the first cycle of a reset. In the layout
the first flop of every chain and tail stands at the reset pin (section
Whole top), so the port's own paths stay short.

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

Each row was measured by ``make gatesim`` on the netlists of
``d805565``, which took 26 s for all four tests.

============== ================ =========================== ======================================
Test           Netlist          Testbench run               Result
============== ================ =========================== ======================================
gate_dma       ``lm_dma``       ``+seed=1`` (as dma_basic)  **fail**, a testbench race (below)
gate_gram      ``lm_gram``      ``+seed=2 +blocks=20``      pass
gate_egress    ``lm_egress``    ``+seed=2 +results=2000``   pass
gate_seq       ``lm_seq``       ``+seed=1 +jobs=44``        pass
============== ================ =========================== ======================================

``gate_dma`` fails at cycle 110,962 on the check that every valid and
ready is low from the second cycle of a reset: ``o_axi_wvalid``,
``o_axi_rready``, ``o_axi_bready`` and ``o_hbeat_valid`` are still high.
That reset is the one in the middle of the run, and the testbench drives
``rst_n`` with a blocking assignment right after a clock edge, so
whether a flop sees that edge as the first of the reset depends on the
order in which the simulator runs the two. The flops of the netlist miss
it, and those of the RTL do not. A copy of the testbench
that drives ``rst_n`` with non-blocking assignments passes on the same
netlist, and so does the RTL test ``dma_basic`` with the same seed. The
netlist is proved equal to the RTL (section Equivalence), so the fault
lies in the testbench. It is not fixed in this round.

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
is simulated as it is laid out. It takes the top's netlist with
``lm_array`` and the nine units as blocks, of ``make synth
SYNTH_TOP=lm_top SYNTH_BLOCKS="<the ten blocks>"`` or of plain ``make
pnr``, the netlist of ``lm_array`` with its four groups as blocks, and
each block's own netlist, of ``make synth SYNTH_TOP=<unit>`` or, with
``GATE_BLOCK_NETLISTS=routed``, of its layout. A check before the replay
fails if a module is defined twice or a block port is left open or
connected at another width. On the RTL of ``6470d36`` both replays
pass, with the synthesized netlists of the top and every block and
with the routed ones:

================================= ============= ============= ======== ===========
Netlists                          gate_top_ul   gate_top_dl   Run time Peak memory
================================= ============= ============= ======== ===========
Top and blocks synthesized        pass, 2,275   pass, 2,165   6.5 min  8.3 GB
                                  cycles        cycles
Top and blocks routed             pass          pass          1.9 min  10.2 GB
================================= ============= ============= ======== ===========

The first row is ``make gatesim-top``, whose run time includes the
build of the C++ harness (about 4.5 minutes) that writes the port
traces. The replays took about one minute each. The second row is ``make
gatesim-top GATE_BLOCK_NETLISTS=routed GATE_TOP_NETLIST=<the top's
6_final.v> GATE_TOP_BLOCKS="<the ten blocks>"``, which simulates the
routed netlist of the second top layout with the routed netlists of the
ten blocks and of the four groups inside the array, so every routed
netlist of this round runs at gate level inside the top. The peak is
the largest resident size of one process.

On the RTL of ``a6f7dc1``, with the reset chains and tails in the top,
the registered H read data in ``lm_wbuild`` and the netlists of
``cea0f98`` for every block, ``make gatesim-top`` passes both replays
again (2.8 minutes, 8.3 GB). The chain flops have no reset term and start
at X like every other flop, and the reset of the replay clears them. The
replay on the routed netlists was not run on this RTL.

On their own, ``lm_array_group``, ``lm_chol``, ``lm_wbuild``,
``lm_ingress``, ``lm_wstore``, ``lm_regs_jobq``, ``lm_sfu`` and
``lm_fp32_fma`` were not run at gate level. The testbenches of
``lm_chol``, ``lm_ingress`` and ``lm_wstore`` read internal signals,
``lm_regs_jobq`` and ``lm_sfu`` set parameters of the unit, and the FMA
testbench prints a fixed pass line.

Other findings
--------------

No unit or the top has latches, combinational loops, undriven nets or nets
with several drivers. The same reading that ``make elab`` does passed on
every unit and on ``lm_top``, and the netlists contain no latch cells.

On the RTL before ``c44adb9``, ``lm_array_row`` drew a warning that the
6-bit index ``shift_less_r`` could pass the end of ``shift_in_re`` and
``shift_in_im`` (``[40:0]``). After a reset the index stays below 40, but
a netlist that powers up can hold 41 to 63, which is why ``c44adb9``
reads sign-extended copies of 64 bits (section Equivalence).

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

* A layout of ``lm_top`` that meets timing and routes without
  violations (section Whole top).
* Synthesis of ``lm_array`` alone as one flat netlist on the current RTL.
* The top-level gate-level runs with more than one small job per
  direction.
* A list of every endpoint of ``lm_array`` and ``lm_top`` by slack. Only
  their worst paths and the counts of failing endpoints were read.
* Synthesis at a higher effort or for speed.
* Sign-off checks of the layouts beyond the router's own (DRC by another
  deck, LVS, IR drop), and the GDS of the top with its blocks merged in.
* Layouts, checks and gate-level runs of ``lm_array_row``, ``lm_sfu``
  and ``lm_fp32_fma`` on their own. Their rows are earlier ones.

Each row of synthesis, equivalence, layout and gate-level simulation
names the commit it was taken on. Rerun the target to refresh a row.
