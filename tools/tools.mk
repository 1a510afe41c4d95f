# =============================================================================
# tools.mk : command lines of the team's proprietary tools
# =============================================================================

# Elaboration check: refuses latches, combinational loops, undriven and
# multiply driven nets
ELAB_CMD = gatesyn lint --top chv_top --rules chip --no-latches -F rtl/chv.f

TOOL_VERSIONS_CMD = gatesyn --version; poppy --version

# Unit testbench run: $(1) is the testbench top, $(2) its source files
UNIT_SIM_CMD = poppy sim $(2) --top $(1) --seed 1

# Synthesis of the whole design at the slow corner, 1876 ps
SYN_BUILD ?= $(BUILD)/syn

.PHONY: synth

synth:
	@mkdir -p $(SYN_BUILD)
	@if ! gatesyn tools/synth.tcl $(SYN_BUILD) > $(SYN_BUILD)/synth.log 2>&1; then \
	  tail -n 20 $(SYN_BUILD)/synth.log; echo "FAIL synth"; exit 1; \
	fi
	@if sh tools/synth_summary.sh $(SYN_BUILD); then echo "PASS synth"; else echo "FAIL synth"; exit 1; fi
