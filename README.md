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

The repository also holds the suppressor's companion block, the histogram
engine (`bsu_hist_top`). It sits in front of the suppressor, takes each head's
first-photon timestamps from the SPAD front end, builds one histogram per
pixel, corrects the pile-up of first-photon detection, and sends up to
ECHO_LIMIT echoes per pixel in exactly the suppressor's ingress format, so each
of its outputs connects straight to one `s_axis` of `bsu_top`. The two blocks
share only primitives (FIFO, reset synchronizer, RAM wrappers).

```
 head h (x NUM_HEADS), nothing shared between heads but the register file
 s_axis[h] -> ingress -> hit FIFO, descriptor FIFO -> accumulator (two banks, 2P SRAM)
                                                          |  sealed bank, bin by bin
                                                          v
                              scan (GROUP lanes: survival, log table, windows, runs, echo list)
                                                          |  items
                                                          v
                              echo stage (offset divider, beat buffer, pacing) -> m_axis[h]
 APB4 -> register file (shadow, arm, statistics, error counters) -> irq_o
```

## Features

### Blooming suppressor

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
  round-robin for the rest, with early turns counted in cycles and cut short
  while another head's pixel FIFO is filling.
- Shared 2048-record egress buffer with a 256-record reserve per head, pool
  shares, ghost-first then whole-pixel drops that never touch another head, and
  deficit round-robin output.
- APB4 register file with per-head shadow registers committed whole at a frame
  start, per-frame statistics, error counters and an interrupt. The C header is
  `sw/bsu_regs.h`.

The specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, and the review findings are in `doc/design_review.rst`.

### Histogram engine

- One to four heads (NUM_HEADS), each with its own pipeline; groups of 8, 16
  or 32 pixels (GROUP), 256 to 1024 bins per pixel (BINS, at most 32 x GROUP),
  one to four echoes per pixel (ECHOES), up to 1024 columns (MAX_COLS).
- 32-bit photon beats per head with shot, group, line and frame markers, one
  per cycle, never back-pressured; framing checks (short and long line,
  truncated and long frame, too many shots, hit FIFO overflow, disable), each
  counted, with the open group sealed as a discard group and no other head
  touched; hits beyond the histogram, second hits of a lane in one shot and bad
  lanes discarded and counted.
- Two histogram banks per head in two-port SRAM, one hit per cycle with
  forwarding, each word with a live bit in flops, so a bank is cleared in one
  cycle after its scan, or at the seal of a discard group, whose bank the next
  group fills at once; discard groups sealed in a row wait and publish as one,
  so any number of frames can be cut between two group ends.
- Coates pile-up correction from a generated 256-entry log table, telescoped
  window sums, ambient from a blind zone, threshold with raw-count and
  survival guards, runs with width and pile-up flag, and an echo list of at
  most ECHO_LIMIT entries in range order with evictions counted.
- Echo range with a parabolic sub-bin offset (a pipelined divider, no divide
  operator), or the center of the peak bin for a piled-up echo; amplitude
  above ambient; pixel starts spaced by PIXEL_GAP.
- Every group carries a copy of its frame's committed configuration, so no
  group runs on two configurations.
- APB4 register file with per-head shadow registers committed whole at a frame
  start, per-frame statistics, error counters and an interrupt. The C header is
  `sw/bsu_hist_regs.h`.

The engine's specification is `doc/hist_interface.rst`, its design is explained
in `doc/hist_architecture.rst`, and its review findings (HR-1 to HR-7) are in
`doc/design_review.rst`.

## Running the checks

The test command, which CI runs through `.ci/run`, is

```
make -k ci
```

