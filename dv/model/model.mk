# Reference model and its self-test, included from the top Makefile or run
# alone with make -f dv/model/model.mk model-selftest

MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD := $(abspath $(MODEL_DIR)/../../build/model)
MODEL_SRCS := $(MODEL_DIR)/al_model.cpp $(MODEL_DIR)/al_crypto.cpp
MODEL_HDRS := $(MODEL_DIR)/al_model.h $(MODEL_DIR)/al_crypto.h
MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -I$(MODEL_DIR)
MODEL_LIBS := -lcrypto

.PHONY: model-selftest

model-selftest: $(MODEL_BUILD)/selftest
	$(MODEL_BUILD)/selftest

$(MODEL_BUILD)/selftest: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/selftest.cpp
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/selftest.cpp $(MODEL_LIBS)
