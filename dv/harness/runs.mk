# random runs of make test, as test:seed:cycles
TOP_RANDOM := \
  smoke:3:50000 smoke:4:50000 smoke:5:50000 \
  single:1:50000 single:17:50000 single:6:50000 \
  stress:2:50000 stress:18:50000 stress:7:50000 \
  reset:19:50000 reset:20:50000 \
  caps:21:50000 caps:8:50000 caps:9:50000 \
  parks:22:50000 parks:10:50000 parks:14:50000 \
  smoke@rand:11:40000 stress@rand:12:40000 reset@rand:13:40000 parks@rand:15:40000 caps@rand:16:40000
TOP_KINDS := smoke,single,stress,reset,caps,parks,rand
TOP_RANDOM_LIMITS := --min-cycles 1000000 --min-seeds 20 --kinds $(TOP_KINDS)


# each rate target on three seeds, the worst of them is reported
TOP_MEASURE := measure-1t:1 measure-1t:2 measure-1t:3 measure-1t-free:1 measure-1t-free:2 measure-1t-free:3 \
  measure-4t:1 measure-4t:2 measure-4t:3 \
  measure-mispredict:1 measure-mispredict:2 measure-mispredict:3 \
  measure-mispredict-2t:1 measure-mispredict-2t:2 measure-mispredict-2t:3 measure-isolation:1

# one-thread rate on the two mixes that saturate ports, with the stall diagnostics, outside CI. Their logs
# are kept apart, because test-top-measure-known counts every measure log of build/top/logs.
TOP_RATE_SATURATED := measure-1t-35:1 measure-1t-35:2 measure-1t-35:3 measure-1t-20:1 measure-1t-20:2 measure-1t-20:3

.PHONY: measure-rate-saturated

measure-rate-saturated: $(TOP_BIN)
	$(call top_run,$(TOP_RATE_SATURATED),--worst,$(TOP_BIN),$(TOP_OUT)/rate-logs)

# simulation speed, one run at a time so that each has a core
TOP_SPEED := stress:3:20000 smoke:3:20000 parks:10:20000

# soak outside CI: 100 seeds of a million cycles each over every kind
SOAK_KINDS := smoke single stress reset caps parks smoke@rand stress@rand parks@rand caps@rand
SOAK_RUNS := 100
SOAK_CYCLES := 1000000
SOAK_JOBS ?= 4
TOP_SOAK := $(shell awk -v kinds="$(SOAK_KINDS)" -v runs=$(SOAK_RUNS) -v cycles=$(SOAK_CYCLES) \
  'BEGIN { n = split(kinds, k, " "); for (i = 0; i < runs; i++) printf "%s:%d:%d ", k[i % n + 1], 1001 + i, cycles }')

.PHONY: soak top-speed

top-speed: $(TOP_BIN)
	nice python3 dv/harness/top_runs.py --bin $(TOP_BIN) --logs $(TOP_OUT)/speed --jobs 1 $(TOP_SPEED)

soak: $(TOP_BIN)
	nice python3 dv/harness/top_runs.py --bin $(TOP_BIN) --logs $(TOP_OUT)/soak --jobs $(SOAK_JOBS) \
	  --min-cycles $$(( $(SOAK_RUNS) * $(SOAK_CYCLES) )) --min-seeds $(SOAK_RUNS) --kinds $(TOP_KINDS) \
	  --summary $(TOP_OUT)/soak/summary.txt $(TOP_SOAK)
