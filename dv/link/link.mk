# LINK TESTS
# Two instances of gdf_top joined by the loop model in one C++ harness. Every
# link test runs the same binary and reads the same loop and noise model files,
# so both are built once a build folder. A lock keeps parallel test targets
# from building them twice.

LINK_TESTS := link_cold_start link_reset_hard_master link_reset_hard_slave
LINK_TESTS += link_reset_soft_master link_reset_soft_slave link_rx_backpressure
LINK_TESTS += link_rate_change link_crossed_pair link_impulse_burst link_ppm_plus link_ppm_minus
LINK_TESTS += link_crossed_pam8 link_crossed_pam16 link_crossed_pam32
LINK_TESTS += link_pam4 link_pam8 link_pam16 link_pam32 link_agc_step_master link_agc_step_slave
LINK_TESTS += link_margin
LINK_TESTS += link_silent_reset_hard_master link_silent_reset_hard_slave link_silent_reset_soft_master
LINK_TESTS += link_silent_reset_soft_slave link_silent_cut_master link_silent_cut_slave link_silent_marker_burst
LINK_TESTS += link_rate2_pam8 link_rate3_pam16 link_rate4_pam4 link_rate5_pam4 link_rate6_pam8 link_rate7_pam16
LINK_TESTS += link_rate2_third_pam8
LINK_TESTS += link_agc_step_small link_impulse_long link_agc_step_master_pam16 link_agc_drop_master_pam16
LINK_TESTS += link_reset_phase1_slave link_reset_phase1_master link_retrain_phase1_master
LINK_TESTS += link_beta_ramp link_beta_ramp_burst
LINK_TESTS += link_const_apply_drain link_const_apply_drain_rate link_reset_first_cycle_hard link_reset_first_cycle_soft

LINK_DIR      = $(TEST_BUILD)/link
LINK_MODEL    = $(LINK_DIR)/model
LINK_FILES   := dv/link/link.vlt dv/link/link_tests.cpp dv/link/link_bench.cpp dv/link/link_channel.cpp
LINK_FILES   += dv/tlm/gdf_tlm_front.cpp dv/tlm/gdf_tlm_types.cpp dv/tlm/gdf_tlm_pkg.cpp
LINK_SEED    ?= 1
LINK_CYCLES  ?= 20000000
LINK_TIMEOUT ?= 3600
LINK_ARGS    ?=
LINK_PYTHON  ?= python3

# PAM-16 and PAM-32 run on a short loop, which the loop model must provide, because loop 1
# leaves the receiver model below the PAM-16 margin.
LINK_SHORT_LOOP ?= loop5
LINK_ARGS_link_pam16         = +loop=$(LINK_SHORT_LOOP)
LINK_ARGS_link_crossed_pam16 = +loop=$(LINK_SHORT_LOOP)
LINK_ARGS_link_pam32         = +loop=$(LINK_SHORT_LOOP)
LINK_ARGS_link_crossed_pam32 = +loop=$(LINK_SHORT_LOOP)
LINK_ARGS_link_agc_step_master_pam16 = +loop=$(LINK_SHORT_LOOP)
LINK_ARGS_link_agc_drop_master_pam16 = +loop=$(LINK_SHORT_LOOP)

# COVER RUNS AT THE OTHER RATES
# One cold start at each rate step from 2 to 7 on loop 1, each in one data constellation, so that every
# rate step and the data constellations that hold data enter data mode at the top level. CI runs rate
# steps 2 to 5 on the activation timers at half, and make link-extended the two slowest. At rate step 6
# the master does not open its eye within a shortened phase 2, so it keeps the reset timers. The run at
# rate step 2 on a third of the timers (link_rate2_third_pam8) stays outside CI. Rate steps 3, 5 and 7
# write their generated beta tables, and the others the reset table. The figures are printed and not
# gated. At rate step 7 the watchdog allows the 300,000-symbol cold start budget, which the dither
# stage needs with the timers at half.
LINK_COVER_ARGS = +loop=loop1 +traffic=4000
LINK_ARGS_link_rate2_pam8  = $(LINK_COVER_ARGS) +timers=2 +rate=2 +beta=$(CURDIR)/sw/beta_table.txt
LINK_ARGS_link_rate3_pam16 = $(LINK_COVER_ARGS) +timers=2 +rate=3 +beta=$(CURDIR)/sw/beta_table_rate3.txt
LINK_ARGS_link_rate4_pam4  = $(LINK_COVER_ARGS) +timers=2 +rate=4 +beta=$(CURDIR)/sw/beta_table.txt
LINK_ARGS_link_rate5_pam4  = $(LINK_COVER_ARGS) +timers=2 +rate=5 +beta=$(CURDIR)/sw/beta_table_rate5.txt
LINK_ARGS_link_rate6_pam8  = $(LINK_COVER_ARGS) +rate=6 +beta=$(CURDIR)/sw/beta_table.txt +max_cycles=26000000
LINK_ARGS_link_rate7_pam16 = $(LINK_COVER_ARGS) +timers=2 +rate=7 +beta=$(CURDIR)/sw/beta_table_rate7.txt +max_cycles=60000000
LINK_ARGS_link_rate2_third_pam8 = $(LINK_COVER_ARGS) +timers=3 +rate=2 +beta=$(CURDIR)/sw/beta_table.txt

