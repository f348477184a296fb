# Range FFT, both paths at every length, bit-exact against the reference FFT
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
RANGE_FFT_RTL := rtl/common/hr_prefix_adder.sv rtl/common/hr_csa_tree.sv rtl/common/hr_mul_csa.sv rtl/common/hr_cmul3.sv \
	rtl/common/hr_twiddle_rom.sv rtl/common/hr_fft_delay.sv \
	rtl/common/hr_fft_twiddle.sv rtl/common/hr_fft_stage.sv rtl/common/hr_fft_sdf.sv \
	rtl/ingest/hr_range_fft_path.sv rtl/ingest/hr_range_fft.sv
RANGE_FFT_SVA := rtl/sva/hr_range_fft_chk.sv
TEST_TOP := tb_range_fft
TEST_CPP := tb_range_fft.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(RANGE_FFT_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(RANGE_FFT_SVA)) dv/unit/range_fft/tb_range_fft.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/unit/ingest_chain
