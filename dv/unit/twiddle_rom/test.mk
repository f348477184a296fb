# Twiddle ROM at every address against the reference twiddles, on the RTL or a netlist
TEST_TOP := hr_twiddle_rom
TEST_CPP := tb_twiddle.cpp ../../model/hr_model_arith.cpp
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -DTWIDDLE_TERMS=0
