# =============================================================================
# gen.mk : random regression and reference-simulator comparison
# =============================================================================

GEN_SEEDS       ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20
GEN_TRAP_SEEDS  ?= 21 22 23 24 25 26 27 28 29 30
GEN_SPIKE_SEEDS ?= 101 102 103 104 105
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

test-random:
	$(GEN_NEED_RUN)
	@mkdir -p $(GEN_BUILD)
	@passed=0; failed=0; known=0; \
	for seed in $(GEN_SEEDS); do \
	  log=$(GEN_BUILD)/random-$$seed.log; ok=0; \
	  if $(call TB_RUN,+GEN_SEED=$$seed) > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then ok=1; fi; \
	  $(call verdict,random-$$seed) \
	done; \
	for seed in $(GEN_TRAP_SEEDS); do \
	  log=$(GEN_BUILD)/random-trap-$$seed.log; ok=0; \
	  if $(call TB_RUN,+GEN_SEED=$$seed +GEN_ILLEGAL=10) > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then ok=1; fi; \
	  $(call verdict,random-trap-$$seed) \
	done; \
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
