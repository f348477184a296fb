# Register block against a register-map reference, with table owners, byte strobes, refusals,
# interrupts, counter saturation and resets in mid-access
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
REGS_RTL := rtl/top/hr_regs_counters.sv rtl/top/hr_regs.sv
REGS_SVA := rtl/sva/hr_regs_chk.sv
TEST_TOP := hr_regs_tb
TEST_CPP := tb_regs.cpp ref_regs.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(REGS_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(REGS_SVA)) dv/unit/regs/hr_regs_tb.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/unit/regs
TEST_VARIANTS := default reduced
TEST_FLAGS_reduced := -GRANGE_LEN_MAX=256 -GDOPPLER_LEN_MAX=64 -GTX_MAX=4 -CFLAGS -DHR_REDUCED_BUILD
