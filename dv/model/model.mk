# Reference model and its self-test, included from the top Makefile or run
# alone with make -f dv/model/model.mk model-selftest

REF_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REF_BUILD := $(abspath $(REF_DIR)/../../build/refmodel)
REF_SRCS := $(REF_DIR)/al_model.cpp $(REF_DIR)/al_crypto.cpp
REF_HDRS := $(REF_DIR)/al_model.h $(REF_DIR)/al_crypto.h
REF_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -I$(REF_DIR)
REF_LIBS := -lcrypto

.PHONY: model-selftest

model-selftest: $(REF_BUILD)/selftest
	$(REF_BUILD)/selftest

$(REF_BUILD)/selftest: $(REF_SRCS) $(REF_HDRS) $(REF_DIR)/selftest.cpp
	mkdir -p $(REF_BUILD)
	$(CXX) $(REF_CXXFLAGS) -o $@ $(REF_SRCS) $(REF_DIR)/selftest.cpp $(REF_LIBS)
