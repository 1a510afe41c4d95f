# =============================================================================
# dv.mk : top-level test programs, test list and test targets
# =============================================================================

include tools/sim.mk

BUILD     ?= build
RTL_LIST  ?= rtl/chv.f
DV_BUILD  := $(BUILD)/dv
CASES     := dv/tests/cases

RV_PREFIX := riscv64-unknown-elf-
RV_FLAGS  := -march=rv32im_zve32x_zvfh -mabi=ilp32 -nostdlib -T $(CASES)/link.ld -I$(CASES)

# =============================================================================
# Testbench sources
# =============================================================================

# The random generator and the commit-log adapter of the top come in together
TB_EXTRA_SOURCES := dv/gen/chv_gen_pkg.sv
TB_DEFINES       := CHV_COMMIT_LOG

TB_SOURCES := dv/model/chv_ref_pkg.sv \
              $(TB_EXTRA_SOURCES) \
              dv/tb/chv_tb_if.sv \
              dv/tb/chv_tb_pkg.sv \
              dv/tb/chv_tb_top.sv \
              dv/tb/chv_tb_request_watch.sv \
              dv/tb/chv_tb_pending_watch.sv \
              formal/chv_seq_props.sv \
              formal/chv_seq_bind.sv

TB_DEPENDS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/model/*.sv dv/model/*.svh dv/gen/*.sv dv/gen/*.svh formal/*.sv)

$(DV_BUILD)/files.f: $(TB_DEPENDS) dv/dv.mk
	@mkdir -p $(@D)
	@{ for d in $(TB_DEFINES); do echo "+define+$$d"; done; \
	   echo "-F $(abspath $(RTL_LIST))"; \
	   echo "+incdir+$(CURDIR)/dv/model"; \
	   echo "+incdir+$(CURDIR)/dv/gen"; \
	   echo "+incdir+$(CURDIR)/dv/tb"; \
	   for f in $(TB_SOURCES); do echo "$(CURDIR)/$$f"; done; } > $@

# =============================================================================
# Programs
# =============================================================================

CASE_HEADERS := $(CASES)/crt0.S $(CASES)/chv_test.h $(CASES)/link.ld $(wildcard $(CASES)/*.inc)

$(DV_BUILD)/%.elf: $(CASES)/%.S $(CASE_HEADERS)
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc $(RV_FLAGS) $(CASES)/crt0.S $< -o $@

$(DV_BUILD)/%.hex: $(DV_BUILD)/%.elf
	$(RV_PREFIX)objcopy -O verilog $< $@

.PRECIOUS: $(DV_BUILD)/%.elf

# =============================================================================
# Test list
# =============================================================================

TOP_TESTS := add_basic chain sew_chain widen_overlap masked_vstart kill_config \
             mem_order stream int_sew8 int_sew16 int_sew32 fixp_vxrm mul_div illegal \
             reset_traffic fault_unit_stride trap_younger add_basic_random_state \
             fcsr_flags resolve_removed resolve_removed_kill work_war kill_store fof_trim \
             stop_masked stop_reduce stop_indexed stop_vxsat fir decimate gemm_fwd gemm_bwd \
             gemm_fwd_stop gemm_bwd_half \
             pmp_vstart setvl_flags decode_forms whole_move_vstart indexed_stream strided_stream \
             ahead_order ahead_kill ahead_trap ahead_bus_err ahead_bus_err_removed \
             ahead_stop ahead_stop_half ahead_stop_slow ahead_bound ahead_halt

# FP16 reductions without an active element, with the width toggling
TOP_TESTS                        += reduce_empty_nan
TEST_ARGS_reduce_empty_nan       := +HALF=2

TOP_SEEDS ?= 1 2

# Defaults: random resolve delays, kills, grant delays and latencies
TOP_ARGS  ?= +RESOLVE_MAX=4 +KILL_PCT=10 +BUBBLE_PCT=5 +GNT_MAX=3 +GNT_ZERO_PCT=50 \
             +LAT_MIN=1 +LAT_MAX=4

ONE_CYCLE_MEMORY := +KILL_PCT=0 +BUBBLE_PCT=0 +GNT_MAX=0 +GNT_ZERO_PCT=100 +LAT_MIN=1 +LAT_MAX=1 \
                    +define+CHV_SEQ_PROGRESS

TEST_ARGS_chain                  := $(ONE_CYCLE_MEMORY) +CHECK_CHAIN
TEST_ARGS_stream                 := $(ONE_CYCLE_MEMORY) +CHECK_STREAM=24
TEST_ARGS_mem_order              := +GNT_MAX=6 +GNT_ZERO_PCT=30 +LAT_MAX=8
TEST_ARGS_trap_younger           := $(ONE_CYCLE_MEMORY)
TEST_ARGS_int_sew16              := +HALF=2
TEST_ARGS_int_sew32              := +HALF=1
TEST_ARGS_fault_unit_stride      := +PMP_DENY0_LO=a040 +PMP_DENY0_HI=a07f +ERR_LO=a100 +ERR_HI=a10f
TEST_PROG_add_basic_random_state := add_basic
TEST_STATE_add_basic_random_state := random

# Resolves of removed instructions in trap-report cycles, plain and as kills
TEST_ARGS_resolve_removed        := +RESOLVE_MAX=12 +RESOLVE_REMOVED=1
TEST_ARGS_resolve_removed_kill   := +RESOLVE_MAX=12 +RESOLVE_REMOVED=2
TEST_PROG_resolve_removed_kill   := resolve_removed

# Work bound of 16 cycles plus 4 for the store's register read and request
TEST_ARGS_work_war               := $(ONE_CYCLE_MEMORY) +CHECK_WORK=20
TEST_ARGS_kill_store             := +KILL_PCT=0 +GNT_MAX=2 +LAT_MIN=4 +LAT_MAX=8
TEST_ARGS_fof_trim               := +PMP_DENY0_LO=a040 +PMP_DENY0_HI=a07f

# Stops: latency checked with one-cycle memory, indexed accesses with slow memory
TEST_ARGS_stop_masked            := $(ONE_CYCLE_MEMORY)
TEST_ARGS_stop_reduce            := $(ONE_CYCLE_MEMORY)
TEST_ARGS_stop_vxsat             := $(ONE_CYCLE_MEMORY) +HALF=2
TEST_ARGS_stop_indexed           := +KILL_PCT=0 +GNT_MAX=6 +GNT_ZERO_PCT=30 +LAT_MAX=8

# Stop sweeps: one stop per block at every offset of a window, with one-cycle
# memory and every resolve in the cycle after acceptance, so an offset always
# meets the same cycle of its block. Each program runs at full width, at half
# width and with a width switch one cycle into every stop. STOP_COUNT is the
# number of stop hints in the program.
STOP_SWEEP                        := $(ONE_CYCLE_MEMORY) +RESOLVE_MAX=0 +MAX_CYCLES=600000 +MAX_ERRORS=100
STOP_SWEEP_TESTS                  := stop_mask_war stop_mask_war_half stop_mask_war_switch \
                                     stop_load_raw stop_load_raw_half stop_load_raw_switch \
                                     stop_mul_wait stop_mul_wait_half stop_mul_wait_switch \
                                     stop_load_v0 stop_load_v0_half stop_load_v0_switch \
                                     stop_load_mul stop_load_mul_half stop_load_mul_switch
TOP_TESTS                         += $(STOP_SWEEP_TESTS)

TEST_ARGS_stop_mask_war           := $(STOP_SWEEP) +STOP_COUNT=960
TEST_PROG_stop_mask_war_half      := stop_mask_war
TEST_ARGS_stop_mask_war_half      := $(STOP_SWEEP) +STOP_COUNT=960 +HALF=1
TEST_PROG_stop_mask_war_switch    := stop_mask_war
TEST_ARGS_stop_mask_war_switch    := $(STOP_SWEEP) +STOP_COUNT=960 +STOP_HALF=1
TEST_ARGS_stop_load_raw           := $(STOP_SWEEP) +STOP_COUNT=1024
TEST_PROG_stop_load_raw_half      := stop_load_raw
TEST_ARGS_stop_load_raw_half      := $(STOP_SWEEP) +STOP_COUNT=1024 +HALF=1
TEST_PROG_stop_load_raw_switch    := stop_load_raw
TEST_ARGS_stop_load_raw_switch    := $(STOP_SWEEP) +STOP_COUNT=1024 +STOP_HALF=1
TEST_ARGS_stop_mul_wait           := $(STOP_SWEEP) +STOP_COUNT=960
TEST_PROG_stop_mul_wait_half      := stop_mul_wait
TEST_ARGS_stop_mul_wait_half      := $(STOP_SWEEP) +STOP_COUNT=960 +HALF=1
TEST_PROG_stop_mul_wait_switch    := stop_mul_wait
TEST_ARGS_stop_mul_wait_switch    := $(STOP_SWEEP) +STOP_COUNT=960 +STOP_HALF=1
TEST_ARGS_stop_load_v0            := $(STOP_SWEEP) +STOP_COUNT=960
TEST_PROG_stop_load_v0_half       := stop_load_v0
TEST_ARGS_stop_load_v0_half       := $(STOP_SWEEP) +STOP_COUNT=960 +HALF=1
TEST_PROG_stop_load_v0_switch     := stop_load_v0
TEST_ARGS_stop_load_v0_switch     := $(STOP_SWEEP) +STOP_COUNT=960 +STOP_HALF=1
TEST_ARGS_stop_load_mul           := $(STOP_SWEEP) +STOP_COUNT=576
TEST_PROG_stop_load_mul_half      := stop_load_mul
TEST_ARGS_stop_load_mul_half      := $(STOP_SWEEP) +STOP_COUNT=576 +HALF=1
TEST_PROG_stop_load_mul_switch    := stop_load_mul
TEST_ARGS_stop_load_mul_switch    := $(STOP_SWEEP) +STOP_COUNT=576 +STOP_HALF=1

# Element streams with one-cycle memory: at least 0.9 element requests per
# cycle for indexed accesses, and for the strided stream the architecture
# specification's rate of 1.55 cycles per element, because no strided rate is
# required
TEST_ARGS_indexed_stream         := $(ONE_CYCLE_MEMORY) +CHECK_ELEMENTS=90
TEST_ARGS_strided_stream         := $(ONE_CYCLE_MEMORY) +CHECK_ELEMENTS=64

# Indexed accesses with index EEW other than SEW, older units on the ports,
# back-to-back accesses and a failing element, under the progress check, and
# stop sweeps in which a committed indexed access is the older instruction
TOP_TESTS                         += indexed_bound indexed_bound_half
INDEXED_DENY                      := +PMP_DENY0_LO=a040 +PMP_DENY0_HI=a07f
TEST_ARGS_indexed_bound           := $(ONE_CYCLE_MEMORY) $(INDEXED_DENY)
TEST_PROG_indexed_bound_half      := indexed_bound
TEST_ARGS_indexed_bound_half      := $(ONE_CYCLE_MEMORY) $(INDEXED_DENY) +HALF=2
STOP_INDEXED_TESTS                := stop_indexed_commit stop_indexed_commit_half \
                                     stop_indexed_commit_switch stop_indexed_fault \
                                     stop_indexed_fault_half stop_indexed_fault_switch
STOP_SWEEP_TESTS                  += $(STOP_INDEXED_TESTS)
TOP_TESTS                         += $(STOP_INDEXED_TESTS)
TEST_ARGS_stop_indexed_commit     := $(STOP_SWEEP) +STOP_COUNT=448
TEST_PROG_stop_indexed_commit_half := stop_indexed_commit
TEST_ARGS_stop_indexed_commit_half := $(STOP_SWEEP) +STOP_COUNT=448 +HALF=1
TEST_PROG_stop_indexed_commit_switch := stop_indexed_commit
TEST_ARGS_stop_indexed_commit_switch := $(STOP_SWEEP) +STOP_COUNT=448 +STOP_HALF=1
TEST_ARGS_stop_indexed_fault      := $(STOP_SWEEP) +STOP_COUNT=128 $(INDEXED_DENY)
TEST_PROG_stop_indexed_fault_half := stop_indexed_fault
TEST_ARGS_stop_indexed_fault_half := $(STOP_SWEEP) +STOP_COUNT=128 $(INDEXED_DENY) +HALF=1
TEST_PROG_stop_indexed_fault_switch := stop_indexed_fault
TEST_ARGS_stop_indexed_fault_switch := $(STOP_SWEEP) +STOP_COUNT=128 $(INDEXED_DENY) +STOP_HALF=1

# Loads held behind an unfinished divide, with stores, kills, stops, older
# faults and error responses around them. No request may touch a quiet
# region, which holds only words of killed accesses, masked-off elements and
# elements past a fault, and no request may start in the two cycles after a
# trap report or stop done, when only a removed load could send one.
TEST_ARGS_ahead_order            := +QUIET_LO=a0c0 +QUIET_HI=a0c3
TEST_ARGS_ahead_kill             := $(ONE_CYCLE_MEMORY) +RESOLVE_MAX=8 +QUIET_LO=a200 +QUIET_HI=a2ff
TEST_ARGS_ahead_trap             := +KILL_PCT=0 +GNT_MAX=2 +LAT_MIN=4 +LAT_MAX=8 \
                                    +PMP_DENY0_LO=a040 +PMP_DENY0_HI=a07f +PMP_DENY1_LO=a143 \
                                    +PMP_DENY1_HI=a143 +QUIET_LO=a144 +QUIET_HI=a147 +CHECK_DENIED \
                                    +TRAP_QUIET=2
TEST_ARGS_ahead_stop             := $(ONE_CYCLE_MEMORY) +TRAP_QUIET=2
TEST_PROG_ahead_stop_half        := ahead_stop
TEST_ARGS_ahead_stop_half        := $(ONE_CYCLE_MEMORY) +HALF=2 +TRAP_QUIET=2
TEST_PROG_ahead_stop_slow        := ahead_stop
TEST_ARGS_ahead_stop_slow        := +KILL_PCT=0 +GNT_MAX=3 +GNT_ZERO_PCT=30 +LAT_MAX=6 +TRAP_QUIET=2

# Random stops, so that some land while a load waits on its write limit with
# words read ahead, and its restart element must not fall below its vstart
TEST_ARGS_ahead_halt             := $(ONE_CYCLE_MEMORY) +STOP_PCT=35 +STOP_DELAY=24 +TRAP_QUIET=2

# Streaming loads under the progress check of the work bound, width toggling
TEST_ARGS_ahead_bound            := $(ONE_CYCLE_MEMORY) +HALF=2

# One strobe for every error word of a load that completes, and none for a
# load that is removed
TEST_ARGS_ahead_bus_err          := $(ONE_CYCLE_MEMORY) +ERR_LO=a100 +ERR_HI=a10f +BUS_ERR_EXPECT=7
TEST_ARGS_ahead_bus_err_removed  := $(ONE_CYCLE_MEMORY) +ERR_LO=a100 +ERR_HI=a10f +BUS_ERR_EXPECT=8 \
                                    +TRAP_QUIET=2

# Kernels: at least 1.6 of the peak 2 FMAs per cycle
TEST_ARGS_gemm_fwd               := $(ONE_CYCLE_MEMORY) +CHECK_FMA=160
TEST_ARGS_gemm_bwd               := $(ONE_CYCLE_MEMORY) +CHECK_FMA=160

# Kernel outputs in the final memory $(1), bit for bit against SoftFloat
GEMM_REF                          = python3 dv/model/fp16/gemm_ref.py $(1) $(DV_BUILD)/gemm_$(1).elf \
                                    $(DV_BUILD)/gemm_$(1).hex $(2)
TEST_IMAGE_CHECK_gemm_fwd         = $(call GEMM_REF,fwd,$(1))
TEST_IMAGE_CHECK_gemm_bwd         = $(call GEMM_REF,bwd,$(1))

# The same kernels with stops while rows stream, and with the width toggling,
# for the progress check and the stop latency under the work bound
TEST_PROG_gemm_fwd_stop           := gemm_fwd
TEST_ARGS_gemm_fwd_stop           := $(ONE_CYCLE_MEMORY) +STOP_PCT=4
TEST_IMAGE_CHECK_gemm_fwd_stop     = $(call GEMM_REF,fwd,$(1))
TEST_PROG_gemm_bwd_half           := gemm_bwd
TEST_ARGS_gemm_bwd_half           := $(ONE_CYCLE_MEMORY) +HALF=2
TEST_IMAGE_CHECK_gemm_bwd_half     = $(call GEMM_REF,bwd,$(1))

# Forward progress: strided, indexed and unit-stride accesses of 128 elements
# with every element masked off and with one active element in 16 and in 64,
# under a stop every 40 and every 30 cycles after the core resumes
PROGRESS_TESTS                    := progress_strided_40 progress_strided_30 progress_strided_half \
                                     progress_indexed_40 progress_indexed_30 \
                                     progress_unit_40 progress_unit_30
TOP_TESTS                         += $(PROGRESS_TESTS)
TEST_PROG_progress_strided_40     := progress_strided
TEST_ARGS_progress_strided_40     := $(ONE_CYCLE_MEMORY) +STOP_EVERY=40
TEST_PROG_progress_strided_30     := progress_strided
TEST_ARGS_progress_strided_30     := $(ONE_CYCLE_MEMORY) +STOP_EVERY=30
TEST_PROG_progress_strided_half   := progress_strided
TEST_ARGS_progress_strided_half   := $(ONE_CYCLE_MEMORY) +STOP_EVERY=40 +HALF=1
TEST_PROG_progress_indexed_40     := progress_indexed
TEST_ARGS_progress_indexed_40     := $(ONE_CYCLE_MEMORY) +STOP_EVERY=40
TEST_PROG_progress_indexed_30     := progress_indexed
TEST_ARGS_progress_indexed_30     := $(ONE_CYCLE_MEMORY) +STOP_EVERY=30
TEST_PROG_progress_unit_40        := progress_unit
TEST_ARGS_progress_unit_40        := $(ONE_CYCLE_MEMORY) +STOP_EVERY=40
TEST_PROG_progress_unit_30        := progress_unit
TEST_ARGS_progress_unit_30        := $(ONE_CYCLE_MEMORY) +STOP_EVERY=30

.PHONY: test-progress
test-progress:
	@mkdir -p $(DV_BUILD)
	@$(MAKE) --no-print-directory -k $(addprefix test-top-,$(PROGRESS_TESTS)) 2>&1 | \
	  grep -v '^make' | tee $(DV_BUILD)/test-progress.log; \
	passed=$$(grep -c '^PASS ' $(DV_BUILD)/test-progress.log); \
	known=$$(grep -c '^KNOWN ' $(DV_BUILD)/test-progress.log); \
	failed=$$(( $(words $(PROGRESS_TESTS)) - passed - known )); \
	$(summary)

# =============================================================================
# Restarts from element zero under periodic stops
# =============================================================================

# Reductions, vcompress, viota, the mask scans and divide groups start again
# from the beginning after a stop, so each needs a stop-free interval of its
# own. Every class runs at LMUL 8 with the most elements, masked and unmasked,
# at full and at half width with one-cycle memory, under a stop every
# PROGRESS_RESTART_EVERY cycles after the core resumes. That interval is the
# worst that restart-sweep measured (198 cycles, vfredosum.vs) plus 22 cycles.
PROGRESS_RESTART_CLASSES          := redint fusum fosum fminmax compress iota scan div8 div16 div32
PROGRESS_RESTART_TESTS            := $(foreach c,$(PROGRESS_RESTART_CLASSES),progress_restart_$(c) \
                                       progress_restart_$(c)_half)
PROGRESS_RESTART_EVERY            := 220
PROGRESS_RESTART_ARGS             := $(ONE_CYCLE_MEMORY)
TOP_TESTS                         += $(PROGRESS_RESTART_TESTS)

$(foreach c,$(PROGRESS_RESTART_CLASSES), \
  $(eval TEST_ARGS_progress_restart_$(c) := $(PROGRESS_RESTART_ARGS) +STOP_EVERY=$(PROGRESS_RESTART_EVERY)) \
  $(eval TEST_PROG_progress_restart_$(c)_half := progress_restart_$(c)) \
  $(eval TEST_ARGS_progress_restart_$(c)_half := $(PROGRESS_RESTART_ARGS) +HALF=1 \
                                                 +STOP_EVERY=$(PROGRESS_RESTART_EVERY)))

.PHONY: test-progress-restart
test-progress-restart:
	@mkdir -p $(DV_BUILD)
	@$(MAKE) --no-print-directory -k $(addprefix test-top-,$(PROGRESS_RESTART_TESTS)) 2>&1 | \
	  grep -v '^make' | tee $(DV_BUILD)/test-progress-restart.log; \
	passed=$$(grep -c '^PASS ' $(DV_BUILD)/test-progress-restart.log); \
	known=$$(grep -c '^KNOWN ' $(DV_BUILD)/test-progress-restart.log); \
	failed=$$(( $(words $(PROGRESS_RESTART_TESTS)) - passed - known )); \
	$(summary)

# Smallest interval at which a test still finishes, by bisection between
# RESTART_SWEEP_MAX, which must finish, and zero, on every seed of TOP_SEEDS.
# A run that ends on anything but the watchdog is a wrong result and fails the
# sweep. The bisection assumes that a longer interval never hurts.
RESTART_SWEEP_MAX                 ?= 2000
RESTART_SWEEP_BUILD               := $(DV_BUILD)/restart-sweep

define restart_finishes
  log=$(RESTART_SWEEP_BUILD)/$*.seed$$seed.every$$1.log; \
  $(call TOP_SIM_CMD,$(DV_BUILD)/files.f,$$seed,+STOP_EVERY=$$1 $(subst +STOP_EVERY=$(PROGRESS_RESTART_EVERY),,\
    $(call top_opts,$*))) > $$log 2>&1; \
  if grep -q '^TEST PASSED' $$log; then return 0; fi; \
  if ! grep -q 'watchdog' $$log || [ $$(grep -c '^ERROR' $$log) -ne 1 ]; then \
    echo "$* seed $$seed: wrong result at an interval of $$1 cycles, see $$log"; wrong=1; \
  fi; \
  return 1
endef

restart-sweep-%: $(DV_BUILD)/files.f
	@mkdir -p $(RESTART_SWEEP_BUILD)
	@$(MAKE) --no-print-directory $(DV_BUILD)/$(call top_prog,$*).hex > $(RESTART_SWEEP_BUILD)/$*.build.log 2>&1
	@finishes() { $(restart_finishes); }; \
	wrong=0; \
	for seed in $(TOP_SEEDS); do \
	  if ! finishes $(RESTART_SWEEP_MAX); then \
	    echo "FIGURE restart-interval: $* seed $$seed: none up to $(RESTART_SWEEP_MAX) cycles"; wrong=1; continue; \
	  fi; \
	  low=0; high=$(RESTART_SWEEP_MAX); \
	  while [ $$(( high - low )) -gt 1 ]; do \
	    middle=$$(( (low + high) / 2 )); \
	    if finishes $$middle; then high=$$middle; else low=$$middle; fi; \
	  done; \
	  echo "FIGURE restart-interval: $* seed $$seed: $$high cycles"; \
	done; \
	[ $$wrong = 0 ]

.PHONY: restart-sweep
restart-sweep:
	@mkdir -p $(RESTART_SWEEP_BUILD)
	@$(MAKE) --no-print-directory -k $(addprefix restart-sweep-,$(PROGRESS_RESTART_TESTS)) 2>&1 | \
	  grep -v '^make' | tee $(RESTART_SWEEP_BUILD)/restart-sweep.log; \
	worst=$$(sed -n 's/^FIGURE restart-interval: .*: \([0-9]*\) cycles$$/\1/p' $(RESTART_SWEEP_BUILD)/restart-sweep.log | \
	  sort -n | tail -n 1); \
	echo "FIGURE restart-interval: worst $${worst:-none} cycles"; \
	! grep -q 'wrong result\|none up to' $(RESTART_SWEEP_BUILD)/restart-sweep.log

top_prog = $(if $(TEST_PROG_$(1)),$(TEST_PROG_$(1)),$(1))
top_opts = $(TEST_ARGS_$(1)) $(TOP_ARGS) +PROG=$(DV_BUILD)/$(call top_prog,$(1)).hex \
           $(if $(TEST_STATE_$(1)),$(call TOP_SIM_RANDOM_STATE,$$seed))

# =============================================================================
# Fast width changes
# =============================================================================

# A pattern of three changes of i_half_req, with the gaps of HALF_GAPS between
# them, at every offset of a window after the start of each block, with
# one-cycle memory and every resolve in the cycle after acceptance, so an
# offset always meets the same cycle of its block. HALF_COUNT is the number of
# width hints in the program. The random run adds bursts of changes 1 to 3
# cycles apart (HALF=3) to the default settings.
HALF_TOGGLE                      := $(ONE_CYCLE_MEMORY) +RESOLVE_MAX=0 +MAX_CYCLES=150000
HALF_TOGGLE_TESTS                := half_toggle_fma half_toggle_fma_21 half_toggle_fma_12 \
                                    half_toggle_mix half_toggle_mix_21 half_toggle_mix_12 \
                                    half_toggle_mix_random
TOP_TESTS                        += $(HALF_TOGGLE_TESTS)

TEST_ARGS_half_toggle_fma        := $(HALF_TOGGLE) +HALF_COUNT=192 +HALF_GAPS=1,1
TEST_PROG_half_toggle_fma_21     := half_toggle_fma
TEST_ARGS_half_toggle_fma_21     := $(HALF_TOGGLE) +HALF_COUNT=192 +HALF_GAPS=2,1
TEST_PROG_half_toggle_fma_12     := half_toggle_fma
TEST_ARGS_half_toggle_fma_12     := $(HALF_TOGGLE) +HALF_COUNT=192 +HALF_GAPS=1,2
TEST_ARGS_half_toggle_mix        := $(HALF_TOGGLE) +HALF_COUNT=220 +HALF_GAPS=1,1
TEST_PROG_half_toggle_mix_21     := half_toggle_mix
TEST_ARGS_half_toggle_mix_21     := $(HALF_TOGGLE) +HALF_COUNT=220 +HALF_GAPS=2,1
TEST_PROG_half_toggle_mix_12     := half_toggle_mix
TEST_ARGS_half_toggle_mix_12     := $(HALF_TOGGLE) +HALF_COUNT=220 +HALF_GAPS=1,2
TEST_PROG_half_toggle_mix_random := half_toggle_mix
TEST_ARGS_half_toggle_mix_random := +MAX_CYCLES=150000 +HALF=3 +HALF_COUNT=220 +HALF_GAPS=1,1

# =============================================================================
# Fault-only-first removal, commit of element-checked accesses, pending outputs
# =============================================================================

# Stop sweeps that remove a fault-only-first load, with vl and the other CSRs
# checked after every stop, and the same loads removed by traps and kills
FF_REMOVAL_TESTS                  := stop_ff_vl stop_ff_trim ff_removed
TOP_TESTS                         += $(FF_REMOVAL_TESTS)
STOP_SWEEP_TESTS                  += stop_ff_vl stop_ff_trim
FF_DENY                           := +PMP_DENY0_LO=a040 +PMP_DENY0_HI=a07f
TEST_ARGS_stop_ff_vl              := $(STOP_SWEEP) +STOP_COUNT=120
TEST_ARGS_stop_ff_trim            := $(STOP_SWEEP) +STOP_COUNT=81 $(FF_DENY)
TEST_ARGS_ff_removed              := $(ONE_CYCLE_MEMORY) +RESOLVE_MAX=0 $(FF_DENY)

# Stops around the commit of accesses whose range check fails on a masked-off
# element, so their active elements are checked one per cycle, under the
# 24-cycle stop latency of one-cycle memory
COMMIT_DENY                       := +PMP_DENY0_LO=a040 +PMP_DENY0_HI=a043
TOP_TESTS                         += stop_commit_ff stop_commit_access
STOP_SWEEP_TESTS                  += stop_commit_ff stop_commit_access
TEST_ARGS_stop_commit_ff          := $(STOP_SWEEP) +STOP_COUNT=212 $(COMMIT_DENY)
TEST_ARGS_stop_commit_access      := $(STOP_SWEEP) +STOP_COUNT=1272 $(COMMIT_DENY)

# Stop sweeps that remove a fault-only-first load trimmed at a misaligned element
TOP_TESTS                         += stop_ff_misalign stop_ff_misalign_half stop_ff_misalign_switch
STOP_SWEEP_TESTS                  += stop_ff_misalign stop_ff_misalign_half stop_ff_misalign_switch
TEST_ARGS_stop_ff_misalign        := $(STOP_SWEEP) +STOP_COUNT=81
TEST_PROG_stop_ff_misalign_half   := stop_ff_misalign
TEST_ARGS_stop_ff_misalign_half   := $(STOP_SWEEP) +STOP_COUNT=81 +HALF=1
TEST_PROG_stop_ff_misalign_switch := stop_ff_misalign
TEST_ARGS_stop_ff_misalign_switch := $(STOP_SWEEP) +STOP_COUNT=81 +STOP_HALF=1

# Illegal loads and stores resolved six cycles after acceptance, for the
# pending outputs up to their trap reports
TOP_TESTS                         += illegal_pending
TEST_ARGS_illegal_pending         := +RESOLVE_MIN=5 +RESOLVE_MAX=5 +KILL_PCT=0 +BUBBLE_PCT=0

# Unit-stride accesses at a misaligned base with no active body element, which
# make no range check, beside aligned and strided ones, which make one. Kills
# are left out because a removed access excuses the checks made after it.
TOP_TESTS                         += misaligned_masked
TEST_ARGS_misaligned_masked       := +KILL_PCT=0

# =============================================================================
# Known failures
# =============================================================================

KNOWN_FAILURES := dv/tests/known_failures.txt

# Prints the verdict of test $(1) from the shell variable ok and counts it in
# passed, failed or known. A listed test that fails prints KNOWN, so CI keeps
# counting FAIL lines only, and a listed test that passes says so.
define verdict
  listed=0; grep -q "^$(1)[[:space:]]" $(KNOWN_FAILURES) 2> /dev/null && listed=1; \
  if [ "$$ok" = 1 ] && [ $$listed = 1 ]; then \
    echo "PASS $(1) (listed in $(KNOWN_FAILURES), remove it there)"; passed=$$((passed + 1)); \
  elif [ "$$ok" = 1 ]; then \
    echo "PASS $(1)"; passed=$$((passed + 1)); \
  elif [ $$listed = 1 ]; then \
    echo "KNOWN $(1)"; known=$$((known + 1)); \
  else \
    echo "FAIL $(1)"; failed=$$((failed + 1)); \
  fi;
endef

# Closing count of a runner
define summary
  if [ $$known -gt 0 ]; then echo "$$known known failures"; fi; \
  echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

# =============================================================================
# Targets
# =============================================================================

.PHONY: test-top test-top-vl

# One test on every seed of TOP_SEEDS, logs in $(DV_BUILD)
test-top-%: $(DV_BUILD)/files.f
	@passed=0; failed=0; known=0; ok=1; seeds="$(TOP_SEEDS)"; \
	if ! $(MAKE) --no-print-directory $(DV_BUILD)/$(call top_prog,$*).hex > $(DV_BUILD)/$*.build.log 2>&1; then \
	  ok=0; seeds=; \
	fi; \
	for seed in $$seeds; do \
	  log=$(DV_BUILD)/$*.seed$$seed.log; image=$(DV_BUILD)/$*.seed$$seed.image; rm -f $$image; \
	  if $(call TOP_SIM_CMD,$(DV_BUILD)/files.f,$$seed,$(call top_opts,$*) \
	       $(if $(TEST_IMAGE_CHECK_$*),+IMAGE_OUT=$$image)) > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log; then :; else ok=0; fi; \
	  $(if $(TEST_IMAGE_CHECK_$*),$(call TEST_IMAGE_CHECK_$*,$$image) >> $$log 2>&1 || ok=0;) \
	  grep '^FIGURE' $$log | sed "s/^/$* seed $$seed: /" || true; \
	done; \
	$(call verdict,$*) [ $$failed -eq 0 ]

test-top:
	@mkdir -p $(DV_BUILD)
	@$(MAKE) --no-print-directory -k $(addprefix test-top-,$(TOP_TESTS)) 2>&1 | \
	  grep -v '^make' | tee $(DV_BUILD)/test-top.log; \
	passed=$$(grep -c '^PASS ' $(DV_BUILD)/test-top.log); \
	known=$$(grep -c '^KNOWN ' $(DV_BUILD)/test-top.log); \
	failed=$$(( $(words $(TOP_TESTS)) - passed - known )); \
	$(summary)

# The stop sweeps alone
.PHONY: test-stop-sweep
test-stop-sweep:
	@mkdir -p $(DV_BUILD)
	@$(MAKE) --no-print-directory -k $(addprefix test-top-,$(STOP_SWEEP_TESTS)) 2>&1 | \
	  grep -v '^make' | tee $(DV_BUILD)/test-stop-sweep.log; \
	passed=$$(grep -c '^PASS ' $(DV_BUILD)/test-stop-sweep.log); \
	known=$$(grep -c '^KNOWN ' $(DV_BUILD)/test-stop-sweep.log); \
	failed=$$(( $(words $(STOP_SWEEP_TESTS)) - passed - known )); \
	$(summary)

# Same tests on Verilator (one build, first seed), for coverage runs
VL_BUILD := $(DV_BUILD)/verilator

$(VL_BUILD)/chv_tb_top: $(DV_BUILD)/files.f
	$(call TOP_VL_BUILD_CMD,$(DV_BUILD)/files.f,$(VL_BUILD),$(TOP_VL_OPTIONS))

VL_TESTS := $(filter-out %_random_state,$(TOP_TESTS))

test-top-vl: $(VL_BUILD)/chv_tb_top $(foreach t,$(VL_TESTS),$(DV_BUILD)/$(call top_prog,$(t)).hex)
	@passed=0; failed=0; known=0; \
	$(foreach t,$(VL_TESTS), \
	  ok=0; \
	  if $(call TOP_VL_RUN_CMD,$(VL_BUILD),$(firstword $(TOP_SEEDS)),$(TEST_ARGS_$(t)) $(TOP_ARGS) \
	        +PROG=$(DV_BUILD)/$(call top_prog,$(t)).hex) > $(DV_BUILD)/$(t).vl.log 2>&1 && \
	     grep -q '^TEST PASSED' $(DV_BUILD)/$(t).vl.log; then ok=1; fi; \
	  grep '^FIGURE' $(DV_BUILD)/$(t).vl.log | sed "s/^/$(t): /" || true; \
	  $(call verdict,$(t))) \
	$(summary)

# =============================================================================
# Random programs and reference-simulator comparison
# =============================================================================

# Directed programs that run unchanged on the reference simulator. The others
# need testbench hints with an effect (kills, resets), PMP or error regions,
# arithmetic from a nonzero vstart, which the reference simulator refuses,
# FP16, which it runs without, or segment accesses, which it executes and this
# release traps.
DV_PROGRAMS := add_basic chain sew_chain widen_overlap mem_order stream \
               int_sew8 int_sew16 int_sew32 fixp_vxrm mul_div fir decimate
DV_PROG_HEX  = $(DV_BUILD)/$(1).hex

TB_FILE_LIST := $(DV_BUILD)/files.f
TB_RUN_SEED  := 1
TB_RUN_ARGS  := $(TOP_ARGS) +HALF=2

test-random: $(DV_BUILD)/files.f
test-spike: $(DV_BUILD)/files.f $(foreach p,$(DV_PROGRAMS),$(call DV_PROG_HEX,$(p)))

-include dv/gen/gen.mk
