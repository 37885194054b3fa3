CAPS_OUT := build/caps$(if $(COVERAGE),-cov)
CAPS_LOGS := $(CAPS_OUT)/logs
CAPS_KNOWN := dv/caps/known_failing.txt

# directed cap runs at the top level, each test:seed
TOP_CAPS := caps-trace:1 caps-hold:1 caps-uncapped:1 caps-floor:1 caps-park:1 caps-thread-bounds:1 caps-thread-low:1 \
  caps-far-retry:1 caps-run-joint:1 caps-repeat-skip:1
CAPS_ISOLATION_CI := --kinds alu l2 fp two --seeds 1

.PHONY: test-top-caps measure-caps measure-caps-fixed measure-caps-long measure-caps-spread measure-isolation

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
JOBS ?= 5
CAPS_NICE ?= 10

# fixed levels: epoch 0 at LEVEL_INIT, then commits per 128-cycle block over the rest of the run
FIXED_EPOCH ?= 1024
FIXED_EPOCHS ?= 12
CAPS_BLOCK ?= 128

# adaptive runs and isolation share EPOCH, THRESHOLD, SETTLE, GUARD and TRIAL, chosen from the spread of the fixed
# runs. An empty CAPS_TRIAL leaves TRIAL at its reset value.
# 200 epochs of 4096 cycles: with PAIRS 2 a trial takes four epochs, so the far trials reach a bound by
# epoch 8 and four joint steps after them end by epoch 24, 12% of the run.
CAPS_EPOCH ?= 4096
CAPS_EPOCHS ?= 200
CAPS_THRESHOLD ?= 300
CAPS_SETTLE ?= 1024
CAPS_GUARD ?= 0x01800003
CAPS_TRIAL ?=
CAPS_SWEEP_FLAGS ?=
ISOLATION_FLAGS ?=

CAPS_LEVELS := --low 8 --high 128 --step 8 --init 40 --seeds 1 2 3
CAPS_FIXED := --fixed-epoch $(FIXED_EPOCH) --fixed-epochs $(FIXED_EPOCHS) --block-cycles $(CAPS_BLOCK)
CAPS_ADAPTIVE := --threshold $(CAPS_THRESHOLD) --settle $(CAPS_SETTLE) --guard $(CAPS_GUARD) \
  $(if $(CAPS_TRIAL),--trial $(CAPS_TRIAL))
CAPS_WINDOW := --epoch $(CAPS_EPOCH) --epochs $(CAPS_EPOCHS)

measure-caps-fixed: $(TOP_BIN)
	python3 dv/caps/measure_caps.py sweep --binary $(TOP_BIN) --logs $(CAPS_LOGS) --jobs $(JOBS) --nice $(CAPS_NICE) \
	  --adaptive $(CAPS_LEVELS) $(CAPS_FIXED) --report $(CAPS_OUT)/measure-caps-fixed.txt $(CAPS_SWEEP_FLAGS)
	python3 dv/caps/measure_caps.py spread --logs $(CAPS_LOGS) $(CAPS_LEVELS) --report $(CAPS_OUT)/spread.txt

measure-caps-spread:
	python3 dv/caps/measure_caps.py spread --logs $(CAPS_LOGS) $(CAPS_LEVELS) --report $(CAPS_OUT)/spread.txt

# long fixed runs at the short best level of every mix and seed and one STEP either side, over the window of the
# adaptive runs, so that the best fixed rate is not the best of 16 short noisy runs
measure-caps-long: $(TOP_BIN)
	python3 dv/caps/measure_caps.py sweep --binary $(TOP_BIN) --logs $(CAPS_LOGS) --jobs $(JOBS) --nice $(CAPS_NICE) \
	  --adaptive --long $(CAPS_WINDOW) --settle $(CAPS_SETTLE) $(CAPS_LEVELS) $(CAPS_FIXED) --reuse-fixed \
	  --report $(CAPS_OUT)/measure-caps-long.txt $(CAPS_SWEEP_FLAGS)
	python3 dv/caps/measure_caps.py spread --long --logs $(CAPS_LOGS) $(CAPS_WINDOW) --settle $(CAPS_SETTLE) $(CAPS_LEVELS) \
	  --block-cycles $(CAPS_BLOCK) --report $(CAPS_OUT)/spread-long.txt

# fixed runs, short and long, are kept when their window matches, and run otherwise. Both adaptive modes are judged
# against the best long run.
measure-caps: $(TOP_BIN)
	python3 dv/caps/measure_caps.py sweep --binary $(TOP_BIN) --logs $(CAPS_LOGS) --jobs $(JOBS) --nice $(CAPS_NICE) \
	  $(CAPS_WINDOW) $(CAPS_ADAPTIVE) $(CAPS_LEVELS) $(CAPS_FIXED) --reuse-fixed \
	  --report $(CAPS_OUT)/measure-caps.txt $(CAPS_SWEEP_FLAGS)
	python3 dv/caps/measure_caps.py spread --long --logs $(CAPS_LOGS) $(CAPS_WINDOW) --settle $(CAPS_SETTLE) $(CAPS_LEVELS) \
	  --block-cycles $(CAPS_BLOCK) --report $(CAPS_OUT)/spread-long.txt

# both modes run even when the first misses
measure-isolation: $(TOP_BIN)
	@status=0; for mode in thread global; do \
	  python3 dv/caps/measure_caps.py isolation --binary $(TOP_BIN) --logs $(CAPS_LOGS) --jobs $(JOBS) \
	    --nice $(CAPS_NICE) --cap-mode $$mode --isolation-epoch $(CAPS_EPOCH) $(CAPS_ADAPTIVE) $(ISOLATION_FLAGS) \
	    || status=1; \
	done; exit $$status
