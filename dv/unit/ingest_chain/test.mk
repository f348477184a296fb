# Conditioner, range FFT and cube writer together, with the DRAM image of several frames checked
# bit-exact against the reference model
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
INGEST_CHAIN_RTL := rtl/common/hr_prefix_adder.sv rtl/common/hr_csa_tree.sv rtl/common/hr_mul_csa.sv rtl/common/hr_cmul3.sv \
	rtl/common/hr_twiddle_rom.sv rtl/common/hr_fft_delay.sv \
	rtl/common/hr_fft_twiddle.sv rtl/common/hr_fft_stage.sv rtl/common/hr_fft_sdf.sv \
	rtl/ingest/hr_conditioner_lane.sv rtl/ingest/hr_conditioner.sv \
	rtl/ingest/hr_range_fft_path.sv rtl/ingest/hr_range_fft.sv \
	rtl/ingest/hr_cube_writer_path.sv rtl/ingest/hr_cube_writer.sv
INGEST_CHAIN_SVA := rtl/sva/hr_conditioner_chk.sv rtl/sva/hr_range_fft_chk.sv rtl/sva/hr_cube_writer_chk.sv
TEST_TOP := tb_ingest_chain
TEST_CPP := tb_ingest_chain.cpp ../../model/hr_model.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(INGEST_CHAIN_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(INGEST_CHAIN_SVA)) \
	dv/unit/ingest_chain/tb_ingest_chain.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/unit/ingest_chain
