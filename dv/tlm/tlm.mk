# MODEL CHECKS OF THE SMALLER UNITS
# Each unit alone in a C++ harness with its transaction-level model in lockstep. A second case of the
# same harness runs the first case's binary (NAME_BUILD), so the harness is built once.

TLM_MODEL_FILES := dv/tlm/gdf_tlm_pkg.cpp dv/tlm/gdf_tlm_types.cpp
TLM_FLAGS        = -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/tlm"

tlm_ted_TOP    := gdf_ted
tlm_ted_FILES   = $(addprefix $(CURDIR)/,dv/tlm/tb/ted_tb.cpp dv/tlm/gdf_tlm_timing.cpp $(TLM_MODEL_FILES))
tlm_ted_RTL     = $(RTL_DIR)/pkg/gdf_pkg.sv $(RTL_DIR)/ted/gdf_ted.sv
tlm_ted_FLAGS   = $(TLM_FLAGS)
tlm_ted_ARGS    = +package=$(RTL_DIR)/pkg/gdf_pkg.sv
$(eval $(call cpp_test,tlm_ted))

tlm_ted_bounds_TOP   := gdf_ted
tlm_ted_bounds_FILES  = $(tlm_ted_FILES)
tlm_ted_bounds_RTL    = $(tlm_ted_RTL)
tlm_ted_bounds_FLAGS  = $(TLM_FLAGS)
tlm_ted_bounds_BUILD := tlm_ted
tlm_ted_bounds_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv +case=bounds
$(eval $(call cpp_test,tlm_ted_bounds))

tlm_tloop_TOP  := gdf_tloop
tlm_tloop_FILES = $(addprefix $(CURDIR)/,dv/tlm/tb/tloop_tb.cpp dv/tlm/gdf_tlm_timing.cpp $(TLM_MODEL_FILES))
tlm_tloop_RTL   = $(RTL_DIR)/pkg/gdf_pkg.sv $(RTL_DIR)/tloop/gdf_tloop.sv
tlm_tloop_FLAGS = $(TLM_FLAGS)
tlm_tloop_ARGS  = +package=$(RTL_DIR)/pkg/gdf_pkg.sv
$(eval $(call cpp_test,tlm_tloop))

