# EQUALIZER UNIT TESTS
# gdf_dfe alone in a C++ harness with the transaction-level model in lockstep.
# Every test runs the same binary, built once a build folder under a lock.

DFE_TESTS := dfe_converge dfe_channels dfe_controls dfe_norm dfe_spacing
DFE_TESTS += dfe_spacing_unit dfe_reset dfe_random dfe_gain_release dfe_gear2_outside

DFE_DIR      = $(TEST_BUILD)/dfe
DFE_FILES   := dv/dfe/dfe_tb.cpp dv/tlm/gdf_tlm_dfe.cpp dv/tlm/gdf_tlm_pkg.cpp dv/tlm/gdf_tlm_types.cpp
DFE_RTL      = $(RTL_DIR)/pkg/gdf_pkg.sv $(wildcard $(RTL_DIR)/common/*.sv) $(sort $(wildcard $(RTL_DIR)/dfe/*.sv))
DFE_SEED    ?= 1
DFE_CYCLES  ?= 5000000
DFE_TIMEOUT ?= 300
DFE_FLAGS    = -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/tlm"

.PHONY: dfe-build

dfe-build: T_DIR   = $(DFE_DIR)
dfe-build: T_TOP   = gdf_dfe
dfe-build: T_FILES = $(addprefix $(CURDIR)/,$(DFE_FILES))
dfe-build: T_FLAGS = $(DFE_FLAGS)
dfe-build: T_RTL   = $(DFE_RTL)
dfe-build:
	@mkdir -p $(DFE_DIR)
	@flock $(DFE_DIR)/build.lock sh -c '$(SIM_HARNESS_BUILD_$(SIM))' || { \
	  echo "equalizer harness: build failed, see $(DFE_DIR)/build.log"; tail -n 20 $(DFE_DIR)/build.log; exit 1; }

define dfe_test
.PHONY: build-$(1) test-$(1)
build-$(1): dfe-build

test-$(1): build-$(1)
	@mkdir -p $(TEST_BUILD)/$(1)
	@sh dv/common/run_test.sh $(1) $(TEST_BUILD)/$(1) $(DFE_TIMEOUT) $(DFE_DIR)/obj/sim \
	  +verilator+rand+reset+2 +verilator+seed+$(DFE_SEED) \
	  +verilator+coverage+file+$(TEST_BUILD)/$(1)/coverage.dat +max_cycles=$(DFE_CYCLES) \
	  +test=$(1) +seed=$(DFE_SEED) +package=$(RTL_DIR)/pkg/gdf_pkg.sv
endef

$(foreach test,$(DFE_TESTS),$(eval $(call dfe_test,$(test))))

# Cases of open review findings, kept out of the test list because they fail while the finding stands
DFE_OPEN := dfe_gear2_noise
$(foreach test,$(DFE_OPEN),$(eval $(call dfe_test,$(test))))

# EQUALIZER ON THE MODEL LOOP
# The bit-exact model alone on the receiver model's sampled loop, against its MMSE solution.
# DFE_CHANNEL_ARGS takes the script's options, then after -- the driver's register overrides.
DFE_CHANNEL_DIR   = $(TEST_BUILD)/dfe-channel
DFE_CHANNEL_SRC  := dv/dfe/dfe_channel.cpp dv/replay/replay_regs.cpp dv/tlm/gdf_tlm_dfe.cpp dv/tlm/gdf_tlm_pkg.cpp
DFE_CHANNEL_SRC  += dv/tlm/gdf_tlm_types.cpp
DFE_CHANNEL_ARGS ?=

.PHONY: dfe-channel

$(DFE_CHANNEL_DIR)/dfe_channel: $(DFE_CHANNEL_SRC) $(wildcard dv/tlm/*.h) dv/replay/replay_regs.h sw/gdf_regs.h
	@mkdir -p $(DFE_CHANNEL_DIR)
	@$(CXX) -std=c++17 -O2 -Idv/tlm -Idv/replay -Isw -o $@ $(DFE_CHANNEL_SRC) > $(DFE_CHANNEL_DIR)/build.log 2>&1 || { \
	  echo "equalizer driver: build failed, see $(DFE_CHANNEL_DIR)/build.log"; tail -n 20 $(DFE_CHANNEL_DIR)/build.log; exit 1; }

dfe-channel: $(DFE_CHANNEL_DIR)/dfe_channel
	@python3 dv/dfe/dfe_channel.py --driver $(DFE_CHANNEL_DIR)/dfe_channel $(DFE_CHANNEL_ARGS)

# BISECTION ON A REFERENCE LOOP
# Every stage of the receive-alone bisection at the M&M lock, the tracking optimum and the MMSE-optimal phase.
DFE_BISECT_LOOP ?= loop3

.PHONY: dfe-bisect

dfe-bisect: $(DFE_CHANNEL_DIR)/dfe_channel
	@python3 dv/dfe/dfe_channel.py --driver $(DFE_CHANNEL_DIR)/dfe_channel --loop $(DFE_BISECT_LOOP) --bisect
