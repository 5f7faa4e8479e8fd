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

.PHONY: all ci ci-commands ci-coverage lint elab test mutants synth synth-unit pnr clean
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
	@status=pass; \
	$(VERILATOR_LINT) -f $(RTL_LIST) $(SRAM_MODELS) || status=fail; \
	$(SLANG_LINT) -f $(RTL_LIST) $(SRAM_MODELS) || status=fail; \
	python3 sw/gen_regmap.py --check || status=fail; \
	echo $$status > $(CHECKS)/lint; \
	echo "lint: $$status"; \
	test $$status = pass

# TESTS
# The link cases that the cold start forks at data mode wait for its run, see dv/link/link.mk.
LINK_FORKED = $(filter $(LINK_CONVERGED),$(TESTS))
$(addprefix result-,$(LINK_FORKED)): result-link_cold_start
# replay_slave is forked from the run of replay_retrain, see dv/replay/replay.mk.
REPLAY_FORKED = $(if $(filter replay_retrain,$(TESTS)),$(filter replay_slave,$(TESTS)))
$(addprefix result-,$(REPLAY_FORKED)): result-replay_retrain

test:
	@rm -rf $(TEST_BUILD)/results
	@mkdir -p $(TEST_BUILD)/results $(CHECKS)
	@$(MAKE) --no-print-directory -k $(addprefix result-,$(TESTS)) || true
	@sh dv/common/summary.sh $(TEST_BUILD)/results $(TESTS)

result-%:
	@mkdir -p $(TEST_BUILD)/results $(CHECKS)
	@if sh dv/common/timed.sh $(CHECKS)/test-$*.time $(MAKE) --no-print-directory test-$* \
	    LINK_BRANCHES="$(LINK_FORKED)" REPLAY_BRANCHES="$(REPLAY_FORKED)" > $(TEST_BUILD)/results/$*.log 2>&1; then \
	  echo pass > $(TEST_BUILD)/results/$*; echo "test $*: pass"; \
	else \
	  echo fail > $(TEST_BUILD)/results/$*; echo "test $*: fail"; \
	  tail -n 20 $(TEST_BUILD)/results/$*.log | sed 's/^/  /'; \
	fi
	@cp $(TEST_BUILD)/results/$* $(CHECKS)/test-$*
	@cp $(TEST_BUILD)/results/$*.log $(CHECKS)/test-$*.log

# MUTANTS
# mutant-ID runs one row of the table once its catching test has run.
MUTANT_ROWS := $(shell awk -F '\t' 'NR > 1 && NF >= 7 { print $$1 "=" $$7 }' dv/mutants/mutants.tsv)
MUTANT_ALL  := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst =, ,$(row))))
$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(firstword $(subst =, ,$(row))): result-$(lastword $(subst =, ,$(row)))))

mutants:
	@mkdir -p $(CHECKS)
	@bash dv/mutants/run.sh

mutant-%:
	@mkdir -p $(CHECKS) $(BUILD)/mutants
	@MUTANT_IDS=$* MUTANT_JOBS=1 sh dv/common/timed.sh $(CHECKS)/mutant-$*.time bash dv/mutants/run.sh \
	  > $(BUILD)/mutants/$*.log 2>&1; \
	  grep -h "^$* " $(BUILD)/mutants/$*.log || tail -n 1 $(BUILD)/mutants/$*.log

# CONTINUOUS INTEGRATION
# timed-NAME runs make NAME and writes its start and end to $(CHECKS)/NAME.time.
timed-%:
	@sh dv/common/timed.sh $(CHECKS)/$*.time $(MAKE) --no-print-directory $*

# Every check is one goal of a single make, so that the job slots go wherever work is ready. Goals start in the
# order given, so the longest chains come first: the link harness build, the cold start and the cases it forks,
# the replay tests on their own build of the block, of which the retrain forks the slave, and the proofs that take
# minutes. The coverage report waits for every test.
CI_FIRST  := result-link_cold_start result-link_ppm_plus result-link_ppm_minus result-link_crossed_pair
CI_FIRST  += result-replay_retrain result-replay_master result-replay_master_loop5
CI_FIRST  += formal-seq_pair formal-seq_cover_slave
CI_CHECKS := lint elab $(addprefix test-,$(TESTS)) $(addprefix formal-,$(FORMAL_PROOFS))
CI_CHECKS += $(addprefix mutant-,$(MUTANT_ALL)) coverage coverage-points

ci:
	@rm -rf $(CHECKS) $(TEST_BUILD)/results $(FORMAL_DIR)/results
	@mkdir -p $(CHECKS) $(TEST_BUILD)/results $(FORMAL_DIR)/results $(BUILD)/mutants
	@$(MAKE) --no-print-directory -k LINK_BUILD_JOBS=$(JOBS) $(CI_FIRST) timed-lint timed-elab $(addprefix result-,$(TESTS)) \
	  $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix mutant-,$(MUTANT_ALL)) ci-coverage || true
	@sh dv/common/summary.sh $(CHECKS) $(CI_CHECKS)

# Commands that make ci runs besides the system's own, for .ci/run to check
CI_COMMANDS += verilator verilator_coverage slang sby yosys yosys-abc yices-smt2 eqy bitwuzla

ci-commands:
	@echo $(CI_COMMANDS)

ci-coverage: $(addprefix result-,$(TESTS))
	@sh dv/common/timed.sh $(CHECKS)/coverage.time $(MAKE) --no-print-directory coverage-report

clean:
	rm -rf $(BUILD)
