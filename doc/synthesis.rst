Synthesis and timing
====================

The whole engine is synthesized at full size (``LANES`` = 96) with the stock
OpenROAD flow on ASAP7 and timed with OpenSTA before placement, at the slow
(WC) and fast (BC) corners. Layout runs at a reduced size under ``make pnr``,
so this is where the full array is measured.

Running
-------

.. code-block:: sh

   make synth                      # prs_top, LANES=96, BUILD_R=0
   make synth BUILD_R=1            # build R
   make synth UNIT=tbl             # one unit top (prs_tbl) alone

``syn/synth.sh`` calls the flow's ``synth`` target with ``syn/config.mk`` and
then times the netlist with ``syn/sta.tcl`` against ``syn/constraint.sdc``.
A unit run reads ``rtl/common`` and the unit's own file list and applies the
same SDC to the unit's ports, which are then all treated as chip ports. The
flow reruns synthesis when a source, library or the SDC changes, and the
script clears the old synthesis when ``syn/config.mk`` or a file list is
newer than the netlist.

Everything is written under ``build/synth_l<LANES>_r<BUILD_R>`` (or
``build/synth_<unit>_l<LANES>_r<BUILD_R>``):

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``flow.log``
     - synthesis log
   * - ``memories.rpt``
     - every inferred memory that did not map to a macro, by module path
   * - ``synth_stat.rpt``
     - cells and area per kept module
   * - ``timing.rpt``
     - the summary printed at the end of the run
   * - ``setup_wc.rpt``, ``setup_bc.rpt``, ``hold_bc.rpt``, ``hold_wc.rpt``
     - ten worst paths of each check, in full
   * - ``results/asap7/<design>/base/1_2_yosys.v``
     - the netlist

The run fails when a step fails, when a memory over 4,096 bits is not a
macro, when a line of the summary is missing, when ``check_setup`` finds an
unclocked or unconstrained point, or when setup slack is negative at either
corner.

Setup
-----

- The slang frontend reads the RTL with ``PRS_ASAP7`` defined, so
  ``prs_ram_sp`` places ``fakeram7_256x256`` macros for every RAM. A RAM
  must be a multiple of 256 bits wide and at most 256 words deep. Any other
  shape stops elaboration at the undefined module ``prs_ram_sp_macro_unfit``
  rather than being built from flops. A memory inferred outside
  ``prs_ram_sp`` is built from flops, and the flow refuses one over 4,096
  bits.
- ``SYNTH_ARGS = -noabc`` only skips the generic ABC pass inside Yosys
  ``synth``. Cells are still mapped by the flow's own ABC script against the
  WC libraries at the 1,739 ps period. ``ADDER_MAP_FILE`` is empty, so adders
  are mapped by ABC as well.
- Synthesis is hierarchical. Modules above the platform's keep size (1,000
  NAND2 equivalents) stay separate, which gives the cell count per unit in ``timing.rpt``.
- The clock is 1,739 ps (575 MHz) with 50 ps setup and 10 ps hold
  uncertainty. Every input and output has a maximum delay of 40 % of the
  period, a minimum input delay of 2 % and a minimum output delay of -2 %
  (35 ps). ``rst_n`` is a false path at the top because it only drives the
  asynchronous pins of the reset synchronizer.

Before placement the clocks are ideal and there are no wire parasitics. The
reset nets are unbuffered, so recovery and removal checks are turned off and
only data pins are timed. A flop that drives another flop or a macro pin with
no logic in between fails hold by up to the clock uncertainty, because hold
buffers are only added after clock tree synthesis. Hold is therefore printed
but not judged by ``make synth``, and ``make pnr`` signs it off.

Results
-------

The whole engine, measured by ``make synth``:

