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
       ``make formal`` (no weight beat lost, duplicated or reordered:
       unbounded through the weight fetch, bounded through the decoder,
       gearbox and tile buffer), ``make model`` (reorder and tile buffer
       protocols)

Weight fetch proof
------------------

``make formal`` proves on the RTL that the weight fetch loses, duplicates and
reorders no beat. The harness (``formal/wf``) builds ``prs_wf`` with two IDs,
four reorder slots, two-beat bursts and at most two bursts in flight, so a slot
is used again every fourth burst, and with a data path two bits wide. It is
read with ``PRS_FORMAL`` defined, so each ``prs_gated_reg`` is a flop with an
enable and each bank RAM returns a free value on every cycle without a read.

The read port is a free responder: each ID returns its bursts in order with
the lengths requested, beats of the two IDs interleave freely and RRESP is
free. Jobs have free addresses and 1 to 7 beats, the decoder's ready is free,
and a flush comes only while the weight fetch is idle during a flush request.

Two beats are tagged at arbitrary read requests, the first no later in
request order than the second. They carry the data 1 and 2 and every other
beat carries 0. The properties are checked on the beat stream, and each is
also a concurrent assertion of ``prs_wf_chk``, which follows two beat
positions drawn at random through every unit and top-level run:

.. list-table::
   :header-rows: 1

   * - Property
     - Holds that
     - In ``prs_wf_chk``
   * - ``a_first_once``
     - data 1 leaves only while the first tagged beat is accepted and has not
       left
     - ``a_first_once``, ``a_nothing_unaccepted``
   * - ``a_second_once``
     - the same for the second tagged beat
     - ``a_second_once``
   * - ``a_request_order``
     - the second tagged beat leaves only after the first
     - ``a_request_order``
   * - ``a_no_mixed_beat``
     - no beat leaves with data 3
     - the data compare of ``a_first_once`` and ``a_second_once``
   * - ``a_error_with_beat``
     - a tagged beat leaves with its own error bit
     - the RRESP compare of ``a_first_once`` and ``a_second_once``

Because the pair is arbitrary, these hold for every pair of beats. A lost beat
shows up as a later beat leaving first, a duplicate as a tag leaving twice,
and a beat that was never accepted as a tag leaving before its R handshake,
including a free RAM value read off its cycle. A beat that never leaves
because the weight fetch stalls is not caught, since these are safety
properties, and liveness is left to the testbenches' cycle watchdogs.

The proof is k-induction at depth 3 (``smtbmc yices``). Invariants of the
reorder buffer, the output queue and the tags (``prs_wf_rob_invariants.svh``
and the queue section of ``prs_wf_formal.sv``) make the properties
inductive, and each invariant is proved in the same run. They are written for
these parameters only. The harness reads the arrays of ``prs_wf_rob`` and
the words of ``prs_ram_sp`` through bound views (``prs_wf_views.sv``),
because the tool cannot name a memory across the hierarchy. PDR (``abc
pdr``) on earlier forms of this harness without the invariants proved no
property in runs of 3 to 10 minutes, so the invariants are written out.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time
   * - ``prove``
     - ``smtbmc yices``, k-induction, depth 3
     - pass, unbounded
     - 58 s
   * - ``cover``
     - ``smtbmc yices``, depth 30
     - ``c_reused_slot_drained`` reached at step 19: the second tagged beat
       leaves from a slot that held an earlier burst
     - 94 s

The times were measured with ``make -C formal/wf`` on the shared machine
while other jobs ran. A later run of ``prove`` on the same files took 144 s
at a load average between 20 and 29 on eight cores. Each task stops at
600 s, and a failed induction step, an undecided result or the time limit
makes sby exit non-zero, which fails the target.

As a check that the proof can fail, three faults were planted in copies of
the tree. They are not rows of the planted test bug table.

- The drain reads a beat one place early (``<=`` for ``<`` in
  ``prs_wf_drain_arrived``). A bounded run to depth 20 with the invariants
  removed from the harness fails ``a_request_order`` and ``a_second_once``
  at step 7.
