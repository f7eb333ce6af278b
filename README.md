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
- 41-entry lookup tables per group of four activations, of which each lane
  keeps the eight pair entries and adds two of them per lookup, 96 lookups
  per cycle, three rows per lane row for slices of 128 elements or fewer.
- Scales per tensor, per row and per row and 128-element group, with the
  compensated FP32 accumulation of the specification and BF16 output.
- Precise errors with the outcome of the specification, including the
  commit rule that holds a row block's writes until its last tile is checked
  and the previous block is acknowledged.
- Build R (`BUILD_R` = 1): per-span offsets times the activation sum and up
  to four E4M3 residuals per row and slice, in exact fixed point with 9
  fraction bits and 40-bit accumulators, and the exact (high, low) product
  in the per-group dequantize.
- An AXI4-Lite register block whose every ready and valid output is
  registered, so no output of `prs_top` depends combinationally on an input.

The layout configuration with 24 lookups per cycle (`LANES` = 24) runs the
same streams in four quarter passes per tile, with the decoder, the
quantizer and dequantize narrowed to the array's rate, and passes the 24-lane
subset of the top-level suite (main path, errors, resets, packing change).
Every top-level test also passes at 24 lanes in both builds
(`make test-top-l24-full`: 66 in build D and 96 in build R), apart from the
four listed below in each.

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
| `make elab` | Yosys reads each build and width and fails on a latch, a combinational loop or input-to-output path, or an undriven or multiply driven net |
| `make test` | model self-tests, unit testbenches, top-level suites, and the planted test bugs of the unit testbenches |
| `make test-top-l24-full` | every top-level test at `LANES` = 24 in both builds, outside CI |
| `make test-top-full` | every top-level test on every model, outside CI |
| `make synth` | full-size synthesis and static timing on ASAP7 (`doc/synthesis.rst`) |
| `make model` | Murphi models of the reorder buffer and tile buffer (needs the `rumur` package) |
| `make formal` | SymbiYosys proofs |
| `make mutants` | every planted test bug of `dv/mutants/mutants.tsv`, each on a copy |
| `make mutants-prove` | the eqy proofs of the planted test bugs marked equivalent |
| `make pnr` | fails: there is no layout flow yet (see Known issues) |

`make lint` and `make elab` check both builds (`BUILDS`, 0 and 1) at both
widths (`LANES_ALL`, 96 and 24). `make test` builds three top-level models:
build D at 96 and 24 lanes and build R at 96 lanes. Build R runs its own
tests (`dv/tb/test_build_r.py`) and a main-path subset of build D's
(`R96_TESTS` in the `Makefile`), to keep CI within its time.

The test command runs lint, elab and every step of `make test` in one make
job pool sized by `nproc`. Each top-level model is built once, in
`build/tb/r<build>_l<lanes>`, and its tests then run in parallel, one
simulator process per test, because a failed assertion stops the simulator.
For build D at 96 lanes every test runs. At 24 lanes the `L24_TESTS` subset
of the `Makefile` runs: the main path, the error, reset and packing-change
tests and the sequencer's catching tests. The reset tests run again at four
more seeds (`SEEDS`), which change the simulator's random initial values and
the stimulus. Each unit testbench runs at both widths. The planted test bugs
of a unit run once its testbench has passed in the same run, the
sequencer's on 24-lane copies of the whole block after the 24-lane suite,
and the step fails when an outcome differs from the table
(`doc/verification.rst`, planted test bugs). Compiler output is cached with
ccache across the builds of one run, because every build compiles the same
Verilator runtime and most copies the same model files.

`make -C dv/tb` runs the top-level suite on its own. It collects the tests of
every `dv/tb/test_*.py` module, and the `test_build_r*` modules only for
`BUILD_R=1`. It takes `TESTS`, `COCOTB_TEST_MODULES`, `SIM_BUILD`,
`SOURCE_ROOT` (a copy of the tree to build from), `LANES`, `BUILD_R`, `SEED`,
`JOBS` and `PRS_LONG=1` (adds the `test_long_*` tests).

A top-level test listed in `dv/tb/known_issues.txt` that fails is reported
as a known issue and does not fail `make test`, and a listed test that
passes is reported as such. The closing line of each suite counts them
apart, for example `65 passed, 1 known issues, 0 failed`. The listed tests
are:

| Test | Models | Issue |
|---|---|---|
| `test_target_port_busy` | all | weight port busy 88.7 % of job cycles against the 90 % target with RVALID withheld on 10 % of cycles |
| `test_error_weight_slverr` | `LANES` = 24 | with the decoder at the array's rate only about 3 bursts are outstanding when the faulted beat returns, against the test's check of 16; `test_error_weight_sixteen_in_flight` and `test_error_weight_next_job_in_flight` hold R until 16 are out and pass at both widths |
| `test_target_port_busy`, `test_port_engine_idle`, `test_target_array_use` | `LANES` = 24 | these check the 96-lane targets; the 24-lane decoder takes at most a quarter of a weight beat per cycle (port busy 23.6 %), and the array use target counts 96 lanes |

`.ci/run` on a clean clone of this tree passed in 939 s (15.7 minutes) on
the development machine with 8 cores and nothing else running, just above
the 15 minutes aimed at (1,423 s on the previous tree). With this tree's
test setup but the RTL before the second narrowing pass, a clean-clone
`.ci/run` pinned to two cores with `taskset` passed in 3,745 s (62.4
minutes), just above the 60 minutes aimed at, while other jobs ran on the
other six cores. The copies
of the planted test bugs now reuse the cached objects of the product's
build, because every testbench names its sources relative to its own
folder. For an array row's copy 102 of 103 objects came from the cache, and
the build took 18 s of processor time against 232 s for the first build.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit (`rtl/cor` is the build R correction unit), `.f` file lists, shared includes in `rtl/include` |
| `include/` | C register header |
| `dv/` | transaction model, top-level and unit testbenches, bound checkers, mutants |
| `model/` | Murphi protocol models |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis, timing and elaboration scripts |
| `doc/` | interface specification, microarchitecture, design review, synthesis notes |

## Measured results

Every figure below is measured by the testbench from port and internal
signals (doorbell write to interrupt), not by counters in the design. The
target figures are the requirement's.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Weight port busy, five-trit, K = N = 2,048, read latency 180, RVALID withheld on 10 % of cycles | at least 90 % of job cycles | 88.7 % | `make test` (`test_target_port_busy`) |
| The same with the stalls applied per ID and beats of different IDs interleaved | at least 90 % | 97.1 % | `make test` (`test_target_port_busy`) |
| Port cycles left idle by the engine after the first beat | 0 | 0 in order, 0 with IDs reordered | `make test` (`test_port_engine_idle`) |
| Array use, three-of-four, K = N = 2,048, read latency 180 | at least 86 of 96 lookups per cycle | 92.1 | `make test` (`test_target_array_use`) |
| Batch 8 against batch 1, three-of-four, same shape | at most 1.15 times the cycles per token, same weight beats | 0.966 | `make test` (`test_target_batch8`) |
| Idle array cycles at a packing change, every ordered pair | at most 64 | 20, and 0 at 24 lanes (N = 512) | `make test` (`test_target_packing_change`) |
| Full-size synthesis, LANES = 96, build D, ASAP7 WC, 575 MHz, on the tree before build R | no negative setup slack | +98.2 ps, 675,506 instances, 27 SRAM macros | `make synth` (`doc/synthesis.rst`) |
| The same, build R, current tree | no negative setup slack | +140.3 ps, 469,016 instances, 34 SRAM macros (831,209 before the units narrowed) | `make synth BUILD_R=1` |
| Synthesis of the layout configuration, LANES = 24, build D | no negative setup slack | +156.3 ps, 179,467 instances, 29 SRAM macros (233,535 after the first narrowing pass, 483,796 before) | `make synth LANES=24` |
| Largest unit of the 24-lane engine | at most 60,000 cells (layout aim) | 44,905 (activation unit) | `make synth LANES=24` |
| Whole 24-lane engine | near 60,000 cells (layout aim) | 179,467 (missed, see Known issues) | `make synth LANES=24` |

The weight port figure cannot reach 90 % under these stalls. The first beat
comes at cycle 196 (180 of them read latency), the job ends 105 cycles after
the last beat, and one cycle in ten is withheld in between, so every engine
stays below 90 %. The engine itself idles the port on no cycle after the
first beat. The requirement's target stands and the shortfall is listed
below.

