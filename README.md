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
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `sw/hr_rsp_regs.h` | C register header |

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, file list `rtl/hr.f`, bound checkers in `rtl/sva/` |
| `dv/model/` | Bit-exact C++ reference model |
| `dv/unit/` | Unit testbenches (C++ Verilator harnesses) |
| `dv/tests/` | Test inputs: `cases/` written by the project, `fixtures/` from elsewhere |
| `syn/` | Synthesis and layout set-up |
| `scripts/` | Generators of constant tables |

## Building and testing

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang), `make test` (every unit
testbench, with assertions on and random initial state) and `make elab`
(Yosys: no latch, combinational loop, undriven or multiply driven net).
`.ci/run` installs what these need and runs the same command.

## Status

This is the first build of the block. The common library and the units of
both stages exist as separate units with their own testbenches. `hr_top`,
the memory port, the frame sequencer and the registers are not built yet, so
nothing runs end to end.

## Measured results

No target of the requirements has been measured yet, because the top level
does not exist.

## Known issues

| Item | Reason |
| --- | --- |
| `hr_top`, `hr_mem_port`, `hr_frame_seq`, `hr_regs` not built | Not started in this build |
| Top-level testbench and transaction-level tests not built | Needs `hr_top` |
| Sustained-ingest and frame-latency targets not measured | Needs `hr_top` |
| Accuracy and detection targets not measured | Needs `hr_top` and the scene generator |
| ADC-saturation and interference detection not built | Deferred to a later build |
| Raw-capture tap not built | Deferred to a later build |
| Skew histograms, CRC-error and arrival-time logs not built | Deferred to a later build |
| Statistics block contents not built | Deferred to a later build |
| Abort, skipped frames, error responses and table bank locks not built | Need the frame sequencer and the registers |
| `make coverage`, `make formal`, `make mutants` not provided | They join once every unit runs at the top level |
| `make synth` and `make pnr` not run | No layout has been attempted yet |
| Design-review findings 1, 2, 4, 5, 6, 7, 9, 10, 12 only partly covered | Their top-level tests need `hr_top` (see `doc/design_review.rst`) |
