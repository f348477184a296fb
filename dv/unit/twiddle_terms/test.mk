# Twiddle term ROM at every address against the reference twiddles, on the RTL or a netlist
TEST_TOP := hr_twiddle_terms_rom
TEST_CPP := tb_twiddle_terms.cpp ../../model/hr_model_arith.cpp
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
