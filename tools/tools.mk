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

# =============================================================================
# Layout by laypnr in the stock OpenROAD flow, on the netlist of synth
# =============================================================================

PNR_BUILD   ?= $(BUILD)/pnr
PNR_RESULTS  = $(PNR_BUILD)/results/asap7/chv_top/base
PNR_NETLIST ?= $(SYN_BUILD)/chv_top.v

PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_BUILD) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_BUILD)) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) OPENROAD_EXE=$(shell command -v laypnr)

.PHONY: pnr pnr-layout pnr-check

# Synthesis, layout, report check, equivalence and netlist simulation. A
# failing step does not stop the ones after it, so that one run reports all.
pnr:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory synth || status=1; \
	if [ $$status = 0 ]; then \
	  $(MAKE) --no-print-directory -k pnr-layout pnr-check pnr-eqcheck gls || status=1; \
	fi; \
	echo "pnr_seconds $$(( $$(date +%s) - start ))"; \
	if [ $$status = 0 ]; then echo "PASS pnr"; else echo "FAIL pnr"; exit 1; fi

# The flow's results of an earlier netlist are removed first, because the
# flow would otherwise keep stages older than the new netlist
pnr-layout:
	@rm -rf $(PNR_BUILD)/results $(PNR_BUILD)/logs $(PNR_BUILD)/reports $(PNR_BUILD)/objects
	@mkdir -p $(PNR_BUILD)
	@start=$$(date +%s); \
	if $(PNR_FLOW) finish > $(PNR_BUILD)/flow.log 2>&1; then status=PASS; else status=FAIL; fi; \
	echo "layout_seconds $$(( $$(date +%s) - start ))" > $(PNR_BUILD)/runtime.txt; \
	cat $(PNR_BUILD)/runtime.txt; \
	if [ $$status = FAIL ]; then tail -n 30 $(PNR_BUILD)/flow.log; fi; \
	echo "$$status pnr-layout"; [ $$status = PASS ]

pnr-check:
	@if sh syn/layout_report.sh $(PNR_BUILD) > $(PNR_BUILD)/layout_report.txt 2>&1; then \
	  cat $(PNR_BUILD)/layout_report.txt; echo "PASS pnr-check"; \
	else \
	  cat $(PNR_BUILD)/layout_report.txt; echo "FAIL pnr-check"; exit 1; \
	fi

# =============================================================================
# Netlist simulation by poppy, from X with the ASAP7 cell models
# =============================================================================

GLS_BUILD   ?= $(BUILD)/gls
GLS_NETLIST ?= $(SYN_BUILD)/chv_top.v
GLS_TEST    ?= add_basic
GLS_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GLS_PKGS     = $(addprefix $(CURDIR)/rtl/,$(filter %_pkg.sv,$(shell cat $(RTL_LIST))))
GLS_TB       = $(filter-out formal/%,$(TB_SOURCES))

.PHONY: gls gls-test gls-reset

$(GLS_BUILD)/files.f: $(RTL_LIST) tools/tools.mk
	@mkdir -p $(@D)
	@{ echo "+define+CHV_NETLIST"; \
	   for d in $(TB_DEFINES); do echo "+define+$$d"; done; \
	   echo "+incdir+$(CURDIR)/dv/model"; \
	   echo "+incdir+$(CURDIR)/dv/gen"; \
	   echo "+incdir+$(CURDIR)/dv/tb"; \
	   for f in $(GLS_PKGS); do echo "$$f"; done; \
	   for f in $(GLS_CELLS); do echo "-v $$f"; done; \
	   echo "$(abspath $(GLS_NETLIST))"; } > $@

GLS_SIM = poppy sim --cache $(SIM_CACHE) -f $(GLS_BUILD)/files.f --timescale 1ns/1ps -nospecify --seed 1

gls: gls-test gls-reset

gls-test: $(GLS_BUILD)/files.f $(BUILD)/dv/$(GLS_TEST).hex
	@if $(GLS_SIM) --top chv_tb_top $(addprefix $(CURDIR)/,$(GLS_TB)) \
	      $(TEST_ARGS_$(GLS_TEST)) $(TOP_ARGS) +PROG=$(DV_BUILD)/$(GLS_TEST).hex \
	      > $(GLS_BUILD)/$(GLS_TEST).log 2>&1 && grep -q '^TEST PASSED' $(GLS_BUILD)/$(GLS_TEST).log; then \
	  echo "PASS gls-$(GLS_TEST)"; \
	else \
	  tail -n 20 $(GLS_BUILD)/$(GLS_TEST).log; echo "FAIL gls-$(GLS_TEST)"; exit 1; \
	fi

gls-reset: $(GLS_BUILD)/files.f
	@if $(GLS_SIM) --top chv_gls_reset_tb $(CURDIR)/dv/gls/chv_gls_reset_tb.sv $(GLS_RESET_ARGS) \
	      > $(GLS_BUILD)/reset.log 2>&1 && grep -q '^RESET CHECK PASSED' $(GLS_BUILD)/reset.log; then \
	  echo "PASS gls-reset"; \
	else \
	  tail -n 20 $(GLS_BUILD)/reset.log; echo "FAIL gls-reset"; exit 1; \
	fi

# =============================================================================
# Equivalence of the routed netlist and the RTL by eqcheck
# =============================================================================

EQ_BUILD   ?= $(BUILD)/eq
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQ_LIBS     = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)

.PHONY: pnr-eqcheck

# The checker takes its inputs one folder below the folder it runs in. The
# reference holds x where an index passes the end of a word (the findings list
# them), so those bits are left free with golden_x: dont_care.
pnr-eqcheck:
	@rm -rf $(EQ_BUILD)
	@mkdir -p $(EQ_BUILD)/in
	@gatesyn ref --top chv_top --ignore-assertions -o $(EQ_BUILD)/in/ref.v \
	  --findings $(EQ_BUILD)/in/findings.txt $(addprefix rtl/,$(shell cat $(RTL_LIST))) \
	  > $(EQ_BUILD)/ref.log 2>&1 || { tail -n 20 $(EQ_BUILD)/ref.log; echo "FAIL pnr-eqcheck"; exit 1; }
	@cp $(EQ_NETLIST) $(EQ_BUILD)/in/net.v
	@cp -r $(SYN_BUILD)/stages $(EQ_BUILD)/in/stages
	@for lib in $(EQ_LIBS); do \
	  case $$lib in *.gz) zcat $$lib > $(EQ_BUILD)/in/$$(basename $$lib .gz) ;; *) cp $$lib $(EQ_BUILD)/in/ ;; esac; \
	done
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: 'chv_top'"; \
	   echo "verilog_design2_top: 'chv_top'"; \
	   echo "liberty_files: [$$(cd $(EQ_BUILD) && ls in/*.lib | sed "s/.*/'&'/" | paste -sd, -)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: dont_care"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['i_clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "report_json: 'report.json'"; \
	   echo "budget_wall_s: 3600"; } > $(EQ_BUILD)/job.yaml
	@cd $(EQ_BUILD) && { eqcheck --config job.yaml > eqcheck.log 2>&1; rc=$$?; \
	echo "eqcheck_exit $$rc" > result.txt; tail -n 5 eqcheck.log; \
	if [ $$rc -eq 0 ]; then echo "PASS pnr-eqcheck"; else echo "FAIL pnr-eqcheck (exit $$rc)"; exit 1; fi; }
