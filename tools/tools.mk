# =============================================================================
# tools.mk : command lines of the team's proprietary tools
# =============================================================================

# Elaboration check: refuses latches, combinational loops, undriven and
# multiply driven nets
ELAB_CMD = gatesyn lint --top chv_top --rules chip --no-latches -F rtl/chv.f

TOOL_VERSIONS_CMD = gatesyn --version; poppy --version

# Unit testbench run: $(1) is the testbench top, $(2) its source files
UNIT_SIM_CMD = poppy sim $(2) --top $(1) --seed 1
