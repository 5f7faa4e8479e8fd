// Cover modules attached to the design units of every test build.

bind gdf_seq gdf_cover_seq u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .i_mode       (o_mode),
    .i_retrain_evt(o_retrain_evt),
    .i_cause      (o_cause),
    .i_data_up_evt(o_data_up_evt)
);

bind gdf_tloop gdf_cover_tloop u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_mode       (i_mode),
    .i_phase_req  (o_phase_req),
    .i_phase_dir  (o_phase_dir),
    .i_phase_ack  (i_phase_ack),
    .i_realign    (o_realign),
    .i_realign_dir(o_realign_dir),
    .i_dither_done(o_dither_done)
);

bind gdf_stream gdf_cover_stream u_cover (
    .i_clk        (i_clk),
    .i_dp_rst_n   (i_dp_rst_n),
    .i_data_mode  (i_data_mode),
    .i_tx_empty   (tx_empty),
    .i_tx_full    (tx_full),
    .i_tx_underrun(o_tx_underrun_evt),
    .i_rx_empty   (u_rx.rx_empty),
    .i_rx_full    (u_rx.rx_full),
    .i_rx_overflow(o_rx_overflow_evt)
);

bind gdf_mon gdf_cover_mon u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_burst_active(o_burst_active),
    .i_burst_limit (o_burst_limit)
);

bind gdf_ec gdf_cover_ec u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .i_mode       (i_mode),
    .i_rx_valid   (i_rx_valid),
    .i_step_done  (i_step_done),
    .i_step_dir   (i_step_dir),
    .i_realign    (i_realign),
    .i_realign_dir(i_realign_dir),
    .i_snap_rd    (i_snap_rd),
    .i_snap_addr  (i_snap_addr),
    .i_sat_step   (o_sat_step)
);
