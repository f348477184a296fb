# Report writer against the list layout, with capacity overflow, bursts, memory backpressure and
# the header wait
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
REPORT_RTL := rtl/post/hr_report_source.sv rtl/post/hr_report.sv
REPORT_SVA := rtl/sva/hr_report_chk.sv
TEST_TOP := hr_report_tb
TEST_CPP := tb_report.cpp ../../model/hr_model.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(REPORT_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(REPORT_SVA)) dv/unit/report/hr_report_tb.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
