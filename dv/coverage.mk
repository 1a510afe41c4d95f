# =============================================================================
# coverage.mk : line, branch and cover-point coverage under Verilator
# =============================================================================

BUILD     ?= build
RTL_LIST  ?= rtl/chv.f
DV_BUILD  ?= $(BUILD)/dv

COV_BUILD   := $(BUILD)/coverage
COV_DATA    := $(COV_BUILD)/data
COV_LOGS    := $(COV_BUILD)/logs
COV_MERGED  := $(COV_BUILD)/merged.dat
COV_VERDICT := python3 dv/coverage_verdict.py
COV_INFO    := $(COV_BUILD)/all.info
COV_RTL     := $(COV_BUILD)/rtl.info
COV_LCOV    := lcov --rc branch_coverage=1
COV_GOAL    ?= 90
COV_JOBS    ?= 8

# Line coverage gives a point per procedural block and per decision arm
# (if, else, case item, ?:), which lcov reads as lines and branches, and user
# coverage the covergroup bins
COV_OPTIONS := --coverage-line --coverage-user

# =============================================================================
# Runs
# =============================================================================

# Top-level directed tests on two seeds, and programs that are not yet in
# the test list with their own plusargs
COV_TOP_SEEDS   ?= 1 2
COV_EXTRA_TESTS := decode_forms
COV_TOP_TESTS   := $(filter-out %_random_state,$(TOP_TESTS)) \
                   $(filter-out $(TOP_TESTS),$(COV_EXTRA_TESTS))

COV_ARGS_cov_trap_ctrl := +PMP_DENY0_LO=a040 +PMP_DENY0_HI=a07f

# Random programs, legal, with illegal arithmetic, with stops, with PMP deny
# regions, with repaired faults and with resets
COV_GEN_SEEDS       ?= $(shell seq 1 40)
COV_GEN_TRAP_SEEDS  ?= $(shell seq 41 60)
COV_GEN_STOP_SEEDS  ?= $(shell seq 61 68)
COV_GEN_PMP_SEEDS   ?= $(shell seq 69 84)
COV_GEN_FAULT_SEEDS ?= $(shell seq 85 108)
COV_GEN_RESET_SEEDS ?= $(shell seq 109 116)
COV_GEN_MODE_SEEDS  ?= $(shell seq 200 215)
COV_GEN_ARGS        := $(TOP_ARGS) +HALF=2

# Two PMP deny regions in the data that random accesses mostly touch, so that
# access faults come in every access mode, at the first and at later elements
COV_GEN_PMP_ARGS    := +PMP_DENY0_LO=8040 +PMP_DENY0_HI=80bf +PMP_DENY1_LO=8300 +PMP_DENY1_HI=83ff +GEN_MODES=60

# Repaired memory faults and misaligned bases in every access mode, and
# resets in mid-traffic with stops
COV_GEN_FAULT_ARGS  := +GEN_FAULTS=20 +GEN_TRIMS=10 +GEN_MODES=60

# Half the memory instructions with a fault and nearly all of them strided or
# indexed, for a misaligned indexed store whose leading elements are masked off
COV_GEN_MODE_ARGS   := +GEN_FAULTS=50 +GEN_MODES=90
COV_GEN_RESET_ARGS  := +RESETS=6 +STOP_PCT=4

# Unit testbenches, each on a few seeds of its random stimulus
COV_UNITS      := vrf lsu alu sequencer mul fpu permute bound
COV_UNIT_SEEDS ?= 1 2 3 4
COV_FP16_VECTORS := $(COV_BUILD)/fp16_vectors.txt

COV_UNIT_ARGS_fpu := +VECTORS=$(COV_FP16_VECTORS)

# =============================================================================
# Builds
# =============================================================================

COV_TOP_BIN := $(COV_BUILD)/top/chv_tb_top

$(COV_TOP_BIN): $(DV_BUILD)/files.f $(shell sed 's|^|$(dir $(RTL_LIST))|' $(RTL_LIST))
	@mkdir -p $(COV_BUILD)
	$(call TOP_VL_BUILD_CMD,$(DV_BUILD)/files.f,$(COV_BUILD)/top,$(COV_OPTIONS)) \
	  > $(COV_BUILD)/top.build.log 2>&1 || { tail -n 20 $(COV_BUILD)/top.build.log; exit 1; }

# Unit testbench of unit $(1) against the whole RTL list
define COV_UNIT_BUILD
$(COV_BUILD)/unit_$(1)/tb: dv/unit/chv_$(1)_tb.sv dv/unit/chv_unit_harness.svh $(shell sed 's|^|$(dir $(RTL_LIST))|' $(RTL_LIST))
	@mkdir -p $(COV_BUILD)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 $(COV_OPTIONS) \
	  --top-module chv_$(1)_tb -F $(abspath $(RTL_LIST)) +incdir+$(abspath dv/unit) $(abspath dv/unit/chv_$(1)_tb.sv) \
	  -Mdir $(COV_BUILD)/unit_$(1) -o tb \
	  > $(COV_BUILD)/unit_$(1).build.log 2>&1 || { tail -n 20 $(COV_BUILD)/unit_$(1).build.log; exit 1; }
