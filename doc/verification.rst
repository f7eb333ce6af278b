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
  constants. They are candidates for the waiver file and are not waived yet.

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

Planted test bugs
-----------------

The planted test bugs are deliberate one-line faults in the RTL, kept in
``dv/mutants/mutants.tsv`` as old text, new text and the test that must catch
them. ``make mutants`` runs ``dv/mutants/run.py``, which applies each row to a
copy of the tree under ``build/mutants/<id>`` and runs the row's test in that
copy. The product RTL is never changed. A row is killed when its test fails,
through a scoreboard check, a bound assertion or the testbench's cycle
watchdog. A build error or a wall-clock time-out is not a kill. The rows of
``seq`` and ``tbl`` name a top-level test, so each of them rebuilds the whole
top.

The rows of the units with their own testbench were run with ``--units wf dec
act lut dq --jobs 2``. The ``seq`` and ``tbl`` rows were run on copies made the
same way, first against the row's test and, where that missed, against the
other top-level tests in the same build, without the ``test_target_*``,
``test_port_*`` and ``test_long_*`` tests. Rows marked "not run yet" have no
result. No row left the table, because every row that ran built and every line
was found.

.. list-table:: ``make mutants``
   :header-rows: 1

   * - Row
     - Unit
     - Kind
     - Outcome
     - Catching test
   * - M01
     - ``seq``
     - control
     - killed
     - ``dv/tb:test_gemv_two_bit_2048``
   * - M02
     - ``wf``
     - control
     - killed
     - ``dv/unit/wf``
   * - M03
     - ``dec``
     - control
     - killed
     - ``dv/unit/dec``
   * - M04
     - ``act``
     - control
     - killed
     - ``dv/unit/act``
   * - M05
     - ``tbl``
     - control
     - survived, equivalent by argument
     - none
   * - M06
     - ``lut``
     - control
     - killed
     - ``dv/unit/lut``
   * - M07
     - ``dq``
     - control
     - killed
     - ``dv/unit/dq``
   * - M08
     - ``seq``
     - control
     - killed
     - ``dv/tb:test_k_range``
   * - M09
     - ``wf``
     - control
     - killed
     - ``dv/unit/wf``
   * - M10
     - ``dec``
     - control
     - killed
     - ``dv/unit/dec``
   * - M11
     - ``act``
     - control
     - survived, equivalent at the status port by argument
     - none
   * - M12
     - ``tbl``
     - control
     - survived, equivalent by argument
     - ``dv/tb:test_gemv_two_bit_2048``
   * - M13
     - ``lut``
     - control
     - killed
     - ``dv/unit/lut``
   * - M14
     - ``dq``
     - control
     - killed
     - ``dv/unit/dq``
   * - M15
     - ``seq``
     - control
     - killed
     - ``dv/tb:test_error_ring_access``
   * - M16
     - ``seq``
     - datapath
     - killed
     - ``dv/tb:test_gemv_two_bit_2048``
   * - M17
     - ``wf``
     - datapath
     - killed
     - ``dv/unit/wf``
   * - M18
     - ``dec``
     - datapath
     - killed
     - ``dv/unit/dec``
   * - M19
     - ``act``
     - datapath
     - killed
     - ``dv/unit/act``
   * - M20
     - ``tbl``
     - datapath
     - survived, equivalent by argument
     - ``dv/tb:test_gemv_two_bit_2048``
   * - M21
     - ``lut``
     - datapath
     - killed
     - ``dv/unit/lut``
   * - M22
     - ``dq``
     - datapath
     - survived, equivalent by argument
     - none
   * - M23
     - ``seq``
     - datapath
     - killed
     - ``dv/tb:test_error_descriptor_field``
   * - M24
     - ``wf``
     - datapath
     - killed
     - ``dv/unit/wf``
   * - M25
     - ``dec``
     - datapath
     - killed
     - ``dv/unit/dec``
   * - M26
     - ``act``
     - datapath
     - killed
     - ``dv/unit/act``
   * - M27
     - ``tbl``
     - datapath
     - not run yet
     - ``dv/tb:test_gemv_two_bit_2048``
   * - M28
     - ``lut``
     - datapath
     - survived
     - none
   * - M29
     - ``dq``
     - datapath
     - killed
     - ``dv/unit/dq``
   * - M30
     - ``seq``
     - datapath
     - not run yet
     - ``dv/tb:test_gemv_two_bit_2048``


