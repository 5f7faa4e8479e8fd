# REPLAY TESTS
# One gdf_top against a closed-loop model far end, with a twin model driven by
# the design's own inputs and compared every cycle. Every test runs the same
# binary and reads the loop and noise model files that the link tests use.

REPLAY_TESTS := replay_master replay_slave replay_retrain replay_reset replay_master_loop5
REPLAY_TESTS += replay_impulse_long replay_agc_step_slave
REPLAY_TESTS += replay_slave_loop5 replay_master_crossed_pam8 replay_slave_crossed_pam8
REPLAY_TESTS += replay_slave_rate2_third replay_master_rate2_third

REPLAY_DIR      = $(TEST_BUILD)/replay
REPLAY_MODEL    = $(REPLAY_DIR)/model
REPLAY_SEED    ?= 1
REPLAY_CYCLES  ?= 12000000
REPLAY_TIMEOUT ?= 900
REPLAY_ARGS    ?=
REPLAY_PYTHON  ?= python3

# Received symbols a test runs, 0 for cold start into data mode and 3000 data
# decisions. The slave reaches data mode in about 110,000 symbols. The master
# times out in phase 2 on this loop and trains only after a retrain, which takes
# too long for every run, so it stops after the quiet state that follows the
# timeout. REPLAY_FULL=1 runs every test into data mode.
REPLAY_SYMBOLS_replay_master  ?= 130000
REPLAY_SYMBOLS_replay_slave   ?= 0
REPLAY_SYMBOLS_replay_retrain ?= 0
REPLAY_SYMBOLS_replay_reset   ?= 60000

# The master on loop5 in PAM-16, where the far end is ready long before the master enters phase 3B, through
# the switch to data mode.
REPLAY_SYMBOLS_replay_master_loop5 ?= 145000
REPLAY_TEST_ARGS_replay_master_loop5 = +loop=loop5 +const=3

# The slave through one burst of ten noise-model lengths and through a 3 dB level step and back,
# each from 10,000 data decisions on. They run longer than the cold start of replay_slave.
REPLAY_SYMBOLS_replay_impulse_long   ?= 0
REPLAY_TIMEOUT_replay_impulse_long   ?= 1800
REPLAY_SYMBOLS_replay_agc_step_slave ?= 0
REPLAY_TIMEOUT_replay_agc_step_slave ?= 2400
# The slave on loop5 in PAM-16, and both roles on loop 1 in PAM-8 on a crossed pair, into data mode and
# through the first 10,000 data symbols, where the link marks the slave's beats suspect.
REPLAY_SYMBOLS_replay_slave_loop5 ?= 0
REPLAY_TEST_ARGS_replay_slave_loop5 = +loop=loop5 +const=3
REPLAY_SYMBOLS_replay_master_crossed_pam8 ?= 0
REPLAY_TEST_ARGS_replay_master_crossed_pam8 = +crossed=1 +const=2 +data_symbols=10000
REPLAY_SYMBOLS_replay_slave_crossed_pam8 ?= 0
REPLAY_TEST_ARGS_replay_slave_crossed_pam8 = +crossed=1 +const=2 +data_symbols=10000
# Both roles at rate step 2 in PAM-8 on a third of the activation timers, as link_rate2_third_pam8. They read
# the link tests' loop model, which holds every rate step.
REPLAY_SYMBOLS_replay_slave_rate2_third ?= 0
REPLAY_TEST_ARGS_replay_slave_rate2_third = +rate=2 +timers=3 +const=2 +channel=$(LINK_MODEL)
REPLAY_SYMBOLS_replay_master_rate2_third ?= 0
REPLAY_TEST_ARGS_replay_master_rate2_third = +rate=2 +timers=3 +const=2 +channel=$(LINK_MODEL)
build-replay_slave_rate2_third build-replay_master_rate2_third: link-model
ifeq ($(REPLAY_FULL),1)
REPLAY_SYMBOLS_replay_master  = 0
REPLAY_CYCLES  = 24000000
REPLAY_TIMEOUT = 3600
endif

REPLAY_MODEL_SRC := $(addprefix dv/tlm/gdf_tlm_,pkg.cpp types.cpp front.cpp ec.cpp dfe.cpp timing.cpp seq.cpp mon.cpp stream.cpp instance.cpp)
REPLAY_FILES     := dv/replay/replay.vlt dv/replay/replay.cpp dv/replay/afe_model.cpp dv/replay/replay_regs.cpp dv/link/link_channel.cpp $(REPLAY_MODEL_SRC)
REPLAY_FLAGS      = -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/replay -I$(CURDIR)/dv/tlm -I$(CURDIR)/dv/link -I$(CURDIR)/sw"