.. list-table::
   :header-rows: 1

   * - Configuration
     - Tree
     - Instances
     - Flops
     - Macros
     - Setup slack WC, BC
   * - LANES = 24, build D
     - shipped RTL
     - 200,539
     - 53,144
     - 29
     - +271.1 ps, +684.6 ps
   * - LANES = 96, build D
     - shipped RTL
     - 426,302
     - 126,580
     - 29
     - +115.4 ps, +686.4 ps
   * - LANES = 96, build R
     - shipped RTL
     - 490,658
     - 141,631
     - 34
     - +279.5 ps, +682.0 ps
   * - LANES = 24, build R
     - shipped RTL
     - 261,961
     - 66,983
     - 34
     - +213.9 ps, +684.6 ps
   * - LANES = 96, build D
     - before the changes of design review rows CR-36 to CR-38
     - 443,420
     - 131,225
     - 29
     - +48.5 ps, +694.5 ps
   * - LANES = 24, build D
     - before the changes of design review rows CR-36 to CR-38
     - 205,288
     - 54,790
     - 29
     - +249.2 ps, +705.6 ps
   * - LANES = 24, build R
     - before the changes of design review rows CR-36 to CR-38
     - 273,016
     - 70,565
     - 34
     - +174.2 ps, +682.0 ps
   * - LANES = 96, build R
     - before the changes of design review rows CR-36 to CR-38
     - 525,380
     - 154,793
     - 34
     - +251.1 ps, +675.7 ps
   * - LANES = 24, build D
     - before the registered room test
     - 211,710
     - 55,978
     - 29
     - +58.9 ps, +676.2 ps
   * - LANES = 24, build R
     - with ``prs_ram_sp_keep``, before the RTL changes after it
     - 276,821
     - 71,586
     - 34
     - +127.0 ps, +674.8 ps
   * - LANES = 96, build R
     - with ``prs_ram_sp_keep``, before the RTL changes after it
     - 531,877
     - 156,062
     - 34
     - +68.1 ps, +690.6 ps
   * - LANES = 24, build R
     - before the registered room test and the 35-bit sums
     - 284,356
     - 72,160
     - 34
     - -39.0 ps (fails), +674.8 ps
   * - LANES = 96, build D
     - before the decoder's gated registers
     - 453,733
     - 132,711
     - 29
     - +134.7 ps, +687.3 ps
   * - LANES = 24, build D
     - before the full tables
     - 179,467
     - 37,919
     - 29
     - +156.3 ps, +686.1 ps
   * - LANES = 24, build D
     - after the first narrowing pass
     - 233,535
     - 55,238
     - 27
     - +56.0 ps, +705.0 ps
   * - LANES = 24, build D
     - before the units narrowed with LANES
     - 483,796
     - 81,630
     - 27
     - +109.2 ps, +206.4 ps
   * - LANES = 96, build R
     - before the full tables
     - 469,016
     - 83,658
     - 34
     - +140.3 ps, +695.5 ps
   * - LANES = 96, build R
     - before the units narrowed with LANES
     - 831,209
     - 165,980
     - 32
     - +317.9 ps, +665.5 ps
   * - LANES = 96, build D
     - before build R
     - 675,506
     - 140,461
     - 27
     - +98.2 ps, +202.2 ps

On the shipped RTL the 96-lane build D run passes with +48.5 ps at WC, on
the same activation path (30 cells). Its units are the array 151,283
cells, dequantize 85,923, the activation unit 84,862, the decoder 78,422
(worst path +280.6 ps), the sequencer 22,538, the weight fetch 14,705 and
the table builder 5,094. The next worst unit path keeps +304.1 ps, in
dequantize.

On the shipped RTL the 96-lane build R run passes with +251.1 ps at WC,
worst from the decoder input buffer's read select into the gearbox queue (30
cells). Its units are the array 152,770 cells, dequantize 106,056, the
activation unit 85,240, the decoder 82,571, the sequencer 24,374, the weight
fetch 14,710 and the table builder 5,604, with the correction unit in the top
level's 54,053. Hold at BC misses by up to 8.6 ps on 1,273 endpoints before
placement (not judged before layout), the worst of them on quantizer flops
that drive the quantize buffer's macro data pins directly.

