CFLAGS := -O2 -Wall -Wextra -Wno-unused-function
BUILD ?= ../../../build/model-selftest

.PHONY: all run clean

all: run

$(BUILD)/selftest_c: mrc_model_selftest.c ../mrc_model.c ../mrc_model.h
	mkdir -p $(BUILD)
	gcc -std=c11 $(CFLAGS) -o $@ mrc_model_selftest.c -lm

$(BUILD)/selftest_cxx: mrc_model_selftest.c ../mrc_model.c ../mrc_model.h
	mkdir -p $(BUILD)
	g++ -x c++ -std=c++14 $(CFLAGS) -o $@ mrc_model_selftest.c -lm

run: $(BUILD)/selftest_c $(BUILD)/selftest_cxx
	$(BUILD)/selftest_c
	$(BUILD)/selftest_cxx

clean:
	rm -rf $(BUILD)
