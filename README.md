# Perseus-NPU

Perseus-NPU is a ternary-weight matrix engine for decode-phase LLM
projections. It sits beside an LPDDR5X controller, reads a packed ternary
weight stream once over a 512-bit AXI4 port, and computes
y[t][n] = sum over k of W[n][k] * x[t][k] for up to eight tokens of BF16
activations, with exact integer sums and BF16 outputs. Software drives it
through a ring of 64-byte descriptors and an AXI4-Lite register block.

```
              s_axil                                         irq
                |                                             ^
   +------------v---------------------------------------------+----+
   | prs_seq: registers, ring fetch, checks, tiler, commits, records |
   |          m_axi_d arbiter ----------------------------------------+--> m_axi_d
   +---+-------------+-----------+------------+-------------+-------+
       | tile cmds   |           |            |             |
       v             v           v            v             v
 m_axi_w --> prs_wf --> prs_dec --lane rows--> prs_lut --spans--> prs_dq --> (m_axi_d W)
           reorder    decode,      tile buffer, 96 lookups,   FP32 scale,
           buffer     checks,      trees, row accumulators    BF16, writes
                      gearbox          ^
                         \ scales ---- | --------------------------^
 m_axi_d R --> prs_act --> scratchpad --> prs_tbl --tables--/
               absmax,     64 KiB ring    41-entry tables
               quantize                   per group of four
                                             |  q values
                                             v
                  offsets, residuals ---> prs_cor (build R) --corrections--> prs_lut
```

## Features

The features below are in the RTL, wired into `prs_top` and exercised by the
top-level tests at `LANES` = 96:

- Ring of descriptors with full field checks, two jobs in flight, completion
  records in ring order, FENCE, level interrupt.
- Weight fetch with 16 bursts of up to 1 KiB in flight over four IDs and a
  reorder buffer in single-port RAM banks.
- Three weight packings (two-bit, five trits per byte, three of four) decoded
  at one beat per cycle, with illegal codes reported precisely.
- Per-token absmax INT8 quantization with exact rounding, a 64 KiB scratchpad
  ring, batch 1 to 8 with tile replay from a 48 KiB tile buffer.
- 41-entry lookup tables per group of four activations, double-buffered in
  every lane, one mirrored entry selected per lookup, 96 lookups per cycle,
  three rows per lane row for slices of 128 elements or fewer.
- Scales per tensor, per row and per row and 128-element group, with BF16
  output. Per row and group the exact products are summed in ascending K
  into a 61-bit significand, so wherever a float64 sum of a row's terms is
  exact, the sum is exact too.
  Dequantize returns bundle credits as soon as its queue has room, and in
  the per-group jobs measured no array cycle waits for a credit.
- Precise errors with the outcome of the specification, including the
  commit rule that holds a row block's writes until its last tile is checked
  and the previous block is acknowledged.
- Build R (`BUILD_R` = 1): per-span offsets times the activation sum and up
  to four E4M3 residuals per row and slice, in exact fixed point with 9
  fraction bits and 40-bit accumulators.
- An AXI4-Lite register block whose every ready and valid output is
  registered, so no output of `prs_top` depends combinationally on an input.
- Every RAM reader takes its word in the cycle after the read, because the
  macro's read port is not defined on other cycles. The simulation model of
  `prs_ram_sp` drives X (random data under Verilator) there.

The layout configuration with 24 lookups per cycle (`LANES` = 24) runs the
same streams in four quarter passes per tile, with the decoder, the
quantizer and dequantize narrowed to the array's rate. It runs a subset of
the top-level suite in both builds in CI.

## Running

The test command, which CI runs on a clean clone after installing the Python
packages in `dv/requirements.txt`:

