# =============================================================================
# Makefile : lint, tests and elaboration of Chimayo-VPU
# =============================================================================

BUILD    := build
RTL_DIR  := rtl
RTL_LIST := $(RTL_DIR)/chv.f
TOP      := chv_top

include tools/tools.mk
-include dv/dv.mk
-include dv/coverage.mk
include formal/formal.mk

.PHONY: all lint lint-verilator lint-slang lint-format format elab test

all: lint test elab

# Runs a command as one named check, keeping its log in $(BUILD)
define check
	@mkdir -p $(BUILD)
	@if $(2) > $(BUILD)/$(1).log 2>&1; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 40 $(BUILD)/$(1).log; echo "FAIL $(1)"; exit 1; \
	fi
endef

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(call check,lint-verilator,verilator --lint-only -Wall --top-module $(TOP) rtl/chv.vlt -F $(RTL_LIST))

# Warning classes left off, with their reasons:
#   unused             unused signals are checked by Verilator -Wall, with waivers in chv.vlt
#   useless-cast       casts to named widths that equal the operand width in this geometry,
#                      kept so that other geometries elaborate
#   case-enum-explicit decoders over wide enumerations name the values they handle and leave
#                      the others to a default
#   empty-output-connection
#                      outputs of a shared module that an instance does not need are left
#                      open by name, as waived for Verilator in chv.vlt
SLANG_WAIVED := -Wno-unused -Wno-useless-cast -Wno-case-enum-explicit -Wno-empty-output-connection

lint-slang:
	$(call check,lint-slang,slang --top $(TOP) --error-limit 50 -Weverything $(SLANG_WAIVED) -F $(RTL_LIST))

# Formatting by Verible with the settings in .verible-format. The check lists
# every file of the RTL list that the formatter would change. Assertion
# sections are bracketed by verilog_format: off and on, because the formatter
# breaks property expressions apart at their calls.
FORMAT_FLAGS := .verible-format
RTL_FILES     = $(addprefix $(RTL_DIR)/,$(filter %.sv,$(shell cat $(RTL_LIST))))

lint-format:
	$(call check,lint-format,sh -c 'bad=0; for f in $(RTL_FILES); do \
	  verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify $$f > /dev/null 2>&1 \
	  || { echo "not formatted: $$f"; bad=1; }; done; exit $$bad')

format:
	@for f in $(RTL_FILES); do verible-verilog-format --flagfile=$(FORMAT_FLAGS) --inplace $$f; done

# =============================================================================
# Elaboration by synthesis
# =============================================================================

elab:
	$(call check,elab,$(ELAB_CMD))

# =============================================================================
# Tests
# =============================================================================

test: test-unit test-top test-random test-spike

UNIT_RTL := $(addprefix $(RTL_DIR)/,chv_pkg.sv chv_ram_2r1w.sv chv_vrf_bank.sv chv_vrf.sv)

.PHONY: test-unit test-unit-vrf test-unit-lsu test-unit-alu test-unit-mul test-unit-fpu test-unit-perm test-model-fp16 test-unit-seq
.PHONY: test-unit-bound

test-unit: test-unit-vrf test-unit-lsu test-unit-alu test-unit-seq test-unit-mul test-unit-fpu test-unit-perm test-model-fp16
test-unit: test-unit-bound

test-unit-vrf:
	$(call check,test-unit-vrf,$(call UNIT_SIM_CMD,chv_vrf_tb,$(UNIT_RTL) dv/unit/chv_vrf_tb.sv))

LSU_RTL := $(addprefix $(RTL_DIR)/,chv_pkg.sv chv_lsu_pkg.sv chv_lsu_queue.sv chv_lsu_check.sv chv_lsu_elem.sv chv_lsu_write.sv chv_lsu_word_check.sv chv_lsu_addr.sv \
             chv_lsu_data.sv chv_lsu.sv)

test-unit-lsu:
	$(call check,test-unit-lsu,$(call UNIT_SIM_CMD,chv_lsu_tb,$(LSU_RTL) dv/unit/chv_lsu_tb.sv))

ALU_RTL := $(addprefix $(RTL_DIR)/,chv_pkg.sv chv_unit_pkg.sv chv_alu_pkg.sv chv_alu_slice.sv chv_alu_shift.sv \
             chv_alu_red.sv chv_unit_prefix.sv chv_unit_halt.sv chv_unit_events.sv chv_write_queue.sv chv_alu_exec.sv \
             chv_alu.sv)

test-unit-alu:
	$(call check,test-unit-alu,$(call UNIT_SIM_CMD,chv_alu_tb,$(ALU_RTL) +incdir+dv/unit dv/unit/chv_alu_tb.sv))

SEQ_RTL := $(addprefix $(RTL_DIR)/,chv_pkg.sv chv_seq_work.sv chv_seq_halt.sv chv_seq_limits.sv chv_sequencer.sv) formal/chv_seq_props.sv formal/chv_seq_bind.sv

test-unit-seq:
	$(call check,test-unit-seq,$(call UNIT_SIM_CMD,chv_sequencer_tb,$(SEQ_RTL) dv/unit/chv_sequencer_tb.sv))

# =============================================================================
# Mutants
# =============================================================================

# Units whose own tests pass; the others join when theirs do
MUTANT_UNITS := decode issue seq vrf lsu alu mul fpu perm

