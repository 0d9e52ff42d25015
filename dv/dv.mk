# Verification targets: link models, top-level testbench, coverage and acceptance runs

ifndef TDR_ROOT
TDR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
export TDR_ROOT

include $(TDR_ROOT)/dv/model/model.mk

empty :=
space := $(empty) $(empty)
comma := ,

DV_BUILD := $(TDR_ROOT)/build/dv
CC ?= gcc
DV_CFLAGS := -O2 -std=gnu11 -Wall -Wextra

CHANNEL_DIR := $(TDR_ROOT)/dv/channel
CHANNEL_SOURCES := $(CHANNEL_DIR)/tdr_tx.c $(CHANNEL_DIR)/tdr_channel.c $(CHANNEL_DIR)/tdr_framer.c
CHANNEL_TEST := $(DV_BUILD)/channel_test

TB_DIR := $(TDR_ROOT)/dv/tb
# The cover points are bound into the design from the testbench
TB_TOP := $(TB_DIR)/tdr_cover.sv $(TB_DIR)/tb_top.sv
TB_C := $(TB_DIR)/tb_link.c $(TB_DIR)/tb_regs.c $(TB_DIR)/tb_regs_header.c $(TB_DIR)/tb_readouts.c \
  $(TDR_ROOT)/sw/tdr_cdc_table.c $(CHANNEL_SOURCES) $(MODEL_SOURCES)
TB_INCLUDES := -I$(TDR_ROOT)/rtl -I$(CHANNEL_DIR) -I$(MODEL_DIR) -I$(TDR_ROOT)/sw
TB_LIST := $(TDR_ROOT)/rtl/tdr_sim.f

# CI runs at N = 8, a random start state and a short N = 64 smoke run
TOP_TESTS ?= traffic offset_edge rotation slips registers restart los inflight late_report rearm
TOP_SEEDS ?= 1
TOP_SIZE ?= 8
RANDOM_START_TEST ?= restart
RANDOM_START_SEED ?= 7
SMOKE_SIZE := 64
SMOKE_ARGS := +measure_symbols=100000 +link_timeout=8000 +max_cycles=60000

# Control runs at N = 8: commits, arm rules, arms, restarts and losses aimed
# at the token, outages, wrong framer reports and soft restarts in ACQ_SEARCH,
# one seed each. The second capture run triggers on every lane. The repeated
# losses end at two phases of foe's block, one clear of the window where the
# block with the last ACQ_TIMING beat is dropped and one inside it, in
# PM-QPSK and PM-16-QAM. slip_switch aims a slip two beats before a boundary
# beat, and where the slip lands scatters by tens of symbols, so a slip in the
# beat just before the boundary comes only on some seeds (seed 3 is one).
CONTROL_RUNS := commit:$(TOP_SIZE):1: arm_rules:$(TOP_SIZE):1: arm_insertion:$(TOP_SIZE):1: \
  exit_in_dif:$(TOP_SIZE):1: exit_in_dif:$(TOP_SIZE):1:+cause=los outage:$(TOP_SIZE):1: \
  outage:$(TOP_SIZE):1:+new_format=1 los_repeat:$(TOP_SIZE):1: los_repeat:$(TOP_SIZE):1:+los_gap=21839 \
  los_repeat:$(TOP_SIZE):1:+format=1,+los_gap=22095 slip_switch:$(TOP_SIZE):1: slip_switch:$(TOP_SIZE):3: \
  slip_switch:$(TOP_SIZE):2:+slip_direction=-1,+max_slips=48,+max_cycles=800000 capture:$(TOP_SIZE):1: \
  capture:$(TOP_SIZE):3:+captures=10 wrong_report:$(TOP_SIZE):1: \
  search_restart:$(TOP_SIZE):1:+measure_symbols=50000

# PM-16-QAM at N = 8 with the use-case impairments and its pi/2 step, and a
# short N = 64 run outside CI
QAM16_RUNS := traffic:$(TOP_SIZE):1:+format=1,+esn0_db=18,+measure_symbols=50000 \
  rotation:$(TOP_SIZE):1:+format=1,+esn0_db=24

# Traffic in the power-efficient formats and 128-SP-QAM at N = 8 with the
# use-case impairments, on delayed and undelayed links, and slips both ways
# in every format on D = 0, 8, 16 and 32 (PS-QPSK needs D > 0). Other runs
# slip PM-QPSK on the other delays. The 16-point formats slip at 24 dB.
FORMAT_RUNS := traffic:$(TOP_SIZE):1:+format=4,+pol_delay=9,+measure_symbols=50000 \
  traffic:$(TOP_SIZE):1:+format=4,+pol_delay=0,+measure_symbols=50000 \
  traffic:$(TOP_SIZE):1:+format=4,+pol_delay=16,+measure_symbols=50000 \
  traffic:$(TOP_SIZE):1:+format=2,+pol_delay=16,+measure_symbols=50000 \
  traffic:$(TOP_SIZE):1:+format=2,+pol_delay=9,+measure_symbols=50000 \
  traffic:$(TOP_SIZE):1:+format=3,+pol_delay=0,+esn0_db=18,+measure_symbols=50000 \
  traffic:$(TOP_SIZE):1:+format=3,+pol_delay=16,+esn0_db=18,+measure_symbols=50000 \
  slips:$(TOP_SIZE):1:+format=2,+pol_delay=8 slips:$(TOP_SIZE):1:+format=2,+pol_delay=32 \
  slips:$(TOP_SIZE):1:+format=3,+pol_delay=0,+esn0_db=24 slips:$(TOP_SIZE):1:+format=3,+pol_delay=8,+esn0_db=24 \
  slips:$(TOP_SIZE):1:+format=0,+pol_delay=8 \
  $(foreach delay,0 8 16 32,slips:$(TOP_SIZE):1:+format=1,+pol_delay=$(delay),+esn0_db=24) \
  slips:$(TOP_SIZE):1:+format=2,+pol_delay=16 \
  slips:$(TOP_SIZE):1:+format=3,+pol_delay=16,+esn0_db=24 slips:$(TOP_SIZE):1:+format=3,+pol_delay=32,+esn0_db=24 \
  $(foreach delay,0 8 16 32,slips:$(TOP_SIZE):1:+format=4,+pol_delay=$(delay))