# The harness headers sit beside its sources, the front end model in dv/tlm, and the register map
# comes from the software header.
LINK_INCLUDES = -I$(CURDIR)/dv/link -I$(CURDIR)/dv/tlm -I$(CURDIR)/sw
# The model's start-up code is left at the compiler's default -O0, because at -O2 its largest file took 70
# processor seconds of the build against 4 and it runs once.
LINK_FLAGS    = -CFLAGS "-std=c++17 $(LINK_INCLUDES)" -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"
LINK_FLAGS   += --build-jobs $(LINK_BUILD_JOBS)

# Every link test waits for this build, so make ci gives it as many compile jobs as it has slots. The
# simulator leaves the job count to a calling make's job server and would then compile one file at a
# time while the other slots are taken, so the build runs without the caller's MAKEFLAGS.
LINK_BUILD_JOBS ?= $(BUILD_JOBS)

.PHONY: link-build link-model link-fast-build link-speed link-targets

link-build: T_DIR   = $(LINK_DIR)
link-build: T_TOP   = gdf_top
link-build: T_FILES = $(addprefix $(CURDIR)/,$(LINK_FILES))
link-build: T_FLAGS = $(LINK_FLAGS)
link-build: T_RTL   = -f $(LINK_DIR)/rtl.f
# The file list is rewritten only when it changes, so that an unchanged design is not
# compiled again for every test.
link-build:
	@mkdir -p $(LINK_DIR)
	@flock $(LINK_DIR)/build.lock sh -c '\
	  sed -E "s#(^|[[:space:]+])rtl/#\1$(RTL_DIR)/#g" $(RTL_DIR)/gdf.f > $(LINK_DIR)/rtl.f.new && \
	  { cmp -s $(LINK_DIR)/rtl.f.new $(LINK_DIR)/rtl.f || mv $(LINK_DIR)/rtl.f.new $(LINK_DIR)/rtl.f; } && \
	  MAKEFLAGS= sh dv/common/timed.sh $(abspath $(CHECKS))/build-link.time $(SIM_HARNESS_BUILD_$(SIM))' || { \
	  echo "link harness: build failed, see $(LINK_DIR)/build.log"; tail -n 20 $(LINK_DIR)/build.log; exit 1; }

# Loop, noise and receiver models at every rate step, which the cover runs need. The marker names
# the rate steps, so that a folder made for fewer is made again.
link-model:
	@mkdir -p $(LINK_MODEL)
	@flock $(LINK_DIR)/model.lock sh -c '\
	  test -f $(LINK_MODEL)/complete-rates-0-7 || { \
	  $(LINK_PYTHON) dv/model/channel.py --out $(LINK_MODEL) --rates 0-7 && \
	  $(LINK_PYTHON) dv/model/noise.py --out $(LINK_MODEL) && \
	  $(LINK_PYTHON) dv/model/receiver.py --out $(LINK_MODEL) --skip-beta && \
	  touch $(LINK_MODEL)/complete-rates-0-7; }' > $(LINK_DIR)/model.log 2>&1 || { \
	  echo "link harness: loop model failed, see $(LINK_DIR)/model.log"; tail -n 20 $(LINK_DIR)/model.log; exit 1; }

LINK_RUN = $(LINK_DIR)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(LINK_SEED) +max_cycles=$(LINK_CYCLES) \
  +seed=$(LINK_SEED) +channel=$(LINK_MODEL) +model=$(LINK_MODEL)

