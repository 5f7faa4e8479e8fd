# REGISTER FILE TESTS
# One gdf_top driven through APB, with a front end that only supplies strobes.
# The register list, access types and reset values are read from the software
# header when a test starts, so new rows are tested without a change here.
# Every test runs the same binary, built once a build folder. The width of
# i_paddr is read from the built model, so the tests follow the port.

REGS_TESTS := regs_reset regs_access regs_irq regs_apply regs_sat regs_soft_reset

REGS_DIR     = $(TEST_BUILD)/regs
REGS_SEED   ?= 1
REGS_CYCLES ?= 3000000
REGS_TIMEOUT ?= 300
REGS_FILES  := dv/regs/regs_tests.cpp dv/regs/regs_bench.cpp dv/regs/regs_map.cpp
REGS_FLAGS   = -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/regs -I$(CURDIR)/sw"

.PHONY: regs-build

regs-build: T_DIR   = $(REGS_DIR)
regs-build: T_TOP   = gdf_top
regs-build: T_FILES = $(addprefix $(CURDIR)/,$(REGS_FILES))
regs-build: T_FLAGS = $(REGS_FLAGS)
regs-build: T_RTL   = -f $(REGS_DIR)/rtl.f
regs-build:
	@mkdir -p $(REGS_DIR)
	@flock $(REGS_DIR)/build.lock sh -c '\
	  sed -E "s#(^|[[:space:]+])rtl/#\1$(RTL_DIR)/#g" $(RTL_DIR)/gdf.f > $(REGS_DIR)/rtl.f.new && \
	  { cmp -s $(REGS_DIR)/rtl.f.new $(REGS_DIR)/rtl.f || mv $(REGS_DIR)/rtl.f.new $(REGS_DIR)/rtl.f; } && \
	  $(SIM_HARNESS_BUILD_$(SIM))' || { \
	  echo "register harness: build failed, see $(REGS_DIR)/build.log"; tail -n 20 $(REGS_DIR)/build.log; exit 1; }

define regs_test
.PHONY: build-$(1) test-$(1)
build-$(1): regs-build

test-$(1): build-$(1)
	@mkdir -p $(TEST_BUILD)/$(1)
	@width=$$$$(sed -n 's/.*VL_IN[0-9]*(&i_paddr,\([0-9]*\),0).*/\1/p' $(REGS_DIR)/obj/Vgdf_top.h); \
	sh dv/common/run_test.sh $(1) $(TEST_BUILD)/$(1) $(REGS_TIMEOUT) $(REGS_DIR)/obj/sim \
	  +verilator+rand+reset+2 +verilator+seed+$(REGS_SEED) \
	  +verilator+coverage+file+$(TEST_BUILD)/$(1)/coverage.dat +max_cycles=$(REGS_CYCLES) \
	  +test=$(1) +seed=$(REGS_SEED) +regs_header=$(CURDIR)/sw/gdf_regs.h +paddr_width=$$$$((width + 1))
endef

$(foreach test,$(REGS_TESTS),$(eval $(call regs_test,$(test))))
