# Frame sequencer and register block against a cycle reference of the frame sequencing rules and
# the reference model's descriptor decode and limits, at the full and the reduced build maxima
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
SEQ_RTL := rtl/top/hr_regs_counters.sv rtl/top/hr_regs.sv rtl/top/hr_frame_seq_check.sv \
	rtl/top/hr_frame_seq.sv
SEQ_SVA := rtl/sva/hr_regs_chk.sv rtl/sva/hr_frame_seq_chk.sv
TEST_TOP := hr_frame_seq_tb
TEST_CPP := tb_frame_seq.cpp ref_frame_seq.cpp ../../model/hr_model.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(SEQ_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(SEQ_SVA)) dv/unit/frame_seq/hr_frame_seq_tb.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/unit/frame_seq
TEST_VARIANTS := default reduced
TEST_FLAGS_reduced := -GRANGE_LEN_MAX=256 -GKEPT_BINS_MAX=128 -GDOPPLER_LEN_MAX=64 -GTX_MAX=4 \
	-GAZIMUTH_LEN_MAX=64 -GMAP_CELLS_MAX=8192 -GLIST_RECORDS_MAX=1024 -CFLAGS -DHR_REDUCED_BUILD
