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
| `syn/` | OpenROAD flow configuration, SDC and pre-placement timing script for ASAP7 |
| `scripts/` | Twiddle table generator, the mutant scripts, the coverage report and the synthesis summary |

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
| `make accuracy` | The accuracy target: model against a float64 chain, one scene through the design |
| `make detection` | The detection target through the model |
| `make coverage` | Line, branch and cover-point coverage of the unit tests and top-level cases of `make test` (`doc/test_plan.rst`), about 17 minutes on 6 jobs |
| `make synth` | Synthesis on ASAP7 with the OpenROAD flow in `$FLOW_HOME`, timed at the slow corner before placement (`SYN_TOP=<unit>` for one unit) |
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
| Range-Doppler SNR loss against float64, 48 targets from 10 to 60 dB (model) | 0.5 dB or less | worst 0.402 dB, mean 0.346 dB | `make accuracy` |
| Angle against the float model, same targets (model) | within 0.05 bin | worst 0.046 bin (elevation, at 11.1 dB), 0.029 bin for the 45 targets of 13 dB and above | `make accuracy` |
| Detection, 750 targets at 15 dB range-Doppler SNR per channel (model) | at least 98 % | 100 % (one-sided 95 % lower bound 99.60 %), no detection away from a target | `make detection` |
| CFAR cells tested per cycle, K of 16 to 512 and D of 16 to 256 | at least one on average | 1.38 to 1.75 | `make test` (`cfar` unit test) |
| Line and branch coverage of the RTL | 90 % | 99.7 % of lines, 99.2 % of branches; 8 of 8 cover points | `make coverage` (see `doc/test_plan.rst`) |
| Mutant table, 30 rows | every row killed or proved equivalent, at most two waived | 24 killed, 4 proved equivalent, 2 waived | `make mutants` |
| Clock on ASAP7, full build | 360 MHz | not measured: the full build passed elaboration and the memory check but technology mapping did not finish (see known issues) | `make synth` |
| Clock on ASAP7, units synthesized alone (slow corner, before placement, data pins, after buffering high-fanout nets) | 2,778 ps | slack: range FFT +312 ps, cube writer +644 ps, aligner +447 ps, ingress +890 ps, Doppler +826 ps, CFAR +1,173 ps (-1,582 ps before buffering), report writer +939 ps, memory port +876 ps, conditioner +1,383 ps, registers +1,154 ps, frame sequencer +1,295 ps; angle engine not mapped | `make synth SYN_TOP=<unit> ABC_AREA=1` |
| Cells and macros, units synthesized alone | none | range FFT 330,959 cells and 14 fakeregfile_128x64; cube writer 56,393, 8 fakeregfile_128x64 and 8 fakeregfile_64x64; aligner 105,471 and 24 fakeram7_256x256; ingress 10,386 and 3 fakeregfile_64x64 (four instances); Doppler 288,748, 64 fakeram7_2048x39 and 66 fakeregfile_128x64; CFAR 119,327, 256 fakeram_512x8 and 96 fakeregfile_128x64; report writer 13,081 and 4 fakeregfile_64x64; memory port 65,054 and 16 fakeregfile_128x64; conditioner 58,869 and 16 fakeram_512x8; registers 22,465 and none; frame sequencer 12,205 and none | `make synth SYN_TOP=<unit> ABC_AREA=1` |
| On-chip RAM, macro capacity of the units above | plan budget about 942 KB in all | ring 192 KB; Doppler 690 KB (corner turn 624 KB for 512 KB of data, input buffer 32 KB, accumulator 32 KB); CFAR 224 KB (map 128 KB, detection emitter 96 KB); memory port 16 KB; cube writer 12 KB (bin buffers 8 KB, raw FIFOs 4 KB); range FFT 14 KB; conditioner tables 8 KB; ingress 6 KB; report writer 2 KB; 1,164 KB in all without the angle engine, plus 220,508 bits of arrays of 4,096 bits or less in flops at the full build, counted before the cube writer's flop arrays fell from 73,144 to 7,608 bits | `make synth SYN_TOP=<unit> ABC_AREA=1`, flop arrays from `make synth` |

## Known issues