endef

$(foreach u,$(COV_UNITS),$(eval $(call COV_UNIT_BUILD,$(u))))

$(COV_FP16_VECTORS): dv/unit/fp16/gen_vectors.py
	@mkdir -p $(@D)
	python3 dv/unit/fp16/gen_vectors.py --seed 1 --count 12 --out $@

# =============================================================================
# Run rules
# =============================================================================

# One run: $(1) name, $(2) binary, $(3) plusargs, $(4) pass pattern of the log.
# A run that does not pass still gives its coverage, and its name goes into
# the status file for the report.
define COV_RUN
$(COV_LOGS)/$(1).status: $(2) $(5)
	@mkdir -p $(COV_DATA) $(COV_LOGS)
	@rm -f $(COV_DATA)/$(1).dat
	@if $(2) $(3) +verilator+coverage+file+$(COV_DATA)/$(1).dat > $(COV_LOGS)/$(1).log 2>&1 && \
	    grep -q -E '$(strip $(4))' $(COV_LOGS)/$(1).log && \
	    ! grep -q -E '^%Error|FAIL' $(COV_LOGS)/$(1).log; then \
	  echo pass > $$@; \
	else \
	  echo fail > $$@; \
	fi
endef

COV_TOP_PASS  := ^TEST PASSED
COV_UNIT_PASS := PASS|passed

$(foreach t,$(COV_TOP_TESTS),$(foreach s,$(COV_TOP_SEEDS),$(eval $(call COV_RUN,top-$(t)-$(s),$(COV_TOP_BIN),\
  +verilator+seed+$(s) $(TEST_ARGS_$(t)) $(COV_ARGS_$(t)) $(TOP_ARGS) +PROG=$(DV_BUILD)/$(call top_prog,$(t)).hex,\
  $(COV_TOP_PASS),$(DV_BUILD)/$(call top_prog,$(t)).hex))))

$(foreach s,$(COV_GEN_SEEDS),$(eval $(call COV_RUN,top-random-$(s),$(COV_TOP_BIN),\
  +verilator+seed+$(s) $(COV_GEN_ARGS) +GEN_SEED=$(s),$(COV_TOP_PASS))))

$(foreach s,$(COV_GEN_TRAP_SEEDS),$(eval $(call COV_RUN,top-random-trap-$(s),$(COV_TOP_BIN),\
  +verilator+seed+$(s) $(COV_GEN_ARGS) +GEN_SEED=$(s) +GEN_ILLEGAL=10,$(COV_TOP_PASS))))

$(foreach s,$(COV_GEN_STOP_SEEDS),$(eval $(call COV_RUN,top-random-stop-$(s),$(COV_TOP_BIN),\
  +verilator+seed+$(s) $(COV_GEN_ARGS) +GEN_SEED=$(s) +STOP_PCT=4,$(COV_TOP_PASS))))

$(foreach s,$(COV_GEN_PMP_SEEDS),$(eval $(call COV_RUN,top-random-pmp-$(s),$(COV_TOP_BIN),\
  +verilator+seed+$(s) $(COV_GEN_ARGS) +GEN_SEED=$(s) $(COV_GEN_PMP_ARGS),$(COV_TOP_PASS))))

$(foreach s,$(COV_GEN_FAULT_SEEDS),$(eval $(call COV_RUN,top-random-fault-$(s),$(COV_TOP_BIN),\
  +verilator+seed+$(s) $(COV_GEN_ARGS) +GEN_SEED=$(s) $(COV_GEN_FAULT_ARGS),$(COV_TOP_PASS))))

$(foreach s,$(COV_GEN_RESET_SEEDS),$(eval $(call COV_RUN,top-random-reset-$(s),$(COV_TOP_BIN),\
  +verilator+seed+$(s) $(COV_GEN_ARGS) +GEN_SEED=$(s) $(COV_GEN_RESET_ARGS),$(COV_TOP_PASS))))

$(foreach s,$(COV_GEN_MODE_SEEDS),$(eval $(call COV_RUN,top-random-mode-$(s),$(COV_TOP_BIN),\
  +verilator+seed+$(s) $(COV_GEN_ARGS) +GEN_SEED=$(s) $(COV_GEN_MODE_ARGS),$(COV_TOP_PASS))))

