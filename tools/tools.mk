# Commands of the synthesis and simulation tools, kept apart so the flow can change tools

GATESYN ?= gatesyn
SIMULATOR ?= poppy

# Refuse to run without the tools the checks call
tools-check:
	@for tool in verilator slang yosys eqy $(SIMULATOR) $(GATESYN); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "tools-check: $$tool is not installed, so the checks cannot run" >&2; exit 1; }; \
	done

# Elaborate each build and refuse latches, loops, undriven and multiply driven nets
elab:
	@for build in $(BUILDS); do \
	  echo "elab: ACO_BUILD=$$build"; \
	  $(GATESYN) lint --top $(TOP) -G ACO_BUILD=$$build --rules chip --no-latches \
	    --ours syn/macro_ports.v --empty-blackboxes -I rtl -F $(RTL_LIST) || exit 1; \
	done

# Synthesis of both builds on the ASAP7 slow corner, RVT cells and then the macros
FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    := $(addprefix $(ASAP7_LIB_DIR)/, \
                   asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   fakeram7_256x32.lib \
                   fakeram7_256x34.lib \
                   fakeram_512x8.lib \
                   fakeram_256x64.lib \
                   fakeram7_128x64.lib \
                   fakeram7_64x25.lib)
SYNTH_DIR     := build/synth
SYNTH_SDC     := syn/$(TOP).sdc

.PHONY: synth $(addprefix synth-aco,$(BUILDS))

synth: $(addprefix synth-aco,$(BUILDS))
	@for build in $(BUILDS); do \
	  echo "synth: ACO_BUILD=$$build"; \
	  cat $(SYNTH_DIR)/aco$$build/units.rpt; \
	done

$(addprefix synth-aco,$(BUILDS)): synth-aco%:
	@mkdir -p $(SYNTH_DIR)/aco$*
	@echo "synth: ACO_BUILD=$* started, log in $(SYNTH_DIR)/aco$*/synth.log"
	@$(GATESYN) tools/synth.tcl top=$(TOP) files=$(RTL_LIST) sdc=$(SYNTH_SDC) \
	  out=$(SYNTH_DIR)/aco$* param=ACO_BUILD=$* threads=$(JOBS) libs="$(SYNTH_LIBS)" \
	  > $(SYNTH_DIR)/aco$*/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/aco$*/synth.log; exit 1; }
	@grep -h "FLOW-04[0-2]" $(SYNTH_DIR)/aco$*/synth.log

# Synthesis and layout of one unit through the stock flow, settings in syn/config.mk
LAYPNR     ?= $(shell command -v laypnr)
UNIT       ?= pvl_demapper
UNIT_PARAM ?=
UNIT_NAME   = $(UNIT)$(subst =,,$(addprefix _,$(UNIT_PARAM)))
PNR_DIR    := build/pnr

.PHONY: synth-unit pnr-unit pnr

synth-unit:
	@mkdir -p $(SYNTH_DIR)/$(UNIT_NAME)
	@echo "synth: $(UNIT_NAME) started, log in $(SYNTH_DIR)/$(UNIT_NAME)/synth.log"
	@python3 tools/pnr_check.py --pnr-dir $(PNR_DIR) --stamp $(SYNTH_DIR)/$(UNIT_NAME)
	@$(GATESYN) tools/synth.tcl top=$(UNIT) files=$(RTL_LIST) sdc=$(SYNTH_SDC) units=0 \
	  out=$(SYNTH_DIR)/$(UNIT_NAME) $(if $(UNIT_PARAM),param=$(UNIT_PARAM)) threads=$(JOBS) libs="$(SYNTH_LIBS)" \
	  > $(SYNTH_DIR)/$(UNIT_NAME)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/$(UNIT_NAME)/synth.log; exit 1; }
	@grep -h "FLOW-04[0-2]" $(SYNTH_DIR)/$(UNIT_NAME)/synth.log

# Lay out one unit, write the sign-off report from the final step and check it.
# The stock flow runs as a make of its own, without the options and variables
# of this one, because it breaks under -j and -k.
pnr-unit: synth-unit
	@rm -rf $(PNR_DIR)/$(UNIT_NAME)
	@mkdir -p $(PNR_DIR)/$(UNIT_NAME)
	@echo "pnr: $(UNIT_NAME) started, log in $(PNR_DIR)/$(UNIT_NAME)/flow.log"
	@MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(UNIT) OPENROAD_EXE=$(LAYPNR) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(UNIT_NAME) NUM_CORES=$(JOBS) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$(UNIT_NAME)/$(UNIT).v \
	  POST_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_report.tcl \
	  > $(PNR_DIR)/$(UNIT_NAME)/flow.log 2>&1 || { tail -20 $(PNR_DIR)/$(UNIT_NAME)/flow.log; exit 1; }
	@python3 tools/pnr_check.py --pnr-dir $(PNR_DIR) --record $(UNIT_NAME)