- The output queue's free entry loads on every cycle (``PRELOAD`` 2 in
  ``prs_wf_out``). A bounded run to depth 20 fails ``a_no_mixed_beat`` at
  step 14.
- The skid match is tied low, so the drain can read a beat still in a skid.
  The induction step fails on ``i_skid_live``.

The early drain read was also planted in a copy for the weight fetch unit
testbench. With ``prs_wf_rob_chk`` left out of the copy's checker list, so
that its own assertions do not stop the run first, ``a_nothing_unaccepted``
of ``prs_wf_chk`` fails in the first test at 21 ns.

``make model`` (rumur 2025.02.02) was run again after these changes. The
reorder model explored 261,120 states and the tile buffer model 16,033
states, both without error, in about 10 s each. The models describe the
protocols and were not changed.

Decoder and gearbox proofs
--------------------------

``make formal`` also checks that the decoder's gearbox hands every accepted
weight group to the array in stream order, none lost or duplicated, across a
packing change. The decoder's gated registers (input buffer entries, metadata
buffers, the gearbox skid and the sub-rows after the first) are built on
``prs_gated_reg``, so with ``PRS_FORMAL`` defined the proof sees one clock and
flops with enables. The simulation build is unchanged cycle for cycle.

We split the decoder in two harnesses in ``formal/dec``, because a bounded
run of one harness over the whole decoder, checking lane rows, took more than
a minute per step from step 8. The first drives
``prs_dec`` and checks each push into the gearbox, the second drives
``prs_dec_gearbox`` alone with pushes of the same form and checks the lane
rows. What the gearbox harness assumes about its pushes is exactly what the
decoder harness asserts:

- a push comes only while the gearbox is ready,
- every push but the last of a tile carries a full sub-beat of its packing
  (64, 80 or 96 groups divided by the sub-beats of a beat),
- the first push of a tile carries its groups per row, packed flag and rows,
- the two tagged groups sit at their stream positions among the counted
  groups, and no other counted group carries a tag.

Both harnesses draw tiles of 1 to 4 rows and 1 to 96 groups per row in any
packing, and the decoder harness adds zero or one scale beat per tile. Up to
seven tiles follow each other after reset. Valid and ready are free on every
stream, a held command or beat stays unchanged, and there is no flush. The
decoder harness builds its own legal beats, in which every group is four zero
trits except two tagged groups at arbitrary tile, row and group positions,
the first strictly before the second in stream order. The first tag has +1 as
its first trit and the second -1. The gearbox harness feeds free values into
the lanes past the pushed count.

Only the first trit of each group is observed, so the bit-level model keeps
two of the eight bits of each group in the queue, the skid and the sub-rows.
The decoder's width stays at 512-bit beats and 96 or 24 lanes. The decoder
is built as build D, so offset and residual beats are not part of the proof.

.. list-table::
   :header-rows: 1

   * - Property
     - Holds that
   * - ``a_tag1_placed``, ``a_tag2_placed``
     - at every lane row taken, the lanes showing a tag are exactly the lane
       of that tag's group (row r at lane row r, or r / 3 in lane third
       r mod 3 when a row has 32 groups or fewer), and none outside it
   * - ``a_tag_order``
     - the second tag never leaves before the first
   * - ``a_row_from_tile``, ``a_row_tile_end``
     - a lane row belongs to a pushed tile, and its tile-end flag is set on
       the tile's last lane row only
   * - ``a_push_ready``, ``a_push_count``, ``a_push_first``,
       ``a_push_shape``, ``a_push_tags``
     - the push rules above, on the decoder
   * - ``a_status_clean``
     - no tile of the legal stream reports an error

Because the tagged positions are arbitrary, a group that is lost, doubled or
moved shows up as a tag in a wrong lane or a missing tag for some choice of
positions. A group that never leaves because the decoder stalls is not
caught, since these are safety properties.

