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

Measured by ``make synth`` at the three configurations below. Build R was
measured on the current tree. The two build D figures come from an earlier
tree, before the registered AXI4-Lite readies, the 32-slot weight fetch and
build R went in, and have not been measured again since.

.. list-table::
   :header-rows: 1

   * - Figure
     - LANES = 96, build D
     - LANES = 96, build R
     - LANES = 24, build D
   * - Instances
     - 675,506
     - 831,209
     - 483,796
   * - Flops
     - 140,461
     - 165,980
     - 81,630
   * - Macros (``fakeram7_256x256``)
     - 27
     - 32
     - 27
   * - Worst setup slack, WC
     - 98.2 ps
     - 317.9 ps
     - 109.2 ps
   * - Worst setup slack, BC
     - 202.2 ps
     - 665.5 ps
     - 206.4 ps
   * - Tree
     - earlier
     - current
     - earlier

No setup endpoint fails in any of them. Every hold failure is on a short path
that waits for hold buffers in layout. No memory over 4,096 bits is left in
flops.

Cells per unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - 96, D: instances, flops, macros
     - 96, R: instances, flops, macros
     - 24, D: instances, flops, macros
   * - ``u_seq``
     - 40,496, 7,452, 0
     - 44,905, 8,291, 0
     - 40,463, 7,452, 0
   * - ``u_wf``
     - 30,068, 5,735, 4
     - 41,627, 7,697, 4
     - 30,046, 5,735, 4
   * - ``u_dec``
     - 115,026, 9,896, 0
     - 123,962, 12,039, 0
     - 114,979, 9,897, 0
   * - ``u_act``
     - 104,866, 11,737, 10
     - 104,358, 11,737, 10
     - 103,790, 11,737, 10
   * - ``u_tbl``
     - 4,830, 1,032, 0
     - 5,503, 1,285, 0
     - 4,775, 1,002, 0
   * - ``u_lut``
     - 277,165, 82,628, 7
     - 288,875, 84,528, 8
     - 86,578, 23,826, 7
   * - ``g_cor.u_cor``
     - none
     - about 96,600, 9,821, 4
     - none
   * - ``u_dq``
     - 101,781, 21,979, 6
     - 124,093, 30,580, 6
     - 101,891, 21,979, 6

The correction unit sits in a generate block, so the per-unit report counts
its cells with the top level. The figure above is the top level's count in
build R less its count in build D.

At 24 lanes the largest modules are the lane tables of the array (59,303
cells), the quantizer (58,717), the decoder gearbox (52,257), the tiler of
the sequencer (18,184) and the weight fetch reorder control (12,682). Most
of the rest are FIFOs of whole 512-bit beats built from flops. Only the array
narrows with ``LANES`` today, so the 24-lane engine is far above the size a
layout machine routes.

Worst paths
-----------

These are the paths of the earlier build D run at 96 lanes. In build R the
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
