# Memory port against a memory model with reordering, errors, resets and an abort
# Design files join through the file lists once they are listed there, so each is added here only
# while it is missing from them.
MEM_PORT_RTL := rtl/top/hr_mem_port_pkg.sv rtl/top/hr_mem_port_wrr.sv rtl/top/hr_mem_port_wbuf.sv \
	rtl/top/hr_mem_port_warb.sv rtl/top/hr_mem_port_wdata.sv rtl/top/hr_mem_port_rarb.sv \
	rtl/top/hr_mem_port_resp.sv rtl/top/hr_mem_port_tags.sv rtl/top/hr_mem_port.sv
MEM_PORT_SVA := rtl/sva/hr_mem_port_chk.sv
TEST_TOP := tb_mem_port
TEST_CPP := tb_mem_port.cpp ref_mem_tags.cpp
TEST_SOURCES := $(filter-out $(shell cat rtl/hr.f),$(MEM_PORT_RTL)) \
	$(filter-out $(shell cat rtl/sva/hr_sva.f),$(MEM_PORT_SVA)) \
	dv/unit/mem_port/tb_mem_port.sv