The same checks run in simulation in ``prs_dec_chk``. Each tile draws two
positions from an LFSR, records the groups there while their beat waits at
the head of the input buffer, decoded from the packing rules in the checker,
and compares them with the lane rows (``symbol_first_placed``,
``symbol_second_placed``, ``symbol_order``). The groups are recorded at the
head rather than when the beat is taken, because with 24 lanes a lane row can
leave before the last sub-beat of its beat.

Results
~~~~~~~

None of these proofs is unbounded. PDR (``abc pdr``) on the gearbox harness
was stopped at frame 8 after 212 s, and on a first harness over the whole
decoder at frame 8 after four minutes, both without a result. In the decoder
harnesses each step of bounded model checking (``abc bmc3``) takes about ten
times the one before once groups reach the gearbox, so we chose the depths
below from the measured step times to keep each task near five minutes on the
shared machine. The decoder harness at 24 lanes was not run past step 8.

.. list-table::
   :header-rows: 1

   * - Task (``make -C formal/dec``)
     - LANES
     - Depth
     - Result
     - Time
   * - ``front_bmc_l96``
     - 96
     - 7
     - pass
     - 146 s
   * - ``front_bmc_l24``
     - 24
     - 8
     - pass
     - 85 s
   * - ``gearbox_bmc_l96``
     - 96
     - 6
     - pass
     - 65 s
   * - ``gearbox_bmc_l24``
     - 24
     - 8
     - pass
     - 61 s

A run to depth n checks steps 0 to n - 1. The depths do not cover a full
cycle of the gearbox, which we take as a full queue of ``2 * LANES`` groups,
a lane row waiting in the skid and a third tile whose shape reuses the first
shape slot. The cover runs (``cover_l96`` and ``cover_l24``, ``smtbmc
yices``) reach these at the steps below, and only the starred ones lie
within the depth of the table above.

.. list-table::
   :header-rows: 1

   * - Cover
     - Gearbox, 96 lanes
     - Gearbox, 24 lanes
     - Decoder, 96 lanes
     - Decoder, 24 lanes
   * - tags on both sides of a packing change
     - 5 *
     - 11
     - 7
     - 7 *
   * - full gearbox queue
     - 5 *
     - 5 *
     -
     -
   * - lane row in the skid
     - 5 *
     - 8
     -
     -
   * - both tags in one lane row
     - 4 *
     - 7 *
     -
     -
   * - third tile (gearbox shape slot or tile command reused)
     - 6
     - 15
     - 9
     - 11
   * - full input buffer
     -
     -
     - 10
     - 7 *

So at 96 lanes the gearbox run includes a packing change between the tags, a
full queue and the skid, but not the third tile. The decoder run at 24 lanes
includes a full input buffer and a packing change between the tags, and the
one at 96 lanes only the first pushes of the first tiles. A gearbox run at
96 lanes to depth 7 was stopped after 12 minutes in step 6, and a decoder
run at 96 lanes to depth 8 after 7 minutes in step 7. The third tile, and
with it a full reuse cycle, lies beyond every decoder and gearbox run, so
those parts are checked in full only by the simulation assertions above.

Tile buffer proof
-----------------

The tile buffer proof (``formal/tilebuf``) checks that each lane row of a
tile reaches the array exactly once per token pass and in order, with the
replay for batch above 1 and the quarter passes at 24 lanes. The harness
builds ``prs_lut_ctrl`` with ``prs_lut_tilebuf``, because the pass order is
set by the control. The write queue is a ``prs_gated_fifo``, so
``PRS_FORMAL`` gives it a single clock. The bank RAMs are replaced by a model
in the harness (``prs_ram_sp_formal.v``) whose read data is defined only in
the cycle after a read and is a free value on every other cycle.

The lane row is cut to three bits per quarter and the lane row index to
three bits, so a half holds up to eight lane rows. Tiles have 1 to 3 lane
rows and batch 1 or 2, in full slices of one row per lane row with row
scales. The fields that steer only the accumulators and the spans are fixed.
Lane rows, table completions and credits are free, with at most one table in
the spare copy and never more than 16 credits. The control is built without
correction entries, as in build D, and there is no flush. One lane row at an
arbitrary tile and row holds the value q + 1 in quarter q, and every other
lane row holds zero.

