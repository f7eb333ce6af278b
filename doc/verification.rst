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
activation unit, the array, the correction unit and dequantize. The sequencer
and the table builder are tested at the top level only.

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
       ``test_k_ends_two_bit``, ``test_k_ends_five_trit``,
       ``test_k_ends_three_of_four`` (K = 128 to 32,768), ``test_n_one``,
       ``test_n_32768``, ``test_n_65536``, ``test_scale_per_group_random``
       (scales over 2^-20 to 2^20), ``test_batch_limits``,
       ``test_fields_at_limits_accepted``, and under ``PRS_LONG=1``
       ``test_long_range_ends`` and ``test_long_n_batches``
   * - Job flow
     - ``test_mixed_packings_queued``, ``test_ring_wrap``,
       ``test_fence_chain``, ``test_backpressure``,
       ``test_batch_change_queued``, ``test_scratchpad_wait``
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
       ``test_error_write_holds_next_block``, ``test_error_first_in_order``,
       and in ``test_errors.py`` every descriptor code
       (``test_error_fields_a`` to ``_c``), SLVERR and DECERR on each
       access, a weight error with 15 other bursts in flight in the current
       and the next job, non-finite activations and scales, illegal codes and
       stream lengths, an error found early in the next job, several errors
       in one job
   * - Reset
     - ``test_reset_mid_job``, ``test_reset_mid_output_writes``,
       ``test_reset_first_cycle_access``, ``test_reset_sixteen_bursts``,
       ``test_reset_error_drain``, ``test_reset_activation_loading``
   * - Targets
     - ``test_target_port_busy``, ``test_port_engine_idle``,
       ``test_target_array_use``, ``test_target_batch8``,
       ``test_target_packing_change``
   * - 24 lanes
     - ``make test-top-l24``: main path, error, reset and packing-change
       tests at ``LANES`` = 24 (``L24_TESTS`` in the ``Makefile``), and
       ``make test-top-l24-full`` for every test, outside CI
   * - Build R
     - ``test_build_r.py``: offsets and residuals in every scale mode and
       packing, packed tiles, residuals in the padded tail, duplicate
       residuals, E4M3 corners, batch 1, 4 and 8, per-group cancellation and
       double rounding, flags clear against build D, errors 0x25 and 0x26
       and their rank, reset mid-job, and the accumulator worst case at
       K = 32,768. The correction unit, the array and dequantize testbenches
       run build R models too
   * - Invariants
     - the decoder's ``invariant_codes`` (all 243 legal and 13 illegal
       bytes, all 32 three-of-four codes, all two-bit codes),
       ``make formal`` (no weight beat lost, duplicated or reordered, bounded),
       ``make model`` (reorder and tile buffer protocols)

Not written yet: a build R job with FENCE, and an output write error in
build R.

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

The planted test bugs are deliberate one-line faults in the RTL. They are
kept in ``dv/mutants/mutants.tsv`` with the old text, the new text, the test
that must catch them and the expected outcome. ``dv/mutants/run.py`` applies
a row to a copy of the tree (``build/mutants/<row>``) and runs the row's test
in that copy, so the product RTL never changes. A row is killed when its test
fails through a scoreboard check, a bound assertion or the testbench's cycle
watchdog. The runner stops the test at its first failure, so only a survivor
runs its whole testbench. A build error, a wall-clock time-out and a line
that cannot be found are not kills.

The runner finds a row by its old text. The recorded line is changed when it
still holds that text. Otherwise the text must occur exactly once in the
file, and a row whose text is gone or repeated is reported as "line gone".
Note that many rows repeat a reset assignment that a flush branch also makes,
so a shift by exactly the distance between two copies would go unnoticed.

The ``expect`` column holds ``killed``, ``survives`` (a listed survivor, with
its reason) or ``equivalent`` (proved, with the proof named in the reason).
A run fails when any outcome differs from it, in either direction, so the
table is updated whenever a row changes its outcome.

``make test`` runs the rows whose test is a unit testbench (``wf``, ``dec``,
``act``, ``lut``, ``dq`` and ``cor``, 24 rows), each after its unit's testbench has
passed in the same run. The ten rows of ``seq`` and ``tbl`` name a top-level
test, so each needs a whole-block model of its own, and they run in
``make mutants`` outside CI. Each of them builds the whole block (about 5
CPU-minutes at 96 lanes) before its test, so the ten rows would about double
the test step's CPU time, which the two-core budget does not leave room for.
Run one after the other on the development machine while it was shared with
other jobs, they took 66 minutes.

