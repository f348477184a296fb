[tasks]
order order_run induction
order_cover order_run cover
received received_run induction
received_cover received_run cover
ring ring_run induction
ring_cover ring_run cover
lane lane_run induction
lane_cover lane_cover_run cover
deadline deadline_run induction
deadline_cover deadline_cover_run cover

[options]
order: mode prove
order: depth 4
order_cover: mode cover
order_cover: depth 16
received: mode prove
received: depth 4
received_cover: mode cover
received_cover: depth 17
ring: mode prove
ring: depth 4
ring_cover: mode cover
ring_cover: depth 24
lane: mode prove
lane: depth 4
lane_cover: mode cover
lane_cover: depth 28
deadline: mode prove
deadline: depth 10
deadline_cover: mode cover
deadline_cover: depth 18

[engines]
induction: smtbmc bitwuzla
cover: smtbmc yices

[script]
order_run: read_slang -D HR_FORMAL_SHORT -D HR_FORMAL_ORDER -D HR_FORMAL_FRAMES -D HR_FORMAL_FREE_READOUT hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
received_run: read_slang -D HR_FORMAL_SHORT -D HR_FORMAL_RECEIVED -D HR_FORMAL_FRAMES -D HR_FORMAL_SLOTS -D HR_FORMAL_FREE_READOUT hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
ring_run: read_slang -D HR_FORMAL_RING -D HR_FORMAL_FRAMES -D HR_FORMAL_SLOTS -D HR_FORMAL_FREE_READOUT hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
lane_run: read_slang -D HR_FORMAL_LANE -D HR_FORMAL_FRAMES -D HR_FORMAL_SLOTS -D HR_FORMAL_RING hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
lane_cover_run: read_slang -D HR_FORMAL_LANE hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
deadline_run: read_slang -D HR_FORMAL_SHORT -D HR_FORMAL_DEADLINE -D HR_FORMAL_FRAMES -D HR_FORMAL_SLOTS -D HR_FORMAL_FREE_READOUT hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
deadline_cover_run: read_slang -D HR_FORMAL_SHORT -D HR_FORMAL_DEADLINE -D HR_FORMAL_FREE_READOUT hr_pkg.sv hr_ram_sp.sv hr_round_sat.sv hr_aligner_pkg.sv hr_aligner_port.sv hr_aligner_bank.sv hr_aligner_builder.sv hr_aligner_skew.sv hr_aligner_lane.sv hr_aligner_readout.sv hr_aligner.sv hr_aligner_formal.sv --top hr_aligner_formal
prep -flatten -top hr_aligner_formal
order_run: cutpoint w:u_aligner.u_builder.close_drained w:u_aligner.u_builder.close_in_time w:u_aligner.u_builder.close_settled w:u_aligner.u_builder.close_header_in_time w:u_aligner.port_builder_request w:u_aligner.port_builder_ctx w:u_aligner.port_builder_chirp w:u_aligner.port_builder_end w:u_aligner.port_builder_end_slot w:u_aligner.port_builder_end_good w:u_aligner.lane_readout_ready w:u_aligner.bank_lane_data
received_run: cutpoint w:u_aligner.u_builder.close_drained w:u_aligner.u_builder.close_in_time w:u_aligner.u_builder.close_settled w:u_aligner.u_builder.close_header_in_time w:u_aligner.lane_readout_ready w:u_aligner.bank_lane_data
ring_run: cutpoint w:u_aligner.u_builder.close_drained w:u_aligner.u_builder.close_in_time w:u_aligner.u_builder.close_settled w:u_aligner.u_builder.close_header_in_time w:u_aligner.lane_readout_ready w:u_aligner.bank_lane_data
lane_run: cutpoint w:u_aligner.u_builder.close_drained w:u_aligner.u_builder.close_in_time w:u_aligner.u_builder.close_settled w:u_aligner.u_builder.close_header_in_time
lane_cover_run: cutpoint w:u_aligner.u_builder.close_drained w:u_aligner.u_builder.close_in_time w:u_aligner.u_builder.close_settled w:u_aligner.u_builder.close_header_in_time
deadline_run: cutpoint w:u_aligner.lane_readout_ready w:u_aligner.bank_lane_data
deadline_cover_run: cutpoint w:u_aligner.lane_readout_ready w:u_aligner.bank_lane_data
opt_clean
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