.PHONY: replay-build replay-model

replay-build: T_DIR   = $(REPLAY_DIR)
replay-build: T_TOP   = gdf_top
replay-build: T_FILES = $(addprefix $(CURDIR)/,$(REPLAY_FILES))
replay-build: T_FLAGS = $(REPLAY_FLAGS)
replay-build: T_RTL   = -f $(REPLAY_DIR)/rtl.f
replay-build:
	@mkdir -p $(REPLAY_DIR)
	@flock $(REPLAY_DIR)/build.lock sh -c '\
	  sed -E "s#(^|[[:space:]+])rtl/#\1$(RTL_DIR)/#g" $(RTL_DIR)/gdf.f > $(REPLAY_DIR)/rtl.f.new && \
	  { cmp -s $(REPLAY_DIR)/rtl.f.new $(REPLAY_DIR)/rtl.f || mv $(REPLAY_DIR)/rtl.f.new $(REPLAY_DIR)/rtl.f; } && \
	  $(SIM_HARNESS_BUILD_$(SIM))' || { \
	  echo "replay harness: build failed, see $(REPLAY_DIR)/build.log"; tail -n 20 $(REPLAY_DIR)/build.log; exit 1; }

# Loop and noise models, rate step 0 (4 MBd)
replay-model:
	@mkdir -p $(REPLAY_MODEL)
	@flock $(REPLAY_DIR)/model.lock sh -c '\
	  test -f $(REPLAY_MODEL)/complete || { \
	  $(REPLAY_PYTHON) dv/model/channel.py --out $(REPLAY_MODEL) --rates 0,1 && \
	  $(REPLAY_PYTHON) dv/model/noise.py --out $(REPLAY_MODEL) && \
	  touch $(REPLAY_MODEL)/complete; }' > $(REPLAY_DIR)/model.log 2>&1 || { \
	  echo "replay harness: loop model failed, see $(REPLAY_DIR)/model.log"; tail -n 20 $(REPLAY_DIR)/model.log; exit 1; }

replay_run = $(REPLAY_DIR)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(REPLAY_SEED) \
  +verilator+coverage+file+$(TEST_BUILD)/$(1)/coverage.dat +max_cycles=$(REPLAY_CYCLES) \
  +test=$(1) +seed=$(REPLAY_SEED) +channel=$(REPLAY_MODEL) +package=$(RTL_DIR)/pkg/gdf_pkg.sv \
  +max_symbols=$(REPLAY_SYMBOLS_$(1)) $(REPLAY_TEST_ARGS_$(1)) $(REPLAY_ARGS)

define replay_test
.PHONY: build-$(1) test-$(1)
build-$(1): replay-build replay-model

test-$(1): build-$(1)
	@mkdir -p $(TEST_BUILD)/$(1)
	@sh dv/common/run_test.sh $(1) $(TEST_BUILD)/$(1) $$(or $$(REPLAY_TIMEOUT_$(1)),$(REPLAY_TIMEOUT)) \
	  $$(call replay_run,$(1))
endef

$(foreach test,$(filter-out replay_slave replay_retrain,$(REPLAY_TESTS)),$(eval $(call replay_test,$(test))))

# SLAVE FROM THE RETRAIN
# replay_retrain runs exactly the cold start of replay_slave up to its retrain command, so make test has
# it fork replay_slave there (REPLAY_BRANCHES) and simulates that cold start once. The forked slave
# writes its log, coverage and exit code under its own folder. replay_slave run alone still starts
# from reset.
REPLAY_BRANCHES ?=
REPLAY_FORK      = $(filter replay_slave,$(REPLAY_BRANCHES))
REPLAY_ARGS_replay_retrain = $(if $(REPLAY_FORK),+out=$(TEST_BUILD) +fork_slave=1)

.PHONY: build-replay_slave test-replay_slave build-replay_retrain test-replay_retrain
build-replay_slave build-replay_retrain: replay-build replay-model

test-replay_retrain: build-replay_retrain
	@mkdir -p $(TEST_BUILD)/replay_retrain $(if $(REPLAY_FORK),$(TEST_BUILD)/replay_slave)
	@$(if $(REPLAY_FORK),rm -f $(addprefix $(TEST_BUILD)/replay_slave/,exit status sim.log coverage.dat))
	@sh dv/common/run_test.sh replay_retrain $(TEST_BUILD)/replay_retrain $(REPLAY_TIMEOUT) $(call replay_run,replay_retrain) \
	  $(REPLAY_ARGS_replay_retrain)