# Every unit layout, smallest first, two at a time on three cores each, then
# the ACO build of the units that take ACO_BUILD
PNR_UNITS     := pvl_sco pvl_gap_hold pvl_dc_bias pvl_sample_buffer pvl_seq pvl_resampler pvl_led_lut pvl_afe_front \
                 pvl_llr_out pvl_regs pvl_eq_track pvl_detect pvl_demapper pvl_stats_report pvl_equalizer pvl_fft pvl_chest
PNR_ACO_UNITS := pvl_seq pvl_afe_front pvl_regs pvl_detect pvl_demapper pvl_stats_report pvl_equalizer pvl_chest
PNR_LAYOUTS   := $(PNR_UNITS) $(addsuffix _ACO_BUILD1,$(PNR_ACO_UNITS))
PNR_PARALLEL  ?= 2
PNR_CORES     ?= 3

# Export the committed tree into build/ and lay it out there, so edits made
# during the hours of the run do not reach it and every figure has its commit
PNR_TREE = build/tree_$(shell git rev-parse --short HEAD)

.PHONY: pnr-export

pnr-export:
	@rm -rf $(PNR_TREE) && mkdir -p $(PNR_TREE)
	@git archive HEAD | tar -x -C $(PNR_TREE)
	@git rev-parse --short HEAD > $(PNR_TREE)/rtl_commit
	@echo "pnr: exported $$(cat $(PNR_TREE)/rtl_commit) into $(PNR_TREE), run make pnr there"

pnr:
	@-nice -n 10 $(MAKE) --no-print-directory -k -j $(PNR_PARALLEL) $(addprefix pnr-layout-,$(PNR_LAYOUTS))
	@python3 tools/pnr_check.py --pnr-dir $(PNR_DIR) $(PNR_LAYOUTS)

pnr-layout-%:
	@-$(MAKE) --no-print-directory pnr-unit UNIT=$(patsubst %_ACO_BUILD1,%,$*) \
	  UNIT_PARAM=$(if $(filter %_ACO_BUILD1,$*),ACO_BUILD=1) JOBS=$(PNR_CORES)

# Netlist simulation and equivalence of one unit, outside continuous integration
TEST ?=
NETLIST_PARAMS = $(if $(UNIT_PARAM),--param $(UNIT_PARAM))

.PHONY: netlist-sim equiv

netlist-sim: synth-unit
	@test -n "$(TEST)" || { echo "netlist-sim: name a unit test, as in TEST=sco_loop" >&2; exit 1; }
	@python3 tools/netlist_sim.py --unit $(UNIT) --test $(TEST) $(NETLIST_PARAMS) --libs "$(SYNTH_LIBS)" --jobs $(JOBS)

# One top-level test on the synthesized netlist of pvl_top, from unknown
BUILD ?= 0

.PHONY: top-netlist-sim

top-netlist-sim:
	@python3 tools/top_netlist_sim.py --test $(if $(TEST),$(TEST),top_clean_mod2) --build $(BUILD)

# ROUTED=1 proves the routed netlist of make pnr-unit instead of synthesis's
ROUTED ?=
ROUTED_NETLIST = $(PNR_DIR)/$(UNIT_NAME)/results/asap7/$(UNIT)/base/6_final.v

.PHONY: equiv-pnr

equiv:
	@python3 tools/equiv.py --unit $(UNIT) $(NETLIST_PARAMS) $(if $(KEEP),--keep "$(KEEP)") $(if $(HIER),--hier "$(HIER)") $(if $(KEEP_REGISTERS),--keep-registers) --libs "$(SYNTH_LIBS)" --jobs $(JOBS) \
	  $(if $(ROUTED),--netlist $(ROUTED_NETLIST)) $(if $(VIA_SYNTHESIS),--via-synthesis)

# Prove the routed netlist of every layout of make pnr, one after another
equiv-pnr:
	@failed=0; for layout in $(PNR_LAYOUTS); do \
	  unit=$${layout%_ACO_BUILD1}; param=$$(test "$$unit" = "$$layout" || echo ACO_BUILD=1); \
	  nice -n 10 $(MAKE) --no-print-directory equiv UNIT=$$unit UNIT_PARAM=$$param ROUTED=1 JOBS=$(PNR_CORES) || failed=$$((failed + 1)); \
	done; echo "equiv-pnr: $$failed of $(words $(PNR_LAYOUTS)) routed netlists not proved"; test $$failed -eq 0
