# COMMANDS OF THE SYNTHESIS, LAYOUT, EQUIVALENCE AND PROJECT SIMULATOR TOOLS
# Included by the top Makefile, which sets TOP, RTL_LIST, BUILD, CHECKS, JOBS,
# SRAM_MODELS and SRAM_MACROS.

IHP_REF       = $(PDK_ROOT)/ihp-sg13g2/libs.ref
STDCELL_SLOW  = $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SRAM_SLOW     = $(foreach m,$(SRAM_MACROS),$(IHP_REF)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
TECH_LEF      = $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
STDCELL_LEF   = $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SRAM_LEFS     = $(foreach m,$(SRAM_MACROS),$(IHP_REF)/sg13g2_sram/lef/$(m).lef)
DONT_USE      = sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

# Commands of this folder that make ci runs, checked by .ci/run before it starts
CI_COMMANDS += gatesyn

# PROJECT SIMULATOR (make test SIM=poppy)
# A SystemVerilog testbench runs from unknown values in four states, and its
# build step only checks that it compiles. A C++ harness is built through the
# simulator's Verilator-compatible front end with the same options.
SIM_BUILD_poppy = poppy sim --lint-only --top $(T_TOP) $(T_FLAGS) $(T_RTL) $(SRAM_MODELS) \
  $(T_FILES) > $(T_DIR)/build.log 2>&1
SIM_RUN_poppy = poppy sim --top $(T_TOP) --seed $(T_SEED) $(T_FLAGS) $(T_RTL) $(SRAM_MODELS) \
  $(T_FILES) +max_cycles=$(T_CYCLES) $(T_ARGS)
SIM_HARNESS_BUILD_poppy = poppy verilate $(HARNESS_FLAGS) $(BUILD_ARGS)
SIM_HARNESS_RUN_poppy   = $(BINARY_RUN)

# ELABORATION
# Chip rules refuse latches, loops, undriven and multiply driven nets. The
# verdict is read from the run record, never from the exit code alone.
ELAB_DIR = $(BUILD)/elab

elab:
	@mkdir -p $(ELAB_DIR) $(CHECKS)
	@rm -f $(ELAB_DIR)/lint.run.json
	@gatesyn --run-record $(ELAB_DIR)/lint.run.json lint --top $(TOP) --rules chip --no-latches \
	  $(addprefix --ours ,$(SRAM_MODELS)) $(addprefix --blackbox ,$(SRAM_MACROS)) \
	  -f $(RTL_LIST) > $(ELAB_DIR)/lint.log 2>&1; \
	python3 tools/run_record.py --step elab --record $(ELAB_DIR)/lint.run.json --exit $$? \
	  --log $(ELAB_DIR)/lint.log --check $(CHECKS)/elab

# SYNTHESIS
# make synth takes the whole block, make synth-unit UNIT=gdf_ec one unit.
UNIT       ?= $(TOP)
SYN_DIR     = $(BUILD)/synth/$(UNIT)
SYN_EFFORT ?= 2
SYN_SUMMARY = grep -E '^(cells|registers|area|worst slack|total negative slack) |^Endpoint .*, from|^Note: \[FLOW-04[06]\]'

synth:
	@$(MAKE) --no-print-directory synth-unit UNIT=$(TOP)

synth-unit:
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_DIR)/synth.run.json
	@SYN_OUT=$(SYN_DIR) SYN_TOP=$(UNIT) SYN_LIST=$(RTL_LIST) SYN_SDC=syn/gdf.sdc \
	SYN_THREADS=$(JOBS) SYN_EFFORT=$(SYN_EFFORT) SYN_STAGES=$(abspath $(SYN_DIR)/stages) \
	SYN_LIBS="$(STDCELL_SLOW) $(SRAM_SLOW)" SYN_LEFS="$(TECH_LEF) $(STDCELL_LEF) $(SRAM_LEFS)" \
	SYN_DONT_USE="$(DONT_USE)" \
	gatesyn --run-record $(SYN_DIR)/synth.run.json tools/synth.tcl > $(SYN_DIR)/synth.log 2>&1; \
	python3 tools/run_record.py --step synth --record $(SYN_DIR)/synth.run.json --exit $$? \
	  --log $(SYN_DIR)/synth.log
	@$(SYN_SUMMARY) $(SYN_DIR)/synth.log
	@echo "netlist $(SYN_DIR)/$(UNIT).v, full report $(SYN_DIR)/synth.log"

# LAYOUT
# The stock flow runs with the router's executable and the netlist of make
# synth, or of make synth-unit for a unit when the block is past the flow's size.
PNR_DIR    = $(BUILD)/pnr/$(UNIT)
PNR_BASE   = ihp-sg13g2/$(UNIT)/base
PNR_TARGET ?= finish
PNR_FLOW   = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT) \
  SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(UNIT).v) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(JOBS) WORK_HOME=$(abspath $(PNR_DIR))

.PHONY: pnr-report pnr-drc equiv gate-reset

