# =============================================================================
# gen.mk : random regression and reference-simulator comparison
# =============================================================================

GEN_SCALE       ?= 1
GEN_JOBS        ?= $(shell nproc)
GEN_BUILD       ?= $(BUILD)/gen
GEN_SPIKE_SEEDS ?= 101 102 103 104 105
SPIKE_BUILD     := $(BUILD)/spike
SPIKE_CHECK     := python3 dv/spike/chv_spike.py

# Directed programs and their image files, normally set by dv.mk
DV_PROGRAMS     ?=
DV_PROG_HEX     ?= $(BUILD)/tests/$(1).hex

# The testbench run itself, $(1) being extra plusargs, comes from the
# simulator include, and the verdict and summary lines from dv.mk
GEN_NEED_RUN = $(if $(value TB_RUN),,$(error the simulator include defines no TB_RUN))

.PHONY: test-random random-report test-spike regress

# =============================================================================
# Seeds and settings of the run groups
# =============================================================================

# $(2) seeds from $(1), times GEN_SCALE
gen_seeds = $(shell seq $(1) $$(( $(1) + $(2) * $(GEN_SCALE) - 1 )))

GEN_SEEDS         ?= $(call gen_seeds,1,40) 130
GEN_ILLEGAL_SEEDS ?= $(call gen_seeds,21,20)
GEN_TRAP_SEEDS    ?= $(call gen_seeds,1001,60)
GEN_STOP_SEEDS    ?= $(call gen_seeds,1,8) 12 36 53 130
GEN_LATENCY_SEEDS ?= $(call gen_seeds,41,6)
GEN_FAULT_SEEDS   ?= $(call gen_seeds,401,10)
GEN_TRIM_SEEDS    ?= $(call gen_seeds,501,6)
GEN_RESET_SEEDS   ?= $(call gen_seeds,201,24)

# Seeds that once exposed design faults, kept as they were found: a kill in
# the cycle of a rising stop request, FP16 sum reductions without an active
# element, a 25-cycle stop behind a committed masked load, and committed work
# that overran the work bound
GEN_FAULT_STOP_SEEDS ?= 3003 3006 3013 3015 3016 3019 3022
GEN_FP_FAULT_SEEDS   ?= 5014 5022
GEN_FOUND_LATENCY    ?= 51 63 81 82

# FP16-rich programs of the fault-reference mix, where masked sum reductions
# often find no active element and a NaN vs1[0]
GEN_FP_NOFAULT_SEEDS ?= $(call gen_seeds,6001,2)

# Sparse masks under a stop every 40 cycles
GEN_PROGRESS_SEEDS ?= $(call gen_seeds,701,4)

# Every class, restarts from element zero included, under periodic stops
GEN_RESTART_SEEDS ?= $(call gen_seeds,801,4)

GEN_SEEDS         := $(sort $(GEN_SEEDS))
GEN_ILLEGAL_SEEDS := $(sort $(GEN_ILLEGAL_SEEDS))
GEN_TRAP_SEEDS    := $(sort $(GEN_TRAP_SEEDS))
GEN_STOP_SEEDS    := $(sort $(GEN_STOP_SEEDS))
GEN_LATENCY_SEEDS := $(sort $(GEN_LATENCY_SEEDS))
GEN_FAULT_SEEDS   := $(sort $(GEN_FAULT_SEEDS))
GEN_TRIM_SEEDS    := $(sort $(GEN_TRIM_SEEDS))
GEN_RESET_SEEDS   := $(sort $(GEN_RESET_SEEDS))
GEN_PROGRESS_SEEDS := $(sort $(GEN_PROGRESS_SEEDS))
GEN_RESTART_SEEDS := $(sort $(GEN_RESTART_SEEDS))

# Illegal arithmetic stepped over by the program's own handler
GEN_ILLEGAL_ARGS := +GEN_ILLEGAL=10

