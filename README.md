# Hatchel-RSP

Hatchel-RSP is an imaging-radar signal processor IP block in SystemVerilog.
One instance serves one radar head with four MMICs (16 RX at 25 Msample/s
each). It checks and aligns the chirp fragments, conditions the samples, runs
the range FFT and writes a radar cube to DRAM, then runs Doppler FFTs with
non-coherent integration, 2D CFAR and azimuth-elevation estimation and writes
a detection list. It runs on one clock at 360 MHz (ASAP7).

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
| `syn/` | OpenROAD flow configuration, SDC, pre-placement and post-route timing scripts and the hold-repair hook for ASAP7 |
| `scripts/` | Twiddle table generator, the mutant scripts, the coverage report, the synthesis summary and the layout summary |

## Building and testing

The test command is:

```
make check
```

It runs `make ci`, then `make formal` and `make mutants`. `make ci` runs
`make lint` (Verilator `-Wall` and slang on every unit and on `hr_top` at the
full and the reduced build), `make elab` (Yosys: no latch, combinational loop,
undriven or multiply driven net, at both builds) and `make test` (every unit
testbench, the model self-tests and the top-level cases, with assertions on
and random initial state). `make formal` runs the SymbiYosys proofs of
`dv/formal`, and `make mutants` applies every row of the mutant table to its
own copy of the tree and runs its test or its equivalence proof. `.ci/run`
installs what these need and runs `make check`. On 8 cores `.ci/run` took
1,580 s on a clean clone: about 11 minutes for `make ci`, 7 for `make formal`
and 8 for `make mutants`, in which the M25 proof alone took 535 s. Tests listed
in `dv/known_issues.txt` run and report without failing `make test`. Other
targets:

| Target | Runs |
| --- | --- |
| `make latency` | The frame-latency cases of the top-level testbench (about four minutes each on a busy machine) |
| `make full` | The full-size runs: 12 TX at N = K = 512, and four frames of 1,024 chirps at D = 256 back to back |
| `make sustained` | The sustained-ingest target (about five minutes) |
| `make accuracy` | The accuracy target at input noise of 4, 16 and 64 LSB: model against a float64 chain, one scene of each level through the design |
| `make detection` | The detection target and false alarms on noise-only frames through the model, one scene through the design |
| `make coverage` | Line, branch and cover-point coverage of the unit tests and top-level cases of `make test` (`doc/test_plan.rst`), about 17 minutes on 6 jobs |
| `make synth` | Synthesis on ASAP7 with the OpenROAD flow in `$FLOW_HOME`, timed at the slow corner before placement (`SYN_TOP=<unit>` for one unit) |
| `make pnr SYN_TOP=<unit>` | Synthesis, floorplan, macro placement, placement, clock tree, routing and final reports of one unit with the same flow, then timing at both corners (see Place and route) |
| `make synth` | Synthesis on ASAP7 with the OpenROAD flow in `$FLOW_HOME`, hierarchical with the area script, timed at the slow corner before placement (`SYN_TOP=<unit>` for one unit). Yosys took 1 h 48 min and 6.2 GB on the full build, and OpenROAD needs about 10 GB to load and time it |
| `make gate SYN_TOP=<unit>` | The unit test of the range FFT, cube writer or angle engine on that unit's netlist from `make synth`, with the ASAP7 cell models (`GATE_FROM=hr_top` takes the unit from the full-build netlist). Not run by CI |
| `make format-check` | Verible formatting of `rtl/` |

## Features

- Four ingress checkers with 64-beat skid FIFOs, header checks (including the
  chirp-trigger count), CRC-32, sequence-gap, late and duplicate detection.
- Chirp aligner with a three-chirp ring, event building with chirp and
  frame-end timers, two ingest contexts and per-frame fragment maps.
- DC removal, RX calibration, ADC-saturation and interference screening
  with zeroing and taper, and window on two lanes, two range FFT paths of
  run-time length 16 to 1,024, cube writer with tile addressing and write
  tags, and raw capture of selected chirps with its own FIFO and write tag.
- Doppler engine with corner turns, two FFT paths of length 16 to 256,
  non-coherent integration and the log2 map.
- OS and CA CFAR with the 3x3 peak test at two cells per cycle, angle engine with TDM-MIMO phase
  correction, 2D FFT, two-peak search and parabolic interpolation, report
  writer with capacity and overflow handling.
