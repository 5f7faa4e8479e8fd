// Shared types, number formats and constant tables of the Gostyn-DFE block.
package gdf_pkg;

  // RATE STEPS
  localparam int RATE_W = 3;
  localparam int RATE_NUM = 8;
  localparam int SYM_CLK_W = 8;  // clocks per symbol, up to 192
  localparam logic [SYM_CLK_W-1:0] SYM_CLOCKS[RATE_NUM] = '{
      8'd24,
      8'd32,
      8'd40,
      8'd48,
      8'd64,
      8'd96,
      8'd128,
      8'd192
  };

  // CONSTELLATIONS
  localparam int CONST_W = 3;
  typedef enum logic [CONST_W-1:0] {
    CONST_PAM2  = 3'd0,
    CONST_PAM4  = 3'd1,
    CONST_PAM8  = 3'd2,
    CONST_PAM16 = 3'd3,
    CONST_PAM32 = 3'd4
  } const_e;
  localparam int BITS_MAX = 5;  // bits per symbol at PAM-32
  localparam int BITS_W = 3;

  // LEVEL GRID
  // PAM-M level i is (2i - M + 1) * 32 / M, so every constellation is a 6-bit integer.
  localparam int LEVEL_W = 6;
  typedef logic signed [LEVEL_W-1:0] level_t;
  localparam int PAM2_LEVEL = 16;

  // SYMBOL INDICES
  localparam int IDX_W = 8;
  typedef logic [IDX_W-1:0] idx_t;

  // FRONT END
  localparam int ADC_W = 12;
  localparam int DAC_W = 14;
  localparam int PGA_W = 6;
  localparam int PGA_LATENCY = 8;  // ADC samples from a new o_pga_code to the first sample at that gain
  localparam int PHASE_STEPS_PER_UI = 128;

  // NUMBER FORMATS
  // Line-referred receive samples and the echo canceller residual: 1 LSB is 2^-8 ADC LSB at PGA code 0.
  localparam int LINE_W = 20;
  localparam int LINE_FRAC = 8;
  typedef logic signed [LINE_W-1:0] line_t;

  // Normalized equalizer input and FFE output u, same scale.
  localparam int X_W = 16;
  typedef logic signed [X_W-1:0] x_t;
  localparam int NORM_SHIFT_W = 4;

  // FFE coefficients, Q2.14, cursor fixed at 1.0.
  localparam int C_W = 16;
  localparam int C_FRAC = 14;
  typedef logic signed [C_W-1:0] coef_t;

  // Scalar gain g, unsigned Q4.12.
  localparam int G_W = 16;
  localparam int G_FRAC = 12;
  typedef logic [G_W-1:0] gain_t;
  localparam int G_EXP_W = 4;  // leading-one position of g

  // Equalizer output z and error e in level units, Q7.9.
  localparam int Z_W = 16;
  localparam int Z_FRAC = 9;
  typedef logic signed [Z_W-1:0] z_t;

  // FBF coefficients in sixteenths of a z LSB per level unit.
  localparam int DFE_FBF_FRAC = 4;  // b bits below one z LSB
  localparam int B_W = 16 + DFE_FBF_FRAC;
  typedef logic signed [B_W-1:0] fbf_coef_t;

  // Timing error at the loop filter input.
  localparam int TE_W = 16;
  typedef logic signed [TE_W-1:0] te_t;

  // Beta table, same format as c[-1].
  localparam int BETA_NUM = 16;
  localparam int BETA_IDX_W = 4;

  // FILTER SIZES
  localparam int EC_TAPS = 240;
  localparam int EC_LANES = 12;
  localparam int EC_REALIGN_RANGE = 4;
  localparam int FFE_TAPS = 24;
  localparam int FFE_CURSOR = FFE_TAPS - 1;
  localparam int FBF_TAPS = 96;

  // ECHO CANCELLER
  localparam int EC_SLOTS = EC_TAPS / EC_LANES;  // coefficients a lane, one a clock
  localparam int EC_COEF_W = 24;
  localparam int EC_COEF_FRAC = 8;  // product coefficient LSB is 2^-8 line LSB per level unit
  localparam int EC_COEF_LOW = 12;  // coefficient bits below the product's LSB
  localparam int EC_ERR_W = 17;  // clipped error, line LSB
  localparam int EC_HIST_ROWS = 24;
  localparam int EC_HIST_DEPTH = EC_HIST_ROWS * EC_LANES;  // transmit symbols kept
  localparam int EC_PAIR_MARGIN = 0;  // symbols between the newest written and tap 0 at pairing
  localparam int EC_OWN_ERR_DELAY = 2;  // symbols from the residual to the pass using it
  localparam int EC_DFE_ERR_DELAY = 26;  // symbols from the DFE error index to the pass using it
  localparam int EC_RES_LATENCY = 33;  // clocks from i_rx_valid to o_res_valid
  localparam int EC_MIN_SPACING = 22;  // clocks between receive symbols the unit accepts
  localparam int EC_STEP_W = 32;
  localparam int EC_STEP_FRAC = 12;  // step tap LSB is 2^-12 product coefficient LSB
  localparam int EC_SNAP_STEP_LOW = 8;  // step tap bits below the snapshot word's LSB
  localparam int EC_STEP_RX_DELAY = 13;  // clocks from an ADC strobe to its symbol's i_rx_valid
  localparam int EC_STEP_PASS_DELAY = 2;  // passes from the first new-phase symbol to compensation
  localparam int EC_STEPS_W = 3;  // net master steps of one compensation, -3 to 3
  localparam int EC_SETTLE_W = 3;  // shift that data-mode settling adds at most
  localparam int EC_SETTLE_UNIT = 8;  // settle_time counts 2^8 passes
  localparam int EC_LEARN_TAPS = 16;  // logical taps whose step taps learn
  localparam int EC_LEARN_HOLD_UNIT = 8;  // step_learn_hold counts 2^8 passes

  // Snapshot word order: EC taps, FFE precursor taps c[-23]..c[-1], FBF taps b[1]..b[96], g,
  // EC step taps.
  localparam int SNAP_W = 32;
  localparam int SNAP_ADDR_W = 10;
  localparam int SNAP_EC_BASE = 0;
  localparam int SNAP_FFE_BASE = SNAP_EC_BASE + EC_TAPS;
  localparam int SNAP_FBF_BASE = SNAP_FFE_BASE + FFE_TAPS - 1;
  localparam int SNAP_G_ADDR = SNAP_FBF_BASE + FBF_TAPS;
  localparam int SNAP_STEP_BASE = SNAP_G_ADDR + 1;
  localparam int SNAP_WORDS = SNAP_STEP_BASE + EC_TAPS;
  localparam int SNAP_EC_STEP_ADDR = EC_TAPS;  // address of s[0] on the canceller's read port
  localparam int SNAP_READ_LATENCY = 3;  // unit coefficient read ports, fully pipelined

  // MONITOR AND STREAM
  localparam int BURST_WINDOW_MAX = 64;  // longest burst window, and the receive stream's delay

  // EQUALIZER
  localparam int DFE_COEF_EXT = 8;  // stored fraction bits below the visible c, b and g
  localparam int DFE_COEF_ACC_W = C_W + DFE_COEF_EXT;
  localparam int DFE_FBF_EXT = 4;  // stored b carries these fraction bits beyond DFE_COEF_EXT
  localparam int DFE_FBF_COEF_W = DFE_COEF_ACC_W + DFE_FBF_EXT;
  localparam int DFE_SETTLE_W = 3;  // shift that data-mode settling adds at most
  localparam int DFE_SETTLE_UNIT = 8;  // settle_time counts 2^8 passes
  typedef logic [DFE_SETTLE_W-1:0] dfe_settle_t;
  localparam int DFE_SLOTS = 12;  // issue slots of a pass
  localparam int DFE_SLOT_W = 4;
  localparam int DFE_GAIN_PROD_W = G_W + X_W + 1;  // g u before rounding
  localparam int DFE_FBF_SUM_W = 28;
  localparam int DFE_FBF_ACC_W = DFE_FBF_SUM_W + DFE_FBF_FRAC;  // F before rounding into z LSB
  localparam int DFE_FBF_LANES = 8;
  localparam int DFE_DEC_LATENCY = 21;  // clocks from i_res_valid to o_dec_valid
  localparam int DFE_PASS_CLOCKS = 21;  // shortest residual spacing the equalizer takes
  localparam int DFE_SNAP_WORDS = SNAP_STEP_BASE - SNAP_FFE_BASE;  // c[-23]..c[-1], b[1]..b[96], g

  // SHAPING AND MATCHED FILTER
  // Root raised cosine, roll-off 0.5, four samples per symbol, 16 taps, peak scaled to 255.
  localparam int SHAPE_TAPS = 16;
  localparam int SHAPE_COEF_W = 10;
  localparam logic signed [SHAPE_COEF_W-1:0] SHAPE_COEF[SHAPE_TAPS] = '{
      10'sd9,
      -10'sd6,
      -10'sd29,
      -10'sd36,
      10'sd0,
      10'sd83,
      10'sd185,
      10'sd255,
      10'sd255,
      10'sd185,
      10'sd83,
      10'sd0,
      -10'sd36,
      -10'sd29,
      -10'sd6,
      10'sd9
  };

  // SCRAMBLER
  // Self-synchronizing on x^23 + x^21 + x^16 + x^8 + x^5 + x^2 + 1: bit n is
  // data n xor bits n-2, n-5, n-8, n-16, n-21 and n-23. Bit 0 of the mask is delay 1.
  localparam int SCR_W = 23;
  localparam logic [SCR_W-1:0] SCR_TAPS = 23'b101_0000_1000_0000_1001_0010;
  localparam int SCR_GUARD_RUN = SCR_W + 1;  // equal scrambled bits before the lock-up guard inverts

  // SATURATION POINTS
  typedef enum logic [4:0] {
    SAT_TX_DAC      = 5'd0,
    SAT_RX_UNDO     = 5'd1,
    SAT_RX_DC       = 5'd2,
    SAT_RX_MF       = 5'd3,
    SAT_EC_COEF     = 5'd4,
    SAT_EC_RESID    = 5'd5,
    SAT_EC_ERR_CLIP = 5'd6,
    SAT_DFE_X       = 5'd7,
    SAT_DFE_U       = 5'd8,
    SAT_DFE_Z       = 5'd9,
    SAT_DFE_ERR     = 5'd10,
    SAT_FFE_COEF    = 5'd11,
    SAT_FBF_COEF    = 5'd12,
    SAT_DFE_G       = 5'd13,
    SAT_TED         = 5'd14,
    SAT_TLOOP_INT   = 5'd15,
    SAT_TLOOP_OUT   = 5'd16,
    SAT_MON         = 5'd17,
    SAT_EC_STEP     = 5'd18
  } sat_e;
  localparam int SAT_NUM = 19;
  typedef logic [SAT_NUM-1:0] sat_vec_t;

  // ACTIVATION
  typedef enum logic [2:0] {
    PHASE_QUIET = 3'd0,
    PHASE_1     = 3'd1,
    PHASE_2     = 3'd2,
    PHASE_3A    = 3'd3,
    PHASE_3B    = 3'd4,
    PHASE_4     = 3'd5
  } phase_e;

  typedef enum logic [1:0] {
    TXSRC_SILENT  = 2'd0,
    TXSRC_IDLE    = 2'd1,  // scrambled all ones
    TXSRC_PATTERN = 2'd2,  // in-band pattern selected by tx_pattern
    TXSRC_DATA    = 2'd3   // transmit FIFO, scrambled idle on underrun
  } txsrc_e;

  // In-band patterns, sent most significant bit first on the descrambled 2-PAM bits.
  // No word equals a rotation of another or a rotated complement of any, so a crossed
  // pair shows up as a complemented pattern instead of a wrong one.
  localparam int PAT_W = 16;
  localparam logic [PAT_W-1:0] PAT_WORD_NOT_READY = 16'h52E6;
  localparam logic [PAT_W-1:0] PAT_WORD_READY = 16'h269E;
  localparam logic [PAT_W-1:0] PAT_WORD_ECHO_CONV = 16'hA6A3;
  localparam int MARKER_W = 32;
  localparam logic [MARKER_W-1:0] MARKER_WORD = 32'h2069_9FB5;
  localparam int DATA_SWITCH_GAP = 8;  // idle 2-PAM symbols between the marker and the data constellation

  // SEQUENCER DETECTION
  localparam int PAT_WORDS = 3;  // pattern words in pattern_e order, marker excluded
  localparam int PAT_DETECT_RUN = 32;  // matching bits in a row that make a word present
  localparam int SEQ_DRAIN_LIMIT = 64;  // ticks a constellation apply waits for the drain
  localparam int SEQ_OPEN_LIMIT = 512;  // ticks in 3B without far-end words before the missed-marker retrain
  localparam int SEQ_READY_HOLD = 64;  // ticks the ready word is held once sent

  typedef enum logic [1:0] {
    PAT_NOT_READY = 2'd0,
    PAT_READY     = 2'd1,
    PAT_ECHO_CONV = 2'd2,
    PAT_MARKER    = 2'd3
  } pattern_e;

  typedef enum logic [1:0] {
    TED_MM_X = 2'd0,  // Mueller and Mueller on the FFE cursor-position input
    TED_MM_Z = 2'd1,  // Mueller and Mueller on z
    TED_EQ   = 2'd2   // c[-1] + beta
  } ted_sel_e;

  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_SOFTWARE      = 4'd1,
    CAUSE_APPLY         = 4'd2,
    CAUSE_TIMEOUT       = 4'd3,
    CAUSE_LOS           = 4'd4,
    CAUSE_MARGIN        = 4'd5,
    CAUSE_BURST         = 4'd6,
    CAUSE_REALIGN       = 4'd7,
    CAUSE_RESET         = 4'd8,
    CAUSE_MISSED_MARKER = 4'd9
  } cause_e;

  localparam int GEAR_W = 2;

  // CONFIGURATION
  // One sub-struct a unit. gdf_regs drives the whole struct; the active rate and
  // constellation are the shadowed values after the last apply.
  localparam int SHIFT_W = 5;
  localparam int TIMER_W = 20;  // symbol counts
  localparam int FREQ_W = 24;  // loop frequency estimate, 2^-32 UI a symbol

  typedef struct packed {
    logic              master;
    logic [RATE_W-1:0] rate;
    const_e            data_const;
  } cfg_common_t;

  typedef struct packed {
    logic [7:0] gain;  // unsigned Q1.7
  } cfg_tx_t;

  typedef struct packed {
    logic [1:0]         sample_phase;  // matched filter output phase, 0 to 3
    logic [SHIFT_W-1:0] dc_shift;      // DC estimate time constant
    logic [SHIFT_W-1:0] power_shift;   // ADC power average time constant
  } cfg_rxfe_t;

  typedef struct packed {
    logic [15:0] power_target;      // ADC mean square target, upper bits
    logic [3:0]  hysteresis;        // codes of hysteresis in tracking, 0.75 dB each
    logic [7:0]  interval;          // symbols between code moves
    logic [15:0] norm_target;       // target far-end mean square at the equalizer input, upper bits
    logic [3:0]  index_hysteresis;  // attenuation estimate hysteresis, quarter index steps
    logic        level_enable;      // steer g from the far-end level in phase 4
    logic [3:0]  level_shift;       // fine level average time constant, 2^s symbols
    logic [5:0]  level_window;      // fine steering window, 1/64 octave
    logic [5:0]  level_coarse;      // coarse steering window, 1/64 octave
    logic [5:0]  level_settle;      // phase 4 symbols before the reference, units of 1024
  } cfg_agc_t;

  typedef struct packed {
    logic [SHIFT_W-1:0] mu_shift_0;
    logic [SHIFT_W-1:0] mu_shift_1;
    logic [SHIFT_W-1:0] mu_shift_2;
    logic [SHIFT_W-1:0] mu_shift_3;
    logic [SHIFT_W-1:0] leak_shift;
    logic [7:0]         leak_interval;     // symbols between leakage applications, 0 turns it off
    logic [15:0]        err_clip;          // error magnitude bound, line LSB
    logic [7:0]         step_boost_count;  // symbols at boost gear after a master phase step
    logic [GEAR_W-1:0]  step_boost_gear;
    logic [15:0]        step_learn_window;   // receive symbols after a master step in which the step taps learn
    logic [SHIFT_W-1:0] step_learn_shift;    // coefficient increments reach the step taps this far down
    logic [7:0]         step_learn_hold;     // passes at one gear and error source before learning, 256 each
    logic [SHIFT_W-1:0] step_leak_shift;
    logic [7:0]         step_leak_interval;  // step-tap leakage, 0 turns it off
    logic [EC_SETTLE_W-1:0] settle_max;      // data-mode settling, 0 turns it off
    logic [7:0]         settle_time;         // passes at the first settle shift, 256 each
  } cfg_ec_t;

  typedef struct packed {
    logic [SHIFT_W-1:0] ffe_mu_shift_0;
    logic [SHIFT_W-1:0] ffe_mu_shift_1;
    logic [SHIFT_W-1:0] ffe_mu_shift_2;
    logic [SHIFT_W-1:0] ffe_mu_shift_3;
    logic [SHIFT_W-1:0] fbf_mu_shift_0;
    logic [SHIFT_W-1:0] fbf_mu_shift_1;
    logic [SHIFT_W-1:0] fbf_mu_shift_2;
    logic [SHIFT_W-1:0] fbf_mu_shift_3;
    logic [SHIFT_W-1:0] g_mu_shift_0;
    logic [SHIFT_W-1:0] g_mu_shift_1;
    logic [SHIFT_W-1:0] g_mu_shift_2;
    logic [SHIFT_W-1:0] g_mu_shift_3;
    logic [SHIFT_W-1:0] leak_shift;
    logic [7:0]         leak_interval;
    dfe_settle_t        settle_max;      // data-mode settling, 0 turns it off
    logic [7:0]         settle_time;     // passes at the first settle shift, 256 each
    gain_t              g_init;
    logic [Z_W-1:0]     err_large;       // |e| above this marks a large error
  } cfg_dfe_t;

  typedef struct packed {
    logic                    mm_negate;
    logic [3:0]              mm_shift;
    logic                    eq_negate;
    logic [3:0]              eq_shift;
    logic [7:0]              beta_slew;   // C LSB per symbol
    logic [BETA_NUM*C_W-1:0] beta_table;
  } cfg_ted_t;

  typedef struct packed {
    logic [SHIFT_W-1:0] kp_shift_0;
    logic [SHIFT_W-1:0] kp_shift_1;
    logic [SHIFT_W-1:0] kp_shift_2;
    logic [SHIFT_W-1:0] kp_shift_3;
    logic [SHIFT_W-1:0] ki_shift_0;
    logic [SHIFT_W-1:0] ki_shift_1;
    logic [SHIFT_W-1:0] ki_shift_2;
    logic [SHIFT_W-1:0] ki_shift_3;
    logic [7:0]         dead_band;          // master, phase error below this sends no step
    logic [7:0]         min_step_interval;  // master, symbols between steps
    logic [7:0]         dither_steps;       // master, alternating single steps at the end of phase 3a
    logic [15:0]        dither_interval;    // receive symbols between dither steps
    logic [14:0]        freq_limit;         // integrator bound, 2^-24 UI a symbol
  } cfg_tloop_t;

  typedef struct packed {
    logic [TIMER_W-1:0] quiet_time;
    logic [TIMER_W-1:0] p1_time;        // master phase 1 length
    logic [TIMER_W-1:0] p1_limit;
    logic [TIMER_W-1:0] p2_limit;
    logic [TIMER_W-1:0] p3a_time;
    logic [TIMER_W-1:0] p3b_limit;
    logic [TIMER_W-1:0] agc_time;       // receive-alone AGC acquisition before the equalizer adapts
    logic [TIMER_W-1:0] gear_time_1;    // symbols into a phase at which the gears advance
    logic [TIMER_W-1:0] gear_time_2;
    logic [TIMER_W-1:0] gear_time_3;
    logic [TIMER_W-1:0] handover_time;  // 3b, symbols before the equalizer detector takes over
    logic [15:0]        ready_count;    // symbols of far-end ready before the marker
    logic [TIMER_W-1:0] margin_time;    // margin below threshold this long retrains
    logic               track_mm_z;     // seq, tracking stays on M&M on z instead of c[-1] + beta
    logic [TIMER_W-1:0] settle_time;    // receive-alone tracking after the beta ramp before the stage may end
    logic [15:0]        freq_window;    // ticks the frequency estimate stays in its band before the handover
    logic [15:0]        freq_band;      // width of that band, 2^-32 UI a symbol
    logic [TIMER_W-1:0] handover_limit; // latest handover, steady or not
    logic [GEAR_W-1:0]  master_loop_gear; // master's receive-alone loop runs from this gear
  } cfg_seq_t;

  typedef struct packed {
    logic [SHIFT_W-1:0] mse_shift;     // MSE average time constant
    logic [Z_W-1:0]     margin_mse;    // MSE at or above this clears the margin flag, upper bits
    logic [15:0]        echo_ratio;    // residual over input power for echo convergence, upper bits
    logic [15:0]        los_level;     // input mean square below this is loss of signal, upper bits
    logic [15:0]        los_time;
    logic [7:0]         burst_window;
    logic [7:0]         burst_count;   // large errors in the window that start a burst
    logic [TIMER_W-1:0] burst_limit;   // burst longer than this retrains
    logic [SHIFT_W-1:0] power_shift;   // gdf_mon, power average time constant, 2^s symbols
    logic [1:0]         entry_guard;   // entry flag below the margin threshold, PAM-8 and larger
  } cfg_mon_t;

  typedef struct packed {
    cfg_common_t common;
    cfg_tx_t     tx;
    cfg_rxfe_t   rxfe;
    cfg_agc_t    agc;
    cfg_ec_t     ec;
    cfg_dfe_t    dfe;
    cfg_ted_t    ted;
    cfg_tloop_t  tloop;
    cfg_seq_t    seq;
    cfg_mon_t    mon;
  } cfg_t;

  // Mode vector from the sequencer, changing only on a receive symbol tick.
  typedef struct packed {
    phase_e phase;
    logic master;
    logic loop_timed;
    txsrc_e tx_src;
    pattern_e tx_pattern;
    logic rx_invert;  // crossed pair, negate decisions before demapping
    logic ec_enable;  // filter runs and subtracts
    logic ec_adapt;
    logic ec_err_dfe;  // 0: own residual, 1: (z - a) from the DFE
    logic [GEAR_W-1:0] ec_gear;
    logic ec_step_en;  // master step taps compensate and learn
    logic ffe_adapt;
    logic fbf_adapt;
    logic g_adapt;
    logic [GEAR_W-1:0] dfe_gear;
    logic burst_arm;  // large-error gating and burst freeze active
    logic agc_acquire;
    logic agc_track;
    logic atten_from_g;  // attenuation estimate from g and the held normalization shift
    logic norm_latch;  // take the normalization shift from the receive-alone power
    ted_sel_e ted_sel;
    logic tloop_enable;
    logic tloop_flywheel;
    logic tloop_int_freeze;
    logic tloop_dither;  // master, alternating single steps for the step taps
    logic [GEAR_W-1:0] tloop_gear;
  } mode_t;

  // STATUS
  typedef struct packed {
    phase_e                  phase;
    cause_e                  cause;           // last retrain cause
    logic                    data_mode;       // both directions switched
    logic                    tx_data_active;  // own transmitter switched
    logic                    rx_data_active;  // own slicer switched
    logic                    rx_invert;
    logic                    echo_conv;
    logic                    margin_ok;
    logic                    los;
    logic                    burst_active;
    logic [PGA_W-1:0]        pga_code;
    logic [NORM_SHIFT_W-1:0] norm_shift;
    logic [BETA_IDX_W-1:0]   beta_index;
    logic [7:0]              atten;           // loop attenuation estimate, 0.5 dB units
    gain_t                   g;
    coef_t                   cm1;             // c[-1]
    coef_t                   beta_eff;
    logic [15:0]             mse;
    logic [7:0]              snr;             // slicer SNR, 0.25 dB units
    logic [15:0]             resid_power;     // echo canceller output mean square, upper bits
    logic [15:0]             input_power;     // echo canceller input mean square, upper bits
    logic [23:0]             freq;            // loop integrator, frequency estimate
    logic signed [15:0]      phase_count;     // acknowledged steps, 1/128 UI
    logic signed [3:0]       realign_count;   // echo canceller realign position, -4 to 4
    logic                    snap_busy;
    idx_t                    snap_idx;        // symbol index the last snapshot was taken at
  } status_t;

  // One-cycle event pulses counted or latched by the register file.
  typedef struct packed {
    sat_vec_t sat;
    logic     retrain;        // cause in status
    logic     data_up;        // entry to data mode
    logic     tx_underrun;
    logic     rx_overflow;
    logic     tx_flush_drop;  // queued beat dropped at a constellation apply
    logic     burst_start;
    logic     snap_done;
  } events_t;

endpackage