# Traps of every cause: illegal arithmetic and memory faults on 60 % of the
# accesses of 400-instruction programs, handled by the core model
GEN_TRAP_ARGS   := +GEN_ILLEGAL=20 +GEN_FAULTS=60 +GEN_VECTORS=400

# Stops and faults get programs of 1000 vector instructions, so the legal
# reference runs of the stop seeds ask for the same length
GEN_LONG        := +GEN_VECTORS=1000
GEN_STOP_ARGS   := +STOP_PCT=4

# Stops after 25 % of the accepted instructions with one-cycle memory, for the
# latency bound, where the progress check of the work bound runs as well
GEN_LATENCY_ARGS := +STOP_PCT=25 +KILL_PCT=0 +BUBBLE_PCT=0 +GNT_MAX=0 +GNT_ZERO_PCT=100 +LAT_MIN=1 +LAT_MAX=1 \
                    +define+CHV_SEQ_PROGRESS

# Memory faults that the core model's handler repairs, whose final memory must
# equal that of the same program with the fault hints off. Trims and error
# responses cannot be repaired, so those runs have no reference.
GEN_FAULT_ARGS  := +GEN_FAULTS=10 +GEN_ILLEGAL=5
GEN_TRIM_ARGS   := +GEN_TRIMS=100 +GEN_BUS_ERR=5 +GEN_ILLEGAL=5

# Resets on top of kills, stops, width toggles, memory delays and faults
GEN_RESET_ARGS  := +RESETS=6 +STOP_PCT=4

# Stops among repaired faults, and FP16 programs with faults
GEN_FAULT_STOP_SHARE := +GEN_FAULTS=30
GEN_FAULT_STOP_ARGS  := $(GEN_FAULT_STOP_SHARE) +STOP_PCT=4
GEN_FP_FAULT_ARGS    := +GEN_FAULTS=20 +GEN_FP=50
GEN_FP_NOFAULT_ARGS  := $(GEN_FAULT_ARGS) +FAULTS_OFF +GEN_FP=50

# Masked accesses of which half load v0 with no active element, one in 16 or
# one in 64 first, in programs of 300 vector instructions under a stop 40
# cycles after every resume. Divides, FP16 and permutations are left out,
# because a divide group, an FP16 reduction and vcompress start again from the
# beginning after a stop, and at the larger LMULs they run longer than 40
# cycles.
GEN_SPARSE_ARGS   := +GEN_SPARSE=50 +GEN_MODES=60 +GEN_MUL=0 +GEN_FP=0 +GEN_PERM=0 +GEN_VECTORS=300
GEN_PROGRESS_ARGS := $(GEN_SPARSE_ARGS) +STOP_EVERY=40

# Divides, FP16 and permutations on a quarter of the arithmetic each, in
# programs of 300 vector instructions, with a stop at the interval of the
# directed restart tests after every resume
GEN_RESTART_EVERY ?= $(PROGRESS_RESTART_EVERY)
GEN_ALL_ARGS      := +GEN_MUL=25 +GEN_FP=25 +GEN_PERM=25 +GEN_VECTORS=300
GEN_RESTART_ARGS  := $(GEN_ALL_ARGS) +STOP_EVERY=$(or $(GEN_RESTART_EVERY),$(error no stop interval for the restart group))

# =============================================================================
# Targets of the totals
# =============================================================================

GEN_TARGET_TRAPS     := 2000
GEN_TARGET_CAUSE     := 100
GEN_TARGET_STOPS     := 1000
GEN_TARGET_LATENCY   := 24
GEN_TARGET_RESETS    := 200
GEN_TARGET_COMPARED  := 50000
GEN_TARGET_ERRORS    := 100

# =============================================================================
# Random programs through the testbench
# =============================================================================

