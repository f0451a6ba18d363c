# Layout, equivalence and gate-level runs

LAYOUT_TOOL ?= laypnr
PNR_BUILD ?= small
PNR_ALL_UNITS = akg_front akg_tagpipe akg_repl akg_mshr akg_wbuf akg_data akg_regs
PNR_UNITS ?= $(PNR_ALL_UNITS)
PNR_BUDGET_DIR = $(OUT)/pnr-budgets
PNR_DIR = $(OUT)/pnr
PNR_CORES ?= 3
PNR_EQUIV_DIR = $(OUT)/pnr-equiv
GLS_DIR = $(OUT)/gls
GLS_BUILD ?= small
GLS_TEST ?= smoke
GLS_SEED ?= 1

# Hook of the stock flow
PNR_HOOKS = PRE_FINAL_REPORT_TCL=$(abspath tools/pnr_final_report.tcl)

# Clock tree skew bound
# The ports are timed against the clock at one register, so a tree that spends skew on its own
# paths moves that register away from the rest. Unbounded, akg_front's tree spread 241 ps and its
# macros saw the clock 166 ps before the reference register.
PNR_CTS_ARGS ?= -max_skew 80

# Synthesis folder of a unit in the layout build
pnr_synth_dir = $(OUT)/synth/$(1)_$(PNR_BUILD)

# ASAP7 cell models, RVT, for the gate-level runs
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v))

.PHONY: pnr pnr-check pnr-budgets pnr-equiv gls gls-netlist gls-test gls-reset

# Lay out every unit, then read the reports
# A unit whose flow fails does not stop the others, and the target fails at the end.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@command -v $(LAYOUT_TOOL) >/dev/null || { echo "pnr: $(LAYOUT_TOOL) is not on PATH"; exit 1; }
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-check || failed="$$failed pnr-check"; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL:$$failed"; exit 1; fi; \
	echo "pnr: every unit routed and met"

pnr-check:
	@python3 syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

# Time the ports of every unit's netlist, then split the period at each net between units
pnr-budgets:
	@command -v $(LAYOUT_TOOL) >/dev/null || { echo "pnr-budgets: $(LAYOUT_TOOL) is not on PATH"; exit 1; }
	@rm -rf $(PNR_BUDGET_DIR)
	@mkdir -p $(PNR_BUDGET_DIR)
	@for unit in $(PNR_ALL_UNITS); do \
	  echo "pnr-budgets $$unit: synthesis, build $(PNR_BUILD)"; \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$$unit BUILD=$(PNR_BUILD) >$(PNR_BUDGET_DIR)/$$unit-synth.log 2>&1 \
	    || { grep -q '^result: ' $(OUT)/synth/$${unit}_$(PNR_BUILD)/summary.txt 2>/dev/null \
	         && test -s $(OUT)/synth/$${unit}_$(PNR_BUILD)/$$unit.v \
	         && echo "pnr-budgets $$unit: synthesis missed the clock, timing the netlist's ports anyway"; } \
	    || { tail -n 20 $(PNR_BUDGET_DIR)/$$unit-synth.log; echo "pnr-budgets $$unit: FAIL: synthesis"; exit 1; }; \
	  echo "pnr-budgets $$unit: port paths with $(LAYOUT_TOOL)"; \
	  PORT_PATHS_UNIT=$$unit PORT_PATHS_NETLIST=$(OUT)/synth/$${unit}_$(PNR_BUILD)/$$unit.v \
	    PORT_PATHS_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" PORT_PATHS_OUT=$(PNR_BUDGET_DIR)/$$unit.paths \
	    $(LAYOUT_TOOL) -exit syn/port_paths.tcl >$(PNR_BUDGET_DIR)/$$unit-paths.log 2>&1 \
	    || { tail -n 20 $(PNR_BUDGET_DIR)/$$unit-paths.log; echo "pnr-budgets $$unit: FAIL: port paths"; exit 1; }; \
	done
	@python3 syn/port_budgets.py --sdc syn/akg_slc.sdc --top rtl/akg_slc.v --out syn/akg_ports.sdc \
	  $(addprefix $(PNR_BUDGET_DIR)/,$(addsuffix .paths,$(PNR_ALL_UNITS))) | tee $(PNR_BUDGET_DIR)/budgets.txt; \
	  exit $${PIPESTATUS[0]}

# Synthesize one unit with its stages, then run the stock flow on its netlist
# A netlist that misses the clock in synthesis is still laid out, since the layout's own repair and
# timing decide the result.
pnr-unit-%:
	@echo "pnr $*: synthesis, build $(PNR_BUILD)"
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$* BUILD=$(PNR_BUILD) \
	  SYNTH_STAGES=$(call pnr_synth_dir,$*)/stages >$(PNR_DIR)/$*-synth.log 2>&1 \
	  || { grep -q '^result: ' $(call pnr_synth_dir,$*)/summary.txt 2>/dev/null \
	       && test -s $(call pnr_synth_dir,$*)/$*.v \
	       && echo "pnr $*: synthesis missed the clock, laying the netlist out anyway"; } \
	  || { tail -n 20 $(PNR_DIR)/$*-synth.log; echo "pnr $*: FAIL: synthesis"; exit 1; }
	@grep -E '^(cells|worst slack)' $(call pnr_synth_dir,$*)/summary.txt | sed 's/^/pnr $*:   /'
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*: layout with $(LAYOUT_TOOL), $(PNR_CORES) threads, log in $(PNR_DIR)/$*/flow.log"
	@start=$$(date +%s); \
	MAKEFLAGS= MAKELEVEL= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) DESIGN_NAME=$* \
	  AKG_PARAMS="$$(cat $(call pnr_synth_dir,$*)/params.txt)" \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_synth_dir,$*)/$*.v) \
	  OPENROAD_EXE=$$(command -v $(LAYOUT_TOOL)) NUM_CORES=$(PNR_CORES) \
	  CTS_ARGS="$(PNR_CTS_ARGS)" $(PNR_HOOKS) finish >$(PNR_DIR)/$*/flow.log 2>&1; \
	status=$$?; \
	echo "pnr $*: flow ended with status $$status after $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then tail -n 30 $(PNR_DIR)/$*/flow.log; echo "pnr $*: FAIL: the flow did not finish"; exit 1; fi
	@$(MAKE) --no-print-directory pnr-signoff-$*
	@python3 syn/pnr_report.py $(PNR_DIR)/$*

