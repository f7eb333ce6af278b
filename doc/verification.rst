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
