# Reference model and the unit testbenches of tr, eq, pal, cpe and cdc

ifndef TDR_ROOT
TDR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
endif
export TDR_ROOT

# The simulator command line comes from the tools include
ifeq ($(origin sim_random_start),undefined)
include $(TDR_ROOT)/tools/tools.mk
endif

MODEL_DIR := $(TDR_ROOT)/dv/model
UNIT_DIR := $(TDR_ROOT)/dv/unit
MODEL_BUILD := $(TDR_ROOT)/build/model

MODEL_UNITS := common fe cdc tr eq pal foe cpe det dif ctl chain
MODEL_SOURCES := $(foreach unit,$(MODEL_UNITS),$(MODEL_DIR)/tdr_$(unit).c)
MODEL_HEADERS := $(MODEL_DIR)/tdr_model.h $(MODEL_DIR)/tdr_model_int.h
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -O2 -std=gnu11 -Wall -Wextra -fPIC
MODEL_LIBS := -lm

MODEL_LIB := $(MODEL_BUILD)/libtdr_model.a
MODEL_LIB_DOUBLE := $(MODEL_BUILD)/libtdr_model_double.so
MODEL_SELFTEST := $(MODEL_BUILD)/model_selftest

# Unit runs: each test at every symbols-per-clock:seed pair, and one run
# from a random start state
UNIT_SIM_LIST := $(TDR_ROOT)/rtl/tdr_sim.f
UNIT_TR_TESTS ?= steady late early events beyond
UNIT_EQ_TESTS ?= cma switch clear mixed singular
UNIT_CPE_TESTS ?= qam qam_coarse commit mixed phase sp128 sp128_coarse edge loud
UNIT_PAL_TESTS ?= drops inserts drop_insert far short pair_phase
UNIT_CDC_TESTS ?= random impulse tone table swap saturate restart contention
UNIT_RUNS ?= 8:1 4:2 64:3
UNIT_RANDOM_SEED ?= 7
UNIT_OUT := $(TDR_ROOT)/build/model/unit

.PHONY: model-lib model-lib-double model-selftest test-model test-model-selftest test-model-ber \
  test-model-cdc test-model-chain test-unit-tr test-unit-eq test-unit-cpe test-unit-pal test-unit-cdc test-unit phase-model

model-lib: $(MODEL_LIB)
model-lib-double: $(MODEL_LIB_DOUBLE)

$(MODEL_BUILD)/fixed/%.o: $(MODEL_DIR)/%.c $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -c $< -o $@

$(MODEL_BUILD)/double/%.o: $(MODEL_DIR)/%.c $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -DTDR_MODEL_DOUBLE -c $< -o $@

$(MODEL_LIB): $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/fixed/%.o,$(MODEL_SOURCES))
	rm -f $@
	ar rcs $@ $^

$(MODEL_LIB_DOUBLE): $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/double/%.o,$(MODEL_SOURCES) \
  $(MODEL_DIR)/tdr_ber.c)
	$(MODEL_CC) -shared -o $@ $^ $(MODEL_LIBS)

$(MODEL_SELFTEST): $(MODEL_DIR)/model_selftest.c $(MODEL_LIB) $(MODEL_HEADERS) $(TDR_ROOT)/sw/tdr_regs.h
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -I$(TDR_ROOT)/sw $< $(MODEL_LIB) $(MODEL_LIBS) -o $@

model-selftest: $(MODEL_SELFTEST)

test-model: test-model-selftest test-model-ber test-model-cdc test-model-chain

test-model-selftest: $(MODEL_SELFTEST)
	$(MODEL_SELFTEST)

test-model-ber: $(MODEL_LIB_DOUBLE)
	TDR_MODEL_LIB=$(MODEL_LIB_DOUBLE) python3 $(TDR_ROOT)/dv/tests/test_awgn_ber.py

# The cdc model in both builds against the double-precision overlap-save
# reference, the coefficient formula of sw/ and, in the fixed build, the
# link's dispersion at the reach
CDC_SELFTEST_SOURCES := $(UNIT_DIR)/cdc_selftest.c $(UNIT_DIR)/cdc_reference.c $(TDR_ROOT)/sw/tdr_cdc_table.c \
  $(TDR_ROOT)/dv/channel/tdr_channel.c $(TDR_ROOT)/dv/channel/tdr_tx.c
CDC_SELFTEST_DEPS := $(CDC_SELFTEST_SOURCES) $(UNIT_DIR)/cdc_reference.h $(TDR_ROOT)/sw/tdr_cdc_table.h \
  $(TDR_ROOT)/dv/channel/tdr_channel.h $(MODEL_HEADERS)
