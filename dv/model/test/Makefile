CFLAGS := -O2 -Wall -Wextra -Wno-unused-function
BUILD ?= ../../../build/model-selftest

MD_SOURCES := mrc_md_model_selftest.c ../mrc_md_model.c
MD_HEADER_CHECK := ../../tests/cases/md_regs_header_check.c

.PHONY: all run clean

all: run

$(BUILD)/selftest_c: mrc_model_selftest.c ../mrc_model.c ../mrc_model.h
	mkdir -p $(BUILD)
	gcc -std=c11 $(CFLAGS) -o $@ mrc_model_selftest.c -lm

$(BUILD)/selftest_cxx: mrc_model_selftest.c ../mrc_model.c ../mrc_model.h
	mkdir -p $(BUILD)
	g++ -x c++ -std=c++14 $(CFLAGS) -o $@ mrc_model_selftest.c -lm

# The header check stays C in both builds, as in the testbench.
$(BUILD)/md_header_check.o: $(MD_HEADER_CHECK) ../../../sw/include/mrc_md_regs.h
	mkdir -p $(BUILD)
	gcc -std=c11 $(CFLAGS) -c -o $@ $(MD_HEADER_CHECK)

$(BUILD)/md_selftest_c: $(MD_SOURCES) ../mrc_md_model.h $(BUILD)/md_header_check.o
	gcc -std=c11 $(CFLAGS) -o $@ $(MD_SOURCES) $(BUILD)/md_header_check.o

$(BUILD)/md_selftest_cxx: $(MD_SOURCES) ../mrc_md_model.h $(BUILD)/md_header_check.o
	g++ -std=c++14 $(CFLAGS) -o $@ -x c++ $(MD_SOURCES) -x none $(BUILD)/md_header_check.o

run: $(BUILD)/selftest_c $(BUILD)/selftest_cxx $(BUILD)/md_selftest_c $(BUILD)/md_selftest_cxx
	$(BUILD)/selftest_c
	$(BUILD)/selftest_cxx
	$(BUILD)/md_selftest_c
	$(BUILD)/md_selftest_cxx

clean:
	rm -rf $(BUILD)
