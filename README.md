# Hatchel-RSP

Hatchel-RSP is an imaging-radar signal processor IP block in SystemVerilog.
One instance serves one radar head with four MMICs (16 RX at 25 Msample/s
each). It checks and aligns the chirp fragments, conditions the samples, runs
the range FFT and writes a radar cube to DRAM, then runs Doppler FFTs with
non-coherent integration, 2D CFAR and azimuth-elevation estimation and writes
a detection list. It is designed for one clock at 360 MHz on ASAP7, and the
full build does not yet meet that clock (see Known issues).

```
 4 x AXI4-Stream -> ingress x4 -> aligner -2 lanes-> conditioner -> range FFT -> cube writer --+
                    CRC, skid     3-chirp ring        DC, cal,       2 x R2^2 SDF  tiles         |
                                  event builder       window                                     v
 APB4 -> registers -> frame sequencer                                              memory port -> AXI4
                                                                                        ^   256-bit
        Doppler engine -> log2 map -> CFAR -> angle engine -> report writer ------------+
        2 x R2^2 SDF                 OS x CA   gather, 2D FFT   records, header
```

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | Normative specification: ports, registers, descriptors, formats, DRAM layouts, every fixed-point step |
| `doc/microarchitecture.rst` | Units, their streams and memories |
| `doc/common_library.rst` | Shared modules and their conventions |
| `doc/test_plan.rst` | Unit and top-level tests, targets, formal proofs and coverage |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `doc/mutants.rst` | The mutant table and how it is drawn and run |
| `sw/hr_rsp_regs.h` | C register header |

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, file list `rtl/hr.f`, bound checkers and their list in `rtl/sva/` |
| `dv/model/` | Bit-exact C++ reference model |
| `dv/unit/` | Unit testbenches (C++ Verilator harnesses) |
| `dv/top/` | Top-level testbench: MMIC drivers, AXI memory model, scene generator |
| `dv/mutants/` | Mutant table and the equivalence proofs of its surviving rows |
| `dv/formal/` | SymbiYosys proofs and their harnesses |
| `dv/coverage/` | Coverage dump bound into every test build |
| `dv/gate/` | Icarus reset check of a synthesized netlist |
| `syn/` | OpenROAD flow configuration, SDC, pre-placement and post-route timing scripts and the hold-repair hook for ASAP7 |
| `scripts/` | Twiddle table generator, the mutant scripts, the coverage report, the synthesis summary, the layout summary and the port list of the netlist reset check |

## Building and testing

The test command is:

```
make check
```

It runs lint, elaboration, the tests and the proofs in one parallel make,
counts each, and then runs `make mutants`. `make lint` runs Verilator `-Wall`
and slang on every unit and on `hr_top` at the full and the reduced build,
`make elab` runs Yosys on the same tops (no latch, combinational loop,
undriven or multiply driven net), `make test` runs every unit testbench, the
model self-tests and the top-level cases, with assertions on and random
initial state, and `make formal` runs the SymbiYosys proofs of `dv/formal`.
`make mutants` applies every row of the mutant table to its own copy of the
tree and runs its test or its equivalence proof, with the results of
`make test` as its baseline. `.ci/run` installs what these need, runs
`make check` and stamps each line of its output with the seconds since the
start. Every test build, test run and mutant row also prints its own wall
time and CPU time (user and system), so the log shows where the CPU time
goes.

Each generated C++ file of a unit test is compiled on its own
(`--output-groups 0`), so that a mutant row compiles only the file that
holds its changed line and takes the others from the `ccache` folder of
`make test`, whose paths are hashed relative to each copy of the tree. The
two `hr_top` harness builds split the model's functions at 2,000 statements
(`--output-split-cfuncs`), because gcc's alias analysis at `-O1` grows
faster than the size of a function. The test builds compile the evaluation
code, the Verilator runtime and the testbenches at `-O1`, and the
constructors and initial code (the `__Slow` files, about 40 % of the
generated C++) at `-O0`.

The scenes of the top-level cases are written first, then the full `hr_top`
elaboration, its harness build and the proofs start, then the tests run
longest first, with the short lint and elaboration runs last, so that no
step waits for the slowest run of the step before it. The equivalence proofs
of the mutant rows run ABC's signal correspondence before `abc pdr`
(`doc/mutants.rst`). `make formal` allows 3,000 s per proof
(`FORMAL_TIMEOUT`), because the run time of the aligner's proofs grows
steeply with the load of the machine.

On this build, on a clean clone with an empty home folder and two cores
(`taskset -c 0,1`, with no other run on the machine), `.ci/run` passed in
1,902 s. The 19 proofs had passed by 545 s (the aligner's lane proof took
148 s and its deadline proof 93 s), lint (32), elaboration (32) and the
tests (123) were counted at 1,410 s, and the 85 mutant rows ended at
1,902 s. `make check` used 3,781 s of CPU time (3,465 s user, 316 s
system), which the log gives by step as:

| Step | Runs | CPU time |
| --- | --- | --- |
| `hr_top` harness builds, full and reduced | 2 | 356 s |
| Unit test builds | 49 | 687 s |
| Top-level case runs | 71 | 901 s |
| Unit test and model self-test runs | 52 | 82 s |
| Proofs, lint, elaboration, scenes and model self-test builds | | 791 s |
| Mutant rows run as tests | 74 | 858 s |
| Mutant rows run as equivalence proofs | 11 | 106 s |

On all eight cores of the same machine, the tree before the reset and
header probe changes of the testbench passed `.ci/run` in 713 s, with
3,741 s of CPU time.

Tests and mutant rows listed in `dv/known_issues.txt` run and report without
failing `make test` or `make mutants`. Other targets:

| Target | Runs |
| --- | --- |
| `make random SEEDS=N` | The random top-level case on seeds 1 to N, or from `FIRST_SEED` on if given (`make test` runs seeds 1, 2, 3 and 31 beside the original `random`) |
| `make latency` | The frame-latency cases of the top-level testbench (about four minutes each on a busy machine) |
| `make full` | The full-size runs: 12 TX at N = K = 512, four frames of 1,024 chirps at D = 256 back to back, and two frames of a 32 MB cube with adjacent buffers (10, 27 and 20 minutes on three jobs) |
| `make sustained` | The sustained-ingest target (about five minutes) |
| `make accuracy` | The accuracy target at input noise of 4, 16 and 64 LSB: model against a float64 chain, one scene of each level through the design |
| `make detection` | The detection target and false alarms on noise-only frames through the model, one scene through the design |
| `make coverage` | Line, branch and cover-point coverage of the unit tests and top-level cases of `make test` (`doc/test_plan.rst`), about 45 minutes on three jobs |
| `make pnr SYN_TOP=<unit>` | Synthesis, floorplan, macro placement, placement, clock tree, routing and final reports of one unit or sub-unit with the same flow, at the parameters of `SYN_PARAMS` if given, then timing at both corners (see Place and route) |
| `make pnr-floorplan SYN_TOP=<module>` | Synthesis and floorplan of one module with the layout settings (`SYN_PARAMS` as for `make pnr`), then the pins placed on the floorplan, and the cell, macro and pin counts and die size printed. Not run by CI |
| `make synth` | Synthesis on ASAP7 with the OpenROAD flow in `$FLOW_HOME`, hierarchical with the area script, timed at the slow corner before placement (`SYN_TOP=<unit>` for one unit). `syn/timing.tcl` times the netlist as synthesized, buffers it and times it again, and writes for each stage the 50 worst endpoints with their start points (`hr_synth_paths_<stage>.json`), the 10 worst full paths and the 5 worst from a register with the fanout, load and slew of every net (`.txt`). `HR_BUFFERING` picks the buffering: `pre_placement` (default, `repair_design -pre_placement`), `design` (plain `repair_design`) or `none`, for example `SYN_SETTINGS="ABC_AREA=1 HR_BUFFERING=design"`. Yosys took 1 h 48 min and 6.2 GB on the full build, and OpenROAD needs about 10 GB to load and time it. `SYN_TOP=hr_top SYN_BUILD=small` synthesizes `hr_top` at the sizes of the `smoke` case under `build/syn_small` |
| `make hier-timing` | Hierarchical timing of `hr_top`: the glue is synthesized with every unit as a black box, each unit instance is synthesized alone with the parameters `hr_top` gives it, its ports buffered, `repair_design` run and a timing model written (`syn/timing.tcl`), and OpenSTA then times the glue at the slow corner with the models in place of the units (`syn/hier_timing.tcl`), so that every path between units is timed. A model is rebuilt only when its unit's sources change, and each model records the commit it was synthesized from. Every logic output that reaches a logic input of another unit with no register between is timed and listed (`hier_crossings.txt`). It fails when a unit has no model. `make hier-top` times the glue with the models as they stand. `HIER_KEEP_GLUE=1` reuses an earlier glue so that several runs can build models side by side. `HIER_TRACE` names glue pins whose paths to every endpoint are listed (`hier_trace.txt`), by default `u_frame_seq/abort_next`. About 35 minutes in five runs side by side on an otherwise quiet machine, the angle engine's model the longest. Not run by CI |
| `make gate SYN_TOP=<unit>` | The unit test of the range FFT, cube writer, angle engine or either twiddle ROM on that unit's netlist from `make synth`, flattened by Yosys onto the cell functions of the ASAP7 Liberty files, with the project's macro models (`GATE_FROM=hr_top` takes the unit from the full-build netlist). `SYN_TOP=hr_top SYN_BUILD=small` runs the top-level case `GATE_CASE` (`smoke`) on the small `hr_top` netlist, `GATE_TOP_UNITS` takes only the named kept units from the netlist with the rest of `hr_top` as RTL, and `GATE_FROM=rtl` builds the same harness from the RTL. The checkers of `rtl/sva` are not built. Not run by CI |
| `make reset-x SYN_TOP=<unit>` | Icarus Verilog on that unit's netlist from `make synth` with the ASAP7 cell models, every flop starting unknown: after 16 cycles of reset every control output must be known for 32 cycles (Test plan, Netlist checks). The outputs `irq_set` and `counter_step` count as control outputs, and `RESET_X_NETLIST` can name a unit cut from the `hr_top` netlist. Not run by CI |
| `make format-check` | Verible formatting of `rtl/` |