The whole table was run with ``dv/mutants/run.py`` on copies of the committed
tree, the unit rows two at a time and the ``seq`` and ``tbl`` rows one at a
time. Later edits moved the lines of M05, M06, M09, M13, M16, M20, M21 and
M28 to other copies of repeated text, so their recorded lines were updated,
and the ``wf`` and ``lut`` rows among them were run again with the same
outcomes.

.. list-table:: ``dv/mutants/run.py``, every row
   :header-rows: 1

   * - Row
     - Unit
     - Kind
     - Test
     - Runs in
     - Outcome
     - Expected
   * - M01
     - ``seq``
     - control
     - ``dv/tb:test_gemv_two_bit_2048``
     - ``make mutants``
     - killed
     - killed
   * - M02
     - ``wf``
     - control
     - ``dv/unit/wf``
     - CI
     - killed
     - killed
   * - M03
     - ``dec``
     - control
     - ``dv/unit/dec``
     - CI
     - killed
     - killed
   * - M04
     - ``act``
     - control
     - ``dv/unit/act``
     - CI
     - killed
     - killed
   * - M05
     - ``tbl``
     - control
     - ``dv/tb:test_gemv_two_bit_2048``
     - ``make mutants``
     - survived
     - equivalent
   * - M06
     - ``lut``
     - control
     - ``dv/unit/lut``
     - CI
     - killed
     - killed
   * - M07
     - ``dq``
     - control
     - ``dv/unit/dq``
     - CI
     - killed
     - killed
   * - M08
     - ``seq``
     - control
     - ``dv/tb:test_k_range``
     - ``make mutants``
     - killed
     - killed
   * - M09
     - ``wf``
     - control
     - ``dv/unit/wf``
     - CI
     - killed
     - killed
   * - M10
     - ``dec``
     - control
     - ``dv/unit/dec``
     - CI
     - killed
     - killed
   * - M11
     - ``act``
     - control
     - ``dv/unit/act``
     - CI
     - survived
     - survives
   * - M12
     - ``tbl``
     - control
     - ``dv/tb:test_gemv_two_bit_2048``
     - ``make mutants``
     - survived
     - equivalent
   * - M13
     - ``lut``
     - control
     - ``dv/unit/lut``
     - CI
     - killed
     - killed
   * - M14
     - ``dq``
     - control
     - ``dv/unit/dq``
     - CI
     - killed
     - killed
   * - M15
     - ``seq``
     - control
     - ``dv/tb:test_error_ring_access``
     - ``make mutants``
     - killed
     - killed
   * - M16
     - ``seq``
     - datapath
     - ``dv/tb:test_gemv_two_bit_2048``
     - ``make mutants``
     - killed
     - killed
   * - M17
     - ``wf``
     - datapath
     - ``dv/unit/wf``
     - CI
     - killed
     - killed
   * - M18
     - ``dec``
     - datapath
     - ``dv/unit/dec``
     - CI
     - killed
     - killed
   * - M19
     - ``act``
     - datapath
     - ``dv/unit/act``
     - CI
     - killed
     - killed
   * - M20
     - ``tbl``
     - datapath
     - ``dv/tb:test_gemv_two_bit_2048``
     - ``make mutants``
     - survived
     - survives
   * - M21
     - ``lut``
     - datapath
     - ``dv/unit/lut``
     - CI
     - killed
     - killed
   * - M22
     - ``dq``
     - datapath
     - ``dv/unit/dq``
     - CI
     - survived
     - survives
   * - M23
     - ``seq``
     - datapath
     - ``dv/tb:test_error_descriptor_field``
     - ``make mutants``
     - killed
     - killed
   * - M24
     - ``wf``
     - datapath
     - ``dv/unit/wf``
     - CI
     - killed
     - killed
   * - M25
     - ``dec``
     - datapath
     - ``dv/unit/dec``
     - CI
     - killed
     - killed
   * - M26
     - ``act``
     - datapath
     - ``dv/unit/act``
     - CI
     - killed
     - killed
   * - M27
     - ``tbl``
     - datapath
     - ``dv/tb:test_gemv_two_bit_2048``
     - ``make mutants``
     - killed
     - killed
   * - M28
     - ``lut``
     - datapath
     - ``dv/unit/lut``
     - CI
     - survived
     - survives
   * - M29
     - ``dq``
     - datapath
     - ``dv/unit/dq``
     - CI
     - killed
     - killed
   * - M30
     - ``seq``
     - datapath
     - ``dv/tb:test_gemv_two_bit_2048``
     - ``make mutants``
     - killed
     - killed
   * - M31
     - ``cor``
     - control
     - ``dv/unit/cor``
     - CI
     - killed
     - killed
   * - M32
     - ``cor``
     - control
     - ``dv/unit/cor``
     - CI
     - killed
     - killed
   * - M33
     - ``cor``
     - datapath
     - ``dv/unit/cor``
     - CI
     - survived
     - survives
   * - M34
     - ``cor``
     - datapath
     - ``dv/unit/cor``
     - CI
     - killed
     - killed