# One run: $(1) name, $(2) plusargs, $(3) run whose final memory it must match.
# The outcome (1 passed, 0 failed) goes to a file, so the runs can go in
# parallel and the report applies the list of known failures afterwards.
define gen_one
  log=$(GEN_BUILD)/$(1).log; ok=0; \
  if $(call TB_RUN,$(2) +IMAGE_OUT=$(GEN_BUILD)/$(1).image) > $$log 2>&1 && \
     grep -q '^TEST PASSED' $$log $(if $(3),&& cmp -s $(GEN_BUILD)/$(1).image $(GEN_BUILD)/$(3).image); then \
    ok=1; \
  fi; \
  echo $$ok > $(GEN_BUILD)/$(1).verdict
endef

define GEN_RUN_RULE
GEN_RUNS += $(1)
$(GEN_BUILD)/$(1).verdict: $(if $(3),$(GEN_BUILD)/$(3).verdict)
	@$$(call gen_one,$(1),$(2),$(3))
endef

GEN_RUNS :=
$(foreach s,$(GEN_SEEDS),$(eval $(call GEN_RUN_RULE,random-$(s),+GEN_SEED=$(s))))
$(foreach s,$(GEN_ILLEGAL_SEEDS),$(eval $(call GEN_RUN_RULE,random-illegal-$(s),+GEN_SEED=$(s) $(GEN_ILLEGAL_ARGS))))
$(foreach s,$(GEN_TRAP_SEEDS),$(eval $(call GEN_RUN_RULE,random-trap-$(s),+GEN_SEED=$(s) $(GEN_TRAP_ARGS))))
$(foreach s,$(GEN_STOP_SEEDS),$(eval $(call GEN_RUN_RULE,random-long-$(s),+GEN_SEED=$(s) $(GEN_LONG))))
$(foreach s,$(GEN_STOP_SEEDS),$(eval $(call GEN_RUN_RULE,random-stop-$(s),+GEN_SEED=$(s) $(GEN_STOP_ARGS),random-long-$(s))))
$(foreach s,$(GEN_LATENCY_SEEDS),$(eval $(call GEN_RUN_RULE,random-latency-$(s),+GEN_SEED=$(s) $(GEN_LATENCY_ARGS))))
$(foreach s,$(sort $(GEN_FAULT_SEEDS) $(GEN_RESET_SEEDS)),$(eval $(call GEN_RUN_RULE,random-nofault-$(s),\
  +GEN_SEED=$(s) $(GEN_FAULT_ARGS) +FAULTS_OFF)))
$(foreach s,$(GEN_FAULT_SEEDS),$(eval $(call GEN_RUN_RULE,random-fault-$(s),\
  +GEN_SEED=$(s) $(GEN_FAULT_ARGS),random-nofault-$(s))))
$(foreach s,$(GEN_TRIM_SEEDS),$(eval $(call GEN_RUN_RULE,random-trim-$(s),+GEN_SEED=$(s) $(GEN_TRIM_ARGS))))
$(foreach s,$(GEN_RESET_SEEDS),$(eval $(call GEN_RUN_RULE,random-reset-$(s),\
  +GEN_SEED=$(s) $(GEN_RESET_ARGS) $(GEN_FAULT_ARGS),random-nofault-$(s))))
$(foreach s,$(GEN_RESET_SEEDS),$(eval $(call GEN_RUN_RULE,random-reset-trim-$(s),\
  +GEN_SEED=$(s) $(GEN_RESET_ARGS) $(GEN_TRIM_ARGS))))
$(foreach s,$(GEN_FAULT_STOP_SEEDS),$(eval $(call GEN_RUN_RULE,random-nofault-stop-$(s),\
  +GEN_SEED=$(s) $(GEN_FAULT_STOP_SHARE) +FAULTS_OFF)))
$(foreach s,$(GEN_FAULT_STOP_SEEDS),$(eval $(call GEN_RUN_RULE,random-fault-stop-$(s),\
  +GEN_SEED=$(s) $(GEN_FAULT_STOP_ARGS),random-nofault-stop-$(s))))
