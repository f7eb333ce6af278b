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

Every test that runs jobs also checks the order of the data port's
handshakes. Output bursts of a row block must follow every write response of the earlier row blocks,
a completion record must follow its job's output responses, and records must
come in ring order. An error record must wait until every outstanding
transaction has finished. A RING_DONE value needs its record written, and
each rise of irq needs a record response. A burst that touches the outputs
of two jobs is left to the memory compare, and the RING_DONE check looks
only at the slot before the value read.

Unit testbenches (``dv/unit``) exist for the weight fetch, the decoder, the
activation unit, the table builder, the array, the correction unit and
dequantize. Each one whose unit takes ``LANES`` runs at both widths, and the
weight fetch testbench runs once because its unit has no ``LANES``
parameter. The sequencer is tested at the top
level only. The reset tests also run at four more seeds (``SEEDS`` in the
``Makefile``). A seed changes the simulator's random initial values and the
undefined read data of the RAM models. The top-level tests draw their jobs,
port stalls and reset points from generators seeded by a number fixed in
each test, so these are the same at every seed. The exception is
``test_random_jobs``, which draws everything from ``SEED`` (see Test plan,
Random).

Every unit testbench changes its inputs at a random point of each cycle,
after the rising edge in either the high or the low phase but never on an
edge, because the clock gate model is a transparent-low latch and a unit
must take inputs that settle at any time before the next rising edge. The
drive points come from a generator seeded from the test's seed
(``COCOTB_RANDOM_SEED``, set from ``SEED`` by each Makefile), which is logged
at the start of every test.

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
       (scales over 2^-20 to 2^20), ``test_scale_per_group_small_term`` (a
       2^-10 group term between 2^40 and 2^15 terms that later groups cancel,
       so y must be 0x3a80), ``test_scale_per_group_wide_random`` (group
       scales over 2^-60 to 2^60 with cancelling groups, on sparse rows whose
       float64 sum in ascending K is exact, so each output must also equal
       the rounded exact sum), ``test_batch_limits``,
       ``test_fields_at_limits_accepted``, and under ``PRS_LONG=1``
       ``test_long_range_ends`` and ``test_long_n_batches``
   * - Job flow
     - ``test_mixed_packings_queued``, ``test_ring_wrap``,
       ``test_fence_chain``, ``test_backpressure``,
       ``test_batch_change_queued``, ``test_scratchpad_wait``,
       ``test_packing_batch_reorder`` (eight jobs changing packing, batch and
       scale mode back to back, with RVALID withheld on 30 % of cycles and
       IDs reordered), ``test_group_k_32768_array_idle`` (reports the array's
       idle cycles in a per-group job), ``test_scratchpad_odd_then_full``,
       ``test_scratchpad_exact_fill`` and ``test_scratchpad_odd_sweep`` (a
       job's last word next to a live job's first word, see "Scratchpad
       boundaries"), ``test_fence_response_latency`` (a FENCE job on an
       earlier job's outputs, with every write response held 200 cycles),
       ``test_ring_writes_clear_indices``, ``test_backpressure_released``
       (data port backpressure set and then removed in a running job)
   * - Random
     - ``test_random_jobs`` draws a queue of ``PRS_RANDOM_JOBS`` jobs (24 by
       default) from ``SEED``, through a ring of 3 to 12 slots filled several
       times. Packings change between jobs, K and N lean to the ends of their
       ranges, batch runs 1 to 8, every scale mode is used, FENCE jobs
       sometimes read the previous job's outputs, and build R adds offsets
       and residuals. Weight latency, RVALID stalls, ID reordering, data port
       backpressure and write response delay are drawn per queue. About one
       job in eight carries one error of thirteen kinds, and each abort is
       followed by RESUME. CI runs it at the default seed on every model.
       Outside CI, seeds 1 to 16 at 24 lanes and 1 to 3 and 11 at 96 lanes
       ran in both builds. Seed 12 in build R at 24 lanes found the hang
       of design review row CR-36 and passes since its fix, and every other
       run passed
   * - Activations
     - ``test_activation_corners``, ``test_activation_directed``,
       ``test_quantize_buffer_full`` (quantize reads outstanding past the room
       of the activation unit's buffer, with the data port paced), and the
       activation unit's ``test_tie_case``, ``test_absmax_range``,
       ``test_job_end_word`` (a job of B * K = 65,536 placed after a job that
       ended inside a word, read only once it is all written) and
       ``test_ring_exactly_full`` (two jobs whose B * K sum to 65,536 after
       such a job, the older read only once the younger is written)
   * - Registers
     - ``test_registers``, ``test_registers_same_cycle``,
       ``test_irq_clear_meets_set``, ``test_resume_not_halted``,
       ``test_doorbell_during_descriptor_read``, ``test_error_ring_access``,
       ``test_register_gapped_strobes``, ``test_register_read_while_b_held``,
       ``test_irq_flag_mix``
   * - Errors
     - ``test_error_illegal_code``, ``test_error_descriptor_field``,
       ``test_error_weight_slverr``, ``test_error_stream_length``,
       ``test_error_activation``, ``test_error_output_write``,
       ``test_error_abort_frees_scratchpad``,
       ``test_error_write_then_next_job``, ``test_error_last_tile_held``,
       ``test_error_write_holds_next_block``, ``test_error_first_in_order``,
       ``test_error_record_write_after_field_error``,
       ``test_error_record_write_job_behind`` (SLVERR on a record with the
       next job already running), ``test_error_write_after_resume``, and in
       ``test_errors.py`` streams that end exactly at a tile's end
       (``test_error_short_at_block_end``, cut after row block 0 of a one-slice
       job, whose outputs must be written and answered before the 0x22
       record, after the first tile of a row block, and after the last tile
       of row block 0 in a three-slice job), ``test_error_short_cut_sweep``
       (18 fixed jobs over every packing and scale mode, batch 1 to 8 and
       one to three row blocks and slices, cut at a row block's end, at a
       tile's end inside a row block, one beat into a tile's scale, offset,
       residual or weight part, and inside the last tile, the written row
       blocks derived from the layout), every descriptor code
       (``test_error_fields_a`` to ``_c``) with values just past each limit,
       values whose set bits lie above a narrower field (BATCH 0x11, N
       0x8000_0001, K 0x0001_0080), reserved fields with only bit 0, bit 31
       (at 0x1C) or bit 0, 32 or 63 (at 0x38) set, and strides that are not
       a multiple of 64 in a batch-1 job, SLVERR and DECERR on each
       access, a weight error with 15 other bursts in flight in the current
       and the next job, non-finite activations and scales, illegal codes and
       stream lengths, an error found early in the next job, several errors
       in one job, and an activation read error while the decoder's input
       buffer and the quantizer's beat buffer are full
       (``test_error_abort_full_buffers``, whose two cases both run to their
       outcome checks, a case whose buffers were not both full being reported
       after the last, and ``test_error_abort_full_buffers_paced`` with the
       data port paced in the quantize pass). After every abort in these tests RESUME runs a job with
       B * K = 65,536 (two rows, batch 2, 8 or 4), which completes only if
       the abort freed the whole scratchpad. The descriptor checks of
       ``test_error_fields_a`` to ``_c`` are each followed by such a job too
   * - Reset
     - ``test_reset_mid_job``, ``test_reset_mid_output_writes``,
       ``test_reset_first_cycle_access``, ``test_reset_sixteen_bursts``,
       ``test_reset_error_drain``, ``test_reset_activation_loading``,
       ``test_reset_drain_sweep`` (six resets across the drain after a weight
       SLVERR, each followed by a register check and a new job). Before each
       reset that follows an error, ``test_reset_error_drain`` and
       ``test_reset_drain_sweep`` check that no output burst was issued over
       the rows from the failing row block on, in the failing job or a later
       one, and that no byte there changed in memory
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
       double rounding, per-group sums with scales over 2^-60 to 2^60 on
       rows whose float64 sum of every term is exact, with each set of
       AFFINE and RESIDUALS at batch 1 and 3 (``test_r_scale_per_group_wide``,
       outputs equal to the rounded exact sum from an independent decode),
       flags clear against build D, errors 0x25 and 0x26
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
       unbounded through the weight fetch and the tile buffer at reduced
       sizes and through the decoder and the gearbox), ``make model`` (reorder and tile buffer
       protocols)

Scratchpad boundaries
---------------------

Each job holds B * K bytes of the 64 KiB scratchpad ring rounded up to whole
32-byte words, and its region starts on a word boundary. The writer writes
whole words, so a job's last word also carries bytes past its B * K. The tests
in ``dv/tb/test_scratchpad.py`` place a job's last word directly in front of
the first word of a job that is still in use, and check that the live job's
values survive.

Most rounds queue three jobs. The regions of the middle and last jobs add up
to exactly 65,536 bytes, so the last job fits only once the lead job is freed,
and its region ends where the middle job's region begins. The sizes are also
chosen so that, had the jobs been packed byte after byte, the last job would
end a few bytes short of the middle job's first value and inside the same
word. The test checks this arithmetic before each round.

The middle job must read its first slice again after the last job's
activations were written, or a wrong write goes unseen. It therefore has two
row blocks, and the test checks from the ports that row block 1 came late
enough. The weight request of the tile two ahead of its slice-0 tile must come
more than 2,048 cycles after the last job's last activation read. A round that
does not reach its case fails. Every output of every job is compared with the
transaction model, and on a difference the test logs the job, the tokens, the
first and last row and the first value seen against the model's.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs (B * K, N)
     - Packed, the last job would end
   * - ``test_scratchpad_odd_then_full``
     - 144 (N = 8), then batch 2 at K = 32,768 (N = 512), whose region wraps
       onto its own first word
     - in its own first word, over the first 16 values of token 0
   * - ``test_scratchpad_exact_fill``
     - from byte 0, 144 (N = 8), 11,000 (N = 300) and batch 2 at K = 27,264
       (N = 8), then 137 (N = 4), batch 2 at K = 6,700 (N = 300) and batch 8
       at K = 6,515 (N = 6)
     - 8 bytes short of the middle job, then 16 bytes short with one byte in
       the middle job's first word
   * - ``test_scratchpad_odd_sweep``
     - three rounds from seed 1030 with no reset between, each a lead job of
       batch 1 to 4 at K = 128 to 750, a middle job of batch 1 at K = 11,000
       to 12,500 or batch 2 at K = 6,400 to 7,300 with N = 257 to 300, and a
       last job that fills the ring against it, no B * K a multiple of 32
     - 2 to 16 bytes short of the middle job, inside its first word

The case margin is smallest at 96 lanes. There the gating weight request of
``test_scratchpad_exact_fill`` came 3,450 and 3,572 cycles after the last
activation read, and that of ``test_scratchpad_odd_sweep`` 3,577 to 4,448
cycles after it. At 24 lanes every round had more than 17,000 cycles
(``make -C dv/tb LANES=96`` and ``LANES=24`` with
``TESTS="test_scratchpad_odd_then_full test_scratchpad_exact_fill
test_scratchpad_odd_sweep"``).

On the RTL before regions were rounded to words, each of the three tests
failed at both widths with wrong outputs in token 0 of row block 1 of the job
whose first word was overwritten.

Weight fetch proof
------------------

``make formal`` proves on the RTL that the weight fetch loses, duplicates and
reorders no beat. The harness (``formal/wf``) builds ``prs_wf`` with a data
path two bits wide and a smaller reorder buffer than the shipped one. It is
read with ``PRS_FORMAL`` defined, so each ``prs_gated_reg`` is a flop with an
enable and each bank RAM returns a free value on every cycle without a read.
The same harness runs at the sizes below, each a task of
``formal/wf/prs_wf.sby``. Every size keeps twice as many slots as bursts in
flight, as the design does, so a slot is used again every ``SLOTS`` bursts
and slot reuse happens inside every proof.

.. list-table::
   :header-rows: 1

   * - Tasks
     - IDs
     - Slots
     - Bursts in flight
     - Beats per burst
     - Job length
   * - ``prove``, ``cover``, ``live``, ``cover_live``
     - 2
     - 4
     - 2
     - 2
     - 1 to 7 beats
   * - ``prove_wide``, ``cover_wide``
     - 4
     - 8
     - 4
     - 4
     - 1 to 7 beats
   * - ``prove_slots16``
     - 4
     - 16
     - 8
     - 4
     - 1 to 7 beats
   * - ``prove_beats8``
     - 4
     - 8
     - 4
     - 8
     - 1 to 15 beats
   * - ``prove_slots16_beats8``
     - 4
     - 16
     - 8
     - 8
     - 1 to 15 beats
   * - ``prove_slots32``
     - 4
     - 32
     - 16
     - 4
     - 1 to 7 beats
   * - ``prove_shipped``
     - 4
     - 32
     - 16
     - 16
     - 1 to 31 beats

The read port is a free responder: each ID returns its bursts in order with
the lengths requested, beats of different IDs interleave freely and RRESP is
free. Jobs have free addresses and the lengths in the table, so a job can
start anywhere inside a burst-sized block and its bursts take every length
from one beat to a full burst. The decoder's ready is free, and a flush comes
only while the weight fetch is idle during a flush request.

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
properties. The bounded wait check below covers a part of this, and the
rest is left to the testbenches' cycle watchdogs.

Invariants
~~~~~~~~~~

The proof is k-induction at depth 3. Invariants of the reorder buffer, the
output queue and the tags (``prs_wf_rob_invariants.svh`` and the queue
section of ``prs_wf_formal.sv``) make the properties inductive, and each
invariant is proved as an assertion in the same run. They take the harness
parameters, so one set serves every size, provided that each ID owns a power
of two of slots and at least two. They describe the two-entry skids. Among
them:

- the busy slots run from the drain slot to the issue slot
  (``i_busy_window``, ``i_slots``),
- the pending slots of an ID are the laps from the one taking its beats, as
  many as its bursts open on the port, waiting in the read address register
  or ending in s1 (``i_pend_window``, ``i_pend_count``), and each burst open
  on the port has the length the slot holds (``i_open_lengths``),
- every beat that has arrived and not been drained is held exactly once, in
  s2, in its bank's skid or in its bank word, with the data and error bit
  of its tag (``i_s2_live``, ``i_skid_live``, ``i_skid_data``,
  ``i_ram_data``, ``i_err_held``),
- the tags sit in drain order, and a tag still on the port lies in a burst
  its ID has not finished (``i_tag_order``, ``i_first_requested``,
  ``i_second_requested``).

The harness reads the arrays of ``prs_wf_rob`` and the words of
``prs_ram_sp`` through bound views (``prs_wf_views.sv``), because the tool
cannot name a memory across the hierarchy. PDR (``abc pdr``) on earlier forms
of this harness without the invariants proved no property in runs of 3 to 10
minutes, so the invariants are written out.

``prove`` and ``cover`` run on yices as before. The larger sizes and the
bounded wait tasks run on bitwuzla, because on yices ``prove_wide`` stopped
at the 600 s limit in the induction step (585 s of CPU time) and ``live``
took 247 s.

Bounded wait
~~~~~~~~~~~~

The task ``live`` adds a latency bound at the small size (``PRS_WF_LIVE``).
The decoder is ready on every cycle, there is no flush request, and the port
returns a beat on every cycle on which one of its bursts is open, in any ID
order. Under these assumptions ``a_first_leaves`` asserts that the first
tagged beat leaves at most 9 cycles after its R handshake. It is a safety
property with an explicit bound, checked by BMC to depth 24 without the
invariants, so it holds for every trace of 24 cycles from reset and is not
an unbounded proof.

The fastest path is 5 cycles: s1, s2 with the bank write, the drain read,
the read stage and the output queue. A beat can also wait for older bursts on
other IDs. As we read the RTL, the port can hold back an older burst only
while it has another burst open, and with two bursts in flight the next burst
is issued at least two cycles after one completes, so the wait stays short.
The bound of 9 cycles is the longest wait we
found: ``cover_live`` reaches a tagged beat still waiting 9 cycles after its
handshake (``c_wait_bound``), so the bound is tight, and ``live`` shows that
no beat waits longer in 24 cycles. The bound holds only for a port and a
decoder that never pause, and it was not checked at the wider sizes.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
     - Time
   * - ``prove``
     - ``smtbmc yices``, k-induction
     - 3
     - pass, unbounded
     - 16 s
   * - ``cover``
     - ``smtbmc yices``
     - 30
     - ``c_reused_slot_drained`` reached at step 19: the second tagged beat
       leaves from a slot that held an earlier burst, and
       ``c_last_entry_drained`` at step 14
     - 22 s
   * - ``prove_wide``
     - ``smtbmc bitwuzla``, k-induction
     - 3
     - pass, unbounded
     - 11 s
   * - ``cover_wide``
     - ``smtbmc bitwuzla``
     - 30
     - ``c_last_entry_drained`` reached at step 20: the second tagged beat
       is the last beat of a full burst on ID 3
     - 92 s
   * - ``prove_slots16``
     - ``smtbmc bitwuzla``, k-induction
     - 3
     - pass, unbounded
     - 52 s
   * - ``prove_beats8``
     - ``smtbmc bitwuzla``, k-induction
     - 3
     - pass, unbounded
     - 21 s
   * - ``prove_slots16_beats8``
     - ``smtbmc bitwuzla``, k-induction
     - 3
     - pass, unbounded
     - 80 s
   * - ``live``
     - ``smtbmc bitwuzla``, BMC
     - 24
     - pass, bounded to 24 cycles
     - 31 s
   * - ``cover_live``
     - ``smtbmc bitwuzla``
     - 22
     - ``c_wait_bound`` reached at step 16
     - 48 s
   * - ``prove_slots32``
     - ``smtbmc bitwuzla``, k-induction
     - 3
     - pass, unbounded
     - 236 s
   * - ``prove_shipped``
     - ``smtbmc bitwuzla``, k-induction
     - 3
     - fail: base case passed, induction step stopped at the 600 s limit
       without a result
     - 600 s

``make formal`` runs every task above but the last two, which take too long
for CI. ``prove_slots32`` has the shipped slots and bursts in flight with
4-beat bursts and runs in ``make -C formal/wf long``. ``prove_shipped`` runs
in ``make -C formal/wf shipped`` and fails there by its time-out, so no proof
covers the shipped sizes, although the RTL is the same parameterized code. Each task stops at 600 s, and a failed assertion, a
failed induction step, an unreached cover, an undecided result or the time
limit makes sby exit non-zero, which fails the target.

The times were measured by running each task of ``make -C formal/wf`` with
sby, two tasks at a time, on the shared machine at a load average of 9 to 12
on eight cores. ``prove_shipped`` was run on an earlier state of the harness
that differs only in its cover and bounded wait sections, which a proof does
not build. Before the sizes were added, ``prove`` and ``cover`` passed on the
two-entry skids with the earlier harness in 20 s and 76 s, the cover at the
same step.

``cover_wide`` leaves out the reuse cover (``PRS_WF_NO_REUSE_COVER``). With
it, a run had reached step 23 without it after 390 s and was stopped, and one
without the invariants had reached step 22 after 155 s and was stopped. Slot
reuse at the wider sizes is therefore shown by the induction only, not by a
cover trace.

As a check that the proofs can fail, faults were planted one at a time in
copies of the tree. They are deliberate test bugs, not rows of the planted
test bug table. The tasks ``bmc`` and ``bmc_wide`` (BMC to depth 20) build
the harness without its invariants (``PRS_WF_NO_INVARIANTS``), so that a
fault shows in the properties themselves. They are not part of ``make
formal``. On the design as it is they pass in 168 s and 432 s.

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Outcome
   * - The drain reads a beat one place early (``<=`` for ``<`` in
       ``prs_wf_drain_arrived``).
     - ``bmc``
     - ``a_request_order`` and ``a_second_once`` fail at step 7
   * - The output queue's free entry loads on every cycle (``PRELOAD`` 2 in
       ``prs_wf_out``).
     - ``bmc``
     - ``a_first_once`` fails at step 14
   * - The skid match is tied low, so the drain can read a beat still in a
       skid.
     - ``prove``
     - undecided, the induction step fails ``i_skid_live`` and
       ``i_skid_data``
   * - A burst is issued into a slot that is still busy, so an undrained
       beat is overwritten on slot reuse (the busy check left out of
       ``prs_wf_issue``).
     - ``bmc_wide``, ``prove_wide``
     - ``a_error_with_beat`` and ``a_request_order`` fail at step 19, and
       the induction step fails ``i_open_lengths``, ``i_next_lap``,
       ``i_pend_count`` and ``i_port_place``
   * - The bank write address drops beat bit 1, so beats 0 and 2 of a burst
       share a word.
     - ``bmc_wide``, ``prove_wide``
     - ``a_error_with_beat`` and ``a_request_order`` fail at step 13, and
       the induction step fails ``i_ram_data``
   * - The R placement reads the lap counter of ID bit 0 only, so IDs 2 and
       3 share the laps of IDs 0 and 1.
     - ``bmc_wide``, ``prove_wide``
     - ``a_request_order`` fails at step 14, and the induction step fails
       ``i_pend_count``, ``i_port_place`` and ``i_stage1``
   * - The drain waits while any beat is in s2, not only its own.
     - ``live``, ``prove``
     - ``a_first_leaves`` fails at step 17, while ``prove`` still passes,
       since no beat is lost or reordered

The small size has neither a second beat bit nor upper ID bits, so only the
wider tasks can catch the bank address and lap counter faults. The drain
fault loses and reorders nothing, so only ``live`` catches it. An undecided
induction step is not a trace from reset, but it fails ``make formal``.

The early drain read was also planted in a copy for the weight fetch unit
testbench, on the tree with three-entry skids. With ``prs_wf_rob_chk`` left
out of the copy's checker list, so that its own assertions do not stop the
run first, ``a_nothing_unaccepted`` of ``prs_wf_chk`` failed in the first
test at 21 ns. That run was not repeated.

Skids
~~~~~

The bound checker of the reorder buffer asserts that a skid never takes a
beat while full without writing its oldest one (``a_skid_no_overflow``),
never pops while empty (``a_skid_no_underflow``), and that its held entries
run from the read pointer to the write pointer (``a_skid_ring``). The
two-entry skids were proved equal at the ports to the earlier three-entry
ones by an sby miter (``abc pdr``, no depth bound) at
4 slots, 2 IDs, 2-beat bursts and 2-bit data, where only bank 0 can fill. A
miter at 8 slots, 4 IDs and 4-beat bursts did not finish in 1,800 s. The
miter is not in the tree and was not run again.

``make model`` (rumur version 2025.02.02) was run after the skid change. The
reorder model explored 261,120 states and the tile buffer model 16,033
states, both without error, in about 10 s each. The models describe the
protocols and were not changed.

Decoder and gearbox proofs
---------------------------

``make formal`` also checks that the decoder's gearbox hands every accepted
weight group to the array in stream order, none lost or duplicated, across a
packing change. The decoder's input and metadata buffers are
``prs_gated_fifo`` instances, and the gearbox skid and the sub-rows after the
first are ``prs_gated_reg`` instances, so with ``PRS_FORMAL`` defined the
proof sees one clock and flops with enables.

Harnesses
~~~~~~~~~

We split the decoder in two harnesses in ``formal/dec``. The gearbox harness
(``prs_dec_gearbox_formal.sv``) drives ``prs_dec_gearbox`` with pushes of
decoded groups and checks the lane rows. The decoder harness
(``prs_dec_formal.sv``) drives ``prs_dec`` with tile commands and legal beats
and checks each push into the gearbox. In the decoder harness the gearbox is
replaced by a stand-in (``prs_dec_gearbox_free.v``) whose ready is a free
input on every cycle and which sends no lane rows. ``prs_dec`` reads nothing
of the gearbox but its ready, so the stand-in shows the decoder every ready
pattern the gearbox could show and more. What the gearbox harness assumes
about its pushes is what the decoder harness asserts:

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
decoder harness builds its own legal beats (``prs_dec_formal_beat.sv``), in
which every group is four zero trits except the two tagged groups. The first tag has +1 as its first trit and
the second -1. The gearbox harness feeds free values into the lanes past the
pushed count.

The tagged groups sit at arbitrary tile, row and group positions, the first
strictly before the second in stream order. The positions are harness inputs
held after reset, because ``read_slang`` drops the ``anyconst`` attribute.
The choice, its hold and its order assumption are in
``formal/include/prs_formal_track.svh``, which takes a list of positions,
each packed with its most significant field first so that unsigned order is
stream order. The tile buffer harness can use the same include.

The gearbox harness holds two more inputs in the same way for its induction:
a watched group (tile, row and group, inside its tile like the tags) and a
watched lane (0 to 95). They need no order and are held in the harness
itself.

Only the first trit of each group is observed. The widths stay at 512-bit
beats and 96 or 24 lanes, as ``LANES`` = 24 is the narrowest width the RTL
takes (``SUBS`` = 96 / ``LANES`` must fit the two-bit sub-row count). The
decoder is built as build D, so offset and residual beats are not part of
the proof.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Holds that
     - Checker assertion
   * - ``a_tag1_placed``, ``a_tag2_placed``
     - at every lane row taken, the lanes showing a tag are exactly the lane
       of that tag's group (row r at lane row r, or r / 3 in lane third
       r mod 3 when a row has 32 groups or fewer), and none outside it
     - ``symbol_first_placed``, ``symbol_second_placed``
   * - ``a_watch_placed``
     - at the lane row taken that holds the watched group, its lane shows the
       first tag, the second tag or no tag, as the group is the first
       tagged group, the second or neither
     - ``symbol_first_placed``, ``symbol_second_placed``
   * - ``a_lane_free``
     - at every lane row taken in which no group falls on the watched lane,
       that lane shows no tag
     - ``symbol_first_placed``, ``symbol_second_placed``
   * - ``a_tag_order``
     - the second tag never leaves before the first
     - ``symbol_order``
   * - ``a_row_from_tile``, ``a_row_tile_end``
     - a lane row belongs to a pushed tile, and its tile-end flag is set on
       the tile's last lane row only
     - ``lr_has_tile``, ``lr_count_exact``
   * - ``a_push_ready``, ``a_push_count``, ``a_push_first``,
       ``a_push_shape``, ``a_push_tags``
     - the push rules above, on the decoder
     - none, as the pushes are internal to ``prs_dec``
   * - ``a_status_clean``
     - no tile of the legal stream reports an error
     - none, ``status_clean`` checks only that a clean status has no
       location

