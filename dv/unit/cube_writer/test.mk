# Cube rows against the values sent, and raw capture: layout and zero rows against an image built from the
# samples sent, truncation when the memory holds the raw FIFO full, raw tags per buffer, the frame order
# of raw writes to a shared address and an abort.
# The macros variant runs the RAMs on the ASAP7 macro stand-ins.
TEST_TOP := tb_cube_writer
TEST_CPP := tb_cube_writer.cpp ../../model/hr_model_arith.cpp
TEST_SOURCES := dv/unit/cube_writer/tb_cube_writer.sv
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/unit/ingest_chain
TEST_VARIANTS := default macros
TEST_FLAGS_macros := +define+HR_ASAP7_MACROS dv/unit/ram/asap7_macro_models.sv