pnr:
	@test -f $(SYN_DIR)/$(UNIT).v || { echo "no netlist for $(UNIT): run make synth or synth-unit"; exit 1; }
	@mkdir -p $(PNR_DIR) $(CHECKS)
	@rm -f $(CHECKS)/pnr-$(UNIT)
	$(PNR_FLOW) $(PNR_TARGET) || { echo fail > $(CHECKS)/pnr-$(UNIT); echo "pnr $(UNIT): fail"; exit 1; }
	@$(MAKE) --no-print-directory pnr-report UNIT=$(UNIT)

# Judges the finished layout from the flow's own metrics and reports: worst
# setup and hold slack over both corners, unrouted nets and router DRC. The
# slack of each corner comes from the router reading the final database with
# its extracted parasitics through the flow's open target.
pnr-report:
	@mkdir -p $(CHECKS)
	@$(PNR_FLOW) GUI_TIMING=1 open_6_final.odb < syn/corner_slack.tcl > $(PNR_DIR)/corners.log 2>&1 || true
	@python3 syn/layout_check.py route --unit $(UNIT) --logs $(PNR_DIR)/logs/$(PNR_BASE) \
	  --drc $(PNR_DIR)/reports/$(PNR_BASE)/5_route_drc.rpt --corners $(PNR_DIR)/corners.log \
	  --check $(CHECKS)/pnr-$(UNIT)
	@echo "worst paths $(PNR_DIR)/reports/$(PNR_BASE)/6_finish.rpt"

# The flow redoes every stage on each call unless the synthesis results it
# starts from are marked as old.
PNR_KEEP = $(foreach f,1_2_yosys.v 1_2_yosys.sdc,-o $(abspath $(PNR_DIR))/results/$(PNR_BASE)/$(f))

# Design rules of the finished layout with the platform's KLayout deck, through
# the flow's drc target. Density rules are listed but left to the chip's fill.
pnr-drc:
	@mkdir -p $(CHECKS)
	@echo fail > $(CHECKS)/drc-$(UNIT)
	@test -f $(PNR_DIR)/results/$(PNR_BASE)/6_final.gds || { echo "no layout of $(UNIT): run make pnr"; exit 1; }
	@rm -f $(PNR_DIR)/reports/$(PNR_BASE)/6_drc.lyrdb
	@$(PNR_FLOW) $(PNR_KEEP) drc > $(PNR_DIR)/drc.log 2>&1; \
	python3 syn/layout_check.py drc --unit $(UNIT) --lyrdb $(PNR_DIR)/reports/$(PNR_BASE)/6_drc.lyrdb \
	  --check $(CHECKS)/drc-$(UNIT)

# EQUIVALENCE
# Proves the routed netlist of make pnr (EQ_NETLIST=synth: the netlist of make
# synth-unit) equal to the RTL, with the stages of that synthesis run as
# hints. The checker refuses inputs in its working folder or behind a symbolic
# link, so they are copied one folder below it. Only exit 0 passes.
EQ_DIR          = $(BUILD)/eqcheck/$(UNIT)
EQ_NETLIST     ?= route
EQ_BUDGET      ?= 1800
EQ_RESET       ?=
EQ_SOURCE_route = $(PNR_DIR)/results/$(PNR_BASE)/6_final.v
EQ_SOURCE_synth = $(SYN_DIR)/$(UNIT).v
EQ_SOURCE       = $(EQ_SOURCE_$(EQ_NETLIST))
EQ_LIBS         = $(STDCELL_SLOW) $(SRAM_SLOW)
EQ_COMMA       := ,
EQ_LIB_LIST     = [$(subst $() ,$(EQ_COMMA) ,$(foreach l,$(EQ_LIBS),'$(l)'))]

equiv:
	@mkdir -p $(CHECKS)
	@echo fail > $(CHECKS)/equiv-$(UNIT)
	@test -n "$(EQ_SOURCE)" || { echo "EQ_NETLIST is route or synth"; exit 1; }
	@test -f $(EQ_SOURCE) || { echo "no $(EQ_NETLIST) netlist of $(UNIT) at $(EQ_SOURCE)"; exit 1; }
	@test -d $(SYN_DIR)/stages || { echo "no synthesis stages of $(UNIT): run make synth-unit"; exit 1; }
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/in
	@cp $(EQ_SOURCE) $(EQ_DIR)/in/net.v
	@cp -r $(SYN_DIR)/stages $(EQ_DIR)/in/stages
	@gatesyn ref --top $(UNIT) $(addprefix --lib ,$(EQ_LIBS)) $(addprefix --blackbox ,$(SRAM_MACROS)) \
	  --findings $(EQ_DIR)/in/ref.findings -o $(EQ_DIR)/in/ref.v -f $(RTL_LIST) \
	  > $(EQ_DIR)/ref.log 2>&1 || { echo "reference of $(UNIT) not written, see $(EQ_DIR)/ref.log"; exit 1; }
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: $(EQ_LIB_LIST)"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_BUDGET)"; \
	  $(if $(EQ_RESET),echo "reset: {$(EQ_RESET): 0}"; echo "reset_cycles: 2";) \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; } > $(EQ_DIR)/job.yaml
	@cd $(EQ_DIR) && eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
	grep -h "Verdict:" run.log | sed 's/^.*Verdict: //' | cut -c1-160; \
	if [ $$status -eq 0 ]; then verdict=pass; else verdict=fail; fi; \
	echo $$verdict > $(abspath $(CHECKS))/equiv-$(UNIT); \
	echo "eqcheck $(UNIT) $(EQ_NETLIST) netlist: $$verdict (exit $$status), log $(EQ_DIR)/run.log"; \
	test $$verdict = pass