On the shipped RTL the 24-lane build D run passes with +249.2 ps at WC,
worst from the activation fetch's head flag into the absmax address (25
cells). Its units are the array 50,562 cells, the activation unit 45,687,
dequantize 40,782, the sequencer 22,585, the decoder 22,669, the weight
fetch 14,687 and the table builder 4,855, with 3,459 in the top level.

On the shipped RTL the 24-lane build R run passes with +174.2 ps at WC,
worst from the activation fetch's head flag into the absmax address (29
cells). Its units are the array 54,575 cells, the activation unit 46,499,
dequantize 46,586, the sequencer 24,392, the decoder 23,294 (worst path
+300.4 ps), the weight fetch 14,744 and the table builder 5,635, with the
correction unit in the top level's 57,289 (worst path +461.1 ps). Hold at BC
misses by up to 12.3 ps on 2,297 endpoints before placement (not judged
before layout), the worst of them on flops that drive macro data pins
directly.

An older 24-lane build R run failed setup at WC by 39.0 ps, from the decoder
gearbox's tile shape pointer into the decoder's group counter (37 cells),
and its array was 63,320 cells. On the tree with ``prs_ram_sp_keep`` it
passed with +127.0 ps,
from the activation fetch's head flag into the absmax address (29 cells),
and its units are the array 55,176 cells, the activation unit 47,043,
dequantize 46,638, the sequencer 24,429, the decoder 23,871, the weight
fetch 16,843 and the table builder 5,581, with the correction unit in the
top level's 57,238. The decoder's worst path keeps +206.3 ps. The 96-lane
build R run of that tree passed with +68.1 ps on the same activation path, and
its units are the array 151,755 cells, dequantize 105,908, the activation
unit 86,994, the decoder 85,211 (worst path +233.3 ps), the sequencer
24,148, the weight fetch 16,921 and the table builder 5,589, with the
correction unit in the top level's 55,349. No setup endpoint fails in the
other runs. Every hold failure is on a short path
that waits for hold buffers in layout. No memory over 4,096 bits is left in
flops.

Cells per unit at 24 lanes, build D (instances, flops, macros):

.. list-table::
   :header-rows: 1

   * - Unit
     - Before the registered room test
     - Before the full tables
     - After the first pass
     - Before the units narrowed
   * - ``u_seq``
     - 23,091, 4,445, 0
     - 22,792, 4,445, 0
     - 22,991, 4,445, 0
     - 40,463, 7,452, 0
   * - ``u_wf``
     - 16,884, 6,674, 4
     - 16,888, 6,674, 4
     - 24,085, 6,666, 4
     - 30,046, 5,735, 4
   * - ``u_dec``
     - 22,766, 3,187, 0
     - 22,580, 3,187, 0
     - 22,450, 2,989, 0
     - 114,979, 9,897, 0
   * - ``u_act``
     - 47,267, 6,931, 10
     - 44,905, 6,417, 10
     - 52,260, 7,403, 10
     - 103,790, 11,737, 10
   * - ``u_tbl``
     - 5,143, 1,002, 0
     - 5,143, 1,002, 0
     - 5,143, 1,002, 0
     - 4,775, 1,002, 0
   * - ``u_lut``
     - 52,929, 23,827, 7
     - 29,440, 8,488, 7
     - 57,706, 23,824, 7
     - 86,578, 23,826, 7
   * - ``u_dq``
     - 40,167, 9,910, 8
     - 34,178, 7,704, 8
     - 45,556, 8,907, 6
     - 101,891, 21,979, 6
   * - top level
     - 3,461, 2, 0
     - 3,541, 2, 0
     - 3,344, 2, 0
     - 1,274, 2, 0
   * - Total
     - 211,710, 55,978, 29
     - 179,467, 37,919, 29
     - 233,535, 55,238, 27
     - 483,796, 81,630, 27

