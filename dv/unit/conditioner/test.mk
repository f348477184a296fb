# Conditioner with two contexts, random tables in both banks and table read-back, bit-exact
# against the reference model
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
CONDITIONER_RTL := rtl/common/hr_prefix_adder.sv rtl/common/hr_csa_tree.sv rtl/common/hr_mul_csa.sv rtl/common/hr_cmul3.sv \
	rtl/ingest/hr_conditioner_lane.sv rtl/ingest/hr_conditioner.sv
CONDITIONER_SVA := rtl/sva/hr_conditioner_chk.sv
TEST_TOP := tb_conditioner
TEST_CPP := tb_conditioner.cpp ../../model/hr_model.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(CONDITIONER_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(CONDITIONER_SVA)) dv/unit/conditioner/tb_conditioner.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/unit/ingest_chain
