# line coverage with branch arms and the cover properties, never toggle coverage
COVERAGE_VFLAGS = --coverage-line --coverage-user

# The slow files of a top-level coverage model are compiled without optimization. The largest is
# one function that registers every coverage point and runs once, and gcc takes longest on it.
# The fast files are compiled at -O1. At -O2 gcc takes about twenty times as long on the largest
# evaluation functions, and the tests run no faster.
ifneq ($(COVERAGE),)
TOP_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
endif
COVERAGE_BINDS := $(wildcard dv/coverage/gw_*_cover.sv)
COVERAGE_OUT := build/coverage

# the coverage file of every run of make test, named after its log
coverage_run = $(word 1,$(subst :, ,$(1)))-$(word 2,$(subst :, ,$(1))).dat
COVERAGE_DATS = \
  $(foreach run,$(TOP_SMOKE) $(TOP_RANDOM) $(TOP_ISS) $(TOP_DIRECTED) $(TOP_MEASURE),$(TOP_LOGS)/$(call coverage_run,$(run))) \
  $(foreach run,$(TOP_SMALL),$(SMALL_LOGS)/$(call coverage_run,$(run))) \
  $(foreach run,$(TOP_CAPS),$(CAPS_LOGS)/$(call coverage_run,$(run))) \
  $(foreach seed,$(RENAME_SEEDS),$(RENAME_OUT)/full/seed$(seed).dat) \
  $(foreach seed,$(RENAME_SMALL_SEEDS),$(RENAME_OUT)/small/seed$(seed).dat) \
  $(foreach seed,$(FREELIST_SEEDS),$(RENAME_OUT)/full/freelist-seed$(seed).dat) \
  $(foreach seed,$(FREELIST_SMALL_SEEDS),$(RENAME_OUT)/small/freelist-seed$(seed).dat) \
  $(foreach seed,$(SCHED_SEEDS),$(SCHED_OUT)/full/seed$(seed).dat) \
  $(foreach seed,$(SCHED_SMALL_SEEDS),$(SCHED_OUT)/small/seed$(seed).dat) \
  $(foreach seed,$(ROB_SEEDS),$(ROB_OUT)/full/seed$(seed).dat) \
  $(foreach seed,$(ROB_SMALL_SEEDS),$(ROB_OUT)/small/seed$(seed).dat) \
  $(foreach seed,$(CAPS_SEEDS),$(CAPS_OUT)/capctl_full_$(seed).dat $(CAPS_OUT)/csr_full_$(seed).dat) \
  $(CAPS_OUT)/capctl_small_7.dat
# the isolation runs of test-top-caps are named by measure_caps.py
COVERAGE_PAIRED = $(CAPS_LOGS)/isolation-*.log

.PHONY: coverage coverage-clean coverage-report

# CI runs make test on the coverage builds and sets COVERAGE_REUSE for this part, so that
# the runs are read and not repeated
coverage:
ifeq ($(COVERAGE_REUSE),)
	@$(MAKE) --no-print-directory COVERAGE=1 coverage-clean
	$(MAKE) --no-print-directory COVERAGE=1 test
endif
	@$(MAKE) --no-print-directory COVERAGE=1 coverage-report

coverage-clean:
	rm -f $(COVERAGE_DATS) $(COVERAGE_PAIRED:.log=.dat)

coverage-report:
	@rm -rf $(COVERAGE_OUT)
	python3 dv/coverage/report.py --out $(COVERAGE_OUT) --rtl rtl --cover-dir dv/coverage \
	  --exclusions dv/coverage/exclusions.txt --known dv/coverage/known_missed.txt \
	  --paired '$(COVERAGE_PAIRED)' $(COVERAGE_DATS)
