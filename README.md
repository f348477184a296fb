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
| `doc/test_plan.rst` | Unit and top-level tests, and the cases not yet built |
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
| `dv/mutants/` | Mutant table |
| `dv/tests/` | Test inputs: `cases/` written by the project, `fixtures/` from elsewhere (both empty so far) |
| `syn/` | OpenROAD flow configuration, SDC and pre-placement timing script for ASAP7 |
| `scripts/` | Twiddle table generator, the mutant scripts and the synthesis summary |

## Building and testing

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on every unit and on
`hr_top` at the full and the reduced build), `make elab` (Yosys: no latch,
combinational loop, undriven or multiply driven net, at both builds) and
`make test` (every unit testbench, the model self-tests and the top-level
cases, with assertions on and random initial state). `.ci/run` installs what
these need and runs the same command. Other targets:

| Target | Runs |
| --- | --- |
| `make latency` | The frame-latency case of the top-level testbench (about three minutes) |
| `make mutants` | Every row of the mutant table, each on a copy of the tree (also run by `.ci/run`) |
| `make synth` | Synthesis of the full build on ASAP7 with the OpenROAD flow in `$FLOW_HOME`, timed at the slow corner before placement |
| `make format-check` | Verible formatting of `rtl/` |

## Features

- Four ingress checkers with 64-beat skid FIFOs, header checks (including the
  chirp-trigger count), CRC-32, sequence-gap, late and duplicate detection.
- Chirp aligner with a three-chirp ring, event building with chirp and
  frame-end timers, two ingest contexts and per-frame fragment maps.
- DC removal, RX calibration and window on two lanes, two range FFT paths of
  run-time length 16 to 1,024, cube writer with tile addressing and write
  tags.
- Doppler engine with corner turns, two FFT paths of length 16 to 256,
  non-coherent integration and the log2 map.
- OS and CA CFAR with the 3x3 peak test, angle engine with TDM-MIMO phase
  correction, 2D FFT, two-peak search and parabolic interpolation, report
  writer with capacity and overflow handling.
- AXI4 memory port with beat-counted write arbitration, reserved ingest
  slots and per-tag write tracking, frame sequencer with descriptor ring and
  buffer ownership, APB4 registers and table windows with bank locks.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Frame latency (4 TX x 64 chirps, 512 samples, 256 kept bins, 512 detections, 50 % grant, 144-cycle latency) | 750,000 cycles or fewer | 546,619 cycles | `make latency` |
| Angle engine with a 16-row antenna table | 256 cycles per detection | 256.0 | `make test` (`angle` unit test) |
| Ingest share of W beats when both classes contend, 25 % grant | at least 60 % | 60.04 % with two-beat rows | `make test` (`mem_port` unit test) |
| Doppler rate at D = 256, V = 64, 50 % grant | compute rate | 99.2 % | `make test` (`doppler` unit test) |
| Sustained ingest | no dropped chirp, no backpressure beyond the skid | not measured | none yet |
| Accuracy and detection | 0.5 dB, 0.05 bin, 98 % | not measured | none yet |
| Clock on ASAP7, full build | 360 MHz | not measured: the full build passed elaboration and the memory check but did not finish technology mapping in this session (see known issues) | `make synth` |
| Clock on ASAP7, units synthesized alone (slow corner, before placement, data pins, after buffering high-fanout nets) | 2,778 ps | slack: range FFT +312 ps, cube writer +1,132 ps, aligner +447 ps, ingress +890 ps, Doppler +826 ps, CFAR +1,173 ps (-1,582 ps before buffering), report writer +939 ps, memory port +876 ps, conditioner +1,383 ps, registers +1,154 ps, frame sequencer +1,295 ps; angle engine not mapped | `make synth SYN_TOP=<unit> ABC_AREA=1` |
| Cells and macros, units synthesized alone | none | range FFT 330,959 cells and 14 fakeregfile_128x64; cube writer 349,913 and none; aligner 105,471 and 24 fakeram7_256x256; ingress 10,386 and 3 fakeregfile_64x64 (four instances); Doppler 288,748, 64 fakeram7_2048x39 and 66 fakeregfile_128x64; CFAR 119,327, 256 fakeram_512x8 and 96 fakeregfile_128x64; report writer 13,081 and 4 fakeregfile_64x64; memory port 65,054 and 16 fakeregfile_128x64; conditioner 58,869 and 16 fakeram_512x8; registers 22,465 and none; frame sequencer 12,205 and none | `make synth SYN_TOP=<unit> ABC_AREA=1` |
| On-chip RAM, macro capacity of the units above | plan budget about 942 KB in all | ring 192 KB; Doppler 690 KB (corner turn 624 KB for 512 KB of data, input buffer 32 KB, accumulator 32 KB); CFAR 224 KB (map 128 KB, detection emitter 96 KB); memory port 16 KB; range FFT 14 KB; conditioner tables 8 KB; ingress 6 KB; report writer 2 KB; 1,152 KB in all without the angle engine, plus 220,508 bits of arrays of 4,096 bits or less in flops at the full build | `make synth SYN_TOP=<unit> ABC_AREA=1`, flop arrays from `make synth` |