define link_test
.PHONY: build-$(1) test-$(1)
build-$(1): link-build link-model

test-$(1): build-$(1)
	@mkdir -p $(TEST_BUILD)/$(1)
	@sh dv/common/run_test.sh $(1) $(TEST_BUILD)/$(1) $(LINK_TIMEOUT) $(LINK_RUN) \
	  +verilator+coverage+file+$(TEST_BUILD)/$(1)/coverage.dat +test=$(1) $(LINK_ARGS_$(1)) $(LINK_ARGS)
endef

# CONVERGED START
# These cases start where both ends first reach data mode from cold start, which is the same state for each.
# The cold start's run forks one process a case at that cycle, so the activation is simulated once for all of
# them. make test has the cold start fork every case it runs (LINK_BRANCHES). A case run alone forks from a
# cold start of its own, which ends with the case.
LINK_CONVERGED := link_reset_hard_master link_reset_hard_slave link_reset_soft_master link_reset_soft_slave
LINK_CONVERGED += link_rx_backpressure link_rate_change link_impulse_burst link_pam4
LINK_CONVERGED += link_agc_step_master link_agc_step_slave link_margin
LINK_CONVERGED += link_silent_reset_hard_master link_silent_reset_hard_slave link_silent_reset_soft_master
LINK_CONVERGED += link_silent_reset_soft_slave link_silent_cut_master link_silent_cut_slave link_silent_marker_burst
LINK_CONVERGED += link_agc_step_small link_impulse_long link_beta_ramp link_beta_ramp_burst
LINK_CONVERGED += link_const_apply_drain link_const_apply_drain_rate link_reset_first_cycle_hard link_reset_first_cycle_soft
LINK_BRANCHES  ?=
LINK_COMMA     := ,
LINK_SPACE     := $(subst ,, )
link_branch_args = $(if $(strip $(1)),+out=$(TEST_BUILD) +branches=$(subst $(LINK_SPACE),$(LINK_COMMA),$(strip $(1))))
link_branch_clean = rm -f $(foreach case,$(1),$(addprefix $(TEST_BUILD)/$(case)/,exit status sim.log coverage.dat))

.PHONY: build-link_cold_start test-link_cold_start link-branch
build-link_cold_start: link-build link-model

test-link_cold_start: build-link_cold_start
	@mkdir -p $(TEST_BUILD)/link_cold_start $(addprefix $(TEST_BUILD)/,$(LINK_BRANCHES))
	@$(call link_branch_clean,$(LINK_BRANCHES))
	@date +%s > $(TEST_BUILD)/link_cold_start/started
	@sh dv/common/run_test.sh link_cold_start $(TEST_BUILD)/link_cold_start $(LINK_TIMEOUT) $(LINK_RUN) \
	  +verilator+coverage+file+$(TEST_BUILD)/link_cold_start/coverage.dat +test=link_cold_start \
	  $(call link_branch_args,$(LINK_BRANCHES)) $(LINK_ARGS)

# One case alone, LINK_BRANCH=NAME
link-branch: link-build link-model
	@mkdir -p $(TEST_BUILD)/$(LINK_BRANCH)
	@$(call link_branch_clean,$(LINK_BRANCH))
	@date +%s > $(TEST_BUILD)/$(LINK_BRANCH)/started
	@timeout --kill-after=10 $(LINK_TIMEOUT) $(LINK_RUN) +test=link_cold_start +branch_only=1 \
	  +verilator+coverage+file+$(TEST_BUILD)/$(LINK_BRANCH)/cold_start.dat \
	  $(call link_branch_args,$(LINK_BRANCH)) $(LINK_ARGS) > $(TEST_BUILD)/$(LINK_BRANCH)/cold_start.log 2>&1 || true

# The case's own time runs from the start of the run that forked it to its log's last write.
define link_converged_test
.PHONY: build-$(1) test-$(1)
build-$(1): link-build link-model

test-$(1): build-$(1)
	@mkdir -p $(TEST_BUILD)/$(1)
	@$$(if $$(filter $(1),$$(LINK_BRANCHES)),,$$(MAKE) --no-print-directory link-branch LINK_BRANCH=$(1))
	@mkdir -p $(CHECKS)
	@started=$$$$(cat $$(if $$(filter $(1),$$(LINK_BRANCHES)),$(TEST_BUILD)/link_cold_start,$(TEST_BUILD)/$(1))/started 2>/dev/null); \
	  ended=$$$$(stat -c %Y $(TEST_BUILD)/$(1)/sim.log 2>/dev/null); \
	  [ -z "$$$$started" ] || [ -z "$$$$ended" ] || echo "$$$$started $$$$ended" > $(CHECKS)/case-$(1).time
	@sh dv/common/judge_test.sh $(1) $(TEST_BUILD)/$(1) "$$$$(cat $(TEST_BUILD)/$(1)/exit 2>/dev/null || echo none)"