## Features

- Four ingress checkers with 64-beat skid FIFOs, header checks (including the
  chirp-trigger count), CRC-32, sequence-gap, late and duplicate detection,
  and a cycle stamp on every accepted beat.
- Chirp aligner with a three-chirp ring, event building with a chirp
  deadline and a close by a later chirp both decided by the ingress stamps
  of the headers and trailers, a frame-end timer, two ingest contexts and
  per-frame fragment maps.
- DC removal, RX calibration, ADC-saturation and interference screening
  with zeroing and taper, and window on two lanes, two range FFT paths of
  run-time length 16 to 1,024 that charge each saturation event to the frame
  of its own transform, a cube writer with tile addressing, register-file bin
  buffers and write tags, and raw capture of selected chirps with its own
  FIFO and a write tag per cube buffer.
- Doppler engine with corner turns, two FFT lanes of length 16 to 256 in one
  core, non-coherent integration in floating accumulator cells (28-bit
  mantissa, 4-bit exponent) and a log2 map with a run-time shift and a count
  of clamped cells.
- Complex multipliers built from radix-4 Booth rows with one carry-save tree
  per output, and FFT twiddle stages that form each product with three
  multipliers from a table of twiddle sums and differences. Lockstep FFT
  paths share one control and one twiddle generator.
- OS and CA CFAR with the 3x3 peak test at two cells per cycle, angle engine
  with a block exponent per detection, TDM-MIMO phase correction, 2D FFT,
  two-peak search, parabolic interpolation and a count of every saturation,
  skipping grid halves that hold no channel,
  and a report writer with capacity and overflow handling.
- AXI4 memory port with beat-counted write arbitration, reserved ingest
  slots and per-tag write tracking, frame sequencer with descriptor ring and
  buffer ownership, APB4 registers and table windows with bank locks.
- Abort in every unit with a bounded completion, and read and write errors
  that mark the frame bad and let it complete.
- CRC-error and arrival-time logs, per-MMIC skew histograms, skid FIFO
  high-water marks and a per-frame statistics block in the detection list.

## Release

This build carries version 1.0 (`VERSION` reads 0x0001_0000, and
`HR_VERSION_VALUE` in `sw/hr_rsp_regs.h` gives the same value). Every feature
of the requirements is in the RTL and tested at the top level, and no data
corruption or hang is known. The build is not signed off, because the
sign-off conditions of the requirements below are not all met. Each miss is
also a line of the known issues.

| Condition | State | Make target |
| --- | --- | --- |
| Lint, elaboration, unit and top-level tests, proofs and mutants pass on a clean clone | Met on this build: lint 32, elaboration 32, tests 123, proofs 19 and mutant rows 85 passed, none listed as a known issue | `.ci/run` |
| `.ci/run` within 60 minutes on two cores | Met on this build: 1,902 s on two cores of an otherwise idle machine, with an empty home folder (Building and testing) | `.ci/run` |
| Every unit laid out with every net routed, no router DRC violation and no negative setup or hold slack at both corners | Not met. On this build, with the clock uncertainty, clock transition, driving cells and output loads of the SDC, the ingress checker, the frame sequencer and five sub-units (`hr_doppler_window`, `hr_aligner_readout`, `hr_angle_tables`, `hr_cfar_reader`, `hr_doppler_reader`) are routed with no violation and meet setup and hold at both corners. The aligner bank is routed with no violation but misses hold at two macro pins by 171.7 ps (fast corner) after its second attempt, and no other unit or sub-unit has been laid out | `make pnr SYN_TOP=<unit>` |
| The synthesized netlist passes one top-level test | Not met. The small build of `hr_top` (sizes of `smoke`) has 1,590,884 cells and is too large to build whole here. `smoke` passes with 20,907 checks, as on the RTL, in seven runs that take 688,385 of those cells (43.3 %) from the netlist and the rest of `hr_top` from the RTL. The range FFT and cube writer unit tests pass on their own netlists | `make gate SYN_TOP=hr_top SYN_BUILD=small GATE_TOP_UNITS=...` |
| The netlist, started from unknown state, leaves reset with every control output known | Partly met. It passes on eleven units, and on `hr_top_events` and eight further sub-units cut from the small `hr_top` netlist. The profile, elevation and azimuth stages of the angle engine failed on the small `hr_top` netlist until their framing flags were given a reset, and each passes on its own netlist of an earlier build at an azimuth of 16. It was not run on a build of `hr_top` or on the whole angle engine, because Icarus passed 10 GB compiling the small `hr_top` and 5.5 GB elaborating the angle engine | `make reset-x SYN_TOP=<unit>` |
| The full-size design synthesized and timed at 2,778 ps, failing paths fixed in the RTL | Met from buffered unit models. With the SDC margins and models of all 18 unit instances built from this build's RTL, `hr_top` meets by +940.1 ps with no failing endpoint, and the 3,927 bits that cross from one unit's logic into another's with no register between all fit. The full build was not synthesized flat on this build. Its flat run on an earlier build missed by 531.9 ps before buffering, on the abort broadcast into CFAR, which now leaves the sequencer through a flop in every unit, and could not be buffered here | `make hier-timing`, `make synth` |
| 90 % of lines and branches, every cover point and bin hit or listed | Met on this build, with 99.7 % of lines and 99.4 % of branches. 29 of 31 cover points and 145 of 156 bins were hit, and the other 13 are listed with their reasons. Six of those are proved unreachable, one is ruled out by the design, two are forbidden by the descriptor limits, and four rest on an argument from the design and its buffer sizes (Known issues) | `make coverage` |
| Aligner no loss and no duplication proved | Partly met. Proved unbounded at the formal sizes for record order, the received rule, ring slots, the lane readout and the chirp deadline (k-induction, depth 10 for the deadline). The deadline proof covers one frame of two chirps in context 0, and the formal sizes are below the specification's minimum (Known issues) | `make formal` |

## Measured results