CDC_SELFTEST_INCLUDES := -I$(MODEL_DIR) -I$(UNIT_DIR) -I$(TDR_ROOT)/dv/channel -I$(TDR_ROOT)/sw

$(MODEL_BUILD)/cdc_selftest_fixed: $(CDC_SELFTEST_DEPS) $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) $(CDC_SELFTEST_INCLUDES) $(CDC_SELFTEST_SOURCES) $(MODEL_LIB) $(MODEL_LIBS) -o $@

$(MODEL_BUILD)/cdc_selftest_double: $(CDC_SELFTEST_DEPS) $(MODEL_LIB_DOUBLE)
	$(MODEL_CC) $(MODEL_CFLAGS) -DTDR_MODEL_DOUBLE $(CDC_SELFTEST_INCLUDES) $(CDC_SELFTEST_SOURCES) \
	  $(MODEL_LIB_DOUBLE) -Wl,-rpath,$(MODEL_BUILD) $(MODEL_LIBS) -o $@

test-model-cdc: $(MODEL_BUILD)/cdc_selftest_fixed $(MODEL_BUILD)/cdc_selftest_double
	@status=0; \
	$(MODEL_BUILD)/cdc_selftest_double || status=1; \
	$(MODEL_BUILD)/cdc_selftest_fixed || status=1; \
	exit $$status

# cdc in the chain model, in both builds: the zero-dispersion delay between
# fe and tr, table loads and a swap at its exact block, soft restart, the
# saturation count, tr's valid run after a soft restart, foe's LO slew and
# tr's predictor over the channel
CHAIN_SELFTEST := $(MODEL_DIR)/chain_selftest.c $(TDR_ROOT)/dv/channel/tdr_channel.c \
  $(TDR_ROOT)/dv/channel/tdr_tx.c
CHAIN_SELFTEST_DEPS := $(CHAIN_SELFTEST) $(TDR_ROOT)/dv/channel/tdr_channel.h $(MODEL_HEADERS)
CHAIN_SELFTEST_INCLUDES := -I$(MODEL_DIR) -I$(TDR_ROOT)/dv/channel

$(MODEL_BUILD)/chain_selftest_fixed: $(CHAIN_SELFTEST_DEPS) $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) $(CHAIN_SELFTEST_INCLUDES) $(CHAIN_SELFTEST) $(MODEL_LIB) $(MODEL_LIBS) -o $@

$(MODEL_BUILD)/chain_selftest_double: $(CHAIN_SELFTEST_DEPS) $(MODEL_LIB_DOUBLE)
	$(MODEL_CC) $(MODEL_CFLAGS) -DTDR_MODEL_DOUBLE $(CHAIN_SELFTEST_INCLUDES) $(CHAIN_SELFTEST) \
	  $(MODEL_LIB_DOUBLE) -Wl,-rpath,$(MODEL_BUILD) $(MODEL_LIBS) -o $@

test-model-chain: $(MODEL_BUILD)/chain_selftest_fixed $(MODEL_BUILD)/chain_selftest_double
	@status=0; \
	$(MODEL_BUILD)/chain_selftest_double || status=1; \
	$(MODEL_BUILD)/chain_selftest_fixed || status=1; \
	exit $$status

# The reach per N in the double build, by bisection over steps of 1% of the
# reach without margin, and the table function's reach against it
.PHONY: cdc-reach
cdc-reach: $(MODEL_BUILD)/cdc_selftest_double
	$(MODEL_BUILD)/cdc_selftest_double reach