endef

$(foreach test,$(filter-out link_cold_start $(LINK_CONVERGED),$(LINK_TESTS)),$(eval $(call link_test,$(test))))
$(foreach test,$(LINK_CONVERGED),$(eval $(call link_converged_test,$(test))))

# FAST HARNESS
# The same sources without coverage counters, for the target runs and the speed measurement.
# Verilator only. LINK_THREADS sets Verilator's threads and LINK_OPT the optimization level of
# Verilator and the C++ compiler, and each pair gets its own folder. -O2 ran faster than -O3.
LINK_THREADS  ?= 1
LINK_OPT      ?= O2
LINK_FAST_DIR  = $(TEST_BUILD)/link-fast-t$(LINK_THREADS)-$(LINK_OPT)
LINK_FAST_OPTS = --cc --exe --build --assert -$(LINK_OPT) --x-assign unique --x-initial unique
LINK_FAST_OPTS += --threads $(LINK_THREADS) --build-jobs $(BUILD_JOBS) --quiet-build
LINK_FAST_OPTS += -Wno-fatal -Wno-lint -Wno-style -Wwarn-IMPLICIT -Werror-IMPLICIT
LINK_FAST_OPTS += -CFLAGS "-std=c++17 -$(LINK_OPT) $(LINK_INCLUDES)" -MAKEFLAGS "OPT_FAST=-$(LINK_OPT) OPT_GLOBAL=-$(LINK_OPT)"

link-fast-build:
	@mkdir -p $(LINK_FAST_DIR)
	@flock $(LINK_FAST_DIR)/build.lock sh -c '\
	  sed -E "s#(^|[[:space:]+])rtl/#\1$(RTL_DIR)/#g" $(RTL_DIR)/gdf.f > $(LINK_FAST_DIR)/rtl.f.new && \
	  { cmp -s $(LINK_FAST_DIR)/rtl.f.new $(LINK_FAST_DIR)/rtl.f || mv $(LINK_FAST_DIR)/rtl.f.new $(LINK_FAST_DIR)/rtl.f; } && \
	  verilator $(LINK_FAST_OPTS) -Mdir $(LINK_FAST_DIR)/obj --top-module gdf_top -o sim \
	    -f $(LINK_FAST_DIR)/rtl.f $(SRAM_MODELS) $(addprefix $(CURDIR)/,$(LINK_FILES)) \
	    > $(LINK_FAST_DIR)/build.log 2>&1' || { \
	  echo "fast link harness: build failed, see $(LINK_FAST_DIR)/build.log"; tail -n 20 $(LINK_FAST_DIR)/build.log; exit 1; }

# Cycles a second of both builds on the same run, one after the other: reset, configuration and
# LINK_SPEED_SYMBOLS symbols of activation on loop 1 at 4 MBd.
LINK_SPEED_SYMBOLS ?= 20000
LINK_SPEED_RUN = +test=link_speed +seed=1 +channel=$(LINK_MODEL) +model=$(LINK_MODEL) +budget=$(LINK_SPEED_SYMBOLS)

link-speed: link-build link-fast-build link-model
	@for build in $(LINK_DIR) $(LINK_FAST_DIR); do \
	  printf '%s: ' $$build; \
	  $$build/obj/sim +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$$build/speed.dat \
	    $(LINK_SPEED_RUN) > $$build/speed.log 2>&1 || { echo fail; tail -n 5 $$build/speed.log; exit 1; }; \
	  grep '^result: .* cycles a second' $$build/speed.log || { echo "no throughput line"; exit 1; }; \
	done

# TARGET RUNS
# Outside CI, on the fast harness: the 500,000-symbol tracking run with the crystals 100 ppm apart,
# gated on the phase targets, then the same run tracking on M&M alone, whose drift is printed.
LINK_TARGET_TIMEOUT ?= 14400
LINK_TARGET_CYCLES  ?= 80000000
LINK_TARGET_RUNS    := link_track link_track_mm

