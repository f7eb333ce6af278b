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
activation unit, the table builder, the array, the correction unit and
dequantize, and each runs at both widths. The sequencer is tested at the top
level only. The reset tests also run at four more seeds (``SEEDS`` in the
``Makefile``), each changing the simulator's random initial values and the
stimulus.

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
       ``test_batch_change_queued``, ``test_scratchpad_wait``,
       ``test_packing_batch_reorder`` (eight jobs changing packing, batch and
       scale mode back to back, with RVALID withheld on 30 % of cycles and
       IDs reordered), ``test_group_k_32768_array_idle`` (reports the array's
       idle cycles in a per-group job)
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
       in one job, and an activation read error while the decoder's input
       buffer and the quantizer's beat buffer are full
       (``test_error_abort_full_buffers``). After every abort in these tests RESUME runs a job with
       B * K = 65,536 (two rows, batch 2, 8 or 4), which completes only if
       the abort freed the whole scratchpad. The descriptor checks of
       ``test_error_fields_a`` to ``_c`` are each followed by such a job too
   * - Reset
     - ``test_reset_mid_job``, ``test_reset_mid_output_writes``,
       ``test_reset_first_cycle_access``, ``test_reset_sixteen_bursts``,
       ``test_reset_error_drain``, ``test_reset_activation_loading``
   * - Targets
     - ``test_target_port_busy``, ``test_port_engine_idle``,
       ``test_target_array_use``, ``test_target_batch8``,
       ``test_target_packing_change`` (at 96 lanes with N = 2,048, and at
       24 lanes with N = 512, where every lane row enters the array once per
       quarter pass)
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
       K = 32,768. The range ends run with offsets and residuals on.
       ``test_r_n_one`` (N = 1 in batch 1, 4 and 8) and ``test_r_k_16448``
       take every packing in every scale mode, ``test_r_k_32768`` the
       five-trit and three-of-four packings in every scale mode, and
       ``test_r_n_32768`` and ``test_r_n_65536`` (K = 128) each packing and
       each scale mode once. ``test_r_fence`` runs a FENCE job on the
       previous job's outputs, and ``test_r_error_output_write`` an output
       write error followed by a full-scratchpad job. The correction unit,
       the array and dequantize testbenches run build R models too
   * - Invariants
     - the decoder's ``invariant_codes`` (all 243 legal and 13 illegal
       bytes, all 32 three-of-four codes, all two-bit codes),
       ``test_worst_accumulator`` (build D) and ``test_r_worst_accumulator``
       (build R) at K = 32,768 with every q at 127 in magnitude and every
       trit +1, the bound checkers ``prs_*_bound_chk`` on every accumulator
       and partial sum (limits in the microarchitecture note, "Accumulator
       bounds"),
       ``make formal`` (no weight beat lost, duplicated or reordered, bounded),
       ``make model`` (reorder and tile buffer protocols)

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

The ``expect`` column holds ``killed``, ``survives`` (a waived survivor, with
its reason) or ``equivalent`` (proved, with the proof named in the reason).
A run fails when any outcome differs from it, in either direction, so the
table is updated whenever a row changes its outcome. The ``test`` column
names a testbench directory, optionally a test after a colon, and then any
make variables the run needs (``dv/tb:test_k_range LANES=24``).

Catching tests
~~~~~~~~~~~~~~

Every unit's rows run against a unit testbench, except those of the
sequencer, which has none. ``MUTANT_UNITS`` in the ``Makefile`` sets the units
whose rows ``make test`` runs, each row after its unit's tests have passed in
the same run. ``make mutants`` runs every row.

- The table builder's rows (M05, M12, M20, M27) run the 96-lane build D model
  of its unit testbench (``dv/unit/tbl``). The testbench plays the sequencer,
  the activation unit and the array. It checks every table write against the
  entries computed from the q values, the bank order and ownership, the freed
  byte counts and, in build R, the slice chunks. It overwrites freed
  scratchpad bytes at once and drives random data on the read port outside
  the read latency, so a table built from freed or mistimed bytes fails the
  entry check. One test flushes in the middle of a pass and then runs new
  jobs. Before, these rows ran ``test_gemv_two_bit_2048`` on a whole-block
  model.
- The sequencer's rows (M01, M08, M15, M16, M23, M30) run one top-level test
  each on a 24-lane build D copy of the whole block, a short test that kills
  the row. The five tests named pass on the 24-lane model without a planted
  line, although three of them (``test_registers``,
  ``test_error_ring_access`` and ``test_error_descriptor_field``) are not in
  ``L24_TESTS``. The runner names the sources of a copy relative to
  ``dv/tb`` and compiles through ccache when it is installed, so a copy's
  generated C++ differs from that of the unplanted tree only where the
  planted line is, and its model build reuses the other objects. In one such
  build 101 of 103 compiles were cache hits. Without ccache every copy builds
  the whole block.

Cost
~~~~

The figures below were measured with ``dv/mutants/run.py`` on copies of the
committed tree while the machine ran other jobs (load average 30 to 50 on
eight cores), so they are upper bounds of an idle machine's times.

.. list-table::
   :header-rows: 1

   * - Rows
     - How run
     - Wall time
     - CPU time
   * - 24 unit testbench rows of ``wf``, ``dec``, ``act``, ``lut``, ``dq``,
       ``cor``
     - ``--unit-benches --jobs 3``
     - 1582 s
     - 2156 s
   * - 4 rows of ``tbl``
     - ``--units tbl --jobs 2``
     - 154 s
     - 207 s
   * - 6 rows of ``seq``, cache warm
     - one at a time, two compile jobs
     - 249 s
     - not measured
   * - the 24-lane model of the committed tree, without ccache
     - ``make -C dv/tb model``, three compile jobs
     - 231 s
     - 207 s

A ``seq`` row took 30 to 78 s, of which about 30 s is the Verilator run
and the model build and the rest is the test up to its first failure. In an
earlier run a checker had changed since the cache was filled, so the first
copy compiled the whole block again and took 407 s. The first copy built
warms the cache for the others only if they start after it.

Outcomes
~~~~~~~~

Every row was run on copies of the committed tree: the unit testbench rows
three at a time, the ``tbl`` rows with the testbench as committed, and the
``seq`` rows after the last change to the top-level testbench. Every outcome
matched the table. Recorded lines that had moved (M02, M12, M17, M24) were
updated to the committed files.

.. list-table:: ``dv/mutants/run.py``, every row
   :header-rows: 1

   * - Row
     - Unit
     - Kind
     - Test
     - Outcome
     - Expected
   * - M01
     - ``seq``
     - control
     - ``dv/tb:test_gemv_two_bit_2048 LANES=24``
     - killed
     - killed
   * - M02
     - ``wf``
     - control
     - ``dv/unit/wf``
     - killed
     - killed
   * - M03
     - ``dec``
     - control
     - ``dv/unit/dec``
     - killed
     - killed
   * - M04
     - ``act``
     - control
     - ``dv/unit/act``
     - killed
     - killed
   * - M05
     - ``tbl``
     - control
     - ``dv/unit/tbl LANES=96``
     - survived
     - equivalent
   * - M06
     - ``lut``
     - control
     - ``dv/unit/lut``
     - killed
     - killed
   * - M07
     - ``dq``
     - control
     - ``dv/unit/dq``
     - killed
     - killed
   * - M08
     - ``seq``
     - control
     - ``dv/tb:test_k_range LANES=24``
     - killed
     - killed
   * - M09
     - ``wf``
     - control
     - ``dv/unit/wf``
     - killed
     - killed
   * - M10
     - ``dec``
     - control
     - ``dv/unit/dec``
     - killed
     - killed
   * - M11
     - ``act``
     - control
     - ``dv/unit/act``
     - survived
     - equivalent
   * - M12
     - ``tbl``
     - control
     - ``dv/unit/tbl LANES=96``
     - survived
     - equivalent
   * - M13
     - ``lut``
     - control
     - ``dv/unit/lut``
     - killed
     - killed
   * - M14
     - ``dq``
     - control
     - ``dv/unit/dq``
     - killed
     - killed
   * - M15
     - ``seq``
     - control
     - ``dv/tb:test_error_ring_access LANES=24``
     - killed
     - killed
   * - M16
     - ``seq``
     - datapath
     - ``dv/tb:test_registers LANES=24``
     - killed
     - killed
   * - M17
     - ``wf``
     - datapath
     - ``dv/unit/wf``
     - killed
     - killed
   * - M18
     - ``dec``
     - datapath
     - ``dv/unit/dec``
     - killed
     - killed
   * - M19
     - ``act``
     - datapath
     - ``dv/unit/act``
     - killed
     - killed
   * - M20
     - ``tbl``
     - datapath
     - ``dv/unit/tbl LANES=96``
     - survived
     - equivalent
   * - M21
     - ``lut``
     - datapath
     - ``dv/unit/lut``
     - killed
     - killed
   * - M22
     - ``dq``
     - datapath
     - ``dv/unit/dq``
     - survived
     - survives
   * - M23
     - ``seq``
     - datapath
     - ``dv/tb:test_error_descriptor_field LANES=24``
     - killed
     - killed
   * - M24
     - ``wf``
     - datapath
     - ``dv/unit/wf``
     - killed
     - killed
   * - M25
     - ``dec``
     - datapath
     - ``dv/unit/dec``
     - killed
     - killed
   * - M26
     - ``act``
     - datapath
     - ``dv/unit/act``
     - killed
     - killed
   * - M27
     - ``tbl``
     - datapath
     - ``dv/unit/tbl LANES=96``
     - killed
     - killed
   * - M28
     - ``lut``
     - datapath
     - ``dv/unit/lut``
     - survived
     - equivalent
   * - M29
     - ``dq``
     - datapath
     - ``dv/unit/dq``
     - killed
     - killed
   * - M30
     - ``seq``
     - datapath
     - ``dv/tb:test_gemv_two_bit_2048 LANES=24``
     - killed
     - killed
   * - M31
     - ``cor``
     - control
     - ``dv/unit/cor``
     - killed
     - killed
   * - M32
     - ``cor``
     - control
     - ``dv/unit/cor``
     - killed
     - killed
   * - M33
     - ``cor``
     - datapath
     - ``dv/unit/cor``
     - survived
     - equivalent
   * - M34
     - ``cor``
     - datapath
     - ``dv/unit/cor``
     - killed
     - killed

Of the 34 rows, 27 are killed, six are proved equivalent and one, M22, is a
waived survivor. Every row built and every line was found.

Survivors and equivalence proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

eqy cuts both designs at every net that has the same name on both sides and
proves each partition on its own. A register that differs only in states
where nobody reads it therefore shows up as a difference in its own
partition. For each proof we left the mutated register, and the nets that
qualify its readers, unmatched, and gave the partitions that then hold them
to PDR (``abc pdr`` through SymbiYosys), which finds the inductive invariant
by itself. eqy's SAT strategy proves the other partitions. The setups are in
``dv/mutants/eqy``, and ``make -C dv/mutants prove`` repeats them (through
``dv/mutants/run.py --prove``). It proved all six in 1,008 s, two at a time
on the loaded machine described under Cost. A RAM is read as the ASAP7 macro, declared as
a black box, so its contents stay out of the proof and eqy proves its inputs
equal instead. As a check that the setup can fail, the M05 setup with the
killed row M27 planted in ``prs_tbl_entries`` instead was run too, and eqy
failed it. The first M20 and M11 setups also failed, with counterexamples in
which a qualifying net had been left matched, which is why those nets are
now unmatched.

- M05 sets ``prs_tbl_done_s4`` in reset. It is read only with
  ``prs_tbl_group_valid_s4``, which stays false until the load from stage 3
  that also loads ``prs_tbl_done_s4``. Proved on ``prs_tbl`` (build D, 96
  lanes) with ``prs_tbl_done_s4``, ``prs_tbl_left_s4`` and the group valid
  and last nets unmatched.
- M12 sets ``prs_tbl_cmd_last_token`` in reset. It is read only when the
  held command is loaded, which needs ``prs_tbl_cmd_full``, and only the
  accept that loads the token sets that flag. Proved on ``prs_tbl`` with the
  token, the full flag, its next value and the load unmatched.
- M20 sets ``prs_tbl_chunk_s0`` to all ones at a flush, which also clears
  ``prs_tbl_active_s0``. The index is read only through nets that need the
  active flag, and the command load that sets the flag clears the index.
  Proved on ``prs_tbl`` with the index, the active flag, the load, the issue
  and take strobes and the nets computed from the index unmatched, in 7.5
  minutes.
- M11 loads ``prs_act_st_slot``, ``prs_act_st_code`` and ``prs_act_st_loc``
  on cycles where ``prs_act_st_valid`` stays low. Its only reader,
  ``prs_seq_job``, samples them with the valid. The proof wraps
  ``prs_act_absmax`` in ``prs_act_absmax_view``, whose status outputs are the
  fields masked by the valid, and leaves the four status registers unmatched,
  with the four view outputs in one partition so that the valid stays inside
  it.
- M28 sets the fraction fill bits of a direct group value in
  ``prs_lut_acc``. That line is in the integer branch, which ``prs_lut``
  builds only without corrections, that is in build D, where ``FRAC_W`` = 0
  and the fill is empty. Proved on ``prs_lut_acc`` at its default parameters,
  which are those ``prs_lut`` gives it in build D at 96 lanes, with every net
  matched. The 24-lane parameters (``QUARTERS`` = 4) were not run.
- M33 sets the reset value of the read tag of offset bank 1 in
  ``prs_cor_meta``. The tag is compared only while its valid bit is set or to
  clear that bit, and the bit is set only when the tag is loaded. Proved with
  the tag and its valid bit unmatched, in under a minute.
- M22 is waived. It gives a zero product of ``prs_dq_fmul`` an all-ones
  exponent. Every reader of a product is another ``prs_dq_fmul``, whose zero
  test looks at the significand product only, or ``prs_dq_bf16``, which tests
  zero on the significand only, so we argue it equivalent. A proof needs
  ``prs_dq`` with the product pipeline registers of every ``prs_dq_fmul``
  unmatched and the multipliers inside the partitions, which we have not run.
  The argument rests on the readers of the committed tree, so the row must
  be run again when dequantize changes.
