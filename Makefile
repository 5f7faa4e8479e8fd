# Gostyn-DFE: lint, elaboration, tests, formal proofs, coverage, mutants, synthesis and layout.
# Commands of the synthesis, layout and project simulator tools are in tools/tools.mk.

TOP        := gdf_top
RTL_DIR    ?= rtl
RTL_LIST   := rtl/gdf.f
BUILD      ?= build
TEST_BUILD ?= $(BUILD)/test
CHECKS     := $(BUILD)/checks
SIM        ?= verilator
JOBS       ?= $(shell nproc)

# Models of library macros, given to lint and to every test, never to synthesis
SRAM_MODELS := dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
SRAM_MACROS := RM_IHPSG13_2P_512x32_c2_bm_bist

.PHONY: all ci lint elab test mutants synth synth-unit pnr clean
all: ci

include tools/tools.mk
include dv/common/sim.mk
include dv/tests.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include dv/model/beta.mk

# LINT
VERILATOR_LINT := verilator --lint-only --quiet-stats -Wall --top-module $(TOP) rtl/lint/verilator.vlt

SLANG_LINT := slang -q --top $(TOP) -Wextra -Werror
SLANG_LINT += -Wno-useless-cast  # a width cast that one parameter value makes redundant is needed at others
SLANG_LINT += -Wno-case-redundant-default  # a default arm under unique case sends an unreachable state back to a known one

lint:
	@mkdir -p $(CHECKS)
	@start=$$(date +%s); status=pass; \
	$(VERILATOR_LINT) -f $(RTL_LIST) $(SRAM_MODELS) || status=fail; \
	$(SLANG_LINT) -f $(RTL_LIST) $(SRAM_MODELS) || status=fail; \
	echo $$status > $(CHECKS)/lint; \
	echo "$$start $$(date +%s)" > $(CHECKS)/lint.time; \
	echo "lint: $$status"; \
	test $$status = pass

# TESTS
test:
	@rm -rf $(TEST_BUILD)/results
	@mkdir -p $(TEST_BUILD)/results $(CHECKS)
	@$(MAKE) --no-print-directory -k $(addprefix result-,$(TESTS)) || true
	@sh dv/common/summary.sh $(TEST_BUILD)/results $(TESTS)

result-%:
	@if sh dv/common/timed.sh $(CHECKS)/test-$*.time $(MAKE) --no-print-directory test-$* \
	    > $(TEST_BUILD)/results/$*.log 2>&1; then \
	  echo pass > $(TEST_BUILD)/results/$*; echo "test $*: pass"; \
	else \
	  echo fail > $(TEST_BUILD)/results/$*; echo "test $*: fail"; \
	  tail -n 20 $(TEST_BUILD)/results/$*.log | sed 's/^/  /'; \
	fi
	@cp $(TEST_BUILD)/results/$* $(CHECKS)/test-$*

# MUTANTS
mutants:
	@mkdir -p $(CHECKS)
	@bash dv/mutants/run.sh

# CONTINUOUS INTEGRATION
# timed-NAME runs make NAME and writes its start and end to $(CHECKS)/NAME.time.
timed-%:
	@sh dv/common/timed.sh $(CHECKS)/$*.time $(MAKE) --no-print-directory $*

ci:
	@rm -rf $(CHECKS)
	@$(MAKE) --no-print-directory -k lint timed-elab test formal || true
	@$(MAKE) --no-print-directory timed-coverage-report || true
	@$(MAKE) --no-print-directory timed-mutants || true
	@sh dv/common/summary.sh $(CHECKS) lint elab $(addprefix test-,$(TESTS))

clean:
	rm -rf $(BUILD)