``a_watch_placed`` and ``a_lane_free`` are the forms of ``a_tag1_placed``
and ``a_tag2_placed`` that the induction proves. Every lane of a lane row
either holds exactly one group of its tile or holds none. Because the watched
group and lane are arbitrary, the two properties hold for every group and
every lane, and together they give the tag lanes of every lane row exactly as
``a_tag1_placed`` and ``a_tag2_placed`` state them. The bounded runs and the
covers check ``a_tag1_placed`` and ``a_tag2_placed`` directly.

Because the tagged positions are arbitrary, a group that is lost, doubled or
moved shows up as a tag in a wrong lane or a missing tag for some choice of
positions. A group that never leaves because the decoder stalls is not
caught, since these are safety properties.

The checker ``prs_dec_chk`` runs the lane-row checks in simulation. Each tile
draws two positions from an LFSR, records the groups there while their beat
waits at the head of the input buffer, decoded from the packing rules in the
checker, and compares them with the lane rows. The groups are recorded at the
head rather than when the beat is taken, because with 24 lanes a lane row can
leave before the last sub-beat of its beat.

Gearbox induction
~~~~~~~~~~~~~~~~~

The gearbox properties are proved by k-induction (``smtbmc bitwuzla``, sby
depth 2) with strengthening invariants in ``prs_dec_gearbox_invariants.svh``.
The harness parameter ``STAGE`` splits them in five proofs. Each stage
assumes the facts of the stages before it, which is sound because those
stages show that every reachable state meets them.

