# Skid buffer against a queue model, with registered handshakes and resets under traffic
TEST_TOP := hr_skid
TEST_CPP := tb_skid.cpp
TEST_FLAGS := -GWIDTH=24
