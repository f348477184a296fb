# Doppler engine against the reference model, with a memory model and a fragment map
# Design files not yet in the shared file lists are added here, so the test builds either way.
DOPPLER_LISTED := $(shell cat rtl/hr.f rtl/sva/hr_sva.f 2>/dev/null)
DOPPLER_DESIGN := rtl/common/hr_prefix_adder.sv rtl/common/hr_csa_tree.sv rtl/common/hr_mul_csa.sv rtl/common/hr_cmul3.sv \
	rtl/common/hr_twiddle_rom.sv rtl/common/hr_fft_delay.sv \
	rtl/common/hr_fft_stage.sv rtl/common/hr_fft_twiddle.sv rtl/common/hr_fft_sdf.sv \
	rtl/post/hr_doppler_pkg.sv rtl/post/hr_doppler_reader.sv rtl/post/hr_doppler_window.sv \
	rtl/post/hr_doppler_feeder.sv rtl/post/hr_doppler_transform.sv \
	rtl/post/hr_doppler_accumulate.sv rtl/post/hr_doppler_corner_out.sv \
	rtl/post/hr_doppler_writer.sv rtl/post/hr_doppler.sv rtl/sva/hr_doppler_chk.sv

TEST_TOP := tb_doppler
TEST_CPP := tb_doppler.cpp ../../model/hr_model.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(DOPPLER_LISTED),$(DOPPLER_DESIGN)) \
	dv/unit/doppler/tb_doppler.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
TEST_VARIANTS := full reduced
TEST_FLAGS_full := -GDOPPLER_LEN_MAX=256 -GTX_MAX=12 -GCORNER_HALF_BYTES=262144 \
	-CFLAGS '-DDOPPLER_LEN_MAX=256 -DTX_MAX=12'
TEST_FLAGS_reduced := -GDOPPLER_LEN_MAX=64 -GTX_MAX=4 -GCORNER_HALF_BYTES=32768 \
	-CFLAGS '-DDOPPLER_LEN_MAX=64 -DTX_MAX=4'
