[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D HR_FORMAL hr_pkg.sv hr_frame_seq_check.sv hr_frame_seq.sv hr_frame_seq_chk.sv hr_frame_seq_formal.sv --top hr_frame_seq_formal
prep -flatten -top hr_frame_seq_formal
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/hr_pkg.sv
../../rtl/top/hr_frame_seq_check.sv
../../rtl/top/hr_frame_seq.sv
../../rtl/sva/hr_frame_seq_chk.sv
hr_frame_seq_formal.sv
