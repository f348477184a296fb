[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
prove: read_slang hr_pkg.sv hr_mem_port_pkg.sv hr_skid.sv hr_fifo_flops.sv hr_fifo.sv hr_mem_port_resp.sv hr_mem_port_resp_formal.sv --top hr_mem_port_resp_formal
cover: read_slang -D HR_FORMAL_COVER hr_pkg.sv hr_mem_port_pkg.sv hr_skid.sv hr_fifo_flops.sv hr_fifo.sv hr_mem_port_resp.sv hr_mem_port_resp_formal.sv --top hr_mem_port_resp_formal
prep -flatten -top hr_mem_port_resp_formal
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/hr_pkg.sv
../../rtl/top/hr_mem_port_pkg.sv
../../rtl/common/hr_skid.sv
../../rtl/common/hr_fifo_flops.sv
../../rtl/common/hr_fifo.sv
../../rtl/top/hr_mem_port_resp.sv
hr_mem_port_resp_formal.sv
