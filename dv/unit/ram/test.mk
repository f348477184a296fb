# RAM wrappers in many shapes, behavioural and tiled onto macro stand-ins
TEST_TOP := tb_ram
TEST_CPP := tb_ram.cpp
TEST_SOURCES := dv/unit/ram/tb_ram_pkg.sv dv/unit/ram/tb_ram.sv
TEST_VARIANTS := behavioural macros
TEST_FLAGS_behavioural := -CFLAGS -DMACROS=0
TEST_FLAGS_macros := +define+HR_ASAP7_MACROS -CFLAGS -DMACROS=1 dv/unit/ram/asap7_macro_models.sv
