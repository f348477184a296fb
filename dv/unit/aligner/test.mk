# Chirp aligner event building, ring and readout against the event-building reference
TEST_TOP := hr_aligner_tb
TEST_CPP := tb_aligner.cpp ref_aligner.cpp
TEST_SOURCES := dv/unit/aligner/hr_aligner_tb.sv $(CURDIR)/dv/model/hr_model_arith.cpp
TEST_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -std=c++17
