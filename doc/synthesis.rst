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
  ``prs_ram_sp`` places ``fakeram7_256x256`` macros for every RAM that is a
  multiple of 256 bits wide and at most 256 words deep. Any other memory is
  built from flops, and the flow refuses one over 4,096 bits.
- ``SYNTH_ARGS = -noabc`` only skips the generic ABC pass inside Yosys
  ``synth``. Cells are still mapped by the flow's own ABC script against the
  WC libraries at the 1,739 ps period. ``ADDER_MAP_FILE`` is empty, so adders
  are mapped by ABC as well.
- Synthesis is hierarchical. Modules above the platform's keep size (1,000
  NAND2 equivalents) stay separate, which gives the cell count per unit in ``timing.rpt``.
- The clock is 1,739 ps (575 MHz) with 50 ps uncertainty. Every input and
  output has a maximum delay of 40 % of the period, a minimum input delay of
  20 ps and a minimum output delay of -20 ps. ``rst_n`` is a false path
  because it only drives the asynchronous pins of the reset synchronizer.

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
     - current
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
     - current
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

No setup endpoint fails in any of them. Every hold failure is on a short path
that waits for hold buffers in layout. No memory over 4,096 bits is left in
flops.

Cells per unit at 24 lanes, build D (instances, flops, macros):

.. list-table::
   :header-rows: 1

   * - Unit
     - Current tree
     - After the first pass
     - Before the units narrowed
   * - ``u_seq``
     - 22,792, 4,445, 0
     - 22,991, 4,445, 0
     - 40,463, 7,452, 0
   * - ``u_wf``
     - 16,888, 6,674, 4
     - 24,085, 6,666, 4
     - 30,046, 5,735, 4
   * - ``u_dec``
     - 22,580, 3,187, 0
     - 22,450, 2,989, 0
     - 114,979, 9,897, 0
   * - ``u_act``
     - 44,905, 6,417, 10
     - 52,260, 7,403, 10
     - 103,790, 11,737, 10
   * - ``u_tbl``
     - 5,143, 1,002, 0
     - 5,143, 1,002, 0
     - 4,775, 1,002, 0
   * - ``u_lut``
     - 29,440, 8,488, 7
     - 57,706, 23,824, 7
     - 86,578, 23,826, 7
   * - ``u_dq``
     - 34,178, 7,704, 8
     - 45,556, 8,907, 6
     - 101,891, 21,979, 6
   * - top level
     - 3,541, 2, 0
     - 3,344, 2, 0
     - 1,274, 2, 0
   * - Total
     - 179,467, 37,919, 29
     - 233,535, 55,238, 27
     - 483,796, 81,630, 27

Every unit of the 24-lane engine is well under the 60,000 cells a layout
machine routes, the largest being the activation unit at 44,905. The whole
engine is 179,467 cells, about three times that, so it cannot be routed
whole. The second pass cut the array to half (each lane keeps the eight
pair entries of its table and adds two of them per lookup), moved
dequantize's bundle queue into two macros, merged the weight fetch's output
register into a three-entry queue and trimmed the activation unit's tags and
absmax stages. The largest modules are now the reorder buffer (13,703
cells), the quantizer (13,652), the scratchpad (10,828), the decoder gearbox
(10,803), the array's accumulate stage (10,426), its lane tables (9,601),
the absmax pass (8,272) and the sequencer's tiler (7,728). Much of the
remainder is wide operand storage in flops beside datapaths that run at the
array's rate, so further cuts mean time-sharing those datapaths.

Unit runs (``make synth UNIT=<unit>``) time one unit with its ports treated
as chip ports, each input arriving 40 % of the period late, so a path that
starts at a unit input is pessimistic against the whole engine. They gave,
on the current tree (instances, WC setup slack):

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
     - 16,918, +355.1 ps
     - same as 24 lanes
     - same as build D
   * - ``prs_dec``
     - 22,790, +176.5 ps
     - 79,161, +88.5 ps
     - 84,404, +47.1 ps
   * - ``prs_act``
     - 46,988, +87.5 ps
     - 86,503, +230.2 ps
     - same as build D
   * - ``prs_lut``
     - 29,835, +499.7 ps
     - 62,433, +568.9 ps
     - not run
   * - ``prs_dq``
     - 34,096, +307.7 ps
     - 64,819, +307.7 ps
     - 81,335, +307.7 ps

At 24 lanes in build R the decoder gives 23,792 cells at +7.0 ps, from the
gearbox's tile shape pointer into its group count, and dequantize 39,847
cells at +307.7 ps. Before this tree the decoder's 96-lane build R run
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

In the current 24-lane run the worst setup paths start at the decoder
gearbox's tile shape pointer (``shape_rd``) and end in the decoder's group
and scale counters (from 156.3 ps, 33 to 34 cells). The next units' worst
paths are in the activation unit (283.1 ps, tag FIFO read pointer into the
absmax address) and dequantize (306.8 ps). The worst hold paths are again
flops that drive macro pins directly, the absmax pass's beat register into
the 24-lane beat buffer (-52.3 ps at BC).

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
