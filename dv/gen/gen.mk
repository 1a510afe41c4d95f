# =============================================================================
# gen.mk : random regression and reference-simulator comparison
# =============================================================================

GEN_SEEDS       ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20 36 53 130
GEN_TRAP_SEEDS  ?= 21 22 23 24 25 26 27 28 29 30
GEN_SPIKE_SEEDS ?= 101 102 103 104 105
GEN_STOP_SEEDS  ?= 1 2 3 4 5 6 7 8 12 36 53 130
GEN_LATENCY_SEEDS ?= 41 42 43 44 45 46
GEN_BUILD       := $(BUILD)/gen
SPIKE_BUILD     := $(BUILD)/spike
SPIKE_CHECK     := python3 dv/spike/chv_spike.py

# Directed programs and their image files, normally set by dv.mk
DV_PROGRAMS     ?=
DV_PROG_HEX     ?= $(BUILD)/tests/$(1).hex

# The testbench run itself, $(1) being extra plusargs, comes from the
# simulator include, and the verdict and summary lines from dv.mk
GEN_NEED_RUN = $(if $(value TB_RUN),,$(error the simulator include defines no TB_RUN))

.PHONY: test-random test-spike

# =============================================================================
# Random programs through the testbench
# =============================================================================

# Stops after 4 % of the accepted instructions, with the default memory and
# with one-cycle memory for the latency bound, where the progress check of the
# work bound runs as well
GEN_STOP_ARGS   := +STOP_PCT=4
GEN_ONE_CYCLE   := +KILL_PCT=0 +BUBBLE_PCT=0 +GNT_MAX=0 +GNT_ZERO_PCT=100 +LAT_MIN=1 +LAT_MAX=1 \
                   +define+CHV_SEQ_PROGRESS

# Stops and faults get programs of 1000 vector instructions, so the legal
# reference runs ask for the same length
GEN_LONG        := +GEN_VECTORS=1000

# A run with stops must end with the memory of the same program run without
# them, which the stop seeds take from a legal run of the same seed and length
test-random:
	$(GEN_NEED_RUN)
	@mkdir -p $(GEN_BUILD)
	@passed=0; failed=0; known=0; \
	for seed in $(GEN_SEEDS); do \
	  log=$(GEN_BUILD)/random-$$seed.log; ok=0; \
	  if $(call TB_RUN,+GEN_SEED=$$seed +IMAGE_OUT=$(GEN_BUILD)/random-$$seed.image) > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log; then ok=1; fi; \
	  $(call verdict,random-$$seed) \
	done; \
	for seed in $(GEN_TRAP_SEEDS); do \
	  log=$(GEN_BUILD)/random-trap-$$seed.log; ok=0; \
	  if $(call TB_RUN,+GEN_SEED=$$seed +GEN_ILLEGAL=10) > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then ok=1; fi; \
	  $(call verdict,random-trap-$$seed) \
	done; \
	for seed in $(GEN_STOP_SEEDS); do \
	  log=$(GEN_BUILD)/random-stop-$$seed.log; image=$(GEN_BUILD)/random-stop-$$seed.image; ok=0; \
	  reference=$(GEN_BUILD)/random-long-$$seed.image; \
	  if $(call TB_RUN,+GEN_SEED=$$seed $(GEN_LONG) +IMAGE_OUT=$$reference) > $(GEN_BUILD)/random-long-$$seed.log 2>&1 && \
	     $(call TB_RUN,+GEN_SEED=$$seed $(GEN_STOP_ARGS) +IMAGE_OUT=$$image) > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log && cmp -s $$image $$reference; then ok=1; fi; \
	  $(call verdict,random-stop-$$seed) \
	done; \
	worst=0; \
	for seed in $(GEN_LATENCY_SEEDS); do \
	  log=$(GEN_BUILD)/random-latency-$$seed.log; ok=0; \
	  if $(call TB_RUN,+GEN_SEED=$$seed $(GEN_STOP_ARGS) $(GEN_ONE_CYCLE)) > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log; then ok=1; fi; \
	  latency=$$(sed -n 's/^FIGURE stop: .* worst latency \([0-9]*\) .*/\1/p' $$log); \
	  if [ -n "$$latency" ] && [ $$latency -gt $$worst ]; then worst=$$latency; fi; \
	  $(call verdict,random-latency-$$seed) \
	done; \
	echo "FIGURE stop: worst latency $$worst cycles over seeds $(GEN_LATENCY_SEEDS) with one-cycle grants"; \
	switches=$$(cat $(GEN_BUILD)/random-*.log | sed -n 's/^FIGURE width: \([0-9]*\) switches.*/\1/p' | \
	  awk '{ n += $$1 } END { print n + 0 }'); \
	wworst=$$(cat $(GEN_BUILD)/random-*.log | sed -n 's/^FIGURE width: .* worst \([0-9]*\) cycles.*/\1/p' | \
	  sort -n | tail -n 1); \
	echo "FIGURE width: $$switches switches under random traffic, worst $${wworst:-none} cycles to take effect"; \
	$(summary)

# =============================================================================
# Commit-by-commit comparison
# =============================================================================

# Each run leaves NAME.commits and its start image NAME.commits.hex, which the
# script runs on the reference simulator and compares
define SPIKE_ONE
  log=$(SPIKE_BUILD)/$$name; ok=0; rm -f $$log.check.log; \
  if $(call TB_RUN,$$plusargs +COMMIT_LOG=$$log.commits) > $$log.sim.log 2>&1 \
     && grep -q '^TEST PASSED' $$log.sim.log \
     && $(SPIKE_CHECK) $$log.commits.hex $$log.commits --work $$log.work > $$log.check.log 2>&1; then \
    ok=1; \
  else \
    tail -n 3 $$log.check.log 2> /dev/null; \
  fi; \
  $(call verdict,spike-$$name)
endef

test-spike:
	$(GEN_NEED_RUN)
	@mkdir -p $(SPIKE_BUILD)
	@passed=0; failed=0; known=0; \
	for program in $(DV_PROGRAMS); do \
	  name=$$program; plusargs="+PROG=$(call DV_PROG_HEX,$$program)"; \
	  $(SPIKE_ONE) \
	done; \
	for seed in $(GEN_SPIKE_SEEDS); do \
	  name=random-$$seed; plusargs="+GEN_SEED=$$seed +GEN_SPIKE"; \
	  $(SPIKE_ONE) \
	done; \
	$(summary)