```
make -j"$(nproc)" lint elab test RTL_COVERAGE=1
make coverage
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build and width, first on the RTL as shipped, then with the bound checkers of the units in `rtl/prs_top.f`; waivers with their reasons are in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys reads each build and width and fails on a latch (other than the clock gate's model), a combinational loop or input-to-output path, or an undriven or multiply driven net |
| `make test` | model self-tests, unit testbenches, top-level suites, the planted test bugs (the units' on their testbenches and the sequencer's on 24-lane copies of the block), and the proofs of `make formal` |
| `make test RTL_COVERAGE=1` | the same with coverage counters in every simulator, each run writing its data |
| `make coverage` | reads that data and fails under 90 % of lines or branches of the RTL in build D or build R at 96 lanes, or on a cover point of the test plan that is not hit and not listed (Verification, Cover points) |
| `make formal` | SymbiYosys proofs of beat order through the weight fetch and the tile buffer (unbounded at reduced sizes), the decoder and its gearbox (unbounded at both widths), and a bounded wait check of the weight fetch |
| `make test-top-l24-full` | every top-level test at `LANES` = 24 in both builds, outside CI |
| `make test-top-full` | every top-level test on every model, outside CI |
| `make synth` | full-size synthesis and static timing on ASAP7 (Synthesis and timing) |
| `make pnr` | layout of each unit at `LANES` = 24 with the stock OpenROAD flow, outside CI (see Physical design) |
| `make gate` | the synthesized 24-lane netlist in Icarus: three jobs (two-bit; three-of-four with per-group scales at batch 3; five-trit after a reset in mid-job) and a reset from X, with every control output watched for X, outside CI |
| `make model` | Murphi models of the reorder buffer and tile buffer (needs the `rumur` package) |
| `make mutants` | every planted test bug of `dv/mutants/mutants.tsv`, each on a copy |
| `make mutants-prove` | the eqy proofs of the planted test bugs marked equivalent |

`make lint` and `make elab` check both builds (`BUILDS`, 0 and 1) at both
widths (`LANES_ALL`, 96 and 24). `make test` builds four top-level models,
build D and build R at 96 and 24 lanes. Build D at 96 lanes runs every test.
Build R at 96 lanes runs its own tests (`dv/tb/test_build_r.py`) and a
main-path subset of build D's (`R96_TESTS` in the `Makefile`). At 24 lanes
build D runs `L24_TESTS` (main path, errors, resets, packing change) and
build R runs `R24_TESTS` (main path, a residual in the padded tail, one
error, one reset), to keep CI within its time.

The test command runs lint, elab, every step of `make test` and the proofs
in one make job pool sized by `nproc`. Each top-level model is built once
and its tests then run in parallel, one simulator process per test, because
a failed assertion stops the simulator. The reset tests run again at four
more seeds (`SEEDS`), which change the simulator's random initial values and
the RAM models' undefined read data but not the jobs, stalls or reset points.
Each unit testbench whose unit takes `LANES` runs at both widths, and the
weight fetch testbench runs once because its unit has no `LANES` parameter.
The planted test bugs
of a unit run once its testbench has passed in the same run, the
sequencer's on 24-lane copies of the whole block after the 24-lane suite,
and the step fails when an outcome differs from the table
(Verification, Planted test bugs). Compiler output is cached with
ccache across the builds of one run.

A unit testbench run fails when a test of its module has no result or was
skipped, and `BUILD_DIR` names its build folder. The decoder and dequantize
testbenches run only the build that `BUILD_R` names, or both when it is not
given. Without `LANES`, the correction unit and table builder testbenches put
each configuration in its own subfolder of `BUILD_DIR`. A top-level test fails
when its simulator exits with a non-zero status, even after recording a pass.

`make -C dv/tb` runs the top-level suite on its own. It collects the tests of
every `dv/tb/test_*.py` module, and the `test_build_r*` modules only for
`BUILD_R=1`. It takes `TESTS`, `COCOTB_TEST_MODULES`, `SIM_BUILD`,
`SOURCE_ROOT` (a copy of the tree to build from), `LANES`, `BUILD_R`, `SEED`,
`JOBS`, `PRS_LONG=1` (adds the `test_long_*` tests) and `PRS_RANDOM_JOBS`
(the length of the queue of `test_random_jobs`, 24 by default).

A top-level test listed in `dv/tb/known_issues.txt` that fails with the
failure text given on its line is reported as a known issue and does not
fail `make test`. A listed test that fails with another message fails the
suite, and a listed test that passes is reported as such. The closing line of each suite counts them
apart, in the form `<n> passed, <n> known issues, <n> failed`. The listed tests
are:

| Test | Models | Issue |
|---|---|---|
| `test_target_port_busy` | all | weight port busy 88.7 % of job cycles against the 90 % target with RVALID withheld on 10 % of cycles |
| `test_group_k_32768_array_idle` | all | a per-group job at K = 32,768 must keep the array use and weight port busy of the per-tensor job of the same shape within one percentage point. Its stream carries 23,894 beats against 21,847 (one scale beat per 128-element group), so both cannot hold at once. Dequantize no longer holds the array (no cycle waits for a credit), and the array waits for the weight stream |
| `test_error_abort_full_buffers` | `LANES` = 96 | the 96-lane quantizer keeps pace with the data port, so its beat buffer never fills and the test's precondition is not reached |
| `test_quantize_buffer_full`, `test_error_abort_full_buffers_paced` | `LANES` = 96 | the 96-lane activation unit keeps at most 16 reads of 16 beats outstanding and quantizes a beat per cycle, so its quantize reservations never pass 256 beats of the 497 the tests need |
| `test_target_port_busy`, `test_port_engine_idle`, `test_target_array_use` | `LANES` = 24 | these check the 96-lane targets; the 24-lane decoder takes at most a quarter of a weight beat per cycle (port busy 23.6 %), and the array use target counts 96 lanes |

The unit testbenches compile their C++ at -O1 (`SIM_OPT` in each
`dv/unit/*/Makefile`), because their runs are short and the compile takes
most of their time, and the planted test bugs of the units build the same
testbenches. The top-level models keep Verilator's default of -Os, because
their suites run long and -O2 made a long test 12 % slower. They are built
without cocotb's `--public-flat-rw`. Only the ports and the internal signals
named in `VPI_SIGNALS` (`dv/tb/Makefile`) are visible over VPI, which made
the 96-lane model compile in 40 % of the processor time and run a long test
2.5 times faster. The unit testbenches are built the same way, each
with its own list. Every planted test bug's copy compiles through ccache, and
a copy's generated C++ differs from the others' only in the planted module.
In a coverage run the copies build their unit testbench with the same
counters as the unit runs, and a row starts only after every build of its
unit's testbench, so even the first copy of a testbench takes its objects
from the compiler cache.

CI time of the test command, as measured:

| Run | Tree | Time |
|---|---|---|
| clean-clone `.ci/run`, eight cores, beside a gate-level synthesis and Icarus run | the shipped RTL | 718 s (12.0 minutes), passed |
| clean-clone `.ci/run` under `taskset -c 0,1`, two cores, beside synthesis runs on the other six | the shipped RTL | 2,534 s (42.2 minutes), passed |
| clean-clone `.ci/run`, eight cores, beside one layout run using five threads | before the decoder's short-stream change and the 61-bit per-group sum, with the random job queue and the unbounded decoder proofs | 1,852 s (30.9 minutes), passed |
| clean-clone `.ci/run`, eight cores, beside one synthesis run | before the record gate, the random job queue and the wider proofs | 1,200 s (20.0 minutes), passed |
| clean-clone `.ci/run` under `taskset -c 0,1`, two cores, beside two layout runs on the other six | with the top-level models built without `--public-flat-rw`, before the decoder's `prs_gated_fifo` buffers | 4,536 s (75.6 minutes), passed |
| CI's own clean-clone `.ci/run`, eight cores | before the decoder's registered room test and the -O1 unit builds | 1,745 s (29.1 minutes) |
| clean-clone `.ci/run` under `taskset -c 0,1`, two cores of a shared machine | the same | 7,735 s (129 minutes) |

The run of the shipped tree took 12.0 minutes on eight cores, with a cold
compiler cache, and gave 84 passed and 5 known issues on the 96-lane build D
suite, 43 passed on build R at 96 lanes, 29 and 9 passed on builds D and R
at 24 lanes, 27 of 34 planted test bugs killed and the other seven as the
table expects, and coverage of 99.4 % of lines and 96.2 % of branches in
build D and 98.3 % and 96.9 % in build R at 96 lanes. On two cores the same
tree took 42.2 minutes with the same results, within the 90-minute aim.
The older runs are kept to show where the time went. Of the 129-minute run's
15,470 core-seconds, about 4,700 were the top-level tests' simulation (3,284
of them on the 96-lane build D model with coverage counters) and about 780
each the compiles of the 96-lane models, before the models lost
`--public-flat-rw`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit (`rtl/cor` is the build R correction unit), `.f` file lists, shared includes in `rtl/include` |
| `include/` | C register header |
| `dv/` | transaction model, top-level, unit and gate-level testbenches, bound checkers, cover points, mutants |
| `model/` | Murphi protocol models |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis, layout, timing and elaboration scripts, one `config.mk` and one SDC |
| `doc/` | interface specification, microarchitecture, design review, synthesis and layout notes, verification |

## Measured results

The targets are the requirement's. The simulation figures are measured by the
testbench from port and internal signals, not by counters in the design, on
the shipped RTL in build D at 96 lanes. Only the weight reads sit behind the
180-cycle memory, where each burst waits 180 cycles after its AR. The
testbench RAM on `m_axi_d` answers descriptor and activation reads 2 cycles
after their AR, in AR order and at most one beat per cycle, and sends each
write response 2 cycles after the last W beat ("data port at 2" below). Job
cycles run from the cycle in which the testbench starts the doorbell write
(RING_HEAD) to the rise of `irq`. Withheld RVALID cycles are drawn cycle by
cycle from the test's own seed, which `SEED` does not change, so each figure
is that of one fixed draw. The synthesis, gate-level and layout figures come
from the make target named in the last column, and the text below names their
trees.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Weight port busy, five-trit, per-row scales, K = N = 2,048, batch 1, weight reads at 180 cycles, data port at 2, RVALID of the whole port withheld on each cycle with probability 0.1, bursts returned in order | at least 90 % of job cycles | 88.7 % | `make test` (`test_target_port_busy`) |
| The same job with each ID withheld on its own with probability 0.1 on each cycle and every beat taken from a ready ID that is not withheld, picked at random, so beats of different IDs interleave | at least 90 % | 97.4 % | `make test` (`test_target_port_busy`) |
| Port cycles left idle by the engine after the first beat, the same job, weight reads at 180 cycles, data port at 2, RVALID of the whole port withheld with probability 0.1, once in order and once with a ready ID picked at random and the bursts of ID i waiting 8i cycles more | 0 | 0 in order, 0 with IDs reordered | `make test` (`test_port_engine_idle`) |
| Array use, three-of-four, per-row scales, K = N = 2,048, batch 1, weight reads at 180 cycles, data port at 2, no withheld cycles | at least 86 of 96 lookups per cycle | 92.1 | `make test` (`test_target_array_use`) |
| Batch 8 against batch 1, three-of-four, per-row scales, K = N = 2,048, one job of each, weight reads at 180 cycles, data port at 2, no withheld cycles | at most 1.15 times the cycles per token, same weight beats | 0.966, 10,992 weight beats in each | `make test` (`test_target_batch8`) |
| Idle array cycles at a packing change, counted as array cycles without a lane row between the last lane row of one job and the first of the next, with the jobs queued back to back. Seven jobs (two-bit, five-trit, three-of-four, two-bit, three-of-four, five-trit, two-bit) give every ordered pair, per-row scales, K = N = 2,048, batch 1, weight reads at 180 cycles, data port at 2, no withheld cycles | at most 64 | 20 (three-of-four to two-bit and to five-trit) | `make test` (`test_target_packing_change`) |
| Full-size synthesis, LANES = 96, build D, ASAP7 WC, 575 MHz, shipped RTL | no negative setup slack | +115.4 ps, 426,302 instances, 29 SRAM macros | `make synth` |
| Synthesis of the layout configuration, LANES = 24, build D, shipped RTL | no negative setup slack | +271.1 ps, 200,539 instances, 29 SRAM macros | `make synth LANES=24` |
| Full-size synthesis, LANES = 96, build R, ASAP7 WC, 575 MHz, shipped RTL | no negative setup slack | +279.5 ps, 490,658 instances, 34 SRAM macros | `make synth BUILD_R=1` |
| Synthesis of the layout configuration, LANES = 24, build R, shipped RTL | no negative setup slack | +213.9 ps, 261,961 instances, 34 SRAM macros | `make synth LANES=24 BUILD_R=1` |
| Largest unit of the 24-lane engine | at most about 60,000 cells, to be laid out alone | 55,149 (array, build R), 53,632 (correction unit, build R), 50,985 (array, build D), unit runs on the tree with `prs_ram_sp_keep` | `make synth UNIT=lut LANES=24 BUILD_R=1`, `make synth UNIT=cor LANES=24 BUILD_R=1`, `make synth UNIT=lut LANES=24` |
| Gate-level jobs and resets, 24-lane netlist | pass | all four tests pass on the 200,539-instance netlist of the shipped RTL | `make gate` |
| Layout, every unit at LANES = 24 | every net routed, no DRC, no negative setup or hold slack at WC and BC | not met, see Physical design | `make pnr` |

No engine can reach the weight port target under these stalls, as Known
issues explains. The requirement's target stands and the shortfall is listed.

Two further figures are reported by the tests, under the conditions above,
and have no target:

- A batch-4 job at K = 4,096 whose activations do not fit the scratchpad
  beside those of the batch-8 job at K = 8,192 before it (both N = 64) waits
  15,689 cycles between the AR of its last absmax read and that of its first
  quantize read (`test_scratchpad_wait`). The weight port there withholds
  RVALID of the whole port with probability 0.1, picks a ready ID at random,
  and holds the bursts of ID i 8i cycles more.
- A per-group three-of-four job at K = 32,768, N = 256 and batch 1, without
  withheld cycles, leaves the array idle on 8.1 % of the cycles from its
  first lane row to its last (`test_group_k_32768_array_idle`).

All four syntheses and the gate-level netlist are of the shipped RTL. The
96-lane build D run is worst on the activation fetch's head flag into the
absmax address (+115.4 ps), the 96-lane build R and 24-lane build D runs
from the decoder's input buffer into the gearbox queue (+279.5 ps and
+271.1 ps), and the 24-lane build R run from the decoder's sub-beat end flag
into its group count (+213.9 ps). Dequantize alone on the shipped RTL gives 34,925 cells at
+327.2 ps at 24 lanes and 70,241 cells at +328.3 ps at 96 lanes, both in
build R (`make synth UNIT=dq LANES=24 BUILD_R=1`, `make synth UNIT=dq
BUILD_R=1`). Hold is printed but not judged by `make synth`, and layout
signs it off.

## Physical design

The whole 24-lane engine is far past the 40,000 cells a layout run takes
whole, so `make pnr` lays it out unit by unit at `LANES` = 24 from one
`syn/config.mk` and one `syn/constraint.sdc`: `prs_seq`, `prs_wf`, `prs_dec`,
`prs_act`, `prs_tbl`, `prs_lut` and `prs_dq` in build D and `prs_cor` in
build R (`make pnr UNIT=<unit>` runs one). A unit passes when every net is
routed, the router leaves no DRC violation, and setup and hold slack are not
negative at the WC and BC corners at 575 MHz on the routed netlist with its
extracted parasitics. Port delays are 40 % of the period at most and 2 % at
least, taken from a flop on the unit's own clock tree, because the
neighbouring units launch and capture on the same tree.

Dequantize, which is mostly its eight memory macros, has settings of its
own in `syn/config.mk`: a 250 um die with the macros placed by
`syn/dq_macros.tcl` so that every macro's pin edge faces logic, its ports on
the top edge and the top of the side edges (`syn/dq_pins.tcl`), the flow's
default clustering of macro clock pins, room for hold buffers on 40 % of the
instances after clock tree synthesis (`syn/dq_cts_repair.tcl`) and a 50 ps
hold repair margin. Its detailed router needs about 23 GB (the runs are in
the synthesis and layout notes, Layout).

| Unit | Instances | Area | Setup WC, BC | Hold WC, BC | Router DRC | Flow time | Result |
|---|---|---|---|---|---|---|---|
| `prs_seq` | 30,261 | 4,019 um2 | +256.3 ps, +629.1 ps | +21.9 ps, +4.3 ps | 0 | 3.0 hours | pass |
| `prs_tbl` | 5,637 | 863 um2 | +301.7 ps, +685.6 ps | +22.4 ps, +16.5 ps | 0 | 51 minutes | pass |
| `prs_wf` | 20,535 (4 macros) | 14,875 um2 | +265.0 ps, +615.9 ps | +17.7 ps, +11.2 ps | 0 | 3.5 hours | pass |
| `prs_dec` | 26,329 | 3,470 um2 | +27.5 ps, +552.6 ps | +17.8 ps, +18.5 ps | 0 | 46 minutes | pass |
| `prs_dq` | 62,733 (8 macros) | 30,417 um2 | -80.6 ps, +516.2 ps | +16.8 ps, +6.3 ps | 0 | 91 minutes from clock tree synthesis | fails setup at WC on 20 input paths (50 ps hold margin, see Known issues) |
| `prs_act`, `prs_lut`, `prs_cor` | | | | | | | not laid out on the shipped RTL |

Every figure is from `make pnr UNIT=<unit>` on the shipped RTL of its unit
(the sequencer's before the record gate), the sequencer, weight fetch and
table builder runs with the flow's default clustering of macro clock pins
(four within 168 um, since set to two within 60 um),
with 10 ps of hold uncertainty and a 20 ps hold margin (50 ps for
dequantize), and macros counted with the instances. The dequantize run
started at clock tree synthesis from the placement of its 20 ps run, which
the margin does not change. The weight fetch run predates a rewrite of the gated
FIFO's pointer rotation into the same logic. The script `syn/pnr.sh` reads
the flow's route metrics and times the routed netlist with `syn/sta.tcl` at
both corners. Setup keeps a clock uncertainty of 50 ps. Hold is checked with
10 ps, because the routed clock tree's skew is already in the propagated
arrival times, and hold repair keeps a 20 ps margin (`HOLD_SLACK_MARGIN` in
`syn/config.mk`) against the shift of short paths by routed wires. With 50 ps
for hold as well, every output fed straight from a flop needed about 105 ps
of delay, and repair ran out of buffers on the wider units (earlier runs in
Synthesis and timing, Layout). The sequencer, weight fetch and table
builder runs shared an eight-core machine with another layout run and the
test suites (load average about 10 to 15). The decoder and dequantize runs
shared it only with unit testbench builds. The flow times are of that
machine.

## Known issues

- The weight port busy target (90 %) is missed with RVALID withheld on 10 % of
  cycles (88.7 %, `test_target_port_busy`, listed in `dv/tb/known_issues.txt`).
  With exactly one cycle in ten withheld, the job's 13,208 beats take about
  14,676 cycles, and no beat can come in the 180 cycles of read latency after
  the first AR, so no engine passes 88.9 %. The test's draw withholds RVALID
  on 1,441 of its 14,884 job cycles (9.7 %). The engine leaves the port idle
  on no cycle after the first beat (`test_port_engine_idle`).
- `test_group_k_32768_array_idle` fails at both widths (listed). It asks a
  per-group job at K = 32,768 (three-of-four, N = 256, batch 1) to keep the
  array use and weight port busy of the per-tensor job of the same shape
  within one percentage point. Both jobs make the same 2,097,152 lookups,
  but the per-group stream holds 23,894 beats against 21,847, because every
  full tile carries 24 scale beats beside its 256 weight beats. Array use
  over port busy is therefore fixed by the beat counts, and the two limits
  cannot both hold. At 96 lanes the job runs at the port's bound: array use
  83.9 % against 90.7 % and port busy 91.8 % against 90.7 % (26,035 cycles
  against 24,083), and port busy within one point would need at least 26,051
  cycles, which caps array use at 83.9 %. At 24 lanes array use is 89.5 %
  against 93.2 % and port busy 24.5 % against 23.3 % (97,592 cycles against
  93,722), where array use within one point needs at most 94,743 cycles and
  port busy within one point at least 98,289. Two reworks of dequantize
  (interleaved rows in the FP32 chain, then a 256-deep bundle queue with
  credits returned on room) removed every array cycle that waited on it.
  Per-group jobs with small N at batch 1 were not measured, where a newer
  tile's read can wait up to about 36 cycles for the older tile's pair write.
- `test_error_abort_full_buffers` fails at 96 lanes (listed): the 96-lane
  quantizer keeps pace with the data port, so its beat buffer never fills and
  the test's precondition is not reached.
- `test_quantize_buffer_full` and `test_error_abort_full_buffers_paced`
  fail at 96 lanes (listed). With the data port paced, the activation unit
  keeps 256 quantize beats outstanding in 16 reads and no more, and its
  buffer holds 512, so no quantize read waits for room. Both pass at 24
  lanes.
- The layout is not signed off (`make pnr`). The sequencer, the weight
  fetch, the decoder and the table builder pass on the shipped RTL (the
  sequencer's before the record gate, see
  Physical design), the decoder with +27.5 ps of setup slack at WC. The
  dequantize layout routes with no DRC violation but misses timing. With
  the 50 ps hold margin in `syn/config.mk`, setup misses by 80.6 ps at WC
  on 20 paths from `prs_dec_sc_data` into the scale beat FIFO, which hold
  repair delayed through 20 to 22 buffers. With a 20 ps margin setup passed
  (+93.8 ps) and hold missed by 19.6 ps at WC on 27 endpoints. Both come
  from clock skew between the gated register groups and the ungated
  registers. Its detailed router peaks at 23 to 24 GB, the whole memory of
  the build machine, and the 50 ps run swapped about 1.9 GB. The
  activation unit, array and correction unit have no layout of the shipped
  RTL. The macro inputs of the activation unit need about 50 ps of hold (the
  fakeram7 model's hold time), which took over 11,000 hold buffers with the
  earlier 50 ps uncertainty.
- Some equivalence runs named in the design review (the miters of the
  reorder buffer's skids and of `prs_act_rbuf`, the eqy runs of the old and
  new `prs_cor_meta` and `prs_dq_scale`, and `equiv_induct`
  on `prs_dq_issue`) were run on copies of the tree and have no script in
  it, so they cannot be repeated from the repository. Only the planted-bug
  proofs (`make mutants-prove`) and `make formal` are scripted.
- The gate-level tests run without delays (Icarus ignores the cells' timing)
  on three small job shapes at 24 lanes, and the mid-job reset comes at the
  first activation read, so no gate-level reset meets output writes. AXI
  address and control fields are checked for X only while their valid is
  high. The netlist drives X in W byte lanes whose strobe is low, which AXI
  allows, and the testbench clears them before its RAM model. The tests are
  outside CI.
- The decoder and gearbox proofs are unbounded at both widths for streams of
  up to seven tiles from reset, because the harnesses count tiles from reset.
  They rest on helper invariants proved in the same `make formal` run, in
  stages that each assume only facts proved by other stages. Only the first
  trit of each group is observed, and the decoder is proved in build D without
  flush, so offset and residual beats and the flush are not covered. The weight
  fetch proof is unbounded at up to four IDs with 16 slots and 8-beat bursts,
  and with 32 slots and 4-beat bursts (`make -C formal/wf long`, outside CI).
  At the shipped sizes (32 slots, 16 bursts in flight, 16-beat bursts) its
  induction step does not finish in 600 s (`make -C formal/wf shipped`,
  outside CI, fails). The tile buffer's proof is unbounded at a 4-bit lane
  row index. No proof covers liveness. One bounded check at two IDs and four
  slots shows that, with the port and the decoder never pausing, every beat
  leaves the weight fetch within 9 cycles of its R handshake in every trace
  of 24 cycles.
- The activation unit's per-token sums (`prs_act_tsum`) have no reset, so
  their use is asserted in the bound checkers. Each sum is written once per
  job and before its token is counted (`a_tsum_once`, `a_count_has_sums`). In
  build R every per-row or per-tensor pass loads the sum of its own token,
  written for its own job since the last reset or flush (`a_tsum_entry`,
  `a_tsum_written`, `a_tsum_loaded`). These load checks bind to `prs_top`, so
  they run in the top-level build R suites and not in the correction unit
  testbench, which drives the sums itself.
- At 96 lanes the array's tables are 78 % of its cells (120,675 of 154,688 in
  its unit run), and dequantize grew by about 23,000 cells in build R with the
  side-by-side packed path.
- `prs_entry_store` writes only in cycles without a bank read, so it does not
  bound how long a write waits. Its users (dequantize scales, correction
  offsets) read only regions whose writes are complete, so a write waits
  only for reads of earlier regions. `a_wait_other_region` asserts the part
  the store can see, and no progress property is asserted. The longest wait
  seen was 2 cycles, and the correction unit testbench never made a write
  wait.
- Some accumulator bounds are asserted only at the top level, because the
  array and dequantize testbenches drive correction entries and spans past
  the derived limits; inside the adder trees a stage is checked only when its
  input was in range the cycle before.
- Top-level tests with N = 32,768 or 65,536 at batch 4 and 8 run only under
  `PRS_LONG=1`, because the bit-exact model is slow on them.
- CI runs the `L24_TESTS` and `R24_TESTS` subsets at 24 lanes. The full
  24-lane suites (`make test-top-l24-full`) on the RTL before the record gate gave build D
  78 passed and 4 listed, and build R 108 passed and 4 listed, none failed.
- Cover points not hit at 96 lanes and listed in `dv/coverage_waivers.txt`:
  `c_act_buffer_full` and `c_abort_full_buffers` (a full quantize buffer,
  reached at 24 lanes) and `c_span_return` (tied low at 96 lanes, hit by the
  24-lane dequantize testbench).