.. list-table::
   :header-rows: 1

   * - Property
     - Holds that
   * - ``a_read_data``
     - every read at s2 returns the tagged value of its quarter exactly when
       it is the tagged row, in the order tile, token pass, quarter, lane row
   * - ``a_read_quarter``
     - the quarter at s2 is the one that order expects
   * - ``a_read_written``
     - no lane row is read before the buffer accepted it

A row read twice, skipped, read from the wrong half or quarter, or read from
a RAM port off its read cycle shows up in ``a_read_data`` for some choice of
the tagged row. In simulation, ``prs_lut_tilebuf_order_chk`` (bound to
``prs_lut`` next to the tile buffer's own checker) follows one tracked lane
row per tile, drawn from an LFSR, with the same order
(``tilebuf_write_order``, ``tilebuf_read_order``, ``tilebuf_read_quarter``,
``tilebuf_tracked_row``).

.. list-table::
   :header-rows: 1

   * - Task (``make -C formal/tilebuf``)
     - Quarters
     - Depth
     - Result
     - Time
   * - ``bmc_q1``
     - 1
     - 16
     - pass
     - 75 s
   * - ``bmc_q4``
     - 4
     - 26
     - pass
     - 262 s

With one quarter the cover run (``cover_q1``) reaches a bank conflict at
step 6, the tagged row in a replayed pass at step 8 and in the third tile,
which reuses the first half, at step 12, so depth 16 covers a full reuse
cycle of the halves. With four quarters (``cover_q4``) the tagged row is read
in its last quarter of the first token pass at step 25, so depth 26 covers
the four quarter passes of one token. That cover run was stopped at step 25
before it reached a replayed pass, so the four-quarter run covers neither a
replay nor the reuse of a half. PDR (``abc pdr``) on the one-quarter harness
was stopped after 14 minutes without a result.

The times were measured with ``make -C formal/dec`` and ``make -C
formal/tilebuf`` on the shared machine at a load average between 9 and 21 on
eight cores. A failed assertion, an engine error or a time-out makes sby exit
non-zero, which fails ``make formal``.

As a check that these runs can fail, one fault per harness was planted in a
copy of the tree. They are not rows of the planted test bug table.

- The gearbox places every lane from the head of its queue, ignoring the
  lanes a packed lane third skips (``head`` for ``shifted`` in the lane
  placement). ``gearbox_bmc_l96`` fails ``a_tag1_placed`` at step 4.
- The decoder pushes a full sub-beat count on the last beat of a tile
  (``sub_count`` without the ``sub_end`` case). ``front_bmc_l96`` fails
  ``a_push_count`` at step 6.
- The tile buffer selects the other bank at s2. ``bmc_q1`` fails at step 7.
  Sby could not write the trace of this run, so the failed property was not
  read from it.

The first and third faults were also planted in copies for the unit
testbenches at 96 lanes. In the decoder testbench ``symbol_first_placed``
stops ``sweep_two_bit`` at 6,396 ns, and in the array testbench
``tilebuf_tracked_row`` stops the first test at 440 ns. At 24 lanes the tile
buffer reads through the quarter select, which the bank fault does not
touch, and all 22 array tests passed with it.

Coverage
--------

Coverage is taken from the CI suites themselves, not from a second run.
``make test RTL_COVERAGE=1`` builds every simulator with Verilator's
``--coverage-line`` and ``--coverage-user``. Verilator 5.052 has no option of
its own for branches: line coverage also counts each arm of every ``if`` and
``?:`` as a branch point, and these are the branch figures below. Toggle
coverage (``--coverage-toggle``) is not collected. The counters need
``-Wno-SIDEEFFECT`` too, because a checker function called inside an
assertion then carries a counter.

With ``RTL_COVERAGE=1`` the top-level models are built in
``build/coverage/tb`` instead of ``build/tb``, because a model is not rebuilt
when only its flags change. Each top-level test writes its data beside its
result and each unit testbench model writes ``coverage.dat`` in its own build
folder. ``make coverage`` (``dv/coverage_report.py``) reads the data of that
run without simulating again, merges it per build with every instance of a
module together, and prints lines and branches per file and per unit of
``rtl/``. It fails when:

- lines or branches of build D or build R at 96 lanes are below 90 %,
- a test or unit model of the run left no data file, or a line of the data
  cannot be parsed,
- a cover point is hit in neither build and is not listed as known,
- a waiver matches no point, or a cover point listed as not hit was hit.

Test results are judged by ``make test`` itself. The data sets of each build
are:

.. list-table::
   :header-rows: 1

   * - Build
     - Top-level data
     - Unit testbench models
   * - D
     - ``r0_l96``, the whole suite and the reset tests at ``SEEDS``
     - ``act``, ``dec``, ``dq``, ``lut``, ``tbl`` and ``wf``, 96 lanes,
       ``BUILD_R`` = 0
   * - R
     - ``r1_l96``, ``R96_TESTS``
     - ``act``, ``cor``, ``dec``, ``dq``, ``lut``, ``tbl`` and ``wf``,
       96 lanes, ``BUILD_R`` = 1

The weight fetch and the activation unit have no build R logic, so their one
model counts in both builds. The 24-lane models are reported too, for
information only. Code of the other build's generate branches and code under
``PRS_FORMAL`` is not elaborated and has no points.

Exclusions
~~~~~~~~~~

``dv/coverage_waivers.txt`` holds one exclusion per line with its reason.
Only code that cannot run in a shipped build is waived. The three functions
below only size parameters and generate loops, so Verilator folds them at
elaboration and their bodies never run:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Function
   * - ``prs_fifo.v``
     - 19 to 28
     - ``clog2``
   * - ``prs_dec_meta.v``
     - 36 to 49
     - ``holds_entry``
   * - ``prs_lut_tree.v``
     - 14 to 40
     - ``operands_at``, ``layer_count``

The same file lists the cover points known not to be hit in either build,
each with its reason (``cover <label> <reason>``). A cover property that only
24 lanes elaborate has no point in either build and must be listed too.

Measured coverage
~~~~~~~~~~~~~~~~~

A clean-clone ``.ci/run`` of the current tree ran the CI suites with
``RTL_COVERAGE=1``: build D at 96 lanes (67 passed, 3 listed), the seed
suites, build R at 96 lanes (38 passed), both 24-lane subsets and every unit
testbench. ``make coverage`` then gave:

.. list-table:: ``make coverage`` on the CI run
   :header-rows: 1

   * - Data
     - Lines
     - Branches
   * - build D, 96 lanes
     - 99.4 % (3,104 of 3,123)
     - 96.4 % (910 of 944)
   * - build R, 96 lanes
     - 98.0 % (3,456 of 3,526)
     - 96.6 % (1,055 of 1,092)
   * - 24 lanes, not gated
     - 98.5 % (3,527 of 3,580)
     - 98.3 % (1,101 of 1,120)

In build R the uncovered code is mostly the sequencer's descriptor checks
and its failed record write, which only build D's suite exercises, and in
build D the offset and residual paths of the decoder, which build D never
takes. ``build/coverage/uncovered_D.txt`` and ``uncovered_R.txt`` list every
line and branch not hit.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties of
``prs_top_cov`` (``dv/checkers/prs_top_cov.sv``), bound to ``prs_top``. Job
fields are taken from the completing job's record when its success record is
acknowledged, error codes when ERR_CODE is set (so 0x31 counts too), and
reset points from the cycle before ``rst_n`` is first seen low, after the
first reset of a run. Reordering is judged from the weight port alone: each
ID keeps the issue order of its bursts, and a beat is reordered when another
ID holds an older burst. Verilator ignores ``binsof`` and returns 0 from
``get_coverage()``, so the hits are read from the data files. A point counts
as hit when either build hits it.

.. list-table:: ``make coverage``, hits of ``prs_top_cov``
   :header-rows: 1

   * - Cover point
     - Condition
     - Build D
     - Build R
   * - ``c_pack_two_bit``, ``c_pack_five_trit``, ``c_pack_three_of_four``
     - a job of that packing completes
     - 169, 69, 56
     - 110, 35, 30
   * - ``c_scale_tensor``, ``c_scale_row``, ``c_scale_group``
     - a job of that scale mode completes
     - 60, 179, 55
     - 48, 68, 59
   * - ``c_batch_one``, ``c_batch_middle``, ``c_batch_eight``
     - a job of batch 1, 2 to 7 or 8 completes
     - 161, 84, 49
     - 108, 58, 9
   * - ``c_k_min``, ``c_k_middle``, ``c_k_max``
     - K = 128, between, 32,768
     - 41, 207, 46
     - 26, 139, 10
   * - ``c_n_min``, ``c_n_middle``, ``c_n_max``
     - N = 1, between, 65,536
     - 11, 282, 1
     - 12, 162, 1
   * - ``c_error_*`` (0x01 to 0x24, 0x30, 0x31)
     - ERR_CODE set to that code
     - every code, 2 to 8 each
     - 0x20 to 0x24 and 0x30 once each, the rest 0
   * - ``c_error_w_res_index``, ``c_error_w_res_nan``
     - codes 0x25 and 0x26, build R only
     - none
     - 4, 2
   * - ``c_reset_idle``
     - reset with no job and nothing outstanding
     - 15
     - 0
   * - ``c_reset_bursts_out``, ``c_reset_sixteen_bursts``
     - reset mid-job with weight bursts out, or with 16 out
     - 9, 8
     - 2, 2
   * - ``c_reset_writes_out``, ``c_reset_act_reads``
     - reset with output writes or activation reads out
     - 1, 2
     - 0, 0
   * - ``c_reset_weight_error``
     - reset with bursts out after a weight error response
     - 1
     - 0
   * - ``c_reset_error_drain``
     - reset while the sequencer drains after an error
     - 0
     - 0
   * - ``c_reset_first_access``
     - a register request while the synchronizer holds the block
     - 30
     - 0
   * - ``c_weight_reordered``, ``c_weight_interleaved``
     - a weight beat overtakes an older burst, or switches ID mid-burst
     - 140,711, 130,623
     - 122,949, 113,046
   * - ``c_weight_sixteen_out``
     - 16 weight bursts outstanding
     - 284,934
     - 94,757
   * - ``c_dec_input_full``
     - the decoder's input buffer holds two beats
     - 1,961,889
     - 312,205
   * - ``c_act_buffer_full``
     - a quantize read waits for room in the quantize buffer
     - 0
     - 0
   * - ``c_abort_full_buffers``
     - an activation read error with both buffers full
     - 0
     - 0
   * - ``c_replay``, ``c_replay_eighth_token``
     - a lane row enters for token 1 or later, or for token 7
     - 158,541, 16,502
     - 71,840, 2,919

The hit counts above are of an earlier run, on the tree before the RAM and
clock gate models changed. In the CI run of the current tree every point was
hit in build D or build R except the five below, which are listed in
``dv/coverage_waivers.txt``:

- ``c_act_buffer_full`` and ``c_abort_full_buffers``.
  ``test_error_abort_full_buffers`` infers a full quantize buffer from port
  timing, but the room check of the activation fetch never held a quantize
  read in it, so its reads were slowed by another limit.
- ``c_reset_error_drain``. ``test_reset_error_drain`` resets with bursts out
  after the faulted weight beat (``c_reset_weight_error``), before the
  sequencer requests its flush.
- ``c_span_return`` of ``prs_dq_chk``, whose signal is tied low at 96 lanes.
- ``c_pair_prefetch`` of ``prs_dq_chk``. In every run the lower word of a
  straddling per-group operation was still held from the operation before
  it, so the read ahead of such an operation never happened.

The two buffer points were first defined on the quantize buffer's own count,
which never fills because every read reserves its room. They were redefined
after the build D suite had run, so in build D only
``test_error_abort_full_buffers`` and ``test_reset_error_drain`` ran with the
present definitions, on a rebuilt model. ``c_reset_weight_error`` was added at
the same time and comes from those two tests too.

Cost of the counters
~~~~~~~~~~~~~~~~~~~~

Each pair below ran one test on the 96-lane build D model with counters and
on one built without them from the same tree, both at once, while other jobs
kept the machine's load average at 15 to 25 on eight cores. The times are
cocotb's wall time of the test.

.. list-table:: Simulation time with and without counters
   :header-rows: 1

   * - Test
     - Without (s)
     - With (s)
     - Ratio
   * - ``test_target_batch8``
     - 59.4
     - 83.1
     - 1.40
   * - ``test_error_fields_c``
     - 138.0
     - 187.4
     - 1.36
   * - ``test_worst_accumulator``
     - 37.8
     - 47.9
     - 1.27
   * - ``test_k_range``
     - 7.6
     - 8.6
     - 1.13
   * - ``test_batch``
     - 3.3
     - 6.0
     - 1.79
   * - The five together
     - 246.2
     - 333.0
     - 1.35

The model with counters took 374 s to build with two jobs from a cold
compiler cache, and 451 s again after the cover checker changed. The model
without them took 133 s, probably with objects of other builds in the cache,
so these three are not a like-for-like build comparison. The build D suite
with counters took 2,422 s on two jobs. ``make coverage`` reads the data of
both builds in about 4 s.

The CI command with ``RTL_COVERAGE=1`` took 3,131 s on eight cores that
layout, synthesis and gate-level runs shared (load average about 15). It was
not timed on an idle machine or on two cores.

Gate-level tests
----------------

``make gate`` runs the synthesized netlist of the 24-lane build D engine
(``make synth LANES=24``) in Icarus with cocotb, outside CI. It synthesizes
again first when the netlist is older than the RTL. The cells come from the
platform's RVT models, read where the flow keeps them, and the SRAM macros
from our own ``dv/gate/fakeram7_256x256.v``, whose read data is valid only
in the cycle after a read and X on every other cycle, writes included. The
testbench imports the top-level environment and the transaction model.

- ``test_gate_two_bit_job`` runs one batch-1 two-bit job (K = 384, N = 32,
  per-row scales) from the ring to its BF16 outputs and checks the whole
  memory image, the completion record, every register and the interrupt
  against the model, and every output against the float64 reference.
- ``test_gate_reset_from_x`` starts with every flop at X, holds ``rst_n`` low
  for eight cycles and then watches 400 cycles. Every AXI ready and valid
  output and ``irq`` must be 0 or 1 one picosecond after every clock edge,
  and every ready and valid output must be low while ``rst_n`` is low.

On the netlist of the current tree (211,710 instances) both tests passed,
the job in 179 s and the reset test in 47 s. Icarus ignores the cells'
timing, so these runs check function and X behaviour, not timing. The reset
test was shown to fail on a copy of the netlist with the reset of the
``s_axil_wready`` flop tied off. On the netlist of the tree before the RAM
readers were fixed, the job test failed with X in every output byte, from
the 24-lane activation beat buffer using a RAM word after its read cycle.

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
- M22 gives a zero product of ``prs_dq_fmul`` an all-ones exponent. Every
  ``prs_dq_fmul`` in dequantize feeds ``prs_dq_bf16``, which tests zero on
  the significand alone. Proved on ``prs_dq_fmul`` driving ``prs_dq_bf16``
  (``dv/mutants/eqy/M22.eqy``). The same proof with the zero's sign also
  flipped fails, as it should.
- M35 is not drawn. It was placed by hand in the 24-lane activation beat
  buffer, where it makes a group use the RAM output of an earlier read again
  instead of its copy, to show that the tests find a reader that relies on a
  hold of the RAM read port. The activation testbench's q-byte check kills
  it.
