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
    mbt_glk_frame_new,
    mbt_glk_frame_resend,
    mbt_glk_ack_late,
    mbt_glk_ack_unknown,
    mbt_glk_rb_mismatch,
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
  input wire mbt_glk_frame_new;
  input wire mbt_glk_frame_resend;
  input wire mbt_glk_ack_late;
  input wire mbt_glk_ack_unknown;
  input wire mbt_glk_rb_mismatch;

  // software side
  input wire [MBT_REG_WA_W-1:0] mbt_reg_stat_word;
  output reg [31:0] mbt_reg_stat_rdata;
  output wire mbt_reg_stat_close;
  output wire [MBT_EVT_DATA_W-1:0] mbt_reg_stat_evt_data;

  localparam CNT_N = MBT_STAT_CNT_N;
  localparam CNT_W = MBT_STAT_CNT_W;
  localparam SUM_W = MBT_STAT_SUM_W;
  localparam [CNT_W-1:0] CNT_FULL = {CNT_W{1'b1}};
  localparam [SUM_W-1:0] SUM_FULL = {SUM_W{1'b1}};
  localparam [MBT_STAT_QUIET_W-1:0] QUIET = MBT_STAT_QUIET;

  // ==========================================================================
  // Record stage
  // ==========================================================================
  reg                   rec_valid_s1;
  reg [MBT_FLAGS_W-1:0] flags_s1;
  reg [   MBT_MA_W-1:0] mafin_s1;
  reg [    MBT_P_W-1:0] metric_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s1 <= 1'b0;
      flags_s1     <= {MBT_FLAGS_W{1'b0}};
      mafin_s1     <= {MBT_MA_W{1'b0}};
      metric_s1    <= {MBT_P_W{1'b0}};
    end else begin
      rec_valid_s1 <= mbt_chk_rec_valid;
      if (mbt_chk_rec_valid) begin
        flags_s1  <= mbt_chk_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W];
        mafin_s1  <= mbt_chk_rec[MBT_REC_MAFIN_LSB+:MBT_MA_W];
        metric_s1 <= mbt_chk_rec[MBT_REC_METRIC_LSB+:MBT_P_W];
      end
    end
  end

  wire [MBT_FLG_BOUND_W-1:0] bound_s1 = flags_s1[MBT_FLG_BOUND_LSB+:MBT_FLG_BOUND_W];
  wire good_s1 = rec_valid_s1 && !flags_s1[MBT_FLG_CRC_BAD] && !flags_s1[MBT_FLG_FRAME_ERR];

  // The heat of a record settles three cycles after its final setpoint
  // returns, which is the cycle it reaches the link.
  reg [MBT_STAT_HEAT_TAP-1:0] heat_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heat_pipe <= {MBT_STAT_HEAT_TAP{1'b0}};
    end else begin
      heat_pipe <= {heat_pipe[MBT_STAT_HEAT_TAP-2:0], mbt_chk_rec_valid};
    end
  end

  wire                        heat_tap = heat_pipe[MBT_STAT_HEAT_TAP-1];

  // ==========================================================================
  // Close decision
  // ==========================================================================
  reg                         live_has_rec;
  reg                         live_head;
  reg  [MBT_STAT_QUIET_W-1:0] since_rec;
  wire                        quiet;
  wire                        close_full;
  wire                        close_partial;
  wire                        close;

  assign quiet = !mbt_chk_rec_valid && (since_rec == QUIET);
  assign close_full = rec_valid_s1 && flags_s1[MBT_FLG_ROT_START] && live_has_rec;
  assign close_partial = !mbt_reg_enable && mbt_reg_drained && quiet && live_has_rec;
  assign close = close_full || close_partial;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_rec <= QUIET;
    end else if (mbt_chk_rec_valid) begin
      since_rec <= {{(MBT_STAT_QUIET_W - 1) {1'b0}}, 1'b1};
    end else if (since_rec != QUIET) begin
      since_rec <= since_rec + 1'b1;
    end
  end

  // A record entering an empty live set starts it, and marks it as a head
  // when it does not carry ROT_START.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_has_rec <= 1'b0;
      live_head    <= 1'b0;
    end else if (mbt_reg_enable_pass) begin
      live_has_rec <= 1'b0;
      live_head    <= 1'b0;
    end else if (close) begin
      live_has_rec <= rec_valid_s1;
      live_head    <= 1'b0;
    end else if (rec_valid_s1 && !live_has_rec) begin
      live_has_rec <= 1'b1;
      live_head    <= !flags_s1[MBT_FLG_ROT_START];
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  wire [CNT_N-1:0] count_inc;

  assign count_inc[MBT_STAT_VIEWS]        = rec_valid_s1;
  assign count_inc[MBT_STAT_CRC_BAD]      = rec_valid_s1 && flags_s1[MBT_FLG_CRC_BAD];
  assign count_inc[MBT_STAT_FRAME_ERR]    = rec_valid_s1 && flags_s1[MBT_FLG_FRAME_ERR];
  assign count_inc[MBT_STAT_RUNTS]        = mbt_ing_evt_valid && (mbt_ing_evt_code == MBT_EVT_RUNT);
  assign count_inc[MBT_STAT_FRAMES_NEW]   = mbt_glk_frame_new;
  assign count_inc[MBT_STAT_RESENDS]      = mbt_glk_frame_resend;
  assign count_inc[MBT_STAT_ACKS_LATE]    = mbt_glk_ack_late;
  assign count_inc[MBT_STAT_ACKS_UNKNOWN] = mbt_glk_ack_unknown;
  assign count_inc[MBT_STAT_RB_MISMATCH]  = mbt_glk_rb_mismatch;
  assign count_inc[MBT_STAT_SAFE_ENTRIES] = mbt_reg_safe_rise;
  assign count_inc[MBT_STAT_PRED_ONLY]    = rec_valid_s1 && flags_s1[MBT_FLG_PRED_ONLY];
  assign count_inc[MBT_STAT_REF_ONLY]     = rec_valid_s1 && flags_s1[MBT_FLG_REF_ONLY];
  assign count_inc[MBT_STAT_OPP_USED]     = rec_valid_s1 && flags_s1[MBT_FLG_OPP_USED];
  assign count_inc[MBT_STAT_FIT_USED]     = rec_valid_s1 && flags_s1[MBT_FLG_FIT_USED];
  assign count_inc[MBT_STAT_CAP_CUTS]     = rec_valid_s1 && flags_s1[MBT_FLG_CAP_CUT];
  assign count_inc[MBT_STAT_BOUND_MAX]    = rec_valid_s1 && (bound_s1 == MBT_BOUND_MAX);
  assign count_inc[MBT_STAT_BOUND_POWER]  = rec_valid_s1 && (bound_s1 == MBT_BOUND_POWER);
  assign count_inc[MBT_STAT_BOUND_HEAT]   = rec_valid_s1 && (bound_s1 == MBT_BOUND_HEAT);
  assign count_inc[MBT_STAT_BOUND_BUDGET] = rec_valid_s1 && (bound_s1 == MBT_BOUND_BUDGET);
  assign count_inc[MBT_STAT_BOUND_FLOOR]  = rec_valid_s1 && (bound_s1 == MBT_BOUND_FLOOR);

  reg [CNT_N*CNT_W-1:0] live_count;
  reg [CNT_N*CNT_W-1:0] snap_count;

  genvar k;
  generate
    for (k = 0; k < CNT_N; k = k + 1) begin : g_count
      wire [CNT_W-1:0] live = live_count[k*CNT_W+:CNT_W];
      wire [CNT_W-1:0] step = {{(CNT_W - 1) {1'b0}}, count_inc[k]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_count[k*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          snap_count[k*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else begin
          if (mbt_reg_enable_pass) begin
            live_count[k*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end else if (close) begin
            live_count[k*CNT_W+:CNT_W] <= step;
          end else if (count_inc[k] && (live != CNT_FULL)) begin
            live_count[k*CNT_W+:CNT_W] <= live + 1'b1;
          end
          if (close) begin
            snap_count[k*CNT_W+:CNT_W] <= live;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Setpoint, metric and heat
  // ==========================================================================
  reg [MBT_MA_W-1:0] live_ma_min;
  reg [MBT_MA_W-1:0] live_ma_max;
  reg [SUM_W-1:0] live_ma_sum;
  reg [MBT_P_W-1:0] live_metric_max;
  reg [SUM_W-1:0] live_metric_sum;
  reg [MBT_HEAT_W-1:0] live_heat_lim;
  reg [MBT_HEAT_W-1:0] live_heat_chk;

  wire [MBT_MA_W-1:0] ma_in = rec_valid_s1 ? mafin_s1 : {MBT_MA_W{1'b0}};
  wire [MBT_P_W-1:0] metric_in = good_s1 ? metric_s1 : {MBT_P_W{1'b0}};
  wire [MBT_HEAT_W-1:0] heat_lim_in = heat_tap ? mbt_lim_heat : {MBT_HEAT_W{1'b0}};
  wire [MBT_HEAT_W-1:0] heat_chk_in = heat_tap ? mbt_chk_heat : {MBT_HEAT_W{1'b0}};
  wire [MBT_MA_W-1:0] ma_min_in = rec_valid_s1 ? mafin_s1 : {MBT_MA_W{1'b1}};

  wire [SUM_W:0] ma_sum_next = {1'b0, live_ma_sum} + {{(SUM_W + 1 - MBT_MA_W) {1'b0}}, ma_in};
  wire [          SUM_W:0] metric_sum_next = {1'b0, live_metric_sum} +
      {{(SUM_W + 1 - MBT_P_W) {1'b0}}, metric_in};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_ma_min     <= {MBT_MA_W{1'b1}};
      live_ma_max     <= {MBT_MA_W{1'b0}};
      live_ma_sum     <= {SUM_W{1'b0}};
      live_metric_max <= {MBT_P_W{1'b0}};
      live_metric_sum <= {SUM_W{1'b0}};
      live_heat_lim   <= {MBT_HEAT_W{1'b0}};
      live_heat_chk   <= {MBT_HEAT_W{1'b0}};
    end else if (mbt_reg_enable_pass) begin
      live_ma_min     <= {MBT_MA_W{1'b1}};
      live_ma_max     <= {MBT_MA_W{1'b0}};
      live_ma_sum     <= {SUM_W{1'b0}};
      live_metric_max <= {MBT_P_W{1'b0}};
      live_metric_sum <= {SUM_W{1'b0}};
      live_heat_lim   <= {MBT_HEAT_W{1'b0}};
      live_heat_chk   <= {MBT_HEAT_W{1'b0}};
    end else if (close) begin
      live_ma_min     <= ma_min_in;
      live_ma_max     <= ma_in;
      live_ma_sum     <= {{(SUM_W - MBT_MA_W) {1'b0}}, ma_in};
      live_metric_max <= metric_in;
      live_metric_sum <= {{(SUM_W - MBT_P_W) {1'b0}}, metric_in};
      live_heat_lim   <= heat_lim_in;
      live_heat_chk   <= heat_chk_in;
    end else begin
      if (ma_min_in < live_ma_min) begin
        live_ma_min <= ma_min_in;
      end
      if (ma_in > live_ma_max) begin
        live_ma_max <= ma_in;
      end
      live_ma_sum <= ma_sum_next[SUM_W] ? SUM_FULL : ma_sum_next[SUM_W-1:0];
      if (metric_in > live_metric_max) begin
        live_metric_max <= metric_in;
      end
      live_metric_sum <= metric_sum_next[SUM_W] ? SUM_FULL : metric_sum_next[SUM_W-1:0];
      if (heat_lim_in > live_heat_lim) begin
        live_heat_lim <= heat_lim_in;
      end
      if (heat_chk_in > live_heat_chk) begin
        live_heat_chk <= heat_chk_in;
      end
    end
  end

  // ==========================================================================
  // Snapshot
  // ==========================================================================
  reg  [          31:0] rotations;
  reg                   snap_head;
  reg                   snap_tail;
  reg  [  MBT_MA_W-1:0] snap_ma_min;
  reg  [  MBT_MA_W-1:0] snap_ma_max;
  reg  [     SUM_W-1:0] snap_ma_sum;
  reg  [   MBT_P_W-1:0] snap_metric_max;
  reg  [     SUM_W-1:0] snap_metric_sum;
  reg  [MBT_HEAT_W-1:0] snap_heat_lim;
  reg  [MBT_HEAT_W-1:0] snap_heat_chk;

  wire [          31:0] rotations_next = rotations + 32'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotations       <= 32'd0;
      snap_head       <= 1'b0;
      snap_tail       <= 1'b0;
      snap_ma_min     <= {MBT_MA_W{1'b0}};
      snap_ma_max     <= {MBT_MA_W{1'b0}};
      snap_ma_sum     <= {SUM_W{1'b0}};
      snap_metric_max <= {MBT_P_W{1'b0}};
      snap_metric_sum <= {SUM_W{1'b0}};
      snap_heat_lim   <= {MBT_HEAT_W{1'b0}};
      snap_heat_chk   <= {MBT_HEAT_W{1'b0}};
    end else if (close) begin
      rotations       <= rotations_next;
      snap_head       <= live_head;
      snap_tail       <= !close_full;
      snap_ma_min     <= live_ma_min;
      snap_ma_max     <= live_ma_max;
      snap_ma_sum     <= live_ma_sum;
      snap_metric_max <= live_metric_max;
      snap_metric_sum <= live_metric_sum;
      snap_heat_lim   <= live_heat_lim;
      snap_heat_chk   <= live_heat_chk;
    end
  end

  assign mbt_reg_stat_close = close;
  assign mbt_reg_stat_evt_data = {!close_full, live_head, rotations_next[MBT_STAT_EVT_COUNT_W-1:0]};

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================
  wire [2*CNT_W-1:0] snap_pair[0:CNT_N/2-1];

  generate
    for (k = 0; k < CNT_N / 2; k = k + 1) begin : g_pair
      assign snap_pair[k] = snap_count[k*2*CNT_W+:2*CNT_W];
    end
  endgenerate

  always @(*) begin
    case (mbt_reg_stat_word)
      MBT_RA_STAT_ROTATIONS:  mbt_reg_stat_rdata = rotations;
      MBT_RA_STAT_INFO:       mbt_reg_stat_rdata = {30'd0, snap_tail, snap_head};
      MBT_RA_STAT_VIEWS:      mbt_reg_stat_rdata = snap_pair[MBT_STAT_VIEWS/2];
      MBT_RA_STAT_ERRORS:     mbt_reg_stat_rdata = snap_pair[MBT_STAT_FRAME_ERR/2];
      MBT_RA_STAT_FRAMES:     mbt_reg_stat_rdata = snap_pair[MBT_STAT_FRAMES_NEW/2];
      MBT_RA_STAT_ACKS:       mbt_reg_stat_rdata = snap_pair[MBT_STAT_ACKS_LATE/2];
      MBT_RA_STAT_MONITOR:    mbt_reg_stat_rdata = snap_pair[MBT_STAT_RB_MISMATCH/2];
      MBT_RA_STAT_PRED:       mbt_reg_stat_rdata = snap_pair[MBT_STAT_PRED_ONLY/2];
      MBT_RA_STAT_USED:       mbt_reg_stat_rdata = snap_pair[MBT_STAT_OPP_USED/2];
      MBT_RA_STAT_CUTS:       mbt_reg_stat_rdata = snap_pair[MBT_STAT_CAP_CUTS/2];
      MBT_RA_STAT_BOUND_PH:   mbt_reg_stat_rdata = snap_pair[MBT_STAT_BOUND_POWER/2];
      MBT_RA_STAT_BOUND_BF:   mbt_reg_stat_rdata = snap_pair[MBT_STAT_BOUND_BUDGET/2];
      MBT_RA_STAT_MA_RANGE:   mbt_reg_stat_rdata = {snap_ma_max, snap_ma_min};
      MBT_RA_STAT_MA_SUM:     mbt_reg_stat_rdata = snap_ma_sum;
      MBT_RA_STAT_HEAT_LIM:   mbt_reg_stat_rdata = snap_heat_lim;
      MBT_RA_STAT_HEAT_CHK:   mbt_reg_stat_rdata = snap_heat_chk;
      MBT_RA_STAT_METRIC_MAX: mbt_reg_stat_rdata = {16'd0, snap_metric_max};
      MBT_RA_STAT_METRIC_SUM: mbt_reg_stat_rdata = snap_metric_sum;
      default:                mbt_reg_stat_rdata = 32'd0;
    endcase
  end

endmodule