# The pi/2 step in PS-QPSK, 128-SP-QAM and PM-2-PPM-QPSK, a PS-QPSK start at
# the CMA singularity on three seeds, the singularity guard with the link up after a 30 dB
# polarization-dependent loss step (10 s), a switch into PS-QPSK after an
# offset step to 2 GHz, slips in PM-2-PPM-QPSK, a slip mark that moves no
# symbol in PM-2-PPM-QPSK at 7.8 dB, and switches into and out of it on odd
# lanes. Then repeated acquisitions: the singularity guard at a one-clock
# gradient block near 45 degrees and after a loss of transmitted y near a
# swap, PM-16-QAM at 45 degrees, and soft restarts with the LOS threshold at 0.
# Then PM-16-QAM with cpe windows of 200 symbols loaded by a switch at
# 17.5 dB (25 s), switches into PS-QPSK and back at both x/y quarter-turn
# parities (20 s), and acquisitions at N = 64 at 9.3 dB from a random
# phase and rate. On seed 14 the first acquisition stops tr's phase at the
# window edge, where a tr that wrapped instead would slip (45 s). Seed 6,
# whose second acquisition once slipped there, now draws another rate for
# it, no longer reaches the edge and is a known failure.
CASE_RUNS := rotation:$(TOP_SIZE):1:+format=2,+pol_delay=16 rotation:$(TOP_SIZE):1:+format=3,+esn0_db=24 \
  rotation:$(TOP_SIZE):1:+format=4,+pol_delay=9 $(foreach seed,1 2 3,singularity:$(TOP_SIZE):$(seed):) \
  pdl_step:$(TOP_SIZE):1: \
  offset_switch:$(TOP_SIZE):1: offset_switch:$(TOP_SIZE):2:+settle_frames=0 ppm_slips:$(TOP_SIZE):1: \
  ppm_false_mark:$(TOP_SIZE):8: ppm_false_mark:$(TOP_SIZE):12: ppm_false_mark:$(TOP_SIZE):14: \
  switch:$(TOP_SIZE):1:+pol_delay=9,+order=04240,+lane_offset=1,+lane_step=2,+exact_lane \
  switch:$(TOP_SIZE):2:+pol_delay=9,+order=040,+lane_offset=3,+lane_step=2,+exact_lane \
  guard_block:$(TOP_SIZE):1: guard_mixture:$(TOP_SIZE):1: qam16_diagonal:$(TOP_SIZE):1: los_zero:$(TOP_SIZE):1: \
  cpe_window:$(TOP_SIZE):1:+pol_delay=16 joint_switch:$(TOP_SIZE):1: \
  pullin:64:14:+acquisitions=1,+edge_acquisition=0 pullin:64:6:+acquisitions=2,+edge_acquisition=1

# Acquisition near a polarization swap in every format that a D = 0 and a
# D = 16 link allow, and PM-2-PPM-QPSK from an equal mix of the polarizations
SWAP_RUNS := $(foreach format,0 1 3 4,swap_acquire:$(TOP_SIZE):1:+format=$(format),+pol_delay=0,+measure_symbols=20000) \
  $(foreach format,0 1 2 3 4,swap_acquire:$(TOP_SIZE):1:+format=$(format),+pol_delay=16,+measure_symbols=20000) \
  swap_acquire:$(TOP_SIZE):1:+format=4,+pol_delay=0,+jones_theta=0.7853982,+measure_symbols=20000

# Switches into and out of every format on a D = 9 link at N = 8. The first
# run takes seven ordered pairs and the second ten others. The three left,
# PM-QPSK to PS-QPSK, PS-QPSK to PM-2-PPM-QPSK and PM-2-PPM-QPSK to PM-QPSK,
# come from offset_switch and the first switch run of the cases group.
SWITCH_CI_RUN := switch:$(TOP_SIZE):4:+pol_delay=9,+order=01030420 \
  switch:$(TOP_SIZE):3:+pol_delay=9,+order=14121343231
QAM16_SMOKE_RUN := traffic:$(SMOKE_SIZE):1:+format=1,+esn0_db=18,+measure_symbols=50000,+link_timeout=8000,+max_cycles=40000

# Short N = 64 traffic in PS-QPSK, 128-SP-QAM and PM-2-PPM-QPSK, 70 to 120 s
# each, outside CI
SMOKE_LIMITS := +measure_symbols=50000,+link_timeout=8000,+max_cycles=40000
FORMAT_SMOKE_RUNS := traffic:$(SMOKE_SIZE):1:+format=2,+pol_delay=16,$(SMOKE_LIMITS) \
  traffic:$(SMOKE_SIZE):1:+format=3,+pol_delay=0,+esn0_db=18,$(SMOKE_LIMITS) \
  traffic:$(SMOKE_SIZE):1:+format=4,+pol_delay=9,$(SMOKE_LIMITS)

# Readout checks against the model (EVM windows), report mismatches on a
# slipping link and a switch that changes the frame length, at N = 8
READOUT_RUNS ?= evm:$(TOP_SIZE):1: length_switch:$(TOP_SIZE):1: report_anchor:$(TOP_SIZE):1:

# Tap snapshots through every equalizer rule, captures of the eq output, the
# interrupt causes, each link cause raised again in the clock of its clear,
# and foe through the Rs/8 edge at N = 8, and the snapshots and the drift at
# N = 64 (about 100 s each). The N = 64 capture takes minutes and runs
# outside CI.
MONITOR_RUNS ?= tap_snapshot:$(TOP_SIZE):1:+format=1,+esn0_db=20 \
  tap_snapshot:$(TOP_SIZE):1:+format=2,+pol_delay=16 tap_snapshot:$(TOP_SIZE):1:+format=4,+pol_delay=9 \
  capture_eq:$(TOP_SIZE):1: interrupts:$(TOP_SIZE):1: irq_again:$(TOP_SIZE):1: offset_drift:$(TOP_SIZE):1: \
  tap_snapshot:64:1:+format=1,+esn0_db=20 tap_snapshot:64:1:+format=2,+pol_delay=16 \
  tap_snapshot:64:1:+format=4,+pol_delay=9 offset_drift:64:1:
MONITOR_LONG_RUNS := capture_eq:64:1:+captures=2