On the tree before the registered room test every unit of the 24-lane
engine was under the 60,000 cells a layout machine routes, the largest being
the array at 52,929 with its full lookup tables (30,298 of them in the
tables). The whole engine was 211,710 cells, so it is laid out unit by unit. The earlier columns are kept to show
where the cells went.

Unit runs (``make synth UNIT=<unit>``) time one unit with its ports treated
as chip ports, each input arriving 40 % of the period late, so a path that
starts at a unit input is pessimistic against the whole engine. They gave
(instances, WC setup slack) on trees up to the one with
``prs_ram_sp_keep``, before the RTL changes after it. The sequencer's rows
and the 96-lane build D rows of the activation unit and the decoder are from
before the full lookup tables. The decoder's rows were measured before its
hand-written gated registers became ``prs_gated_reg`` instances:

.. list-table::
   :header-rows: 1

   * - Unit
     - LANES = 24, build D
     - LANES = 96, build D
     - LANES = 96, build R
   * - ``prs_seq``
     - 23,300, +382.9 ps
     - 23,295, +382.9 ps
     - 24,899, +378.3 ps
   * - ``prs_wf``
     - 16,931, +370.9 ps
     - same as 24 lanes
     - same as build D
   * - ``prs_dec``
     - 23,093, +160.2 ps
     - 79,161, +88.5 ps
     - 85,328, +47.1 ps
   * - ``prs_act``
     - 49,475, +148.3 ps
     - 86,503, +230.2 ps
     - same as build D
   * - ``prs_lut``
     - 50,985, +499.7 ps (55,149, +461.1 ps in build R)
     - 154,688, +568.9 ps
     - 155,614, +362.4 ps
   * - ``prs_dq``
     - 40,457, +307.7 ps
     - not run
     - 104,530, +309.6 ps
   * - ``prs_cor``
     - 53,632, +258.1 ps (build R)
     - not built in build D
     - 54,418, +315.3 ps

The array's runs are of its full lookup tables, each lane holding its 40
entries in a spare and a read copy. The tables are 30,298 of the array's
cells at 24 lanes and 120,675 at 96 lanes, and the worst path that ends in
them keeps +706.0 ps at 96 lanes. The whole-engine figures above and the
array's share of them were measured when each lane kept only the eight pair
entries, and the array's unit run then gave 29,835 cells at 24 lanes.

The activation unit grew by the copies of its 24-lane beat buffer's RAM
words, and dequantize by the 256-deep bundle queue's credit logic, the
two-entry scale FIFO, the four-tile scale store and, at 96 lanes, the
side-by-side rows of a packed per-group bundle (about 6,700 flops). The
correction unit's slice store moved to gated registers with one-hot reads,
which took it from 83,546 cells to 54,418 at both widths, before
``prs_ram_sp_keep``. The 24-lane figure in the table (53,632) is from the
tree with ``prs_ram_sp_keep``.

At 24 lanes in build R the decoder gives 23,495 cells at +154.1 ps, from its
sub-beat end flag through the gearbox's room test into its scale counter
(37 cells). Before the gearbox registered the groups of its head sub-row the
same run gave 23,515 cells at +46.4 ps, from the gearbox's tile row state
into the same counter. The decoder's 24-lane build D and 96-lane build R runs
end their worst paths in the error location register, from the unit input
``prs_seq_job_info``, and their worst paths between flops keep +283.9 ps and
+145.0 ps. The 96-lane build D decoder figure predates the registered room
test. At 24 lanes dequantize gives 39,847 cells at +307.7 ps in build R.

The array's build R cells went into the correction entry queue, a flop FIFO
of eight 120-bit entries (5,371 cells), and the accumulate stage with its
40-bit words and sixteen row adders. The array now keeps its build R sums in
35 bits (26 integer, 9 fraction), which hold the written row bound, and
extends them to 40 bits only at ``prs_lut_sp_value``. The queue is a
``prs_gated_fifo`` of 105-bit entries (1,580 cells) and the accumulate stage
adds with three adders. At 24 lanes in build R the array went from 63,366
to 55,149 cells in its own run, with the tables unchanged at 29,951. The
worst build R path of the array, from ``prs_seq_flush`` into the queue's
claim count, keeps +461.1 ps at 24 lanes and +362.4 ps at 96 lanes.

