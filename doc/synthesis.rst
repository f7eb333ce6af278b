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
     - Before the units narrowed
   * - ``u_seq``
     - 22,991, 4,445, 0
     - 40,463, 7,452, 0
   * - ``u_wf``
     - 24,085, 6,666, 4
     - 30,046, 5,735, 4
   * - ``u_dec``
     - 22,450, 2,989, 0
     - 114,979, 9,897, 0
   * - ``u_act``
     - 52,260, 7,403, 10
     - 103,790, 11,737, 10
   * - ``u_tbl``
     - 5,143, 1,002, 0
     - 4,775, 1,002, 0
   * - ``u_lut``
     - 57,706, 23,824, 7
     - 86,578, 23,826, 7
   * - ``u_dq``
     - 45,556, 8,907, 6
     - 101,891, 21,979, 6
   * - top level
     - 3,344, 2, 0
     - 1,274, 2, 0
   * - Total
     - 233,535, 55,238, 27
     - 483,796, 81,630, 27

Every unit of the 24-lane engine is now under the 60,000 cells a layout
machine routes, the largest being the array at 57,706. The whole engine is
233,535 cells, about four times that, so it cannot be routed whole. The
largest modules at 24 lanes are the array's lane tables (29,984 cells), the
reorder buffer (15,867), the quantizer (14,510), the absmax pass (12,330),
the scratchpad (10,865), the array's accumulate stage (10,850), the decoder
gearbox (10,529) and dequantize's 16-entry bundle queue (9,473).

Unit runs (``make synth UNIT=<unit>``) time one unit with its ports treated
as chip ports, each input arriving 40 % of the period late, so a path that
starts at a unit input is pessimistic against the whole engine. They gave,
on the current tree:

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
     - 24,174, +345.6 ps
     - same as 24 lanes
     - same as build D
   * - ``prs_dec``
     - 22,480, +74.3 ps
     - not run
     - 82,004, -239.6 ps
   * - ``prs_act``
     - 55,151, +170.1 ps
     - 96,815, -42.7 ps
     - same as build D
   * - ``prs_lut``
     - 57,934, +613.6 ps
     - 162,970, +511.3 ps
     - 173,483, +188.8 ps
   * - ``prs_dq``
     - 45,228, +322.4 ps
     - 76,913, +360.8 ps
     - 96,012, +368.3 ps

The decoder's unit run at 96 lanes fails from ``prs_lut_lr_ready`` through
the queue room into its counters (28 levels), and the activation unit's from
the scratchpad read address into the reservation count of its fetch, a path
that also failed before the change. Both start at a unit input. The whole
engine has not been synthesized at 96 lanes since the units narrowed.

Worst paths
-----------

In the current 24-lane run the twenty worst setup paths start at the
decoder gearbox's tile shape pointer (``shape_rd``) and end in the decoder's
tile counters, its queue count and its status location (from 56.0 ps, 32 to
35 cells). The next unit's worst path is in dequantize (306.8 ps). The worst
hold paths are again flops that drive macro pins directly, now the absmax
pass's beat register into the 24-lane beat buffer (-52.0 ps at BC).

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
