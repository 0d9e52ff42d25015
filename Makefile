# tdr build, check and implementation targets

TDR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export TDR_ROOT

.DEFAULT_GOAL := all

BUILD := $(TDR_ROOT)/build
THREADS ?= 2
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

# Symbols per clock of each build
LINT_SIZES := 4 8 64
ELAB_SIZE := 8
SYNTH_SIZE := 64
UNIT_SIZE := 8

UNITS := fe cdc tr eq pal foe cpe det dif ctl mon csr
# csr has no SYM_PER_CLK parameter
unit_params = $(if $(filter csr,$(1)),,SYM_PER_CLK=$(2))

# Units laid out by make pnr, and the size of each (8 unless set below).
# The datapath units that pass 40,000 cells at N = 8 are laid out at N = 4
# (cells at N = 8: eq 719k, fe 173k, tr 135k, foe 100k, cpe 308k), and so is
# cdc, which passes it by far.
PNR_UNITS ?= det dif pal mon csr ctl foe cpe fe tr eq cdc
PNR_SIZE_cdc := 4
PNR_SIZE_eq := 4
PNR_SIZE_fe := 4
PNR_SIZE_tr := 4
PNR_SIZE_foe := 4
PNR_SIZE_cpe := 4
pnr_size = $(or $(PNR_SIZE_$(1)),$(UNIT_SIZE))

