# CFAR against the reference model, directed and random maps, at the full and reduced build sizes
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
CFAR_RTL := rtl/post/hr_cfar_pkg.sv rtl/post/hr_cfar_map.sv rtl/post/hr_cfar_reader.sv \
	rtl/post/hr_cfar_doppler_sum.sv rtl/post/hr_cfar_rank.sv rtl/post/hr_cfar_engine.sv \
	rtl/post/hr_cfar_emit.sv rtl/post/hr_cfar.sv
CFAR_SVA := rtl/sva/hr_cfar_chk.sv
TEST_TOP := hr_cfar_tb
TEST_CPP := tb_cfar.cpp ../../model/hr_model.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(CFAR_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(CFAR_SVA)) dv/unit/cfar/hr_cfar_tb.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
TEST_VARIANTS := full reduced
TEST_FLAGS_full := -GDOPPLER_LEN_MAX=256 -GMAP_CELLS_MAX=65536 \
	-CFLAGS '-DDOPPLER_LEN_MAX=256 -DMAP_CELLS_MAX=65536'
TEST_FLAGS_reduced := -GDOPPLER_LEN_MAX=64 -GMAP_CELLS_MAX=8192 \
	-CFLAGS '-DDOPPLER_LEN_MAX=64 -DMAP_CELLS_MAX=8192'
