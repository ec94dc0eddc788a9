// ============================================================================
// mbt_ang.v : angle unwrap, rotation boundary and lookahead angle
// ============================================================================

module mbt_ang (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_lookahead,
    mbt_reg_drv_nom_incr,
    mbt_reg_commit_armed,
    mbt_ang_commit_slot,
    mbt_ing_rec_valid,
    mbt_ing_rec,
    mbt_ang_rec_valid,
    mbt_ang_rec
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ang_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  // N reaches angle only through the nominal increment.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_INCR_W-1:0] mbt_reg_drv_nom_incr;
  input wire mbt_reg_commit_armed;
  output wire mbt_ang_commit_slot;
  input wire mbt_ing_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_ing_rec;
  output reg mbt_ang_rec_valid;
  output reg [MBT_REC_W-1:0] mbt_ang_rec;

  localparam HALF_W = 16;
  localparam [MBT_INCR_W-1:0] ROUND_HALF = 32'h0000_0800;
  localparam [MBT_ANG_REV_W-1:0] REV_FORWARD = 12'd2048;
  localparam [MBT_ANG_CNT_W-1:0] CNT_MAX = {MBT_ANG_CNT_W{1'b1}};
  localparam [1:0] PEND_APPLY = 2'd1;
  localparam [1:0] PEND_START = 2'd2;

  // ==========================================================================
  // State
  // ==========================================================================
  reg                         mbt_ang_first;
  reg                         mbt_ang_have_good;
  reg  [     MBT_ANGLE_W-1:0] mbt_ang_angle_good;
  reg  [      MBT_VIEW_W-1:0] mbt_ang_view_good;
  reg  [      MBT_VIEW_W-1:0] mbt_ang_bad_count;
  reg  [     MBT_ANGLE_W-1:0] mbt_ang_angle_prev;
  reg  [MBT_ANG_UNWRAP_W-1:0] mbt_ang_unwrap_prev;
  reg  [   MBT_ANG_REV_W-1:0] mbt_ang_rev_mark;
  reg                         mbt_ang_measuring;
  reg                         mbt_ang_spoil;
  reg  [   MBT_ANG_ADV_W-1:0] mbt_ang_unwrap_start;
  reg  [   MBT_ANG_CNT_W-1:0] mbt_ang_count;
  reg  [      MBT_INCR_W-1:0] mbt_ang_incr;
  reg  [                 1:0] mbt_ang_pending;
  reg                         mbt_ang_attach_block;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg  [                 6:1] mbt_ang_valid_pipe;
  wire                        mbt_ang_valid_s5;
  wire                        mbt_ang_valid_s6;

  assign mbt_ang_valid_s5 = mbt_ang_valid_pipe[5];
  assign mbt_ang_valid_s6 = mbt_ang_valid_pipe[6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_valid_pipe <= 6'd0;
    end else begin
      mbt_ang_valid_pipe <= {mbt_ang_valid_pipe[5:1], mbt_ing_rec_valid};
    end
  end

  // ==========================================================================
  // Record hold
  // ==========================================================================
  // Records are spaced by at least MBT_ANG_II cycles, more than the latency,
  // so one register holds the record in flight and each stage writes its
  // fields into it.
  reg  [  MBT_REC_W-1:0] mbt_ang_rec_hold;
  wire                   mbt_ang_good_in;
  wire [MBT_ANGLE_W-1:0] mbt_ang_rec_angle;
  wire [ MBT_VIEW_W-1:0] mbt_ang_rec_view;

  assign mbt_ang_good_in   = !mbt_ing_rec[MBT_REC_FLAGS_LSB+MBT_FLG_PRED_ONLY];
  assign mbt_ang_rec_angle = mbt_ang_rec_hold[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W];
  assign mbt_ang_rec_view  = mbt_ang_rec_hold[MBT_REC_VIEW_LSB+:MBT_VIEW_W];

  // ==========================================================================
  // Stage 1: increment update and view class
  // ==========================================================================
  reg                   mbt_ang_good_s1;
  reg  [MBT_VIEW_W-1:0] mbt_ang_n_s1;
  wire [MBT_INCR_W-1:0] mbt_ang_quotient;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_good_s1 <= 1'b0;
      mbt_ang_n_s1    <= {MBT_VIEW_W{1'b0}};
    end else if (mbt_ing_rec_valid) begin
      mbt_ang_good_s1 <= mbt_ang_good_in;
      mbt_ang_n_s1    <= mbt_ang_good_in ? {MBT_VIEW_W{1'b0}} : mbt_ang_bad_count + 1'b1;
    end
  end

  // ==========================================================================
  // Stages 2 and 3: partial products and partial sums
  // ==========================================================================
  wire [MBT_INCR_W-1:0] mbt_ang_n_low_s3;
  wire [    HALF_W-1:0] mbt_ang_n_high_s3;
  wire [MBT_INCR_W-1:0] mbt_ang_d_low_s3;
  wire [    HALF_W-1:0] mbt_ang_d_high_s3;
  reg                   mbt_ang_good_s2;
  reg  [MBT_VIEW_W-1:0] mbt_ang_n_s2;
  reg                   mbt_ang_good_s3;
  reg  [MBT_VIEW_W-1:0] mbt_ang_n_s3;

  mbt_step_mul #(
      .ROUND(ROUND_HALF)
  ) u_step_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (mbt_ang_n_s1),
      .lookahead (mbt_reg_cfg_lookahead),
      .step      (mbt_ang_incr),
      .count_low (mbt_ang_n_low_s3),
      .count_high(mbt_ang_n_high_s3),
      .ahead_low (mbt_ang_d_low_s3),
      .ahead_high(mbt_ang_d_high_s3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_good_s2 <= 1'b0;
      mbt_ang_n_s2    <= {MBT_VIEW_W{1'b0}};
      mbt_ang_good_s3 <= 1'b0;
      mbt_ang_n_s3    <= {MBT_VIEW_W{1'b0}};
    end else begin
      mbt_ang_good_s2 <= mbt_ang_good_s1;
      mbt_ang_n_s2    <= mbt_ang_n_s1;
      mbt_ang_good_s3 <= mbt_ang_good_s2;
      mbt_ang_n_s3    <= mbt_ang_n_s2;
    end
  end

  // ==========================================================================
  // Stage 4: rounded offsets
  // ==========================================================================
  // The bits below the rounding point are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ MBT_INCR_W-1:0] mbt_ang_n_sum;
  wire [ MBT_INCR_W-1:0] mbt_ang_d_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [MBT_ANGLE_W-1:0] mbt_ang_n_step_s4;
  reg  [MBT_ANGLE_W-1:0] mbt_ang_d_step_s4;
  reg                    mbt_ang_good_s4;
  reg  [ MBT_VIEW_W-1:0] mbt_ang_n_s4;

  assign mbt_ang_n_sum = mbt_ang_n_low_s3 + {mbt_ang_n_high_s3, {HALF_W{1'b0}}};
  assign mbt_ang_d_sum = mbt_ang_d_low_s3 + {mbt_ang_d_high_s3, {HALF_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_n_step_s4 <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_d_step_s4 <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_good_s4   <= 1'b0;
      mbt_ang_n_s4      <= {MBT_VIEW_W{1'b0}};
    end else begin
      mbt_ang_n_step_s4 <= mbt_ang_n_sum[MBT_INCR_W-1:MBT_INCR_FRAC];
      mbt_ang_d_step_s4 <= mbt_ang_d_sum[MBT_INCR_W-1:MBT_INCR_FRAC];
      mbt_ang_good_s4   <= mbt_ang_good_s3;
      mbt_ang_n_s4      <= mbt_ang_n_s3;
    end
  end

  // ==========================================================================
  // Stage 5: angle and view of the record
  // ==========================================================================
  reg [MBT_ANGLE_W-1:0] mbt_ang_angle_s5;
  reg [ MBT_VIEW_W-1:0] mbt_ang_view_s5;
  reg [MBT_ANGLE_W-1:0] mbt_ang_d_step_s5;
  reg                   mbt_ang_good_s5;
  reg [ MBT_VIEW_W-1:0] mbt_ang_n_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_angle_s5  <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_view_s5   <= {MBT_VIEW_W{1'b0}};
      mbt_ang_d_step_s5 <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_good_s5   <= 1'b0;
      mbt_ang_n_s5      <= {MBT_VIEW_W{1'b0}};
    end else begin
      mbt_ang_angle_s5  <= mbt_ang_good_s4 ? mbt_ang_rec_angle : mbt_ang_angle_good + mbt_ang_n_step_s4;
      mbt_ang_view_s5 <= mbt_ang_good_s4 ? mbt_ang_rec_view : mbt_ang_view_good + mbt_ang_n_s4;
      mbt_ang_d_step_s5 <= mbt_ang_d_step_s4;
      mbt_ang_good_s5 <= mbt_ang_good_s4;
      mbt_ang_n_s5 <= mbt_ang_n_s4;
    end
  end

  // ==========================================================================
  // Stage 6: lookahead angle and unwrap
  // ==========================================================================
  wire [     MBT_ANGLE_W-1:0] mbt_ang_step_prev;
  wire [     MBT_ANGLE_W-1:0] mbt_ang_step_good;
  reg  [     MBT_ANGLE_W-1:0] mbt_ang_pangle_s6;
  reg  [      MBT_VIEW_W-1:0] mbt_ang_target_s6;
  reg  [MBT_ANG_UNWRAP_W-1:0] mbt_ang_unwrap_s6;
  reg                         mbt_ang_back_s6;
  reg                         mbt_ang_good_s6;
  reg  [      MBT_VIEW_W-1:0] mbt_ang_n_s6;

  assign mbt_ang_step_prev = mbt_ang_angle_s5 - mbt_ang_angle_prev;
  assign mbt_ang_step_good = mbt_ang_angle_s5 - mbt_ang_angle_good;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_pangle_s6 <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_target_s6 <= {MBT_VIEW_W{1'b0}};
      mbt_ang_unwrap_s6 <= {MBT_ANG_UNWRAP_W{1'b0}};
      mbt_ang_back_s6   <= 1'b0;
      mbt_ang_good_s6   <= 1'b0;
      mbt_ang_n_s6      <= {MBT_VIEW_W{1'b0}};
    end else begin
      mbt_ang_pangle_s6 <= mbt_ang_angle_s5 + mbt_ang_d_step_s5;
      mbt_ang_target_s6 <= mbt_ang_view_s5 + {{(MBT_VIEW_W - MBT_LOOKAHEAD_W) {1'b0}}, mbt_reg_cfg_lookahead};
      if (mbt_ang_first) begin
        mbt_ang_unwrap_s6 <= {{(MBT_ANG_UNWRAP_W - MBT_ANGLE_W) {1'b0}}, mbt_ang_angle_s5};
      end else begin
        mbt_ang_unwrap_s6 <= mbt_ang_unwrap_prev +
            {{(MBT_ANG_UNWRAP_W - MBT_ANGLE_W) {mbt_ang_step_prev[MBT_ANGLE_W-1]}}, mbt_ang_step_prev};
      end
      mbt_ang_back_s6 <= mbt_ang_good_s5 && mbt_ang_have_good &&
          mbt_ang_step_good[MBT_ANGLE_W-1];
      mbt_ang_good_s6 <= mbt_ang_good_s5;
      mbt_ang_n_s6    <= mbt_ang_n_s5;
    end
  end

  // ==========================================================================
  // Stage 7: rotation start, measurement and state update
  // ==========================================================================
  wire [ MBT_ANG_REV_W-1:0] mbt_ang_rev_s6;
  wire [ MBT_ANG_REV_W-1:0] mbt_ang_rev_step;
  wire                      mbt_ang_rot_start;
  wire                      mbt_ang_spoil_now;
  wire                      mbt_ang_div_start;
  wire [ MBT_ANG_ADV_W-1:0] mbt_ang_advance;
  wire [MBT_ANG_DIVD_W-1:0] mbt_ang_dividend;
  wire [ MBT_ANG_CNT_W-1:0] mbt_ang_divisor;
  wire                      mbt_ang_state_upd;
  reg                       mbt_ang_rot_s7;
  reg                       mbt_ang_rot_s8;
  reg                       mbt_ang_rot_s9;

  assign mbt_ang_rev_s6 = mbt_ang_unwrap_s6[MBT_ANG_UNWRAP_W-1:MBT_ANGLE_W];
  assign mbt_ang_rev_step = mbt_ang_rev_s6 - mbt_ang_rev_mark;
  assign mbt_ang_rot_start = !mbt_ang_first && (mbt_ang_rev_step != {MBT_ANG_REV_W{1'b0}}) &&
      (mbt_ang_rev_step < REV_FORWARD);
  assign mbt_ang_spoil_now = mbt_ang_spoil || mbt_ang_back_s6;
  assign mbt_ang_state_upd = mbt_ang_valid_s6;
  assign mbt_ang_div_start = mbt_ang_state_upd && mbt_ang_rot_start && mbt_ang_measuring &&
      !mbt_ang_spoil_now && (mbt_ang_count != CNT_MAX);
  assign mbt_ang_advance = mbt_ang_unwrap_s6[MBT_ANG_ADV_W-1:0] - mbt_ang_unwrap_start;
  assign mbt_ang_dividend = {1'b0, mbt_ang_advance, {MBT_INCR_FRAC{1'b0}}};
  assign mbt_ang_divisor = mbt_ang_count + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_first        <= 1'b1;
      mbt_ang_have_good    <= 1'b0;
      mbt_ang_angle_good   <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_view_good    <= {MBT_VIEW_W{1'b0}};
      mbt_ang_bad_count    <= {MBT_VIEW_W{1'b0}};
      mbt_ang_angle_prev   <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_unwrap_prev  <= {MBT_ANG_UNWRAP_W{1'b0}};
      mbt_ang_rev_mark     <= {MBT_ANG_REV_W{1'b0}};
      mbt_ang_measuring    <= 1'b0;
      mbt_ang_spoil        <= 1'b0;
      mbt_ang_unwrap_start <= {MBT_ANG_ADV_W{1'b0}};
      mbt_ang_count        <= {MBT_ANG_CNT_W{1'b0}};
      mbt_ang_incr         <= {MBT_INCR_W{1'b0}};
      mbt_ang_pending      <= 2'd0;
    end else if (mbt_reg_cfg_load) begin
      mbt_ang_first        <= 1'b1;
      mbt_ang_have_good    <= 1'b0;
      mbt_ang_angle_good   <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_view_good    <= {MBT_VIEW_W{1'b0}};
      mbt_ang_bad_count    <= {MBT_VIEW_W{1'b0}};
      mbt_ang_angle_prev   <= {MBT_ANGLE_W{1'b0}};
      mbt_ang_unwrap_prev  <= {MBT_ANG_UNWRAP_W{1'b0}};
      mbt_ang_rev_mark     <= {MBT_ANG_REV_W{1'b0}};
      mbt_ang_measuring    <= 1'b0;
      mbt_ang_spoil        <= 1'b0;
      mbt_ang_unwrap_start <= {MBT_ANG_ADV_W{1'b0}};
      mbt_ang_count        <= {MBT_ANG_CNT_W{1'b0}};
      mbt_ang_incr         <= mbt_reg_drv_nom_incr;
      mbt_ang_pending      <= 2'd0;
    end else begin
      // increment update at record entry
      if (mbt_ing_rec_valid) begin
        if (mbt_ang_pending == PEND_APPLY) begin
          mbt_ang_incr <= mbt_ang_quotient;
        end
        if (mbt_ang_pending != 2'd0) begin
          mbt_ang_pending <= mbt_ang_pending - 1'b1;
        end
      end

      // view state
      if (mbt_ang_state_upd) begin
        mbt_ang_first <= 1'b0;
        mbt_ang_angle_prev <= mbt_ang_rec_angle;
        mbt_ang_unwrap_prev <= mbt_ang_unwrap_s6;
        if (mbt_ang_first || mbt_ang_rot_start) begin
          mbt_ang_rev_mark <= mbt_ang_rev_s6;
        end
        if (mbt_ang_good_s6) begin
          mbt_ang_have_good  <= 1'b1;
          mbt_ang_angle_good <= mbt_ang_rec_angle;
          mbt_ang_view_good  <= mbt_ang_rec_view;
          mbt_ang_bad_count  <= {MBT_VIEW_W{1'b0}};
        end else begin
          mbt_ang_bad_count <= mbt_ang_n_s6;
        end

        // rotation measurement
        if (mbt_ang_rot_start) begin
          mbt_ang_measuring <= 1'b1;
          mbt_ang_spoil <= 1'b0;
          mbt_ang_unwrap_start <= mbt_ang_unwrap_s6[MBT_ANG_ADV_W-1:0];
          mbt_ang_count <= {MBT_ANG_CNT_W{1'b0}};
        end else begin
          mbt_ang_spoil <= mbt_ang_spoil_now;
          if (mbt_ang_count != CNT_MAX) begin
            mbt_ang_count <= mbt_ang_count + 1'b1;
          end
        end
        if (mbt_ang_div_start) begin
          mbt_ang_pending <= PEND_START;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_rot_s7 <= 1'b0;
      mbt_ang_rot_s8 <= 1'b0;
      mbt_ang_rot_s9 <= 1'b0;
    end else begin
      mbt_ang_rot_s7 <= mbt_ang_valid_s6 && mbt_ang_rot_start;
      mbt_ang_rot_s8 <= mbt_ang_rot_s7;
      mbt_ang_rot_s9 <= mbt_ang_rot_s8;
    end
  end

  mbt_ang_div u_div (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mbt_ang_div_abort   (mbt_reg_cfg_load),
      .mbt_ang_div_start   (mbt_ang_div_start),
      .mbt_ang_div_dividend(mbt_ang_dividend),
      .mbt_ang_div_divisor (mbt_ang_divisor),
      .mbt_ang_div_quotient(mbt_ang_quotient)
  );

  // ==========================================================================
  // Stages 7 to 9: sin 2theta and cos 2theta
  // ==========================================================================
  wire                         mbt_ang_valid_s9;
  wire signed [MBT_TRIG_W-1:0] mbt_ang_trig_sin;
  wire signed [MBT_TRIG_W-1:0] mbt_ang_trig_cos;

  mbt_sincos u_sincos (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_ang_sincos_in_valid (mbt_ang_valid_s6),
      .mbt_ang_sincos_in_angle (mbt_ang_pangle_s6),
      .mbt_ang_sincos_out_valid(mbt_ang_valid_s9),
      .mbt_ang_sincos_out_sin2 (mbt_ang_trig_sin),
      .mbt_ang_sincos_out_cos2 (mbt_ang_trig_cos)
  );

  // ==========================================================================
  // Commit attachment
  // ==========================================================================
  // The slot goes out without the armed term, so that the armed input
  // reaches registers only. The register unit forms the same AND for its
  // own state.
  wire mbt_ang_attach;

  assign mbt_ang_commit_slot = mbt_ang_valid_s9 && mbt_ang_rot_s9 && !mbt_ang_attach_block;
  assign mbt_ang_attach = mbt_ang_commit_slot && mbt_reg_commit_armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_attach_block <= 1'b0;
    end else if (!mbt_reg_commit_armed) begin
      mbt_ang_attach_block <= 1'b0;
    end else if (mbt_ang_attach) begin
      mbt_ang_attach_block <= 1'b1;
    end
  end

  // ==========================================================================
  // Record fields and output
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_rec_hold <= {MBT_REC_W{1'b0}};
    end else begin
      if (mbt_ing_rec_valid) begin
        mbt_ang_rec_hold <= mbt_ing_rec;
      end
      if (mbt_ang_valid_s5) begin
        mbt_ang_rec_hold[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W] <= mbt_ang_angle_s5;
        mbt_ang_rec_hold[MBT_REC_VIEW_LSB+:MBT_VIEW_W]   <= mbt_ang_view_s5;
      end
      if (mbt_ang_valid_s6) begin
        mbt_ang_rec_hold[MBT_REC_PANGLE_LSB+:MBT_ANGLE_W] <= mbt_ang_pangle_s6;
        mbt_ang_rec_hold[MBT_REC_TARGET_LSB+:MBT_VIEW_W]  <= mbt_ang_target_s6;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_rec_valid <= 1'b0;
      mbt_ang_rec       <= {MBT_REC_W{1'b0}};
    end else begin
      mbt_ang_rec_valid <= mbt_ang_valid_s9;
      if (mbt_ang_valid_s9) begin
        mbt_ang_rec <= mbt_ang_rec_hold;
        mbt_ang_rec[MBT_REC_PSIN_LSB+:MBT_TRIG_W] <= mbt_ang_trig_sin;
        mbt_ang_rec[MBT_REC_PCOS_LSB+:MBT_TRIG_W] <= mbt_ang_trig_cos;
        mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_ROT_START] <= mbt_ang_rot_s9;
        mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT] <= mbt_ang_attach;
      end
    end
  end

endmodule
