# List-overflow counter of the event collection against the running counts, with the register
# block's counters
TEST_TOP := hr_top_events_tb
TEST_CPP := tb_top_events.cpp
TEST_SOURCES := dv/unit/top_events/hr_top_events_tb.sv
