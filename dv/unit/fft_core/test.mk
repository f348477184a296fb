# FFT core at 1,024, 128 and 16 points maximum, bit-exact against the reference arithmetic
TEST_TOP := tb_fft_core
TEST_CPP := tb_fft_core.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := dv/unit/fft_core/tb_fft_core.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