$(foreach u,$(COV_UNITS),$(foreach s,$(COV_UNIT_SEEDS),$(eval $(call COV_RUN,unit-$(u)-$(s),\
  $(COV_BUILD)/unit_$(u)/tb,+verilator+seed+$(s) $(COV_UNIT_ARGS_$(u)),$(COV_UNIT_PASS),\
  $(if $(COV_UNIT_ARGS_$(u)),$(COV_FP16_VECTORS))))))

COV_STATUS := $(foreach t,$(COV_TOP_TESTS),$(foreach s,$(COV_TOP_SEEDS),$(COV_LOGS)/top-$(t)-$(s).status)) \
              $(foreach s,$(COV_GEN_SEEDS),$(COV_LOGS)/top-random-$(s).status) \
              $(foreach s,$(COV_GEN_TRAP_SEEDS),$(COV_LOGS)/top-random-trap-$(s).status) \
              $(foreach s,$(COV_GEN_STOP_SEEDS),$(COV_LOGS)/top-random-stop-$(s).status) \
              $(foreach s,$(COV_GEN_PMP_SEEDS),$(COV_LOGS)/top-random-pmp-$(s).status) \
              $(foreach s,$(COV_GEN_FAULT_SEEDS),$(COV_LOGS)/top-random-fault-$(s).status) \
              $(foreach s,$(COV_GEN_RESET_SEEDS),$(COV_LOGS)/top-random-reset-$(s).status) \
              $(foreach s,$(COV_GEN_MODE_SEEDS),$(COV_LOGS)/top-random-mode-$(s).status) \
              $(foreach u,$(COV_UNITS),$(foreach s,$(COV_UNIT_SEEDS),$(COV_LOGS)/unit-$(u)-$(s).status))

# =============================================================================
# Targets
# =============================================================================

.PHONY: coverage coverage-runs coverage-report coverage-unit-runs coverage-annotate

coverage:
	@rm -rf $(COV_DATA) $(COV_LOGS)
	@$(MAKE) --no-print-directory -j $(COV_JOBS) coverage-runs
	@status=0; $(MAKE) --no-print-directory coverage-report || status=1; \
	 $(MAKE) --no-print-directory coverage-unit-runs || status=1; exit $$status

coverage-runs: $(COV_STATUS)

# Every unit testbench run under Verilator must pass unless it is listed in the
# known failures. Their seeds differ from the simulator's and have found faults
# that the simulator's seed did not (DR-18, seed 2 of the integer unit).
coverage-unit-runs:
	@bad=0; for status in $(COV_LOGS)/unit-*.status; do \
	  run=$$(basename $$status .status); \
	  if [ "$$(cat $$status 2> /dev/null)" = pass ]; then \
	    ! grep -q "^$$run " $(KNOWN_FAILURES) || echo "PASS $$run (listed in $(KNOWN_FAILURES), remove it there)"; \
	  elif grep -q "^$$run " $(KNOWN_FAILURES); then \
	    echo "KNOWN $$run"; \
	  else \
	    echo "unit run did not pass: $$run"; bad=1; \
	  fi; \
	done; \
	if [ $$bad = 0 ]; then echo "PASS coverage-unit-runs"; else echo "FAIL coverage-unit-runs"; exit 1; fi

coverage-report:
	@for status in $(COV_LOGS)/*.status; do \
	  if [ "$$(cat $$status)" != pass ]; then echo "run did not pass: $$(basename $$status .status)"; fi; \
	done
	@verilator_coverage --write $(COV_MERGED) $(COV_DATA)/*.dat > $(COV_BUILD)/merge.log 2>&1 || \
	  { cat $(COV_BUILD)/merge.log; echo "FAIL coverage"; exit 1; }
	@{ verilator_coverage --write-info $(COV_INFO) $(COV_MERGED) && \
	   $(COV_LCOV) --extract $(COV_INFO) '$(abspath $(dir $(RTL_LIST)))/*' --output-file $(COV_RTL) && \
	   $(COV_LCOV) --list $(COV_RTL) > $(COV_BUILD)/files.txt 2>&1 && \
	   $(COV_LCOV) --summary $(COV_RTL) > $(COV_BUILD)/summary.txt 2>&1 && \
	   verilator_coverage --filter-type covergroup --report hier $(COV_MERGED) > $(COV_BUILD)/bins.txt; \
	 } > $(COV_BUILD)/lcov.log 2>&1 || { tail -n 20 $(COV_BUILD)/lcov.log; echo "FAIL coverage"; exit 1; }
	@cat $(COV_BUILD)/files.txt
	@$(COV_VERDICT) --summary $(COV_BUILD)/summary.txt --bins $(COV_BUILD)/bins.txt --goal $(COV_GOAL) \
	  --missed $(COV_BUILD)/missed-bins.txt

# Annotated sources with the count of every point, for finding the gaps
coverage-annotate:
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED)
