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
```

## Features

The features below are in the RTL, wired into `prs_top` and exercised by the
top-level tests (build D, `LANES` = 96):

- Ring of descriptors with full field checks, two jobs in flight, completion
  records in ring order, FENCE, level interrupt.
- Weight fetch with 16 bursts of up to 1 KiB in flight over four IDs and a
  reorder buffer in single-port RAM banks.
- Three weight packings (two-bit, five trits per byte, three of four) decoded
  at one beat per cycle, with illegal codes reported precisely.
- Per-token absmax INT8 quantization with exact rounding, a 64 KiB scratchpad
  ring, batch 1 to 8 with tile replay from a 48 KiB tile buffer.
- 41-entry lookup tables per group of four activations, 96 lookups per cycle,
  three rows per lane row for slices of 128 elements or fewer.
- Scales per tensor, per row and per row and 128-element group, with the
  compensated FP32 accumulation of the specification and BF16 output.
- Precise errors with the outcome of the specification, including the
  commit rule that holds a row block's writes until its last tile is checked
  and the previous block is acknowledged.

The layout configuration with 24 lookups per cycle (`LANES` = 24) runs the
same streams in four quarter passes per tile and passes the top-level smoke
subset. Build R (affine ternary with residuals) is not built yet.

## Running

The test command, which CI runs on a clean clone after installing the Python
packages in `dv/requirements.txt`:

```
make lint elab test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build and width, first on the RTL as shipped, then with the bound checkers of the units in `rtl/prs_top.f`; waivers with their reasons are in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys reads each build and width and fails on a latch, a combinational loop or input-to-output path, or an undriven or multiply driven net |
| `make test` | model self-tests, unit testbenches, top-level suites, and the planted test bugs of the unit testbenches |
| `make test-top-l24-full` | every top-level test at `LANES` = 24, outside CI |
| `make synth` | full-size synthesis and static timing on ASAP7 (`doc/synthesis.rst`) |
| `make model` | Murphi models of the reorder buffer and tile buffer (needs the `rumur` package) |
| `make formal` | SymbiYosys proofs |
| `make mutants` | every planted test bug of `dv/mutants/mutants.tsv`, each on a copy |

`BUILDS` lists the builds that lint, elab and test check, each at both
widths (`LANES_ALL`, 96 and 24). It is `0` today, because build R does not
elaborate yet. Once it does, `BUILDS="0 1"` adds the build R models to every
flow, and CI then builds four top-level models (D/96, D/24, R/96, R/24).

All steps of `make test` share one make job pool sized by `nproc` (`JOBS=`
overrides it). Each top-level model is built once, in
`build/tb/r<build>_l<lanes>`, and its tests then run in parallel, one
simulator process per test, because a failed assertion stops the simulator.
At `LANES` = 96 every test runs. At 24 lanes the `L24_TESTS` subset of the
`Makefile` runs: the main path, the error, reset and packing-change tests.
Each unit testbench builds its models once, and the testbenches run in
parallel. The
planted test bugs of a unit run once its testbench has passed in the same
run, and the step fails when an outcome differs from the table
(`doc/verification.rst`, planted test bugs).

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
| `test_target_port_busy` | all | weight port busy 88.5 % of job cycles against the 90 % target with RVALID withheld on 10 % of cycles |
| `test_port_engine_idle` | all | 103 idle port cycles after the first beat with responses reordered across IDs; since the weight fetch gained more reorder slots the test passes and is reported as a listed test that passes |
| `test_target_packing_change` | `LANES` = 24 | the test counts lane rows for 96 lanes and stops at its first check |

`.ci/run` took 20 minutes on a clean clone on the development machine, which
has 8 cores: 1.1 minutes for the Python packages and lint, 1.2 for elab and
17.7 for test, 64 CPU-minutes in all. Lint and test failed on that commit,
for checker warnings and planted test bug lines that have since been fixed,
but every step ran to its end. Other jobs shared the machine during
that run (load average between 9 and 46), so an idle machine should be
faster. Pinned to two cores with `taskset -c 0,1`, on a later commit and a
quieter machine (load average 2 to 9), it took 50 minutes and passed, 80
CPU-minutes in all.

