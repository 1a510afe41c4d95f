# =============================================================================
# gen.mk : random regression and reference-simulator comparison
# =============================================================================

GEN_SEEDS       ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20
GEN_SPIKE_SEEDS ?= 101 102 103 104 105
GEN_BUILD       := $(BUILD)/gen
SPIKE_BUILD     := $(BUILD)/spike
SPIKE_CHECK     := python3 dv/spike/chv_spike.py

# Directed programs and their image files, normally set by dv.mk
DV_PROGRAMS     ?=
DV_PROG_HEX     ?= $(BUILD)/tests/$(1).hex

# The testbench run itself, $(1) being extra plusargs, comes from the
# simulator include
GEN_NEED_RUN = $(if $(value TB_RUN),,$(error the simulator include defines no TB_RUN))

.PHONY: test-random test-spike

# =============================================================================
# Random programs through the testbench
# =============================================================================

test-random:
	$(GEN_NEED_RUN)
	@mkdir -p $(GEN_BUILD)
	@pass=0; fail=0; \
	for seed in $(GEN_SEEDS); do \
	  if $(call TB_RUN,+GEN_SEED=$$seed) > $(GEN_BUILD)/random-$$seed.log 2>&1; then \
	    echo "PASS random-$$seed"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL random-$$seed"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# =============================================================================
# Commit-by-commit comparison
# =============================================================================

# Each run leaves NAME.commits and its start image NAME.commits.hex, which the
# script runs on the reference simulator and compares
define SPIKE_ONE
  log=$(SPIKE_BUILD)/$$name; \
  if $(call TB_RUN,$$plusargs +COMMIT_LOG=$$log.commits) > $$log.sim.log 2>&1 \
     && $(SPIKE_CHECK) $$log.commits.hex $$log.commits --work $$log.work > $$log.check.log 2>&1; then \
    echo "PASS spike-$$name"; pass=$$((pass + 1)); \
  else \
    tail -n 3 $$log.check.log 2> /dev/null; echo "FAIL spike-$$name"; fail=$$((fail + 1)); \
  fi;
endef

test-spike:
	$(GEN_NEED_RUN)
	@mkdir -p $(SPIKE_BUILD)
	@pass=0; fail=0; \
	for program in $(DV_PROGRAMS); do \
	  name=$$program; plusargs="+PROG=$(call DV_PROG_HEX,$$program)"; \
	  $(SPIKE_ONE) \
	done; \
	for seed in $(GEN_SPIKE_SEEDS); do \
	  name=random-$$seed; plusargs="+GEN_SEED=$$seed +GEN_SPIKE"; \
	  $(SPIKE_ONE) \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
