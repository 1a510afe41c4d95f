# =============================================================================
# sim.mk : top-level testbench command lines for the simulator
# =============================================================================

ifndef CHV_SIM_MK
CHV_SIM_MK := 1

SIM_CACHE ?= $(BUILD)/sim-cache

# Simulation run: $(1) file list, $(2) seed, $(3) options and plusargs
TOP_SIM_CMD = poppy sim --cache $(SIM_CACHE) -f $(1) --top chv_tb_top --timescale 1ns/1ps --seed $(2) $(3)

# Testbench run with the settings of the includer (TB_FILE_LIST, TB_RUN_SEED,
# TB_RUN_ARGS) and the extra plusargs $(1), which take precedence
TB_RUN = $(call TOP_SIM_CMD,$(TB_FILE_LIST),$(TB_RUN_SEED),$(1) $(TB_RUN_ARGS))

# Random start state of the design under test, seeded by $(1)
TOP_SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module chv_top

# Verilator build of the same testbench: $(1) file list, $(2) build folder,
# $(3) extra options
TOP_VL_BUILD_CMD = verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 0 \
  --top-module chv_tb_top -f $(1) -Mdir $(2) -o chv_tb_top $(3)

# Verilator run: $(1) build folder, $(2) seed, $(3) plusargs
TOP_VL_RUN_CMD = $(1)/chv_tb_top +verilator+seed+$(2) $(3)

endif
