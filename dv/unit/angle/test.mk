# Angle engine against the reference model, with a memory model, planted scenes and table traffic
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
ANGLE_RTL := rtl/post/hr_angle_pkg.sv rtl/post/hr_angle_gather.sv rtl/post/hr_angle_tables.sv \
	rtl/post/hr_angle_correct.sv rtl/post/hr_angle_grid.sv rtl/post/hr_angle_azimuth.sv \
	rtl/post/hr_angle_profile.sv rtl/post/hr_angle_search.sv rtl/post/hr_angle_elevation.sv \
	rtl/post/hr_angle_record.sv rtl/post/hr_angle.sv
ANGLE_SVA := rtl/sva/hr_angle_chk.sv
TEST_TOP := tb_angle
TEST_CPP := tb_angle.cpp ../../model/hr_model.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(ANGLE_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(ANGLE_SVA)) \
	dv/unit/angle/tb_angle.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
TEST_VARIANTS := full reduced
TEST_FLAGS_full := -GAZIMUTH_LEN_MAX=128 -GTX_MAX=12 -CFLAGS '-DAZIMUTH_LEN_MAX=128 -DTX_MAX=12'
TEST_FLAGS_reduced := -GAZIMUTH_LEN_MAX=64 -GTX_MAX=4 -CFLAGS '-DAZIMUTH_LEN_MAX=64 -DTX_MAX=4'