# Longer runs outside CI: decision-directed tracking at 2 GHz on a D = 32
# link, the other formats at N = 64, 36 to 40 switches each armed across a
# slip, and the capture at N = 64
LONG_RUNS := traffic:$(TOP_SIZE):1:+format=1,+pol_delay=32,+esn0_db=18 $(QAM16_SMOKE_RUN) $(FORMAT_SMOKE_RUNS) \
  slip_switch:$(TOP_SIZE):3:+all_slips,+max_slips=40 slip_switch:$(TOP_SIZE):5:+all_slips,+max_slips=36 \
  slip_switch:$(TOP_SIZE):4:+all_slips,+max_slips=40,+slip_direction=-1 capture:64:2:+captures=1
LONG_RUNS += $(MONITOR_LONG_RUNS)

# The PM-16-QAM slip links of the formats group without the forcing, which
# gives their background on its own
SLIP_BACKGROUND_RUNS := $(foreach delay,0 8 16 32,slips:$(TOP_SIZE):1:+format=1,+pol_delay=$(delay),+esn0_db=24,+no_slips)
LONG_RUNS += $(SLIP_BACKGROUND_RUNS)

# The dispersion equalizer at N = 8: a table swap in traffic and back, on a
# fixed fiber and with the fiber switched at the swap's block, the
# table accesses that meet a swap, reset and soft restart at the reach,
# saturation, every format at the reach and the carrier offset edge (one
# sign each, the other in test-long), and a carrier step with the LO pulled
# in at its slew limit while a switch is armed
CDC_REACH_LIMITS := +measure_symbols=50000
CDC_RUNS := cdc_swap:$(TOP_SIZE):1:+measure_symbols=40000 \
  cdc_swap:$(TOP_SIZE):2:+fiber_switch,+measure_symbols=40000 cdc_contention:$(TOP_SIZE):1: \
  cdc_restart:$(TOP_SIZE):1: cdc_saturate:$(TOP_SIZE):1: \
  cdc_reach:$(TOP_SIZE):1:+format=0,+offset_sign=1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(TOP_SIZE):1:+format=1,+offset_sign=-1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(TOP_SIZE):1:+format=2,+offset_sign=1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(TOP_SIZE):1:+format=3,+offset_sign=-1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(TOP_SIZE):1:+format=4,+offset_sign=1,$(CDC_REACH_LIMITS) \
  cdc_carrier_step:$(TOP_SIZE):1:+measure_symbols=50000

# The other carrier sign of each format at N = 8, and at N = 64 PM-QPSK at
# the reach and the reset and soft restart, outside CI
CDC_LONG_RUNS := cdc_reach:$(TOP_SIZE):1:+format=0,+offset_sign=-1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(TOP_SIZE):1:+format=1,+offset_sign=1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(TOP_SIZE):1:+format=2,+offset_sign=-1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(TOP_SIZE):1:+format=3,+offset_sign=1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(TOP_SIZE):1:+format=4,+offset_sign=-1,$(CDC_REACH_LIMITS) \
  cdc_reach:$(SMOKE_SIZE):1:+format=0,+offset_sign=1,$(SMOKE_LIMITS) \
  cdc_restart:$(SMOKE_SIZE):1:+link_timeout=8000,+max_cycles=80000
LONG_RUNS += $(CDC_LONG_RUNS)

# A run that fails and is listed in the known-failures file is reported with
# its reason and does not fail the target. A listed run that passes fails
# it, so that its line gets removed.
KNOWN_FAILURES := $(TDR_ROOT)/dv/tests/known_failures.txt

# Reads the output of one or more leaves, each opened by "@@leaf MODE NAME"
# and closed by "@@status CODE". In runs mode every "pass NAME" and
# "FAIL NAME" line is a run. A whole leaf is one run named NAME, decided by
# its exit code. A leaf that fails without a FAIL line fails as well.
define KNOWN_FILTER
function run_name(text) {
  sub(/ \([^()]*\)$$/, "", text)
  sub(/: .*$$/, "", text)
  return text
}
function verdict(name, ok, line) {
  quiet = 0
  if (ok && (name in reason)) {
    print "now passes, remove from known_failures.txt: " name
    failed++
  } else if (ok) {
    if (line != "") print line
    passed++
  } else if (name in reason) {
    print "known failure: " name " (" reason[name] ")"
    known++
    quiet = 1
  } else {
    print (line != "" ? line : "FAIL " name)
    failed++
  }
}
BEGIN {
  while ((getline entry < list) > 0) {
    at = index(entry, " -- ")
    if (entry ~ /^#/ || at == 0) continue
    reason[substr(entry, 1, at - 1)] = substr(entry, at + 4)
  }
}
/^@@leaf / {
  mode = $$2
  leaf = substr($$0, length("@@leaf ") + length(mode) + 2)
  runs = 0
  fails = 0
  quiet = 0
  next
}
/^@@status / {
  if (mode == "whole") verdict(leaf, $$2 == 0, $$2 == 0 ? "pass " leaf : "")
  else if ($$2 != 0 && fails == 0) verdict(leaf " (exit " $$2 ")", 0, "")
  mode = ""
  next
}
mode == "runs" && /^pass / {
  runs++
  verdict(run_name(substr($$0, 6)), 1, $$0)
  next
}
mode == "runs" && /^FAIL / {
  runs++
  fails++
  verdict(run_name(substr($$0, 6)), 0, $$0)
  next
}
runs > 0 && /^[A-Za-z][A-Za-z0-9 _-]*: [0-9]+ passed, [0-9]+ failed$$/ { next }
/^make(\[[0-9]+\])?: \*\*\* / { next }
!quiet { print }
END {
  if (known > 0) print title ": " known (known == 1 ? " known failure" : " known failures")
  print title ": " passed + 0 " passed, " failed + 0 " failed"
  exit failed != 0
}
endef
export KNOWN_FILTER

# $(1) title of the closing line
known_filter = awk -v title='$(1)' -v list='$(KNOWN_FAILURES)' "$$KNOWN_FILTER"

# Runs each line of a list, one simulation at a time. A run's name holds its
# stimulus plusargs, but not those that only set its length.
# $(1) title, $(2) list of "test:size:seed:options" entries, $(3) suffix of each run's name
define run_list
	@mkdir -p $(DV_BUILD)/logs
	@{ echo "@@leaf runs $(1)"; \
	for entry in $(2); do \
	  test=$${entry%%:*}; rest=$${entry#*:}; size=$${rest%%:*}; rest=$${rest#*:}; \
	  seed=$${rest%%:*}; options=$$(echo "$${rest#*:}" | tr ',' ' '); \
	  stimulus=$$(for option in $$options; do case $$option in \
	    +measure_symbols=* | +link_timeout=* | +max_cycles=*) ;; +*) printf ' %s' "$$option" ;; esac; done); \
	  name="$$test N=$$size seed $$seed$$stimulus$(3)"; \
	  log=$(DV_BUILD)/logs/$${test}_n$${size}_s$${seed}$$(echo "$$options" | tr -dc 'a-z0-9_').log; \
	  start=$$(date +%s); \
	  if $(SIM) -f $(TB_LIST) $(TB_INCLUDES) $(TB_TOP) $(TB_C) --top tb --seed $$seed \
	       -GSYM_PER_CLK=$$size +test=$$test +seed=$$seed $$options > $$log 2>&1 \
	     && grep -q "^$$test: [0-9]* passed, 0 failed" $$log; then \
	    echo "pass $$name ($$(( $$(date +%s) - start )) s)"; \
	  else \
	    echo "FAIL $$name ($$log, $$(( $$(date +%s) - start )) s)"; \
	    grep -m 8 -E 'check failed|mismatch|ERROR|error' $$log || tail -n 8 $$log; \
	  fi; \
	done; echo "@@status 0"; } | $(call known_filter,$(1))