| Item | Reason |
| --- | --- |
| Full build not synthesized to gates, so 360 MHz is shown only unit by unit | `make synth` passed elaboration and the memory check (no array above 4,096 bits outside the RAM wrappers). ABC with the flow's speed script had not mapped the flat design after 40 minutes, and with `ABC_AREA=1` the angle engine alone needed 14 GB in ABC and was stopped. `SYNTH_HIERARCHICAL=1` warned that the sine tables of `hr_twiddle_rom` had no driver, so that netlist was not used and the warning is not explained yet. Best figures: eleven units synthesized alone meet 2,778 ps at the slow corner before placement, the worst being the range FFT at +312 ps. The angle engine, `hr_frag_map` and the `hr_top` glue are not timed. Two attempts were made |
| Unit timing is a first estimate only | Wires are not estimated before placement, each unit's ports carry a third of the period as external delay, and the units were mapped with the flow's area script. No unit has been placed or routed, and `make pnr` does not exist yet |
| On-chip RAM above the plan's budget | The memory-port beat FIFOs add 16 KB, the angle engine uses about 36.5 KB against about 24 KB, the Doppler corner turn and accumulator take more macro capacity than their data because 256-bit words are tiled on 39-bit and 64-bit macros, and the CFAR detection emitter holds 96 KB that the budget does not list. The skid FIFO words grew from 130 to 162 bits to carry the arrival stamp |
| Angle of the 10 to 12 dB targets only just within 0.05 bin, and silent clipping in the angle engine | `make accuracy` measured 0.046 bin (elevation) at worst after the accuracy descriptor was scaled for the 60 dB target (second attempt; the first measured 0.117 bin). The weakest targets' `H` sits at 78 to 103 LSB, and the 16-bit `H` and `Z` of the specification set this limit, so another scene set may exceed 0.05 bin. With `ACCURACY_ARGS=--noise 6` the 60 dB target exceeds full scale in `Z`, its elevation is 0.178 bin off, and the angle engine counts no saturation event for it |
| SNR loss larger beside a strong target | `make accuracy` measured 0.402 dB at worst and 0.346 dB on average. The rounding of the range window near its ends leaves an error that follows a strong target along its Doppler bin at about 60 dB below it. In a trial scene set with the earlier `DOPPLER_SHIFT` of 2, a 36.6 dB target in the same Doppler bin as a 60 dB one lost 0.9 dB. The accuracy scenes keep their targets at least five Doppler bins apart |
| Accuracy and detection measured on the model | The fixed-point side of both runs is the bit-exact model. `accuracy-rtl` runs one accuracy scene through the design and matches the model |
| Detection at 15 dB read as the SNR per virtual channel | The requirement does not say whether 15 dB includes the gain of the 64 channels. Read as 15 dB after that gain (about -3 dB per channel), the model with the ordinary CFAR offsets of 2 octaves detects 0 of the 750 targets (`accuracy.py detection --snr -3.06`) |
| CFAR readout of the last group after its last test | CFAR tests 1.38 to 1.75 cells per cycle from the first map read to the last verdict, and 1.25 to 1.72 from the first group done to the done pulse (`cfar` unit test). With one range group (K = 16) and a detection in most 16-bin segments the second figure falls below one. No rate case runs such a map |
| Ingest share just below 60 % with long ingest bursts | The `mem_port` case `share_full_long_ingest` (1 to 64-beat ingest bursts, full grant) measured 59.93 % to 59.99 % on some seeds. It reports and does not fail. Cube rows are two beats, where the share measured at least 60.00 % |
| Range FFT saturation events near a frame boundary may be charged to the neighbouring frame | The range FFT raises them inside the transform without a context, so they are charged to the context last seen at its output (statistics words 24 and 47, header word 8). Calibration, detector and cube-conversion events carry their own context |
| Frame of a raw-capture write error not specified | The interface specification (Memory port and ordering, Errors) names the frame of a write on a cube, Doppler group or report tag, but not on a raw tag. `hr_top` charges such an error to the frame in post, although each raw tag now belongs to the frame of its cube buffer. No test injects an error on a raw write |
| A good fragment that ends a few cycles before its chirp times out is recorded missing | The fragment map bit is set only when the fragment's end report, about 7 cycles after its trailer, reaches the aligner before the chirp closes. Found by reading the RTL during the aligner proof, not by a test, and the specification does not yet say how close to the timeout a trailer may arrive |
| Aligner proofs bounded | `make formal` proves buffer ownership of `hr_frame_seq` and the abort bound unbounded, but the aligner's fragment-map and ring-slot properties only to 19 and 17 cycles, depths cut so that each task stays within a third of its time-out. No good fragment completes within that depth, so the received side of the map is reached only by the cover task, and the lane readout is not proved (`doc/test_plan.rst`) |
| `make coverage` not run by `.ci/run` | It took 1,006 s on 6 jobs, which with `make check` would bring CI to about 40 minutes. Its last run stopped on the reduced harness, which lacked the coverage flags; after that rule was corrected the reduced case was rerun and the counts of all 73 runs passed the check (`doc/test_plan.rst`), but the whole target has not been rerun since, so the top-level cover points of `hr_top_cover` have no complete count |
| Abort needs three cycles in the sequencer | The post units clear synchronously in one cycle, but the sequencer keeps each abort at least three cycles because its idle flags arrive two cycles late. The reset checks of the skid, FIFO and FFT checkers start from the second cycle of a reset or clear |
| Top-level cases in `make test` take up to 90 s | `full-doppler` and `full-steady-short` run 67 s and 90 s on 8 cores, and `make test` builds the `hr_top` harness twice (full and reduced) |
| CI run time above the half-hour aim on small machines | `.ci/run` took 1,580 s on 8 cores. The unit and top-level builds, the top-level cases and the equivalence proofs scale with the cores, so a 2-core machine would take well over an hour (an estimate, not run) |
| Largest cube not run | The largest cube run end to end is the 25 MB cube of `full-array`; a 32 MB buffer has not run |
| Handshake assertions repeated in the aligner, angle and FFT checkers | The other units bind the shared stream checker `hr_stream_chk`, but `hr_aligner_chk`, `hr_angle_chk`, `hr_fft_sdf_chk` and `hr_range_fft_chk` still carry their own hold, stability and reset assertions |