# Time the final layout at both corners and check its routing rules again
pnr-signoff-%:
	@echo "pnr $*: sign-off figures, log in $(PNR_DIR)/$*/signoff.log"
	@MAKEFLAGS= MAKELEVEL= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) DESIGN_NAME=$* \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_synth_dir,$*)/$*.v) \
	  OPENROAD_EXE=$$(command -v $(LAYOUT_TOOL)) NUM_CORES=$(PNR_CORES) \
	  RUN_SCRIPT=$(abspath syn/pnr_signoff.tcl) RUN_LOG_NAME_STEM=7_signoff run \
	  >$(PNR_DIR)/$*/signoff.log 2>&1

# Prove each routed netlist equal to its RTL
pnr-equiv:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  tools/equiv_layout.sh $$unit $(OUT)/synth/$${unit}_$(PNR_BUILD) \
	    $(PNR_DIR)/$$unit/results/asap7/$$unit/base/6_final.v $(PNR_EQUIV_DIR)/$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-equiv: FAIL:$$failed"; exit 1; fi; \
	echo "pnr-equiv: every routed unit is equivalent to its RTL"

pnr-equiv-unit-%:
	@tools/equiv_layout.sh $* $(call pnr_synth_dir,$*) $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v \
	  $(PNR_EQUIV_DIR)/$*

# Simulate the synthesized slice: one top-level test, then the reset check from X
gls:
	@$(MAKE) --no-print-directory gls-netlist
	@failed=""; \
	$(MAKE) --no-print-directory gls-test || failed="$$failed $(GLS_TEST)"; \
	$(MAKE) --no-print-directory gls-reset || failed="$$failed reset"; \
	if [ -n "$$failed" ]; then echo "gls: FAIL:$$failed"; exit 1; fi; \
	echo "gls: pass"

# Synthesize the slice and give the netlist another module name, so that a wrapper with the RTL's
# name and parameters can stand in for akg_slc
gls-netlist:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@test -n "$(GLS_CELL_MODELS)" || { echo "gls: no cell models in $(GLS_CELL_DIR)"; exit 1; }
	@echo "gls: synthesis of akg_slc, build $(GLS_BUILD)"
	@mkdir -p $(GLS_DIR)
	@$(MAKE) --no-print-directory synth SYNTH_TOP=akg_slc BUILD=$(GLS_BUILD) >$(GLS_DIR)/synth.log 2>&1 \
	  || { grep -q '^result: ' $(OUT)/synth/akg_slc_$(GLS_BUILD)/summary.txt 2>/dev/null \
	       && echo "gls: synthesis missed the clock, simulating the netlist anyway"; } \
	  || { tail -n 20 $(GLS_DIR)/synth.log; echo "gls: FAIL: synthesis"; exit 1; }
	@sed 's/^module akg_slc(/module akg_slc_netlist(/' $(OUT)/synth/akg_slc_$(GLS_BUILD)/akg_slc.v \
	  >$(GLS_DIR)/akg_slc_netlist.v
	@grep -q '^module akg_slc_netlist(' $(GLS_DIR)/akg_slc_netlist.v \
	  || { echo "gls: FAIL: no module akg_slc in the netlist"; exit 1; }

GLS_SIM = $(SIM) sim $(GLS_DIR)/akg_slc_netlist.v $(GLS_CELL_MODELS) -nospecify --threads 1 \
  $(addprefix -G ,$(PARAMS_$(GLS_BUILD)))

gls-test:
	@echo "gls: $(GLS_TEST), build $(GLS_BUILD), seed $(GLS_SEED)"
	@$(GLS_SIM) -f dv/gls/gls.f --top akg_tb --seed $(GLS_SEED) +TEST=$(GLS_TEST) +SEED=$(GLS_SEED) \
	  >$(GLS_DIR)/$(GLS_TEST).log 2>&1; status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(GLS_DIR)/$(GLS_TEST).log | tail -n 1); \
	if [ $$status -eq 0 ] && [[ "$$summary" == *" 0 failed" ]]; then \
	  echo "gls: $(GLS_TEST) pass, $$summary"; \
	else \
	  tail -n 20 $(GLS_DIR)/$(GLS_TEST).log; \
	  echo "gls: $(GLS_TEST) FAIL (exit $$status) $${summary:-no summary line}"; exit 1; \
	fi

gls-reset:
	@echo "gls: reset from X, build $(GLS_BUILD)"
	@$(GLS_SIM) -f dv/gls/reset.f --top akg_gls_reset_tb --seed $(GLS_SEED) >$(GLS_DIR)/reset.log 2>&1; \
	status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(GLS_DIR)/reset.log | tail -n 1); \
	if [ $$status -eq 0 ] && [[ "$$summary" == *" 0 failed" ]]; then \
	  echo "gls: reset pass, $$summary"; \
	else \
	  tail -n 20 $(GLS_DIR)/reset.log; \
	  echo "gls: reset FAIL (exit $$status) $${summary:-no summary line}"; exit 1; \
	fi
