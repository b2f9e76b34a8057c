CXX ?= g++
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
BUILD := ../../../build/model

.PHONY: selftest

selftest: $(BUILD)/svr_loop_selftest $(BUILD)/svr_notch_selftest
	$(BUILD)/svr_loop_selftest
	$(BUILD)/svr_notch_selftest

$(BUILD)/svr_loop_selftest: svr_loop_selftest.cpp svr_loop_model.cpp svr_loop_model.h
	@mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -o $@ svr_loop_selftest.cpp svr_loop_model.cpp

$(BUILD)/svr_notch_selftest: svr_notch_selftest.cpp svr_model.cpp svr_model.h svr_loop_model.cpp svr_loop_model.h
	@mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -o $@ svr_notch_selftest.cpp svr_model.cpp svr_loop_model.cpp