RTL_SOURCES := $(wildcard $(TDR_ROOT)/rtl/*.sv $(TDR_ROOT)/rtl/*.svh)
MACRO_MODELS := $(wildcard $(TDR_ROOT)/dv/models/*.sv)
FORMAT_SOURCES := $(RTL_SOURCES) $(MACRO_MODELS)

include $(TDR_ROOT)/syn/asap7.mk
include $(TDR_ROOT)/tools/tools.mk

.PHONY: all lint lint-verilator lint-testbench lint-slang lint-format format elab test coverage \
  mutants mutants-all synth synth-units pnr gls-netlist gls gls-xstart clean

all: lint test elab coverage formal mutants

# Lint
lint: lint-verilator lint-testbench lint-slang lint-format

# Units linted alone until tdr_top instantiates them, each with a
# LINT_FILES_<unit> list of the files it needs
LINT_UNITS :=

lint-verilator:
	for size in $(LINT_SIZES); do \
	  echo "verilator SYM_PER_CLK=$$size"; \
	  verilator --lint-only -Wall $(TDR_ROOT)/rtl/lint.vlt -f $(TDR_ROOT)/rtl/tdr_sim.f \
	    --top-module tdr_top -GSYM_PER_CLK=$$size || exit 1; \
	done
	$(foreach unit,$(LINT_UNITS),for size in $(LINT_SIZES); do \
	  echo "verilator $(unit) SYM_PER_CLK=$$size"; \
	  verilator --lint-only -Wall +incdir+$(TDR_ROOT)/rtl $(TDR_ROOT)/rtl/lint.vlt \
	    $(TDR_ROOT)/rtl/lint_unit.vlt $(LINT_FILES_$(unit)) \
	    --top-module $(unit) -GSYM_PER_CLK=$$size || exit 1; \
	done;)

# The testbench too, at the size CI simulates
lint-testbench:
	verilator --lint-only -Wall --timing $(TDR_ROOT)/rtl/lint.vlt -f $(TDR_ROOT)/rtl/tdr_sim.f \
	  $(TDR_ROOT)/dv/tb/tdr_cover.sv $(TDR_ROOT)/dv/tb/tb_top.sv --top-module tb -GSYM_PER_CLK=$(ELAB_SIZE)

lint-slang:
	for size in $(LINT_SIZES); do \
	  echo "slang SYM_PER_CLK=$$size"; \
	  slang -q -Werror -f $(TDR_ROOT)/rtl/tdr_sim.f --top tdr_top -GSYM_PER_CLK=$$size || exit 1; \
	done
	$(foreach unit,$(LINT_UNITS),for size in $(LINT_SIZES); do \
	  echo "slang $(unit) SYM_PER_CLK=$$size"; \
	  slang -q -Werror +incdir+$(TDR_ROOT)/rtl $(LINT_FILES_$(unit)) \
	    --top $(unit) -GSYM_PER_CLK=$$size || exit 1; \
	done;)

lint-format:
	verible-verilog-format --verify --inplace $(FORMAT_SOURCES)

format:
	verible-verilog-format --inplace $(FORMAT_SOURCES)

# Synthesis lint
elab:
	$(call run_elab,$(ELAB_SIZE),$(BUILD)/elab/lint.log)

# Verification lives in dv/
DV_MAKE = $(if $(wildcard $(TDR_ROOT)/dv/dv.mk),$(MAKE) -C $(TDR_ROOT) -f dv/dv.mk,\
  $(error dv/dv.mk is missing, so the tests cannot run))

test:
	$(DV_MAKE) test

coverage:
	$(DV_MAKE) ci-coverage

# The rows that have a catching test. mutants-all runs the whole table,
# equivalence proofs included, which takes too long for every landing.
mutants:
	$(DV_MAKE) test-mutants

mutants-all:
	python3 $(TDR_ROOT)/dv/mutants/run_mutants.py run --all

# Slack columns: the estimate with layout's buffers on wide nets, then the
# plain timing of the unbuffered netlist
SUMMARY_HEADER := printf '%-12s %10s %12s %10s %12s\n' unit cells area_um2 slack_ps unbuffered_ps

# Full-size synthesis, bottom up. One run of the whole design at N = 64 does
# not fit in the memory of a 24 GB machine, so the top is built with its units
# as black boxes and each unit alone, with its repeated modules built once.
SYNTH_ORDER := csr dif ctl mon det pal foe tr cpe fe eq cdc

synth: synth-top $(addprefix synth-full-,$(SYNTH_ORDER))
	{ $(SUMMARY_HEADER); cat $(BUILD)/synth/top/summary.txt \
	    $(foreach unit,$(SYNTH_ORDER),$(BUILD)/synth/$(unit)/summary.txt); } \
	  | awk '{ print } NR > 1 { cells += $$2; area += $$3 } \
	    END { printf "%-12s %10d %12.1f\n", "total", cells, area }' \
	  > $(BUILD)/synth/summary.txt
	cat $(BUILD)/synth/summary.txt

synth-top:
	$(call run_synthesis,tdr_top,SYM_PER_CLK=$(SYNTH_SIZE),$(BUILD)/synth/top,,0,0,$(addprefix tdr_,$(UNITS)))

# A unit with a SYNTH_KEEP_<unit> list keeps only those modules whole and
# flattens the rest into their parents, so that paths through small modules
# with combinational ports are timed from register to register. Every other
# unit keeps all of its modules.

# eq keeps its butterfly lanes (83% of its cells at N = 64) and its error
# lanes, each built once for all its places, and both drive every output from
# a register. The rotators, the lead pick, the history, the adaptation and the
# delay lines are flattened, because their ports are combinational.
SYNTH_KEEP_eq := tdr_eq_lane tdr_eq_error

# tr keeps its Farrow interpolator and the adder trees, which hold most of
# its cells, and flattens the rest. The Gardner detector, the preset with
# its CORDIC and the weight table pass the loop's sum, the preset's valid
# and the Farrow phase between their ports without a register, and the slide
# detector reads the Farrow output on the same wires as the detector.
SYNTH_KEEP_tr := tdr_tr_farrow tdr_sum_tree

# foe keeps the fourth powers, the beat sums, the CORDIC and the rotator's
# multipliers, whose outputs are registers. The table rotator's fold, table
# read and signs are flattened, so the phase ramp is timed whole from its
# register to the coefficient register.
SYNTH_KEEP_foe := tdr_cpe_fourth tdr_foe_sum tdr_cpe_angle tdr_rotate_mult

# cdc keeps its transforms and table products, built once for the four
# transforms and the two polarizations. The samples and bins that pass
# between them, the product's flag and the next value of the active table,
# which loads the product's own copy, go straight into a register on the
# receiving side. The butterflies, twiddle layers, delay lines and the table
# block are flattened, so the wires between stages are timed from register
# to register.
SYNTH_KEEP_cdc := tdr_cdc_fft tdr_cdc_product

synth-full-%:
	$(call run_synthesis,tdr_$*,$(call unit_params,$*,$(SYNTH_SIZE)),$(BUILD)/synth/$*,,0,$(if \
	  $(SYNTH_KEEP_$*),0,1),,$(SYNTH_KEEP_$*))

# Each unit alone at the layout size
synth-units: $(addprefix synth-unit-,$(UNITS))
	{ $(SUMMARY_HEADER); cat $(foreach unit,$(UNITS),$(BUILD)/synth-units/$(unit)/summary.txt); } \
	  > $(BUILD)/synth-units/summary.txt
	cat $(BUILD)/synth-units/summary.txt

synth-unit-%:
	$(call run_synthesis,tdr_$*,$(call unit_params,$*,$(UNIT_SIZE)),$(BUILD)/synth-units/$*,,0)

# Layout of each unit, then the routed netlist against its RTL
pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 $(TDR_ROOT)/syn/pnr_summary.py $(addprefix $(BUILD)/pnr/,$(PNR_UNITS)) \
	  > $(BUILD)/pnr/summary.txt; status=$$?; cat $(BUILD)/pnr/summary.txt; exit $$status

pnr-%:
	rm -rf $(BUILD)/pnr/$*
	$(call run_synthesis,tdr_$*,$(call unit_params,$*,$(call pnr_size,$*)),$(BUILD)/pnr/$*/synth,,1)
	$(call run_layout,$*,$(BUILD)/pnr/$*,$(BUILD)/pnr/$*/synth/netlist.v,finish)
	$(call run_equivalence,$(BUILD)/pnr/$*/synth,$(BUILD)/pnr/$*/results/asap7/tdr_$*/base/6_final.v,tdr_$*,$(BUILD)/pnr/$*/equivalence)

# Gate-level simulation of the whole design at the layout size, outside CI:
# PM-QPSK traffic against the model, and the outputs from an unknown start
GLS_SIZE := $(UNIT_SIZE)
GLS_NETLIST := $(BUILD)/gls/synth/netlist.v

$(GLS_NETLIST): $(RTL_SOURCES) $(TDR_ROOT)/rtl/tdr.f $(TDR_ROOT)/syn/constraint.sdc
	$(call run_synthesis,tdr_top,SYM_PER_CLK=$(GLS_SIZE),$(BUILD)/gls/synth,,0)

gls-netlist: $(GLS_NETLIST)

gls: $(GLS_NETLIST)
	$(DV_MAKE) gls-traffic GLS_NETLIST=$(GLS_NETLIST) GLS_CELLS='$(ASAP7_CELL_MODELS)'

gls-xstart: $(GLS_NETLIST)
	$(DV_MAKE) gls-xstart GLS_NETLIST=$(GLS_NETLIST) GLS_CELLS='$(ASAP7_CELL_MODELS)'

clean:
	rm -rf $(BUILD)

# Proofs of the D4 decision, with the same properties run in the simulator.
# Not part of all or CI.
.PHONY: formal

formal:
	$(MAKE) --no-print-directory -C $(TDR_ROOT) -f dv/formal/formal.mk formal