tlm_rxfe_TOP   := gdf_rxfe
tlm_rxfe_FILES  = $(addprefix $(CURDIR)/,dv/tlm/tb/rxfe_tb.cpp dv/tlm/gdf_tlm_front.cpp $(TLM_MODEL_FILES))
tlm_rxfe_RTL    = $(RTL_DIR)/pkg/gdf_pkg.sv $(sort $(wildcard $(RTL_DIR)/rxfe/*.sv))
tlm_rxfe_FLAGS  = $(TLM_FLAGS)
tlm_rxfe_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv
$(eval $(call cpp_test,tlm_rxfe))

tlm_rxfe_bounds_TOP   := gdf_rxfe
tlm_rxfe_bounds_FILES  = $(tlm_rxfe_FILES)
tlm_rxfe_bounds_RTL    = $(tlm_rxfe_RTL)
tlm_rxfe_bounds_FLAGS  = $(TLM_FLAGS)
tlm_rxfe_bounds_BUILD := tlm_rxfe
tlm_rxfe_bounds_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv +case=bounds
$(eval $(call cpp_test,tlm_rxfe_bounds))

tlm_tx_TOP     := gdf_tx
tlm_tx_FILES    = $(addprefix $(CURDIR)/,dv/tlm/tb/tx_tb.cpp dv/tlm/gdf_tlm_front.cpp $(TLM_MODEL_FILES))
tlm_tx_RTL      = $(RTL_DIR)/pkg/gdf_pkg.sv $(sort $(wildcard $(RTL_DIR)/tx/*.sv))
tlm_tx_FLAGS    = $(TLM_FLAGS)
tlm_tx_ARGS     = +package=$(RTL_DIR)/pkg/gdf_pkg.sv
$(eval $(call cpp_test,tlm_tx))

tlm_tx_guard_TOP   := gdf_tx
tlm_tx_guard_FILES  = $(tlm_tx_FILES)
tlm_tx_guard_RTL    = $(tlm_tx_RTL)
tlm_tx_guard_FLAGS  = $(TLM_FLAGS)
tlm_tx_guard_BUILD := tlm_tx
tlm_tx_guard_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv +case=guard
$(eval $(call cpp_test,tlm_tx_guard))

# Meaningful in a four-state run of the project simulator, where an unknown output shows.
tlm_tx_known_TOP    := gdf_tx_known_tb
tlm_tx_known_FILES  := dv/common/gdf_tb_watchdog.sv dv/tlm/tb/gdf_tx_known_tb.sv
tlm_tx_known_RTL     = $(RTL_DIR)/pkg/gdf_pkg.sv $(sort $(wildcard $(RTL_DIR)/tx/*.sv))
tlm_tx_known_CYCLES := 400000
$(eval $(call sv_test,tlm_tx_known))

tlm_agc_TOP    := gdf_agc
tlm_agc_FILES   = $(addprefix $(CURDIR)/,dv/tlm/tb/agc_tb.cpp dv/tlm/gdf_tlm_front.cpp $(TLM_MODEL_FILES))
tlm_agc_RTL     = $(RTL_DIR)/pkg/gdf_pkg.sv $(sort $(wildcard $(RTL_DIR)/agc/*.sv))
tlm_agc_FLAGS   = $(TLM_FLAGS)
tlm_agc_ARGS    = +package=$(RTL_DIR)/pkg/gdf_pkg.sv
$(eval $(call cpp_test,tlm_agc))

tlm_mon_TOP    := gdf_mon
tlm_mon_FILES   = $(addprefix $(CURDIR)/,dv/tlm/tb/mon_tb.cpp dv/tlm/gdf_tlm_mon.cpp $(TLM_MODEL_FILES))
tlm_mon_RTL     = $(RTL_DIR)/pkg/gdf_pkg.sv $(RTL_DIR)/common/gdf_ram_2p.sv $(sort $(wildcard $(RTL_DIR)/mon/*.sv))
tlm_mon_FLAGS   = $(TLM_FLAGS) -GSILENT_LOS_TIME=64
tlm_mon_ARGS    = +package=$(RTL_DIR)/pkg/gdf_pkg.sv
tlm_mon_CYCLES := 1500000
# 29 million checks take about 300 s of wall time on a loaded machine
tlm_mon_TIMEOUT := 900
$(eval $(call cpp_test,tlm_mon))

tlm_stream_TOP   := gdf_stream
tlm_stream_FILES  = $(addprefix $(CURDIR)/,dv/tlm/tb/stream_tb.cpp dv/tlm/gdf_tlm_stream.cpp dv/tlm/gdf_tlm_front.cpp $(TLM_MODEL_FILES))
tlm_stream_RTL    = $(RTL_DIR)/pkg/gdf_pkg.sv $(RTL_DIR)/common/gdf_ram_2p.sv $(sort $(wildcard $(RTL_DIR)/stream/*.sv))
tlm_stream_FLAGS  = $(TLM_FLAGS)
tlm_stream_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv
$(eval $(call cpp_test,tlm_stream))

tlm_stream_session_TOP   := gdf_stream
tlm_stream_session_FILES  = $(tlm_stream_FILES)
tlm_stream_session_RTL    = $(tlm_stream_RTL)
tlm_stream_session_FLAGS  = $(TLM_FLAGS)
tlm_stream_session_BUILD := tlm_stream
tlm_stream_session_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv +case=session
tlm_stream_session_CYCLES := 2100000
$(eval $(call cpp_test,tlm_stream_session))

tlm_seq_TOP      := gdf_seq
tlm_seq_FILES     = $(addprefix $(CURDIR)/,dv/tlm/tb/seq_tb.cpp dv/tlm/gdf_tlm_seq.cpp dv/tlm/gdf_tlm_front.cpp $(TLM_MODEL_FILES))
tlm_seq_RTL       = $(RTL_DIR)/pkg/gdf_pkg.sv $(sort $(wildcard $(RTL_DIR)/seq/*.sv))
tlm_seq_FLAGS     = $(TLM_FLAGS)
tlm_seq_ARGS      = +package=$(RTL_DIR)/pkg/gdf_pkg.sv
$(eval $(call cpp_test,tlm_seq))

tlm_seq_ready_TOP   := gdf_seq
tlm_seq_ready_FILES  = $(tlm_seq_FILES)
tlm_seq_ready_RTL    = $(tlm_seq_RTL)
tlm_seq_ready_FLAGS  = $(TLM_FLAGS)
tlm_seq_ready_BUILD := tlm_seq
tlm_seq_ready_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv +late_marker=1 +far_apart=1
$(eval $(call cpp_test,tlm_seq_ready))

tlm_seq_apply_TOP   := gdf_seq
tlm_seq_apply_FILES  = $(tlm_seq_FILES)
tlm_seq_apply_RTL    = $(tlm_seq_RTL)
tlm_seq_apply_FLAGS  = $(TLM_FLAGS)
tlm_seq_apply_BUILD := tlm_seq
tlm_seq_apply_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv +apply_drain=1 +mid_resets=0
$(eval $(call cpp_test,tlm_seq_apply))

tlm_seq_missed_TOP   := gdf_seq
tlm_seq_missed_FILES  = $(tlm_seq_FILES)
tlm_seq_missed_RTL    = $(tlm_seq_RTL)
tlm_seq_missed_FLAGS  = $(TLM_FLAGS)
tlm_seq_missed_ARGS   = +package=$(RTL_DIR)/pkg/gdf_pkg.sv +missed_marker=1
tlm_seq_missed_CYCLES := 2500000
tlm_seq_missed_TIMEOUT := 900
$(eval $(call cpp_test,tlm_seq_missed))

seq_pair_TOP    := gdf_seq_pair_tb
seq_pair_FILES  := dv/common/gdf_tb_watchdog.sv dv/formal/gdf_seq_pair.sv dv/formal/gdf_seq_pair_tb.sv
seq_pair_RTL     = $(RTL_DIR)/pkg/gdf_pkg.sv $(sort $(wildcard $(RTL_DIR)/seq/*.sv))
seq_pair_CYCLES := 4000000
$(eval $(call sv_test,seq_pair))