Roughly 26 CPU-minutes go to the 66 tests at 96 lanes (by the simulators'
own timing), 9 to the two whole-block builds, 1 to the 15 tests at 24 lanes,
1 to lint and elab, and the rest to the unit testbenches and their planted
test bugs. Build R at 96 lanes would add a whole-block build and a full suite
of its own (about 35 CPU-minutes), and its 24-lane subset about 5, which
would put two cores near 70 minutes, above the 60-minute limit. Before
`BUILDS` becomes `0 1`, the build R suite at 96 lanes therefore has to shrink
to the build R tests and a main-path subset (about 15 CPU-minutes with its
build), which puts two cores at about 55 minutes.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `.f` file lists, shared includes in `rtl/include` |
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
| Weight port busy, five-trit, K = N = 2,048, read latency 180, RVALID withheld on 10 % of cycles | at least 90 % of job cycles | 88.5 % | `make test` (`test_target_port_busy`) |
| The same with the stalls applied per ID and beats of different IDs interleaved | at least 90 % | 96.6 % | `make test` (`test_target_port_busy`) |
| Port cycles left idle by the engine after the first beat | 0 | 0 in order, 103 with IDs reordered | `make test` (`test_port_engine_idle`) |
| Array use, three-of-four, K = N = 2,048, read latency 180 | at least 86 of 96 lookups per cycle | 91.8 | `make test` (`test_target_array_use`) |
| Batch 8 against batch 1, three-of-four, same shape | at most 1.15 times the cycles per token, same weight beats | 0.964 | `make test` (`test_target_batch8`) |
| Idle array cycles at a packing change, every ordered pair | at most 64 | 20 | `make test` (`test_target_packing_change`) |
| Full-size synthesis, LANES = 96, ASAP7 WC, 575 MHz | no negative setup slack | +98.2 ps, 675,506 instances, 27 SRAM macros | `make synth` (`doc/synthesis.rst`) |

The weight port figure cannot reach 90 % under these stalls, because the
descriptor and first weight reads take about 366 cycles before the first beat
and one cycle in ten is withheld after it. The requirement's target stands and
the shortfall is listed below.

## Known issues

- The weight port busy target (90 %) is missed with RVALID withheld on 10 % of
  cycles (88.5 %, `test_target_port_busy`).
- With responses reordered across IDs the engine leaves the port idle for 103
  cycles per job (`test_port_engine_idle`). The decoder takes every beat
  offered then, so the likely cause is the reorder buffer's in-order drain
  holding slots, which has not been confirmed.
- Build R (affine ternary with residuals) is not built. The correction unit,
  its numerics and the build R tests are missing, and `BUILD_R = 1` does not
  elaborate.
- There is no `make pnr` target and no routed layout yet, so no gate-level
  test and no hold sign-off. `make synth` reports hold before placement but
  does not judge it.
- Area: the dequantize unit is about 102,000 instances and the 24-lane array
  alone about 87,000, above the roughly 60,000 cells aimed at for the layout
  configuration.
- The AXI4-Lite ready outputs of the register block depend combinationally on
  the other channel's inputs (`s_axil_rready` to `s_axil_arready`), which is
  the tightest path before placement.
- The weight fetch proof in `make formal` is bounded at depth 17, which does
  not reach the reuse of a reorder slot. An unbounded proof did not converge.
- `make coverage` has only run on part of the top-level suite (95.2 % of lines
  and 97.2 % of branches over 25 tests). Coverage, formal and mutants are not
  yet part of CI.
- Planted test bugs (`make mutants`, `doc/verification.rst`): 22 of the 30
  rows are killed, five (M05, M11, M12, M20, M22) are argued equivalent
  without an eqy or mcy proof, M28 survives because it only matters in
  build R, and M27 and M30 have not been run. No unit's share is in
  `make test` yet, and the sequencer and table builder rows need a top-level
  build each.
- At LANES = 24, `test_error_weight_slverr` sees 14 bursts outstanding when the
  faulted beat returns instead of the 16 it expects, and the target
  measurements have not been taken at that width. The 24-lane suite in
  `make test` is a smoke subset.
- The bound checkers are built with `-Wno-fatal` because several still give
  width warnings under `-Wall`.
- `.ci/run` took 26 minutes on the development machine, above the ten minutes
  aimed at, mostly in Verilator builds of the whole block at both array
  widths.