The 24-lane figures of the activation unit, dequantize and the correction
unit were measured with ``prs_ram_sp_keep`` in their readers, and their
96-lane figures before it. In that 24-lane run the correction unit's worst
path ran from its offset store's read select to ``prs_cor_of_ready``, before
the offset store became a ``prs_entry_store``. Before that tree the decoder's 96-lane build R run
failed by 239.6 ps from ``prs_lut_lr_ready`` through the queue room into its
counters, and the activation unit's 96-lane run by 42.7 ps from the
scratchpad read address into its fetch's reservation count. The array's
ready now only loads the decoder's output registers and a one-sub-row skid,
and the fetch counts a buffer read one cycle late. In the whole engine at
96 lanes, build R, the worst setup path also starts at the decoder gearbox's
tile shape pointer and ends in its scale counter (+140.3 ps, 33 cells). The
activation unit's worst path keeps +181.8 ps and the correction unit's
+493.2 ps. The correction unit is counted in the top level's 96,750 cells of
that run.

Worst paths
-----------

In the build D runs on the trees before the registered room test, the worst
setup paths started at the decoder gearbox's tile shape pointer
(``shape_rd``) and ended in the decoder's scale and group counters (from
58.9 ps and 33 to 34 cells at 24 lanes, 134.7 ps at 96 lanes). In the
96-lane run the next units' worst paths were in the activation unit
(264.8 ps, fetch to absmax address) and dequantize (304.1 ps). The worst hold paths are flops that drive macro pins
directly (-52.3 ps at BC), which layout fixes with hold buffers.

The rest of this section gives the paths of the earlier build D run at 96
lanes. In build R the
worst setup path is ``m_axi_w_arready`` into the weight fetch's slot table
(317.9 ps, 16 cells), and the correction unit's worst path keeps 484.1 ps.

- ``u_act.u_fetch`` tag FIFO read pointer to ``prs_act_addr_s1`` in
  ``u_act.u_absmax`` (348.2 ps, 26 cells) is the worst register path.
- ``prs_act_inv_s6`` to ``prs_act_part_high_s7`` and ``prs_act_part_low_s7``
  in ``u_act.u_quant`` (from 364.2 ps, 25 to 28 cells) fill the rest of the
  twenty worst paths.
- The worst hold paths are flops that drive macro pins directly
  (``prs_act_q_s10`` into the ``u_act.u_qbuf`` RAM, -48.6 ps at BC).

Before placement the array itself is not critical. Every path that ends in
``u_lut``, the table lookups included, keeps at least 605.8 ps at WC.

Layout
------

``make pnr`` lays out one unit at a time at 24 lanes with the stock flow
(``syn/pnr.sh``), from the same ``syn/config.mk`` and SDC as synthesis, and
then times the routed netlist with its extracted parasitics at both corners
with ``syn/sta.tcl``, recovery and removal included. It fails on a flow
error, a missing report or section, a router DRC violation, or negative
setup or hold slack at either corner. Port delays are taken from the clock
pin of a flop on the unit's ungated clock tree, because a neighbouring unit
launches and captures on the same tree. Timed from the clock port instead,
every input of the table builder arrived about one insertion delay early and
hold repair ran out of buffers.

.. list-table:: ``make pnr UNIT=tbl``, LANES = 24, build D
   :header-rows: 1

   * - Run
     - Instances, area
     - Setup WC, BC
     - Hold WC, BC
     - Router DRC
   * - shipped RTL, hold uncertainty 10 ps, hold margin 20 ps
     - 5,637, 863 um2
     - +301.7 ps, +685.6 ps
     - +22.4 ps, +16.5 ps
     - 0
   * - hold uncertainty 10 ps, hold margin 20 ps, tree with
       ``prs_ram_sp_keep``
     - 5,989, 885 um2
     - +395.8 ps, +718.1 ps
     - +39.1 ps, +13.3 ps
     - 0
   * - uncertainty 50 ps, hold margin 0
     - 7,167, 971 um2
     - +394.7 ps, +717.5 ps
     - +21.5 ps, -6.3 ps (70 endpoints)
     - 0
   * - uncertainty 50 ps, hold margin 20 ps
     - stopped in clock tree synthesis
     - 
     - 1,162 endpoints short after 1,212 buffers, the flow's limit
     - 