$(foreach s,$(GEN_FP_FAULT_SEEDS),$(eval $(call GEN_RUN_RULE,random-fp-fault-$(s),+GEN_SEED=$(s) $(GEN_FP_FAULT_ARGS))))
$(foreach s,$(sort $(GEN_FP_NOFAULT_SEEDS)),$(eval $(call GEN_RUN_RULE,random-fp-nofault-$(s),\
  +GEN_SEED=$(s) $(GEN_FP_NOFAULT_ARGS))))
$(foreach s,$(GEN_PROGRESS_SEEDS),$(eval $(call GEN_RUN_RULE,random-sparse-$(s),+GEN_SEED=$(s) $(GEN_SPARSE_ARGS))))
$(foreach s,$(GEN_PROGRESS_SEEDS),$(eval $(call GEN_RUN_RULE,random-progress-$(s),\
  +GEN_SEED=$(s) $(GEN_PROGRESS_ARGS),random-sparse-$(s))))
$(foreach s,$(GEN_RESTART_SEEDS),$(eval $(call GEN_RUN_RULE,random-all-$(s),+GEN_SEED=$(s) $(GEN_ALL_ARGS))))
$(foreach s,$(GEN_RESTART_SEEDS),$(eval $(call GEN_RUN_RULE,random-restart-$(s),\
  +GEN_SEED=$(s) $(GEN_RESTART_ARGS),random-all-$(s))))
$(foreach s,$(filter-out $(GEN_LATENCY_SEEDS),$(GEN_FOUND_LATENCY)),$(eval $(call GEN_RUN_RULE,random-latency-$(s),+GEN_SEED=$(s) $(GEN_LATENCY_ARGS))))

# Totals over every log of the run, each a figure with its own verdict line
define gen_figures
  logs="$(addprefix $(GEN_BUILD)/,$(addsuffix .log,$(GEN_RUNS)))"; \
  set -- $$(cat $$logs 2> /dev/null | sed -n 's/^TALLY traps: //p' | \
    awk '{ for (f = 1; f < NF; f += 2) n[$$f] += $$(f + 1) } \
    END { print n["illegal"] + 0, n["load-misaligned"] + 0, n["load-fault"] + 0, n["store-misaligned"] + 0, \
          n["store-fault"] + 0 }'); \
  traps=$$(( $$1 + $$2 + $$3 + $$4 + $$5 )); \
  echo "FIGURE traps: $$traps (illegal $$1, load-misaligned $$2, load-fault $$3, store-misaligned $$4, store-fault $$5)"; \
  ok=1; [ $$traps -ge $(GEN_TARGET_TRAPS) ] || ok=0; \
  for n in $$1 $$2 $$3 $$4 $$5; do [ $$n -ge $(GEN_TARGET_CAUSE) ] || ok=0; done; \
  [ $$ok = 1 ] || echo "random-traps: below $(GEN_TARGET_TRAPS) in all or $(GEN_TARGET_CAUSE) for a cause"; \
  $(call verdict,random-traps) \
  set -- $$(cat $$logs 2> /dev/null | sed -n 's/^FIGURE stop: \([0-9]*\) stops, worst latency \([0-9]*\) cycles with one-cycle grants$$/\1 \2/p' | \
    awk '{ n += $$1; if ($$2 > w) w = $$2 } END { print n + 0, w + 0 }'); \
  echo "FIGURE stop: worst latency $$2 cycles over $$1 stops with one-cycle grants"; \
  ok=1; [ $$1 -ge $(GEN_TARGET_STOPS) ] && [ $$2 -le $(GEN_TARGET_LATENCY) ] || ok=0; \
  [ $$ok = 1 ] || echo "random-stops: below $(GEN_TARGET_STOPS) stops or above $(GEN_TARGET_LATENCY) cycles"; \
  $(call verdict,random-stops) \
  set -- $$(cat $$logs 2> /dev/null | awk '/^FIGURE reset:/ { n += $$5 } \
    /^cover: reset-store-outstanding/ { s += $$3; l += $$5; p += $$7; w += $$9; t += $$11 } \
    END { print n + 0, s + 0, l + 0, p + 0, w + 0, t + 0 }'); \
  echo "FIGURE reset: $$1 resets in traffic (store outstanding $$2, load outstanding $$3, stop $$4, width switch $$5, fof trim $$6)"; \
  ok=1; [ $$1 -ge $(GEN_TARGET_RESETS) ] || ok=0; \
  for n in $$2 $$4 $$5 $$6; do [ $$n -gt 0 ] || ok=0; done; \
  [ $$ok = 1 ] || echo "random-resets: below $(GEN_TARGET_RESETS), or a traffic state never hit"; \
  $(call verdict,random-resets) \
  compared=$$(cat $$logs 2> /dev/null | sed -n 's/^tb: .* compared, \([0-9]*\) from the program.*/\1/p' | \
    awk '{ n += $$1 } END { print n + 0 }'); \
  echo "FIGURE compared: $$compared program instructions compared with the reference model"; \
  ok=1; [ $$compared -ge $(GEN_TARGET_COMPARED) ] || ok=0; \
  $(call verdict,random-compared) \
  errors=$$(cat $$logs 2> /dev/null | sed -n 's/^cover: grants .* error responses \([0-9]*\).*/\1/p' | \
    awk '{ n += $$1 } END { print n + 0 }'); \
  echo "FIGURE errors: $$errors error responses"; \
  ok=1; [ $$errors -ge $(GEN_TARGET_ERRORS) ] || ok=0; \
  [ $$ok = 1 ] || echo "random-errors: below $(GEN_TARGET_ERRORS) error responses"; \
  $(call verdict,random-errors) \
  switches=$$(cat $$logs 2> /dev/null | sed -n 's/^FIGURE width: \([0-9]*\) switches.*/\1/p' | \
    awk '{ n += $$1 } END { print n + 0 }'); \
  wworst=$$(cat $$logs 2> /dev/null | sed -n 's/^FIGURE width: .* worst \([0-9]*\) cycles.*/\1/p' | sort -n | tail -n 1); \
  echo "FIGURE width: $$switches switches under random traffic, worst $${wworst:-none} cycles to take effect";
