# ECHO CANCELLER UNIT TESTS
# gdf_ec alone in a C++ harness with the transaction-level model in lockstep.
# Every test runs the same binary, built once a build folder under a lock.

EC_TESTS := ec_rates ec_spacing ec_converge ec_realign ec_error_source
EC_TESTS += ec_impulse ec_controls ec_reset ec_random ec_bounds ec_step_taps ec_data_mode ec_step_truth
EC_TESTS += ec_step_burst ec_step_learn_burst

EC_DIR      = $(TEST_BUILD)/ec
EC_FILES   := dv/ec/ec_tb.cpp dv/tlm/gdf_tlm_ec.cpp dv/tlm/gdf_tlm_pkg.cpp dv/tlm/gdf_tlm_types.cpp
EC_RTL      = $(RTL_DIR)/pkg/gdf_pkg.sv $(wildcard $(RTL_DIR)/common/*.sv) $(sort $(wildcard $(RTL_DIR)/ec/*.sv))
EC_SEED    ?= 1
EC_CYCLES  ?= 5000000
EC_TIMEOUT ?= 300
EC_FLAGS    = -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/tlm"
EC_MODEL    = $(EC_DIR)/model
EC_PYTHON  ?= python3

# The full-duplex test runs about 222,000 passes and the step-tap truth test about 110,000.
EC_CYCLES_ec_data_mode  = 8000000
EC_TIMEOUT_ec_data_mode = 1800
EC_CYCLES_ec_step_truth  = 6000000
EC_TIMEOUT_ec_step_truth = 1800

.PHONY: ec-build ec-model

ec-build: T_DIR   = $(EC_DIR)
ec-build: T_TOP   = gdf_ec
ec-build: T_FILES = $(addprefix $(CURDIR)/,$(EC_FILES))
ec-build: T_FLAGS = $(EC_FLAGS)
ec-build: T_RTL   = $(EC_RTL)
ec-build:
	@mkdir -p $(EC_DIR)
	@flock $(EC_DIR)/build.lock sh -c '$(SIM_HARNESS_BUILD_$(SIM))' || { \
	  echo "echo canceller harness: build failed, see $(EC_DIR)/build.log"; tail -n 20 $(EC_DIR)/build.log; exit 1; }

# Echo pulses of the loop model at 4 MBd, for the test at moving phases
ec-model:
	@mkdir -p $(EC_MODEL)
	@flock $(EC_DIR)/model.lock sh -c '\
	  test -f $(EC_MODEL)/complete || { \
	  $(EC_PYTHON) dv/model/channel.py --out $(EC_MODEL) --rates 0 && touch $(EC_MODEL)/complete; }' \
	  > $(EC_DIR)/model.log 2>&1 || { \
	  echo "echo canceller harness: loop model failed, see $(EC_DIR)/model.log"; tail -n 20 $(EC_DIR)/model.log; exit 1; }

define ec_test
.PHONY: build-$(1) test-$(1)
build-$(1): ec-build

test-$(1): build-$(1)
	@mkdir -p $(TEST_BUILD)/$(1)
	@sh dv/common/run_test.sh $(1) $(TEST_BUILD)/$(1) $(or $(EC_TIMEOUT_$(1)),$(EC_TIMEOUT)) $(EC_DIR)/obj/sim \
	  +verilator+rand+reset+2 +verilator+seed+$(EC_SEED) \
	  +verilator+coverage+file+$(TEST_BUILD)/$(1)/coverage.dat +max_cycles=$(or $(EC_CYCLES_$(1)),$(EC_CYCLES)) \
	  +test=$(1) +seed=$(EC_SEED) +package=$(RTL_DIR)/pkg/gdf_pkg.sv +channel=$(EC_MODEL)
endef

$(foreach test,$(EC_TESTS),$(eval $(call ec_test,$(test))))

build-ec_step_taps: ec-model
build-ec_step_burst: ec-model
build-ec_step_learn_burst: ec-model
build-ec_data_mode: ec-model
build-ec_step_truth: ec-model