The first two runs pass. The first is of the shipped table builder, without
its bank port and with word-aligned scratchpad frees, and took 51 minutes
beside two other layout runs. In the last two runs the hold misses were output
ports fed straight from a flop, which had to hold for the 2 % minimum output
delay and a 50 ps clock uncertainty. Hold is now checked with 10 ps of
uncertainty, because the routed clock tree's skew is already in the
propagated arrival times, while setup keeps 50 ps. Clock tree synthesis then
inserted 312 hold buffers for the table builder, 1,271 for the decoder and
1,610 for the sequencer on the tree with ``prs_ram_sp_keep``, and the two
50 ps runs are of earlier trees. The sequencer, decoder and weight fetch
runs of that tree did not finish.

.. list-table:: ``make pnr``, LANES = 24, build D, shipped RTL, hold uncertainty 10 ps, hold margin 20 ps (dequantize 50 ps)
   :header-rows: 1

   * - Unit
     - Instances, area
     - Setup WC, BC
     - Hold WC, BC
     - Router DRC
     - Flow time
   * - ``prs_seq``
     - 30,261, 4,019 um2
     - +256.3 ps, +629.1 ps
     - +21.9 ps, +4.3 ps
     - 0
     - 3.0 hours
   * - ``prs_tbl``
     - 5,637, 863 um2
     - +301.7 ps, +685.6 ps
     - +22.4 ps, +16.5 ps
     - 0
     - 51 minutes
   * - ``prs_wf``
     - 20,535 (4 macros), 14,875 um2
     - +265.0 ps, +615.9 ps
     - +17.7 ps, +11.2 ps
     - 0
     - 3.5 hours
   * - ``prs_dec``
     - 26,329, 3,470 um2
     - +27.5 ps, +552.6 ps
     - +17.8 ps, +18.5 ps
     - 0
     - 46 minutes
   * - ``prs_dq``
     - 62,733 (8 macros), 30,417 um2
     - -80.6 ps (20 endpoints), +516.2 ps
     - +16.8 ps, +6.3 ps
     - 0
     - 91 minutes from clock tree synthesis

The sequencer and table builder runs shared the machine with another layout
run and the test suites. The weight fetch run predates a rewrite of the gated
FIFO's pointer rotation into the same logic. The decoder's worst setup path
runs from its input buffer's read select into the gearbox queue, the path
that is also worst in the 96-lane build R synthesis, and clock tree synthesis
inserted 1,240 hold buffers in it. Its run, with macro clock pins clustered two
within 60 um, shared the machine only with unit testbench builds.

Dequantize has a floorplan of its own in ``syn/config.mk``. Its eight
macros (33.25 by 84 um, with every pin on one long edge) stand on a 250 um
die in a column at each side and a middle stack of two back-to-back pairs
(``syn/dq_macros.tcl``), so that every pin edge faces a channel of logic
about 53 um wide. The ports lie on the top edge and on the top 70 um of the
side edges (``syn/dq_pins.tcl``). Clock tree synthesis uses the flow's
default clustering of macro clock pins, hold repair after it may insert
buffers on up to 40 % of the instances (``syn/dq_cts_repair.tcl``), and hold
is repaired to a 50 ps margin. The runs that led there, all of the shipped
RTL:

