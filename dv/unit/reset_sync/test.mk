# Reset synchronizer assertion and release timing
TEST_TOP := hr_reset_sync
TEST_CPP := tb_reset_sync.cpp
