// ============================================================================
// mbt_reg_stats.v : per-rotation statistics, live set and snapshot
// ============================================================================

module mbt_reg_stats (
    clk,
    rst_n,
    mbt_reg_enable,
    mbt_reg_enable_pass,
    mbt_reg_drained,
    mbt_reg_safe_rise,
    mbt_chk_rec_valid,
    mbt_chk_rec,
    mbt_lim_heat,
    mbt_chk_heat,
    mbt_ing_evt_valid,
    mbt_ing_evt_code,
    mbt_reg_frame_new,
    mbt_reg_frame_resend,
    mbt_glk_ack_late,
    mbt_glk_ack_unknown,
    mbt_glk_rb_mismatch,
    mbt_ecg_r_accepted,
    mbt_ecg_edge_ignored,
    mbt_ecg_suspend,
    mbt_reg_stat_word,
    mbt_reg_stat_rdata,
    mbt_reg_stat_close,
    mbt_reg_stat_evt_data
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter ECG_ON = 1;

  input wire clk;
  input wire rst_n;

  // block state
  input wire mbt_reg_enable;
  input wire mbt_reg_enable_pass;
  input wire mbt_reg_drained;
  input wire mbt_reg_safe_rise;

  // records at the link
  input wire mbt_chk_rec_valid;
  // Only FLAGS, MAFIN and METRIC are counted
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MBT_REC_W-1:0] mbt_chk_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MBT_HEAT_W-1:0] mbt_lim_heat;
  input wire [MBT_HEAT_W-1:0] mbt_chk_heat;

  // per-cycle facts
  input wire mbt_ing_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_ing_evt_code;
  input wire mbt_reg_frame_new;
  input wire mbt_reg_frame_resend;
  input wire mbt_glk_ack_late;
  input wire mbt_glk_ack_unknown;
  input wire mbt_glk_rb_mismatch;
  input wire mbt_ecg_r_accepted;
  input wire mbt_ecg_edge_ignored;
  input wire mbt_ecg_suspend;

  // software side
  input wire [MBT_REG_WA_W-1:0] mbt_reg_stat_word;
  output reg [MBT_WORD_W-1:0] mbt_reg_stat_rdata;
  output wire mbt_reg_stat_close;
  output wire [MBT_EVT_DATA_W-1:0] mbt_reg_stat_evt_data;

  localparam CNT_N = MBT_STAT_CNT_N;
  localparam CNT_W = MBT_STAT_CNT_W;
  localparam SUM_W = MBT_STAT_SUM_W;
  localparam [CNT_W-1:0] CNT_FULL = {CNT_W{1'b1}};
  localparam [SUM_W-1:0] SUM_FULL = {SUM_W{1'b1}};
  localparam [MBT_STAT_QUIET_W-1:0] QUIET = MBT_STAT_QUIET;
  localparam [0:0] ECG_EN = (ECG_ON != 0);

  // ==========================================================================
  // Record stage
  // ==========================================================================
  reg                   mbt_reg_rec_valid_s1;
  reg [MBT_FLAGS_W-1:0] mbt_reg_flags_s1;
  reg [   MBT_MA_W-1:0] mbt_reg_mafin_s1;
  reg [    MBT_P_W-1:0] mbt_reg_metric_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_rec_valid_s1 <= 1'b0;
      mbt_reg_flags_s1     <= {MBT_FLAGS_W{1'b0}};
      mbt_reg_mafin_s1     <= {MBT_MA_W{1'b0}};
      mbt_reg_metric_s1    <= {MBT_P_W{1'b0}};
    end else begin
      mbt_reg_rec_valid_s1 <= mbt_chk_rec_valid;
      if (mbt_chk_rec_valid) begin
        mbt_reg_flags_s1  <= mbt_chk_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W];
        mbt_reg_mafin_s1  <= mbt_chk_rec[MBT_REC_MAFIN_LSB+:MBT_MA_W];
        mbt_reg_metric_s1 <= mbt_chk_rec[MBT_REC_METRIC_LSB+:MBT_P_W];
      end
    end
  end

  wire [MBT_FLG_BOUND_W-1:0] mbt_reg_bound_s1 = mbt_reg_flags_s1[MBT_FLG_BOUND_LSB+:MBT_FLG_BOUND_W];
  wire mbt_reg_good_s1 = mbt_reg_rec_valid_s1 && !mbt_reg_flags_s1[MBT_FLG_CRC_BAD] && !mbt_reg_flags_s1[MBT_FLG_FRAME_ERR];

  // The heat of a record settles three cycles after its final setpoint
  // returns, which is the cycle it reaches the link.
  reg [MBT_STAT_HEAT_TAP-1:0] mbt_reg_heat_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_heat_pipe <= {MBT_STAT_HEAT_TAP{1'b0}};
    end else begin
      mbt_reg_heat_pipe <= {mbt_reg_heat_pipe[MBT_STAT_HEAT_TAP-2:0], mbt_chk_rec_valid};
    end
  end

  wire                        mbt_reg_heat_tap = mbt_reg_heat_pipe[MBT_STAT_HEAT_TAP-1];

  // ==========================================================================
  // Close decision
  // ==========================================================================
  reg                         mbt_reg_live_has_rec;
  reg                         mbt_reg_live_head;
  reg  [MBT_STAT_QUIET_W-1:0] mbt_reg_since_rec;
  wire                        mbt_reg_quiet;
  wire                        mbt_reg_close_full;
  wire                        mbt_reg_close_partial;
  wire                        mbt_reg_close;

  assign mbt_reg_quiet = !mbt_chk_rec_valid && (mbt_reg_since_rec == QUIET);
  assign mbt_reg_close_full = mbt_reg_rec_valid_s1 && mbt_reg_flags_s1[MBT_FLG_ROT_START] && mbt_reg_live_has_rec;
  assign mbt_reg_close_partial = !mbt_reg_enable && mbt_reg_drained && mbt_reg_quiet && mbt_reg_live_has_rec;
  assign mbt_reg_close = mbt_reg_close_full || mbt_reg_close_partial;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_since_rec <= QUIET;
    end else if (mbt_chk_rec_valid) begin
      mbt_reg_since_rec <= {{(MBT_STAT_QUIET_W - 1) {1'b0}}, 1'b1};
    end else if (mbt_reg_since_rec != QUIET) begin
      mbt_reg_since_rec <= mbt_reg_since_rec + 1'b1;
    end
  end

  // A record entering an empty live set starts it, and marks it as a head
  // when it does not carry ROT_START.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_live_has_rec <= 1'b0;
      mbt_reg_live_head    <= 1'b0;
    end else if (mbt_reg_enable_pass) begin
      mbt_reg_live_has_rec <= 1'b0;
      mbt_reg_live_head    <= 1'b0;
    end else if (mbt_reg_close) begin
      mbt_reg_live_has_rec <= mbt_reg_rec_valid_s1;
      mbt_reg_live_head    <= 1'b0;
    end else if (mbt_reg_rec_valid_s1 && !mbt_reg_live_has_rec) begin
      mbt_reg_live_has_rec <= 1'b1;
      mbt_reg_live_head    <= !mbt_reg_flags_s1[MBT_FLG_ROT_START];
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  wire [CNT_N-1:0] mbt_reg_count_inc;

  assign mbt_reg_count_inc[MBT_STAT_VIEWS] = mbt_reg_rec_valid_s1;
  assign mbt_reg_count_inc[MBT_STAT_CRC_BAD] = mbt_reg_rec_valid_s1 && mbt_reg_flags_s1[MBT_FLG_CRC_BAD];
  assign mbt_reg_count_inc[MBT_STAT_FRAME_ERR]    = mbt_reg_rec_valid_s1 && mbt_reg_flags_s1[MBT_FLG_FRAME_ERR];
  assign mbt_reg_count_inc[MBT_STAT_RUNTS]        = mbt_ing_evt_valid && (mbt_ing_evt_code == MBT_EVT_RUNT);
  assign mbt_reg_count_inc[MBT_STAT_FRAMES_NEW] = mbt_reg_frame_new;
  assign mbt_reg_count_inc[MBT_STAT_RESENDS] = mbt_reg_frame_resend;
  assign mbt_reg_count_inc[MBT_STAT_ACKS_LATE] = mbt_glk_ack_late;
  assign mbt_reg_count_inc[MBT_STAT_ACKS_UNKNOWN] = mbt_glk_ack_unknown;
  assign mbt_reg_count_inc[MBT_STAT_RB_MISMATCH] = mbt_glk_rb_mismatch;
  assign mbt_reg_count_inc[MBT_STAT_SAFE_ENTRIES] = mbt_reg_safe_rise;
  assign mbt_reg_count_inc[MBT_STAT_PRED_ONLY]    = mbt_reg_rec_valid_s1 && mbt_reg_flags_s1[MBT_FLG_PRED_ONLY];
  assign mbt_reg_count_inc[MBT_STAT_REF_ONLY] = mbt_reg_rec_valid_s1 && mbt_reg_flags_s1[MBT_FLG_REF_ONLY];
  assign mbt_reg_count_inc[MBT_STAT_OPP_USED] = mbt_reg_rec_valid_s1 && mbt_reg_flags_s1[MBT_FLG_OPP_USED];
  assign mbt_reg_count_inc[MBT_STAT_FIT_USED] = mbt_reg_rec_valid_s1 && mbt_reg_flags_s1[MBT_FLG_FIT_USED];
  assign mbt_reg_count_inc[MBT_STAT_CAP_CUTS] = mbt_reg_rec_valid_s1 && mbt_reg_flags_s1[MBT_FLG_CAP_CUT];
  assign mbt_reg_count_inc[MBT_STAT_BOUND_MAX]    = mbt_reg_rec_valid_s1 && (mbt_reg_bound_s1 == MBT_BOUND_MAX);
  assign mbt_reg_count_inc[MBT_STAT_BOUND_POWER]  = mbt_reg_rec_valid_s1 && (mbt_reg_bound_s1 == MBT_BOUND_POWER);
  assign mbt_reg_count_inc[MBT_STAT_BOUND_HEAT]   = mbt_reg_rec_valid_s1 && (mbt_reg_bound_s1 == MBT_BOUND_HEAT);
  assign mbt_reg_count_inc[MBT_STAT_BOUND_BUDGET] = mbt_reg_rec_valid_s1 && (mbt_reg_bound_s1 == MBT_BOUND_BUDGET);
  assign mbt_reg_count_inc[MBT_STAT_BOUND_FLOOR]  = mbt_reg_rec_valid_s1 && (mbt_reg_bound_s1 == MBT_BOUND_FLOOR);
  assign mbt_reg_count_inc[MBT_STAT_ECG_R_WAVES] = ECG_EN && mbt_ecg_r_accepted;
  assign mbt_reg_count_inc[MBT_STAT_ECG_IGNORED] = ECG_EN && mbt_ecg_edge_ignored;
  assign mbt_reg_count_inc[MBT_STAT_ECG_SUSPENDS] = ECG_EN && mbt_ecg_suspend;
  assign mbt_reg_count_inc[MBT_STAT_ECG_REDUCED] = ECG_EN && mbt_reg_rec_valid_s1 &&
      mbt_reg_flags_s1[MBT_FLG_ECG_REDUCED];

  reg [CNT_N*CNT_W-1:0] mbt_reg_live_count;
  reg [CNT_N*CNT_W-1:0] mbt_reg_snap_count;

  genvar k;
  generate
    for (k = 0; k < CNT_N; k = k + 1) begin : g_count
      wire [CNT_W-1:0] mbt_reg_live = mbt_reg_live_count[k*CNT_W+:CNT_W];
      wire [CNT_W-1:0] mbt_reg_step = {{(CNT_W - 1) {1'b0}}, mbt_reg_count_inc[k]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mbt_reg_live_count[k*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          mbt_reg_snap_count[k*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else begin
          if (mbt_reg_enable_pass) begin
            mbt_reg_live_count[k*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end else if (mbt_reg_close) begin
            mbt_reg_live_count[k*CNT_W+:CNT_W] <= mbt_reg_step;
          end else if (mbt_reg_count_inc[k] && (mbt_reg_live != CNT_FULL)) begin
            mbt_reg_live_count[k*CNT_W+:CNT_W] <= mbt_reg_live + 1'b1;
          end
          if (mbt_reg_close) begin
            mbt_reg_snap_count[k*CNT_W+:CNT_W] <= mbt_reg_live;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Setpoint, metric and heat
  // ==========================================================================
  reg [MBT_MA_W-1:0] mbt_reg_live_ma_min;
  reg [MBT_MA_W-1:0] mbt_reg_live_ma_max;
  reg [SUM_W-1:0] mbt_reg_live_ma_sum;
  reg [MBT_P_W-1:0] mbt_reg_live_metric_max;
  reg [SUM_W-1:0] mbt_reg_live_metric_sum;
  reg [MBT_HEAT_W-1:0] mbt_reg_live_heat_lim;
  reg [MBT_HEAT_W-1:0] mbt_reg_live_heat_chk;

  wire [MBT_MA_W-1:0] mbt_reg_ma_in = mbt_reg_rec_valid_s1 ? mbt_reg_mafin_s1 : {MBT_MA_W{1'b0}};
  wire [MBT_P_W-1:0] mbt_reg_metric_in = mbt_reg_good_s1 ? mbt_reg_metric_s1 : {MBT_P_W{1'b0}};
  wire [MBT_HEAT_W-1:0] mbt_reg_heat_lim_in = mbt_reg_heat_tap ? mbt_lim_heat : {MBT_HEAT_W{1'b0}};
  wire [MBT_HEAT_W-1:0] mbt_reg_heat_chk_in = mbt_reg_heat_tap ? mbt_chk_heat : {MBT_HEAT_W{1'b0}};
  wire [MBT_MA_W-1:0] mbt_reg_ma_min_in = mbt_reg_rec_valid_s1 ? mbt_reg_mafin_s1 : {MBT_MA_W{1'b1}};

  wire [SUM_W:0] mbt_reg_ma_sum_next = {1'b0, mbt_reg_live_ma_sum} + {{(SUM_W + 1 - MBT_MA_W) {1'b0}}, mbt_reg_ma_in};
  wire [          SUM_W:0] mbt_reg_metric_sum_next = {1'b0, mbt_reg_live_metric_sum} +
      {{(SUM_W + 1 - MBT_P_W) {1'b0}}, mbt_reg_metric_in};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_live_ma_min     <= {MBT_MA_W{1'b1}};
      mbt_reg_live_ma_max     <= {MBT_MA_W{1'b0}};
      mbt_reg_live_ma_sum     <= {SUM_W{1'b0}};
      mbt_reg_live_metric_max <= {MBT_P_W{1'b0}};
      mbt_reg_live_metric_sum <= {SUM_W{1'b0}};
      mbt_reg_live_heat_lim   <= {MBT_HEAT_W{1'b0}};
      mbt_reg_live_heat_chk   <= {MBT_HEAT_W{1'b0}};
    end else if (mbt_reg_enable_pass) begin
      mbt_reg_live_ma_min     <= {MBT_MA_W{1'b1}};
      mbt_reg_live_ma_max     <= {MBT_MA_W{1'b0}};
      mbt_reg_live_ma_sum     <= {SUM_W{1'b0}};
      mbt_reg_live_metric_max <= {MBT_P_W{1'b0}};
      mbt_reg_live_metric_sum <= {SUM_W{1'b0}};
      mbt_reg_live_heat_lim   <= {MBT_HEAT_W{1'b0}};
      mbt_reg_live_heat_chk   <= {MBT_HEAT_W{1'b0}};
    end else if (mbt_reg_close) begin
      mbt_reg_live_ma_min     <= mbt_reg_ma_min_in;
      mbt_reg_live_ma_max     <= mbt_reg_ma_in;
      mbt_reg_live_ma_sum     <= {{(SUM_W - MBT_MA_W) {1'b0}}, mbt_reg_ma_in};
      mbt_reg_live_metric_max <= mbt_reg_metric_in;
      mbt_reg_live_metric_sum <= {{(SUM_W - MBT_P_W) {1'b0}}, mbt_reg_metric_in};
      mbt_reg_live_heat_lim   <= mbt_reg_heat_lim_in;
      mbt_reg_live_heat_chk   <= mbt_reg_heat_chk_in;
    end else begin
      if (mbt_reg_ma_min_in < mbt_reg_live_ma_min) begin
        mbt_reg_live_ma_min <= mbt_reg_ma_min_in;
      end
      if (mbt_reg_ma_in > mbt_reg_live_ma_max) begin
        mbt_reg_live_ma_max <= mbt_reg_ma_in;
      end
      mbt_reg_live_ma_sum <= mbt_reg_ma_sum_next[SUM_W] ? SUM_FULL : mbt_reg_ma_sum_next[SUM_W-1:0];
      if (mbt_reg_metric_in > mbt_reg_live_metric_max) begin
        mbt_reg_live_metric_max <= mbt_reg_metric_in;
      end
      mbt_reg_live_metric_sum <= mbt_reg_metric_sum_next[SUM_W] ? SUM_FULL : mbt_reg_metric_sum_next[SUM_W-1:0];
      if (mbt_reg_heat_lim_in > mbt_reg_live_heat_lim) begin
        mbt_reg_live_heat_lim <= mbt_reg_heat_lim_in;
      end
      if (mbt_reg_heat_chk_in > mbt_reg_live_heat_chk) begin
        mbt_reg_live_heat_chk <= mbt_reg_heat_chk_in;
      end
    end
  end

  // ==========================================================================
  // Snapshot
  // ==========================================================================
  reg  [          31:0] mbt_reg_rotations;
  reg                   mbt_reg_snap_head;
  reg                   mbt_reg_snap_tail;
  reg  [  MBT_MA_W-1:0] mbt_reg_snap_ma_min;
  reg  [  MBT_MA_W-1:0] mbt_reg_snap_ma_max;
  reg  [     SUM_W-1:0] mbt_reg_snap_ma_sum;
  reg  [   MBT_P_W-1:0] mbt_reg_snap_metric_max;
  reg  [     SUM_W-1:0] mbt_reg_snap_metric_sum;
  reg  [MBT_HEAT_W-1:0] mbt_reg_snap_heat_lim;
  reg  [MBT_HEAT_W-1:0] mbt_reg_snap_heat_chk;

  wire [          31:0] mbt_reg_rotations_next = mbt_reg_rotations + 32'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_rotations       <= 32'd0;
      mbt_reg_snap_head       <= 1'b0;
      mbt_reg_snap_tail       <= 1'b0;
      mbt_reg_snap_ma_min     <= {MBT_MA_W{1'b0}};
      mbt_reg_snap_ma_max     <= {MBT_MA_W{1'b0}};
      mbt_reg_snap_ma_sum     <= {SUM_W{1'b0}};
      mbt_reg_snap_metric_max <= {MBT_P_W{1'b0}};
      mbt_reg_snap_metric_sum <= {SUM_W{1'b0}};
      mbt_reg_snap_heat_lim   <= {MBT_HEAT_W{1'b0}};
      mbt_reg_snap_heat_chk   <= {MBT_HEAT_W{1'b0}};
    end else if (mbt_reg_close) begin
      mbt_reg_rotations       <= mbt_reg_rotations_next;
      mbt_reg_snap_head       <= mbt_reg_live_head;
      mbt_reg_snap_tail       <= !mbt_reg_close_full;
      mbt_reg_snap_ma_min     <= mbt_reg_live_ma_min;
      mbt_reg_snap_ma_max     <= mbt_reg_live_ma_max;
      mbt_reg_snap_ma_sum     <= mbt_reg_live_ma_sum;
      mbt_reg_snap_metric_max <= mbt_reg_live_metric_max;
      mbt_reg_snap_metric_sum <= mbt_reg_live_metric_sum;
      mbt_reg_snap_heat_lim   <= mbt_reg_live_heat_lim;
      mbt_reg_snap_heat_chk   <= mbt_reg_live_heat_chk;
    end
  end

  assign mbt_reg_stat_close = mbt_reg_close;
  assign mbt_reg_stat_evt_data = {
    !mbt_reg_close_full, mbt_reg_live_head, mbt_reg_rotations_next[MBT_STAT_EVT_COUNT_W-1:0]
  };

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================
  wire [2*CNT_W-1:0] mbt_reg_snap_pair[0:CNT_N/2-1];

  generate
    for (k = 0; k < CNT_N / 2; k = k + 1) begin : g_pair
      assign mbt_reg_snap_pair[k] = mbt_reg_snap_count[k*2*CNT_W+:2*CNT_W];
    end
  endgenerate

  always @(*) begin
    case (mbt_reg_stat_word)
      MBT_RA_STAT_ROTATIONS:  mbt_reg_stat_rdata = mbt_reg_rotations;
      MBT_RA_STAT_INFO:       mbt_reg_stat_rdata = {30'd0, mbt_reg_snap_tail, mbt_reg_snap_head};
      MBT_RA_STAT_VIEWS:      mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_VIEWS/2];
      MBT_RA_STAT_ERRORS:     mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_FRAME_ERR/2];
      MBT_RA_STAT_FRAMES:     mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_FRAMES_NEW/2];
      MBT_RA_STAT_ACKS:       mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_ACKS_LATE/2];
      MBT_RA_STAT_MONITOR:    mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_RB_MISMATCH/2];
      MBT_RA_STAT_PRED:       mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_PRED_ONLY/2];
      MBT_RA_STAT_USED:       mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_OPP_USED/2];
      MBT_RA_STAT_CUTS:       mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_CAP_CUTS/2];
      MBT_RA_STAT_BOUND_PH:   mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_BOUND_POWER/2];
      MBT_RA_STAT_BOUND_BF:   mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_BOUND_BUDGET/2];
      MBT_RA_STAT_MA_RANGE:   mbt_reg_stat_rdata = {mbt_reg_snap_ma_max, mbt_reg_snap_ma_min};
      MBT_RA_STAT_MA_SUM:     mbt_reg_stat_rdata = mbt_reg_snap_ma_sum;
      MBT_RA_STAT_HEAT_LIM:   mbt_reg_stat_rdata = mbt_reg_snap_heat_lim;
      MBT_RA_STAT_HEAT_CHK:   mbt_reg_stat_rdata = mbt_reg_snap_heat_chk;
      MBT_RA_STAT_METRIC_MAX: mbt_reg_stat_rdata = {16'd0, mbt_reg_snap_metric_max};
      MBT_RA_STAT_METRIC_SUM: mbt_reg_stat_rdata = mbt_reg_snap_metric_sum;
      MBT_RA_STAT_ECG_BEATS:  mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_ECG_R_WAVES/2];
      MBT_RA_STAT_ECG_GATE:   mbt_reg_stat_rdata = mbt_reg_snap_pair[MBT_STAT_ECG_SUSPENDS/2];
      default:                mbt_reg_stat_rdata = 32'd0;
    endcase
  end

endmodule
