# CRC-32 over 128-bit beats against a bit-serial reference
TEST_TOP := hr_crc32_128
TEST_CPP := tb_crc32.cpp