The figures of `make latency`, `make sustained` and `make full` come from runs
of the build named in each row. This build changes the design RTL in three
places: the trailer that the ingress checker inserts takes the stamp of the
fragment's last beat sent, the list-overflow counter steps by the rise of
both of its counts in a cycle, and the memory port counts a read or write as
outstanding from its address handshake. Where a row says "the previous
build" or "before this build", its target was not run again after these
changes. Synthesis, timing and layout figures come from the build that
their row or section names.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Frame latency (4 TX x 64 chirps, 512 samples, 256 kept bins, 512 detections, 50 % grant, 144-cycle latency) | 750,000 cycles or fewer | 546,685 cycles | `make latency` |
| Frame latency as above with a 16-row antenna table and the 512 detections in range groups 13 to 15 | 750,000 cycles or fewer | 568,007 cycles | `make latency` (`latency-rows`) |
| Angle engine with a 16-row antenna table | 256 cycles per detection | 256.0 (255.985 in steady state) | `make test` (`angle` unit test) |
| Angle engine with a 4-row antenna table, empty grid halves skipped | no requirement (the unit test bounds it at 160) | 154.6 (155.0 in steady state) | `make test` (`angle` unit test) |
| Ingest share of W beats when both classes contend, 25 % grant | at least 60 % | 60.03 % with two-beat rows (60.02 % to 60.14 % over stimulus seeds 1 to 50). With 1 to 64-beat ingest bursts every window in which ingest has a burst ready at each post grant falls short of the weights by fewer than 64 beats, as the specification states (worst 63.80 beats over seeds 1 to 50) | `make test` (`mem_port` unit test) |
| Doppler rate at D = 256, V = 64, 50 % grant | compute rate | 98.9 % | `make test` (`doppler` unit test) |
| Doppler reads per range group at full size, V = 192, D = 64, 50 % grant, 144-cycle latency | compute rate | 97.0 % | `make full` (`full-array`) |
| Sustained ingest (16 RX at 25 Msample/s, 64 chirps of 512 samples at full duty, K = 512, 25 % grant, 144-cycle latency, previous frame's post running) | no dropped chirp, no backpressure beyond the 64-beat skid | no chirp missing, `tready` never low, worst skid occupancy 1 of 64 beats (`SKID_HIGH_WATER`); the cube writer took 56.0 % of the W beats, measured again with the balance counter of the write arbiter | `make sustained` |
| Steady-state frames, 1,024 chirps of 256 samples at D = 256, back to back at full duty | no frame skipped | four frames, none skipped, all bit-exact; each post stage 2.66 M cycles of the 3.81 M-cycle frame | `make full` (`full-steady`) |
| Range-Doppler SNR loss against float64, 48 targets from 10 to 60 dB per-channel SNR at input noise of 4, 16 and 64 LSB (noise floor moved by 24.06 dB), one descriptor (model) | 0.5 dB or less | worst 0.319 dB, mean 0.286 dB at 4 LSB; 0.021 dB and 0.019 dB at 16 LSB; 0.001 dB at 64 LSB | `make accuracy` |
| Angle against the float model, same targets and descriptor (model) | within 0.05 bin | worst 0.031 bin at 4 LSB (elevation, at 12.1 dB per-channel SNR), 0.011 bin at 16 LSB, 0.004 bin at 64 LSB; no angle saturation event | `make accuracy` |
| First accuracy scene of each noise level through the design | bit-exact with the model | `accuracy-rtl`, `accuracy-rtl-noise16` and `accuracy-rtl-noise64` pass, the last with 6 detections for 6 targets (6 to 14 before the floating accumulator) | `make accuracy` |
| Strong targets at 64 LSB of input noise, six targets of 35 to 60 dB per-channel SNR, `MAP_SHIFT` 6 and then 0 | bit-exact with the model, no detection beside a strong target that the model does not give | `accuracy-rtl-strong` passes: 6 detections and no clamp at shift 6, 7 clamped cells counted in header word 11 and statistics word 60 at shift 0 | `make accuracy` |
| Map range over the accuracy scenes, `MAP_SHIFT` 6 (model) | no clamp | no cell clamped at either end at 4, 16 or 64 LSB; noise cells map to 1,632 to about 3,500 at 4 LSB and the strongest target to 60,501 at 64 LSB | `make accuracy` |
| Largest cube, two frames of a 32 MB cube (T = 8, D = 128, K = 512), buffer B right after A, spare region 1 GB above | bit-exact, no ownership error | both frames bit-exact, Doppler at 96.3 % and 97.0 % of compute rate, 13.0 M cycles | `make full` (`full-cube`) |
| Detection, 750 targets at 15 dB integrated SNR at the detector (interface specification, CFAR, `sqrt(V) P_s / P_n`, 5.97 dB per channel at V = 64) at 4 LSB of input noise, detection descriptor (model) | at least 98 % | 100 % (one-sided 95 % lower bound 99.60 %), no miss, no detection away from a target. The weakest target clears the CFAR offsets by 0.43 octaves (1.29 dB) | `make detection` |
| False alarms with the detection descriptor (the accuracy descriptor with both CFAR offsets at 1.25 octaves, chosen on these frames and targets, see Known issues), 25 noise-only frames of 8,192 cells (model) | none | 0 per frame, 0 per cell (one-sided 95 % upper bound 1.5e-5 per cell). The highest noise peak lies 0.48 octaves (1.43 dB) below the offsets | `make detection` |
| First detection scene through the design, detection descriptor | bit-exact with the model | `detection-rtl` passes with 786,640 checks | `make detection` |
| CFAR cells tested per cycle, K of 16 to 512 and D of 16 to 256 | at least one on average | 1.38 to 1.75 | `make test` (`cfar` unit test) |
| Random top-level case, seeds 1 to 100 | every seed passes | 100 of 100 on this build, in 9 min 56 s on three jobs | `make random SEEDS=100` |
| Random stress case, seeds 1 to 49 (seed 41 not run), each with five frames of drawn shapes, port faults, chirp gaps, stalled MMICs, interference, descriptor changes during post, refused descriptors, error responses, throttling, APB reads and one abort or reset | every seed passes | 48 of 48 pass. Seeds 24 and 42 first stopped on the write beat checker of the memory port in an abort, which now excuses the writers' beat streams during an abort as the Doppler engine's own checks do, and both then passed with every later frame bit-exact (Known issues). Over seeds 1 to 40, 42 and 43 the draws gave 17 aborts, 13 resets, 45 refused descriptors, 53 error responses and 34 frames at a corner of the limits. 35 s to 10 minutes per seed on two jobs of a shared machine Seeds 50 to 60 pass too (11 of 11, with 5 aborts and 3 resets drawn, 17 to 251 s per seed on one job of a loaded machine, `make random-stress FIRST_SEED=50 SEEDS=60`), and seeds 24 and 42 pass again after the memory port's one-address change | `make random-stress SEEDS=49` |
| Aborts against a throttled memory (`abort-memory-post`, `abort-memory-output`, `abort-memory-ingest`) | `ABORT_DONE` at most 2,048 cycles after the later of the abort write and the last response, no new transaction during the abort, every AW given AWLEN + 1 W beats, the next frame bit-exact | 15, 16 and 13 aborts over the Doppler output, the report writes and ingest, under a W grant of 8 %, AW or AR ready at 2 %, responses 1,200 cycles late, interleaved R beats or AW and W held. Each was done at most 53, 53 and 47 cycles after the later event (at most 1,723, 1,735 and 2,693 cycles after the abort write) and followed by a bit-exact frame. 27 aborts fell inside a W burst | `make test` (top-level cases) |
| Abort inside a write burst at the memory port (`abort-burst`: AW and W held, W at a 5 % grant, memory running freely, AR held) | as above | 12 aborts, each followed by a bit-exact clean frame. 11 fell inside a Doppler output burst with the command and some of its beats in the port. `ABORT_DONE` came 7 to 202 cycles after the later event | `make test` (top-level cases) |
| Writers cut mid-burst at the memory port (`mem_port` unit test) | every burst the port holds part of finished, none left when the abort ends | 6 aborts cut 129 bursts (27 cube, 29 raw, 28 Doppler, 45 report): 24 with only the command taken, 94 with beats ahead of the command and 11 with both, and took back 11 offers of bursts not begun | `make test` |
| Read interleaving (`read-interleave-long`) | none | 290 of 16,952 read beats interleaved into another ID's burst, with Doppler and angle reads outstanding together for 6,777 cycles (longest stretch 1,607), frame bit-exact. Its 71 detections give 568 gather beats, which bound the beats that can interleave | `make test` (top-level cases) |
| Line and branch coverage of the RTL, cover points and covergroup bins | 90 % of lines and branches, every cover point and bin hit or listed with its reason | Passed on this build's RTL, with the testbench before its reset and header probe changes. 6,201 of 6,217 lines (99.7 %) and 2,878 of 2,895 branches (99.4 %), 29 of 31 cover points and 145 of 156 covergroup bins hit over the 120 Verilator runs of `make test`, with all 123 tests passing. The 13 points and bins not reached are those listed in the test plan. The run took 43 minutes on three jobs | `make coverage JOBS=3` (test plan, Measured coverage) |
| Mutant table, 85 rows | every row killed or proved equivalent, at most two waived | 74 killed, 11 proved equivalent by SymbiYosys miters or k-induction, none waived. M20 is proved by a miter of the ingress checker and M30 by a miter of the Doppler engine that keeps its output writer (21 s and 35 s, `python3 scripts/mutants.py run M20 M30`). M75 is now proved on the aligner's event builder with `discard` and reset free in every cycle (75 s). All 11 proofs passed again on this build (`python3 scripts/mutants.py run` of the 11 rows). M59, which had left the table with M42 and M47 although its line is still in the rewritten round robin, is back unchanged and killed. No row was redrawn and no fault was rewritten (`doc/mutants.rst`, Rows that left the table) | `make mutants` |
| Clock on ASAP7, `hr_top` timed with buffered unit models (slow corner, before placement, data pins, with the SDC margins) | 2,778 ps | +940.1 ps on this build, with all 18 unit instances modelled from its RTL and no failing endpoint of 20,559. The worst endpoints are the inputs `paddr` and `pstrb` into the registers (+940.1 to +1,041.0 ps, each with the third of the period that the SDC gives an input), then `u_frame_seq/ctx_info` into the range FFT (+1,050.6 ps). The 3,927 bits that cross from one unit's logic into another's with no register between all fit. The worst of them are `ctx_info` into the range FFT (+1,050.6 ps), the range FFT's `sat_event_count` into the events unit (+1,139.7 ps), its `lane_in_ready` into the conditioner (+1,259.7 ps) and `ctx_info` into the cube writer (+1,273.5 ps). The `abort_next` net reaches each of the 13 unit flops with +2,269.1 ps. Each unit alone after buffering, with the parameters that `hr_top` gives it: range FFT +133.1 ps, events +187.0, aligner +571.2, memory port +587.4, report writer +662.0, Doppler +687.4, registers +742.1, frame sequencer +743.6, cube writer +806.8, ingress +838.4 to +900.5, conditioner +879.6, angle engine +1,028.8, CFAR +1,030.3, fragment map +1,293.9, reset synchronizer +1,613.8. The 18 models took 3,926 s of run time in five runs side by side at a machine load of about 5 to 9 on 8 cores, the angle engine 1,377 s of it with a peak of 3.4 GB | `make hier-timing` (models built with `HIER_KEEP_GLUE=1 HIER_ONLY=...`) |
| Clock on ASAP7, full build (slow corner, before placement, data pins) | 2,778 ps | not met: worst slack -531.9 ps as synthesized, before buffering (total -2,178,367 ps) on an earlier build, against -2,452 ps in the build before it. The worst endpoints are the abort broadcast `u_frame_seq/abort_active` into the flop FIFOs of the CFAR verdict lanes (`u_cfar/u_emit`), a net of many loads that only buffering can judge. The buffering step was stopped unfinished for time, so the buffered figure is not known | `make synth` |
| Clock on ASAP7, units synthesized alone (slow corner, before placement, data pins, after buffering, with the SDC margins) | 2,778 ps | slack on this build with the default hierarchical settings, cells in parentheses: range FFT +186.1 ps (208,118), top-level events +220.6 ps (30,350), memory port +613.8 ps (72,671), aligner +627.1 ps (155,885), report writer +715.0 ps (17,452), Doppler +740.0 ps (215,964, +176.2 ps before buffering), registers +794.2 ps (27,135), frame sequencer +797.8 ps (14,288), cube writer +833.3 ps (60,122), conditioner +902.7 ps (75,368), ingress +925.5 ps (16,876), CFAR +1,030.3 ps (184,772, -174.1 ps before buffering). The angle engine was synthesized on this build only as a model of `make hier-timing`. The models of `make hier-timing`, from the same RTL, give the same slack for CFAR and 23 to 87 ps less for every other unit. The cause of the difference was not traced | `make synth SYN_TOP=<unit>` |
| Clock on ASAP7, units synthesized again with the path reports (slow corner, before placement, data pins) | 2,778 ps | CFAR (flat, 148,890 cells, before its verdict slots moved to packed register files): -2,186 ps as synthesized, from `u_emit.doppler_q[5]` to the `u_emit.flag_q` segment flags, where one INVx1 drives the 105 select loads of the flag read for 3,121 ps. After `repair_design -pre_placement` +724 ps (input `abort` to `det_valid`) and +1,202 ps from a register (`u_engine.u_rank_first` stage 8 to stage 9), with 11,785 buffers added. Plain `repair_design` gave +731 ps by resizing 201 cells and adding no buffer. Doppler (hierarchical, 347,514 cells): +761 ps as synthesized (input `abort_active` to `tag_close_valid`) and +1,123 ps from a register (`cfg_log2_doppler_q` to the input-buffer macro). After `repair_design -pre_placement` +758 ps on the same port path and +1,363 ps from a register (writer beat FIFO to `wr_beat`), with 13,275 buffers added | `make synth SYN_TOP=hr_cfar SYN_SETTINGS=ABC_AREA=1`, `make synth SYN_TOP=hr_doppler` (default settings), plain repair with `HR_BUFFERING=design` |
| Cells and macros, units synthesized alone (flat, area script) | none | in an earlier build, before the SDC margins: range FFT 184,061 cells, 14 fakeregfile_128x64 and 4 fakeregfile_64x64; cube writer 56,378, 8 fakeregfile_128x64 and 8 fakeregfile_64x64; CFAR 149,494, 256 fakeram_512x8 and 48 fakeregfile_128x64; conditioner 71,240 and 16 fakeram_512x8; memory port 64,784 and 16 fakeregfile_128x64; ingress 15,014 and 3 fakeregfile_64x64; report writer 15,728 and 4 fakeregfile_64x64; registers 23,463; frame sequencer 12,266; Doppler 243,786 with 64 fakeram7_2048x39, 51 fakeregfile_128x64 and 4 fakeregfile_64x64 (677.9 KB, where the accumulator alone had 32 register files before). In the build before that: angle engine 1,432,361 and 57 fakeregfile_128x64 (hierarchical) | `make synth SYN_TOP=<unit> SYN_SETTINGS=ABC_AREA=1`, the angle engine with the default settings |
| RAM of the memories changed in an earlier build, each synthesized alone (flat, area script) | none | Doppler window table (`hr_doppler_window`) 1 fakeregfile_128x64 and 655 cells, where two banks of 4,096 bits were flops; accumulator (`hr_doppler_accumulate`) 16 fakeregfile_128x64 (32 before), 19,725 cells, slack +975 ps; CFAR verdict slots (`hr_cfar_emit`) 48 fakeregfile_128x64 (96 before), 12,258 cells, slack +755 ps; angle tables (`hr_angle_tables`) 3 fakeregfile_128x64, where the calibration table had 4 and the antenna table 4,608 bits of flops; fragment maps (`hr_frag_map`) 3 fakeregfile_128x64 and 853 cells, where 16,384 bits of flops took 93,111 cells in the last full build | `make synth SYN_TOP=<module> SYN_SETTINGS=ABC_AREA=1` |
| Cells, flops, area and macros, full build | none | 1,930,865 cells, 180,171 flops, 636,347 um^2 and 633 macros on an earlier build, before the aligner's stamp close, the report writer's arrival-offset reset, the sequencer's abort window and the angle profile, search and elevation cuts (2,662,431 cells, 227,812 flops, 736,467 um^2 and 665 macros in the build before it). Per unit, cells, flops, area in um^2 and macros: angle engine 794,813, 46,249, 111,732, 90 (1,210,840 cells before, its azimuth bank 527,337 against 886,759); Doppler 224,326, 14,220, 258,808, 126 (348,519 cells before); range FFT 216,844, 11,984, 30,657, 22 (306,669); CFAR 183,175, 32,950, 84,004, 304; aligner 148,858, 22,748, 86,992, 24; conditioner 74,853, 7,521, 12,316, 16 (87,125); memory port 69,312, 12,250, 14,004, 16; ingress (four) 66,681, 10,944, 12,173, 12; cube writer 60,284, 10,325, 12,287, 16; top-level events 30,396, 3,682, 3,814, 0; registers 26,827, 3,471, 3,626, 0; report writer 17,552, 2,437, 3,195, 4; frame sequencer 14,278, 1,254, 1,617, 0; fragment map 1,030, 133, 982, 3 (93,093 cells before); glue 1,634. Yosys took 86 minutes and 4.0 GB on a shared machine | `make synth` |
| On-chip RAM, full build | budget about 1,004 KB (Microarchitecture, Memories) | 1,183.8 KB on the same earlier build: 9,625,344 bits of macro capacity (64 fakeram7_2048x39, 24 fakeram7_256x256, 272 fakeram_512x8, 196 fakeregfile_128x64, 41 fakeregfile_64x64, 36 fakeregfile_32x46) and 72,668 bits of flop arrays of 4,096 bits or less, against 1,247 KB in the build before it. The Doppler engine holds 5,551,040 bits of it, the aligner 1,572,864 and CFAR 1,441,792 | `make synth` |
| Unit test on the unit's own netlist (flat, area script), cell functions from the ASAP7 Liberty files, project macro models | same results as the RTL test | cube writer (56,378 cells): passes with 1,093,880 checks against the RTL run's 1,093,883 (the three internal cover checks are skipped on a netlist), 4 min 36 s in all. Range FFT (184,061 cells): passes with 2,806,863 checks against the RTL run's 2,806,866, 39 min 37 s in all (23 min of it the run) and 4.0 GB. | `make gate SYN_TOP=hr_cube_writer`, `make gate SYN_TOP=hr_range_fft` |
| Cells, flops, area and macros, small build of `hr_top` (`RANGE_LEN_MAX=64 KEPT_BINS_MAX=32 DOPPLER_LEN_MAX=32 TX_MAX=2 AZIMUTH_LEN_MAX=16 MAP_CELLS_MAX=512 LIST_RECORDS_MAX=256`) | none | 1,590,884 cells, 189,816 flops, 249,714 um^2 and 163 macros. Cells per unit: angle engine 532,041, CFAR 215,564, Doppler 164,633, aligner 143,399, range FFT 117,943, conditioner 96,878, cube writer 85,530, memory port 71,654, ingress (four) 66,681, events 30,396, registers 26,961, report writer 17,517, frame sequencer 14,276, fragment map 5,564, glue 1,847. Yosys took 44 min 35 s and 3.3 GB on two jobs of a shared machine. The timing step was stopped, because OpenROAD needs about 10 GB for a netlist of this size | `make synth SYN_TOP=hr_top SYN_BUILD=small` |
| `smoke` with units of the small `hr_top` netlist, flattened onto the Liberty cell functions, in the RTL of the rest | bit-exact with the model, as on the RTL | every run passes with 20,907 checks. The seven runs took from the netlist: the registers, report writer, sequencer, events and fragment map (94,714 cells, 10 min 10 s, 2.6 GB); the Doppler engine (164,633 cells, 14 min 41 s, 5.2 GB); the angle search, record, gather and correction with the CFAR map, sum and reader (133,791 cells); the aligner builder, readout and skew with five memory-port parts (91,774 cells); the cube writer (85,530 cells); the range FFT (117,943 cells, 3.9 GB); and none (`GATE_FROM=rtl`) | `make gate SYN_TOP=hr_top SYN_BUILD=small GATE_TOP_UNITS=...` |
| Netlist reset check of units cut from the small `hr_top` netlist | every control output known | Pass: `hr_top_events` (2 control outputs), `hr_angle_search` (2), `hr_angle_record` (4), `hr_angle_gather` (5), `hr_angle_correct` (9), `hr_angle_grid` (1), `hr_cfar_engine` (6), `hr_cfar_emit` (3). Fail before the framing resets of an earlier build: `hr_angle_profile` (3 of 5 unknown), `hr_angle_elevation` (1 of 5), `hr_angle_azimuth` (5 of 10). After the resets each of the three passes on its own netlist of an earlier build, synthesized alone at `AZIMUTH_LEN_MAX=16` with the default settings: `hr_angle_profile` (59,623 cells, 5 control outputs), `hr_angle_elevation` (53,585 cells, 5) and `hr_angle_azimuth` (228,731 cells, 10, 44 s), with `make synth SYN_TOP=<stage> SYN_PARAMS=AZIMUTH_LEN_MAX=16` and `make reset-x` on the same settings. `hr_frag_map` has no control output, so the check fails it by its rule. The largest run (azimuth, 230,000 cells) took 64 s and 2.5 GB | `make reset-x SYN_TOP=<module> RESET_X_NETLIST=<cut unit>` |
| Netlist started from unknown state in Icarus Verilog 13 with the ASAP7 cell models: every control output known in the 32 cycles after 16 cycles of reset | every control output known | pass: `hr_frame_seq` (10 control outputs), `hr_regs` (7), `hr_report` (7, with 4 fakeregfile_64x64), `hr_ingress` (9, with 3 fakeregfile_64x64), `hr_conditioner` (4, with 16 fakeram_512x8), `hr_range_fft` (3, with 18 register files), `hr_cfar` (3, with 304 macros), `hr_doppler` (12, with 119 macros), `hr_mem_port` (13) and `hr_cube_writer` (10) on earlier builds, and on this build `hr_ingress` (9), `hr_mem_port` (14) and `hr_top_events` (2), the three units whose RTL it changes. The memory port and cube writer failed first on `m_axi_wlast` and `tag_close_ctx`, which came straight from skid data registers without reset, and pass since both are held low while their handshake is idle. The aligner (14 control outputs, hierarchical netlist with the area script) failed first on `offset_ctx`, a one-bit output without reset, and passes since that register is reset. Not run on the whole angle engine, whose stages are checked one by one in the row above, or on a build of `hr_top` | `make reset-x SYN_TOP=<unit>` |

## Datapath area

Each figure below is the synthesized netlist of one module alone, timed at
the slow corner before placement. "Default" is the setting of `make synth`
(`SYNTH_HIERARCHICAL=1 ABC_AREA=1`, the flow's area script), "speed" is the
flow's default script without hierarchy (`SYN_SETTINGS=""`).

One `hr_cmul3` at 24 x 18 bits, `make synth SYN_TOP=hr_cmul3` with the
settings named:

| Multiplier | Default cells | Default slack | Speed cells | Area script flat cells |
| --- | --- | --- | --- | --- |
| Before: four row-level 3:2 trees, each with its own adder | 22,861 | +1,613.8 ps | 10,660 | 20,754 |
| Plain `*` | 24,965 | +1,613.8 ps | 11,911 | 24,257 |
| Yosys `booth` pass | 19,939 | +1,612.0 ps | 12,256 | 18,345 |
| Four separate radix-4 Booth trees | 12,928 | +1,586.7 ps | | |
| After: radix-4 Booth rows of both products of an output in one carry-save tree, one Brent-Kung adder per output | 13,691 | +1,698.9 ps | 10,691 | 12,835 |

The old tree was large mainly under the area script, which mapped the same
logic to about twice the cells of the speed script (20,754 against 10,660
flat). Full-width rows and constant bits cost nothing, because Yosys removes
them before mapping. The worst path of every variant starts at the `enable`
port, and the worst from a register of the new design has +1,760.9 ps.
`hr_mul_tree` alone went from 5,027 to 3,209 cells.

The multiplier and the sum of squares of the angle profile share one
carry-save tree module, `hr_csa_tree`. It carries `keep_hierarchy = 0`,
because the flow kept it as a module of its own, where constant rows no
longer fold, and `hr_cmul3` then grew to 16,192 cells and 1,896 um^2. With
the attribute, `make synth SYN_TOP=hr_cmul3` gives 13,689 cells, 1,579 um^2
and +1,698.9 ps (13,691 cells, 1,583 um^2 and +1,698.9 ps with the copied
tree), and `make synth SYN_TOP=hr_angle_profile` gives 22,602 cells,
2,792 um^2 and +580.6 ps (22,324, 2,755 um^2 and +581.8 ps before), with
+1,737.3 ps from register to register in both.

One FFT path without its multipliers, part by part, before and after the
three-multiplier twiddle, the register-file delay lines of 8 and 16 words and
the shared control, measured before the new multiplier was merged (so the
multiplier rows still hold the old `hr_mul_tree`). The 128-point path is a
synthesis-only wrapper of `hr_fft_sdf` at `LOG2_MAX=7`, the 1,024-point path
is `make synth SYN_TOP=hr_range_fft_path`, both hierarchical with the area
script:

| Part | 128-point before | 128-point after | 1,024-point before | 1,024-point after |
| --- | --- | --- | --- | --- |
| Butterflies with scaling, rounding, clamp and stage counters, and delay lines | 30,614 | 25,262 | 44,488 | 36,995 |
| Twiddle data path outside the multipliers, with product rounding and clamp | 12,284 | 14,145 | 16,358 | 18,600 |
| Twiddle tables | 2,463 | 4,944 | 3,314 | 6,579 |
| Core control | 2,896 | 1,919 | 5,609 | 5,149 |
| Path glue | 2 | 2 | 2,063 | 2,165 |
| Without multipliers | 48,259 | 46,272 | 71,832 | 69,488 |
| Multipliers (count) | 63,416 (12) | 45,034 (9) | 80,746 (16) | 61,690 (12) |
| Worst slack | +662.1 ps | +618.5 ps | +369.4 ps | +401.5 ps |

The cuts outside the multipliers are small. In the 128-point path the
three-multiplier form removed 18,382 cells of multipliers, while the table of
twiddle sums and differences added 2,481 and the sum `a_re + a_im` with its
register added 1,861 to the twiddle data path. Two 128-point lanes in one core
are 172,743 cells against 182,612 for two single-lane cores.

Angle engine sub-units at full size (`AZIMUTH_LEN_MAX=128`, `TX_MAX=12`), each
synthesized alone with `make synth SYN_TOP=<module> SYN_SETTINGS="ABC_AREA=1"`
(flat, area script). Slack is after buffering, and each worst path starts at
an input port that carries a third of the period as external delay:

| Sub-unit | Cells before | Cells after | Area before | Area after | Slack before | Slack after |
| --- | --- | --- | --- | --- | --- | --- |
| Power profile (`hr_angle_profile`) | 56,900 | 21,913 | 6,477 um^2 | 2,692 um^2 | +767.4 ps | +480.4 ps |
| Peak search (`hr_angle_search`) | 89,625 | 69,957 | 9,920 um^2 | 7,774 um^2 | +940.7 ps | +844.1 ps |
| Elevation stage (`hr_angle_elevation`) | 42,204 | 39,058 | 5,551 um^2 | 5,223 um^2 | +868.4 ps | +923.5 ps |

The profile formed 16 squares with `*` and added the powers in a tree of
adders. It now sums all 16 squares as bit-product rows in one carry-save tree
(`hr_square_csa`) with one adder, and the elevation stage uses the same block
for its two squares. From register to register the three have +1,693, +1,652
and +1,485 ps. The search no longer compares at the first level of its tree,
because a bin next to a local peak cannot be a local peak, which
`a_candidates_apart` asserts in simulation. It registers 21 tree nodes instead
of 43, compares only bin A - 1 with bin 0 through its neighbour read, and forms
the threshold product with `hr_mul_tree`. The gather (14,727 cells),
correction (28,000), record (13,229), grid (7,265) and tables (1,301) were not
changed or measured again.

The azimuth bank, `make synth SYN_TOP=hr_angle_azimuth` with the default
settings, has 525,379 cells: 231,864 in the 72 Booth multipliers with their
adders, 123,923 in the butterflies of its seven stages, 94,510 in the three
twiddle data paths outside the multipliers, 42,116 in the delay lines, 11,169
in the FFT control, 10,318 in the feed and output rounding, 6,532 in the RAM
wrappers and 4,947 in the twiddle tables. Its eight lanes are needed for 256
cycles per detection, and these parts belong to the FFT core that the range
FFT and the Doppler engine share, so the bank was not cut. That run was
stopped after synthesis and has no slack figure.

## Place and route

`make pnr SYN_TOP=<unit>` runs the stock OpenROAD flow on one unit under
`build/pnr`, from synthesis through floorplan, macro placement, placement,
clock tree and routing to the final reports. It reads the same
`syn/config.mk` and `syn/constraint.sdc` as `make synth`, so the unit is
timed at 2,778 ps with the minimum and maximum delays of every port. The
settings that apply to layout only, or to one unit, are kept in one block at
the end of `syn/config.mk`. RAM macros are placed with a 2 um halo. After the
flow, `syn/pnr_timing.tcl` times the routed unit with propagated clocks and
the extracted parasitics, setup and hold at both corners, and
`scripts/pnr_report.py` prints the worst setup and hold slack and the total
negative slack per corner, the cell count, core area, utilization, macro
count, DRC and antenna violations and the run time. When the router leaves
violations, it also lists them by type and layer from the router's DRC
report. The script fails when a report is missing or a line does not parse,
when slack is negative at either corner, or when a DRC or antenna violation
remains. The flow uses at most three threads (`PNR_JOBS`).

The full build is not laid out in one run, because about 60,000 ASAP7 cells
already need 18 GB. A unit of more than 40,000 cells after synthesis is laid
out at reduced parameters where it shrinks with them, and otherwise as its
sub-units one at a time. Each sub-unit is a module of `rtl/` with the
parameters that its unit gives it, unless the plan below names others.
`SYN_PARAMS` sets the parameters as for `make synth`, and a run with
parameters keeps its results under a flow variant named after them
(`SYN_PARAMS=LOG2_MAX=4` writes to
`build/pnr/results/asap7/hr_range_fft_path/LOG2_MAX4`).

`make pnr-floorplan SYN_TOP=<module> SYN_PARAMS=...` stops after the
floorplan, macro placement, tap cells and power grid. It then places the pins
on that floorplan as the placement step will, and prints the cell, macro and
pin counts and the die size. It fails when a step fails or the pins do not
fit. Use it to check a run before the full layout. The flow does not redo a
floorplan when `syn/config.mk` changes, so delete the variant's `2_*` results
before you run it again with new settings.

### Constraints

`syn/constraint.sdc` serves synthesis, `make hier-timing` and every layout.
Its margins are those usual for a block at this clock on ASAP7, because the
requirements give no figure. Slack figures in this README that name this
build include them.

| Constraint | Value | What it covers |
| --- | --- | --- |
| Clock period | 2,778 ps | 360 MHz |
| Setup uncertainty | 100 ps | Period jitter of the SoC clock source and on-chip variation of the clock tree, 3.6 % of the period |
| Hold uncertainty | 20 ps | Skew and on-chip variation of the clock tree on every hold path, and skew against the tree of the neighbouring block that launches the inputs |
| Clock transition | 30 ps | Slew of the ideal clock before the tree is built (routed layouts use the propagated clock) |
| Input delay | 917 ps maximum, 20 ps minimum | A third of the period outside the block |
| Output delay | 917 ps maximum, -20 ps minimum | A third of the period outside the block |
| Input driving cell | `BUFx2_ASAP7_75t_R` | A neighbour's flop or small buffer drives every input |
| Output load | 3 fF | About four gate inputs of 0.5 fF and a short wire in the neighbour |

Every input's minimum delay is against the ideal clock edge, while the
routed clock tree reaches a unit's flops and macros 100 to 200 ps later at
the fast corner. Hold repair therefore pads the input bits with chains of
buffers. The resizer stops at 20 % added buffers by default, so
`syn/pnr_hold.tcl` raises the limit to 100 % of the instances at clock tree
and global routing. The ingress checker also asks the resizer for a hold
margin of 25 ps (`HOLD_SLACK_MARGIN` in the unit block of `syn/config.mk`),
because the routed clock reaches its register-file macros later than global
routing estimates.

### Unit results

The frame sequencer, the ingress checker and five sub-units are routed to
the end on this build with the constraints above, each with no router DRC or
antenna violation and no negative setup or hold slack at either corner. Each
ran with `make pnr SYN_TOP=<module>` and the unit block of `syn/config.mk`,
two or three at a time with two or three threads each, at a machine load of
about 6 to 16 on 8 cores. The figures are those that `scripts/pnr_report.py`
printed, with the net count that the detailed router logged and the hold
buffers inserted at clock tree synthesis and global routing. Hold slack is reported after the
20 ps hold uncertainty, and setup slack after the 100 ps setup uncertainty.

| Module | Setup, slow corner | Hold, fast corner | Hold, slow corner | Setup, fast corner | Cells, without taps and fillers | Macros | Core area and utilization | Nets in detailed routing | Hold buffers | Run time and peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `hr_ingress` | +368.3 ps | +20.0 ps | +76.5 ps | +1,102.6 ps | 20,137 | 3 | 7,210.5 um^2, 46.0 % | 21,329 | 3,957 at 1,175 endpoints | 64.7 min, 6.5 GB |
| `hr_frame_seq` | +345.2 ps | +12.2 ps | +50.2 ps | +674.1 ps | 24,331 | 0 | 9,680.2 um^2, 24.6 % | 26,464 | 8,996 | 74.0 min, 7.9 GB |
| `hr_doppler_window` | +581.2 ps | +6.7 ps | +37.9 ps | +722.1 ps | 1,044 | 1 | 2,422.7 um^2, 16.3 % | 1,162 | 295 | 8.9 min, 1.3 GB |
| `hr_aligner_readout` | +190.6 ps | +4.5 ps | +11.8 ps | +536.2 ps | 1,471 | 0 | 382.1 um^2, 45.1 % | 1,540 | 88 | 12.4 min, 2.5 GB |
| `hr_angle_tables` | +1,372.6 ps | +10.1 ps | +80.4 ps | +1,558.7 ps | 2,087 | 3 | 2,560.1 um^2, 42.8 % | 2,326 | 585 | 14.7 min, 1.8 GB |
| `hr_cfar_reader` | +515.6 ps | +3.7 ps | +20.3 ps | +690.2 ps | 3,473 | 0 | 659.3 um^2, 58.8 % | 3,744 | 1,076 | 12.2 min, 1.7 GB |
| `hr_doppler_reader` | +588.1 ps | +6.7 ps | +20.2 ps | +703.8 ps | 5,320 | 0 | 1,159.2 um^2, 54.8 % | 5,615 | 1,579 | 18.6 min, 1.9 GB |

The frame sequencer runs at 15 % core utilization for its 3,757 pins, and
the Doppler window table at 15 % for its register file, which is taller than
the core of its few cells at 40 %. No ECO or metal change was made to any of
these layouts.

### Layout plan

The plan's rows for `hr_doppler_window`, `hr_aligner_readout`,
`hr_angle_tables`, `hr_cfar_reader` and `hr_doppler_reader` are laid out on
this build (see Unit results above). The aligner bank (row 7) misses hold
after its two attempts. The first, in an earlier build and with the SDC
before its margins, failed in clock tree synthesis: hold repair found 1,534
endpoints with hold violations, inserted 4,532 hold buffers and detailed
placement could not place 314 of them (DPL-0036). Every input of the bank
goes straight to macro pins, and the macro placer had set five of the six
RAMs 4 um apart, so the pin edges of four faced gaps with no cell rows. The
second, on this build, keeps 20 um between the RAMs (`MACRO_PLACE_HALO` in
its block of `syn/config.mk`) and asks for a hold margin of 25 ps. Every
cell was placed and every net routed with no router or antenna violation
(15,780 cells, 6 macros, 43,031.8 um^2 at 42.4 %, 17,587 nets, 42.0 min,
12.7 GB), and setup is met at +62.5 ps (slow) and +477.3 ps (fast). Hold
misses at two endpoints, the `we_in` pins of the macros `g_row[4]` and
`g_row[5]`, by 171.7 ps at the fast corner and 77.0 ps at the slow one. The
routed clock reaches those macros at 276 to 281 ps at the fast corner,
against about 181 ps at the flops, and hold repair, which had inserted about
9,500 buffers at clock tree synthesis, could not add delay on that net
without breaking setup. The CFAR map was skipped because its floorplan
fails, and the other rows have been run only to their floorplan. Every sub-unit row
was synthesized and floorplanned with `make pnr-floorplan` on this build, one
run at a time, before the angle profile, search and elevation cuts. The cell
counts are those of its synthesis step, which is the netlist that `make pnr`
places. The counts of `hr_report`, `hr_regs`, `hr_cube_writer`, `hr_mem_port`
and `hr_conditioner` come from `make synth SYN_TOP=<unit>
SYN_SETTINGS=ABC_AREA=1`, which gives the same netlist, and these five were
not floorplanned. The estimate assumes 30,000 cells routed an hour. The
ingress checker and the frame sequencer took about 155 minutes each for
15,014 and 12,266 cells, so the estimates are a lower bound. Rows are in the
order of the runs.

| Order | Unit | Laid out | `SYN_PARAMS` | Cells after synthesis | Macros | Estimate |
| --- | --- | --- | --- | --- | --- | --- |
| 1 | Doppler engine | `hr_doppler_window` | | 657 | 1 fakeregfile_128x64 | 1 min |
| 2 | Aligner | `hr_aligner_readout` | | 1,230 | none | 2 min |
| 3 | Angle engine | `hr_angle_tables` | | 1,301 | 3 fakeregfile_128x64 | 3 min |
| 4 | CFAR | `hr_cfar_map` | `MAP_CELLS_MAX=8192` | 1,679 | 32 fakeram_512x8 | 3 min, floorplan fails (see Known issues) |
| 5 | CFAR | `hr_cfar_reader` | | 1,871 | none | 4 min |
| 6 | Doppler engine | `hr_doppler_reader` | | 3,126 | none | 6 min |
| 7 | Aligner | `hr_aligner_bank` (one of four) | | 3,991 | 6 fakeram7_256x256 | 8 min |
| 8 | Doppler engine | `hr_doppler_corner_out` | `CORNER_HALF_BYTES=131072` | 5,658 | 32 fakeram7_2048x39 | 11 min |
| 9 | Angle engine | `hr_angle_grid` | | 7,257 | 32 fakeregfile_128x64 | 15 min |
| 10 | CFAR | `hr_cfar_doppler_sum` | | 9,548 | none | 19 min |
| 11 | Aligner | `hr_aligner_lane` (lane 0 of two) | | 9,665 | none | 19 min |
| 12 | CFAR | `hr_cfar_emit` | | 12,258 | 48 fakeregfile_128x64 | 25 min |
| 13 | Angle engine | `hr_angle_record` | | 13,229 | none | 26 min |
| 14 | Doppler engine | `hr_doppler_writer` | | 13,259 | none | 27 min |
| 15 | Angle engine | `hr_angle_gather` | | 14,727 | 4 fakeregfile_128x64 | 29 min |
| 16 | Aligner | `hr_aligner_port` (one of four) | | 15,685 | none | 31 min |
| 17 | Report writer | `hr_report` | | 15,728 | 4 fakeregfile_64x64 | started, see Unit results |
| 18 | Doppler engine | `hr_doppler_feeder` | | 16,192 | none | 32 min |
| 19 | Angle engine | `hr_angle_correct` | | 18,275 | none | 37 min |
| 20 | Doppler engine | `hr_doppler_accumulate` | | 20,482 | 16 fakeregfile_128x64 | 41 min |
| 21 | Registers | `hr_regs` | | 23,463 | none | 47 min |
| 22 | Angle engine | `hr_fft_twiddle` (azimuth twiddle, two of its eight lanes) | `QUARTER_LOG2=5 LANES=2` | 25,444 | none | 51 min |
| 23 | Angle engine | `hr_angle_search` | `AZIMUTH_LEN_MAX=32` | 25,514 | none | 51 min |
| 24 | Aligner | `hr_aligner_builder` | | 25,529 | none | 51 min |
| 25 | Angle engine | `hr_fft_stage` (first azimuth stage, eight lanes) | `DELAY=64 LANES=8 ROTATE=1` | 26,226 | 6 fakeregfile_64x64 | 52 min |
| 26 | Range FFT | `hr_range_fft_path` (one of two) | `LOG2_MAX=4` | 28,152 | 1 fakeregfile_64x64 | 56 min |
| 27 | Aligner | `hr_aligner_skew` | | 31,419 | none | 63 min |
| 28 | Angle engine | `hr_angle_elevation` | | 42,204 | 1 fakeregfile_64x64 | 84 min |
| 29 | Doppler engine | `hr_doppler_transform` (both lanes) | `LOG2_MAX=4` | 50,672 | 3 fakeregfile_32x46 | 101 min |
| 30 | CFAR | `hr_cfar_rank` (`u_rank_first`, the wider tag) | `TAG_WIDTH=48` | 53,052 | none | 106 min |
| 31 | Cube writer | `hr_cube_writer` | | 56,378 | 8 fakeregfile_128x64, 8 fakeregfile_64x64 | 113 min |
| 32 | Angle engine | `hr_angle_profile` | | 56,900 | 1 fakeregfile_128x64 | 114 min |
| 33 | Memory port | `hr_mem_port` | | 64,784 | 16 fakeregfile_128x64 | 130 min |
| 34 | Conditioner | `hr_conditioner` | | 71,240 | 16 fakeram_512x8 | 142 min |

The 29 sub-unit runs add up to 535,202 cells, about 18 hours at the assumed
rate, and the four full-size units to 215,865 cells, about 7 hours. The
profile (21,913 cells) and elevation stage (39,058) are smaller after the
angle cuts of this build, and were not floorplanned again. Each cut leaves
part of its unit out of any layout:

- Range FFT. One of its two identical paths is laid out, at 16 points
  against 1,024, so it has four stages and one twiddle stage where the full
  path has ten and four. The `hr_range_fft` top is in no run.
- Doppler engine. The transform is laid out at 16 points. The reader,
  feeder, accumulator, writer and window are at full size. The output corner
  turn is at half its depth, the smallest that `hr_doppler` accepts for 256
  Doppler bins (32 fakeram7_2048x39 against 64). The input buffer and the
  logic of `hr_doppler` itself are in no run.
- CFAR. The rank select with the wider tag is laid out, with the map at
  8,192 cells (32 fakeram_512x8 against 256) and the reader, Doppler sum and
  emitter at full size. The engine outside its two rank selects, and the
  FIFOs of `hr_cfar`, are in no run.
- Aligner. One port and one bank of four, lane 0 of two, and the builder,
  skew unit and readout are laid out, all at full size. The logic of
  `hr_aligner` between them is in no run.
- Angle engine. The gather, tables, correction, grid, record, profile and
  elevation stages are at full size, and the search is at 32 azimuth bins
  against 128. The azimuth stage runs an eight-lane 128-point FFT, which does
  not fit a run at any size. Its first butterfly stage is laid out with all
  eight lanes, and one twiddle stage with two of its eight lanes. Its other
  stages, other twiddle lanes, control and rounding, and the spectrum RAM of
  `hr_angle` are in no run.

### Synthesis cell counts

The synthesis step of `make pnr` and `make synth SYN_TOP=hr_ingress
SYN_SETTINGS=ABC_AREA=1` write the same Yosys statistics for the ingress
checker on an earlier build, 15,014 cells and 1,402 port bits, because both
run the flat flow with the area script. The default `make synth` settings,
with kept hierarchy, gave 16,783 on that build and give 16,876 on this one. The earlier unit figure of 10,386 cells came from the
ingress RTL before its cycle stamp, CRC log read port, skid high-water mark
and event outputs were added. That RTL, synthesized again with the same
settings, gives 10,386 cells and 1,283 port bits. The difference is in the
RTL, not in the flow.

### Fast-corner arcs

OpenROAD warns (STA-1111) that an arc of the fast-corner library is not
found in the slow-corner library for the XOR2, XNOR2 and half-adder cells.
The platform's fast-corner file of the simple cells is a newer revision of
the library than the slow-corner file. It adds one unconditional non-unate
arc from each input beside the two conditional arcs (positive unate when the
other input is low, negative unate when it is high) that both revisions
have. OpenSTA links the arcs of every corner to those of the first library
read, so the extra arc is dropped at the fast corner. Hold at the fast corner
is still timed through the two conditional arcs, which cover both input
transitions, so no path is left untimed. On the globally routed ingress
checker, `report_edges` lists both conditional arcs of an XOR2 cell with
delays at both corners, and a hold path through that cell is timed at the
fast corner with the fast-corner delay of the arc.

## Known issues

| Item | Reason |
| --- | --- |
| Full-build timing not shown flat | The full build synthesized flat in one run on an earlier build (1,930,865 cells, before the abort left the sequencer through a flop in every unit) missed 2,778 ps by 531.9 ps before buffering, on `u_frame_seq/abort_active` into the CFAR verdict FIFOs. Every unit now registers the abort from the sequencer's `abort_next`, so the broadcast starts each unit's fan-out at a flop. Hierarchical synthesis keeps these 13 flops apart, and a flat synthesis would merge them into one. The full build was not synthesized flat again, and buffering the flat netlist in one OpenROAD run did not finish here. The hierarchical timing of this build meets (Measured results) |
| Buffering before placement too slow for the full build | The cause of the full-build stall was not found, because the full build could not be timed again here. On units both repairs finish. On CFAR (148,890 cells) plain `repair_design` took 88 s and 180 s in two runs, resized 201 cells and inserted no buffer (it does not buffer an unplaced design), and reached +731 ps. `repair_design -pre_placement` took 235 s and 551 s, inserted 11,785 buffers and reached +724 ps. On the Doppler engine (347,514 cells) the pre-placement repair took 1,504 s, which does not extrapolate to a usable run time on 3.3 M cells, and a plain `repair_design` of the Doppler engine was stopped unfinished after 8 minutes to leave memory for the full build. The run times were measured while the machine ran at a load of about 25 on 8 cores. Marking the tie-cell and reset nets dont_touch changed neither the buffers nor the slack on CFAR and was left out. The ABC scripts of the flow already run `buffer` during mapping, but hierarchical synthesis maps each kept module alone, so ABC never sees whole a net that fans out across several kept modules |
| Top-level netlist test in parts only | Even at the sizes of `smoke`, `hr_top` synthesizes to 1,590,884 cells. Most of the logic does not shrink with the build maxima, and memories below the macro sizes become flops (189,816 flops against 180,171 in the full build). A Verilator model took 5.2 GB for 165,000 netlist cells, and Icarus passed 10 GB compiling the whole small netlist, so neither runs whole within the 6 GB allowed a run here. `smoke` passed in seven runs that take 43.3 % of the cells from the netlist. These did not run in a top-level case: the CFAR top, engine and emitter; the azimuth, grid, profile and elevation stages of the angle engine, whose unpacked array ports Verilator cannot connect to a netlist; the conditioner lanes, ingress checkers, aligner ports and lanes and memory-port writers, which share a module across instances; and the `hr_top` glue. The reduced build was not synthesized. The checkers of `rtl/sva` are not part of any netlist run. `make gate` flattens each netlist with Yosys onto the cell functions of the ASAP7 Liberty files, because Verilator's build time on the platform's Verilog cell models grows much faster than the cell count, so those models run only in `make reset-x` |
| Twiddle ROM warnings settled on the ROMs alone | Every sum of the octant lies between 2^16 and 92,682, so bits 16 and 15 of the old sum table were the same in every entry, as bit 16 of the old sine table was. Yosys then built a narrower ROM, merged the output register into its read port and left a dead slice of the register reading the table net with no driver until it was trimmed. `scripts/gen_twiddle_rom.py` now stores each table without its shared top bits. `make synth` of each ROM alone gives the same netlist before and after (817 and 823 cells) without the warning, and `make gate SYN_TOP=hr_twiddle_terms_rom` and `SYN_TOP=hr_twiddle_rom` pass every address against the model on both netlists. `hr_top` and the angle engine were not synthesized again, so their 8 and 60 warnings are expected to be gone but have not been shown gone |
| Multipliers still a large share of the area | One `hr_cmul3` went from 22,861 to 13,691 cells with the default settings, and the FFT twiddle stages use three multipliers (see Datapath area). The area script of the default settings maps the same multiplier to about twice the cells of the flow's speed script, and the full build was not synthesized with the speed script in this build (a run was started and stopped for time). The angle engine's azimuth bank (525,379 cells, 231,864 of them in its 72 multipliers) was not cut (see Datapath area) |
| Sum of squares maps larger with the shared carry-save tree | `hr_square_csa` at 16 terms maps to 19,983 cells against 19,701 with its own copy of the tree, and `hr_angle_profile` to 22,602 against 22,324 (`make synth SYN_TOP=hr_angle_profile`). The logic before mapping has the same gate count, so the difference comes from ABC's mapping. At 2 terms the shared tree maps to 118 fewer cells |
| On-chip RAM above the plan's budget | The full build holds 1,183.8 KB against the plan's budget of about 1,004 KB in the Memories table, which already adds the buffers the plan left out. Macro capacity stays above the data in three places: the Doppler corner turn keeps 32-bit lanes on 39-bit macros (624 KB for 512 KB), the angle grid keeps 32-bit entries in 64-bit register files, and the CFAR verdict slots need 48 KB for 25.5 KB of 17-bit verdicts. The CFAR bundle lanes (5,120 bits) stay in flops because the engine reads all five heads in one cycle. The FFT delay lines of 8 and 16 words moved from flops into register files in this build |
| Unit timing is a first estimate only | Wires are not estimated before placement, and each unit's ports carry a third of the period as external delay. The pre-placement repair inserted no buffer in `hr_cfar_emit`, so a register file write mask that reached 24 rows of macros gave -4,744 ps there until the wrapper gated it per row. A flat synthesis of the range FFT with the new timing script was stopped in ABC after 22 minutes, and the cube writer, memory port, conditioner and angle engine were not synthesized flat with it |
| Units not laid out | The ingress checker, the frame sequencer and five sub-units of the plan (the Doppler window table and reader, the aligner readout, the angle tables and the CFAR reader, 1,044 to 5,320 cells) are laid out on this build with the SDC margins and meet with no router violation. The aligner bank misses hold after two attempts (Layout plan). Its best run, on this build, is routed with no router or antenna violation and meets setup (+62.5 ps slow, +477.3 ps fast), but the write enables of two of its six RAM macros miss hold by 171.7 ps at the fast corner and 77.0 ps at the slow one. The clock reaches those macros about 100 ps after the flops, and the chain of nine hold buffers on `port_bank_write` also feeds the address select of the worst setup path, so the resizer stopped there. `hr_report` was started in an earlier build, and its detailed routing was stopped with 8,216 violations after the first pass. The layout plan (Place and route) has 29 sub-unit runs for the range FFT, Doppler engine, CFAR, aligner and angle engine, and four full-size units. The plan leaves the top-level logic of the Doppler engine, CFAR, aligner and angle engine, the CFAR engine outside its rank selects and most of the azimuth stage in no run. The cube writer (56,378 cells), memory port (64,784) and conditioner (71,240) are planned at full size, although they are past the 40,000 cells after which the requirements allow a reduced size or sub-units, and their parts were not measured (one conditioner lane has 28,223 cells, the cube writer's path 12,038). The CFAR rank select (53,052) and the Doppler transform at 16 points (50,672) are above 50,000 cells and cannot be cut further into modules or sizes of the RTL |
| CFAR map floorplan fails in the power grid | fakeram_512x8 is 4.18 um wide, narrower than the 5.4 um pitch of the platform's M5 power stripes, so a macro placed between two stripes gets no power connection. `make pnr-floorplan SYN_TOP=hr_cfar_map SYN_PARAMS=MAP_CELLS_MAX=8192` stopped in the power grid (PDN-0233) with 10 of its 32 macros unconnected. At 40 % core utilization the macro placer had found no tiling (MPL-0003), so the unit block of `syn/config.mk` sets 25 % for this module. The conditioner has 16 of these macros and can fail the same way. No fix was tried |
| Input hold repair adds a buffer chain per input bit | The minimum input delay of 20 ps is against the ideal clock, but the routed clock tree reaches the flops and macros of a unit 100 to 200 ps after the clock port at the fast corner, and the SDC adds 20 ps of hold uncertainty. Hold repair therefore inserted 3,957 hold buffers at 1,175 endpoints of the ingress checker and 8,996 in the frame sequencer, 20 % and 37 % of their cells. An integration that gives the real clock latency of the neighbouring blocks would need far fewer. The requirements give no input delay, so the SDC keeps a third of the period as the maximum and 20 ps as the minimum |
| Router violation count not run on a failing route | `scripts/pnr_report.py` parsed every report of the finished ingress layout. Its count of router violations by type and layer has run only on a made-up report, because the real route ended with no violation |
| Aligner deadline proof for one frame | `make formal` proves the chirp deadline by k-induction at depth 10, unbounded, for one frame of two chirps in context 0 with N of 2 and two MMICs. A close by a later chirp and frames in both contexts are outside the proof. The harness compares 8-bit stamps, which is exact because its invariants keep every live stamp within 51 cycles of its wrapping cycle counter, and those invariants hold only for this stimulus. The invariants that read the harness's cycle counter, first stamp, checked fragment or context model have no simulation twin. The readout and port checkers that mirror the lane invariants in simulation were only shown to pass, and no fault was planted to show that they catch one. Formal sizes (N of 2 and 8, frames of 2 to 6 chirps) are below the specification's minimum of 16 (see Formal proofs in the test plan) |
| Later-chirp close proved only in simulation | The aligner decides a close by a later chirp by the ingress stamps, and the top-level tracker predicts every fragment from the port stamps. The aligner's deadline proof runs one frame of two chirps, so it never reaches such a close, and the cutoff is checked in simulation only. A close by the frame-end timer is still decided by arrival, as the specification says, and the tracker does not predict it. The late pulse that the builder carries to the next cycle relies on a port's header decisions being at least three cycles apart, which `a_late_owed` checks in simulation only. The top-level case `cutoff-example` runs the specification's worked example, with the later header behind at least 63 beats of its port's skid, a bound inferred from the skid rules of the specification rather than observed |
| SNR loss larger beside a strong target | The rounding of the range window near its ends leaves an error that follows a strong target along its Doppler bin. A one-off probe with the model and the accuracy descriptor (not part of any make target) put a target of 36.6 dB per-channel SNR 5 range bins from one of 60 dB in the same Doppler bin, and it lost 0.43 dB against 0.26 dB elsewhere. The accuracy scenes keep their targets at least five Doppler bins apart |
| Accuracy and detection measured on the model | The fixed-point side of both runs is the bit-exact model. The design runs one accuracy scene of each noise level and one detection scene and matches the model. None of these scenes raises an angle saturation event, so the angle counts are checked at the top level only by the testbench's comparison with the model |
| Detection offsets chosen on the measured frames | The CFAR offsets of the detection descriptor (1.25 octaves) were chosen from the model's maps of the same 25 noise-only frames and 750 targets that `make detection` measures, about halfway between the highest noise peak and the weakest target. A one-off probe (not part of any make target) ran 200 other noise-only frames and 50 other scenes of 30 targets at 15 dB through the model and applied the specification's CFAR to their maps. It gave no false alarm in 1,638,400 cells and detected all 1,500 targets, with the highest noise peak 0.35 octaves below the offsets and the weakest target 0.44 octaves above them. The accuracy descriptor and the ordinary cases keep offsets of 2 octaves. At those offsets the probe's CFAR detected 688 of the 750 targets of `make detection` (91.7 %) |
| CFAR readout of the last group after its last test | CFAR tests 1.38 to 1.75 cells per cycle from the first map read to the last verdict, and 1.25 to 1.72 from the first group done to the done pulse. With one range group (K = 16) and a detection in most 16-bin segments the second figure falls below one. No rate case runs such a map |
| Ingest share measured over windows | The write arbiter keeps a balance in weighted beats, so over every window in which ingest has a whole burst ready at each post grant it gets its weighted share less fewer than 64 beats. A post burst granted while the next ingest burst is still filling is not charged, as the specification says, so a share taken over a whole run can read below the weights (59.94 % at the lowest of 50 seeds of `share_full_long_ingest`, printed and not checked). Under contention ingest now runs up to about 96 beats at the default weights before post is granted, where the previous round robin alternated in steps of about one weight. A write to `MEM_WRITE_WEIGHTS` clears the balance, and the testbench judges windows only with `awready` held high |
| Coverage points and bins not reached | `make coverage` passes on this build with 13 cover points and bins not reached, each listed in the test plan with its reason. Six are proved unreachable (`rready` held high, the angle read beats always taken and the four table requests taken at once), `bready` is held high by the design, and two descriptor crosses are forbidden by the limits. The other four (the Doppler read beats, the cube and raw write beats and the report write command) rest on an argument from the design and its buffer sizes that no proof checks. `write-hold` refuses every write for 20,000 cycles in ingest and in the Doppler pass and reaches none of them, but it did not press the raw and report streams. `make coverage` is not run by `.ci/run` |
| Early returns not counted by line coverage | Verilator 5.052 does not count the arm of an `if` whose body returns from a function, even when the arm is taken. A one-off probe (not part of any make target) of a function with one such arm showed it at zero after three calls that took it. Ten of the 16 lines and nine of the 17 branches that `make coverage` shows as not reached are such arms (the clamps of the FFT, twiddle and angle grid rounding, `header_distance` in the aligner's event builder, `scale_part` and `signed_bin`), so whether the tests reach them is not known. The test plan lists every line and branch not reached |
| Abort needs three cycles in the sequencer | The post units clear synchronously in one cycle, but the sequencer keeps each abort at least three cycles because its idle flags arrive two cycles late. The reset checks of the skid, FIFO and FFT checkers start from the second cycle of a reset or clear |
| Mutant M75 proved on the event builder alone | M75 is proved equivalent by k-induction on the aligner's event builder at four ports, with reset and `discard` free in every cycle (`python3 scripts/mutants.py run M75`). The ports are modelled by their one-cycle request, and the ingress rule (a header names an open context and a chirp below its trigger count) is assumed where a header enters its port, not proved |
| Mutants M36 and M40 rest on traffic rules checked in simulation only | The proofs of M36 and M40 assume the Doppler feeder's read order and the raw capture lane's row order. `hr_doppler_accumulate_chk` and `hr_cube_writer_raw_lane_chk` assert these rules in every RTL simulation, so they hold for the traffic of the unit tests and top-level cases, but no proof covers them |
| Mutant M30 proved under a corner-turn assumption | The M30 miter assumes that the output corner turn holds both halves empty from reset until the first `run_start`. `hr_doppler_quiet_chk` asserts this in simulation, and `dv/mutants/proofs/M30/engine.sby`, run by hand and not in CI, proves it for the whole engine at `DOPPLER_LEN_MAX` 16 for read beats that come only after a read command. `pdr` on the whole engine took from seconds to more than ten minutes from run to run, so it is not part of `make mutants` |
| Abort window checked with modelled neighbours | Every unit registers the abort at its input from the sequencer's `abort_next`, and the report writer decides a frame done in an abort from the memory port's `report_answered` mark, so the response delay does not matter and an abort no longer clears the record counts. The top-level case `abort-window` completes the abort write 0 to 3 cycles after the header response, with dropped records, and the `report`, `frame_seq` and `mem_port` unit tests run the window's edges at several response delays. `a_abort_frame_done` and `a_abort_frame_kept` restate the writer's RTL closely. `a_header_counted_first` and `a_header_count_shown` report a header counted and answered before the writer looks, and the `report` cases `header-unseen-gap0` and `header-unseen-gap1` pass only when they do (each run's log therefore shows the checker's two expected failure lines). `a_header_count_shown` relies on the port's count reaching the readable bit two cycles after the command, which the microarchitecture states and the interface specification does not, and it is not checked within three cycles of an abort. The new `abort_next` net is a few gates of sequencer logic into 13 unit flops and is timed only by `make hier-timing`. A flat synthesis would merge those flops into one |
| Top-level rules not checked at the ports | Read from the specification against the testbench: pulses before the synchronized reset is released, CFAR idle within 8 cycles of an abort, the arbitration share bound (checked in the `mem_port` unit test), counter saturation at 2^32 - 1, the arrival-offset clamp at 65,535 and the time at which `INGRESS_ERROR` is set have no top-level check, because they are internal, out of reach in simulation time or not bounded by the specification |
| Abort cuts shown at the top level for the Doppler output only | The memory port's write buffers have no abort clear, and they need none: the Doppler engine and the report writer reach the port through a write fence that drops a burst in an abort only when the port holds nothing of it and finishes every other burst with zero beats, the raw writer finishes every started burst with zero beats, and the cube writer drops a row's command and beats together. `a_abort_ends_whole` and the new withdraw rules of `hr_mem_port_chk` check this in every simulation. `abort-burst` caught only the Doppler writer inside a burst, always with its command and some beats in the port. The report, cube and raw writers were between bursts at every abort, and a command alone or beats ahead of their command were never seen at the top level. Those cuts are shown only by the `mem_port` unit test's modelled writers. The case's abort with `arready` held did not queue a second read address, so the read side of the one-address rule is shown only in the `mem_port` unit test |
| One address at a time on AW and AR | The memory port grants an address only while none waits on its channel, so that no address granted behind a stalled one reaches the bus after an abort began. Consecutive addresses are therefore at least two cycles apart, and a run of one-beat bursts can use at most half of a data channel. Which requesters issue such runs was not measured. `latency`, `latency-rows`, `mem-throttle`, `sustained-short`, `review-8` and the share phases of the `mem_port` unit test pass with the change. `make sustained`, `make full` and `make random SEEDS=100` pass on this build |
| Abort sweeps weak against a port that takes the abort late | A deliberate test bug on a copy of `hr_mem_port_warb` that took the abort four cycles late passed `abort-memory-output`, because no burst was granted in those cycles. A copy that issued every buffered burst during the abort failed `abort-memory-output` on 15 checks and `abort-memory-ingest` on 198, all from the abort check of AWs. Neither test bug is in the mutant table |
| Table banks of a repeated descriptor locked from the third cycle | A descriptor used again from an empty ring locks its table banks from the third cycle after its `frame_start` pulse, as the interface specification states (Tables), because the pulse is registered, the load then sets the buffer owner and the lock follows it. A table write whose access phase begins before then is not refused and changes a bank that the frame reads. No project test writes a table in that window |
| Memory network that does not reset with the block not run | The interface specification (Reset) states what an integration must provide where the memory network does not reset with `rst_n`. Every top-level reset also resets the memory model, so no test lets a beat or response from before a reset reach the block after it |
| Register timings of the specification not checked at their cycle | The interface specification gives the cycle at which a port counter and `IRQ_STATUS.INGRESS_ERROR` follow the deciding beat, at which `IRQ_STATUS.FRAME_DONE`, the frames-done counter and `irq_frame_done` follow the header's write response, from which a `frame_start` sees a new `RING_PRODUCER` entry, the outcome of a W1C write that meets a setting event, and when the banks of a done frame unlock. The top-level cases check the values and their order, but no case checks these at the stated cycle |
| Top-level checks start at the first reset edge | In two-state simulation the synchronized reset can start low and then has no negedge, so the flops of the units hold random values until the first clock edge runs their reset branch. The top-level bench therefore judges its outputs, and `dv/top/tb_reset_probe.sv` turns the bound checkers on, only from that edge on, and the checkers of the first one or two of the ten reset cycles do not run. All 71 top-level cases of `make test` pass on Verilator seeds 2, 5 and 7, and `make test` runs seed 7 only. The `make gate` harness has no such probe and skips the first reset cycle on every seed |
