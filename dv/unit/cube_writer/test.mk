# Raw capture of the cube writer: layout and zero rows against an image built from the samples sent,
# truncation when the memory holds the raw FIFO full, the raw tag and an abort
TEST_TOP := tb_cube_writer
TEST_CPP := tb_cube_writer.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := dv/unit/cube_writer/tb_cube_writer.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/unit/ingest_chain
