// ============================================================================
// mbt_cmd_slew_sva.sv : command link upward slew and safe fallback
// ============================================================================

module mbt_cmd_slew_sva (
    clk,
    rst_n,
    mbt_cmd_tvalid,
    mbt_cmd_tready,
    mbt_cmd_tdata,
    mbt_cmd_tlast,
    mbt_safe_state,
    mbt_reg_cfg_load,
    mbt_reg_hist_clear,
    mbt_reg_cfg_ma_min,
    mbt_reg_shd_slew_up,
    mbt_reg_shd_fallback,
    mbt_lim_rec_valid,
    mbt_lim_rec
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_cmd_tvalid;
  input wire mbt_cmd_tready;
  input wire [7:0] mbt_cmd_tdata;
  input wire mbt_cmd_tlast;
  input wire mbt_safe_state;
  input wire mbt_reg_cfg_load;
  input wire mbt_reg_hist_clear;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_slew_up;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_fallback;
  input wire mbt_lim_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_lim_rec;

  // One tag per sequence number, so a frame held in the link keeps its tag
  // however many records are dropped behind it.
  localparam TAGS = 65536;

  // --------------------------------------------------------------------------
  // Set in force
  // --------------------------------------------------------------------------
  // Limiter, checker and link load a new set in the cycle an enable loads it
  // or a COMMIT record enters the checker, and that record is processed with
  // the new values.
  wire       commit_entry = mbt_lim_rec_valid && mbt_lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT];
  wire       set_load = mbt_reg_cfg_load || commit_entry;

  logic [15:0] up_force;
  logic [15:0] fallback_force;
  logic [15:0] fallback_before;
  logic [15:0] clear_min;
  logic [31:0] epoch;
  logic        epoch_open;
  logic [47:0] up_sum;
  logic [47:0] epoch_sum;

  wire  [15:0] up_now = set_load ? mbt_reg_shd_slew_up : up_force;
  wire  [15:0] fallback_now = set_load ? mbt_reg_shd_fallback : fallback_force;
  wire  [47:0] up_sum_now = up_sum + 48'(up_now);

  // Up slews summed over every record that enters the checker, dropped
  // records included, and the sum at the latest history clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_force        <= '0;
      fallback_force  <= '0;
      fallback_before <= '0;
      clear_min       <= '0;
      epoch           <= '0;
      epoch_open      <= 1'b0;
      up_sum          <= '0;
      epoch_sum       <= '0;
    end else begin
      up_force        <= up_now;
      fallback_force  <= fallback_now;
      fallback_before <= fallback_force;
      if (mbt_lim_rec_valid) up_sum <= up_sum_now;
      if (mbt_reg_hist_clear) begin
        clear_min  <= mbt_reg_cfg_ma_min;
        epoch      <= epoch + 1;
        epoch_open <= 1'b1;
        epoch_sum  <= up_sum;
      end else if (mbt_lim_rec_valid) begin
        epoch_open <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Record tags
  // --------------------------------------------------------------------------
  // Each record keeps, under its sequence number, its own up slew, the up
  // sum up to and including it, and the history epoch it was limited in.
  logic [15:0] tag_up      [TAGS];
  logic [47:0] tag_sum     [TAGS];
  logic [47:0] tag_base    [TAGS];
  logic [31:0] tag_epoch   [TAGS];
  logic [15:0] tag_min     [TAGS];
  logic        tag_valid   [TAGS];
  logic        tag_first   [TAGS];

  wire  [15:0] entry_seq = mbt_lim_rec[MBT_REC_SEQ_LSB+:16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TAGS; i++) begin
        tag_valid[i] <= 1'b0;
        tag_first[i] <= 1'b0;
      end
    end else if (mbt_lim_rec_valid) begin
      tag_up[entry_seq]    <= up_now;
      tag_sum[entry_seq]   <= up_sum_now;
      tag_base[entry_seq]  <= epoch_sum;
      tag_epoch[entry_seq] <= epoch;
      tag_min[entry_seq]   <= clear_min;
      tag_valid[entry_seq] <= 1'b1;
      tag_first[entry_seq] <= epoch_open;
    end
  end

  // --------------------------------------------------------------------------
  // Frame capture
  // --------------------------------------------------------------------------
  logic [ 3:0] byte_index;
  logic        offered;
  logic        safe_before;
  logic [15:0] fallback_start;
  logic [15:0] fallback_start_alt;
  logic        start_safe;
  logic [ 7:0] frame_bytes[10];

  wire         transfer = mbt_cmd_tvalid && mbt_cmd_tready;
  wire         first_offer = mbt_cmd_tvalid && byte_index == 0 && !offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_index         <= '0;
      offered            <= 1'b0;
      safe_before        <= 1'b1;
      start_safe         <= 1'b0;
      fallback_start     <= '0;
      fallback_start_alt <= '0;
    end else begin
      safe_before <= mbt_safe_state;

      // A frame starts in the cycle before its first byte is offered
      if (first_offer) begin
        offered            <= 1'b1;
        start_safe         <= safe_before;
        fallback_start     <= fallback_force;
        fallback_start_alt <= fallback_before;
      end

      if (transfer) begin
        if (byte_index < 10) frame_bytes[byte_index] <= mbt_cmd_tdata;
        byte_index <= mbt_cmd_tlast ? 4'd0 : byte_index + 1;
        if (mbt_cmd_tlast) offered <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Frame checks at the last byte
  // --------------------------------------------------------------------------
  wire  [15:0] frame_seq = {frame_bytes[1], frame_bytes[0]};
  wire  [15:0] frame_flags = {frame_bytes[3], frame_bytes[2]};
  wire  [15:0] frame_ma = {frame_bytes[9], frame_bytes[8]};
  wire         frame_done = transfer && mbt_cmd_tlast && byte_index == 15;
  wire         frame_new = !frame_flags[MBT_FLG_RESEND];

  // A frame that starts in the cycle of a load may carry either fallback.
  wire  [15:0] fallback_limit = (fallback_start > fallback_start_alt) ? fallback_start :
      fallback_start_alt;

  logic        last_valid;
  logic [15:0] last_seq;
  logic [15:0] last_ma;
  logic [31:0] last_epoch;
  logic [47:0] last_sum;

  // Slew reference of the step
  wire         known_record = tag_valid[frame_seq];
  wire         same_epoch = last_valid && last_epoch == tag_epoch[frame_seq];
  wire  [15:0] gap = frame_seq - last_seq - 16'd1;
  wire         follows = same_epoch && gap == 16'd0;
  wire         after_gap = same_epoch && gap != 16'd0;
  wire         epoch_first = tag_first[frame_seq];
  wire  [15:0] step_base = same_epoch ? last_ma : tag_min[frame_seq];
  wire  [47:0] step_up = tag_sum[frame_seq] - (same_epoch ? last_sum : tag_base[frame_seq]);
  wire  [48:0] step_limit = 49'(step_base) + 49'(step_up);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_seq   <= '0;
      last_ma    <= '0;
      last_epoch <= '0;
      last_sum   <= '0;
    end else if (frame_done && frame_new && known_record) begin
      last_valid <= 1'b1;
      last_seq   <= frame_seq;
      last_ma    <= frame_ma;
      last_epoch <= tag_epoch[frame_seq];
      last_sum   <= tag_sum[frame_seq];
    end
  end

  // Every new frame against the previous new frame of its history epoch, with
  // the up slews of its own record and of every record dropped in between,
  // or against min plus the up slews since the history clear when it is the
  // first new frame of its epoch
  a_cmd_slew_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && frame_new && known_record |-> 49'(frame_ma) <= step_limit)
  else
    $error("seq %0d setpoint %0d above %0d (%s %0d, gap %0d, up sum %0d, up %0d)", frame_seq,
           frame_ma, step_limit, same_epoch ? "previous setpoint" : "min", step_base,
           same_epoch ? gap : 16'd0, step_up, tag_up[frame_seq]);

  // Every frame, new or resent, that starts in safe state
  a_cmd_safe_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && start_safe |-> frame_ma <= fallback_limit && frame_flags[MBT_FLG_SAFE])
  else
    $error("seq %0d started in safe state with setpoint %0d flags %04h, fallback %0d",
           frame_seq, frame_ma, frame_flags, fallback_limit);

  a_cmd_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done && frame_new |-> known_record)
  else $error("seq %0d sent as a new frame without a record entering the checker", frame_seq);

  // Cover points
  c_cmd_step_follows :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_done && frame_new && known_record && follows);

  c_cmd_step_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_done && frame_new && known_record && after_gap);

  c_cmd_epoch_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_done && frame_new && known_record && epoch_first);

  c_cmd_safe_start :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && start_safe);

  c_cmd_safe_resend :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_done && start_safe && !frame_new);

endmodule

bind mbt_top mbt_cmd_slew_sva u_mbt_cmd_slew_sva (
    .clk                 (mbt_clk),
    .rst_n               (mbt_rst_sync_n),
    .mbt_cmd_tvalid      (mbt_cmd_tvalid),
    .mbt_cmd_tready      (mbt_cmd_tready),
    .mbt_cmd_tdata       (mbt_cmd_tdata),
    .mbt_cmd_tlast       (mbt_cmd_tlast),
    .mbt_safe_state      (mbt_safe_state),
    .mbt_reg_cfg_load    (mbt_reg_cfg_load),
    .mbt_reg_hist_clear  (mbt_reg_hist_clear),
    .mbt_reg_cfg_ma_min  (mbt_reg_cfg_ma_min),
    .mbt_reg_shd_slew_up (mbt_reg_shd_slew_up),
    .mbt_reg_shd_fallback(mbt_reg_shd_fallback),
    .mbt_lim_rec_valid   (mbt_lim_rec_valid),
    .mbt_lim_rec         (mbt_lim_rec)
);