endef

# Runs a make target as one leaf of the filter
# $(1) mode, $(2) name, $(3) make file, $(4) target
leaf = echo "@@leaf $(1) $(2)"; $(MAKE) --no-print-directory -f $(3) $(4) 2>&1; echo "@@status $$?"

TOP_RUNS := $(foreach test,$(TOP_TESTS),$(foreach seed,$(TOP_SEEDS),$(test):$(TOP_SIZE):$(seed):))
RANDOM_START_RUN := $(RANDOM_START_TEST):$(TOP_SIZE):$(RANDOM_START_SEED):$(subst $(space),$(comma),$(call \
  sim_random_start,$(RANDOM_START_SEED),tdr_top))
SMOKE_RUN := traffic:$(SMOKE_SIZE):1:$(subst $(space),$(comma),$(SMOKE_ARGS))

.PHONY: test test-channel test-top test-control test-qam16 test-formats test-cases test-swap test-random-start \
  test-smoke test-long test-readouts test-cdc \
  ci-channel ci-model ci-unit coverage ci-coverage test-mutants accept accept-ber accept-timing accept-switch

# Every CI check of dv/, each run even when another one fails, DV_JOBS at a
# time. Each target's output is shown in one piece when it ends. The longest
# start first, so that the last to start are short.
DV_CI_TARGETS := test-cases test-formats ci-unit test-control test-cdc test-top test-swap \
  test-readouts test-smoke test-qam16 ci-model ci-channel test-random-start
DV_JOBS ?= 4
DV_CI_DIR := $(DV_BUILD)/ci

