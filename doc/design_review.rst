Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked only from the requirement and the plan. Each finding below is a
case that failed on the plan, worked step by step. The plan was fixed as
shown, and the last column names the test or run that covers the case in this
repository, or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - K = 2,048 ends in a 32-group slice packed three rows to a lane row.
       Lanes 32 to 95 still held the tables of an older slice, so two thirds
       of those rows used the wrong activations.
     - high
     - The table builder writes each group of a packed tile into lanes g,
       g + 32 and g + 64 in the same cycle.
     - ``test_gemv_two_bit_2048``, ``test_k_range`` (K = 2,000) and ``test_batch`` in ``make test``, with the bound assertion ``a_table_complete`` (every lane of a table bank rewritten before the bank is handed to the array), which fires when the replicated writes are dropped.
   * - DR-02
     - absmax = 1.0078125 and x = absmax / 2 give an exact product of
       63.4999995 that rounds to 63.5 in FP32, so q depended on the
       rounding path. A tiny absmax overflowed 127 / absmax in FP32.
     - high
     - q is the exact product rounded once, half to even. inv keeps an
       integer exponent.
     - ``test_activation_directed`` (top level), ``test_tie_case`` and ``test_absmax_range`` (activation unit testbench)
   * - DR-03
     - Per-group terms 127 * 2^19, 1 and -127 * 2^19 summed to 0 in FP32
       against a reference of about 1, and a result of 2^-127 was flushed
       to zero.
     - high
     - Per-group sums in ascending K with a widened exponent, now exact
       products summed into a 61-bit significand (CR-38), and gradual
       underflow in the BF16 rounding.
     - ``test_directed_group`` and ``test_random_group_cancel`` (dequantize unit testbench), ``test_scale_per_group`` (top level)
   * - DR-04
     - At LANES = 24 the plan cut slices differently, so the layout netlist
       read a LANES = 96 stream wrongly.
     - high
     - Tiles and stream format are the same for every LANES. The narrow
       array makes four quarter passes per tile and token.
     - ``make test-top-l24``, the 24-lane subset of the top-level suite on the same model and images (main path, errors, resets), and ``make test-top-l24-full``. No routed netlist yet.
   * - DR-05
     - K = 16,448 and K = 1,000 were rejected because the plan required a
       multiple of 128.
     - high
     - Any K from 128 to 32,768. Rows pad to a whole group, q is forced to
       zero past K, the last scale group may be short.
     - ``test_k_range`` (K = 128, 129, 1,000, 2,000, 16,448) and ``test_k_ends_two_bit``, ``test_k_ends_five_trit``, ``test_k_ends_three_of_four`` (K = 128, 129, 383, 384, 385, 2,000, 2,048, 16,448 and 32,768 in each packing)
   * - DR-06
     - A job with B * K = 65,536 aborted by an illegal byte never freed its
       scratchpad space, so the next job waited forever.
     - high
     - An error drains the issued AXI traffic and then clears every unit's
       control state before the error record is written.
     - ``test_error_abort_frees_scratchpad``, and every abort test of ``test_top.py`` and ``test_errors.py``, each abort followed by a B * K = 65,536 job that must complete.
   * - DR-07
     - SLVERR on the last write response of job j arrived after job j + 1
       had written outputs.
     - high
     - Row blocks are committed one at a time in order across jobs, each
       after the previous one's responses.
     - ``test_error_write_then_next_job``
   * - DR-08
     - The reported error depended on timing, for example SLVERR on one beat
       against an illegal code earlier in the same burst.
     - high
     - RRESP is kept per beat and the decoder checks in stream order, so the
       first error in the job's logical order is reported.
     - ``test_error_first_in_order``, ``test_error_weight_slverr``
   * - DR-09
     - With RVALID withheld on 10 % of cycles the port cannot be busy on 90 %
       of job cycles, and the plan also idled the port while the first
       table was built.
     - high
     - Every tile goes through the tile buffer with the first pass following
       the writer. The target stands and the measured figure is reported
       with the engine-caused idle count.
     - ``test_port_engine_idle`` (no engine-caused idle after the first beat, in order and with IDs reordered) and ``test_target_port_busy`` (88.7 % on the shipped RTL, listed as a known issue)
   * - DR-10
     - The LANES = 24 layout was near 48,000 cells plus an enable mux on
       every table flop.
     - medium
     - Table banks are clock-gated per lane and bank.
     - ``make synth`` cell reports at LANES = 96 and LANES = 24 (Synthesis and timing, Results). The last recorded 24-lane build D synthesis, on the tree before the registered room test, gave 211,710 instances, still far above the layout aim, so this finding is not closed.
   * - DR-11
     - A batch-1 job after a batch-8 job waited for a whole tile before its
       first pass.
     - medium
     - The first pass follows the writer, and the next job's absmax pass
       needs no scratchpad space.
     - ``test_target_packing_change`` for every ordered pair of packings, ``test_batch_change_queued`` (batch 1 to 8 and 8 to 1, no idle array cycle), ``test_scratchpad_wait`` (the capacity wait, reported apart)
   * - DR-12
     - The plan used 1R1W RAMs that the platform does not offer at a useful
       size.
     - high
     - Every RAM is single-port. The reorder buffer and tile buffer use
       parity banks with a write skid, and accumulators hold eight rows of
       one token per word.
     - ``make synth`` memory report (no memory over 4,096 bits left in flops), ``make model`` (both Murphi models include the write skid)
   * - DR-13
     - Build R per-group sums: a residual makes P_0 = 56,896 + 2^-9, which
       rounds to 56,896 before the two-sum, so a later P_1 = -56,896 cancels
       it and y = 0 against a reference of about 0.002.
     - high
     - The exact product enters the per-group sum, which keeps 61
       significant bits (CR-38).
     - ``test_r_group_cancellation`` and ``test_r_double_rounding`` (top level, build R), ``test_r_directed_group`` (dequantize unit testbench)
   * - DR-14
     - Batch 1, K = 384, N = 256: row block 0's outputs could be written
       before an illegal code in row 255 of the same, only tile was
       decoded.
     - high
     - A row block is committed only after the decoder has accepted its
       whole last tile without error.
     - ``test_error_last_tile_held``
   * - DR-15
     - K = 128, N = 512 with slow write responses: row block 1 was written
       before SLVERR on row block 0 came back.
     - high
     - A row block is committed only after every write response of the
       previous row block came back OKAY.
     - ``test_error_write_holds_next_block``