# Top-level programs from a two-state random start, for the decoder and issue
# mutants. The four-state runs stop on a decoder check that fires in reset.
TEST_PROG_illegal_random_state      := illegal
TEST_STATE_illegal_random_state     := random
TEST_PROG_kill_config_random_state  := kill_config
TEST_STATE_kill_config_random_state := random
TEST_PROG_fixp_vxrm_random_state    := fixp_vxrm
TEST_STATE_fixp_vxrm_random_state   := random
TEST_PROG_setvl_flags_random_state  := setvl_flags
TEST_STATE_setvl_flags_random_state := random
TEST_PROG_pmp_vstart_random_state   := pmp_vstart
TEST_STATE_pmp_vstart_random_state  := random
TEST_ARGS_pmp_vstart_random_state   := +PMP_DENY0_LO=a040 +PMP_DENY0_HI=a07f

.PHONY: mutants

mutants:
	@mkdir -p $(BUILD)
	@sh mutants/run.sh $(MUTANT_UNITS) > $(BUILD)/mutants.log 2>&1; \
	awk '$$1 == "KILLED" { print "PASS mutant-" $$2; next } \
	     $$1 == "EQUIVALENT" { print "PASS mutant-" $$2 " (equivalent)"; next } \
	     $$3 == "waived" { print "KNOWN mutant-" $$2 " (waived)"; next } \
	     { print "FAIL mutant-" $$2 " (" tolower($$1) ")"; failed = 1 } \
	     END { exit failed }' $(BUILD)/mutants.log

MUL_RTL := $(addprefix $(RTL_DIR)/,chv_pkg.sv chv_unit_pkg.sv chv_mul_pkg.sv chv_mul_slice.sv chv_mul_acc.sv \
             chv_mul_round.sv chv_div.sv chv_mul_beat.sv chv_mul_queue.sv chv_unit_prefix.sv chv_unit_halt.sv \
             chv_unit_events.sv chv_mul.sv)

test-unit-mul:
	$(call check,test-unit-mul,$(call UNIT_SIM_CMD,chv_mul_tb,$(MUL_RTL) +incdir+dv/unit dv/unit/chv_mul_tb.sv))

FPU_RTL := $(addprefix $(RTL_DIR)/,chv_pkg.sv chv_fpu_pkg.sv chv_fpu_out.sv chv_fma16.sv chv_fpu_cmp.sv chv_fpu_cvt.sv \
             chv_fpu_red.sv chv_unit_prefix.sv chv_fpu_wb.sv chv_fpu_opnd.sv chv_unit_halt.sv chv_fpu.sv)
FPU_VECTORS := $(BUILD)/unit/fp16_vectors.txt

$(FPU_VECTORS): dv/unit/fp16/gen_vectors.py
	@mkdir -p $(@D)
	python3 dv/unit/fp16/gen_vectors.py --seed 1 --count 12 --out $@

test-unit-fpu: $(FPU_VECTORS)
	$(call check,test-unit-fpu,$(call UNIT_SIM_CMD,chv_fpu_tb,$(FPU_RTL) dv/unit/chv_fpu_tb.sv +VECTORS=$(FPU_VECTORS)))

# Files of the integer unit that the multiplier and the FP16 unit share
UNIT_SHARED := chv_unit_pkg.sv chv_unit_prefix.sv chv_unit_halt.sv chv_unit_events.sv

# The integer unit, the multiplier and the FP16 unit behind the sequencer,
# with the progress check of the work bound
BOUND_RTL := $(addprefix $(RTL_DIR)/,chv_decode_pkg.sv chv_decode_rows.sv chv_decode_table.sv chv_decode.sv \
               chv_seq_work.sv chv_seq_halt.sv chv_seq_limits.sv chv_sequencer.sv) formal/chv_seq_props.sv formal/chv_seq_bind.sv

test-unit-bound:
	$(call check,test-unit-bound,$(call UNIT_SIM_CMD,chv_bound_tb,+define+CHV_SEQ_PROGRESS $(ALU_RTL) \
	  $(filter-out $(addprefix $(RTL_DIR)/,chv_pkg.sv $(UNIT_SHARED)),$(MUL_RTL)) \
	  $(filter-out $(addprefix $(RTL_DIR)/,chv_pkg.sv $(UNIT_SHARED)),$(FPU_RTL)) $(BOUND_RTL) dv/unit/chv_bound_tb.sv))

PERM_RTL := $(addprefix $(RTL_DIR)/,chv_pkg.sv chv_unit_pkg.sv chv_permute_pkg.sv chv_unit_prefix.sv chv_unit_halt.sv \
              chv_unit_events.sv chv_write_queue.sv chv_permute_decode.sv chv_permute_exec.sv chv_permute.sv)

test-unit-perm:
	$(call check,test-unit-perm,$(call UNIT_SIM_CMD,chv_permute_tb,$(PERM_RTL) +incdir+dv/unit dv/unit/chv_permute_tb.sv))

MODEL_FP16_VECTORS := $(BUILD)/model/fp16.vec

$(MODEL_FP16_VECTORS): dv/model/fp16/gen_vectors.py
	@mkdir -p $(@D)
	python3 dv/model/fp16/gen_vectors.py --out $@ --seed 1

test-model-fp16: $(MODEL_FP16_VECTORS)
	$(call check,test-model-fp16,$(call UNIT_SIM_CMD,chv_fp16_check,+incdir+dv/model dv/model/chv_ref_pkg.sv dv/model/chv_fp16_check.sv +VECTORS=$(MODEL_FP16_VECTORS)))
