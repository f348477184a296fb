# Ingress checker against a fragment-level reference, with errors, stalls, discards and resets
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
INGRESS_RTL := rtl/ingest/hr_ingress_header.sv rtl/ingest/hr_ingress.sv
INGRESS_SVA := rtl/sva/hr_ingress_chk.sv
TEST_TOP := hr_ingress_tb
TEST_CPP := tb_ingress.cpp ref_ingress.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(INGRESS_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(INGRESS_SVA)) dv/unit/ingress/hr_ingress_tb.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/unit/ingress