## Known issues

| Item | Reason |
| --- | --- |
| ADC-saturation and interference detection not built | Deferred to a later build; the specification defines it |
| Raw-capture tap not built | Deferred; `RAW_STATUS` reads 0 and the raw writer port of the memory port is idle |
| Skew histograms, CRC-error and arrival-time logs not built | Deferred; their register windows answer with `pslverr` |
| Statistics block contents not built | Only words 28 and 29 are filled, the rest is written as zero |
| Abort not built in the post units | Doppler, CFAR, angle and report writer have no abort input, so an abort during post is not expected to finish cleanly; untested at the top |
| Reset in mid-traffic not tested at the top | Only the unit tests reset under traffic |
| Sustained-ingest, accuracy and detection targets not measured | Their runs are not built (`doc/test_plan.rst`) |
| Frame latency with a 16-row antenna table not run | Design-review finding 10; the angle unit test measures 256 cycles per detection with such a table |
| CFAR below one cell per cycle on average | The `cfar` unit test measures 0.79 to 0.96 cells per cycle (0.79 at K = 64 and D = 64), because of a bubble per group and the final readout |
| Ingest share just below 60 % with long ingest bursts | The `mem_port` case `share_full_long_ingest` (1 to 64-beat ingest bursts, full grant) measured 59.93 % to 59.99 % on some seeds; it reports and does not fail. Cube rows are two beats, where the share measured at least 60.00 % |
| Saturation events near a frame boundary may be charged to the neighbouring frame | Events are charged to the context last seen on the lane nearest where they are raised |
| Memory buffers above the plan's RAM budget | Memory-port beat FIFOs add 16 KB and the angle engine uses about 36.5 KB against about 24 KB |
| Full build not synthesized to gates | `make synth` passed elaboration and the memory check (no array above 4,096 bits outside the RAM wrappers), then ABC with the flow's speed script had not mapped the flat design after 40 minutes. With `ABC_AREA=1` the angle engine alone needed 14 GB in ABC and was stopped by the kernel, so the flat full build does not fit a 24 GB machine shared with other jobs. `SYNTH_HIERARCHICAL=1` maps module by module, but warned that the sine tables of `hr_twiddle_rom` had no driver, so its netlist was not used |
| Unit timing is a first estimate only | Wires are not estimated before placement, each unit's ports carry a third of the period as external delay, and the units were mapped with the flow's area script rather than its default speed script. No unit has been placed or routed |
| On-chip RAM above the plan's budget | Besides the memory-port buffers and the angle engine, the Doppler corner turn and accumulator take more macro capacity than their data because 256-bit words are tiled on 39-bit and 64-bit macros, and the CFAR detection emitter holds 96 KB the budget does not list |
| Reduced build only linted and elaborated | No simulation at the reduced parameters of `hr_top` |
| Mutant table takes about 20 minutes in CI | `make mutants` runs after `make ci` in `.ci/run`. All 30 rows pass (24 killed, M06, M07, M25 and M28 proved equivalent, M20 and M30 waived with reasons), and the proofs of M25 and M06 take three to ten minutes each |
| `make coverage` and `make formal` not provided | No coverage run and no SymbiYosys proof yet |
| `make synth` and `make pnr` not provided | No synthesis, timing or layout has been run, so 360 MHz is not shown |
| Design-review findings 5, 7, 8, 9, 10 and 12 only partly covered | Their top-level runs are not built (`doc/design_review.rst`) |
