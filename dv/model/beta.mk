# BETA TABLE
# Outside CI. Sweeps cables of both gauges through the bit-exact front end, AGC and
# equalizer at each cable's tracking phase, writes sw/beta_table.txt and regenerates
# the register files from it.

BETA_DIR     = $(BUILD)/beta
BETA_PYTHON ?= python3
BETA_CXX    ?= g++
BETA_SEED   ?= 1
BETA_SOURCES := dv/model/beta_table.cpp dv/tlm/gdf_tlm_front.cpp dv/tlm/gdf_tlm_dfe.cpp
BETA_SOURCES += dv/link/link_channel.cpp dv/replay/replay_regs.cpp

.PHONY: beta-table
beta-table:
	@mkdir -p $(BETA_DIR)
	$(BETA_PYTHON) dv/model/beta_sweep.py --out $(BETA_DIR)
	$(BETA_CXX) -std=c++17 -O2 -Idv/tlm -Idv/link -Idv/replay -Isw -o $(BETA_DIR)/beta_table $(BETA_SOURCES)
	$(BETA_DIR)/beta_table --dir $(BETA_DIR) --table sw/beta_table.txt --rows $(BETA_DIR)/rows.txt --seed $(BETA_SEED)
	$(BETA_PYTHON) sw/gen_regmap.py
