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

Measured by ``make synth`` with ``LANES`` = 96 and ``BUILD_R`` = 0. Build R
has not been run because ``rtl/cor`` is not in the tree yet.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Instances
     - 675,506
     -
   * - Flops
     - 140,461
     -
   * - Macros (``fakeram7_256x256``)
     - 27
     -
   * - Worst setup slack
     - 98.2 ps
     - 202.2 ps
   * - Worst hold slack
     - -36.7 ps
     - -48.6 ps

No setup endpoint fails at either corner. 20,502 endpoints fail hold, all on
short paths that wait for hold buffers in layout. No memory over 4,096 bits
is left in flops (the largest is 3,072 bits, in the decoder gearbox).

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Flops
     - Macros
     - Worst setup slack at WC
     - Logic depth
   * - ``u_seq``
     - 40,496
     - 7,452
     - 0
     - 468.8 ps
     - 23
   * - ``u_wf``
     - 30,068
     - 5,735
     - 4
     - 409.3 ps
     - 14
   * - ``u_dec``
     - 115,026
     - 9,896
     - 0
     - 521.8 ps
     - 24
   * - ``u_act``
     - 104,866
     - 11,737
     - 10
     - 348.2 ps
     - 26
   * - ``u_tbl``
     - 4,830
     - 1,032
     - 0
     - 669.5 ps
     - 7
   * - ``u_lut``
     - 277,165
     - 82,628
     - 7
     - 605.8 ps
     - 9
   * - ``u_dq``
     - 101,781
     - 21,979
     - 6
     - 472.4 ps
     - 24

A unit's figures count the cells placed under its instance and the paths
that end in it. The top level adds 1,272 cells of its own and the two flops of
the reset synchronizer.

Worst paths
-----------

- ``s_axil_rready`` to ``s_axil_arready`` (98.2 ps, 5 cells) and
  ``s_axil_awvalid`` to ``s_axil_wready`` (141.5 ps) are combinational paths
  through ``prs_reg``. With 40 % of the period on each side they have 20 % of
  the cycle, so they will be the first to fail once wires are added. A
  registered ready removes them.
- ``u_act.u_fetch`` tag FIFO read pointer to ``prs_act_addr_s1`` in
  ``u_act.u_absmax`` (348.2 ps, 26 cells) is the worst register path.
- ``prs_act_inv_s6`` to ``prs_act_part_high_s7`` and ``prs_act_part_low_s7``
  in ``u_act.u_quant`` (from 364.2 ps, 25 to 28 cells) fill the rest of the
  twenty worst paths.
- The worst hold paths are flops that drive macro pins directly
  (``prs_act_q_s10`` into the ``u_act.u_qbuf`` RAM, -48.6 ps at BC).

Before placement the array itself is not critical. Every path that ends in
``u_lut``, the table lookups included, keeps at least 605.8 ps at WC.