.. list-table::
   :header-rows: 1

   * - Stage
     - Proves
     - Assumes
   * - 0, shape facts
     - the harness counters agree with the gearbox: tile count equals tiles
       started less tiles finished, the shape slots and their pointers hold
       the started tiles not yet finished, the registered need of the head
       sub-row and of the next shape, and neither need above ``LANES``
       (``i_need_range``), the rows left, the queue count equals the groups
       pushed less the groups taken (``i_queue_count``), and the tags and the
       watched group lie inside their tiles
     - the push rules
   * - 1, place facts
     - the watched group is in the queue exactly while the counts say so,
       at its stream position less the groups taken (``i_watch_place``), the
       offered lane row, the skid and the lane row being built are the next
       ones the harness counts (``i_row_position``, ``i_skid_behind``), and
       ``a_tag_order``, ``a_row_from_tile`` and ``a_row_tile_end``
     - stage 0
   * - 5, shift lemmas
     - a queue place that stays through a pop moves down by the pop and keeps
       its first trit (``l_shift_pop``), and a pushed lane lands at the kept
       count plus its lane (``l_shift_push``)
     - the push rules
   * - 2, queue fact
     - the queue place of the watched group holds its tag, or no tag when it
       is neither tagged group (``i_watch_queue``)
     - stages 0, 1 and 5
   * - 3, lane-row facts
     - the watched group shows its tag in its lane of the offered lane row,
       the skid and the sub-rows built so far, the watched lane shows no tag
       there where no group falls on it, and ``a_watch_placed`` and
       ``a_lane_free``
     - stages 0, 1 and 2

