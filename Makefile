# =============================================================================
# Makefile : lint, tests and elaboration of Chimayo-VPU
# =============================================================================

BUILD    := build
RTL_LIST := rtl/chv.f
TOP      := chv_top

include tools/tools.mk
-include dv/dv.mk

.PHONY: all lint lint-verilator lint-slang elab test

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

lint: lint-verilator lint-slang

lint-verilator:
	$(call check,lint-verilator,verilator --lint-only -Wall --top-module $(TOP) rtl/chv.vlt -F $(RTL_LIST))

lint-slang:
	$(call check,lint-slang,slang --top $(TOP) --error-limit 50 -Weverything -Wno-unused -F $(RTL_LIST))

# =============================================================================
# Elaboration by synthesis
# =============================================================================

elab:
	$(call check,elab,$(ELAB_CMD))

# =============================================================================
# Tests
# =============================================================================

test: test-unit test-top test-random

UNIT_RTL := rtl/chv_pkg.sv rtl/chv_ram_2r1w.sv rtl/chv_vrf_bank.sv rtl/chv_vrf.sv

.PHONY: test-unit test-unit-vrf test-unit-lsu test-unit-alu

test-unit: test-unit-vrf test-unit-lsu test-unit-alu

test-unit-vrf:
	$(call check,test-unit-vrf,$(call UNIT_SIM_CMD,chv_vrf_tb,$(UNIT_RTL) dv/unit/chv_vrf_tb.sv))

LSU_RTL := rtl/chv_pkg.sv rtl/chv_fifo.sv rtl/chv_lsu_addr.sv rtl/chv_lsu_data.sv rtl/chv_lsu.sv

test-unit-lsu:
	$(call check,test-unit-lsu,$(call UNIT_SIM_CMD,chv_lsu_tb,$(LSU_RTL) dv/unit/chv_lsu_tb.sv))

ALU_RTL := rtl/chv_pkg.sv rtl/chv_alu_pkg.sv rtl/chv_alu_slice.sv rtl/chv_alu_shift.sv rtl/chv_alu_red.sv rtl/chv_alu.sv

test-unit-alu:
	$(call check,test-unit-alu,$(call UNIT_SIM_CMD,chv_alu_tb,$(ALU_RTL) dv/unit/chv_alu_tb.sv))