Two further figures are reported by the tests and have no target: a job
whose activations do not fit the scratchpad beside the previous job's waits
15,689 cycles for space (`test_scratchpad_wait`), and a batch change between
queued jobs (1 to 8 and 8 to 1) leaves the array idle for 0 cycles
(`test_batch_change_queued`).

## Known issues

- The weight port busy target (90 %) is missed with RVALID withheld on 10 % of
  cycles (88.7 %, `test_target_port_busy`, listed in `dv/tb/known_issues.txt`).
- Area: after two narrowing passes the 24-lane engine is 179,467 cells
  (`make synth LANES=24`), about three times the roughly 60,000 cells a
  layout machine routes, so the aim of a whole engine near 60,000 is missed.
  Every unit is under 45,000 cells (`doc/synthesis.rst`). Further cuts need
  the datapaths that run at the array's rate to be time-shared.
- Build D at 96 lanes has not been synthesized whole since build R landed.
  Build R at 96 lanes passes (+140.3 ps at WC) and every unit passes in its
  own run at both widths. At 24 lanes in build R the decoder's unit run
  keeps only +7.0 ps, and the whole engine has not been synthesized in that
  configuration.
- The behavioural RAM model holds its read data until the next read, but the
  platform macro model changes it on every access and drives X on a cycle
  without one. Dequantize's output buffer, pair store and scale store use
  read data on later cycles, so they rely on the hold; other units were not
  checked. No test runs with the macro models (`doc/design_review.rst`,
  CR-10).
- Per-group jobs are held by dequantize: a per-group job at K = 32,768 leaves
  the array idle 14.9 % of its cycles at 96 lanes and 30.8 % at 24 lanes
  (`test_group_k_32768_array_idle`, which reports the figure and has no
  target).
- The array relies on the lookup tables being as the interface defines them,
  because a lookup adds two pair entries. The assertion `a_entries_add_up`
  checks every table write in simulation.
- The activation fetch tracks the address of the head burst from a copy of
  the job records taken a cycle late, so it relies on a record holding until
  its job completes. Its assertion `a_tag_addr` is not switched off while a
  flush is requested.
- `test_error_abort_full_buffers` infers that the decoder's input buffer and
  the quantizer's beat buffer are full from port timing, not from the
  buffers, and `test_packing_batch_reorder` does not check that the port
  model reordered any response.
- There is no layout flow: `make pnr` fails, so there is no routed layout, no
  gate-level test and no hold sign-off. `make synth` reports hold before
  placement but does not judge it.
- The simulation model of the clock gate (`prs_clk_gate`) samples its enable
  on the falling clock edge rather than as a transparent-low latch, so an
  enable that changes while the clock is low is missed in simulation. The
  testbenches of the units that use gates drive inputs just after the rising
  edge.
- At 24 lanes, with the decoder at the array's rate, `test_error_weight_slverr`
  sees about 3 bursts in flight when its faulted beat returns (listed); the
  hold-based tests check 16 in flight. The two-bit and five-trit packings are
  decoder-bound at 24 lanes by the same ratio as at 96 lanes (16 and 20
  groups per cycle against 24 lanes).
- The weight fetch proof in `make formal` is bounded at depth 17. The first
  reuse of a reorder slot drains at step 19, so the proof does not reach it.
- Planted test bugs (`doc/verification.rst`): every row runs in `make test`.
  27 are killed, six are proved equivalent with eqy (`make mutants-prove`,
  outside CI) and M22 is waived with its reason. M22's argument rests on the
  dequantize multiplier's readers and was not run again after dequantize
  changed.
- Some accumulator bounds are asserted only at the top level, because the
  array and dequantize testbenches drive correction entries and spans past
  the derived limits; inside the adder trees a stage is checked only when its
  input was in range the cycle before.
- `.ci/run` takes 15.7 minutes on 8 cores and 62.4 minutes on two cores
  (see Running), so both CI time aims are narrowly missed.
- `make coverage` has only run on part of the top-level suite, and coverage
  and formal are not part of CI.
- Top-level tests with N = 32,768 or 65,536 at batch 4 and 8 run only under
  `PRS_LONG=1`, because the bit-exact model is slow on them.
- Build R at 24 lanes is tested by the unit testbenches and by
  `make test-top-l24-full` (outside CI), not by CI's top-level suites.