Every target covers both blocks. It runs `make lint` (Verilator `-Wall` and
slang on every shipped build of each top, and the formatter's check of the RTL
and the testbenches), `make test` (reference-model tests, unit testbenches,
the top-level scenes of each block in the four-state simulator and in
Verilator, and the register-header tests through DPI), `make elab` (the
synthesis tool reads each whole design and refuses latches, loops and
undriven or multiply driven nets), `make coverage` (line, branch and
cover-point counts of every Verilator run of `make test`, merged by
`dv/coverage.py` and checked against 90 % per file and in total and against
the cover points of `doc/test_plan.rst`), `make formal` (SymbiYosys proofs,
see `formal/README.rst`) and `make mutants` (the deliberate test bugs of
`dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against
its test).

Outside CI, `make quality` measures the suppressor's masking quality on the
RTL's output, `make quality-hist` measures the engine's echo quality on the
reference model, `make synth` and `make synth-hist` synthesize and time the
default build of each block, `make pnr` lays out a reduced build of the
suppressor (see `pnr/README.rst`) and `make signoff` runs the equivalence
check and the gate-level runs. The vendor tools behind these targets are
described in `tools/README.rst`.

## Measured results

Each figure names the make target or script that measured it. The default
build is NUM_HEADS 2, MAX_COLS 512, ECHOES 3, KERNEL_RADIUS 2.

| Result | Target | Measured | Measured by |
|---|---|---|---|
| top-level scenes matching the model bit for bit, both simulators | every scene | 876 of 958 runs pass (479 scene runs x 2 simulators); the 82 failing runs are the 41 listed known issues: 18 scenes that break the rate rule for narrower frames, 22 `burst_echoes_*` scenes beyond the burst limit and the slow-head latency case | `make test` |
| latency, worst (last record minus two line times), 2 heads x 3 echoes | at most 160 cycles | 146 cycles | `python3 dv/measure.py` |
| same, 2 heads x 4 echoes | at most 160 cycles | 149 cycles | `python3 dv/measure.py` |
| same, 4 heads x 3 echoes | at most 160 cycles | 152 cycles | `python3 dv/measure.py` |
| same, 4 heads x 4 echoes | at most 160 cycles | 157 cycles | `python3 dv/measure.py` |
| isolation at 5 % egress, 2 heads: head 1 losses | none | none; head 0 losses equal its drop counter | `make test` (scene `isolation`) |
| isolation at 5 % egress, 4 heads: head 1 losses | none | none; head 0 losses equal its drop counter | `make test` (scene `isolation`) |
| halo echoes masked, physical scenes on held-out seeds | at least 97 % | 99.75 % | `make quality` |
| true echoes masked, same scenes | at most 1 % | 0.00 % | `make quality` |
| worst setup slack at 96 MHz, slow corner, default build | at least 0 | +2.324 ns by the layout estimate (8.09 ns reached); +1.524 ns with ideal clocks and no repair | `make synth` |
| cells of the default build, with 7 SRAM macros | none set | 175,617 cells (33,236 registers), 4.78 mm2 | `make synth` |
| reduced build (2 heads, 64 columns, 1 echo) laid out: setup slack slow / fast | at least 0 | +1.607 / +4.854 ns | `make pnr` |
| same: hold slack slow / fast | at least 0 | +0.265 / +0.140 ns | `make pnr` |
| same: cells, area, utilization, wire length | none set | 197,439 cells after routing (153,616 synthesized), 2.87 mm2 of cells plus 0.81 mm2 of macros in a 7.39 mm2 core, 43.5 % outside the macros, 8.22 m | `make pnr` |
| same: unrouted nets, router DRC violations | none | 0, 0 | `make pnr` |
| same: routed netlist equal to its RTL; gate-level scene and reset from X | proved; both pass | proved; both pass | `make signoff` |
| line and branch coverage, every RTL file and in total | at least 90 % each | 99.6 % of lines (3,208 of 3,220) and 99.4 % of branches (1,384 of 1,392) over both blocks; the suppressor's files 99.7 % of lines (2,075 of 2,082) and 99.2 % of branches (889 of 896), each at least 97.1 % of lines and 95.1 % of branches (`bsu_window_former.sv`, whose constant function for the job queue's depth runs only during elaboration and counts as uncovered) (per file in `build/coverage/report/report.txt`) | `make coverage` |
| cover points of the test plan | every point hit | every point hit, two bins waived with reasons | `make coverage` |
| mutants killed by their tests | at most two waived | 35 of 38 killed (M70 to M74 added for the window's job queue, M75 to M77 the faults of the three retired rows on the lines that now do their jobs), 2 waived with reasons (M08, M23), 1 proved equivalent (M32, `formal/scorer_heads.sby`); 3 rows retired when their lines left the RTL | `make mutants` |
| formal proofs: scheduler wait bounds, no idle cycle, token order; egress balance, order and pixel integrity; line-store partitions; configuration commit | every property, depth stated | 53 tasks pass; unbounded or bounded per property, with depths and sizes, in `formal/README.rst` | `make formal` |

Coverage per RTL file of the suppressor, from the same `make coverage` run,
which merged the 556 passing Verilator runs at the top level (438 of the
suppressor, 118 of the engine) and 24 unit runs:

| File | Lines | Branches |
|---|---|---|
| `bsu_window_former.sv` | 97.1 % (204 of 210) | 95.1 % (77 of 81) |
| `bsu_window_flush.sv` | 100 % (129) | 98.4 % (63 of 64) |
| `bsu_window_park.sv` | 100 % (13) | 100 % (8) |
| `bsu_scorer.sv` | 100 % (330) | 100 % (95) |
| `bsu_scorer_lane.sv` | 100 % (73) | 100 % (21) |
| `bsu_scheduler.sv` | 99.5 % (185 of 186) | 98.9 % (92 of 93) |
| `bsu_egress_admit.sv` | 100 % (176) | 100 % (93) |
| `bsu_egress_pages.sv` | 100 % (191) | 100 % (88) |
| `bsu_egress_arbiter.sv` | 100 % (78) | 100 % (42) |
| `bsu_egress.sv` | 100 % (35) | 100 % (10) |
| `bsu_regfile_head.sv` | 100 % (154) | 100 % (67) |
| `bsu_regfile.sv` | 100 % (59) | 100 % (19) |
| `bsu_ingress.sv` | 100 % (87) | 100 % (41) |
| `bsu_classifier.sv` | 100 % (67) | 100 % (34) |
| `bsu_window_regs.sv` | 100 % (105) | 98.1 % (52 of 53) |
| `bsu_line_store.sv`, `bsu_sram_1p.sv`, `bsu_fifo.sv` | 100 % (47) | 100 % (25) |
| `bsu_commit_check.sv` (simulation only) | 100 % (112) | 100 % (52) |
| `bsu_pkg.sv`, `bsu_reset_sync.sv`, `bsu_top.sv` | 100 % (30) | 100 % (10) |
| total | 99.7 % (2,075 of 2,082) | 99.2 % (889 of 896) |

Proofs of `make formal`, with their reach (details and sizes in
`formal/README.rst`):

| Property | Method | Reach |
|---|---|---|
| scheduler: final and early wait bounds, no idle cycle, token order | PDR | unbounded, 2 and 3 heads |
| scorer: head numbers of the issue word and every stage in range | PDR | unbounded, 1 to 4 heads |
| egress: admission balance, queue room, write order, last marking | PDR | unbounded at the shipped size |
| egress: buffer balance | PDR; BMC | unbounded at the shipped size; 20 cycles inside the whole egress |
| egress: output balance, last bit, whole pixels, raster order at the arbiter | PDR | unbounded |
| egress: record integrity and order through the SRAM and page links | BMC | 16 cycles at 4 pages of 2 records, every page reused twice |
| egress: raster order, whole pixels and last bit on the whole egress | BMC | 11 cycles at the formal size |
| egress: no run out of pages | BMC | 17 cycles at the formal size |
| line store: no write outside the head's partition | PDR | unbounded, 2 and 3 heads |
| commit: register file, classifier and FIFO keep every pixel on its own configuration | k-induction; PDR | unbounded |
| commit: a frame's bank holds until its token leaves the scorer | k-induction | unbounded, R = 1 and 2 |

The layout, sign-off, synthesis, masking-quality and latency figures were
measured on the suppressor logic of this landing, each by the make target or
script named in its row.

### Histogram engine

The default engine build is NUM_HEADS 2, GROUP 16, BINS 512, ECHOES 3,
MAX_COLS 512. The requirements set no target for the engine's quality figures,
so they are reported as measured.

| Result | Target | Measured | Measured by |
|---|---|---|---|
| top-level scenes matching the model bit for bit (output beats, statistics, error counters), both simulators | every scene | 236 of 236 runs pass (118 scene runs at ten builds x 2 simulators), the cut scenes included | `make test` |
| unit testbenches of the accumulator and the lane, both simulators | every run | 16 of 16 pass (5 and 3 builds) | `make test` |
| register-header test through DPI, both simulators | every run | 6 of 6 pass (3 builds) | `make test` |
| latency after a group end, idle engine (specification: `BINS + W + GROUP x max(PIXEL_GAP, ECHO_LIMIT) + 64`) | within the bound | 561 of 628 cycles (`hand_worked`), 560 of 628 (`empty_pixels`), 1,415 of 1,508 at `PIXEL_GAP` 58 (`pixel_gap`) | `make test` |
| sustained group interval, default build | none set | group ends every 596 cycles keep up (`rate_inside`); a head clearly outside the rule overflows, counted (`rate_outside`) | `make test` |
| reference head at the largest BINS of each GROUP | keeps up | no error, every group sent (`review_hr4`) | `make test` |
| true surface echoes reported within one bin of their range | none set | 53.3 % of 2,230 (reference model on physical scenes) | `make quality-hist` |
| false echoes per pixel | none set | 0.038 over 3,072 pixels (reference model) | `make quality-hist` |
| second echoes recovered behind a piled-up first, with / without the correction | none set | 54.8 % / 0.7 % of 1,024 (reference model; the uncorrected variant exists in the model only) | `make quality-hist` |
| worst setup slack at 96 MHz, slow corner, default build | at least 0 | +0.678 ns with ideal clocks and no repair; +0.039 ns by the layout estimate | `make synth-hist` |
| cells of the default build, with 16 two-port SRAM macros (512 x 32) | none set | 216,987 cells (45,225 registers, 2,048 of them live bits of the banks), 6.19 mm2 | `make synth-hist` |
| line and branch coverage of every engine file | at least 90 % each | 99.6 % of lines (1,133 of 1,138) and 99.8 % of branches (495 of 496) over the engine's files; every file at least 95.9 % of lines (`bsu_hist_regfile_head.sv`) and 90.0 % of branches (`bsu_sram_2p.sv`, 9 of 10), the packages hold no statement that runs; merged with the suppressor's runs in the same report | `make coverage` |
| mutants of the engine's draw killed by their tests | at most two waived | 31 of 36 killed (M40 by the raster-order check added after the draw, M65 to M69 added for the merge of discard groups and the publication of a merged run, M78 the fault of the retired row M43 on the line that now does its job), 4 proved equivalent (M46 and M62 by a miter against the clean module in every listed build, M57 by `formal/hist_restart.sby`, M64 by `formal/hist_evictions.sby`), 1 waived with its reason (M49); 1 row retired when its line left the RTL | `make mutants` |
| formal proofs at small sizes (GROUP 2, BINS 8): hit counting, bank ownership and the hand-back of a discard group's bank, the merge of discard groups with no seal waiting for the group queue, descriptors and group order through the accumulator and the scan, the echo stage's output order, marks, pixel gap and the publication of a merged run | every property, depth stated | 8 tasks pass, every goal unbounded (k-induction or PDR); raster order per head is checked in simulation only | `make formal` |
| formal proofs at the default and the largest build: statistics counters restart on a zero increment, a group's evictions stay below 2^14 with the scan's word streams and echo limits proved on the engine's top; miters of the mutants proved equivalent, with two killed rows as controls | every property, depth stated | 45 tasks pass: 11 restart and 16 eviction tasks (6 of them covers), every goal unbounded (PDR or k-induction), and 18 miter builds (9 proved equal, 9 of the control rows found different); the eviction proof's parts are joined by an argument, not by a tool | `make formal` |

The quality figures come from the reference model, which matches the RTL bit
for bit on every regression scene. The engine has not been laid out yet, and
its gate-level runs are not written.

## Release

The suppressor's release holds every feature listed above, as the
specification in `doc/interface.rst` describes it, and the results in its
table were measured on it. `make pnr` and `make signoff` passed on the reduced
build. No known issue corrupts a record or hangs the block. Every
failing scene below but the slow-head latency case loses a frame that is
counted as a head error, and each lies outside a limit that the specification
states: the rate rule for narrower frames or the burst limit of the head
timing model.

For this landing, `make -k ci` ran on a clean clone of its RTL with an empty
home folder in 96 minutes on this eight-core machine, which other runs shared
for part of that time. Lint, test, elab and coverage passed. Formal passed 105
of 106 tasks and mutants 73 of 74 active rows: the proof `egress_path`
`prove_output` and the miter of M62 at three heads ran out of time, two PDR
proofs that ended within seconds to minutes in other runs of the same models.
The formal runner now starts a task or a miter build that runs out of time
again, up to three attempts. After that change `make formal` passed on a clean
clone (106 tasks in 11 minutes, none retried) and row M62 passed again
(`run_mutants.py --only M62`). Besides the runner, only documents and one
helper call in a model test changed after that CI run.

The histogram engine is new and not released yet. Every unit of its plan is in
RTL and wired into `bsu_hist_top`, and the engine is tested at the top in both
simulators, with unit testbenches for the accumulator and the lane, the
register-header test, proofs, mutants and coverage in `make -k ci`, and one
synthesis run of the default build. It has not been laid out, it has no
gate-level runs, and the system test that chains it into the suppressor is not
written yet.

## Known issues

`dv/known_issues.txt` lists every known failing test, missed target and
weakness, one line each with its reason. The main ones:

- A frame much narrower than the one before it needs blanking or a slower
  pixel rate in its first R rows (the rate rule in `doc/interface.rst`),
  because its rows share the head's line-store slot with the flush sweeps of
  the old width, and the engine scores the flushed centers too. Scenes that
  break the rule overflow the pixel FIFO, a counted head error, and stay
  listed because they expect no overflow. The rule counts line-store slots
  only, so a frame at its exact edge keeps little margin when the engine
  back-pressures the window former.
- A burst of 8 pixels with more echoes than the pixels around it overflows the
  pixel FIFO once its centers need more engine cycles than the head can hold
  while the row that releases them arrives (`8 x n x PHASES <= K x P`, with P
  the interval of that row). K depends on the head count, on whether the burst
  repeats in the rows below and on the steady load, and the burst table of the
  head timing model in `doc/interface.rst` gives it for steady loads up to
  75 % of the engine. The `burst_echoes_*` scenes that overflow stay listed
  because they expect no overflow. The scenes burst on one head at a time, and
  none runs above 75 %.
- Flushed centers count where they are released, about one per cycle behind a
  much narrower frame, and their bursts have a limit of their own (K = 22.6 at
  one head down to 9.6 at four). The window's job queue is sized for runs at
  that limit on every head at once, with one entry of margin that the
  regression shows only at three heads. No scene places flushed echoes at
  random, and repeated flushed bursts are run at one head only.
- A frame's first pixel in row R waits for its frame bank, which frees when
  the frame two back has left the scorer. By reasoning, a one-head build at
  R = 1 and four echoes keeps only a few cycles of margin when a 16-column
  frame follows a cut frame behind a run of four-echo flushed centers at
  their burst limit, and flushed bursts released at longer intervals than the
  ones run may exceed what the head holds. No scene runs either case.
- The latency target cannot be met by a head slower than the reference rate,
  because a center must wait R pixel intervals for its window.
- The equivalence check of the routed netlist proves a correct netlist equal in
  minutes, but a netlist with one gate changed ended without an answer after
  30 minutes rather than with a counterexample; `make signoff` fails on it
  either way.

For the histogram engine:

- No system test chains `bsu_hist_top` into `bsu_top` yet, so the
  suppressor's records behind the engine are not checked against a chained
  model, and the retroreflector sweep is checked at the engine's output only.
- The engine is not laid out. The layout's configuration and the gate-level
  runs know the single-port macros only.
- Far above saturation the survivors run out on the pulse's leading edge, so a
  piled-up echo's range moves onto that edge, up to six bins before the
  reflector's center (scene `review_hr2`).
- The model cannot tell exactly which beat overflows the hit FIFO, so the
  overflow scenes compare the output as an in-order prefix and check the
  counters, and no RTL scene refuses a frame start for lack of room.
- The engine's model asks a frame start for more room than the specification
  does, and under back-pressure it bounds the FIFOs' room from its own
  estimates, so it refuses scenes with three or more cuts close together
  while the output is held low. No scene covers such a run, and no regression
  scene shows a difference in the room rule.
- Raster order per head is checked by an assertion in every simulation; the
  proofs cover the echo stage in a constrained environment only.
