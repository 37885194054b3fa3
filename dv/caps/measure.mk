CAPS_OUT := build/caps$(if $(COVERAGE),-cov)
CAPS_LOGS := $(CAPS_OUT)/logs
CAPS_KNOWN := dv/caps/known_failing.txt

# directed cap runs at the top level, each test:seed
TOP_CAPS := caps-trace:1 caps-hold:1 caps-uncapped:1 caps-thread-bounds:1
CAPS_ISOLATION_CI := --kinds alu l2 fp two --seeds 1

.PHONY: test-top-caps measure-caps measure-isolation

# a run listed in $(CAPS_KNOWN) may fail without failing the target
test-top-caps: $(TOP_BIN)
	@mkdir -p $(CAPS_LOGS); pass=0; fail=0; known=0; \
	for run in $(TOP_CAPS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(CAPS_LOGS)/$$test-$$seed.log; start=$$(date +%s); \
	  if $(TOP_BIN) --test=$$test --seed=$$seed $(TOP_KNOWN_CHECKS) +verilator+coverage+file+$${log%.log}.dat \
	    >$$log 2>&1; then \
	    pass=$$((pass+1)); result=PASS; \
	  elif grep -qx "$$run" $(CAPS_KNOWN); then \
	    known=$$((known+1)); result="FAIL (known issue)"; \
	  else \
	    fail=$$((fail+1)); result=FAIL; \
	  fi; \
	  echo "$$result $$test seed $$seed $$(( $$(date +%s) - start ))s $$(grep -m1 '^CAPS' $$log | cut -d' ' -f2-)"; \
	  case $$result in PASS) ;; *) grep -m1 -E '^(ERROR|%Error)' $$log || tail -1 $$log;; esac; \
	done; \
	echo "$$pass passed, $$known known failures, $$fail failed"; test $$fail -eq 0
	python3 dv/caps/measure_caps.py isolation --binary $(TOP_BIN) --logs $(CAPS_LOGS) --jobs 2 $(CAPS_ISOLATION_CI)

# outside CI: the level sweep of every mix in STEP 8 on three seeds, and isolation with the controller acting
JOBS ?= 6
CAPS_NICE ?= 10
CAPS_EPOCH ?= 512
ISOLATION_EPOCH ?= 1024
CAPS_SWEEP_FLAGS ?=
ISOLATION_FLAGS ?=

measure-caps: $(TOP_BIN)
	python3 dv/caps/measure_caps.py sweep --binary $(TOP_BIN) --logs $(CAPS_LOGS) --jobs $(JOBS) --nice $(CAPS_NICE) \
	  --epoch $(CAPS_EPOCH) --epochs 101 --low 8 --high 128 --step 8 --init 40 --seeds 1 2 3 \
	  --report $(CAPS_OUT)/measure-caps.txt $(CAPS_SWEEP_FLAGS)

# both modes run even when the first misses
measure-isolation: $(TOP_BIN)
	@status=0; for mode in thread global; do \
	  python3 dv/caps/measure_caps.py isolation --binary $(TOP_BIN) --logs $(CAPS_LOGS) --jobs $(JOBS) \
	    --nice $(CAPS_NICE) --cap-mode $$mode --isolation-epoch $(ISOLATION_EPOCH) $(ISOLATION_FLAGS) || status=1; \
	done; exit $$status