test:
	@mkdir -p $(DV_CI_DIR)
	@rm -f $(DV_CI_DIR)/*.status $(DV_CI_DIR)/*.log
	@printf '%s\n' $(DV_CI_TARGETS) | xargs -P $(DV_JOBS) -I TARGET sh -c \
	  '$(MAKE) --no-print-directory -f $(TDR_ROOT)/dv/dv.mk TARGET > $(DV_CI_DIR)/TARGET.log 2>&1; \
	   echo $$? > $(DV_CI_DIR)/TARGET.status; cat $(DV_CI_DIR)/TARGET.log'
	@pass=0; fail=0; \
	for target in $(DV_CI_TARGETS); do \
	  if [ "$$(cat $(DV_CI_DIR)/$$target.status 2>/dev/null)" = 0 ]; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$target"; \
	  fi; \
	done; \
	echo "dv: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(CHANNEL_TEST): $(CHANNEL_DIR)/channel_test.c $(CHANNEL_SOURCES) $(CHANNEL_DIR)/tdr_channel.h
	@mkdir -p $(dir $@)
	$(CC) $(DV_CFLAGS) -I$(CHANNEL_DIR) $(CHANNEL_DIR)/channel_test.c $(CHANNEL_SOURCES) -lm -o $@

test-channel: $(CHANNEL_TEST)
	$(CHANNEL_TEST)

test-top:
	$(call run_list,top,$(TOP_RUNS))

test-random-start:
	$(call run_list,random-start,$(RANDOM_START_RUN), random start)

test-control:
	$(call run_list,control,$(CONTROL_RUNS))

test-qam16:
	$(call run_list,qam16,$(QAM16_RUNS) $(SWITCH_CI_RUN))

test-formats:
	$(call run_list,formats,$(FORMAT_RUNS))

test-cases:
	$(call run_list,cases,$(CASE_RUNS))

test-swap:
	$(call run_list,swap,$(SWAP_RUNS))

test-smoke:
	$(call run_list,smoke,$(SMOKE_RUN))

test-readouts:
	$(call run_list,readouts,$(READOUT_RUNS) $(MONITOR_RUNS))

test-long:
	$(call run_list,long,$(LONG_RUNS))

test-cdc:
	$(call run_list,cdc,$(CDC_RUNS))

# The link model test, the model tests and the unit runs, each through the
# known-failures list
ci-channel:
	@{ $(call leaf,whole,channel test,$(TDR_ROOT)/dv/dv.mk,test-channel); } | $(call known_filter,channel)

ci-model:
	@{ $(call leaf,whole,model selftest,$(TDR_ROOT)/dv/model/model.mk,test-model-selftest); \
	   $(call leaf,runs,awgn ber,$(TDR_ROOT)/dv/model/model.mk,test-model-ber); \
	   $(call leaf,runs,cdc selftest,$(TDR_ROOT)/dv/model/model.mk,test-model-cdc); \
	   $(call leaf,runs,chain selftest,$(TDR_ROOT)/dv/model/model.mk,test-model-chain); \
	   $(call leaf,runs,pullin study,$(TDR_ROOT)/dv/model/model.mk,test-model-pullin); } | $(call known_filter,model)

# The cpe and pal unit runs join as soon as their testbenches are in the tree
UNIT_CPE_LEAF := $(if $(wildcard $(TDR_ROOT)/dv/unit/tb_cpe.sv),$(call \
  leaf,runs,unit cpe,$(TDR_ROOT)/dv/model/model.mk,test-unit-cpe);)
UNIT_PAL_LEAF := $(if $(wildcard $(TDR_ROOT)/dv/unit/tb_pal.sv),$(call \
  leaf,runs,unit pal,$(TDR_ROOT)/dv/model/model.mk,test-unit-pal);)

ci-unit:
	@{ $(call leaf,runs,unit tr,$(TDR_ROOT)/dv/model/model.mk,test-unit-tr); \
	   $(call leaf,runs,unit eq,$(TDR_ROOT)/dv/model/model.mk,test-unit-eq); \
	   $(UNIT_CPE_LEAF) $(UNIT_PAL_LEAF) \
	   $(call leaf,runs,unit cdc,$(TDR_ROOT)/dv/model/model.mk,test-unit-cdc); } | $(call known_filter,unit)

# Line and branch coverage of the same testbench, built by Verilator. Its C++
# compiler cannot take the C99 complex code, so the C side is built as a library.
COVERAGE_DIR := $(DV_BUILD)/coverage
COVERAGE_BIN := $(COVERAGE_DIR)/obj/Vtb
COVERAGE_LIB := $(COVERAGE_DIR)/libtb.a
# The CI runs at the size of the coverage build. cdc_contention is left
# out: in the Verilator build its APB driver leaves PENABLE high without
# PSEL from about clock 5,130 on (csr's enable_needs_select assertion), so
# the transfers and the model part ways, while the same run passes in the
# simulator of make test. The cause is not found yet (README, Known issues).
COVERAGE_SKIP := cdc_contention:%
COVERAGE_RUNS ?= $(filter-out $(COVERAGE_SKIP),$(foreach entry,$(TOP_RUNS) $(CONTROL_RUNS) $(QAM16_RUNS) \
  $(FORMAT_RUNS) $(CASE_RUNS) $(SWAP_RUNS) $(SWITCH_CI_RUN) $(READOUT_RUNS) $(MONITOR_RUNS) $(CDC_RUNS),$(if \
  $(filter $(TOP_SIZE),$(word 2,$(subst :, ,$(entry)))),$(entry))))
VERILATOR_INCLUDE = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
COVERAGE_RUN_ARGS := +no_fatal +verilator+error+limit+1000000
COVERAGE_REPORT := $(TDR_ROOT)/dv/coverage/report.py
COVERAGE_EXCLUSIONS := $(TDR_ROOT)/dv/coverage/exclusions.txt
COVERAGE_TARGET := 90

$(COVERAGE_LIB): $(TB_C) $(CHANNEL_DIR)/tdr_channel.h $(MODEL_HEADERS)
	@mkdir -p $(COVERAGE_DIR)/c
	for source in $(TB_C); do \
	  $(CC) $(DV_CFLAGS) -I$(CHANNEL_DIR) -I$(MODEL_DIR) -I$(TDR_ROOT)/sw -I$(VERILATOR_INCLUDE) \
	    -c $$source -o $(COVERAGE_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	rm -f $@
	ar rcs $@ $(COVERAGE_DIR)/c/*.o

# The generated C++ is split into small files and compiled at a low
# optimization level by four jobs, so that the build takes minutes rather
# than hours. The slow path (construction, coverage tables) is not optimized.
COVERAGE_JOBS ?= 4
COVERAGE_OPT_FAST ?= -O1
COVERAGE_OPT_SLOW ?= -O0

$(COVERAGE_BIN): $(TB_TOP) $(wildcard $(TB_DIR)/*.svh) $(COVERAGE_LIB) $(wildcard $(TDR_ROOT)/rtl/*.sv)
	@start=$$(date +%s); \
	verilator --binary --timing --coverage-line --coverage-user --assert -j $(COVERAGE_JOBS) \
	  -Wno-fatal -Wno-lint -Wno-style -O2 --Mdir $(COVERAGE_DIR)/obj \
	  --output-split 4000 --output-split-cfuncs 400 \
	  -MAKEFLAGS "OPT_FAST=$(COVERAGE_OPT_FAST) OPT_SLOW=$(COVERAGE_OPT_SLOW) OPT_GLOBAL=$(COVERAGE_OPT_SLOW)" \
	  -f $(TB_LIST) $(TB_TOP) $(COVERAGE_LIB) -LDFLAGS -lm \
	  --top-module tb -GSYM_PER_CLK=$(TOP_SIZE) +incdir+$(TDR_ROOT)/rtl \
	  > $(COVERAGE_DIR)/build.log 2>&1 || { tail -n 30 $(COVERAGE_DIR)/build.log; exit 1; }; \
	echo "coverage build: $$(( $$(date +%s) - start )) s with $(COVERAGE_JOBS) jobs" \
	  | tee $(COVERAGE_DIR)/build_time.txt

# Every CI run at the coverage build's size, through the known-failures list,
# COVERAGE_PARALLEL at a time. Each run keeps its own data file and log, and
# prints its verdict as one line when it ends. A failing run still writes its
# data, because of +no_fatal. The report lists every cover point with its
# count, and a point that no run reaches fails unless the known-failures list
# names it.
COVERAGE_PARALLEL ?= 4

coverage: $(COVERAGE_BIN)
	@rm -f $(COVERAGE_DIR)/*.dat
	@{ echo "@@leaf runs coverage runs"; \
	printf '%s\n' $(COVERAGE_RUNS) | xargs -P $(COVERAGE_PARALLEL) -n 1 sh -c ' \
	  entry=$$1; test=$${entry%%:*}; rest=$${entry#*:}; rest=$${rest#*:}; \
	  seed=$${rest%%:*}; options=$$(echo "$${rest#*:}" | tr , " "); \
	  stimulus=$$(for option in $$options; do case $$option in \
	    +measure_symbols=* | +link_timeout=* | +max_cycles=*) ;; +*) printf " %s" "$$option" ;; esac; done); \
	  name="$$test N=$(TOP_SIZE) seed $$seed$$stimulus"; \
	  tag=$${test}_s$${seed}$$(echo "$$options" | tr -dc a-z0-9_); \
	  (cd $(COVERAGE_DIR) && ./obj/Vtb +test=$$test +seed=$$seed $$options $(COVERAGE_RUN_ARGS) \
	    +verilator+coverage+file+$$tag.dat > $$tag.log 2>&1); \
	  if grep -q "^$$test: [0-9]* passed, 0 failed" $(COVERAGE_DIR)/$$tag.log; then \
	    echo "pass $$name"; \
	  else \
	    echo "FAIL $$name ($(COVERAGE_DIR)/$$tag.log)"; \
	  fi' run; \
	echo "@@status 0"; } | $(call known_filter,coverage runs); runs=$$?; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/*.dat && \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/annotate.log || runs=1; \
	python3 $(COVERAGE_REPORT) $(COVERAGE_DIR)/merged.dat --rtl $(TDR_ROOT)/rtl \
	  --exclusions $(COVERAGE_EXCLUSIONS) --target $(COVERAGE_TARGET) \
	  > $(COVERAGE_DIR)/summary.txt; report=$$?; \
	{ echo "@@leaf whole line and branch coverage"; grep -v -E '^(pass|FAIL) cover ' \
	    $(COVERAGE_DIR)/summary.txt; echo "@@status $$report"; \
	  echo "@@leaf runs cover points"; grep -E '^(pass|FAIL) cover ' $(COVERAGE_DIR)/summary.txt; \
	  echo "@@status 0"; } | $(call known_filter,coverage report); points=$$?; \
	test $$runs -eq 0 && test $$points -eq 0

# The coverage check as one leaf of the known-failures list
ci-coverage:
	@{ $(call leaf,whole,coverage,$(TDR_ROOT)/dv/dv.mk,coverage); } | $(call known_filter,coverage)

# Mutants of the listed units that have a catching test in the table, each
# applied to a copy and run against that test, MUTANT_JOBS at a time. Any
# survivor fails the target. The equivalence proofs take minutes each, so only
# make mutants-all, which runs the whole table, proves them again.
MUTANT_UNITS ?= fe cdc tr eq pal foe cpe det dif ctl mon csr
MUTANT_JOBS ?= 2

test-mutants:
	python3 $(TDR_ROOT)/dv/mutants/run_mutants.py run --tested --no-proofs --jobs $(MUTANT_JOBS) \
	  --units $(MUTANT_UNITS)

# Acceptance runs outside CI
ACCEPT_FORMATS ?= 0 1 2 3 4
ACCEPT_START_DB ?= 6.0
ACCEPT_STOP_DB ?= 20.0
ACCEPT_SYMBOLS ?= 1000000
ACCEPT_DIR := $(DV_BUILD)/accept
BER_SWEEP_FIXED := $(DV_BUILD)/ber_sweep_fixed
BER_SWEEP_DOUBLE := $(DV_BUILD)/ber_sweep_double
BER_SWEEP_DEPS := $(CHANNEL_DIR)/ber_sweep.c $(CHANNEL_SOURCES) $(CHANNEL_DIR)/tdr_channel.h $(MODEL_HEADERS)

$(BER_SWEEP_FIXED): $(BER_SWEEP_DEPS) $(MODEL_LIB)
	@mkdir -p $(dir $@)
	$(CC) $(DV_CFLAGS) -I$(CHANNEL_DIR) -I$(MODEL_DIR) $(CHANNEL_DIR)/ber_sweep.c $(CHANNEL_SOURCES) \
	  $(MODEL_LIB) -lm -o $@

$(BER_SWEEP_DOUBLE): $(BER_SWEEP_DEPS) $(MODEL_LIB_DOUBLE)
	@mkdir -p $(dir $@)
	$(CC) $(DV_CFLAGS) -DTDR_MODEL_DOUBLE -I$(CHANNEL_DIR) -I$(MODEL_DIR) $(CHANNEL_DIR)/ber_sweep.c \
	  $(CHANNEL_SOURCES) $(MODEL_LIB_DOUBLE) -Wl,-rpath,$(dir $(MODEL_LIB_DOUBLE)) -lm -o $@

# Crossing of 3.8e-3 for the fixed-point and the double chain over the same
# link, within 0.3 dB of each other, then one RTL run at the fixed crossing
# to show that the RTL follows the fixed-point chain there. The sweeps are
# kept as files, so a second call after an RTL change runs only the RTL.
#
# A point of 10^6 symbols takes about 40 s on an idle machine, so a 0.1 dB
# walk over the whole range would take hours per chain. Each sweep first
# brackets the crossing in 1 dB steps down from ACCEPT_STOP_DB on a tenth of
# the symbols (at least 20,000), stopping at the first point above 3.8e-3.
# From that point it walks up in 0.1 dB steps at the full symbol count and
# interpolates log BER between the last point above the target and the
# first one below. A point whose link does not come up within 10^6 symbols
# counts as above the target, and where one comes just before the first
# point below, that point is taken as the crossing. A sweep that finds no
# crossing, or whose first 0.1 dB point is already below the target, prints
# "crossing none" and fails.
ACCEPT_SIZE ?= 8
# The sweep's own bring-up limit of 10^6 symbols, in clocks
ACCEPT_LINK_TIMEOUT = $$(( 1000000 / $(ACCEPT_SIZE) ))

$(ACCEPT_DIR)/fixed_%.txt: $(BER_SWEEP_FIXED)
	@mkdir -p $(ACCEPT_DIR)
	$(BER_SWEEP_FIXED) $* $(ACCEPT_START_DB) $(ACCEPT_STOP_DB) $(ACCEPT_SYMBOLS) $(ACCEPT_SIZE) \
	  > $@.part || true
	mv $@.part $@

$(ACCEPT_DIR)/double_%.txt: $(BER_SWEEP_DOUBLE)
	@mkdir -p $(ACCEPT_DIR)
	$(BER_SWEEP_DOUBLE) $* $(ACCEPT_START_DB) $(ACCEPT_STOP_DB) $(ACCEPT_SYMBOLS) $(ACCEPT_SIZE) \
	  > $@.part || true
	mv $@.part $@

accept-ber: $(foreach format,$(ACCEPT_FORMATS),$(ACCEPT_DIR)/fixed_$(format).txt $(ACCEPT_DIR)/double_$(format).txt)
	@pass=0; fail=0; \
	for format in $(ACCEPT_FORMATS); do \
	  fixed=$$(awk '/crossing [0-9]/ {print $$4}' $(ACCEPT_DIR)/fixed_$$format.txt); \
	  double=$$(awk '/crossing [0-9]/ {print $$4}' $(ACCEPT_DIR)/double_$$format.txt); \
	  if [ -n "$$fixed" ] && [ -n "$$double" ] && \
	     awk -v a=$$fixed -v b=$$double 'BEGIN {exit !(a - b <= 0.3 && b - a <= 0.3)}'; then \
	    point=$$(awk -v a=$$fixed 'BEGIN {printf "%.1f", a}'); \
	    log=$(ACCEPT_DIR)/rtl_$$format.log; \
	    if $(SIM) -f $(TB_LIST) $(TB_INCLUDES) $(TB_TOP) $(TB_C) --top tb --seed 1 \
	         -GSYM_PER_CLK=$(ACCEPT_SIZE) +test=ber_point +seed=1 +format=$$format +esn0_db=$$point \
	         +measure_symbols=$(ACCEPT_SYMBOLS) +link_timeout=$(ACCEPT_LINK_TIMEOUT) +max_cycles=4000000 \
	         > $$log 2>&1 \
	       && grep -q "^ber_point: [0-9]* passed, 0 failed" $$log; then \
	      pass=$$((pass + 1)); \
	      echo "pass format $$format: fixed $$fixed dB, double $$double dB, RTL at $$point dB:" \
	        "$$(grep -m 1 '^ber_point: format' $$log)"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL format $$format: RTL run at $$point dB ($$log)"; \
	    fi; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL format $$format: fixed '$$fixed' dB, double '$$double' dB"; \
	  fi; \
	done; \
	echo "accept-ber: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Phase accuracy of the PM-16-QAM two-stage estimator: the RTL's phase error
# in the cpe unit testbench, which checks every beat against the fixed-point
# model, against the double model over the same stimulus, both windows equal
# to W. Each point must be within 10%, and at the coarse-only point the
# two-stage estimate must be the better one.
ACCEPT_PHASE_DB ?= 6 8 10 12 14 16 18 20
ACCEPT_PHASE_WINDOWS ?= 20 200
ACCEPT_PHASE_COARSE_DB ?= 16
ACCEPT_PHASE_SYMBOLS ?= 400000
ACCEPT_PHASE_SIZE ?= 8
ACCEPT_PHASE_SEED ?= 1

# $(1) Es/N0, $(2) window, $(3) fine window, $(4) log
accept_phase_rtl = $(SIM) -f $(UNIT_SIM_LIST) $(UNIT_DIR)/tb_cpe.sv $(UNIT_C_cpe) -I$(MODEL_DIR) \
  -I$(UNIT_DIR) --top tb --seed $(ACCEPT_PHASE_SEED) -GSYM_PER_CLK=$(ACCEPT_PHASE_SIZE) \
  -GMAX_CYCLES=$$(( $(ACCEPT_PHASE_SYMBOLS) / $(ACCEPT_PHASE_SIZE) + 1000 )) +test=phase \
  +seed=$(ACCEPT_PHASE_SEED) +esn0_db=$(1) +window=$(2) +window_fine=$(3) \
  +symbols=$(ACCEPT_PHASE_SYMBOLS) > $(4) 2>&1 && awk '/phase std/ {print $$5}' $(4)

.PHONY: accept-phase

accept-phase: $(PHASE_MODEL_DOUBLE)
	@mkdir -p $(ACCEPT_DIR)
	@pass=0; fail=0; \
	for window in $(ACCEPT_PHASE_WINDOWS); do \
	  fine=; \
	  for db in $(ACCEPT_PHASE_DB); do \
	    log=$(ACCEPT_DIR)/phase_w$${window}_$${db}db.log; \
	    double=$$($(PHASE_MODEL_DOUBLE) $(ACCEPT_PHASE_SIZE) $$db $$window $$window \
	      $(ACCEPT_PHASE_SYMBOLS) $(ACCEPT_PHASE_SEED) | awk '/phase std/ {print $$3}'); \
	    rtl=$$($(call accept_phase_rtl,$$db,$$window,$$window,$$log)); \
	    if [ "$$db" = "$(ACCEPT_PHASE_COARSE_DB)" ]; then fine=$$rtl; fi; \
	    if [ -n "$$double" ] && [ -n "$$rtl" ] && \
	       awk -v r=$$rtl -v d=$$double 'BEGIN {exit !(r <= 1.1 * d && r >= 0.9 * d)}'; then \
	      pass=$$((pass + 1)); echo "pass W $$window, $$db dB: RTL $$rtl rad, double $$double rad"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL W $$window, $$db dB: RTL '$$rtl' rad, double '$$double' rad ($$log)"; \
	    fi; \
	  done; \
	  db=$(ACCEPT_PHASE_COARSE_DB); \
	  log=$(ACCEPT_DIR)/phase_w$${window}_$${db}db_coarse.log; \
	  coarse=$$($(call accept_phase_rtl,$$db,$$window,0,$$log)); \
	  if [ -n "$$coarse" ] && [ -n "$$fine" ] && awk -v f=$$fine -v c=$$coarse 'BEGIN {exit !(f < c)}'; then \
	    pass=$$((pass + 1)); echo "pass W $$window, $$db dB: two-stage $$fine rad, coarse $$coarse rad"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL W $$window, $$db dB: two-stage '$$fine' rad, coarse '$$coarse' rad ($$log)"; \
	  fi; \
	done; \
	echo "accept-phase: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Timing lock at N = 64 from a random phase through a +/-50 ppm ramp, 10^6
# symbols, at the PM-QPSK Es/N0 of the BER target
ACCEPT_TIMING_ARGS := +esn0_db=9.3,+max_cycles=2000000

accept-timing:
	$(call run_list,accept-timing,timing_lock:64:1:$(ACCEPT_TIMING_ARGS) \
	  timing_lock:64:2:$(ACCEPT_TIMING_ARGS) timing_lock:64:3:$(ACCEPT_TIMING_ARGS))

# The same at N = 8 on four seeds at 11 dB and 9.3 dB, outside CI. N = 8
# misses the 0.02 symbol of the check, so the target fails while that limit
# stands. Each run's RMS line is printed at the end.
ACCEPT_TIMING_N8_DB ?= 11 9.3
ACCEPT_TIMING_N8_SEEDS ?= 1 2 3 4
ACCEPT_TIMING_N8_RUNS := $(foreach db,$(ACCEPT_TIMING_N8_DB),$(foreach seed,$(ACCEPT_TIMING_N8_SEEDS), \
  timing_lock:8:$(seed):+esn0_db=$(db)))

.PHONY: accept-timing-n8

accept-timing-n8:
	$(call run_list,accept-timing-n8,$(ACCEPT_TIMING_N8_RUNS)); status=$$?; \
	for db in $(ACCEPT_TIMING_N8_DB); do for seed in $(ACCEPT_TIMING_N8_SEEDS); do \
	  log=$(DV_BUILD)/logs/timing_lock_n8_s$${seed}esn0_db$$(echo $$db | tr -dc '0-9').log; \
	  echo "seed $$seed, $$db dB: $$(grep -h 'RMS' $$log | grep -v 'check failed' || echo "no RMS line in $$log")"; \
	done; done; exit $$status

# Format switches on a live link at N = 64: all 20 ordered pairs in each run,
# the four lane offsets together reach every lane, and D = 8 and 32 put the y
# boundary in the same beat or the next depending on the lane. Then slips
# between arm and commit, PPM on an odd D at N = 8, and a loss of signal in
# flight.
ACCEPT_SWITCH_RUNS := switch:64:1:+pol_delay=8,+lane_offset=0,+max_cycles=2000000 \
  switch:64:2:+pol_delay=32,+lane_offset=36,+max_cycles=2000000 \
  switch:64:3:+pol_delay=8,+lane_offset=8,+max_cycles=2000000 \
  switch:64:4:+pol_delay=32,+lane_offset=44,+max_cycles=2000000 \
  switch:64:5:+pol_delay=8,+slips=1,+max_cycles=4000000 switch:8:4:+pol_delay=9 inflight:8:1:+cause=los

accept-switch:
	$(call run_list,accept-switch,$(ACCEPT_SWITCH_RUNS))

accept: accept-ber accept-phase accept-timing accept-switch

# Link runs: exact re-anchoring on an ambiguous framer report, the four
# rows of ctl's candidate table with an ambiguous report or candidate and an
# ambiguous report on the x prediction (7 to 15 s each), report re-anchors on
# a dropping link at N = 8, and the track tests in CI, the rate ramp at
# N = 4, 8, 16 and 64 and the forcing at N = 4, 8 and 16, and 10^6 symbols
# of PM-2-PPM-QPSK at 7.8 dB with the link up, at two seeds that saw a false
# slide before the slide detector's confidence rule (about 20 s each). The
# forcing at 4,500 ppm at N = 64 is a long run.
TRACK_SIZES := 4 $(TOP_SIZE) 16
LINK_RUNS ?= report_ambiguous:$(TOP_SIZE):1: $(foreach row,0 1 2 3 4,report_rows:$(TOP_SIZE):1:+row=$(row)) \
  report_anchor:$(TOP_SIZE):1:+slip_rate_ppm=3000 track_ramp:64:1: \
  $(foreach size,$(TRACK_SIZES),track_ramp:$(size):1:) $(foreach size,$(TRACK_SIZES),track_force:$(size):1:) \
  threshold_track:$(TOP_SIZE):1: threshold_track:$(TOP_SIZE):7:
LINK_LONG_RUNS ?= track_force:64:1:+max_cycles=120000
LONG_RUNS += $(LINK_LONG_RUNS)
DV_CI_TARGETS += test-link
COVERAGE_RUNS += $(foreach entry,$(LINK_RUNS),$(if $(filter $(TOP_SIZE),$(word 2,$(subst :, ,$(entry)))),$(entry)))

.PHONY: test-link

test-link:
	$(call run_list,link,$(LINK_RUNS))

# Gate-level runs of a synthesized netlist of tdr_top, outside CI. The top
# Makefile builds the netlist and passes it with the cell models (GLS_NETLIST,
# GLS_CELLS). Traffic is PM-QPSK with every use-case impairment, cut short but
# past link-up, with every output beat checked against the model.
GLS_DIR := $(DV_BUILD)/gls
GLS_MODELS := $(TDR_ROOT)/dv/models/tdr_fakeram_model.sv \
  $(filter-out %/tdr_fakeram_model.sv,$(wildcard $(TDR_ROOT)/dv/models/*.sv))
GLS_PACKAGES := $(addprefix $(TDR_ROOT)/rtl/,$(shell grep -o '[a-z_]*_pkg\.sv' $(TDR_ROOT)/rtl/tdr.f))
GLS_LIST = $(GLS_PACKAGES) $(GLS_MODELS) $(GLS_NETLIST) $(GLS_CELLS)
GLS_TRAFFIC_ARGS ?= +measure_symbols=20000 +link_timeout=12000 +max_cycles=20000
GLS_XSTART_ARGS ?= +check_clocks=400

.PHONY: gls-traffic gls-xstart

gls-traffic:
	@test -f "$(GLS_NETLIST)" || { echo "no netlist: $(GLS_NETLIST)" >&2; exit 1; }
	@mkdir -p $(GLS_DIR)
	cd $(GLS_DIR) && $(SIM) $(SIM_NETLIST) +define+TDR_NETLIST +incdir+$(TDR_ROOT)/rtl $(GLS_LIST) \
	  $(TB_INCLUDES) $(TB_TOP) $(TB_C) --top tb --seed 1 +test=traffic +seed=1 \
	  $(GLS_TRAFFIC_ARGS) > traffic.log 2>&1; status=$$?; tail -n 8 traffic.log; \
	  test $$status -eq 0 && grep -q "^traffic: [0-9]* passed, 0 failed" traffic.log

gls-xstart:
	@test -f "$(GLS_NETLIST)" || { echo "no netlist: $(GLS_NETLIST)" >&2; exit 1; }
	@mkdir -p $(GLS_DIR)
	cd $(GLS_DIR) && $(SIM) $(SIM_NETLIST) +define+TDR_NETLIST +incdir+$(TDR_ROOT)/rtl $(GLS_LIST) \
	  $(TB_DIR)/tb_xstart.sv --top tb --seed 1 $(GLS_XSTART_ARGS) > xstart.log 2>&1; \
	  status=$$?; grep "^xstart" xstart.log | tail -n 12; \
	  test $$status -eq 0 && grep -q "^xstart: [0-9]* passed, 0 failed" xstart.log
