# BETA TABLE
# Outside CI. Sweeps cables of both gauges through the bit-exact front end, AGC and
# equalizer at each cable's tracking phase. At rate step 0 it writes sw/beta_table.txt
# and regenerates the register files from it, and at a lower rate (BETA_RATE=N) the
# table that software writes for that rate, sw/beta_table_rateN.txt.

BETA_RATE   ?= 0
BETA_DIR     = $(BUILD)/beta/rate$(BETA_RATE)
BETA_PYTHON ?= python3
BETA_CXX    ?= g++
BETA_SEED   ?= 1
BETA_SOURCES := dv/model/beta_table.cpp dv/tlm/gdf_tlm_front.cpp dv/tlm/gdf_tlm_dfe.cpp
BETA_SOURCES += dv/link/link_channel.cpp dv/replay/replay_regs.cpp
BETA_TABLE   = $(if $(filter 0,$(BETA_RATE)),sw/beta_table.txt,sw/beta_table_rate$(BETA_RATE).txt)

.PHONY: beta-table
beta-table:
	@mkdir -p $(BETA_DIR)
	$(BETA_PYTHON) dv/model/beta_sweep.py --out $(BETA_DIR) --rate $(BETA_RATE)
	$(BETA_CXX) -std=c++17 -O2 -Idv/tlm -Idv/link -Idv/replay -Isw -o $(BETA_DIR)/beta_table $(BETA_SOURCES)
	$(BETA_DIR)/beta_table --dir $(BETA_DIR) --table $(BETA_TABLE) --rows $(BETA_DIR)/rows.txt --seed $(BETA_SEED)
	$(if $(filter 0,$(BETA_RATE)),$(BETA_PYTHON) sw/gen_regmap.py)
