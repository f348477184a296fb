# Q5.11 log2 against the reference definition
TEST_TOP := hr_log2
TEST_CPP := tb_log2.cpp