# One simulation per line of the run list; a run that cannot start fails
# $(1) unit, $(2) tests
define unit_runs
	@mkdir -p $(UNIT_OUT)
	@pass=0; fail=0; \
	for run in $(UNIT_RUNS); do \
	  size=$${run%%:*}; seed=$${run##*:}; \
	  for test in $(2); do \
	    log=$(UNIT_OUT)/$(1)_$${test}_n$${size}_s$${seed}.log; \
	    if $(SIM) -f $(UNIT_SIM_LIST) $(UNIT_DIR)/tb_$(1).sv $(UNIT_C_$(1)) \
	         $(UNIT_INCLUDES) --top tb --seed $$seed \
	         -GSYM_PER_CLK=$$size +test=$$test +seed=$$seed > $$log 2>&1; then \
	      pass=$$((pass + 1)); echo "pass $(1) $$test N=$$size seed $$seed"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL $(1) $$test N=$$size seed $$seed ($$log)"; \
	      grep -m 5 -E 'expected|Error|error' $$log || tail -n 5 $$log; \
	    fi; \
	  done; \
	done; \
	log=$(UNIT_OUT)/$(1)_random_start.log; \
	if $(SIM) -f $(UNIT_SIM_LIST) $(UNIT_DIR)/tb_$(1).sv $(UNIT_C_$(1)) \
	     $(UNIT_INCLUDES) --top tb --seed $(UNIT_RANDOM_SEED) \
	     $(call sim_random_start,$(UNIT_RANDOM_SEED),tdr_$(1)) \
	     -GSYM_PER_CLK=8 +test=$(firstword $(2)) +seed=$(UNIT_RANDOM_SEED) > $$log 2>&1; then \
	  pass=$$((pass + 1)); echo "pass $(1) random start"; \
	else \
	  fail=$$((fail + 1)); echo "FAIL $(1) random start ($$log)"; \
	  grep -m 5 -E 'expected|Error|error' $$log || tail -n 5 $$log; \
	fi; \
	echo "unit $(1): $$pass passed, $$fail failed"; \
	test $$fail -eq 0
endef

UNIT_INCLUDES := -I$(MODEL_DIR) -I$(UNIT_DIR) -I$(TDR_ROOT)/sw
UNIT_STIM_C := $(UNIT_DIR)/unit_stim.c
UNIT_C_tr := $(MODEL_SOURCES) $(UNIT_STIM_C) $(UNIT_DIR)/unit_tr.c
UNIT_C_eq := $(MODEL_SOURCES) $(UNIT_STIM_C) $(UNIT_DIR)/unit_eq.c
UNIT_C_cpe := $(MODEL_SOURCES) $(UNIT_DIR)/phase_stim.c $(UNIT_DIR)/unit_cpe.c
UNIT_C_pal := $(MODEL_SOURCES) $(UNIT_DIR)/unit_pal.c
UNIT_C_cdc := $(MODEL_SOURCES) $(UNIT_DIR)/cdc_reference.c $(TDR_ROOT)/sw/tdr_cdc_table.c $(UNIT_DIR)/unit_cdc.c

test-unit-tr:
	$(call unit_runs,tr,$(UNIT_TR_TESTS))

test-unit-eq:
	$(call unit_runs,eq,$(UNIT_EQ_TESTS))

test-unit-cpe:
	$(call unit_runs,cpe,$(UNIT_CPE_TESTS))

test-unit-pal:
	$(call unit_runs,pal,$(UNIT_PAL_TESTS))

test-unit-cdc:
	$(call unit_runs,cdc,$(UNIT_CDC_TESTS))

test-unit: test-unit-tr test-unit-eq test-unit-cpe test-unit-pal test-unit-cdc

# The cpe model alone over the phase stimulus of the cpe unit testbench, in
# both builds, for the phase accuracy figures
PHASE_MODEL_FIXED := $(MODEL_BUILD)/phase_model_fixed
PHASE_MODEL_DOUBLE := $(MODEL_BUILD)/phase_model_double
PHASE_MODEL_DEPS := $(UNIT_DIR)/phase_model.c $(UNIT_DIR)/phase_stim.c $(UNIT_DIR)/phase_stim.h \
  $(MODEL_HEADERS)

$(PHASE_MODEL_FIXED): $(PHASE_MODEL_DEPS) $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -I$(UNIT_DIR) $(UNIT_DIR)/phase_model.c \
	  $(UNIT_DIR)/phase_stim.c $(MODEL_LIB) $(MODEL_LIBS) -o $@

$(PHASE_MODEL_DOUBLE): $(PHASE_MODEL_DEPS) $(MODEL_LIB_DOUBLE)
	$(MODEL_CC) $(MODEL_CFLAGS) -DTDR_MODEL_DOUBLE -I$(MODEL_DIR) -I$(UNIT_DIR) \
	  $(UNIT_DIR)/phase_model.c $(UNIT_DIR)/phase_stim.c $(MODEL_LIB_DOUBLE) \
	  -Wl,-rpath,$(MODEL_BUILD) $(MODEL_LIBS) -o $@

phase-model: $(PHASE_MODEL_FIXED) $(PHASE_MODEL_DOUBLE)

# Loss study of the PM-16-QAM chain over the acceptance link, in both builds:
# impairments switched off one at a time and tr, eq and cpe replaced by ideal
# stand-ins, each case reported as its crossing of 3.8e-3
CHANNEL_DIR := $(TDR_ROOT)/dv/channel
LOSS_STUDY_SOURCES := $(CHANNEL_DIR)/loss_study.c $(CHANNEL_DIR)/tdr_tx.c $(CHANNEL_DIR)/tdr_channel.c \
  $(CHANNEL_DIR)/tdr_framer.c
LOSS_STUDY_FIXED := $(MODEL_BUILD)/loss_study_fixed
LOSS_STUDY_DOUBLE := $(MODEL_BUILD)/loss_study_double
LOSS_STUDY_SYMBOLS ?= 400000
LOSS_STUDY_SIZE ?= 8
LOSS_STUDY_SEED ?= 1
LOSS_STUDY_CASES ?=

$(LOSS_STUDY_FIXED): $(LOSS_STUDY_SOURCES) $(CHANNEL_DIR)/tdr_channel.h $(MODEL_LIB) $(MODEL_HEADERS)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(CHANNEL_DIR) -I$(MODEL_DIR) $(LOSS_STUDY_SOURCES) $(MODEL_LIB) \
	  $(MODEL_LIBS) -o $@

$(LOSS_STUDY_DOUBLE): $(LOSS_STUDY_SOURCES) $(CHANNEL_DIR)/tdr_channel.h $(MODEL_LIB_DOUBLE) $(MODEL_HEADERS)
	$(MODEL_CC) $(MODEL_CFLAGS) -DTDR_MODEL_DOUBLE -I$(CHANNEL_DIR) -I$(MODEL_DIR) $(LOSS_STUDY_SOURCES) \
	  $(MODEL_LIB_DOUBLE) -Wl,-rpath,$(MODEL_BUILD) $(MODEL_LIBS) -o $@

.PHONY: loss-study
loss-study: $(LOSS_STUDY_FIXED) $(LOSS_STUDY_DOUBLE)
	$(LOSS_STUDY_FIXED) $(LOSS_STUDY_SYMBOLS) $(LOSS_STUDY_SIZE) $(LOSS_STUDY_SEED) $(LOSS_STUDY_CASES) \
	  > $(MODEL_BUILD)/loss_study_fixed.txt
	$(LOSS_STUDY_DOUBLE) $(LOSS_STUDY_SYMBOLS) $(LOSS_STUDY_SIZE) $(LOSS_STUDY_SEED) $(LOSS_STUDY_CASES) \
	  > $(MODEL_BUILD)/loss_study_double.txt
	grep -h -e '^case' -e '^zero' $(MODEL_BUILD)/loss_study_fixed.txt $(MODEL_BUILD)/loss_study_double.txt

# Slip accounting of the fe and tr models in closed loop over the testbench
# channel: rate ramps beyond tr's follow range, the forced-slip ramp and the
# +/-50 ppm use case, each with its drops, inserts, track-loss cycles and the
# distance between the symbols sent and those accounted for
TRACK_STUDY_SOURCES := $(CHANNEL_DIR)/track_study.c $(CHANNEL_DIR)/tdr_tx.c $(CHANNEL_DIR)/tdr_channel.c
TRACK_STUDY := $(MODEL_BUILD)/track_study

$(TRACK_STUDY): $(TRACK_STUDY_SOURCES) $(CHANNEL_DIR)/tdr_channel.h $(MODEL_LIB) $(MODEL_HEADERS)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(CHANNEL_DIR) -I$(MODEL_DIR) $(TRACK_STUDY_SOURCES) $(MODEL_LIB) \
	  $(MODEL_LIBS) -o $@

.PHONY: track-study test-model-pullin pullin-study
track-study: $(TRACK_STUDY)
	$(TRACK_STUDY) | tee $(MODEL_BUILD)/track_study.txt

# Pull-in of the same closed loop from many acquisitions at N = 64, each
# from reset with the rate offset drawn in +/-50 ppm, a random sampling
# phase and a carrier within +/-2 GHz, at the PM-QPSK Es/N0 of the BER
# target. Any slip fails a seed. About a minute per seed of 160 acquisitions.
# pullin-study takes the longer statistic outside CI.
PULLIN_ACQUISITIONS ?= 160
PULLIN_SEEDS ?= 1 2
PULLIN_STUDY_ACQUISITIONS ?= 320
PULLIN_STUDY_SEEDS ?= 1 2 3 4 5

test-model-pullin: $(TRACK_STUDY)
	@status=0; \
	for seed in $(PULLIN_SEEDS); do $(TRACK_STUDY) pullin $(PULLIN_ACQUISITIONS) $$seed 64 || status=1; done; \
	exit $$status

pullin-study: $(TRACK_STUDY)
	@for seed in $(PULLIN_STUDY_SEEDS); do $(TRACK_STUDY) pullin $(PULLIN_STUDY_ACQUISITIONS) $$seed 64; done \
	  | tee $(MODEL_BUILD)/pullin_study.txt
