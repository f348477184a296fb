[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -f rtl/hr.f hr_table_access_formal.sv --top hr_table_access_formal
cover: read_slang -D HR_FORMAL_COVER -f rtl/hr.f hr_table_access_formal.sv --top hr_table_access_formal
prep -flatten -top hr_table_access_formal
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
hr_table_access_formal.sv