link-targets: link-fast-build link-model
	@status=0; for run in $(LINK_TARGET_RUNS); do \
	  mkdir -p $(TEST_BUILD)/$$run; \
	  sh dv/common/run_test.sh $$run $(TEST_BUILD)/$$run $(LINK_TARGET_TIMEOUT) $(LINK_FAST_DIR)/obj/sim \
	    +verilator+rand+reset+2 +verilator+seed+$(LINK_SEED) +max_cycles=$(LINK_TARGET_CYCLES) \
	    +test=$$run +seed=$(LINK_SEED) +channel=$(LINK_MODEL) +model=$(LINK_MODEL) $(LINK_ARGS) || status=1; \
	  grep '^result: ' $(TEST_BUILD)/$$run/sim.log; \
	done; exit $$status

# REFERENCE LOOPS AT THEIR OWN RATES
# Outside CI, on the fast harness: the cold start test on the four reference loops, each at the rate
# step the loop model gives it, with the beta table generated for that rate written before the start.
# Loop 1 runs at 4 MBd on the reset table. The watchdog allows the cold start budget, the settling
# and the window at that rate.
LINK_LOOPS          := loop1 loop2 loop3 loop4
LINK_LOOP_RATE_loop1 = 0
LINK_LOOP_RATE_loop2 = 3
LINK_LOOP_RATE_loop3 = 5
LINK_LOOP_RATE_loop4 = 7
LINK_LOOP_SYMBOLS  ?= 450000
LINK_LOOP_MASTER_GEAR ?= 1
LINK_CLOCKS         = 24 32 40 48 64 96 128 192
link_beta           = $(if $(filter-out 0,$(1)),+beta=$(CURDIR)/sw/beta_table_rate$(1).txt)

define link_loop
.PHONY: link-$(1)
link-$(1): link-fast-build link-model
	@mkdir -p $(TEST_BUILD)/link_$(1)
	@status=0; clocks=$$$$(echo $(LINK_CLOCKS) | cut -d' ' -f$$$$(( $(LINK_LOOP_RATE_$(1)) + 1 ))); \
	  sh dv/common/run_test.sh link_$(1) $(TEST_BUILD)/link_$(1) $(LINK_TARGET_TIMEOUT) $(LINK_FAST_DIR)/obj/sim \
	  +verilator+rand+reset+2 +verilator+seed+$(LINK_SEED) +max_cycles=$$$$(( $(LINK_LOOP_SYMBOLS) * clocks )) \
	  +test=link_cold_start +loop=$(1) +rate=$(LINK_LOOP_RATE_$(1)) $(call link_beta,$(LINK_LOOP_RATE_$(1))) \
	  $(if $(filter-out 0,$(LINK_LOOP_RATE_$(1))),+master_loop_gear=$(LINK_LOOP_MASTER_GEAR)) \
	  +seed=$(LINK_SEED) +channel=$(LINK_MODEL) +model=$(LINK_MODEL) $(LINK_ARGS) || status=1; \
	  grep '^result: ' $(TEST_BUILD)/link_$(1)/sim.log; exit $$$$status
endef

$(foreach loop,$(LINK_LOOPS),$(eval $(call link_loop,$(loop))))

.PHONY: link-loops
link-loops:
	@status=0; for loop in $(LINK_LOOPS); do \
	  $(MAKE) --no-print-directory link-$$loop || status=1; \
	done; exit $$status

# EXTENDED LINK TESTS
# Outside CI, because each is a cold start of its own: every data constellation, straight and
# on a crossed pair, the cover runs at rate steps 6 and 7, each of which simulates more cycles than
# the longest chain of CI, the rate step 2 run on a third of the timers, the 3 dB level steps in
# PAM-16 and the resets in the master's phase 1, which each train twice.
LINK_EXTENDED := link_pam8 link_pam16 link_pam32 link_crossed_pam8 link_crossed_pam16 link_crossed_pam32
LINK_EXTENDED += link_rate6_pam8 link_rate7_pam16 link_rate2_third_pam8
LINK_EXTENDED += link_agc_step_master_pam16 link_agc_drop_master_pam16 link_reset_phase1_slave link_reset_phase1_master
LINK_EXTENDED += link_retrain_phase1_master

.PHONY: link-extended
link-extended:
	@status=0; for test in $(LINK_EXTENDED); do \
	  $(MAKE) --no-print-directory test-$$test || status=1; \
	done; exit $$status