Four rows were caught only after a change to the test side.
``test_gemv_two_bit_2048`` runs a single job, so it never has a second row
block waiting to commit, and it hung on a register read that never returned.

- M08 lets a second commit out before dequantize reports the first one.
  ``test_k_range`` queues five jobs, and ``a_commit_in_order`` in
  ``prs_dq_chk`` fails.
- M15 swaps the record and halt states after an error. ``test_error_ring_access``
  fails a completion record write, and the testbench's watchdog sees no
  interrupt.
- M23 sets the upper bits of the location that the descriptor check reports.
  ``test_gemv_two_bit_2048`` has no descriptor error, and
  ``test_error_descriptor_field`` finds the completion record differing from
  the model.
- M16 inverts the reset test of the register read channel, so no read
  response ever leaves. The testbench waited on the AXI4-Lite master without a
  bound. ``read_reg`` and ``write_reg`` in ``dv/tb/env.py`` now fail after
  2,000 cycles, so the row's test fails on its first register read.

The rows marked equivalent cannot change any port of the top:

- M05 sets ``prs_tbl_done_s4`` in reset. The register is read only together
  with ``prs_tbl_group_valid_s4``, which is false until ``prs_tbl_left_s4`` is
  loaded from stage 3, and that load also loads ``prs_tbl_done_s4``. The row
  passed ``test_gemv_two_bit_2048`` and 34 other top-level tests.
- M12 sets ``prs_tbl_cmd_last_token`` in reset. It is read only when the held
  command is loaded, which needs ``prs_tbl_cmd_full``, and that is set only by
  the accept that also loads ``prs_tbl_cmd_last_token``.
- M20 sets ``prs_tbl_chunk_s0`` to all ones at a flush, which also clears
  ``prs_tbl_active_s0``. Every use of the chunk index is qualified by
  ``prs_tbl_issue_s0``, which needs ``prs_tbl_active_s0``, and the command load
  that sets it again also clears the chunk index.
- M11 loads ``prs_act_st_slot``, ``prs_act_st_code`` and ``prs_act_st_loc`` on
  cycles where ``prs_act_st_valid`` stays low. In every cycle with
  ``prs_act_st_valid`` high the fields carry the same values as before, and
  the only reader (``prs_seq_job``) samples them with ``prs_act_st_valid``.
  The unit ports do differ while the status is not valid. An eqy run on
  ``prs_act_absmax`` with the three fields masked by ``prs_act_st_valid`` did
  not prove the masked outputs, because eqy cuts the design at the matched
  ``prs_act_st_valid`` register and loses its link to the load condition. The
  equivalence rests on the argument above.
- M22 gives a zero product an all-ones exponent. Every reader of a
  ``prs_dq_fmul`` result is either another ``prs_dq_fmul``, whose zero test
  looks at the significand product only, or ``prs_dq_bf16``, which tests zero
  on the significand only. The exponent of a zero therefore never reaches an
  output. This was not run through eqy.

None of the equivalent rows has an eqy or mcy proof yet, so under the sign-off
rule they still count as survivors, and none is waived.

M28 is a survivor. It sets the fraction bits of a group value in
``prs_lut_acc``, which are ``FRAC_W`` = 0 bits wide in build D, so build D is
unchanged. In build R the fault adds to every group partial sum, but no array
test runs build R yet. It needs a build R case in ``dv/unit/lut`` or at the
top.
