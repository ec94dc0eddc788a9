// ============================================================================
// mbt_fit.v : sliding harmonic fit and opposite-view blend
// ============================================================================

module mbt_fit (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_lookahead,
    mbt_reg_cfg_fit_det_floor,
    mbt_reg_drv_window,
    mbt_reg_shd_p_ref,
    mbt_reg_shd_blend,
    mbt_reg_shd_opp_weight,
    mbt_join_rec_valid,
    mbt_join_rec,
    mbt_fit_rec_valid,
    mbt_fit_rec
);

  parameter OPPOSITE_ON = 1;
  parameter RING_DEPTH = 4096;
  parameter RING_AW = 12;

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [31:0] mbt_reg_cfg_fit_det_floor;
  input wire [MBT_WINDOW_W-1:0] mbt_reg_drv_window;
  input wire [MBT_P_W-1:0] mbt_reg_shd_p_ref;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_blend;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_opp_weight;
  input wire mbt_join_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_join_rec;
  output reg mbt_fit_rec_valid;
  output reg [MBT_REC_W-1:0] mbt_fit_rec;

  localparam QUEUE_W = MBT_REC_W + MBT_P_W + MBT_Q15_W;
  localparam SIDE_W = 2 + MBT_P_W;

  // ==========================================================================
  // Active set
  // ==========================================================================
  reg  [  MBT_P_W-1:0] mbt_fit_p_ref;
  reg  [MBT_Q15_W-1:0] mbt_fit_blend;
  reg  [MBT_Q15_W-1:0] mbt_fit_omega;
  wire                 mbt_fit_commit;
  wire                 mbt_fit_take;
  wire [MBT_Q15_W-1:0] mbt_fit_blend_limit;
  wire [MBT_Q15_W-1:0] mbt_fit_omega_limit;
  wire [  MBT_P_W-1:0] mbt_fit_p_ref_use;
  wire [MBT_Q15_W-1:0] mbt_fit_blend_use;
  wire [MBT_Q15_W-1:0] mbt_fit_omega_use;

  assign mbt_fit_commit = mbt_join_rec_valid && mbt_join_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT];
  assign mbt_fit_take = mbt_reg_cfg_load || mbt_fit_commit;

  // weights above 1.0 act as 1.0
  assign mbt_fit_blend_limit = (mbt_reg_shd_blend > MBT_Q15_ONE) ? MBT_Q15_ONE : mbt_reg_shd_blend;
  assign mbt_fit_omega_limit = (mbt_reg_shd_opp_weight > MBT_Q15_ONE) ? MBT_Q15_ONE :
      mbt_reg_shd_opp_weight;

  assign mbt_fit_p_ref_use = mbt_fit_take ? mbt_reg_shd_p_ref : mbt_fit_p_ref;
  assign mbt_fit_blend_use = (OPPOSITE_ON == 0) ? {MBT_Q15_W{1'b0}} :
      mbt_fit_take ? mbt_fit_blend_limit : mbt_fit_blend;
  assign mbt_fit_omega_use = (OPPOSITE_ON == 0) ? {MBT_Q15_W{1'b0}} :
      mbt_fit_take ? mbt_fit_omega_limit : mbt_fit_omega;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_p_ref <= {MBT_P_W{1'b0}};
      mbt_fit_blend <= {MBT_Q15_W{1'b0}};
      mbt_fit_omega <= {MBT_Q15_W{1'b0}};
    end else begin
      mbt_fit_p_ref <= mbt_fit_p_ref_use;
      mbt_fit_blend <= mbt_fit_blend_use;
      mbt_fit_omega <= mbt_fit_omega_use;
    end
  end

  // ==========================================================================
  // Records in flight
  // ==========================================================================
  wire                       mbt_fit_queue_pop;
  wire [        QUEUE_W-1:0] mbt_fit_queue_head;

  // Queue levels are watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       mbt_fit_queue_empty;
  wire                       mbt_fit_queue_full;
  wire [MBT_FIT_QUEUE_W-1:0] mbt_fit_queue_count;
  wire                       mbt_fit_side_empty;
  wire                       mbt_fit_side_full;
  wire [MBT_FIT_QUEUE_W-1:0] mbt_fit_side_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mbt_fifo #(
      .WIDTH  (QUEUE_W),
      .DEPTH  (MBT_FIT_QUEUE),
      .COUNT_W(MBT_FIT_QUEUE_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_join_rec_valid),
      .push_data({mbt_fit_blend_use, mbt_fit_p_ref_use, mbt_join_rec}),
      .pop      (mbt_fit_queue_pop),
      .pop_data (mbt_fit_queue_head),
      .empty    (mbt_fit_queue_empty),
      .full     (mbt_fit_queue_full),
      .count    (mbt_fit_queue_count)
  );

  // ==========================================================================
  // Ring and window sums
  // ==========================================================================
  wire                              mbt_fit_sum_valid;
  wire        [    MBT_FIT_N_W-1:0] mbt_fit_sum_n;
  wire signed [   MBT_FIT_S1_W-1:0] mbt_fit_sum_c;
  wire signed [   MBT_FIT_S1_W-1:0] mbt_fit_sum_s;
  wire signed [   MBT_FIT_S2_W-1:0] mbt_fit_sum_cc;
  wire signed [   MBT_FIT_S2_W-1:0] mbt_fit_sum_ss;
  wire signed [   MBT_FIT_S2_W-1:0] mbt_fit_sum_cs;
  wire signed [   MBT_FIT_SP_W-1:0] mbt_fit_sum_p;
  wire signed [  MBT_FIT_SPT_W-1:0] mbt_fit_sum_pc;
  wire signed [  MBT_FIT_SPT_W-1:0] mbt_fit_sum_ps;
  wire        [   MBT_WINDOW_W-1:0] mbt_fit_sum_window;
  wire                              mbt_fit_sum_full;
  wire        [MBT_FIT_ENTRY_W-1:0] mbt_fit_ring_rdata;
  wire                              mbt_fit_rd_leave;
  wire                              mbt_fit_rd_opp;
  wire                              mbt_fit_rd_recent;
  wire                              mbt_fit_rd_older;
  wire                              mbt_fit_opp_allowed;
  wire                              mbt_fit_corr_allowed;

  mbt_fit_sums #(
      .OPPOSITE_ON(OPPOSITE_ON),
      .RING_DEPTH (RING_DEPTH),
      .RING_AW    (RING_AW)
  ) u_sums (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_load     (mbt_reg_cfg_load),
      .mbt_reg_cfg_lookahead(mbt_reg_cfg_lookahead),
      .mbt_reg_drv_window   (mbt_reg_drv_window),
      .mbt_fit_in_valid     (mbt_join_rec_valid),
      .mbt_fit_in_seq       (mbt_join_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
      .mbt_fit_in_angle     (mbt_join_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W]),
      .mbt_fit_in_metric    (mbt_join_rec[MBT_REC_METRIC_LSB+:MBT_P_W]),
      .mbt_fit_in_pred_only (mbt_join_rec[MBT_REC_FLAGS_LSB+MBT_FLG_PRED_ONLY]),
      .mbt_fit_sum_valid    (mbt_fit_sum_valid),
      .mbt_fit_sum_n        (mbt_fit_sum_n),
      .mbt_fit_sum_c        (mbt_fit_sum_c),
      .mbt_fit_sum_s        (mbt_fit_sum_s),
      .mbt_fit_sum_cc       (mbt_fit_sum_cc),
      .mbt_fit_sum_ss       (mbt_fit_sum_ss),
      .mbt_fit_sum_cs       (mbt_fit_sum_cs),
      .mbt_fit_sum_p        (mbt_fit_sum_p),
      .mbt_fit_sum_pc       (mbt_fit_sum_pc),
      .mbt_fit_sum_ps       (mbt_fit_sum_ps),
      .mbt_fit_sum_window   (mbt_fit_sum_window),
      .mbt_fit_sum_full     (mbt_fit_sum_full),
      .mbt_fit_ring_rdata   (mbt_fit_ring_rdata),
      .mbt_fit_rd_leave     (mbt_fit_rd_leave),
      .mbt_fit_rd_opp       (mbt_fit_rd_opp),
      .mbt_fit_rd_recent    (mbt_fit_rd_recent),
      .mbt_fit_rd_older     (mbt_fit_rd_older),
      .mbt_fit_opp_allowed  (mbt_fit_opp_allowed),
      .mbt_fit_corr_allowed (mbt_fit_corr_allowed)
  );

  // ==========================================================================
  // Opposite view
  // ==========================================================================
  // The ready strobe is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               mbt_fit_opp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               mbt_fit_opp_ok;
  wire [MBT_P_W-1:0] mbt_fit_opp_metric;

  generate
    if (OPPOSITE_ON != 0) begin : g_opposite
      mbt_fit_opp u_opp (
          .clk                 (clk),
          .rst_n               (rst_n),
          .mbt_fit_in_valid    (mbt_join_rec_valid),
          .mbt_fit_in_metric   (mbt_join_rec[MBT_REC_METRIC_LSB+:MBT_P_W]),
          .mbt_fit_in_pred_only(mbt_join_rec[MBT_REC_FLAGS_LSB+MBT_FLG_PRED_ONLY]),
          .mbt_fit_in_weight   (mbt_fit_omega_use),
          .mbt_fit_ring_rdata  (mbt_fit_ring_rdata),
          .mbt_fit_rd_leave    (mbt_fit_rd_leave),
          .mbt_fit_rd_opp      (mbt_fit_rd_opp),
          .mbt_fit_rd_recent   (mbt_fit_rd_recent),
          .mbt_fit_rd_older    (mbt_fit_rd_older),
          .mbt_fit_opp_allowed (mbt_fit_opp_allowed),
          .mbt_fit_corr_allowed(mbt_fit_corr_allowed),
          .mbt_fit_opp_valid   (mbt_fit_opp_valid),
          .mbt_fit_opp_ok      (mbt_fit_opp_ok),
          .mbt_fit_opp_metric  (mbt_fit_opp_metric)
      );
    end else begin : g_no_opposite
      // The ring read data and strobes serve the opposite view only.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MBT_FIT_ENTRY_W+5:0] mbt_fit_opp_unused = {
        mbt_fit_ring_rdata,
        mbt_fit_rd_leave,
        mbt_fit_rd_opp,
        mbt_fit_rd_recent,
        mbt_fit_rd_older,
        mbt_fit_opp_allowed,
        mbt_fit_corr_allowed
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign mbt_fit_opp_valid  = 1'b0;
      assign mbt_fit_opp_ok     = 1'b0;
      assign mbt_fit_opp_metric = {MBT_P_W{1'b0}};
    end
  endgenerate

  // solve results
  wire               mbt_fit_solve_valid;
  wire [MBT_P_W-1:0] mbt_fit_solve_p;
  wire               mbt_fit_solve_det_ok;

  // ==========================================================================
  // Window and opposite verdicts
  // ==========================================================================
  wire               mbt_fit_half_valid;
  wire [ SIDE_W-1:0] mbt_fit_side_head;
  reg                mbt_fit_side_push;
  reg                mbt_fit_window_ok;

  assign mbt_fit_half_valid = ({mbt_fit_sum_n, 1'b0} >= {2'b00, mbt_fit_sum_window});

  // The corrected opposite value is ready one cycle after the sums, so the
  // window verdict waits for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_side_push <= 1'b0;
    end else begin
      mbt_fit_side_push <= mbt_fit_sum_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_window_ok <= 1'b0;
    end else if (mbt_fit_sum_valid) begin
      mbt_fit_window_ok <= mbt_fit_sum_full && mbt_fit_half_valid;
    end
  end

  mbt_fifo #(
      .WIDTH  (SIDE_W),
      .DEPTH  (MBT_FIT_QUEUE),
      .COUNT_W(MBT_FIT_QUEUE_W)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_fit_side_push),
      .push_data({mbt_fit_window_ok, mbt_fit_opp_ok, mbt_fit_opp_metric}),
      .pop      (mbt_fit_solve_valid),
      .pop_data (mbt_fit_side_head),
      .empty    (mbt_fit_side_empty),
      .full     (mbt_fit_side_full),
      .count    (mbt_fit_side_count)
  );

  // ==========================================================================
  // Solve
  // ==========================================================================

  // target angle, delayed to meet the sums of its record
  reg signed [MBT_TRIG_W-1:0] mbt_fit_pcos_pipe[1:MBT_FIT_SUM_LAT];
  reg signed [MBT_TRIG_W-1:0] mbt_fit_psin_pipe[1:MBT_FIT_SUM_LAT];
  integer                     tap;

  always @(posedge clk) begin
    mbt_fit_pcos_pipe[1] <= mbt_join_rec[MBT_REC_PCOS_LSB+:MBT_TRIG_W];
    mbt_fit_psin_pipe[1] <= mbt_join_rec[MBT_REC_PSIN_LSB+:MBT_TRIG_W];
    for (tap = 2; tap <= MBT_FIT_SUM_LAT; tap = tap + 1) begin
      mbt_fit_pcos_pipe[tap] <= mbt_fit_pcos_pipe[tap-1];
      mbt_fit_psin_pipe[tap] <= mbt_fit_psin_pipe[tap-1];
    end
  end

  mbt_fit_solve u_solve (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mbt_reg_cfg_fit_det_floor(mbt_reg_cfg_fit_det_floor),
      .mbt_fit_sum_valid        (mbt_fit_sum_valid),
      .mbt_fit_sum_n            (mbt_fit_sum_n),
      .mbt_fit_sum_c            (mbt_fit_sum_c),
      .mbt_fit_sum_s            (mbt_fit_sum_s),
      .mbt_fit_sum_cc           (mbt_fit_sum_cc),
      .mbt_fit_sum_ss           (mbt_fit_sum_ss),
      .mbt_fit_sum_cs           (mbt_fit_sum_cs),
      .mbt_fit_sum_p            (mbt_fit_sum_p),
      .mbt_fit_sum_pc           (mbt_fit_sum_pc),
      .mbt_fit_sum_ps           (mbt_fit_sum_ps),
      .mbt_fit_pcos             (mbt_fit_pcos_pipe[MBT_FIT_SUM_LAT]),
      .mbt_fit_psin             (mbt_fit_psin_pipe[MBT_FIT_SUM_LAT]),
      .mbt_fit_solve_valid      (mbt_fit_solve_valid),
      .mbt_fit_solve_p          (mbt_fit_solve_p),
      .mbt_fit_solve_det_ok     (mbt_fit_solve_det_ok)
  );

  // ==========================================================================
  // Blend, stage 1
  // ==========================================================================
  wire        [MBT_REC_W-1:0] mbt_fit_head_rec;
  wire        [  MBT_P_W-1:0] mbt_fit_head_p_ref;
  wire        [MBT_Q15_W-1:0] mbt_fit_head_blend;
  wire                        mbt_fit_head_window_ok;
  wire                        mbt_fit_head_opp_ok;
  wire        [  MBT_P_W-1:0] mbt_fit_head_opp;
  wire signed [    MBT_P_W:0] mbt_fit_diff;

  assign {mbt_fit_head_blend, mbt_fit_head_p_ref, mbt_fit_head_rec} = mbt_fit_queue_head;
  assign {mbt_fit_head_window_ok, mbt_fit_head_opp_ok, mbt_fit_head_opp} = mbt_fit_side_head;
  assign mbt_fit_diff = $signed({1'b0, mbt_fit_head_opp}) - $signed({1'b0, mbt_fit_solve_p});

  reg                        mbt_fit_valid_b1;
  reg                        mbt_fit_fit_ok_b1;
  reg                        mbt_fit_opp_ok_b1;
  reg        [  MBT_P_W-1:0] mbt_fit_p_fit_b1;
  reg        [  MBT_P_W-1:0] mbt_fit_p_opp_b1;
  reg signed [2*MBT_P_W+1:0] mbt_fit_weighted_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_valid_b1 <= 1'b0;
    end else begin
      mbt_fit_valid_b1 <= mbt_fit_solve_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_fit_ok_b1   <= 1'b0;
      mbt_fit_opp_ok_b1   <= 1'b0;
      mbt_fit_p_fit_b1    <= {MBT_P_W{1'b0}};
      mbt_fit_p_opp_b1    <= {MBT_P_W{1'b0}};
      mbt_fit_weighted_b1 <= {(2 * MBT_P_W + 2) {1'b0}};
    end else if (mbt_fit_solve_valid) begin
      mbt_fit_fit_ok_b1   <= mbt_fit_head_window_ok && mbt_fit_solve_det_ok;
      mbt_fit_opp_ok_b1   <= mbt_fit_head_opp_ok;
      mbt_fit_p_fit_b1    <= mbt_fit_solve_p;
      mbt_fit_p_opp_b1    <= mbt_fit_head_opp;
      mbt_fit_weighted_b1 <= $signed({1'b0, mbt_fit_head_blend}) * mbt_fit_diff;
    end
  end

  // ==========================================================================
  // Blend, stage 2
  // ==========================================================================
  // The rounded product is within 2^16, so its top bits repeat the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*MBT_P_W+1:0] mbt_fit_weighted_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  MBT_P_W+1:0] mbt_fit_mix;
  reg         [  MBT_P_W-1:0] mbt_fit_ppred;
  reg                         mbt_fit_flag_ref;
  reg                         mbt_fit_flag_opp;
  reg                         mbt_fit_flag_fit;

  assign mbt_fit_weighted_round = (mbt_fit_weighted_b1 + 34'sd16384) >>> 15;
  assign mbt_fit_mix = $signed({2'b00, mbt_fit_p_fit_b1}) + mbt_fit_weighted_round[MBT_P_W+1:0];

  always @(*) begin
    mbt_fit_flag_ref = 1'b0;
    mbt_fit_flag_opp = 1'b0;
    mbt_fit_flag_fit = 1'b0;
    if (mbt_fit_fit_ok_b1 && mbt_fit_opp_ok_b1) begin
      mbt_fit_flag_opp = 1'b1;
      mbt_fit_flag_fit = 1'b1;
      if (mbt_fit_mix < 0) begin
        mbt_fit_ppred = {MBT_P_W{1'b0}};
      end else if (mbt_fit_mix > 18'sh0FFFF) begin
        mbt_fit_ppred = {MBT_P_W{1'b1}};
      end else begin
        mbt_fit_ppred = mbt_fit_mix[MBT_P_W-1:0];
      end
    end else if (mbt_fit_fit_ok_b1) begin
      mbt_fit_flag_fit = 1'b1;
      mbt_fit_ppred    = mbt_fit_p_fit_b1;
    end else if (mbt_fit_opp_ok_b1) begin
      mbt_fit_flag_opp = 1'b1;
      mbt_fit_ppred    = mbt_fit_p_opp_b1;
    end else begin
      mbt_fit_flag_ref = 1'b1;
      mbt_fit_ppred    = mbt_fit_head_p_ref;
    end
  end

  assign mbt_fit_queue_pop = mbt_fit_valid_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_rec_valid <= 1'b0;
      mbt_fit_rec       <= {MBT_REC_W{1'b0}};
    end else begin
      mbt_fit_rec_valid <= mbt_fit_valid_b1;
      if (mbt_fit_valid_b1) begin
        mbt_fit_rec <= mbt_fit_head_rec;
        mbt_fit_rec[MBT_REC_PPRED_LSB+:MBT_P_W] <= mbt_fit_ppred;
        mbt_fit_rec[MBT_REC_FLAGS_LSB+MBT_FLG_REF_ONLY] <= mbt_fit_flag_ref;
        mbt_fit_rec[MBT_REC_FLAGS_LSB+MBT_FLG_OPP_USED] <= mbt_fit_flag_opp;
        mbt_fit_rec[MBT_REC_FLAGS_LSB+MBT_FLG_FIT_USED] <= mbt_fit_flag_fit;
      end
    end
  end

endmodule