ifneq ($(REPLAY_FORK),)
test-replay_slave: build-replay_slave
	@mkdir -p $(TEST_BUILD)/replay_slave
	@sh dv/common/judge_test.sh replay_slave $(TEST_BUILD)/replay_slave "$$(cat $(TEST_BUILD)/replay_slave/exit 2>/dev/null || echo none)"
else
test-replay_slave: build-replay_slave
	@mkdir -p $(TEST_BUILD)/replay_slave
	@sh dv/common/run_test.sh replay_slave $(TEST_BUILD)/replay_slave $(REPLAY_TIMEOUT) $(call replay_run,replay_slave)
endif

# MODEL LINK
# Both ends as closed-loop models, in the link testbench's order of events, with no RTL.
# It reproduces link_cold_start's figures at the same seed and settings. MODEL_LINK_ARGS
# takes +loop, +rate, +const (data constellation code), +seed, +ppm_master, +ppm_slave, +budget, +settle, +traffic, +noise,
# +trace, +level_step, +impulse, +agc_step, +burst, +crossed, +beta, +beta_file, +late_master, +late_slave,
# +steer_free and register overrides such as +cfg=CFG_EC_MU.MU_SHIFT_3=7 (+cfg_master and +cfg_slave for
# one end). +echo_scale, +ideal_canceller, +slave_flywheel_3a and +miss_marker change the model itself and
# have no counterpart in the design.
MODEL_LINK_DIR   = $(TEST_BUILD)/model-link
MODEL_LINK_SRC  := dv/replay/model_link.cpp dv/replay/afe_model.cpp dv/replay/replay_regs.cpp dv/link/link_channel.cpp
MODEL_LINK_SRC  += $(REPLAY_MODEL_SRC)
MODEL_LINK_HDR   = $(wildcard dv/replay/*.h dv/tlm/*.h) dv/link/link_channel.h sw/gdf_regs.h
MODEL_LINK_ARGS ?=
MODEL_LINK_LOG  ?= $(MODEL_LINK_DIR)/run.log

.PHONY: model-link model-link-build

model-link-build: $(MODEL_LINK_DIR)/model_link

$(MODEL_LINK_DIR)/model_link: $(MODEL_LINK_SRC) $(MODEL_LINK_HDR)
	@mkdir -p $(MODEL_LINK_DIR)
	@$(CXX) -std=c++17 -O2 -Idv/replay -Idv/tlm -Idv/link -Isw -o $@ $(MODEL_LINK_SRC) > $(MODEL_LINK_DIR)/build.log 2>&1 || { \
	  echo "model link: build failed, see $(MODEL_LINK_DIR)/build.log"; tail -n 20 $(MODEL_LINK_DIR)/build.log; exit 1; }

model-link: model-link-build link-model
	@status=0; $(MODEL_LINK_DIR)/model_link +channel=$(LINK_MODEL) +model=$(LINK_MODEL) +header=sw/gdf_regs.h \
	  $(MODEL_LINK_ARGS) > $(MODEL_LINK_LOG) 2>&1 || status=$$?; cat $(MODEL_LINK_LOG); exit $$status

# EQUALIZER FIT ON THE LINK'S WINDOW
# The model link with each end's equalizer input and decisions written out, then a least-squares
# fit of the equalizer's structure and the bit-exact equalizer from reset on the same input.
.PHONY: model-link-fit

model-link-fit: model-link-build link-model $(DFE_CHANNEL_DIR)/dfe_channel
	@status=0; $(MODEL_LINK_DIR)/model_link +channel=$(LINK_MODEL) +model=$(LINK_MODEL) +header=sw/gdf_regs.h \
	  +dump=$(MODEL_LINK_DIR)/window $(MODEL_LINK_ARGS) > $(MODEL_LINK_LOG) 2>&1 || status=$$?; \
	  grep '^result: .*slicer SNR' $(MODEL_LINK_LOG); \
	  for end in master slave; do echo "$$end:"; \
	    python3 dv/replay/equalizer_fit.py $(MODEL_LINK_DIR)/window_$$end.txt --driver $(DFE_CHANNEL_DIR)/dfe_channel || status=1; \
	  done; exit $$status