- Placed by the flow at 35 % utilization (284 um die), with three router
  threads and alone on the machine, clock tree synthesis inserted 8,077 hold
  buffers and global routing 496 more. The detailed router finished its
  initial pass with 11,925 violations after 24 minutes, grew to 24.4 GB and
  was killed early in its first repair pass. Most ports sat beneath a row of
  macros on one edge, and the global router's intermediate congestion
  reports put 201 of 216 overflow spots at that row's corner.
- Placed by the flow at 55 % utilization (227 um die), detailed placement
  left 13 cells unplaced. Again most ports were placed beneath macros.
- In the fixed floorplan, with macro clock pins clustered two within 60 um,
  hold repair after clock tree synthesis stopped at the flow's limit of
  buffers for 20 % of the instances (8,290 buffers, 4,051 endpoints, worst
  -244.5 ps). Clock tree synthesis of the same placement run in OpenROAD
  alone, timed before repair with no margin, left hold short by 141.3 ps at
  766 endpoints, with the macros' clock about 250 ps after the gated
  registers that feed them. The default clustering left 70.9 ps at 592.
- With the default clustering, repair stopped at the same limit (8,283
  buffers, 3,989 endpoints, worst -194.9 ps into the scale beat FIFO, a
  gated register group that captures ``prs_dec_sc_data``).
- With room for 40 %, clock tree synthesis inserted 10,309 hold buffers and
  global routing 1,328 more. The detailed router, with two threads, ended
  with no violation after four repair passes (9,628, 1,123, 644, 10, 0) in
  88 minutes, at a peak of 23.3 GB. Setup passed (+93.8 ps WC, +584.6 ps
  BC), and hold missed by 19.6 ps at WC and 13.1 ps at BC on 27 endpoints:
  flop-to-flop paths from the gated ``u_f0_reg`` group to ungated registers
  in the same stage, and the scale beat FIFO into the scale store macros.
  Routing had moved the gated registers' clock against the ungated ones by
  up to 40 ps, more than the 20 ps margin.
- With a 50 ps hold margin, the setting in ``syn/config.mk``, clock tree
  synthesis inserted 11,743 hold buffers and global routing 3,145 more
  (62,733 instances, 30,417 um2). The detailed router, with four threads,
  ended with no violation after 13 passes (11,826 after the first) in 60
  minutes, at a peak of 24.3 GB. Hold passed (+16.8 ps WC, +6.3 ps BC) and
  setup missed by 80.6 ps at WC on 20 endpoints, every one a path from
  ``prs_dec_sc_data`` into the scale beat FIFO through 20 to 22 hold
  buffers (BC setup +516.2 ps). Hold repair delays those inputs for the fast
  corner, where the FIFO's gated clock arrives after the port reference,
  by more than the slow corner's input budget leaves.

Neither margin passes, so the dequantize layout misses the sign-off. Both
failures come from the skew between the gated register groups and the
ungated registers, which clock tree synthesis does not balance through the
clock gates. A post-route hold repair of the 20 ps run's 27 endpoints, or a
clock tree that balances the gated groups, was not tried.

The detailed router's memory hardly depends on its thread count. In the
fixed floorplan its first pass stood at about 9 GB at 10 % and 20 GB half
way both with two threads and with four. The machine has 24 GB of memory.
A 24 GB swap file was added to it for the two routed runs. The run with the
20 ps margin did not use it, and the run with the 50 ps margin swapped out
about 1.9 GB.

Two earlier dequantize runs were of older RTL. The first stopped in clock
tree synthesis when hold repair reached the flow's buffer limit after 9,587
buffers, with 151.2 ps still missing at the data pins of the scale store's
macros, whose clock net was built with sinks clustered four to a buffer
over up to 168 um. Clustered at most two within 60 um, clock tree synthesis
of the same placement repaired hold with 7,316 buffers, and that run then
lost its detailed router to the machine's memory at about 21.4 GB beside a
CI run. The sequencer, weight fetch and table builder ran before the
clustering was set.

The sequencer's routed netlist has 30,261 instances against 23,300 cells in
its synthesis run. It holds 7,901 buffers, 1,817 of them inserted for hold
after clock tree synthesis.
