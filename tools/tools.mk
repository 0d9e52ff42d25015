# Command lines of the synthesis tool, router, simulator and equivalence checker

GATESYN := gatesyn
LAYPNR := $(shell command -v laypnr)
POPPY := poppy
EQCHECK := eqcheck

# Simulator, for dv/dv.mk: $(SIM) -f LIST SOURCES --top TOP --seed SEED
# $(call sim_random_start,SEED,MODULE) starts the module from random state
SIM := $(POPPY) sim
sim_random_start = --two-state=random:$(1) --two-state-module $(2)
# A netlist runs on the cells' logic alone, since timing is signed off by the
# router's own analysis
SIM_NETLIST := -nospecify
export SIM SIM_NETLIST

# Synthesis lint of the whole design: latches, loops, undriven and multiply
# driven nets are refused, and any warning fails the target too.
# $(1) symbols per clock, $(2) log file
define run_elab
	mkdir -p $(dir $(2))
	$(GATESYN) lint --top tdr_top --rules chip --no-latches \
	  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
	  $(foreach macro,$(ASAP7_MACROS),--blackbox $(macro)) \
	  -f $(TDR_ROOT)/rtl/tdr.f -GSYM_PER_CLK=$(1) > $(2) 2>&1 \
	  || { cat $(2); exit 1; }
	if grep -E '^(Warning|ERROR)' $(2); then exit 1; fi
endef

# Synthesis at the slow corner
# $(1) top, $(2) parameters, $(3) result folder, $(4) units kept as modules,
# $(5) 1 to write the reference for the equivalence check, $(6) 1 to keep
# every module, $(7) modules left as black boxes, $(8) further modules kept
# by name
define run_synthesis
	mkdir -p $(3)
	TDR_TOP='$(1)' TDR_PARAMS='$(2)' TDR_OUT='$(3)' TDR_KEEP='$(addprefix tdr_,$(4))' \
	TDR_INSTANCES='$(addprefix u_,$(4))' \
	TDR_REFERENCE='$(5)' TDR_KEEP_ALL='$(6)' TDR_BLACKBOXES='$(7)' TDR_KEEP_MODULES='$(8)' \
	TDR_THREADS='$(THREADS)' \
	TDR_FILE_LIST='$(TDR_ROOT)/rtl/tdr.f' TDR_SDC='$(TDR_ROOT)/syn/constraint.sdc' \
	TDR_LIBS='$(ASAP7_WC_LIBS)' TDR_MACRO_LIBS='$(ASAP7_MACRO_LIBS)' \
	TDR_DONT_USE='$(ASAP7_DONT_USE)' \
	  $(GATESYN) $(TDR_ROOT)/tools/synth.tcl > $(3)/synth.log 2>&1 \
	  || { tail -n 40 $(3)/synth.log; exit 1; }
endef

# Layout of one unit by the stock flow on the router. Without the router the
# flow would fall back to its own executable, so a missing one stops here.
# $(1) unit, $(2) work folder, $(3) netlist, $(4) flow target
define run_layout
	test -x "$(LAYPNR)" || { echo "laypnr is not on PATH" >&2; exit 1; }
	$(MAKE) -C $(2) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(TDR_ROOT)/syn/config.mk WORK_HOME=$(2) \
	  TDR_ROOT=$(TDR_ROOT) TDR_UNIT=$(1) \
	  SYNTH_NETLIST_FILES=$(3) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(THREADS) \
	  $(4) > $(2)/flow.log 2>&1 || { tail -n 40 $(2)/flow.log; exit 1; }
endef

# Equivalence of a netlist with the RTL reference of its synthesis run, with
# the verdict in verdict.txt. The checker refuses inputs in its working
# folder, so they go one level below it.
# $(1) synthesis folder, $(2) netlist, $(3) top, $(4) check folder
define run_equivalence
	rm -rf $(4)
	mkdir -p $(4)/inputs
	cp $(1)/reference.v $(1)/reference.v.boxes $(4)/inputs/
	cp $(2) $(4)/inputs/netlist.v
	cp -r $(1)/stages $(4)/inputs/stages
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['inputs/reference.v', 'inputs/reference.v.boxes']" \
	  "  - ['inputs/netlist.v', 'inputs/reference.v.boxes']" \
	  "verilog_design1_top: '$(3)'" \
	  "verilog_design2_top: '$(3)'" \
	  "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS),'$(lib)'))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk_i']" \
	  "hints: ['inputs/stages']" \
	  "report_json: report.json" \
	  "log_file: check.log" \
	  "threads: $(THREADS)" \
	  "budget_wall_s: 3600" > $(4)/job.yaml
	cd $(4) && if $(EQCHECK) --config job.yaml > run.log 2>&1; then \
	  echo equivalent > verdict.txt; \
	else \
	  echo "not proved (exit $$?)" > verdict.txt; tail -n 20 run.log; exit 1; \
	fi
endef

empty :=
comma := ,
space := $(empty) $(empty)

# Keep the includer's default goal
tools_default_goal := $(.DEFAULT_GOAL)

tool-versions:
	@$(GATESYN) --version
	@laypnr -version
	@$(POPPY) --version
	@$(EQCHECK) --version

.PHONY: tool-versions

.DEFAULT_GOAL := $(tools_default_goal)

# Every tool the checks call, so that CI fails early and plainly
.PHONY: check-tools
check-tools:
	@missing=0; \
	for tool in verilator slang verible-verilog-format $(POPPY) $(GATESYN); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; missing=1; }; \
	done; \
	test $$missing -eq 0
