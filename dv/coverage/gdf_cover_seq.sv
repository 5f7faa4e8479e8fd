// Activation cover points: role by phase, retrain causes, data constellations and the mode fields.
module gdf_cover_seq
  import gdf_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input cfg_t   i_cfg,
    input mode_t  i_mode,
    input logic   i_retrain_evt,
    input cause_e i_cause,
    input logic   i_data_up_evt
);

  // ROLE BY PHASE
  covergroup cg_role_phase @(posedge i_clk);
    role: coverpoint i_mode.master iff (i_rst_n) {bins slave = {1'b0}; bins master = {1'b1};}
    phase: coverpoint i_mode.phase iff (i_rst_n) {
      bins quiet = {PHASE_QUIET};
      bins phase_1 = {PHASE_1};
      bins phase_2 = {PHASE_2};
      bins phase_3a = {PHASE_3A};
      bins phase_3b = {PHASE_3B};
      bins phase_4 = {PHASE_4};
    }
    role_by_phase: cross role, phase;
  endgroup

  // RETRAIN CAUSES
  covergroup cg_retrain @(posedge i_clk);
    cause: coverpoint i_cause iff (i_rst_n && i_retrain_evt) {
      bins software = {CAUSE_SOFTWARE};
      bins apply = {CAUSE_APPLY};
      bins timeout = {CAUSE_TIMEOUT};
      bins los = {CAUSE_LOS};
      bins margin = {CAUSE_MARGIN};
      bins burst = {CAUSE_BURST};
      bins realign = {CAUSE_REALIGN};
      bins missed_marker = {CAUSE_MISSED_MARKER};
    }
  endgroup

  // DATA CONSTELLATION BY RATE
  // The configuration holds the active rate and constellation, so it is sampled at the entry to data mode.
  covergroup cg_data_mode @(posedge i_clk);
    rate: coverpoint i_cfg.common.rate iff (i_rst_n && i_data_up_evt) {
      bins step[] = {[0 : RATE_NUM - 1]};
    }
    constellation: coverpoint i_cfg.common.data_const iff (i_rst_n && i_data_up_evt) {
      bins pam4 = {CONST_PAM4};
      bins pam8 = {CONST_PAM8};
      bins pam16 = {CONST_PAM16};
      bins pam32 = {CONST_PAM32};
    }
    constellation_by_rate: cross rate, constellation;
  endgroup

  // TRACKING MODE FIELDS
  covergroup cg_track_modes @(posedge i_clk);
    dither: coverpoint i_mode.phase iff (i_rst_n && i_mode.tloop_dither) {
      bins phase_3a = {PHASE_3A};
    }
    step_taps: coverpoint i_mode.phase iff (i_rst_n && i_mode.ec_step_en) {
      bins phase_3a = {PHASE_3A}; bins phase_3b = {PHASE_3B}; bins phase_4 = {PHASE_4};
    }
    atten_from_g: coverpoint i_mode.phase iff (i_rst_n && i_mode.atten_from_g) {
      bins phase_1 = {PHASE_1};
      bins phase_2 = {PHASE_2};
      bins phase_3a = {PHASE_3A};
      bins phase_3b = {PHASE_3B};
      bins phase_4 = {PHASE_4};
    }
  endgroup

  cg_role_phase  role_phase = new();
  cg_retrain     retrain = new();
  cg_data_mode   data_mode = new();
  cg_track_modes track_modes = new();

endmodule
