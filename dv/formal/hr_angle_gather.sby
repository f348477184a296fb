[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
prove: read_slang hr_pkg.sv hr_angle_pkg.sv hr_ram_1r1w.sv hr_fifo_flops.sv hr_fifo_ram.sv hr_fifo.sv hr_angle_gather.sv hr_angle_gather_formal.sv --top hr_angle_gather_formal
cover: read_slang -D HR_FORMAL_COVER hr_pkg.sv hr_angle_pkg.sv hr_ram_1r1w.sv hr_fifo_flops.sv hr_fifo_ram.sv hr_fifo.sv hr_angle_gather.sv hr_angle_gather_formal.sv --top hr_angle_gather_formal
prep -flatten -top hr_angle_gather_formal
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/hr_pkg.sv
../../rtl/post/hr_angle_pkg.sv
../../rtl/common/hr_ram_1r1w.sv
../../rtl/common/hr_fifo_flops.sv
../../rtl/common/hr_fifo_ram.sv
../../rtl/common/hr_fifo.sv
../../rtl/post/hr_angle_gather.sv
hr_angle_gather_formal.sv