# GATE-LEVEL RESET
# The netlist of make synth runs from unknown state in the project simulator,
# with the kit's cell models and their timing off, and must leave reset with
# every control output known.
GATE_DIR       = $(BUILD)/gate
GATE_NETLIST   = $(BUILD)/synth/$(TOP)/$(TOP).v
STDCELL_MODELS = $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v

gate-reset:
	@mkdir -p $(GATE_DIR) $(CHECKS)
	@echo fail > $(CHECKS)/gate-reset
	@test -f $(GATE_NETLIST) || { echo "no netlist of $(TOP): run make synth"; exit 1; }
	@poppy sim --top gdf_gate_reset_tb --seed 1 -nospecify --timescale 1ns/1ps rtl/pkg/gdf_pkg.sv $(STDCELL_MODELS) \
	  $(SRAM_MODELS) $(GATE_NETLIST) dv/gate/gdf_gate_reset_tb.sv > $(GATE_DIR)/reset.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q "every control output known" $(GATE_DIR)/reset.log; then \
	  verdict=pass; else verdict=fail; fi; \
	echo $$verdict > $(CHECKS)/gate-reset; \
	grep -h -i -E "^gate reset|error" $(GATE_DIR)/reset.log | head -n 20; \
	echo "gate-reset: $$verdict (exit $$status), log $(GATE_DIR)/reset.log"; \
	test $$verdict = pass

# GATE-LEVEL REPLAY
# The netlist of make synth as the slave end of the replay harness, built
# through the project simulator's Verilator-compatible front end with the
# kit's cell models. Only the ports and the coefficient snapshot are compared
# with the twin model, from cold start to 3,000 symbols of data mode. Every
# received beat is checked, and a run that delivers none fails.
GATE_REPLAY_DIR     = $(GATE_DIR)/replay
GATE_REPLAY_CYCLES ?= 12000000
GATE_REPLAY_TIMEOUT ?= 5400
GATE_REPLAY_FLAGS   = --cc --exe --build -O2 --build-jobs $(BUILD_JOBS) --quiet-build \
  -Wno-fatal -Wno-lint -Wno-style -Mdir $(abspath $(GATE_REPLAY_DIR))/obj --top-module $(TOP) -o sim \
  -CFLAGS "-std=c++17 -O2 -DREPLAY_PORTS_ONLY -I$(CURDIR)/dv/replay -I$(CURDIR)/dv/tlm -I$(CURDIR)/dv/link -I$(CURDIR)/sw"

.PHONY: gate-replay

gate-replay: replay-model
	@mkdir -p $(GATE_REPLAY_DIR) $(CHECKS)
	@echo fail > $(CHECKS)/gate-replay
	@test -f $(GATE_NETLIST) || { echo "no netlist of $(TOP): run make synth"; exit 1; }
	@poppy verilate $(GATE_REPLAY_FLAGS) $(STDCELL_MODELS) $(SRAM_MODELS) $(GATE_NETLIST) \
	  $(addprefix $(CURDIR)/,$(filter %.cpp,$(REPLAY_FILES))) > $(GATE_REPLAY_DIR)/build.log 2>&1 || { \
	  echo "gate-replay: build failed, see $(GATE_REPLAY_DIR)/build.log"; tail -n 20 $(GATE_REPLAY_DIR)/build.log; exit 1; }
	@timeout --kill-after=10 $(GATE_REPLAY_TIMEOUT) $(GATE_REPLAY_DIR)/obj/sim +verilator+rand+reset+2 \
	  +verilator+seed+$(REPLAY_SEED) +test=replay_slave +seed=$(REPLAY_SEED) +channel=$(REPLAY_MODEL) \
	  +package=rtl/pkg/gdf_pkg.sv +max_symbols=0 +max_cycles=$(GATE_REPLAY_CYCLES) \
	  > $(GATE_REPLAY_DIR)/run.log 2>&1; \
	status=$$?; \
	beats=$$(sed -n 's/.* \([0-9][0-9]*\) receive beats.*/\1/p' $(GATE_REPLAY_DIR)/run.log | tail -n 1); \
	if [ $$status -eq 0 ] && grep -Eq '^PASS: [1-9][0-9]* checks' $(GATE_REPLAY_DIR)/run.log && \
	  [ "$${beats:-0}" -gt 0 ]; then verdict=pass; else verdict=fail; fi; \
	echo $$verdict > $(CHECKS)/gate-replay; \
	grep -h -E '^(data mode|FAIL|PASS)|receive beats' $(GATE_REPLAY_DIR)/run.log | tail -n 5; \
	echo "gate-replay: $$verdict (exit $$status), log $(GATE_REPLAY_DIR)/run.log"; \
	test $$verdict = pass