The induction and cover tasks give the solver the word-level model, and the
``abc`` tasks map it to single bits first. The queue place of the watched
group is a harness register, loaded with the count kept plus the group's
offset when the group is pushed and lowered by every pop, so each fact reads
one queue place and one lane. An earlier form of stage 2 stated the tag bits
of every queue place against a harness copy of the queue, and it did not
finish within the time limit at either width. Stage 4 has the whole-row checks
alone and is used for the bounded runs and the covers.

The shift lemmas hold in every state, not only in reachable ones, so stage 5
is an induction of depth 1 with no assumption beyond the harness's own, which
checks them on an arbitrary state. They take the shifters of the 192-place
queue out of stage 2. Without them the 96-lane queue stage passed in 526 s
on the current tree (it had stopped undecided at the 600 s limit in earlier
runs), and with them it takes under a minute.

Decoder induction
~~~~~~~~~~~~~~~~~

The decoder harness proves its push checks by k-induction as well
(``smtbmc bitwuzla``, sby depth 2), with invariants in
``prs_dec_invariants.svh``. The harness parameter ``INVARIANTS`` selects the
stage, and 0 builds the harness for the bounded runs and the covers.

The harness records each beat the decoder accepts beside the input buffer
entry it goes to: its stream place (tile, scale beat taken, weight beat
index) and the inputs of the beat builder (``prs_dec_formal_beat.sv``), the
module that builds the harness's legal beats. The word check then compares
the entry with a second builder on the recorded inputs, so the 512-bit
compare needs no reasoning about how the inputs were derived.

.. list-table::
   :header-rows: 1

   * - Stage
     - Proves
     - Assumes
   * - 1, control facts
     - the input buffer's pointers and count (``i_buffer``), the recorded
       places run from the decoder's place in the current tile to the
       stream's next beat, one step apart (``i_order``), each entry's
       recorded builder inputs are those of its place (``i_records``), the
       tile commands taken are the current tile, the next one and the tiles
       pushed (``i_tiles``), the current tile's registers hold its command
       (``i_cur_fields``), its groups and weight beats left, sub-beat and
       first flag agree with the groups pushed (``i_cur_progress``), the
       held next command is the last tile taken (``i_nxt``), every tile taken
       is legal (``i_tiles_legal``), and the stream's place is consistent
       (``i_stream``)
     - the data facts of the cycle before
   * - 2, data facts
     - each entry holds the beat its recorded inputs build (``i_words``),
       the decoder is neither stopped nor draining nor holding a short
       stream and its status code is clean (``i_clean``), and a beat at the
       head of the current tile raises no error (``i_no_error``)
     - the control facts of every cycle
   * - 3, push checks
     - ``a_push_ready``, ``a_push_count``, ``a_push_first``,
       ``a_push_shape``, ``a_push_tags`` and ``a_status_clean``
     - the control and data facts

Stage 1 leans only on earlier cycles of stage 2, so by induction over the
cycles every reachable state meets both sets of facts, and stage 3 then holds
on every reachable state. The invariants are written for ``BUILD_R`` = 0 and
no flush, as the harness is.

Results
~~~~~~~

Every task of both harnesses was first run again, unchanged, on the current
RTL, whose decoder buffers are ``prs_gated_fifo`` instances. All nineteen
passed, at the depths and cover steps recorded before, and the 96-lane queue
stage, which had stopped undecided at 600 s, passed in 526 s. The shift
lemmas, the need range and the decoder stages were then added, and the table
gives the results of the present harnesses. The earlier column is that rerun.

.. list-table::
   :header-rows: 1

   * - Task (``make -C formal/dec``)
     - LANES
     - Engine and mode
     - Depth
     - Result
     - Time
     - Earlier harness
   * - ``gearbox_shape_l96``
     - 96
     - ``smtbmc bitwuzla`` k-induction, stage 0
     - 2
     - pass, unbounded
     - 57 s
     - 47 s
   * - ``gearbox_shape_l24``
     - 24
     - ``smtbmc bitwuzla`` k-induction, stage 0
     - 2
     - pass, unbounded
     - 33 s
     - 44 s
   * - ``gearbox_place_l96``
     - 96
     - ``smtbmc bitwuzla`` k-induction, stage 1
     - 2
     - pass, unbounded
     - 74 s
     - 65 s
   * - ``gearbox_place_l24``
     - 24
     - ``smtbmc bitwuzla`` k-induction, stage 1
     - 2
     - pass, unbounded
     - 91 s
     - 78 s
   * - ``gearbox_shift_l96``
     - 96
     - ``smtbmc bitwuzla`` k-induction, stage 5
     - 1
     - pass, every state
     - 13 s
     - new
   * - ``gearbox_shift_l24``
     - 24
     - ``smtbmc bitwuzla`` k-induction, stage 5
     - 1
     - pass, every state
     - 3 s
     - new
   * - ``gearbox_queue_l96``
     - 96
     - ``smtbmc bitwuzla`` k-induction, stage 2
     - 2
     - pass, unbounded
     - 59 s
     - 526 s
   * - ``gearbox_queue_l24``
     - 24
     - ``smtbmc bitwuzla`` k-induction, stage 2
     - 2
     - pass, unbounded
     - 26 s
     - 48 s
   * - ``gearbox_rows_l96``
     - 96
     - ``smtbmc bitwuzla`` k-induction, stage 3
     - 2
     - pass, unbounded
     - 22 s
     - 40 s
   * - ``gearbox_rows_l24``
     - 24
     - ``smtbmc bitwuzla`` k-induction, stage 3
     - 2
     - pass, unbounded
     - 12 s
     - 31 s
   * - ``gearbox_bmc_l96``
     - 96
     - ``abc bmc3``, stage 4
     - 6
     - pass
     - 76 s
     - 145 s
   * - ``gearbox_bmc_l24``
     - 24
     - ``abc bmc3``, stage 4
     - 8
     - pass
     - 82 s
     - 72 s
   * - ``gearbox_cover_l96``
     - 96
     - ``smtbmc yices`` cover, stage 4
     - 24
     - every cover reached
     - 8 s
     - 8 s
   * - ``gearbox_cover_l24``
     - 24
     - ``smtbmc yices`` cover, stage 4
     - 24
     - every cover reached
     - 7 s
     - 6 s
   * - ``front_control_l96``
     - 96
     - ``smtbmc bitwuzla`` k-induction, stage 1
     - 2
     - pass, unbounded
     - 100 s
     - new
   * - ``front_control_l24``
     - 24
     - ``smtbmc bitwuzla`` k-induction, stage 1
     - 2
     - pass, unbounded
     - 111 s
     - new
   * - ``front_data_l96``
     - 96
     - ``smtbmc bitwuzla`` k-induction, stage 2
     - 2
     - pass, unbounded
     - 45 s
     - new
   * - ``front_data_l24``
     - 24
     - ``smtbmc bitwuzla`` k-induction, stage 2
     - 2
     - pass, unbounded
     - 45 s
     - new
   * - ``front_push_l96``
     - 96
     - ``smtbmc bitwuzla`` k-induction, stage 3
     - 2
     - pass, unbounded
     - 93 s
     - new
   * - ``front_push_l24``
     - 24
     - ``smtbmc bitwuzla`` k-induction, stage 3
     - 2
     - pass, unbounded
     - 45 s
     - new
   * - ``front_bmc_l96``
     - 96
     - ``abc bmc3``
     - 7
     - pass
     - 122 s
     - 142 s
   * - ``front_bmc_l24``
     - 24
     - ``abc bmc3``
     - 8
     - pass
     - 98 s
     - 112 s
   * - ``front_count_l96``
     - 96
     - ``smtbmc bitwuzla``, ``TAGS`` = 0
     - 11
     - pass
     - 58 s
     - 58 s
   * - ``front_count_l24``
     - 24
     - ``smtbmc bitwuzla``, ``TAGS`` = 0
     - 11
     - pass
     - 51 s
     - 56 s
   * - ``front_deep_l24``
     - 24
     - ``smtbmc bitwuzla``, ``MAX_ROWS`` = 1
     - 10
     - pass
     - 167 s
     - 190 s
   * - ``front_cover_l96``
     - 96
     - ``smtbmc yices`` cover
     - 16
     - every cover reached
     - 25 s
     - 27 s
   * - ``front_cover_l24``
     - 24
     - ``smtbmc yices`` cover
     - 16
     - every cover reached
     - 18 s
     - 14 s

