# Batiscan-BSU

Batiscan-BSU is a lidar blooming suppressor IP in SystemVerilog. It takes the
echo streams of up to four SPAD receiver heads, predicts for every echo the
optical flare that saturated neighbors in a 5x5 (or 3x3) window throw onto it,
and flags or removes the echoes that the flare explains. Records leave on one
AXI4-Stream towards the point-cloud DMA. It targets one 96 MHz clock in IHP
SG13G2 with the PDK's SRAM macros.

```
 head h (x NUM_HEADS)                                                 shared
 s_axis[h] -> ingress -> classifier -> pixel FIFO -> window former <-> line store (SRAM, TDM)
                                                          |
                                                          v  final, early, end of frame
                          scheduler (finals first, WRR) -> scorer (8 lanes) -> egress -> m_axis
 APB4 -> register file (shadow, arm, committed set, frame banks, statistics) -> irq_o
```

## Features

- One to four heads, each up to MAX_COLS (64 to 1024) columns by 1024 rows,
  one to four echoes per pixel, 32-bit AXI4-Stream input per head that never
  back-pressures.
- Per-head framing checks (extra echo, short and long line, truncated and long
  frame, FIFO overflow, disable), each counted; an error affects only its head.
- Aggressor classification from the pile-up flag or amplitude and width
  thresholds, intensity from a 32-entry width table.
- Flare sum over a 5x5 or 3x3 window with a programmable 24-entry kernel and a
  16-entry range-difference table, exact in 33 bits; ghost test with floor and
  margin; 8-bit confidence; modes off, flag and remove per head.
- One shared scoring engine of eight lanes, finals first and weighted
  round-robin for the rest.
- Shared 2048-record egress buffer with a 256-record reserve per head, pool
  shares, ghost-first then whole-pixel drops that never touch another head, and
  deficit round-robin output.
- APB4 register file with per-head shadow registers committed whole at a frame
  start, per-frame statistics, error counters and an interrupt. The C header is
  `sw/bsu_regs.h`.

The specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, and the review findings are in `doc/design_review.rst`.

## Running the checks

The test command, which CI runs through `.ci/run`, is

```
make -k ci
```

It runs `make lint` (Verilator `-Wall` and slang on every shipped build),
`make test` (reference-model tests, unit testbenches and the top-level scenes
in the four-state simulator and in Verilator) and `make elab` (the synthesis
tool reads the whole design and refuses latches, loops and undriven or
multiply driven nets), `make formal` (SymbiYosys proofs, see
`formal/README.rst`) and `make mutants` (the deliberate test bugs of
`dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its
unit test). `make synth` runs synthesis and timing outside CI. The vendor tools
behind these targets are described in `tools/README.rst`.

## Measured results

Each figure names the make target or script that measured it. The default
build is NUM_HEADS 2, MAX_COLS 512, ECHOES 3, KERNEL_RADIUS 2.

| Result | Target | Measured | Measured by |
|---|---|---|---|
| top-level scenes matching the model bit for bit, both simulators | every scene | 116 of 120 runs pass (60 scenes x 2 simulators); the 4 failing runs are known issues below | `make test` |
| latency, worst (last record minus two line times), 2 heads x 3 echoes | at most 160 cycles | 142 cycles | `python3 dv/measure.py` |
| same, 2 heads x 4 echoes | at most 160 cycles | 145 cycles | `python3 dv/measure.py` |
| same, 4 heads x 3 echoes | at most 160 cycles | 148 cycles | `python3 dv/measure.py` |
| same, 4 heads x 4 echoes | at most 160 cycles | 153 cycles | `python3 dv/measure.py` |
| isolation at 5 % egress, 2 heads: head 1 losses | none | none; head 0 losses equal its drop counter | `make test` (scene `isolation`) |
| isolation at 5 % egress, 4 heads: head 1 losses | none | 200 records (known issue) | `make test` (scene `isolation`) |
| worst setup slack at 96 MHz, slow corner, synthesis layout estimate | at least 0 | +0.44 ns (-1.61 ns with ideal clocks and no repair) | `make synth` |
| cells of the default build, with 7 SRAM macros | none set | 106,871 cells (19,896 registers), 3.61 mm2 | `make synth` |
| mutants killed by their tests | at most two waived | 28 of 30 killed, 2 waived with reasons | `make mutants` |
| formal proofs: scheduler wait bounds, no idle cycle, token order; egress balance, order and pixel integrity; line-store partitions | every property, depth stated | 34 of 34 tasks pass; the egress data path and whole-egress checks are bounded (depths in `formal/README.rst`) | `make formal` |

The masking-quality figures (halo and true echoes masked) are not measured on
the RTL yet, and no layout has been run.

## Known issues

`dv/known_issues.txt` lists every known failing test, missed target and
feature not yet built, one line each with its reason. The main ones:

- At four heads the isolation case loses records of the quiet head at a frame
  end, because the flush of the last two rows runs unpaced once the next frame
  has started.
- The latency target cannot be met by a head slower than the reference rate,
  because a center must wait R pixel intervals for its window.
- Coverage, the masking-quality measurement, the register-header test against
  the RTL and the layout are not built yet.
