ISS_OUT := build/iss
ISS_CASES_DIR := dv/tests/cases
ISS_PYTHON ?= /usr/bin/python3
ISS_CC := riscv64-unknown-elf-gcc
ISS_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -static -nostdlib -nostartfiles \
  -T $(ISS_CASES_DIR)/link.ld -Wl,--no-warn-rwx-segments
ISS_CXX ?= g++
ISS_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror

ISS_PROGRAMS := int_mix fp_mix branchy load_heavy trap alu_mix fp_check
ISS_ELFS := $(ISS_PROGRAMS:%=$(ISS_OUT)/%.elf)
ISS_LOGS := $(ISS_PROGRAMS:%=$(ISS_OUT)/%.log)

.PHONY: iss-tools iss-progs iss-logs iss-check

iss-tools:
	@bash dv/iss/install.sh

iss-progs: $(ISS_ELFS)

iss-logs: $(ISS_LOGS)

$(ISS_OUT)/%.elf: $(ISS_CASES_DIR)/%.S $(ISS_CASES_DIR)/crt0.S $(ISS_CASES_DIR)/link.ld
	@mkdir -p $(@D)
	$(ISS_CC) $(ISS_CFLAGS) -o $@ $(ISS_CASES_DIR)/crt0.S $<

$(ISS_OUT)/%.log: $(ISS_OUT)/%.elf dv/iss/gw_iss_log.py
	$(ISS_PYTHON) dv/iss/gw_iss_log.py $< $@

$(ISS_OUT)/rv_decode_test: dv/harness/rv_decode_test.cc dv/harness/rv_decode.cc \
  dv/harness/rv_decode.h dv/harness/commit_log.cc dv/harness/commit_log.h
	@mkdir -p $(@D)
	$(ISS_CXX) $(ISS_CXXFLAGS) -o $@ $(filter %.cc,$^)

iss-check: $(ISS_LOGS) $(ISS_OUT)/rv_decode_test
	$(ISS_PYTHON) dv/iss/check_fp.py $(ISS_OUT)/fp_check.log $(ISS_OUT)/fp_mix.log
	$(ISS_OUT)/rv_decode_test $(ISS_LOGS)