A run to depth n checks steps 0 to n - 1. The induction tasks check the base
case to depth 2 and an induction step of one transition (sby depth 2), and
the shift lemmas an arbitrary state (sby depth 1). The ``front_count`` tasks
build the decoder harness with ``TAGS`` = 0, which leaves out
``a_push_tags`` and keeps every other decoder property. Each task stops at
600 s (``front_deep_l24`` at 1,200 s), and a failed induction step, a cover
not reached, an undecided result or the time limit makes sby exit non-zero,
which fails the target.

The times of the present harnesses were measured with ``make -C formal/dec
-j2`` and ``make -C formal/dec -j2 bounded`` under ``nice`` on the shared
machine at a load average between 12 and 14 on eight cores. The earlier
column was measured one task at a time beside one other proof, at a load
average between 6 and 9. ``make formal`` runs the tasks in ``CHECKS`` of
``formal/dec/Makefile``: every induction stage of both harnesses at both
widths, ``gearbox_bmc_l96``, and the decoder's ``front_bmc`` and
``front_count`` tasks at both widths. Together they took 1,234 s of task
time, and ``make -C formal/dec -j2`` took 631 s. No task of ``CHECKS`` took
more than 122 s. ``make -C formal/dec bounded`` runs ``gearbox_bmc_l24``,
``front_deep_l24`` and the cover tasks, outside CI.

Both proofs are unbounded at both widths, for streams of up to seven tiles
from reset, in which each gearbox shape slot is used three times or more and
the decoder's current and next tile registers are loaded again. The
harnesses count tiles from reset, so longer streams are not covered, but
neither unit keeps state of a tile beyond its shape slot or tile registers,
its queue or input buffer and the lane rows in flight. The bounded runs stay
in ``CHECKS`` as a check of the properties without the invariants. With the
induction they are no longer needed for the proof.

As a check that the proofs can fail, three faults were planted in copies of
the RTL. They are not rows of the planted test bug table.

- The gearbox keep mask one place short (``kept_short - 1``), so a push
  overwrites the last kept place. ``gearbox_shift_l96`` fails
  ``l_shift_pop`` in 8 s.
- The two-bit decode with the signs of codes 00 and 10 swapped in
  ``prs_dec_unpack``. ``front_push_l96`` fails ``a_push_tags`` in its
  induction step, and ``front_bmc_l96`` fails it at step 6.
- The decoder's end of tile found one sub-beat late (``<`` for ``<=`` in the
  load of ``cur_sub_end``). ``front_control_l24`` fails ``i_cur_progress``
  in its induction step, and ``front_count_l24`` fails ``a_push_count``,
  ``a_push_first`` and ``a_push_shape`` at step 8.

We take a full reuse cycle of the gearbox as a full queue of ``2 * LANES``
groups, a lane row waiting in the skid and a third tile whose shape reuses
the first shape slot, and for the decoder as a full input buffer, a packing
change between the tags and a third tile through the command and tile
registers. The cover tasks reach these at the steps below, the same steps
with the earlier and the present harnesses. A starred step lies within the
depth of the ``bmc`` run of the same harness and width, and a step marked c
lies within the ``front_count`` runs, and at 24 lanes within
``front_deep_l24``. The induction tasks hold at every step.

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
     - 9 c
     - 9 c
   * - full input buffer
     -
     -
     - 7
     - 7 *

Tile buffer proof
-----------------

``make formal`` proves by k-induction that each lane row of a tile reaches the
array exactly once per token pass and in order, with the replay for batch
above 1 and the quarter passes at 24 lanes, for a stream of tiles of any
length. The harness (``formal/tilebuf``) builds ``prs_lut_ctrl`` with
``prs_lut_tilebuf``, because the pass order is set by the control. The write
queue is a ``prs_gated_fifo``, so ``PRS_FORMAL`` gives it a single clock. The
bank RAMs are replaced by a model in the harness (``prs_ram_sp_formal.v``)
whose read data is defined only in the cycle after a read and is a free value
on every other cycle. The model keeps its words in one vector, so that the
harness can name them.

Tile commands, lane rows, table completions and credits are free. A command
not yet taken stays unchanged, and an offered lane row stays offered. Tiles
have 1 to 16 lane rows and batch 1 to 8, in full slices of one row per lane
row with row scales. The fields that steer only the accumulators and the spans
are fixed. The control's pointers read only the lane rows, the batch and the
quarter count, and the fixed fields only decide when a lane row may enter. At
most one table waits in the spare copy and never more than 16 credits are out.
The control is built without correction entries, as in build D, and there is
no flush.

The harness follows one tagged lane row at a time. While no tag is live, the
lane row being pushed becomes the tag when a free input says so. The tagged
row holds q + 1 in quarter q and every other lane row holds zero. The tag
stays live until the read that releases its tile, after which a new one can be
chosen, so every lane row of every tile is the tagged one in some trace. The
tag is chosen at its push rather than held from reset, because an induction
step cannot count tiles from reset.

The harness counts tiles modulo 4 and keeps the lane rows and batch of each in
a ring. From these it computes the order in which lane rows must be pushed,
must land in the RAM and must be read: every tile batch times, each token pass
in ``QUARTERS`` quarter passes, each quarter pass over its lane rows in order.
Reads are followed at s1, where the address meets the buffer, and their data
at s2.

.. list-table::
   :header-rows: 1

   * - Property
     - Holds that
     - In the bound checkers
   * - ``a_write_order``
     - every push carries the half and lane row that write order expects,
       for a tile already commanded
     - ``tilebuf_write_order``
   * - ``a_read_order``
     - every read at s1 carries the half and lane row that pass order
       expects, for a tile already commanded
     - ``tilebuf_read_order``
   * - ``a_read_written``
     - no lane row is read before its write reached the RAM
     - ``a_read_of_landed_row``
   * - ``a_read_quarter``
     - the quarter at s2 is the one that pass order expects
     - ``tilebuf_read_quarter``
   * - ``a_read_data``
     - every read at s2 returns the tagged value of its quarter if it is the
       tagged row, and zero otherwise
     - ``tilebuf_tracked_row``, which compares the tracked row only

Because pass order is one fixed sequence and ``a_read_order`` holds at every
read, no lane row is skipped, read twice or read out of order within a token
pass. A row read from the wrong half, bank or quarter, a write lost or
misplaced in the queue, or a RAM port read off its read cycle shows up in
``a_read_data`` for some choice of the tagged row. A read that never comes
because the control stalls is not caught, since these are safety properties.
The checkers of the right column are in the array's checker list, which the
array unit testbench and the top-level models build with Verilator assertions
on. ``prs_lut_tilebuf_order_chk`` follows one lane row per tile, drawn from an
LFSR, in the same order.

