rtl/pkg/gdf_pkg.sv
rtl/regs/gdf_regs_map_pkg.sv
rtl/common/gdf_ram_2p.sv
rtl/tx/gdf_tx_shape.sv
rtl/tx/gdf_tx.sv
rtl/rxfe/gdf_rxfe_undo_rom.sv
rtl/rxfe/gdf_rxfe_mf.sv
rtl/rxfe/gdf_rxfe.sv
rtl/agc/gdf_agc_log2.sv
rtl/agc/gdf_agc_norm.sv
rtl/agc/gdf_agc_level.sv
rtl/agc/gdf_agc.sv
rtl/dfe/gdf_dfe_mult.sv
rtl/dfe/gdf_dfe_lms.sv
rtl/dfe/gdf_dfe_slicer.sv
rtl/dfe/gdf_dfe_ffe.sv
rtl/dfe/gdf_dfe_fbf.sv
rtl/dfe/gdf_dfe_snap.sv
rtl/dfe/gdf_dfe_ctrl.sv
rtl/dfe/gdf_dfe.sv
rtl/ted/gdf_ted.sv
rtl/tloop/gdf_tloop.sv
rtl/seq/gdf_seq_pattern.sv
rtl/seq/gdf_seq_ready.sv
rtl/seq/gdf_seq_stages.sv
rtl/seq/gdf_seq_timers.sv
rtl/seq/gdf_seq.sv
rtl/stream/gdf_stream_fifo.sv
rtl/stream/gdf_stream_rx.sv
rtl/stream/gdf_stream.sv
rtl/mon/gdf_mon_avg.sv
rtl/mon/gdf_mon_gain.sv
rtl/mon/gdf_mon_silent.sv
rtl/mon/gdf_mon_snap.sv
rtl/mon/gdf_mon.sv
rtl/regs/gdf_regs.sv
rtl/ec/gdf_ec_lane.sv
rtl/ec/gdf_ec_hist.sv
rtl/ec/gdf_ec_err.sv
rtl/ec/gdf_ec_sum.sv
rtl/ec/gdf_ec_step.sv
rtl/ec/gdf_ec_pass.sv
rtl/ec/gdf_ec_update.sv
rtl/ec/gdf_ec_learn.sv
rtl/ec/gdf_ec_snapshot.sv
rtl/ec/gdf_ec.sv
rtl/top/gdf_top.sv
