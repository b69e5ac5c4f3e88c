# Reference model self-test: make -C dv/model selftest

BUILD ?= ../../build
CC ?= cc
CFLAGS ?= -std=c11 -O2 -Wall -Wextra
SOURCES := kap_rng.c kap_code.c kap_ifgen.c kap_track.c kap_loop_model.c kap_imf_model.c kap_check.c

.PHONY: selftest

selftest: $(BUILD)/model/kap_selftest $(BUILD)/model/kap_acq_selftest $(BUILD)/model/kap_imf_selftest
	$(BUILD)/model/kap_selftest
	$(BUILD)/model/kap_acq_selftest
	$(BUILD)/model/kap_imf_selftest

$(BUILD)/model/kap_selftest: kap_selftest.c kap_selftest.h $(SOURCES) kap_model.h kap_loop_model.h ../../sw/kap_regs.h
	mkdir -p $(dir $@)
	$(CC) $(CFLAGS) -I../../sw -o $@ kap_selftest.c $(SOURCES) -lm

$(BUILD)/model/kap_acq_selftest: kap_acq_selftest.c kap_selftest.h kap_acq_model.c kap_acq_model.h kap_rng.c kap_code.c
	mkdir -p $(dir $@)
	$(CC) $(CFLAGS) -o $@ kap_acq_selftest.c kap_acq_model.c kap_rng.c kap_code.c -lm

$(BUILD)/model/kap_imf_selftest: kap_imf_selftest.c kap_selftest.h kap_imf_model.c kap_imf_model.h
	mkdir -p $(dir $@)
	$(CC) $(CFLAGS) -o $@ kap_imf_selftest.c kap_imf_model.c -lm
