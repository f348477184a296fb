# Full build of hr_top on ASAP7

# HR_ROOT is the repository root, set by the make synth rule, which can also pick a unit as top
export PLATFORM = asap7
export DESIGN_NAME ?= hr_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Take the design list without the checkers
export VERILOG_FILES = $(addprefix $(HR_ROOT)/,$(shell cat $(HR_ROOT)/rtl/hr.f))
export VERILOG_DEFINES = -DHR_ASAP7_MACROS
export SDC_FILE = $(HR_ROOT)/syn/constraint.sdc

# Read SystemVerilog with slang and keep wide adders out of ripple chains
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Time at the slow corner, check hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Name every RAM macro the wrappers can pick
HR_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
	fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram_256x128 fakeram_256x64 \
	fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_128x64 fakeregfile_64x64 \
	fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(HR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 2 2

# Unit layouts
# make pnr places and routes one unit or sub-unit at a time with the settings above, and with the
# parameters of SYN_PARAMS. The lines below apply to the layout steps only, or to one module at
# every parameter set.
export PRE_CTS_TCL = $(HR_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HR_ROOT)/syn/pnr_hold.tcl

# Widen the frame sequencer for its 3,757 pins, which do not fit the perimeter at 40 %
ifeq ($(DESIGN_NAME),hr_frame_seq)
export CORE_UTILIZATION = 15
endif

# Widen the CFAR map for its narrow fakeram_512x8 macros, whose halos fill 82 % of the core at 40 %
# and leave the macro placer no tiling
ifeq ($(DESIGN_NAME),hr_cfar_map)
export CORE_UTILIZATION = 25
endif

# Widen the Doppler window table, whose register file is taller than the core of its few cells at
# 40 %
ifeq ($(DESIGN_NAME),hr_doppler_window)
export CORE_UTILIZATION = 15
endif

# Fix hold at the ingress checker with margin, because the routed clock reaches its register-file
# macros later than global routing estimates
ifeq ($(DESIGN_NAME),hr_ingress)
export HOLD_SLACK_MARGIN = 25
endif

# Keep 20 um between the bank's RAMs so every pin edge faces rows for hold buffers, with hold margin
ifeq ($(DESIGN_NAME),hr_aligner_bank)
export MACRO_PLACE_HALO = 10 2
export HOLD_SLACK_MARGIN = 25
endif