Invariants
~~~~~~~~~~

The invariants in ``prs_lut_tilebuf_invariants.svh`` make the properties
inductive, and each is proved in the same run. The harness reads the control's
arrays through a bound view (``prs_lut_ctrl_view.sv``), because the tool
cannot name a memory across the hierarchy. They state that:

- at most two tiles are in flight, and the landed, pushed and commanded
  positions lie at or after the read position, in that order,
- each half is loaded, filled and counted as landed exactly as the harness
  counted for the tile it holds, and holds that tile's command,
- the writer and reader pointers of the control, token pass included, equal
  the harness positions, with the reader one read ahead while a read is at
  s1,
- the pipeline valid bits, the release flag and the quarters at s1 and s2
  match the read at each stage,
- the write queue holds exactly the pushed lane rows not yet landed, in
  order, each with its expected data,
- every RAM word of a lane row landed for a tile in flight holds that lane
  row's data, and the tag is queued or landed where its state says,
- the word read at s1 arrives at s2 from the expected bank.

RAM words that no tile in flight has landed are left free. This allows a stale
tag from a released tile and any value after power-up. The reader must not
reach such a word, and ``a_read_written`` with the landed counts of the halves
makes that part of the induction.

We reduced the parameters to keep each run within the time limit:

- The lane row is cut to three bits per quarter, enough to tell the four
  quarters of the tag from each other and from an untagged row.
- The lane row index is cut from 8 to 4 bits, so a half holds 16 lane rows.
  The buffer takes the bank from bit 0 of the row and the word address from
  the half and the other bits, the same slicing at any width, and the
  control counts landed lane rows in 9 bits at every width. On an
  earlier form of this harness a run with 8 bits at one quarter stopped at
  the 600 s limit without a result, and one with 5 bits at four quarters
  passed in 402 s.
- The accumulator address is cut to match. It plays no part in the order.

Batch (1 to 8) and the quarter counts (1 and 4) are those of the design.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Task (``make -C formal/tilebuf``)
     - Quarters
     - Lane row index
     - Mode and engine
     - Depth
     - Result
     - Time
   * - ``prove_q1``
     - 1
     - 4 bits
     - k-induction, ``smtbmc yices``
     - 3
     - pass, unbounded
     - 38 s
   * - ``prove_q4``
     - 4
     - 4 bits
     - k-induction, ``smtbmc yices``
     - 3
     - pass, unbounded
     - 70 s
   * - ``cover_q1``
     - 1
     - 2 bits
     - cover, ``smtbmc boolector``
     - 60
     - every cover reached
     - 7 s
   * - ``cover_q4``
     - 4
     - 2 bits
     - cover, ``smtbmc boolector``
     - 60
     - every cover reached
     - 66 s

The cover runs show that the proof is not vacuous. To reach the deep covers in
time they offer every command, lane row, table and credit as soon as it is
allowed (``PRS_FORMAL_PACED``), and they use four lane rows per half. Each
trace they find is also a trace of the harness in the proof. The covers are
reached at these steps:

.. list-table::
   :header-rows: 1

   * - Cover
     - One quarter
     - Four quarters
   * - ``c_bank_conflict``: a read at s1 while a queued lane row waits
     - 6
     - 6
   * - ``c_replay``: the tagged row in the second token pass
     - 8
     - 26
   * - ``c_replay_last_quarter``: the same in the last quarter pass
     - 8
     - 44
   * - ``c_reuse_replay``: the tagged row in the second token pass of a tile
       whose half was last held by a tile with batch above 1
     - 17
     - not run

With four quarters every quarter pass of a one-row tile waits about six cycles
for its table, so the reuse cover lies near step 100 there, which is beyond a
cover run of ten minutes. It is not part of ``cover_q4``. One longer attempt
to depth 110 ended at step 30 with an engine error and was not repeated.
Because the proof is unbounded, no depth has to cover a reuse cycle, and the
cover table only shows that the harness reaches these states.

The times were measured by running each task of ``make -C formal/tilebuf``
with sby, two tasks at a time, on the shared machine at a load average of 9
to 12 on eight cores. Every cover was reached at the step given above. Each
tile buffer task stops at 600 s. A failed
assertion, a failed induction step, an unreached cover, an engine error or a
time-out makes sby exit non-zero, which fails ``make formal``.

As a check that these runs can fail, faults were planted one at a time in
copies of the tree. They are not rows of the planted test bug table.

- The gearbox places every lane from the head of its queue, ignoring the
  lanes a packed lane third skips (``head`` for ``shifted`` in the lane
  placement). ``gearbox_bmc_l96`` fails ``a_tag1_placed`` at step 4, and
  the induction step of ``gearbox_rows_l24`` and ``gearbox_rows_l96`` fails
  (``i_part_watch`` and ``i_out_watch``).
- The first sub-row register loads the placed lanes even while a lane row
  waits in the skid (``first_part <= lanes``). The induction step of
  ``gearbox_rows_l24`` fails ``i_part_watch`` and that of
  ``gearbox_rows_l96`` fails ``a_watch_placed``. ``gearbox_bmc_l96`` to
  depth 6 does not catch it.
- The decoder pushes a full sub-beat count on the last beat of a tile
  (``sub_count`` without the ``sub_end`` case). ``front_bmc_l96`` fails
  ``a_push_count`` at step 6, and so does ``front_count_l96``.

A failed induction step is not a trace from reset, but it leaves the task
undecided, which fails ``make formal``.

For the tile buffer, the tasks ``bmc_q1`` and ``bmc_q4`` (``smtbmc yices``,
depth 13, two-bit lane row index, not part of ``make formal``) build the
harness without its invariants (``PRS_FORMAL_NO_INVARIANTS``), so that a fault
shows in the properties themselves. On the design as it is they pass in 130 s
and 17 s. Each fault below was run with the same task on an earlier tree and
was not run again on the present one:

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - First failure
   * - The tile buffer selects the other bank at s2.
     - ``bmc_q1``
     - ``a_read_data``, step 7
   * - The quarter select takes the quarters in reverse order.
     - ``bmc_q4``
     - ``a_read_data``, step 7
   * - A lane row may enter one row ahead of the landings (``<=`` for ``<``
       in ``row_written`` of ``prs_lut_ctrl``).
     - ``bmc_q1``
     - ``a_read_written``, step 5
   * - The queue writes on a bank conflict instead of the read winning.
     - ``bmc_q1``
     - ``a_read_data``, step 7
   * - A half is released at the end of the first token pass instead of the
       last (``last_pass`` left out of ``release_s1``).
     - ``bmc_q1``
     - ``a_read_written``, step 10
   * - The write address drops the half bit.
     - ``bmc_q1``
     - ``a_read_data``, step 8

With the invariants in place, the bank fault leaves ``prove_q1`` undecided
(the induction step fails ``a_read_data``) and the early release leaves
``prove_q4`` undecided (``i_pipeline``), so both fail the target.

The gearbox fault and the bank fault were also planted in copies for the unit
testbenches at 96 lanes. In the decoder testbench ``symbol_first_placed``
stops ``sweep_two_bit`` at 6,396 ns, and in the array testbench
``tilebuf_tracked_row`` stops the first test at 440 ns. At 24 lanes the tile
buffer reads through the quarter select, which the bank fault does not touch,
and all 22 array tests passed with it.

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
- a test or unit model of the run left no data file, left one older than
  its results file or its model, or has no results file, or a line of the
  data cannot be parsed,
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

A clean-clone ``.ci/run`` of the tree before the registered room test ran the CI suites with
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
     - 6 (``test_reset_drain_sweep``)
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
   * - ``c_short_tile_end`` (``prs_dec_chk``)
     - a stream ends right after a tile's last beat, before its layout ends,
       and the decoder holds the short error for the next tile
     - 6
     - 6
   * - ``c_act_buffer_full``
     - a quantize read waits for room in the quantize buffer
     - 0 (2,383 and 8,850 at 24 lanes)
     - 0
   * - ``c_abort_full_buffers``
     - an activation read error with both buffers full
     - 0 (1 at 24 lanes)
     - 0
   * - ``c_replay``, ``c_replay_eighth_token``
     - a lane row enters for token 1 or later, or for token 7
     - 158,541, 16,502
     - 71,840, 2,919

The hit counts above are of an earlier run, on the tree before the RAM and
clock gate models changed, apart from the three points that
``test_drain.py`` aims at, whose counts come from its own runs. In the CI
run of that tree every point was hit in build D or build R except the
ones listed in ``dv/coverage_waivers.txt``:

- ``c_act_buffer_full`` and ``c_abort_full_buffers`` at 96 lanes. The
  activation unit keeps at most 16 reads of 16 beats outstanding and the
  quantizer empties its buffer at one beat per cycle, so the room reserved
  in the 512-entry quantize buffer never passed 299 entries in runs that
  read its count, and no quantize read waits for room. At 24 lanes
  ``test_quantize_buffer_full`` and ``test_error_abort_full_buffers_paced``
  reach both points.
