# Sum of squares in carry-save form against C++ integer arithmetic, with corner and random values
# The first two sizes are the ones the angle engine instantiates, the last is small enough to run
# every pair of values.
TEST_TOP := tb_square
TEST_CPP := tb_square.cpp
TEST_SOURCES := dv/unit/square/tb_square.sv
TEST_VARIANTS := w16_t16 w16_t2 w5_t2
TEST_FLAGS_w16_t16 := -GWIDTH=16 -GTERMS=16 -GSUM_WIDTH=35 -CFLAGS '-DWIDTH=16 -DTERMS=16 -DSUM_WIDTH=35'
TEST_FLAGS_w16_t2 := -GWIDTH=16 -GTERMS=2 -GSUM_WIDTH=32 -CFLAGS '-DWIDTH=16 -DTERMS=2 -DSUM_WIDTH=32'
TEST_FLAGS_w5_t2 := -GWIDTH=5 -GTERMS=2 -GSUM_WIDTH=10 -CFLAGS '-DWIDTH=5 -DTERMS=2 -DSUM_WIDTH=10'
