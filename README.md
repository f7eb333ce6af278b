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

Build R (affine ternary with residuals) and the 24-lane layout configuration
are not built yet.

## Running

The test command, which CI runs on a clean clone after installing the Python
packages in `dv/requirements.txt`:

```
make lint elab test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | model self-tests, unit testbenches, top-level suite |
| `make synth` | full-size synthesis and static timing on ASAP7 (`doc/synthesis.rst`) |
| `make model` | Murphi models of the reorder buffer and tile buffer (needs the `rumur` package) |
| `make formal` | SymbiYosys proofs |
| `make mutants` | planted test bugs of `dv/mutants/mutants.tsv`, each run on a copy |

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

## Known issues