- ``c_span_return`` of ``prs_dq_chk``, whose signal is tied low at 96 lanes,
  where dequantize takes three spans a cycle. The 24-lane dequantize
  testbench hits it in both builds (``test_span_return``).

The read ahead of a straddling per-group operation whose lower pair word was
no longer held was never reached, and it was removed from the RTL together
with its cover point ``c_pair_prefetch``. ``a_straddle_held`` asserts instead
that a straddling operation always finds its lower word held. The cover
properties of ``prs_dq_chk`` are disabled in reset and at time zero, as its
assertions are, so the random start-up state cannot register a hit.

The tests of ``test_drain.py`` check at the ports that their case was made
and fail otherwise. ``test_reset_drain_sweep`` puts SLVERR on the first beat
of a job's weight stream and queues a second job behind it. The weight port
then withholds every beat for 400 cycles and returns the rest at its usual
rate, so the drain cannot end while bursts are out. At the ports the flush
request shows as the end of the second job's activation reads, about 45
cycles late, so the first part of the drain window is not swept. The test
resets at six points, three while the beats are withheld and three while the
last 160, 32 and 2 beats return. At each reset the second job's reads must
have stopped for at least 100 cycles, weight beats must be out, and no
error record and no output of either job may have been written. After each reset the registers must read as
after reset and a new job must be correct.

``test_quantize_buffer_full`` and ``test_error_abort_full_buffers_paced`` let
the data-port RAM take every AR at once and, from the first quantize read,
withhold RVALID on 90 % of cycles, so the quantize reads of a 512-beat token
stay outstanding. The quantize beats requested and not yet returned are a
lower bound on the room reserved, and the case is made when they exceed the
room less one burst (240 beats at 24 lanes, 496 at 96 lanes). In the abort
test the weight port must also stand still for 400 cycles with the stream
not wholly requested. At 96 lanes both fail on that check with 256 and 249
beats outstanding, and both are listed as known issues.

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

Visibility of the simulation models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

cocotb builds a Verilator model with ``--public-flat-rw``, which makes every
signal readable and writable over VPI. Verilator must then assume that any
signal can change between two calls from the testbench, so it places most of
the combinational logic in its input region and evaluates it again on every
call. The top-level models in ``dv/tb`` are built without that option. A
Verilator configuration file written into the model's build folder
(``vpi.vlt``, from ``VPI_SIGNALS`` in ``dv/tb/Makefile``) makes only these
signals public:

.. list-table::
   :header-rows: 1

   * - Module
     - Signals
     - Used by
   * - ``prs_top``
     - every port and parameter
     - the whole testbench
   * - ``prs_sync_rst``
     - ``sync``
     - the testbench sets it high at time 0 so that reset falls
   * - ``prs_lut``
     - ``prs_lut_rd_valid_s1``
     - ``ArrayMonitor``, the array use figure

A test that reads or sets another internal signal must add it to
``VPI_SIGNALS``.

The stimulus, the assertions and the cycle-by-cycle behaviour at the ports
are unchanged. Two things differ from a model built with every signal
public:

- Line and branch counts of combinational blocks. Verilator evaluates those
  blocks fewer times, so their counts are lower. In ``test_target_batch8``
  the cover points of ``--coverage-user`` had the same counts on both models,
  532 of 2,547 line and branch points had other counts, and two points were
  hit only on the fully public model: the ``|bad`` arm of the decoder's error
  ``always @(*)`` block (``prs_dec.v``, 1,327 evaluations in a test without
  an illegal code) and one ``?:`` arm in ``prs_dq_fp.v`` (2 hits). The full
  data of ``make coverage`` has not been taken on these models yet.
- The order in which the RAM models draw ``$urandom`` for their undefined
  read data can change, so that data differs. The initial values of
  ``--x-initial unique`` are drawn per variable from its scope and name, so
  they do not depend on which other signals are public.

Measured on one 96-lane build D model with counters, from a cold compiler
cache, three compile jobs, on a machine shared with layout runs:

.. list-table::
   :header-rows: 1

   * - Item
     - Every signal public (CPU s)
     - Ports and two signals (CPU s)
   * - Verilator and C++ compile of the model
     - 920.6
     - 369.3
   * - ``test_target_batch8``, both models at once
     - 140.3
     - 56.8
   * - the 70 tests of ``top-r0-l96`` with counters, three jobs
     - not run (3,284 in the two-core CI run)
     - 1,704.1 (67 passed, 3 known issues, 0 failed)

The generated C++ fell from 70.9 MB in 247 files to 32.3 MB in 132 files.

The unit testbenches in ``dv/unit`` are built the same way, through the
rules they share in ``dv/unit/unit.mk``. Each build writes ``vpi.vlt`` into
its model's build folder from its unit's ``VPI_SIGNALS``, and removes ``--public-flat-rw`` for the Verilator step only,
so that the second build that ``dv/unit/dec`` and ``dv/unit/dq`` start from
their first one does not inherit the first build's file. The ports of the
unit's top module are read from its RTL file, whose port declarations are
one per line, and the make run stops when none are found. No unit test reads
a parameter over VPI, so parameters are not public. The internal signals are:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Module
     - Signals
     - Used by
   * - ``wf``
     - ``prs_wf_rob``
     - ``prs_wf_bank_block``, ``prs_wf_drain_beat``, ``prs_wf_drain_go``,
       ``prs_wf_w_entry_s2``, ``prs_wf_w_valid_s2``
     - ``count_bank_events``, the bank conflict counts
   * -
     - ``prs_wf_rob``
     - ``prs_wf_slot_busy``
     - ``watch_slots`` in ``test_port_idle_reordered``
   * -
     - ``prs_wf_rob``
     - ``skid_held`` (in ``g_bank``)
     - the ``same_bank`` beat order
   * - ``dec``
     - ``prs_dec``
     - ``cur_slot``, ``cur_valid``
     - the cycle trace printed when ``DEC_TRACE`` is set
   * - ``dq``
     - ``prs_dq``
     - ``bd_pop``
     - ``measure_rate``
   * -
     - ``prs_dq``
     - ``bd_count``, ``claimed``, ``commits``, ``half_state``,
       ``issue_half``, ``pass_count``, ``sc_beat``, ``tc_pr_ptr``,
       ``tc_sc_ptr``, ``tc_wr_ptr``, ``write_half``, ``writer_active``
     - the state dump of a stuck test
   * -
     - ``prs_dq_write``
     - ``aw_busy``, ``aw_token``, ``aw_valid``, ``beat_held``,
       ``out_count``, ``rd_beat``, ``rd_busy``, ``rd_phase``, ``rd_token``,
       ``w_bursts``, ``w_valid``
     - the state dump of a stuck test
   * -
     - ``prs_dq_issue``
     - ``f0_end``, ``f0_valid``, ``ret_busy``, ``ret_due``
     - ``watch_span_returns``, ``test_span_return`` at 24 lanes

The ``act``, ``tbl``, ``lut`` and ``cor`` tests use the ports only. The
trace of ``dv/unit/dec`` and the dump of ``dv/unit/dq`` run only when
``DEC_TRACE`` is set or a test is stuck, so a passing suite does not show
that their signals are public. We checked those against the VPI tables of
the generated C++ of all 20 unit models instead.

Every test of the 13 unit targets of ``make test-unit`` passed with the
reduced visibility and ``RTL_COVERAGE=1``. The coverage caveat of the
top-level models applies to the unit models as well, because combinational
blocks are evaluated fewer times. ``make coverage`` has not been run on
these models.

Measured per testbench at one configuration, with a cold compiler cache
(``CCACHE_DISABLE=1``), three compile jobs and no counters, on a machine
shared with layout runs (load average 16 to 22). The compile is
``make -C dv/unit/<unit> <build folder>/Vtop`` and the tests are
``make -C dv/unit/<unit> sim`` on that model. Times are processor seconds
(user and system) of the make command and its children, including Python.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Compile, every signal public (CPU s)
     - Compile, ports and listed signals (CPU s)
     - Tests, every signal public (CPU s)
     - Tests, ports and listed signals (CPU s)
   * - ``wf``
     - 73.6
     - 69.9
     - 13.5
     - 15.2
   * - ``dec``, ``BUILD_R`` = 1
     - 126.5
     - 81.8
     - 88.0
     - 71.1
   * - ``act``
     - 77.7
     - 71.4
     - 37.2
     - 35.3
   * - ``tbl``, ``BUILD_R`` = 0
     - 67.6
     - 62.3
     - 19.5
     - 19.6
   * - ``lut``, ``BUILD_R`` = 0
     - 263.8
     - 143.3
     - 86.9
     - 36.7
   * - ``dq``, ``BUILD_R`` = 0
     - 93.4
     - 75.3
     - 35.0
     - 28.7
   * - ``cor``
     - 138.1
     - 127.9
     - 10.4
     - 7.8
   * - All seven
     - 840.9
     - 631.9
     - 290.6
     - 214.5

