[tasks]
map
ring
cover

[options]
map: mode bmc
map: depth 19
ring: mode bmc
ring: depth 17
cover: mode cover
cover: depth 40

[engines]
map: abc bmc3
ring: abc bmc3
cover: smtbmc yices

[script]
map: read_slang -D HR_FORMAL_MAP hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
ring: read_slang -D HR_FORMAL_RING hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
cover: read_slang hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
prep -flatten -top hr_aligner_formal
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/hr_pkg.sv
../../rtl/common/hr_ram_sp.sv
../../rtl/common/hr_round_sat.sv
../../rtl/ingest/hr_aligner_pkg.sv
../../rtl/ingest/hr_aligner_port.sv
../../rtl/ingest/hr_aligner_bank.sv
../../rtl/ingest/hr_aligner_builder.sv
../../rtl/ingest/hr_aligner_skew.sv
../../rtl/ingest/hr_aligner_lane.sv
../../rtl/ingest/hr_aligner_readout.sv
../../rtl/ingest/hr_aligner.sv
hr_aligner_formal.sv
