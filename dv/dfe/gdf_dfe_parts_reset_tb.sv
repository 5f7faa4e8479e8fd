// Clearing pass of the FFE and FBF parts in the first cycle after reset.
module gdf_dfe_parts_reset_tb;
  import gdf_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int GAIN_OFFSET = 16;  // issue of slot 0 to the gain product
  localparam int NEWEST_OFFSET = 17;  // issue of slot 0 to the newest FBF tap
  localparam int RUN_CYCLES = 60;
  localparam gain_t G_INIT = gain_t'(16'h2000);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  gdf_tb_watchdog #(.CYCLES(1000)) u_watchdog (.i_clk(clk));

  // STIMULUS
  logic                                       issue = 1'b0;
  logic        [     DFE_SLOT_W-1:0]          slot = '0;
  logic                                       gain_go = 1'b0;
  logic                                       newest_go = 1'b0;

  // FFE
  logic signed [DFE_GAIN_PROD_W-1:0]          ffe_gain_product;
  logic                                       ffe_sat_u;
  logic        [       FFE_TAPS-2:0][C_W-1:0] ffe_coef;
  gain_t                                      ffe_g;
  logic                                       ffe_sat_coef;
  logic                                       ffe_sat_g;

  gdf_dfe_ffe u_ffe (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_g_init      (G_INIT),
      .i_window      ('0),
      .i_clear       (1'b1),
      .i_upd_ffe     (1'b0),
      .i_upd_g       (1'b0),
      .i_step_neg    (1'b0),
      .i_step_zero   (1'b1),
      .i_mu_ffe      ('0),
      .i_mu_cm1      ('0),
      .i_mu_g        ('0),
      .i_leak        (1'b0),
      .i_leak_shift  ('0),
      .i_issue       (issue),
      .i_slot        (slot),
      .i_gain_go     (gain_go),
      .o_gain_product(ffe_gain_product),
      .o_sat_u       (ffe_sat_u),
      .o_coef        (ffe_coef),
      .o_g           (ffe_g),
      .o_sat_coef    (ffe_sat_coef),
      .o_sat_g       (ffe_sat_g)
  );

  // FBF
  logic signed [DFE_FBF_SUM_W-1:0]          fbf_sum;
  logic        [     FBF_TAPS-1:0][B_W-1:0] fbf_coef;
  logic                                     fbf_sat_coef;

  gdf_dfe_fbf u_fbf (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (1'b1),
      .i_upd       (1'b0),
      .i_step_neg  (1'b0),
      .i_step_zero (1'b1),
      .i_mu        ('0),
      .i_leak      (1'b0),
      .i_leak_shift('0),
      .i_issue     (issue),
      .i_slot      (slot),
      .i_newest_go (newest_go),
      .i_push      (1'b0),
      .i_push_level('0),
      .o_sum       (fbf_sum),
      .o_coef      (fbf_coef),
      .o_sat_coef  (fbf_sat_coef)
  );

  // CHECKS
  int checks = 0;
  int errors = 0;

  task automatic expect_that(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // A saturation pulse belongs to a pass that saturated, and a clearing pass saturates nothing
  always @(posedge clk) begin
    if (rst_n) begin
      expect_that(!fbf_sat_coef, "FBF saturation pulse without a saturated tap");
      expect_that(!ffe_sat_coef, "FFE saturation pulse without a saturated tap");
      expect_that(!ffe_sat_g, "gain saturation pulse without a saturated gain");
      expect_that(!ffe_sat_u, "FFE output saturation with a zero window");
    end
  end

  // SEQUENCE
  // The pass starts in the first cycle after reset.
  initial begin
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      issue     = cycle < DFE_SLOTS;
      slot      = cycle < DFE_SLOTS ? DFE_SLOT_W'(cycle) : '0;
      gain_go   = cycle == GAIN_OFFSET;
      newest_go = cycle == NEWEST_OFFSET;
      @(negedge clk);
    end

    for (int p = 0; p < FFE_TAPS - 1; p++) begin
      expect_that(ffe_coef[p] == '0, $sformatf("FFE tap %0d not cleared", p));
    end
    for (int m = 0; m < FBF_TAPS; m++) begin
      expect_that(fbf_coef[m] == '0, $sformatf("FBF tap %0d not cleared", m));
    end
    expect_that(ffe_g == G_INIT, $sformatf("g 0x%04x after clearing", ffe_g));

    if (errors != 0) $fatal(1, "FAIL: %0d of %0d checks", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