Code review
-----------

A later review of the RTL and the flows as built found the cases below. They
use the same columns.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CR-01
     - Only the array narrows with LANES, so the 24-lane engine is about
       480,000 cells and cannot be routed on a layout machine, which routes
       about 60,000.
     - high
     - Partly fixed in two passes. The first narrowed the decoder,
       quantizer and dequantize to the array's rate and gave each lane one
       table copy. The second keeps eight pair entries per lane and forms a
       lookup from two of them, holds dequantize's bundle queue in macros,
       merges the weight fetch's output register into a three-entry queue,
       and trims the activation unit's tags and absmax stages. Every unit is
       well under 60,000 cells, but the whole engine is not. The 96-lane
       unit runs of the decoder and the activation unit, which failed setup,
       now pass after their ready decisions were registered.
     - ``make synth LANES=24`` and ``make synth UNIT=<unit>`` (figures in
       Synthesis and timing, Results). Not yet covered by a layout.
   * - CR-02
     - With responses reordered across IDs the port idled about 100 cycles
       per job, because beats of younger bursts waiting behind an older one
       kept their slots while 16 bursts could not cover the latency.
     - high
     - 32 reorder slots in the same macros, with at most 16 bursts in flight,
       and two-entry bank skids.
     - ``test_port_engine_idle`` (top level), ``test_port_idle_reordered`` (weight fetch unit testbench), ``make model``
   * - CR-03
     - ``s_axil_rready`` to ``s_axil_arready`` and ``s_axil_awvalid`` to
       ``s_axil_wready`` were combinational paths through the register
       block.
     - medium
     - Every ready and valid output of the register block comes from a flop.
     - ``make elab`` fails on any input-to-output combinational path of ``prs_top``. Register tests of the top-level suite.
   * - CR-04
     - At 24 lanes the fault test saw 14 bursts in flight when the faulted
       beat returned, not 16, because the slower array holds the reorder
       buffer full.
     - medium
     - The tests hold R responses until the sixteenth AR is accepted.
     - ``test_error_weight_sixteen_in_flight``, ``test_error_weight_next_job_in_flight``, at 96 lanes in CI and at 24 lanes only in ``make test-top-l24-full``, outside CI
   * - CR-05
     - The bound checkers were built with ``-Wno-fatal`` because several gave
       width warnings.
     - low
     - The warnings are fixed, and ``make lint`` runs Verilator ``-Wall`` and
       slang on the RTL with its checkers.
     - ``make lint``
   * - CR-06
     - The clean-clone CI run took 26 to 35 minutes, mostly in whole-block
       simulator builds and tests run one after another.
     - medium
     - Partly fixed. Each model is built once and its tests run in
       parallel, longest first. Compiler output is cached, and every
       testbench names its sources relative to its own folder, so the copies
       of the planted test bugs compile only the objects their change
       touches. On the tree of this fix the run took 15.7 minutes on 8
       cores and 62.4 minutes on two, both still above their aims.
     - ``.ci/run``, timed in the README under Running, which gives the
       later measured times
   * - CR-07
     - The result check printed "40 passed, 0 failed" for a run in which two
       tests failed as listed known issues.
     - low
     - Known issues are counted apart.
     - ``dv/check_results.py`` in every suite run
   * - CR-08
     - With simulator seeds other than the CI seed, top-level runs failed at
       time 0 or in the first reset (``a_reset_quiet`` of the sequencer,
       ``a_ram_bound`` of the activation buffer, outputs high 1 ps after
       ``rst_n`` fell). A clock edge can come out of the random initial
       state at time 0, and a flop whose reset starts low sees no falling
       edge, so it keeps its random value until a clock.
     - medium
     - The top-level checker keeps every assertion off until the second clock
       of the first reset, and the testbench sets the reset synchronizer's
       output high before the first reset so that it falls. The RTL is
       unchanged, because silicon resets act on the level.
     - ``test_reset_first_cycle_access`` and ``test_reset_mid_job`` at four
       more seeds in ``make test`` (``SEEDS``)
   * - CR-09
     - Under ``make -O`` the runs of the planted test bugs inherited output
       syncing, so the runner saw a row's first failure only when its whole
       testbench had ended. A killed dequantize row ran for more than 15
       minutes instead of under two.
     - medium
     - The runner removes output syncing from the make flags it passes on.
     - the mutant step of ``make test`` (M07 on its own: 99 s)
   * - CR-10
     - The behavioural model of ``prs_ram_sp`` held its read data until the
       next read, but the macro's read port is defined only in the cycle
       after a read. Dequantize (output buffer, pair store, scale store), the
       24-lane activation beat buffer and the correction unit's offset and
       residual store used read data on later cycles. With a model that
       drives X or random data off the read cycle, 16 of 18 tests of the
       24-lane suite and every test of the 24-lane activation testbench
       failed on wrong outputs.
     - high
     - The model drives X in four-state simulators and a new random value
       under Verilator on every cycle without a read, writes included.
       Every reader captures its word in the cycle it arrives, or reads it
       again.
     - every unit testbench and top-level suite of ``make test`` on that
       model, the gate-level job test on the project's macro model
       (``make gate``), and M35, which restores the hold in the activation
       beat buffer and is killed by its testbench
   * - CR-11
     - Per-group jobs were held by dequantize. A pass sends 256 three-span
       bundles in its last quarter against one span per cycle at 24 lanes,
       with 16 bundle credits returned on pop, so a per-group job at
       K = 32,768 left the array idle 30.8 % of its cycles at 24 lanes and
       14.9 % at 96 lanes. At 96 lanes a packed per-group bundle went through
       the two-sum chain as three operations.
     - medium
     - The bundle queue is 256 deep in the same two macros, and a credit is
       returned as soon as the queue has room for the bundle and for every
       bundle the array can still send. A packed bundle is one operation
       whose three rows go through the chain side by side, in the
       specification's order. Scale beats enter a two-entry FIFO, and the
       scale store holds four tiles. No cycle of the array now waits for a
       credit. The per-group job still uses the array less than the
       per-tensor job of the same shape (83.9 % against 90.7 % at 96 lanes),
       because its stream carries one scale beat per 128-element group
       (23,894 beats against 21,847), so the one-point figure asked of
       ``test_group_k_32768_array_idle`` is not met.
     - the dequantize testbench's ``test_array_pace`` (no cycle lost to a
       credit at the array's pace), and ``test_group_k_32768_array_idle``,
       which fails and is listed as a known issue
   * - CR-12
     - The array kept only the eight pair entries of each 41-entry table
       write and formed a lookup as the sum of two of them, so 32 of the 40
       entries the table builder computes were dropped. Results were right
       only because every table is additive.
     - medium
     - Each lane holds entries 1 to 40 in a spare and a read copy of gated
       registers. The lane decodes the magnitude of
       t0 + 3 t1 + 9 t2 + 27 t3 and its sign, and one 40-way select and a
       negate give the 10-bit value for the adder tree.
     - the array testbench at both widths and builds with ``a_lane_lookup``
       (every lane's lookup recomputed from the lane row and the read
       copy), ``a_lane_copied`` and ``a_index_bound``, the top-level
       suites, and ``make synth UNIT=lut`` at both widths
   * - CR-13
     - The clock gate's simulation model sampled its enable on the falling
       edge. An enable that changed while the clock was low was missed, and
       the unit testbenches drove inputs just after the rising edge to hide
       it.
     - medium
     - The model is the transparent-low latch of the library cell. Every
       unit testbench changes its inputs at a random point of each cycle,
       in the high or the low phase, seeded from the test's seed.
     - the unit testbenches of ``make test``. With the old model put back on
       a copy, the array testbench's ``random_shapes`` fails.
   * - CR-14
     - The activation fetch took the head burst's address from a copy of
       the job record made a cycle late, so it relied on the record holding
       until its job completed, which nothing asserted. ``a_tag_addr`` also
       stayed on while a flush dropped beats.
     - medium
     - The fetch copies base, stride and K per slot when the slot takes its
       command and reads no record field after that. The sequencer's
       checker asserts that a record is written only into a free slot and
       holds while the slot is loaded, and ``a_tag_addr`` is off while a
       flush is requested.
     - the activation testbench and top-level suites with
       ``a_slot_tags_gone``, ``a_capture_allocated`` and ``a_record_holds``
   * - CR-15
     - The weight fetch output, the tile buffer write queue and dequantize's
       bundle queue each held a hand-written clock-gated FIFO, and only the
       weight fetch's had a form a single-clock proof could read.
     - low
     - One ``prs_gated_fifo`` of ``prs_gated_reg`` entries in
       ``rtl/common``, whose register is a flop with an enable under
       ``PRS_FORMAL``, serves all three, and later the decoder's buffers,
       dequantize's scale beats and the array's correction queue as well.
     - ``prs_gated_fifo_chk``, bound in the top-level suites and in the
       unit testbenches of the weight fetch, the activation unit, the array,
       the correction unit and dequantize, and the weight fetch proof of
       ``make formal``
   * - CR-16
     - The weight fetch proof was bounded at depth 17, and a reorder slot is
       first reused at step 19, so slot reuse was never inside the proof.
       The formal RAM model's X was folded to a constant, so a proof could
       not see a read of the port off its read cycle.
     - high
     - The proof runs at two IDs, four slots and two-beat bursts with two
       tracked beats and proves by k-induction that every accepted beat
       leaves once, in request order. Under ``PRS_FORMAL`` the RAM model
       leaves its off-cycle read data undriven, so the solver picks it.
     - ``make formal`` (weight fetch)
   * - CR-17
     - ``test_packing_batch_reorder`` passed without checking that any
       response was reordered, and ``test_error_abort_full_buffers``
       inferred full buffers from beat counts and at token 0 did not reach
       its case.
     - medium
     - The port model counts reordered bursts and interleaved beats, and the
       test asserts both are above zero. The abort test asserts its
       precondition from the ports (no weight request and nothing
       outstanding for 400 cycles before the fault, quantize reads slower
       than absmax reads) and faults in token 2.
     - ``test_packing_batch_reorder``, and ``test_error_abort_full_buffers``
       at 24 lanes. At 96 lanes the quantizer keeps pace with the port, so
       the case is not reached and the test is listed as a known issue.
   * - CR-18
     - ``test_error_weight_slverr`` expected 16 bursts in flight at 24
       lanes, which the narrow decoder cannot reach, and its listing as a
       known issue hid other failures of the same test.
     - low
     - The test expects 16 at 96 lanes and 3 at 24 lanes, where room for a
       16-beat burst frees every 64 cycles, so the 180-cycle latency covers
       two younger bursts.
     - ``test_error_weight_slverr`` at both widths, with
       ``test_error_weight_sixteen_in_flight`` and
       ``test_error_weight_next_job_in_flight`` at 96 lanes in CI and at 24
       lanes only in ``make test-top-l24-full``, outside CI
   * - CR-19
     - Build R at 24 lanes ran only outside CI.
     - medium
     - A build R subset at 24 lanes (main path, residual in the padded tail,
       one error, one reset) runs in ``make test``.
     - ``top-r1-l24`` in ``make test``
   * - CR-20
     - In a unit layout every input was timed from the clock port edge, about
       one insertion delay ahead of any flop, so hold repair in clock tree
       synthesis ran out of buffers on the table builder.
     - medium
     - Port delays are taken from the clock pin of a flop on the ungated
       tree, because the neighbouring units launch from the same tree.
     - ``make pnr``
   * - CR-21
     - ``prs_dq_fp.v`` held 685 lines of logic, past the split the house
       rules ask for.
     - low
     - The issue of work to the chain and the chain itself are modules of
       their own (``prs_dq_issue``, ``prs_dq_chain``).
     - the dequantize testbench and the top-level suites
   * - CR-22
     - M22 was waived on an argument about the readers of every
       ``prs_dq_fmul`` result that was made before dequantize was reworked.
     - low
     - Proved equivalent with eqy on ``prs_dq_fmul`` feeding ``prs_dq_bf16``,
       its only reader. The same proof with the zero's sign also flipped
       fails.
     - ``make mutants-prove`` (M22)
   * - CR-23
     - The correction unit was 83,546 cells in its 24-lane unit run, past the
       size a layout machine routes, because the two slices of 384 values
       sat in enable flops behind four indexed byte reads.
     - medium
     - The slices and chunk sums load on gated registers, and each read is
       an AND-OR on one-hot chunk and byte lines. The unit run gave 54,418
       cells with the same setup slack on the tree of this fix.
     - ``make synth UNIT=cor BUILD_R=1`` at both widths, the correction
       testbench at both widths, and the build R suites
   * - CR-24
     - No proof covered the decoder, the gearbox or the tile buffer, so a
       lost or reordered group between the read port and the array was
       found only by simulation.
     - high
     - The tile buffer is proved by k-induction at one and four quarters,
       batch 1 to 8, with a tagged lane row chosen at its push. The decoder
       and gearbox have bounded proofs with two tracked symbols across a
       packing change, and the gearbox's shape invariants are proved by
       k-induction. The depths reached do not cover a third tile of the
       gearbox or the decoder, and the gearbox's queue invariants stay
       undecided, so these parts are not yet proved. The same properties
       are SVA in the bound checkers.
     - ``make formal`` (decoder, gearbox, tile buffer), and the checkers in
       every unit and top-level run
   * - CR-25
     - Coverage and the proofs were not part of CI, and the cover points of
       the test plan were not written as cover properties.
     - medium
     - CI runs the suites with coverage counters and ``make coverage``
       judges lines and branches of both builds against 90 % and every
       cover point of ``prs_top_cov`` and the unit checkers. ``make test``
       runs the proofs.
     - ``.ci/run`` (``make test RTL_COVERAGE=1``, ``make coverage``)
   * - CR-26
     - ``make synth LANES=24 BUILD_R=1`` failed setup at WC by 39.0 ps on
       a path of 37 cells from the gearbox's tile shape pointer
       (``shape_rd``) through the head shape, the groups of the head
       sub-row, the queue room and the decoder's issue into its group
       counter. The same path passed by a small margin at 24 lanes in
       build D and at 96 lanes.
     - high
     - The groups of the head sub-row are a register set one cycle ahead,
       and each held shape keeps the groups of its first sub-row, so the
       room test and the issue start from registers. The ports of
       ``prs_dec`` see the same cycles.
     - ``make synth UNIT=dec`` at 24 lanes in both builds and at 96 lanes
       in build R, ``make synth LANES=24 BUILD_R=1``, the decoder testbench
       at both widths and builds, ``make test-top-l24`` and
       ``test_target_packing_change``
   * - CR-27
     - The array of the 24-lane build R engine was 63,320 cells, above the
       aim of about 60,000 cells per unit for the layout configuration. Its
       correction queue was a flop FIFO of 120-bit entries, and its
       accumulate stage added 40-bit parts with sixteen row adders.
     - medium
     - Build R sums are kept in 35 bits, which hold the written row bound,
       and extended to 40 bits at the span port. The queue is a
       ``prs_gated_fifo``, and three row adders replace the sixteen. The
       unit run gives 55,149 cells.
     - ``make synth UNIT=lut`` at 24 lanes in both builds and at 96 lanes
       in build R, the array testbench in all four variants (each test ends
       on the same cycle as before), ``make test-top-l24`` and the bound
       checkers ``a_entry_fits`` and ``a_sum_exact``
   * - CR-28
     - The RAM word kept for a later cycle (a flag set after a read, a
       register loaded on it and a fresh-or-kept select) was written out by
       hand in the activation beat buffer, the three correction stores, the
       dequantize scale store and the write-back's high word.
     - low
     - One wrapper, ``prs_ram_sp_keep``, holds the last word read, and every
       reader that needs a held word uses it. The write-back's high word is
       the output buffer's held word, and ``a_high_word_kept`` asserts that
       no read replaces it while the beat waits. The pair store keeps its own
       register, because a straddling operation needs two words at once.
     - eqy on ``prs_cor_meta`` and ``prs_dq_scale`` (old against new, both
       widths), an sby miter on ``prs_act_rbuf`` (data compared while
       valid), the unit testbenches of act, cor and dq at both widths and
       builds, ``make test-top-l24``, M33 (eqy) and M35, now in the wrapper

   * - CR-29
     - The activation writer writes whole 32-byte words, and a job's region
       started wherever the previous job's B * K ended. A job of
       B * K = 65,536 queued behind one of B * K = 144 wrapped onto its own
       first word, and its last word replaced bytes 16 to 31 of token 0, so
       rows 256 to 511 came out wrong. Two jobs whose B * K summed to
       65,536 corrupted the older one the same way.
     - high
     - Every job's region is B * K rounded up to whole words. The fetch
       reserves and the table builder frees the rounded size, and the
       writer moves to the next word at a job end. ``a_write_reserved`` and
       ``a_write_own_region`` check every written word against its job's
       region.
     - ``test_job_end_word`` and ``test_ring_exactly_full`` in the
       activation unit testbench, ``test_scratchpad_odd_then_full``,
       ``test_scratchpad_exact_fill`` and ``test_scratchpad_odd_sweep`` in
       ``make test`` (each fails on the byte-exact regions at both widths),
       and the table builder testbench's exact free count
   * - CR-30
     - The reorder buffer's bank skids were three entries deep, but the
       press came one entry early, so the third entry (about 1,040 flops)
       was never written and the never-refuses assertion could not fire.
       Held bits were set before they were cleared, which a two-entry ring
       would turn into a lost beat.
     - low
     - Two-entry skids that press when full and a beat arrives, with the
       popped entry cleared before the pushed one is set. The duplicate
       command-ready flop of the issue stage is gone.
     - sby miter of the old and new reorder buffer (``abc pdr``, reduced
       parameters), ``make -C formal/wf``, the weight fetch testbench
       (``test_skid_press``) and ``a_skid_no_overflow``, ``a_skid_ring``
   * - CR-31
     - The dequantize pair store's read ahead of a straddling operation was
       never reached with the array's bundle order, and its cover point was
       waived rather than its reason checked. The chain latency was written
       in two modules, so a mismatch with the step latency would have been
       silent.
     - low
     - The read ahead is removed and ``a_straddle_held`` asserts that the
       lower word is always held. The latencies and widths come from
       ``prs_dq_defs.vh``, checked by ``a_step_latency`` and
       ``a_return_meets_step``.
     - equivalence of ``prs_dq_issue`` under the assertion (yosys
       ``equiv_induct``, build D), the dequantize testbench at both widths
       and builds, ``make test-top-l24``
   * - CR-32
     - The tiler's reciprocal constants were said to be checked over their
       whole range by a test that does not exist, and the decoder divided a
       signal by a parameter.
     - low
     - ``prs_seq_recip_chk`` checks each constant over its whole range at
       time zero and the tiler checker holds every tile to that range. The
       decoder selects per-packing constants.
     - every top-level run (the checker stops the simulator at time zero
       when a constant is wrong), the decoder testbench
   * - CR-33
     - A register read waited while a whole write was held, and a held write
       waits for its response channel, so a manager that keeps ``BREADY``
       low until its read returns, as AXI allows, would have stalled both
       channels for good.
     - medium
     - A read waits only in the cycle a write is applied. A read of a
       register whose write is still held behind ``BREADY`` returns the
       value before that write (interface specification, "Registers meeting in
       one cycle").
     - ``test_register_read_while_b_held`` (top level, 96 lanes in CI and
       24 lanes in ``make test-top-l24-full``),
       ``a_write_first`` and ``a_read_not_behind_b`` in the register
       checker
   * - CR-34
     - The drain check of the top-level environment looked for unanswered
       output writes only among bursts issued since its previous check, so
       an output burst left open across a check would have passed.
     - low
     - The check takes every output burst of the reset epoch that is still
       open when an error record is issued.
     - every top-level error test; a probe that held one output response
       open across a check failed with the new check and passed with the
       old one
   * - CR-35
     - The per-token sums, the per-tensor offsets, the offset and residual
       stores and the correction unit's pass operands have no reset, and no
       assertion showed that a read found a value written for its own job.
     - medium
     - Checker-side written bits per entry, cleared on reset, flush and
       reuse, back ``a_tsum_written``, ``a_tsum_loaded``,
       ``a_tensor_offset_written``, ``a_offset_written``,
       ``a_residual_written`` and ``a_mult_free``.
     - the top-level build R suites (the load checks bind to ``prs_top``),
       the activation and correction unit testbenches, each assertion shown
       to fire on a planted fault in a copy of the tree
   * - CR-36
     - A failed completion record write, with the next job already running,
       left the ring busy for good. The error sequence raised its flush
       request while a row block of the next job was committed, its writes
       stopped under the request, so the block never reported its status and
       the drain never ended. The next job's outputs could also be written
       before the failed record was answered.
     - high
     - A job's row blocks commit only once the record of the job before it
       has been acknowledged, so a failed record write finds nothing of a
       later job committed (interface specification, "Ordering").
     - ``test_error_record_write_job_behind`` (top level, every model in
       CI), ``test_random_jobs`` at seed 12 in build R at 24 lanes, and the
       record-before-next-job check in the top-level environment
   * - CR-37
     - A weight stream that ended exactly after a row block's last tile (N =
       300, K = 384, two-bit, W_LEN of 385 beats) never wrote that row
       block. The decoder raised the short error on the stream's last beat
       and dropped it, so the block's last tile never completed, and the
       0x22 record was the job's first write.
     - medium
     - The last beat is taken as usual and the short stream is reported at
       its first missing beat, once that beat's tile is current (interface
       specification, "Errors").
     - ``test_error_short_at_block_end`` and ``test_error_short_cut_sweep``
       (top level, every model in CI), the ``short_tile_end`` case of the decoder unit testbench, and the
       decoder checker's short-stream assertions with ``c_short_tile_end``
   * - CR-38
     - Per row and group, terms 2^40, 2^15, 2^-10, -2^40 and -2^15 gave
       y = +0 against 2^-10. The FP32 pair (s, e) of the compensated sum
       rounds e to 24 bits, so 2^15 + 2^-10 lost the small term, although
       every float64 sum of these terms is exact.
     - high
     - Exact products are summed in ascending K into a 61-bit significand,
       rounded to nearest even at each step, so the sum is exact wherever
       a float64 sum of the row's terms is exact (interface specification,
       "Dequantization").
     - ``test_scale_per_group_small_term`` and
       ``test_scale_per_group_wide_random`` (top level, every model in CI),
       ``test_r_scale_per_group_wide`` (top level, build R models in CI),
       the model's self-tests in ``dv/model``, and the dequantize unit
       testbench
