# Complex multiplier and multiplier tree against C++ integer arithmetic, with corner and random
# operands and a toggling enable
# The first three width pairs are the ones the block instantiates, the last gives the Booth
# encoder an odd operand width.
TEST_TOP := tb_cmul
TEST_CPP := tb_cmul.cpp
TEST_SOURCES := dv/unit/cmul/tb_cmul.sv
TEST_VARIANTS := a24_b18 a16_b18 a17_b16 a13_b20
TEST_FLAGS_a24_b18 := -GA_WIDTH=24 -GB_WIDTH=18 -CFLAGS '-DA_WIDTH=24 -DB_WIDTH=18'
TEST_FLAGS_a16_b18 := -GA_WIDTH=16 -GB_WIDTH=18 -CFLAGS '-DA_WIDTH=16 -DB_WIDTH=18'
TEST_FLAGS_a17_b16 := -GA_WIDTH=17 -GB_WIDTH=16 -CFLAGS '-DA_WIDTH=17 -DB_WIDTH=16'
TEST_FLAGS_a13_b20 := -GA_WIDTH=13 -GB_WIDTH=20 -CFLAGS '-DA_WIDTH=13 -DB_WIDTH=20'
