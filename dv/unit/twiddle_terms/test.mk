# Twiddle term ROM at every address against the reference twiddles, on the RTL or a netlist
# The runner is the one of the twiddle ROM test, set to the term ROM's ports and reference.
TEST_TOP := hr_twiddle_terms_rom
TEST_CPP := ../twiddle_rom/tb_twiddle.cpp ../../model/hr_model_arith.cpp
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -DTWIDDLE_TERMS=1
