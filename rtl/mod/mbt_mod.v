// ============================================================================
// mbt_mod.v : tube-current modulation request
// ============================================================================

module mbt_mod #(
    parameter ORGAN_WINDOW_ON = 1
) (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_shd_ma_ref,
    mbt_reg_shd_gamma,
    mbt_reg_shd_p_ref,
    mbt_reg_shd_organ_start,
    mbt_reg_shd_organ_width,
    mbt_reg_shd_organ_ramp,
    mbt_reg_shd_organ_floor,
    mbt_fit_rec_valid,
    mbt_fit_rec,
    mbt_ecg_weight,
    mbt_mod_rec_valid,
    mbt_mod_rec
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_mod_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_ma_ref;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_gamma;
  input wire [MBT_P_W-1:0] mbt_reg_shd_p_ref;
  input wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_start;
  input wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_width;
  input wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_ramp;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_organ_floor;
  input wire mbt_fit_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_fit_rec;
  input wire [MBT_Q15_W-1:0] mbt_ecg_weight;
  output reg mbt_mod_rec_valid;
  output reg [MBT_REC_W-1:0] mbt_mod_rec;

  localparam HALF_W = 16;
  localparam V_HIGH_W = MBT_MOD_V_W - 12;
  localparam [MBT_MOD_LOG2E_W-1:0] LOG2E = MBT_MOD_LOG2E;
  localparam [MBT_MOD_U_W-1:0] U_HALF = 36'h0_0000_0400;
  localparam [MBT_MOD_Y_W-1:0] Y_HALF = 40'h00_0001_0000;
  localparam MW_W = MBT_MOD_MANT_W + MBT_Q15_W;
  localparam [MW_W-1:0] MW_HALF = 32'h0000_1000;
  localparam PP_W = HALF_W + MBT_MOD_Q2_W;
  localparam WEIGHT_FRAC = MBT_Q15_W - 1;
  localparam [MBT_MOD_INT_W:0] SHIFT_BASE = MBT_MOD_SHIFT_BASE;
  localparam [MBT_MA_W-1:0] MA_SAT = {MBT_MA_W{1'b1}};

  // ==========================================================================
  // Valid pipeline and records in flight
  // ==========================================================================
  reg  [       MBT_MOD_LAT-1:1] mbt_mod_valid_pipe;
  wire                          mbt_mod_out_fire;
  reg  [         MBT_REC_W-1:0] mbt_mod_fifo_in;
  wire [         MBT_REC_W-1:0] mbt_mod_fifo_head;

  // FIFO status is observed only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          mbt_mod_fifo_empty;
  wire                          mbt_mod_fifo_full;
  wire [MBT_MOD_FIFO_CNT_W-1:0] mbt_mod_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_mod_out_fire = mbt_mod_valid_pipe[MBT_MOD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_valid_pipe <= {(MBT_MOD_LAT - 1) {1'b0}};
    end else begin
      mbt_mod_valid_pipe <= {mbt_mod_valid_pipe[MBT_MOD_LAT-2:1], mbt_fit_rec_valid};
    end
  end

  // The ECG flag travels with its record.
  always @(*) begin
    mbt_mod_fifo_in = mbt_fit_rec;
    mbt_mod_fifo_in[MBT_REC_FLAGS_LSB+MBT_FLG_ECG_REDUCED] = mbt_ecg_weight < MBT_Q15_ONE;
  end

  mbt_fifo #(
      .WIDTH  (MBT_REC_W),
      .DEPTH  (MBT_MOD_FIFO_DEPTH),
      .COUNT_W(MBT_MOD_FIFO_CNT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_fit_rec_valid),
      .push_data(mbt_mod_fifo_in),
      .pop      (mbt_mod_out_fire),
      .pop_data (mbt_mod_fifo_head),
      .empty    (mbt_mod_fifo_empty),
      .full     (mbt_mod_fifo_full),
      .count    (mbt_mod_fifo_count)
  );

  // ==========================================================================
  // Active configuration
  // ==========================================================================
  wire                 mbt_mod_load;
  reg  [ MBT_MA_W-1:0] mbt_mod_ma_ref;
  reg  [MBT_Q15_W-1:0] mbt_mod_gamma;
  reg  [  MBT_P_W-1:0] mbt_mod_p_ref;

  assign mbt_mod_load = mbt_reg_cfg_load ||
      (mbt_fit_rec_valid && mbt_fit_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_ma_ref <= {MBT_MA_W{1'b0}};
      mbt_mod_gamma  <= {MBT_Q15_W{1'b0}};
      mbt_mod_p_ref  <= {MBT_P_W{1'b0}};
    end else if (mbt_mod_load) begin
      mbt_mod_ma_ref <= mbt_reg_shd_ma_ref;
      mbt_mod_gamma  <= (mbt_reg_shd_gamma > MBT_Q15_ONE) ? MBT_Q15_ONE : mbt_reg_shd_gamma;
      mbt_mod_p_ref  <= mbt_reg_shd_p_ref;
    end
  end

  // ==========================================================================
  // Shared multipliers
  // ==========================================================================
  // A record uses the two multipliers in stages 1, 4, 12, 13 and 14 only,
  // and records are at least 16 cycles apart, so two uses never meet. The
  // ECG weight is held from s1 to s12 and Q1 from s2 to s14 for the same
  // reason.
  wire mbt_mod_use_q1 = mbt_mod_valid_pipe[1];
  wire mbt_mod_use_exp = mbt_mod_valid_pipe[4];
  wire mbt_mod_use_ecg = mbt_mod_valid_pipe[12];
  wire mbt_mod_use_mw = mbt_mod_valid_pipe[13];
  wire mbt_mod_use_q3 = mbt_mod_valid_pipe[14];
  reg [MBT_MOD_Q1_W-1:0] mbt_mod_q1_s2;
  reg [MBT_ZFAC_W-1:0] mbt_mod_zfac_s1;
  wire [MBT_Q15_W-1:0] mbt_mod_ecg_weight_in;
  reg [MBT_Q15_W-1:0] mbt_mod_ecg_weight_s1;
  reg [MBT_MOD_V_W-1:0] mbt_mod_v_s4;
  reg [MBT_MOD_MANT_W-1:0] mbt_mod_mant_s12;
  reg [MBT_MOD_MANT_W-1:0] mbt_mod_mant_s13;
  wire [MBT_Q15_W-1:0] mbt_mod_weight;
  reg [MBT_MOD_Q2_W-1:0] mbt_mod_q2_s14;

  // v_high + 2^11 is v_high with its sign bit inverted
  wire [V_HIGH_W-1:0] mbt_mod_v_high_ofs = {
    ~mbt_mod_v_s4[MBT_MOD_V_W-1], mbt_mod_v_s4[MBT_MOD_V_W-2:12]
  };

  wire [HALF_W-1:0] mbt_mod_mul_a0 =
      ({HALF_W{mbt_mod_use_q1}} & mbt_mod_ma_ref) |
      ({HALF_W{mbt_mod_use_exp}} & mbt_mod_gamma) |
      ({HALF_W{mbt_mod_use_mw}} & mbt_mod_mant_s13) |
      ({HALF_W{mbt_mod_use_q3}} & mbt_mod_q1_s2[2*HALF_W-1:HALF_W]);
  wire [MBT_MOD_Q2_W-1:0] mbt_mod_mul_b0 =
      ({MBT_MOD_Q2_W{mbt_mod_use_q1}} & {2'd0, mbt_mod_zfac_s1}) |
      ({MBT_MOD_Q2_W{mbt_mod_use_exp}} & {6'd0, mbt_mod_v_high_ofs}) |
      ({MBT_MOD_Q2_W{mbt_mod_use_mw}} & {2'd0, mbt_mod_weight}) |
      ({MBT_MOD_Q2_W{mbt_mod_use_q3}} & mbt_mod_q2_s14);
  wire [HALF_W-1:0] mbt_mod_mul_a1 =
      ({HALF_W{mbt_mod_use_exp}} & mbt_mod_gamma) |
      ({HALF_W{mbt_mod_use_ecg}} & mbt_mod_mant_s12) |
      ({HALF_W{mbt_mod_use_q3}} & mbt_mod_q1_s2[HALF_W-1:0]);
  wire [MBT_MOD_Q2_W-1:0] mbt_mod_mul_b1 =
      ({MBT_MOD_Q2_W{mbt_mod_use_exp}} & {6'd0, mbt_mod_v_s4[11:0]}) |
      ({MBT_MOD_Q2_W{mbt_mod_use_ecg}} & {2'd0, mbt_mod_ecg_weight_s1}) |
      ({MBT_MOD_Q2_W{mbt_mod_use_q3}} & mbt_mod_q2_s14);
  wire [PP_W-1:0] mbt_mod_mul_0 = mbt_mod_mul_a0 * mbt_mod_mul_b0;
  wire [PP_W-1:0] mbt_mod_mul_1 = mbt_mod_mul_a1 * mbt_mod_mul_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_q1_s2 <= {MBT_MOD_Q1_W{1'b0}};
    end else if (mbt_mod_use_q1) begin
      mbt_mod_q1_s2 <= mbt_mod_mul_0[MBT_MOD_Q1_W-1:0];
    end
  end

  // ==========================================================================
  // Stages 1 and 2: inputs, exponent difference
  // ==========================================================================
  reg [    MBT_P_W-1:0] mbt_mod_ppred_s1;
  reg [MBT_ANGLE_W-1:0] mbt_mod_pangle_s1;
  reg [MBT_MOD_E_W-1:0] mbt_mod_e_s2;

  // A weight above 1.0 acts as 1.0.
  assign mbt_mod_ecg_weight_in = (mbt_ecg_weight > MBT_Q15_ONE) ? MBT_Q15_ONE : mbt_ecg_weight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_ppred_s1      <= {MBT_P_W{1'b0}};
      mbt_mod_pangle_s1     <= {MBT_ANGLE_W{1'b0}};
      mbt_mod_zfac_s1       <= {MBT_ZFAC_W{1'b0}};
      mbt_mod_ecg_weight_s1 <= {MBT_Q15_W{1'b0}};
      mbt_mod_e_s2          <= {MBT_MOD_E_W{1'b0}};
    end else begin
      if (mbt_fit_rec_valid) begin
        mbt_mod_ppred_s1      <= mbt_fit_rec[MBT_REC_PPRED_LSB+:MBT_P_W];
        mbt_mod_pangle_s1     <= mbt_fit_rec[MBT_REC_PANGLE_LSB+:MBT_ANGLE_W];
        mbt_mod_zfac_s1       <= mbt_fit_rec[MBT_REC_ZFAC_LSB+:MBT_ZFAC_W];
        mbt_mod_ecg_weight_s1 <= mbt_mod_ecg_weight_in;
      end
      mbt_mod_e_s2 <= {1'b0, mbt_mod_ppred_s1} - {1'b0, mbt_mod_p_ref};
    end
  end

  // ==========================================================================
  // Stages 3 to 6: exponent x = gamma * e * log2(e)
  // ==========================================================================
  wire signed [       MBT_MOD_U_W-1:0] mbt_mod_u;
  // Only bits 34:11 of the rounded u and bits 38:17 of the rounded y are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [       MBT_MOD_U_W-1:0] mbt_mod_u_round;
  wire signed [       MBT_MOD_Y_W-1:0] mbt_mod_y_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [       MBT_MOD_U_W-1:0] mbt_mod_u_s3;
  reg         [V_HIGH_W+MBT_Q15_W-1:0] mbt_mod_pp_high_s5;
  reg         [      12+MBT_Q15_W-1:0] mbt_mod_pp_low_s5;
  reg signed  [       MBT_MOD_X_W-1:0] mbt_mod_x_s6;

  assign mbt_mod_u = $signed(mbt_mod_e_s2) * $signed({1'b0, LOG2E});
  assign mbt_mod_u_round = mbt_mod_u_s3 + $signed(U_HALF);
  // The high partial product is gamma * (v_high + 2^11), so gamma * 2^11 is
  // taken off again here, scaled by 2^12.
  assign mbt_mod_y_round = {mbt_mod_pp_high_s5, 12'd0} + {12'd0, mbt_mod_pp_low_s5} -
      {1'b0, mbt_mod_gamma, 23'd0} + Y_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_u_s3       <= {MBT_MOD_U_W{1'b0}};
      mbt_mod_v_s4       <= {MBT_MOD_V_W{1'b0}};
      mbt_mod_pp_high_s5 <= {(V_HIGH_W + MBT_Q15_W) {1'b0}};
      mbt_mod_pp_low_s5  <= {(12 + MBT_Q15_W) {1'b0}};
      mbt_mod_x_s6       <= {MBT_MOD_X_W{1'b0}};
    end else begin
      mbt_mod_u_s3 <= mbt_mod_u;
      mbt_mod_v_s4 <= mbt_mod_u_round[11+MBT_MOD_V_W-1:11];
      if (mbt_mod_use_exp) begin
        mbt_mod_pp_high_s5 <= mbt_mod_mul_0[V_HIGH_W+MBT_Q15_W-1:0];
        mbt_mod_pp_low_s5  <= mbt_mod_mul_1[12+MBT_Q15_W-1:0];
      end
      mbt_mod_x_s6 <= mbt_mod_y_round[17+MBT_MOD_X_W-1:17];
    end
  end

  // ==========================================================================
  // Stages 7 to 11: power of two
  // ==========================================================================
  wire [MBT_MOD_MANT_W-1:0] mbt_mod_mant;
  wire [ MBT_MOD_INT_W-1:0] mbt_mod_int;

  mbt_mod_exp2 u_exp2 (
      .clk              (clk),
      .rst_n            (rst_n),
      .mbt_mod_exp2_x   (mbt_mod_x_s6),
      .mbt_mod_exp2_mant(mbt_mod_mant),
      .mbt_mod_exp2_int (mbt_mod_int)
  );

  // ==========================================================================
  // Stages 2 to 13: window
  // ==========================================================================
  generate
    if (ORGAN_WINDOW_ON != 0) begin : g_window
      reg [MBT_ANGLE_W-1:0] mbt_mod_win_start;
      reg [MBT_ANGLE_W-1:0] mbt_mod_win_width;
      reg [MBT_ANGLE_W-1:0] mbt_mod_win_ramp;
      reg [  MBT_Q15_W-1:0] mbt_mod_win_depth;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mbt_mod_win_start <= {MBT_ANGLE_W{1'b0}};
          mbt_mod_win_width <= {MBT_ANGLE_W{1'b0}};
          mbt_mod_win_ramp  <= {MBT_ANGLE_W{1'b0}};
          mbt_mod_win_depth <= MBT_Q15_ONE;
        end else if (mbt_mod_load) begin
          mbt_mod_win_start <= mbt_reg_shd_organ_start;
          mbt_mod_win_width <= mbt_reg_shd_organ_width;
          mbt_mod_win_ramp <= mbt_reg_shd_organ_ramp;
          mbt_mod_win_depth <= (mbt_reg_shd_organ_floor > MBT_Q15_ONE) ? {MBT_Q15_W{1'b0}} :
              MBT_Q15_ONE - mbt_reg_shd_organ_floor;
        end
      end

      mbt_mod_window u_window (
          .clk               (clk),
          .rst_n             (rst_n),
          .mbt_mod_win_angle (mbt_mod_pangle_s1),
          .mbt_mod_win_start (mbt_mod_win_start),
          .mbt_mod_win_width (mbt_mod_win_width),
          .mbt_mod_win_ramp  (mbt_mod_win_ramp),
          .mbt_mod_win_depth (mbt_mod_win_depth),
          .mbt_mod_win_weight(mbt_mod_weight)
      );
    end else begin : g_no_window
      // The window registers are not used in this build.
      /* verilator lint_off UNUSEDSIGNAL */
      wire mbt_mod_win_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign mbt_mod_win_unused = (^mbt_reg_shd_organ_start) ^ (^mbt_reg_shd_organ_width) ^
          (^mbt_reg_shd_organ_ramp) ^ (^mbt_reg_shd_organ_floor) ^ (^mbt_mod_pangle_s1);
      assign mbt_mod_weight = MBT_Q15_ONE;
    end
  endgenerate

  // ==========================================================================
  // Stages 12 to 16: product, rounding and saturation
  // ==========================================================================
  reg [MBT_MOD_INT_W-1:0] mbt_mod_int_s12;
  reg [MBT_MOD_INT_W-1:0] mbt_mod_int_s13;
  reg [MBT_MOD_INT_W-1:0] mbt_mod_int_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_mant_s12 <= {MBT_MOD_MANT_W{1'b0}};
      mbt_mod_int_s12  <= {MBT_MOD_INT_W{1'b0}};
      mbt_mod_int_s13  <= {MBT_MOD_INT_W{1'b0}};
      mbt_mod_int_s14  <= {MBT_MOD_INT_W{1'b0}};
    end else begin
      mbt_mod_mant_s12 <= mbt_mod_mant;
      mbt_mod_int_s12  <= mbt_mod_int;
      mbt_mod_int_s13  <= mbt_mod_int_s12;
      mbt_mod_int_s14  <= mbt_mod_int_s13;
    end
  end

  // 2^f * e
  // The weight is at most 1.0, so the product keeps bits 30:15 only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PP_W-1:0] mbt_mod_me;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_mod_me = mbt_mod_mul_1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_mant_s13 <= {MBT_MOD_MANT_W{1'b0}};
    end else if (mbt_mod_use_ecg) begin
      mbt_mod_mant_s13 <= mbt_mod_me[WEIGHT_FRAC+:MBT_MOD_MANT_W];
    end
  end

  // 2^f * e * w
  // The rounded product keeps bits 30:13 only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MW_W-1:0] mbt_mod_mw;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_mod_mw = mbt_mod_mul_0[MW_W-1:0] + MW_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_q2_s14 <= {MBT_MOD_Q2_W{1'b0}};
    end else if (mbt_mod_use_mw) begin
      mbt_mod_q2_s14 <= mbt_mod_mw[13+MBT_MOD_Q2_W-1:13];
    end
  end

  // partial products and shift
  // The shift is always positive, so its sign bit is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [    MBT_MOD_INT_W:0] mbt_mod_shift_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [           PP_W-1:0] mbt_mod_pp_high_s15;
  reg         [           PP_W-1:0] mbt_mod_pp_low_s15;
  reg         [MBT_MOD_SHIFT_W-1:0] mbt_mod_shift_s15;

  assign mbt_mod_shift_full = $signed(
      SHIFT_BASE
  ) - $signed(
      {mbt_mod_int_s14[MBT_MOD_INT_W-1], mbt_mod_int_s14}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_pp_high_s15 <= {PP_W{1'b0}};
      mbt_mod_pp_low_s15  <= {PP_W{1'b0}};
      mbt_mod_shift_s15   <= {MBT_MOD_SHIFT_W{1'b0}};
    end else begin
      if (mbt_mod_use_q3) begin
        mbt_mod_pp_high_s15 <= mbt_mod_mul_0;
        mbt_mod_pp_low_s15  <= mbt_mod_mul_1;
      end
      mbt_mod_shift_s15 <= mbt_mod_shift_full[MBT_MOD_SHIFT_W-1:0];
    end
  end

  // Q3 + 2^(h-1), in one carry-save sum
  wire [  MBT_MOD_SUM_W-1:0] mbt_mod_half;
  reg  [  MBT_MOD_SUM_W-1:0] mbt_mod_sum_s16;
  reg  [MBT_MOD_SHIFT_W-1:0] mbt_mod_shift_s16;

  // A shift of 51 or more leaves nothing of Q3 < 2^50, with or without the
  // rounding bit, so the result is then 0 without a special case.
  assign mbt_mod_half = {{(MBT_MOD_SUM_W - 1) {1'b0}}, 1'b1} << (mbt_mod_shift_s15 - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_sum_s16   <= {MBT_MOD_SUM_W{1'b0}};
      mbt_mod_shift_s16 <= {MBT_MOD_SHIFT_W{1'b0}};
    end else begin
      mbt_mod_sum_s16 <= {mbt_mod_pp_high_s15, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, mbt_mod_pp_low_s15} +
          mbt_mod_half;
      mbt_mod_shift_s16 <= mbt_mod_shift_s15;
    end
  end

  // shift and saturate
  wire [MBT_MOD_SUM_W-1:0] mbt_mod_shifted;
  wire                     mbt_mod_over;
  wire [     MBT_MA_W-1:0] mbt_mod_ma_req;

  assign mbt_mod_shifted = mbt_mod_sum_s16 >> mbt_mod_shift_s16;
  assign mbt_mod_over    = |mbt_mod_shifted[MBT_MOD_SUM_W-1:MBT_MA_W];
  assign mbt_mod_ma_req  = mbt_mod_over ? MA_SAT : mbt_mod_shifted[MBT_MA_W-1:0];

  // ==========================================================================
  // Output
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_rec_valid <= 1'b0;
      mbt_mod_rec       <= {MBT_REC_W{1'b0}};
    end else begin
      mbt_mod_rec_valid <= mbt_mod_out_fire;
      if (mbt_mod_out_fire) begin
        mbt_mod_rec <= mbt_mod_fifo_head;
        mbt_mod_rec[MBT_REC_MAREQ_LSB+:MBT_MA_W] <= mbt_mod_ma_req;
      end
    end
  end

endmodule
