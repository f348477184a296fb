# Reference model self-test

MODEL_TEST_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD_DIR ?= $(MODEL_TEST_DIR)/../../build/model

CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Werror

MODEL_SELFTEST := $(MODEL_BUILD_DIR)/selftest_model
MODEL_SOURCES := $(MODEL_TEST_DIR)/hr_model_arith.cpp $(MODEL_TEST_DIR)/hr_model.cpp \
                 $(MODEL_TEST_DIR)/selftest_model.cpp
MODEL_HEADERS := $(MODEL_TEST_DIR)/hr_model_arith.h $(MODEL_TEST_DIR)/hr_model.h

.PHONY: selftest-model build-model clean-model

selftest-model: $(MODEL_SELFTEST)
	$(MODEL_SELFTEST)

build-model: $(MODEL_SELFTEST)

$(MODEL_SELFTEST): $(MODEL_SOURCES) $(MODEL_HEADERS)
	mkdir -p $(MODEL_BUILD_DIR)
	$(CXX) $(MODEL_CXXFLAGS) -I$(MODEL_TEST_DIR) -o $@ $(MODEL_SOURCES)

clean-model:
	rm -f $(MODEL_SELFTEST)