endef

# Every run goes through make in parallel, then the verdicts are read back in
# run order and the totals are checked
test-random:
	$(GEN_NEED_RUN)
	@mkdir -p $(GEN_BUILD)
	@rm -f $(GEN_BUILD)/*.verdict $(GEN_BUILD)/*.log $(GEN_BUILD)/*.image $(GEN_BUILD)/seconds
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(GEN_JOBS) $(addprefix $(GEN_BUILD)/,$(addsuffix .verdict,$(GEN_RUNS))) \
	  > $(GEN_BUILD)/make.log 2>&1; \
	echo $$(( $$(date +%s) - start )) > $(GEN_BUILD)/seconds
	@$(MAKE) --no-print-directory random-report

# Verdicts and totals of the runs in GEN_BUILD. A run without a verdict did
# not finish and fails.
random-report:
	@passed=0; failed=0; known=0; \
	for run in $(GEN_RUNS); do \
	  if [ -s $(GEN_BUILD)/$$run.verdict ]; then \
	    case "$$(cat $(GEN_BUILD)/$$run.verdict)" in 1|PASS*) ok=1;; *) ok=0;; esac; \
	    $(call verdict,$$run) \
	  else \
	    echo "FAIL $$run (no verdict)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	$(gen_figures) \
	echo "FIGURE runs: $(words $(GEN_RUNS)) runs in $$(cat $(GEN_BUILD)/seconds 2> /dev/null || echo '?') s on $(GEN_JOBS) jobs"; \
	$(summary)

# The same groups with ten times the seeds, outside CI
regress:
	@$(MAKE) --no-print-directory test-random GEN_SCALE=10 GEN_BUILD=$(BUILD)/regress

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