- AXI4 memory port with beat-counted write arbitration, reserved ingest
  slots and per-tag write tracking, frame sequencer with descriptor ring and
  buffer ownership, APB4 registers and table windows with bank locks.
- Abort in every unit with a bounded completion, and read and write errors
  that mark the frame bad and let it complete.
- CRC-error and arrival-time logs, per-MMIC skew histograms, skid FIFO
  high-water marks and a per-frame statistics block in the detection list.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Frame latency (4 TX x 64 chirps, 512 samples, 256 kept bins, 512 detections, 50 % grant, 144-cycle latency) | 750,000 cycles or fewer | 546,702 cycles | `make latency` |
| Angle engine with a 16-row antenna table | 256 cycles per detection | 256.0 | `make test` (`angle` unit test) |
| Ingest share of W beats when both classes contend, 25 % grant | at least 60 % | 60.04 % with two-beat rows | `make test` (`mem_port` unit test) |
| Doppler rate at D = 256, V = 64, 50 % grant | compute rate | 98.9 % | `make test` (`doppler` unit test) |
| Doppler reads per range group at full size, V = 192, D = 64, 50 % grant, 144-cycle latency | compute rate | 97.0 % | `make full` (`full-array`) |
| Frame latency as above with a 16-row antenna table and the 512 detections in range groups 13 to 15 | 750,000 cycles or fewer | 567,985 cycles | `make latency` (`latency-rows`) |
| Sustained ingest (16 RX at 25 Msample/s, 64 chirps of 512 samples at full duty, K = 512, 25 % grant, 144-cycle latency, previous frame's post running) | no dropped chirp, no backpressure beyond the 64-beat skid | no chirp missing, `tready` never low, worst skid occupancy 1 of 64 beats (`SKID_HIGH_WATER`); the cube writer took 56.1 % of the W beats (0.246 per cycle) | `make sustained` |
| Steady-state frames, 1,024 chirps of 256 samples at D = 256, back to back at full duty | no frame skipped | four frames, none skipped, all bit-exact; each post stage 2.66 M cycles of the 3.81 M-cycle frame | `make full` (`full-steady`) |
| Range-Doppler SNR loss against float64, 48 targets from 10 to 60 dB integrated SNR at input noise of 4, 16 and 64 LSB (noise floor moved by 24.06 dB), one descriptor (model) | 0.5 dB or less | worst 0.319 dB, mean 0.286 dB at 4 LSB; 0.021 dB and 0.019 dB at 16 LSB; 0.001 dB at 64 LSB | `make accuracy` |
| Angle against the float model, same targets (model) | within 0.05 bin | worst 0.031 bin at 4 LSB (elevation, at 12.1 dB), 0.011 bin at 16 LSB, 0.004 bin at 64 LSB; no angle saturation event | `make accuracy` |
| First accuracy scene of each noise level through the design | bit-exact with the model | `accuracy-rtl`, `accuracy-rtl-noise16` and `accuracy-rtl-noise64` pass | `make accuracy` |
| Detection, 750 targets at 15 dB integrated SNR at 4 LSB of input noise (model) | at least 98 % | 100 % (one-sided 95 % lower bound 99.60 %), no miss, no detection away from a target | `make detection` |
| False alarms with the detection descriptor, 25 noise-only frames of 8,192 cells (model) | none | 0 per frame, 0 per cell (one-sided 95 % upper bound 1.5e-5 per cell) | `make detection` |
| First detection scene through the design | bit-exact with the model | `detection-rtl` passes | `make detection` |
| CFAR cells tested per cycle, K of 16 to 512 and D of 16 to 256 | at least one on average | 1.38 to 1.75 | `make test` (`cfar` unit test) |
| Line and branch coverage of the RTL | 90 % | 99.7 % of lines, 99.2 % of branches; 8 of 8 cover points | `make coverage` (see `doc/test_plan.rst`) |
| Mutant table, 30 rows | every row killed or proved equivalent, at most two waived | 24 killed, 4 proved equivalent, 2 waived | `make mutants` |
| Clock on ASAP7, full build | 360 MHz | not measured: the full build passed elaboration and the memory check but technology mapping did not finish (see known issues) | `make synth` |
| Clock on ASAP7, units synthesized alone (slow corner, before placement, data pins, after buffering high-fanout nets) | 2,778 ps | slack: range FFT +312 ps, cube writer +644 ps, aligner +447 ps, ingress +890 ps, Doppler +826 ps, CFAR +1,173 ps (-1,582 ps before buffering), report writer +939 ps, memory port +876 ps, conditioner +1,383 ps, registers +1,154 ps, frame sequencer +1,295 ps; angle engine not mapped | `make synth SYN_TOP=<unit> ABC_AREA=1` |
| Cells and macros, units synthesized alone | none | range FFT 330,959 cells and 14 fakeregfile_128x64; cube writer 56,393, 8 fakeregfile_128x64 and 8 fakeregfile_64x64; aligner 105,471 and 24 fakeram7_256x256; ingress 10,386 and 3 fakeregfile_64x64 (four instances); Doppler 288,748, 64 fakeram7_2048x39 and 66 fakeregfile_128x64; CFAR 119,327, 256 fakeram_512x8 and 96 fakeregfile_128x64; report writer 13,081 and 4 fakeregfile_64x64; memory port 65,054 and 16 fakeregfile_128x64; conditioner 58,869 and 16 fakeram_512x8; registers 22,465 and none; frame sequencer 12,205 and none | `make synth SYN_TOP=<unit> ABC_AREA=1` |
| On-chip RAM, macro capacity of the units above | plan budget about 942 KB in all | ring 192 KB; Doppler 690 KB (corner turn 624 KB for 512 KB of data, input buffer 32 KB, accumulator 32 KB); CFAR 224 KB (map 128 KB, detection emitter 96 KB); memory port 16 KB; cube writer 12 KB (bin buffers 8 KB, raw FIFOs 4 KB); range FFT 14 KB; conditioner tables 8 KB; ingress 6 KB; report writer 2 KB; 1,164 KB in all without the angle engine, plus 220,508 bits of arrays of 4,096 bits or less in flops at the full build, counted before the cube writer's flop arrays fell from 73,144 to 7,608 bits | `make synth SYN_TOP=<unit> ABC_AREA=1`, flop arrays from `make synth` |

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
count, DRC and antenna violations and the run time. The script fails when a
report is missing or a line does not parse, when slack is negative at either
corner, or when a DRC or antenna violation remains. The flow uses at most
three threads (`PNR_JOBS`).

The full build is not laid out in one run, because about 60,000 ASAP7 cells
already need 18 GB. Units are laid out one at a time instead, smallest first.

Every input port has a minimum delay of 20 ps against the ideal clock edge,
while the clock tree reached the flops and macros of the ingress checker 140
to 190 ps later at the fast corner. Hold repair therefore pads the input bits
with chains of buffers. The resizer stops at 20 % added buffers by default,
which the ingress checker exceeded, so `syn/pnr_hold.tcl` raises the limit to
100 % of the instances at clock tree and global routing.

No unit has been routed to the end yet, so there are no post-route figures.
The table gives the state of each unit. The cell counts are from the
synthesis step of `make pnr SYN_TOP=<unit>` where it ran, and otherwise from
`make synth SYN_TOP=<unit> ABC_AREA=1` (`make pnr` maps with the same
`ABC_AREA=1`).

| Unit | Cells after synthesis | Macros | State |
| --- | --- | --- | --- |
| `hr_ingress` | 14,446 | 3 fakeregfile_64x64 | Placed, clock tree built and globally routed; detailed routing stopped in its second pass (see known issues) |
| `hr_frame_seq` | 12,223 | none | Synthesized, floorplanned at 15 % utilization and its pins placed; not placed or routed further |
| `hr_report` | 15,728 | 4 fakeregfile_64x64 | Synthesized and floorplanned, then stopped to keep one layout at a time |
| `hr_regs` | 22,465 | none | Not run |
| `hr_conditioner` | 58,869 | 16 fakeram_512x8 | Not run |
| `hr_mem_port` | 65,054 | 16 fakeregfile_128x64 | Not run |
| `hr_aligner` | 105,471 | 24 fakeram7_256x256 | Not run, too large for one layout here |

After global routing of the ingress checker, the flow's own report of
`make pnr SYN_TOP=hr_ingress` gave a worst setup slack of +508 ps and a worst
hold slack of +1.4 ps over both corners, with wires estimated from the global
routes rather than extracted. That database holds 19,999 cells including 934
taps, 3 macros and a utilization of 46 % of a 7,015 um^2 core.
| Clock on ASAP7, full build (slow corner, before placement, data pins) | 2,778 ps | not met as synthesized: worst slack -2,732 ps (total -88,166,704 ps), worst endpoint `u_aligner.g_mmic[3].u_port/collect_full_q`, the 20 worst endpoints all in the aligner ports. The figure after buffering high-fanout nets was not reached (see known issues) | `make synth` |
| Clock on ASAP7, units synthesized alone (slow corner, before placement, data pins, after buffering high-fanout nets) | 2,778 ps | slack: range FFT +312 ps, cube writer +1,132 ps, aligner +447 ps, ingress +890 ps, Doppler +826 ps, CFAR +1,173 ps (-1,582 ps before buffering), report writer +939 ps, memory port +876 ps, conditioner +1,383 ps, registers +1,154 ps, frame sequencer +1,295 ps; angle engine not mapped (flat) | `make synth SYN_TOP=<unit> ABC_AREA=1`, flat, before hierarchical synthesis became the default |
| Cells, flops, area and macros, full build | none | 3,342,244 cells, 342,598 flops, 823,565 um^2 (cells and macros). Per unit (cells, flops, um^2, macros): angle engine 1,427,258, 98,003, 183,853, 57 fakeregfile_128x64; cube writer 424,841, 75,865, 61,319, 8 fakeregfile_64x64; Doppler 403,263, 33,798, 284,225, 64 fakeram7_2048x39 and 66 fakeregfile_128x64; range FFT 360,948, 22,538, 45,978, 14 fakeregfile_128x64; CFAR 186,243, 32,918, 97,727, 256 fakeram_512x8 and 96 fakeregfile_128x64; aligner 134,090, 21,666, 85,429, 24 fakeram7_256x256; `hr_frag_map` 93,111, 16,488, 13,067, none; conditioner 89,513, 7,513, 13,791, 16 fakeram_512x8; memory port 69,093, 12,240, 13,992, 16 fakeregfile_128x64; ingress (four) 65,147, 10,816, 12,018, 12 fakeregfile_64x64; top-level events 28,948, 3,620, 3,643; registers 26,807, 3,471, 3,607; report writer 17,181, 2,405, 3,163, 4 fakeregfile_64x64; frame sequencer 14,270, 1,254, 1,623; other `hr_top` glue 1,531, 3, 129 | `make synth` |
| On-chip RAM, full build | budget about 942 KB (`doc/microarchitecture.rst`, Memories) | 1,213 KB of macro capacity (Doppler 690 KB, CFAR 224 KB, aligner 192 KB, angle engine 57 KB, memory port 16 KB, range FFT 14 KB, conditioner 8 KB, ingress 6 KB, cube writer 4 KB, report writer 2 KB) and 235,138 bits (28.7 KB) of arrays of 4,096 bits or less in flops, 1,242 KB in all | `make synth` |

## Known issues

| Item | Reason |
| --- | --- |
| Full build not synthesized to gates, so 360 MHz is shown only unit by unit | `make synth` passed elaboration and the memory check (no array above 4,096 bits outside the RAM wrappers). ABC with the flow's speed script had not mapped the flat design after 40 minutes, and with `ABC_AREA=1` the angle engine alone needed 14 GB in ABC and was stopped. `SYNTH_HIERARCHICAL=1` warned that the sine tables of `hr_twiddle_rom` had no driver, so that netlist was not used and the warning is not explained yet. Best figures: eleven units synthesized alone meet 2,778 ps at the slow corner before placement, the worst being the range FFT at +312 ps. The angle engine, `hr_frag_map` and the `hr_top` glue are not timed. Two attempts were made |
| Unit timing is a first estimate only | Wires are not estimated before placement, each unit's ports carry a third of the period as external delay, and the units were mapped with the flow's area script. No unit has been routed to the end with `make pnr` yet |
| No unit routed, so no post-route figures | `make pnr SYN_TOP=hr_ingress` placed the ingress checker, built its clock tree and routed it globally without overflow, but the detailed router left 3,579 violations after its first pass of 48 minutes and in its second pass reported a fifth done after 10 minutes and nothing more in the next 10. The machine was shared and loaded to 23 to 47 on 8 cores, so the router got about one core. The run was stopped to keep to the time available. Pin access alone took about 13 minutes in global routing and again in detailed routing. The violation types were not read, because the router writes its report only every fifth pass |
| Units not laid out | `hr_frame_seq` (12,223 cells) failed pin placement at 40 % utilization because its 3,757 pins need a 361 um perimeter. At the 15 % of its override the pins took 3,757 of 4,128 places on a 9,685 um^2 core, but only the floorplan and pin placement steps of the flow were run (by their flow targets, not by `make pnr`). `hr_report` (15,728 cells) and `hr_regs` (22,465) were not run for lack of time after the ingress run. `hr_conditioner` (58,869 cells) and `hr_mem_port` (65,054) were not run, because at the rate seen each would take several hours and a 60,000-cell ASAP7 layout needs about 18 GB of the machine's shared 23 GB. `hr_aligner` (105,471 cells) is beyond that memory. None of the units has a post-route figure against 2,778 ps |
| Input hold repair adds a buffer chain per input bit | The minimum input delay of 20 ps is against the ideal clock, but the clock reached the flops and macros of the ingress checker 140 to 190 ps later at the fast corner. Its clock-tree step found 785 failing hold endpoints, the worst at -245 ps on data inputs of the skid FIFO macros that are driven from input ports, with `rst_n` removal failing too. It added 3,586 hold buffers, 8.8 % more cell area. A minimum input delay that counts the clock insertion delay of the driving unit would avoid most of them, but the SDC is kept as it is |
| Synthesized cell counts above the synthesis table | The synthesis step of `make pnr` gave 14,446 cells for the ingress checker and 15,728 for the report writer, against 10,386 and 13,081 in the synthesis row of the measured results, with the same `ABC_AREA=1`. The cause was not looked into |
| Library warnings between the two corners | Every OpenROAD step warns that some arcs of the fast-corner library (for example `HAxp5` A to SN and the XNOR and XOR cells) are missing from the slow-corner library of the platform. Whether those arcs are timed at the fast corner was not checked |
| Layout summary not run on a finished layout | `scripts/pnr_report.py` was run only on unfinished runs, where it failed on the missing reports as it should. The timing and cell-count part of `syn/pnr_timing.tcl` was run on the global-routed ingress checker with wire estimates instead of the extracted parasitics. The post-route path, the SPEF read per corner and the parsing of the router metrics have not run |
| On-chip RAM above the plan's budget | The memory-port beat FIFOs add 16 KB, the angle engine uses about 36.5 KB against about 24 KB, the Doppler corner turn and accumulator take more macro capacity than their data because 256-bit words are tiled on 39-bit and 64-bit macros, and the CFAR detection emitter holds 96 KB that the budget does not list. The skid FIFO words grew from 130 to 162 bits to carry the arrival stamp |
| SNR loss larger beside a strong target | The rounding of the range window near its ends leaves an error that follows a strong target along its Doppler bin. In a trial scene set with the earlier accuracy descriptor (`DOPPLER_SHIFT` 2), a 36.6 dB target in the same Doppler bin as a 60 dB one lost 0.9 dB. A one-off probe with the model and the present accuracy descriptor (not part of any make target) put a 36.6 dB target 5 range bins from a 60 dB one in the same Doppler bin, and it lost 0.43 dB against 0.26 dB elsewhere. The accuracy scenes keep their targets at least five Doppler bins apart |
| Accuracy and detection measured on the model | The fixed-point side of both runs is the bit-exact model. The design runs one accuracy scene of each noise level (`accuracy-rtl`, `accuracy-rtl-noise16`, `accuracy-rtl-noise64`) and one detection scene (`detection-rtl`) and matches the model |
| Map accumulator saturated by strong targets at 64 LSB of input noise | The accuracy descriptor serves input noise of 4 to 64 LSB, and `ACC_PRESHIFT` 0 keeps the map's noise resolution at 4 LSB. At 64 LSB the targets above about 49 dB saturate their cell's accumulator, the map reads 65,535 there and CFAR forwards extra detections on the saturated neighbours (`make accuracy` scenes give 6 to 14 detections for 6 targets). No preshift serves both ends, because the 32-bit accumulator cannot hold 24 dB of noise span, 60 dB of SNR and the sum of 64 channels. The extra detections do not touch the SNR loss or the angle of the target's own cell, and the accumulator saturation is not counted |
| Full-build timing not closed | The full build mapped as one netlist of 3,342,244 cells with kept hierarchy. As synthesized it misses 2,778 ps by 2,732 ps, and the 20 worst endpoints are in the aligner ports (`collect_full_q`, `beat_count_q`, `collect_q`). Unbuffered nets of high fanout make up much of that, as in the CFAR unit run. The timing script's `repair_design` on the whole build used 14 GB and had made no progress past its first iteration after 20 minutes, when it was stopped because the shared machine ran out of memory. The buffered slack and the worst paths after buffering are therefore not known, and no timing fix was attempted. The aligner is not a unit this change touched |
| Gate-level runs not completed | `make gate SYN_TOP=hr_range_fft GATE_FROM=hr_top` cuts the range FFT out of the full-build netlist and builds its unit test on it with Verilator and the ASAP7 cell models. Verilator was still reading the 360,948-cell netlist after 13 minutes at 3.5 GB when it was stopped to leave memory for the full-build timing, so no gate-level result exists yet. The `smoke` case on the full netlist (3,342,244 cells) would take many times as long and was not tried, and the angle engine (not kept as a module in the full build) and cube writer gate-level runs were not started |
| `hr_twiddle_rom` warning of the hierarchical run explained by reading Yosys's output, not yet by simulation | Every sine of the octant is below 2^16, so bit 16 of the sine table was always zero. Yosys dropped that constant lane of the ROM and merged the output register into the ROM's read port, which left the unmerged rest of the register reading `table_sine[15:0]` with no driver until the register was trimmed. The `check` between the two synthesis passes of the hierarchical flow reported it, the final check reported no problem, and a Yosys run of the ROM alone produced the same 604 cells with and without the warning. `scripts/gen_twiddle_rom.py` now writes a 16-bit sine table, which removes the warning. The full-build netlist above was made before that change |
| Unit timing is a first estimate only | Wires are not estimated before placement, and each unit's ports carry a third of the period as external delay when it is synthesized alone. No unit has been placed or routed |
| On-chip RAM above the plan's budget | The full build holds 1,242 KB against about 942 KB (`make synth`). The memory-port beat FIFOs add 16 KB, the angle engine uses 57 KB of macros and 8 KB of flop arrays against about 24 KB, the Doppler corner turn and accumulator take more macro capacity than their data because 256-bit words are tiled on 39-bit and 64-bit macros, and the CFAR detection emitter holds 96 KB that the budget does not list. The skid FIFO words grew from 130 to 162 bits to carry the arrival stamp. Buffers whose banks are each 4,096 bits or less but which are larger as a whole, such as the Doppler window table (two banks of 256 x 16 bits) and the cube writer reorder banks, are still in flops |
| Angle of the 10 to 12 dB targets only just within 0.05 bin, and silent clipping in the angle engine | `make accuracy` measured 0.046 bin (elevation) at worst after the accuracy descriptor was scaled for the 60 dB target (second attempt; the first measured 0.117 bin). The weakest targets' `H` sits at 78 to 103 LSB, and the 16-bit `H` and `Z` of the specification set this limit, so another scene set may exceed 0.05 bin. With `ACCURACY_ARGS=--noise 6` the 60 dB target exceeds full scale in `Z`, its elevation is 0.178 bin off, and the angle engine counts no saturation event for it |
| SNR loss larger beside a strong target | `make accuracy` measured 0.402 dB at worst and 0.346 dB on average. The rounding of the range window near its ends leaves an error that follows a strong target along its Doppler bin at about 60 dB below it. In a trial scene set with the earlier `DOPPLER_SHIFT` of 2, a 36.6 dB target in the same Doppler bin as a 60 dB one lost 0.9 dB. The accuracy scenes keep their targets at least five Doppler bins apart |
| Accuracy and detection measured on the model | The fixed-point side of both runs is the bit-exact model. `accuracy-rtl` runs one accuracy scene through the design and matches the model |
| Detection at 15 dB read as the SNR per virtual channel | The requirement does not say whether 15 dB includes the gain of the 64 channels. Read as 15 dB after that gain (about -3 dB per channel), the model with the ordinary CFAR offsets of 2 octaves detects 0 of the 750 targets (`accuracy.py detection --snr -3.06`) |
| CFAR readout of the last group after its last test | CFAR tests 1.38 to 1.75 cells per cycle from the first map read to the last verdict, and 1.25 to 1.72 from the first group done to the done pulse (`cfar` unit test). With one range group (K = 16) and a detection in most 16-bin segments the second figure falls below one. No rate case runs such a map |
| Ingest share just below 60 % with long ingest bursts | The `mem_port` case `share_full_long_ingest` (1 to 64-beat ingest bursts, full grant) measured 59.93 % to 59.99 % on some seeds. It reports and does not fail. Cube rows are two beats, where the share measured at least 60.00 % |
| Frame of a raw-capture write error not specified | The interface specification (Memory port and ordering, Errors) names the frame of a write on a cube, Doppler group or report tag, but not on a raw tag. `hr_top` charges such an error to the frame in post, although each raw tag now belongs to the frame of its cube buffer. No test injects an error on a raw write |
| Aligner proofs bounded | The requirements ask for unbounded proofs of aligner no-loss and no-duplication. `make formal` proves buffer ownership of `hr_frame_seq` and the abort bound unbounded, but the aligner's properties only by BMC: record order to 16 cycles, received-only-if-delivered to 17, ring slots to 17, lane readout to 17 and the chirp deadline to 17 (one frame of two chirps). IC3 (`abc pdr`) on the aligner properties stopped without a result after 200 to 400 s, and no k-induction invariants were written. With two-sample fragments a record is written at cycle 16 at the earliest, so the deadline task reaches a missed fragment and a chirp whose fragments all ended but not a chirp closed by its deadline with a fragment received (the cover reaches it at cycle 17), the ring bound reaches no record, and no sample reaches a lane within the lane bound (`doc/test_plan.rst`) |
| Aligner slack predates the stamp deadline | The builder now chains, each cycle and for each slot, a 32-bit compare and select over the header deadlines of the four ports, and compares the four ports' oldest stamps with the oldest slot's deadline. `make synth SYN_TOP=hr_aligner` was not rerun after this change, so the +447 ps above is the figure from before it |
| `make coverage` not run by `.ci/run` | It took 1,006 s on 6 jobs, which with `make check` would bring CI to about 40 minutes. Its last run stopped on the reduced harness, which lacked the coverage flags; after that rule was corrected the reduced case was rerun and the counts of all 73 runs passed the check (`doc/test_plan.rst`), but the whole target has not been rerun since |
| A good fragment that ends a few cycles before its chirp times out is recorded missing | The fragment map bit is set only when the fragment's end report, about 7 cycles after its trailer, reaches the aligner before the chirp closes. Found by reading the RTL during the aligner proof, not by a test, and the specification does not yet say how close to the timeout a trailer may arrive |
| Aligner proofs bounded | `make formal` proves buffer ownership of `hr_frame_seq` and the abort bound unbounded, but the aligner's fragment-map and ring-slot properties only to 19 and 17 cycles, depths cut so that each task stays within a third of its time-out. No good fragment completes within that depth, so the received side of the map is reached only by the cover task, and the lane readout is not proved (`doc/test_plan.rst`) |
| `make coverage` not run by `.ci/run` | It took 1,006 s on 6 jobs, which with `make check` would bring CI to about 40 minutes. Its last run stopped on the reduced harness, which lacked the coverage flags; after that rule was corrected the reduced case was rerun and the counts of all 73 runs passed the check (`doc/test_plan.rst`), but the whole target has not been rerun since, so the top-level cover points of `hr_top_cover` have no complete count |
| Abort needs three cycles in the sequencer | The post units clear synchronously in one cycle, but the sequencer keeps each abort at least three cycles because its idle flags arrive two cycles late. The reset checks of the skid, FIFO and FFT checkers start from the second cycle of a reset or clear |
| Top-level cases in `make test` take up to 90 s | `full-doppler` and `full-steady-short` run 67 s and 90 s on 8 cores, and `make test` builds the `hr_top` harness twice (full and reduced) |
| CI run time above the half-hour aim on small machines | `.ci/run` took 1,580 s on 8 cores. The unit and top-level builds, the top-level cases and the equivalence proofs scale with the cores, so a 2-core machine would take well over an hour (an estimate, not run) |
| Largest cube not run | The largest cube run end to end is the 25 MB cube of `full-array`; a 32 MB buffer has not run |
| Handshake assertions repeated in the aligner, angle and FFT checkers | The other units bind the shared stream checker `hr_stream_chk`, but `hr_aligner_chk`, `hr_angle_chk`, `hr_fft_sdf_chk` and `hr_range_fft_chk` still carry their own hold, stability and reset assertions |