All configurations are at 96 lanes. The generated C++ of the array model
fell from 27.5 MB in 122 files to 9.8 MB in 44 files, and that of the
decoder from 9.8 MB to 2.7 MB. The tests of ``wf``, ``act`` and
``tbl`` spend most of their time in Python, so their times hardly change,
and differences of 10 % there are within the noise of the shared machine.

Gate-level tests
----------------

``make gate`` runs the synthesized netlist of the 24-lane build D engine
(``make synth LANES=24``) in Icarus with cocotb, outside CI. It synthesizes
again first when the netlist is older than the RTL. The cells come from the
platform's RVT models, read where the flow keeps them, and the SRAM macros
from our own ``dv/gate/fakeram7_256x256.v``, whose read data is valid only
in the cycle after a read and X on every other cycle, writes included. The
testbench imports the top-level environment and the transaction model, and
each test runs in its own simulator process. Icarus ignores the cells'
timing, so these runs check function and X behaviour, not timing.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``test_gate_two_bit_job``
     - one job of batch 1, K = 384, N = 32, two-bit packing, per-row scales
   * - ``test_gate_three_of_four_group_batch``
     - one job of batch 3 (tile replay), K = 450 (slices of 384 and 66
       elements, a last scale group 66 wide), N = 37 (two lane rows, the
       second partly filled), three-of-four packing, per-group scales
   * - ``test_gate_reset_mid_job``
     - a five-trit job of batch 4 (K = 1,024, N = 64) reset in the first
       cycle that has a weight burst outstanding and an activation read open,
       then the ring set up again and a five-trit job of batch 2 (K = 200,
       N = 50) with per-tensor scales
   * - ``test_gate_reset_from_x``
     - every flop at X, ``rst_n`` low for eight cycles, then 400 cycles with
       idle peers (valids low, readies high, data inputs undriven)

Every job is checked as in the top-level suite: the whole memory image, the
completion record, every register and the interrupt against the model, and
every output against the float64 reference. After the reset in
``test_gate_reset_mid_job`` the registers are also compared with the model
before the ring is set up again.

In the three job tests a control watch starts at the first fall of
``rst_n`` and samples the outputs one picosecond after every clock edge,
through every reset and every job. Every AXI ready and valid output and
``irq`` must be 0 or 1 at every sample. The ID, address, length, size and
burst of an address channel, WSTRB and WLAST, and the AXI4-Lite responses
must be 0 or 1 at every sample where the channel's valid is high. These
field registers have no reset and hold X until their first transfer, which
AXI allows, so the watch only counts such samples and logs them. The first
sample that breaks a rule fails the test. The reset watch of the top-level
environment also requires every ready and valid output to be low while
``rst_n`` is low, and ``test_gate_reset_from_x`` makes the same checks with
its own samples.

The data port RAM model converts a whole W beat to an integer, so the
testbench hands it each beat with the byte lanes whose strobe is low set to
0, and fails the test on X or Z in a written lane, in WSTRB or in WLAST.
The netlist drives X in some of those lanes. Before the testbench cleared
them, ``test_gate_three_of_four_group_batch`` stopped in the RAM model at
the last beat of a token, with strobes on bytes 0 to 9 (rows 32 to 36) and X
in bytes 32 to 63 (rows 48 to 63, past the job's second and last lane row).
With the lanes cleared it found three such beats of seven, one per token.
The unwritten rows 50 to 63 of the N = 50 job, which lie inside its third
lane row, were never X.

.. list-table:: ``make gate`` on the 205,288-instance netlist, two tests at a time on a shared eight-core machine
   :header-rows: 1

   * - Test
     - Result
     - Simulated
     - Wall time
   * - ``test_gate_two_bit_job``
     - pass
     - 1,319 ns
     - 95 s
   * - ``test_gate_three_of_four_group_batch``
     - pass
     - 2,533 ns
     - 234 s
   * - ``test_gate_reset_mid_job``
     - pass
     - 2,083 ns
     - 163 s
   * - ``test_gate_reset_from_x``
     - pass
     - 816 ns
     - 35 s

The wall times are those cocotb reports for each test. The whole run took
5.9 minutes with two jobs, beside a layout run, a synthesis run and other
simulations (load average about 14). The netlist was synthesized from the shipped RTL before the
decoder named its input buffer depth, a change that leaves its value at 2.
On the netlist of the tree before the registered room test (211,710
instances) the first and last tests passed in 179 s and 47 s.

The reset test was shown to fail on a copy of the netlist with the reset
of the ``s_axil_wready`` flop tied off. The control watch failed
``test_gate_two_bit_job`` at 69 ns with ``m_axi_d_rready is X`` on a copy
whose ``m_axi_d_rready`` buffer was given X while ``m_axi_d_arvalid`` is
high. The lane check failed the same test at its first W beat (``X or Z
in written byte lanes [0]``) on a copy that drives bit 0 of
``m_axi_d_wdata`` X while ``m_axi_d_wvalid`` is high. On the netlist of the
tree before the RAM readers were fixed, the job test failed with X in every
output byte, from the 24-lane activation beat buffer using a RAM word after
its read cycle.

Planted test bugs
-----------------

The planted test bugs are deliberate one-line faults in the RTL. They are
kept in ``dv/mutants/mutants.tsv`` with the old text, the new text, the test
that must catch them and the expected outcome. ``dv/mutants/run.py`` applies
a row to a copy of the tree (``build/mutants/<row>``) and runs the row's test
in that copy, so the product RTL never changes. A row is killed when its test
fails through a scoreboard check, a bound assertion or the testbench's cycle
watchdog. An ``AssertionError``, the testbenches' own subclasses of it
included, or a simulated-time limit is a kill, and any other exception is
reported as a test error. The runner stops the test at its first failure
that kills the row, so a survivor, or a row whose failures are not kills,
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
  entries computed from the q values, that no table is written while the
  array holds both banks, the freed byte counts and, in build R, the slice
  chunks. The bound checker asserts the bank order and, every cycle, the
  value of the free-count register (``a_free_count``). It overwrites freed
  scratchpad bytes at once and drives random data on the read port outside
  the read latency, so a table built from freed or mistimed bytes fails the
  entry check. One test flushes in the middle of a pass and then runs new
  jobs. Before, these rows ran ``test_gemv_two_bit_2048`` on a whole-block
  model.
- The sequencer's rows (M01, M08, M15, M16, M23, M30) run one top-level test
  each on a 24-lane build D copy of the whole block, a short test that kills
  the row. Each of these tests is in ``L24_TESTS``, so a row runs only
  after its test has passed on the 24-lane model without a planted line.
  M08 (the commit that never waits for a block's write status) ran
  ``test_k_range`` until jobs waited for the previous job's record before
  committing, which made it survive there. It now runs
  ``test_error_write_holds_next_block``, where a block's failed write must
  hold the next block. The runner names the sources of a copy relative to
  ``dv/tb`` and compiles through ccache when it is installed, so a copy's
  generated C++ differs from that of the unplanted tree only where the
  planted line is, and its model build reuses the other objects. In one such
  build 101 of 103 compiles were cache hits. Without ccache every copy builds
  the whole block.

Cost
~~~~

The figures below were measured with ``dv/mutants/run.py`` on copies of an
earlier tree while the machine ran other jobs (load average 30 to 50 on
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
   * - the 24-lane model of that tree, without ccache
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

Every row was run on copies of earlier trees, all before the correction
unit's offsets moved into ``prs_entry_store`` and before the runner's current
kill rules: the unit testbench rows three at a time, the ``tbl`` rows with the
testbench as it then stood, and the ``seq`` rows after the then last change
to the top-level testbench. Every outcome matched the table. Recorded lines
that had moved (M02, M12, M17, M24) were updated to the files of that run.
No later run of every row is recorded, and only the equivalence proofs were
repeated on a later tree (Survivors and equivalence proofs).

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
     - ``dv/tb:test_error_write_holds_next_block LANES=24``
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
     - equivalent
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
   * - M35
     - ``act``
     - datapath
     - ``dv/unit/act LANES=24``
     - killed
     - killed

Of the 34 rows, 27 are killed and seven are proved equivalent. In those
runs every row built and every line was found. M29 left the table when the
file holding its line was removed.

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
``dv/mutants/run.py --prove``). It proved the six rows then marked equivalent in 1,008 s, two at a time
on the loaded machine described under Cost. On the tree with the shared
entry store and the table builder without its bank port it proved all seven
rows in 528 s, two at a time beside two layout runs. The proofs are not part
of ``make test``. A RAM is read as the ASAP7 macro, declared as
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
- M33 sets the reset value of the read tag of bank 1 in
  ``prs_entry_store``, which holds the correction unit's offsets and the
  scales of dequantize. The proof reads ``prs_cor_meta`` and so covers the
  correction unit's instance only. The tag is compared only while its valid bit is set or to
  clear that bit, and the bit is set only when the tag is loaded. Proved with
  the tag and its valid bit unmatched. Before the tag moved into
  ``prs_entry_store`` the proof took under a minute.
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
