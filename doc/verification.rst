Verification
============

We verify the block at two levels. The top-level suite (``dv/tb``) drives
``prs_top`` through its ports with cocotb on Verilator: an AXI4-Lite master on
the registers, an AXI4 RAM on the data port and, on the weight port, a shim
that adds read latency, withheld RVALID cycles and reordering across IDs. Every
job is checked against the transaction model (``dv/model/prs_model``), which
is written from the interface specification, and every output is also checked
to lie within one BF16 ulp of an independent float64 reference. The checks
cover the whole memory image, the completion records, every register and the
interrupt line. Runs start from random initial state with the bound checkers
of ``dv/checkers`` enabled, on fixed seeds.

Unit testbenches (``dv/unit``) exist for the weight fetch, the decoder, the
activation unit, the array and dequantize. The sequencer and the table builder
are tested at the top level only.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Main path
     - ``test_gemv_two_bit_2048``, ``test_k_range``, ``test_n_range``,
       ``test_five_trit``, ``test_three_of_four``, ``test_scale_per_tensor``,
       ``test_scale_per_group``, ``test_batch``, ``test_zero_middle_token``,
       and at both ends of the ranges ``test_long_range_ends``
       (``PRS_LONG=1``)
   * - Job flow
     - ``test_mixed_packings_queued``, ``test_ring_wrap``,
       ``test_fence_chain``, ``test_backpressure``
   * - Activations
     - ``test_activation_corners``, ``test_activation_directed``, and the
       activation unit's ``test_tie_case`` and ``test_absmax_range``
   * - Registers
     - ``test_registers``, ``test_registers_same_cycle``,
       ``test_irq_clear_meets_set``, ``test_resume_not_halted``,
       ``test_doorbell_during_descriptor_read``, ``test_error_ring_access``
   * - Errors
     - ``test_error_illegal_code``, ``test_error_descriptor_field``,
       ``test_error_weight_slverr``, ``test_error_stream_length``,
       ``test_error_activation``, ``test_error_output_write``,
       ``test_error_abort_frees_scratchpad``,
       ``test_error_write_then_next_job``, ``test_error_last_tile_held``,
       ``test_error_write_holds_next_block``, ``test_error_first_in_order``
   * - Reset
     - ``test_reset_mid_job``, ``test_reset_mid_output_writes``,
       ``test_reset_first_cycle_access``
   * - Targets
     - ``test_target_port_busy``, ``test_port_engine_idle``,
       ``test_target_array_use``, ``test_target_batch8``,
       ``test_target_packing_change``
   * - 24 lanes
     - ``make test-top-l24``: the main path tests above at ``LANES`` = 24
   * - Invariants
     - the decoder's ``invariant_codes`` (all 243 legal and 13 illegal
       bytes, all 32 three-of-four codes, all two-bit codes),
       ``make formal`` (no weight beat lost, duplicated or reordered, bounded),
       ``make model`` (reorder and tile buffer protocols)

Planned, not yet written, because build R is not built: the build R per-group
cancellation case of the design review (residuals +448 at index 0, +2^-9 at
index 1 and -448 at index 128 of a K = 256 row with unit scales, expected
output about 0.002), the accumulator worst case at K = 32,768, and the
residual index in the padded tail.

Coverage
--------

``make coverage`` builds the top-level suite (``dv/tb``, build D, ``LANES`` =
96) and every unit testbench under ``dv/unit`` with Verilator line, branch and
user coverage, runs them in their own build folders (``dv/tb/sim_build_cov``
and ``build/coverage``), and merges the data with ``verilator_coverage``. Only
files under ``rtl/`` count. A line or branch counts as covered when it was hit
at least once in any test, with all instances of a module merged. Continuous
assignments carry no Verilator line point, so ``prs_top.v``, ``prs_act.v`` and
``prs_lut.v`` have no figure of their own.

The target fails when lines or branches are below 90%, when a data file or a
test result is missing, when a line of the database cannot be parsed, when a
test fails outside the known-issues list, or when a cover property of the
checkers is not hit. Exclusions are kept in ``dv/coverage_waivers.txt``, one
per line with its reason, and a waiver that matches no point also fails. The
file is empty so far.

We have not completed a run yet. The first run was stopped after 25 of the 40
top-level tests, because an RTL edit made the next test rebuild the model. The
figures below come from those 25 tests alone, without the unit testbenches, so
they are a lower bound and not a sign-off result. The script now fails a run in
which the model is rebuilt.

.. list-table:: ``make coverage``, 25 of 40 top-level tests, no unit testbench
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rtl/act``
     - 595/657 (90.6%)
     - 142/142 (100%)
   * - ``rtl/common``
     - 31/37 (83.8%)
     - 16/16 (100%)
   * - ``rtl/dec``
     - 585/601 (97.3%)
     - 155/168 (92.3%)
   * - ``rtl/dq``
     - 546/548 (99.6%)
     - 193/194 (99.5%)
   * - ``rtl/lut``
     - 301/323 (93.2%)
     - 102/106 (96.2%)
   * - ``rtl/seq``
     - 594/637 (93.2%)
     - 187/194 (96.4%)
   * - ``rtl/tbl``
     - 243/245 (99.2%)
     - 26/26 (100%)
   * - ``rtl/wf``
     - 162/162 (100%)
     - 48/48 (100%)
   * - Total
     - 3057/3210 (95.2%)
     - 869/894 (97.2%)

The largest uncovered areas in that data, and the tests that would reach them:

- ``prs_act_inv_rom.v``: most entries of the reciprocal table are never read.
  A test that sweeps the absmax over every exponent and mantissa range would
  read them.
- ``prs_seq_check.v`` (lines 136 to 177): the priority chain of descriptor
  checks after the first failing field. A test with two or more bad fields in
  one descriptor, for each pair in the chain, would reach it.
- ``prs_dec_meta.v``, ``prs_dec.v``: residual and offset paths used only in
  build R. The ``dec`` testbench builds R and was not part of this data.
- ``prs_lut_ctrl.v`` (lines 209 to 211 and 267 to 268) and ``prs_seq_done.v``
  (lines 188 to 192): not reached by these tests. We have not yet read which
  case each branch handles.
- Functions evaluated only at elaboration (``clog2`` in ``prs_fifo.v``,
  ``operands_at`` in ``prs_lut_tree.v``, ``holds_entry`` in
  ``prs_dec_meta.v``) count as uncovered lines because Verilator folds them to
  constants. They are candidates for the waiver file, which the project lead
  decides.

The checkers declare six cover properties. Every one was hit in the 25 tests:

.. list-table::
   :header-rows: 1

   * - Cover property
     - Checker
     - Hits
   * - ``c_error_response``
     - ``prs_dq_chk``
     - 42
   * - ``c_pair_stall``
     - ``prs_dq_chk``
     - 12
   * - ``c_packed_table``
     - ``prs_tbl_chk``
     - 68
   * - ``c_unpacked_table``
     - ``prs_tbl_chk``
     - 315
   * - ``c_both_banks_held``
     - ``prs_tbl_chk``
     - 34149
   * - ``c_free``
     - ``prs_tbl_chk``
     - 96

No test plan with its own list of cover points exists yet, so these six are
the only cover points measured.