A later draw added four rows in the correction unit (M31 to M34, with
``draw.py --units cor --count 4 --seed perseus-cor``), committed before they
ran. Three are killed. M33 sets the reset value of an offset bank's read tag,
which is read only while its valid bit is set, and the valid bit is set only
when the tag is loaded, so it is argued equivalent without a proof.

Of the first 30 rows, 24 are killed. M05 and M12 survive simulation and are proved
equivalent with eqy. M11, M20, M22 and M28 survive and are argued equivalent
without a proof. Every row built and every line was found. No row is waived,
so under the sign-off rule the four unproved survivors still count against
the table.

Four rows were caught only after a change to the test side, because
``test_gemv_two_bit_2048`` runs a single job and never has a second row block
waiting to commit:

- M08 lets a second commit out before dequantize reports the first one.
  ``test_k_range`` queues five jobs, and ``a_commit_in_order`` in
  ``prs_dq_chk`` fails.
- M15 swaps the record and halt states after an error.
  ``test_error_ring_access`` fails a completion record write, and the
  watchdog sees no interrupt.
- M23 sets the upper bits of the location that the descriptor check reports.
  ``test_error_descriptor_field`` finds the completion record differing from
  the model.
- M16 inverts the reset test of the register read channel, so no read
  response leaves. ``read_reg`` and ``write_reg`` fail after 2,000 cycles, so
  the row's test fails on its first register read.

Survivors and equivalence proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

eqy cuts both designs at every net that has the same name on both sides and
proves each partition on its own. A register that differs only in states
where nobody reads it therefore shows up as a difference in its own
partition. For M05 and M12 we left the mutated register, and the nets that
qualify its readers, unmatched, and gave the partitions that then hold them
to PDR (``abc pdr`` through SymbiYosys), which finds the inductive invariant
by itself. eqy's SAT strategy proves the other partitions. The setups are in
``dv/mutants/eqy``, and ``dv/mutants/run.py --prove`` repeats them. Both
proofs hold for ``prs_tbl`` at its default parameters (build D, 96 lanes).
As a check that the setup can fail, the M05 setup with the killed row M27
planted in ``prs_tbl_entries`` instead was run too, and eqy failed it.

- M05 sets ``prs_tbl_done_s4`` in reset. It is read only with
  ``prs_tbl_group_valid_s4``, which stays false until the load from stage 3
  that also loads ``prs_tbl_done_s4``. Proved with ``prs_tbl_done_s4``,
  ``prs_tbl_left_s4`` and the group valid and last nets unmatched.
- M12 sets ``prs_tbl_cmd_last_token`` in reset. It is read only when the
  held command is loaded, which needs ``prs_tbl_cmd_full``, and only the
  accept that loads the token sets that flag. Proved with the token, the
  full flag, its next value and the load unmatched.
- M20 sets ``prs_tbl_chunk_s0`` to all ones at a flush, which also clears
  ``prs_tbl_active_s0``, and every use of the chunk index is qualified by
  ``prs_tbl_issue_s0``. eqy with the chunk index and the active flag
  unmatched did not prove it, because the slice chunk, address and remainder
  nets computed from the index differ while the stage is idle and are
  partition boundaries. A proof needs them unmatched too, which we have not
  run.
- M11 loads ``prs_act_st_slot``, ``prs_act_st_code`` and ``prs_act_st_loc``
  on cycles where ``prs_act_st_valid`` stays low. In every cycle with the
  valid high the fields carry the same values, and the only reader
  (``prs_seq_job``) samples them with it. An earlier eqy run on
  ``prs_act_absmax`` with the fields masked by the valid did not prove it,
  because eqy cuts the design at the matched valid register and loses its
  link to the load condition. It was not run again with that register
  unmatched.
- M22 gives a zero product an all-ones exponent. Every reader of a
  ``prs_dq_fmul`` result is another ``prs_dq_fmul``, whose zero test looks at
  the significand product only, or ``prs_dq_bf16``, which tests zero on the
  significand only. A proof needs ``prs_dq`` with the product pipeline
  registers of every ``prs_dq_fmul`` unmatched, which we have not run.
- M28 sets the fraction fill bits of a direct group value in
  ``prs_lut_acc``. Since build R gained the correction entries, that line is
  in the integer branch, which ``prs_lut`` builds only without corrections,
  that is in build D, where ``FRAC_W`` = 0 and the fill is empty. The row is
  therefore argued equivalent in both builds. It was not run through eqy.
