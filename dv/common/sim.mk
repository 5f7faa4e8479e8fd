# TEST TEMPLATES
# $(eval $(call sv_test,NAME)) and $(eval $(call cpp_test,NAME)) make
# build-NAME and test-NAME from the variables NAME_TOP, NAME_FILES and the
# optional NAME_RTL, NAME_FLAGS, NAME_CYCLES, NAME_SEED, NAME_TIMEOUT and
# NAME_ARGS. See dv/tests.mk.

TEST_CYCLES  ?= 1000000
TEST_SEED    ?= 1
TEST_TIMEOUT ?= 300
BUILD_JOBS   ?= 2

# COMPILER CACHE
# Harness builds share their testbench, model and runtime files, and a mutant's copy of the RTL differs from
# the original in one line, so the compiles go through ccache where it is installed. The cache lives in the
# build folder, so a fresh clone starts with an empty one.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE   := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# Verilator is the default simulator because it measures line and branch coverage.
TEST_FLAGS := --binary --assert --timing --coverage-line --coverage-user
TEST_FLAGS += --x-assign unique --x-initial unique -O2 --build-jobs $(BUILD_JOBS)
TEST_FLAGS += -Wno-fatal -Wno-lint -Wno-style -Wwarn-IMPLICIT -Werror-IMPLICIT  # lint is its own target, but an implicit net in a testbench is an error

HARNESS_FLAGS := --cc --exe --build --assert --coverage-line --coverage-user
HARNESS_FLAGS += --x-assign unique --x-initial unique -O2 --build-jobs $(BUILD_JOBS)
HARNESS_FLAGS += -Wno-fatal -Wno-lint -Wno-style -Wwarn-IMPLICIT -Werror-IMPLICIT --quiet-build

# Cover modules are bound to the units of every build that holds the package. A bind
# whose unit is not in the build is ignored.
COVER_FILES := $(filter-out %_bind.sv,$(sort $(wildcard dv/coverage/gdf_cover_*.sv))) dv/coverage/gdf_cover_bind.sv
cover_files = $(if $(filter -f %/gdf_pkg.sv,$(1)),$(COVER_FILES))

# A shared harness (link, replay, canceller, equalizer, registers) sets only its folder, T_DIR, and builds there.
T_HARNESS = $(or $(T_BUILD),$(T_DIR))

BUILD_ARGS = -Mdir $(T_HARNESS)/obj --top-module $(T_TOP) -o sim \
  $(T_FLAGS) $(T_RTL) $(SRAM_MODELS) $(call cover_files,$(T_RTL)) $(T_FILES) > $(T_HARNESS)/build.log 2>&1

# Random initial state, seed, coverage file and watchdog budget
BINARY_RUN = $(T_HARNESS)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(T_SEED) \
  +verilator+coverage+file+$(T_DIR)/coverage.dat +max_cycles=$(T_CYCLES) $(T_ARGS)

SIM_BUILD_verilator         = verilator $(TEST_FLAGS) $(BUILD_ARGS)
SIM_RUN_verilator           = $(BINARY_RUN)
SIM_HARNESS_BUILD_verilator = verilator $(HARNESS_FLAGS) $(BUILD_ARGS)
SIM_HARNESS_RUN_verilator   = $(BINARY_RUN)

# A test that runs the binary of another test with the same sources names it in NAME_BUILD, so that the
# harness is built once. Both build into that test's folder under a lock, and the second build finds
# every output up to date.
define test_rules
$(1)_BUILD   ?= $(1)
$(1)_RTL     ?= -f $(TEST_BUILD)/$$($(1)_BUILD)/rtl.f
$(1)_CYCLES  ?= $(TEST_CYCLES)
$(1)_SEED    ?= $(TEST_SEED)
$(1)_TIMEOUT ?= $(TEST_TIMEOUT)

.PHONY: build-$(1) test-$(1)
build-$(1) test-$(1): T_DIR     = $(TEST_BUILD)/$(1)
build-$(1) test-$(1): T_TOP     = $$($(1)_TOP)
build-$(1) test-$(1): T_FILES   = $$($(1)_FILES)
build-$(1) test-$(1): T_FLAGS   = $$($(1)_FLAGS)
build-$(1) test-$(1): T_RTL     = $$($(1)_RTL)
build-$(1) test-$(1): T_CYCLES  = $$($(1)_CYCLES)
build-$(1) test-$(1): T_SEED    = $$($(1)_SEED)
build-$(1) test-$(1): T_TIMEOUT = $$($(1)_TIMEOUT)
build-$(1) test-$(1): T_ARGS    = $$($(1)_ARGS)
build-$(1) test-$(1): T_BUILD   = $(TEST_BUILD)/$$($(1)_BUILD)

build-$(1):
	@mkdir -p $$(T_DIR) $$(T_BUILD)
	@rm -f $$(T_DIR)/status
	@flock $$(T_BUILD)/build.lock sh -c '\
	  sed -E "s#(^|[[:space:]+])rtl/#\1$$(RTL_DIR)/#g" $$(RTL_DIR)/gdf.f > $$(T_BUILD)/rtl.f.new && \
	  { cmp -s $$(T_BUILD)/rtl.f.new $$(T_BUILD)/rtl.f || mv $$(T_BUILD)/rtl.f.new $$(T_BUILD)/rtl.f; } && \
	  sh dv/common/timed.sh $(CHECKS)/build-$(1).time $$($(2)_$$(SIM))' || { echo build-error > $$(T_DIR)/status; \
	  echo "$(1): build failed, see $$(T_BUILD)/build.log"; tail -n 20 $$(T_BUILD)/build.log; exit 1; }

test-$(1): build-$(1)
	@sh dv/common/run_test.sh $(1) $$(T_DIR) $$(T_TIMEOUT) $$($(3)_$$(SIM))
endef

sv_test = $(call test_rules,$(1),SIM_BUILD,SIM_RUN)
cpp_test = $(call test_rules,$(1),SIM_HARNESS_BUILD,SIM_HARNESS_RUN)
