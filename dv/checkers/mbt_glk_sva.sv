// ============================================================================
// mbt_glk_sva.sv : bound assertions of the command link
// ============================================================================

module mbt_glk_sva (
    clk,
    rst_n,
    mbt_chk_safe,
    mbt_chk_rec_valid,
    mbt_cmd_tvalid,
    mbt_cmd_tready,
    mbt_cmd_tdata,
    mbt_cmd_tlast,
    mbt_glk_frame_new_offer,
    mbt_glk_resend_offer,
    mbt_rb_tready,
    mbt_glk_cause,
    mbt_glk_evt_valid,
    mbt_glk_q_count,
    mbt_glk_q_push,
    mbt_glk_q_drop,
    mbt_glk_start_new,
    mbt_glk_start_resend,
    mbt_glk_tx_free,
    mbt_glk_start_seq,
    mbt_glk_start_target,
    mbt_glk_start_sp,
    mbt_glk_start_flags,
    mbt_glk_fallback,
    mbt_chk_fallback,
    mbt_glk_sp_in,
    mbt_glk_flags_in,
    mbt_glk_rec_seq,
    mbt_glk_give_up,
    mbt_glk_table_overflow,
    mbt_glk_rb_trip_s3
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic mbt_chk_safe;
  input logic mbt_chk_rec_valid;
  input logic mbt_cmd_tvalid;
  input logic mbt_cmd_tready;
  input logic [7:0] mbt_cmd_tdata;
  input logic mbt_cmd_tlast;
  input logic mbt_glk_frame_new_offer;
  input logic mbt_glk_resend_offer;
  input logic mbt_rb_tready;
  input logic [MBT_CAUSE_W-1:0] mbt_glk_cause;
  input logic mbt_glk_evt_valid;
  input logic [MBT_GLK_QCOUNT_W-1:0] mbt_glk_q_count;
  input logic mbt_glk_q_push;
  input logic mbt_glk_q_drop;
  input logic mbt_glk_start_new;
  input logic mbt_glk_start_resend;
  input logic mbt_glk_tx_free;
  input logic [MBT_SEQ_W-1:0] mbt_glk_start_seq;
  input logic [MBT_VIEW_W-1:0] mbt_glk_start_target;
  input logic [MBT_MA_W-1:0] mbt_glk_start_sp;
  input logic [MBT_FLAGS_W-1:0] mbt_glk_start_flags;
  input logic [MBT_MA_W-1:0] mbt_glk_fallback;
  input logic [MBT_MA_W-1:0] mbt_chk_fallback;
  input logic [MBT_MA_W-1:0] mbt_glk_sp_in;
  input logic [MBT_FLAGS_W-1:0] mbt_glk_flags_in;
  input logic [MBT_SEQ_W-1:0] mbt_glk_rec_seq;
  input logic mbt_glk_give_up;
  input logic mbt_glk_table_overflow;
  input logic mbt_glk_rb_trip_s3;

  localparam [MBT_CAUSE_W-1:0] LINK_CAUSES = (1 << MBT_CAUSE_READBACK) | (1 << MBT_CAUSE_ACK) |
      (1 << MBT_CAUSE_OVERFLOW);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Command stream handshake
  // ==========================================================================
  a_hold :
  assert property (mbt_cmd_tvalid && !mbt_cmd_tready |=> mbt_cmd_tvalid && $stable(
      mbt_cmd_tdata
  ) && $stable(
      mbt_cmd_tlast
  ));
  a_last_valid :
  assert property (mbt_cmd_tlast |-> mbt_cmd_tvalid);
  a_rb_ready :
  assert property (@(posedge clk) disable iff (1'b0) mbt_rb_tready == rst_n);

  // sixteen bytes per frame, TLAST on the last
  int bytes_in_frame;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bytes_in_frame <= 0;
    else if (mbt_cmd_tvalid && mbt_cmd_tready)
      bytes_in_frame <= mbt_cmd_tlast ? 0 : bytes_in_frame + 1;
  end
  a_frame_len :
  assert property (mbt_cmd_tvalid |-> (mbt_cmd_tlast == (bytes_in_frame == MBT_GLK_BYTES - 1)));

  // the first byte is offered as new or resend by the kind of its start
  logic frame_is_resend;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_is_resend <= 1'b0;
    else if (mbt_glk_start_new || mbt_glk_start_resend) frame_is_resend <= mbt_glk_start_resend;
  end
  a_new_offer :
  assert property (mbt_glk_frame_new_offer ==
                   (mbt_cmd_tvalid && bytes_in_frame == 0 && !frame_is_resend));
  a_resend_offer :
  assert property (mbt_glk_resend_offer == (mbt_cmd_tvalid && bytes_in_frame == 0 && frame_is_resend));

  // ==========================================================================
  // Queue and start
  // ==========================================================================
  a_q_bound :
  assert property (mbt_glk_q_count <= MBT_GLK_QDEPTH);
  a_q_drop :
  assert property (mbt_glk_q_drop |-> mbt_glk_q_count == MBT_GLK_QDEPTH && !mbt_glk_start_new);
  a_start_free :
  assert property ((mbt_glk_start_new || mbt_glk_start_resend) |-> mbt_glk_tx_free);
  a_start_one :
  assert property (!(mbt_glk_start_new && mbt_glk_start_resend));
  a_new_first :
  assert property ((mbt_glk_tx_free && mbt_glk_q_count != 0) |-> mbt_glk_start_new);
  a_new_flag :
  assert property (mbt_glk_start_new |-> !mbt_glk_start_flags[MBT_FLG_RESEND]);
  a_resend_flag :
  assert property (mbt_glk_start_resend |-> mbt_glk_start_flags[MBT_FLG_RESEND]);
  a_safe_start :
  assert property ((mbt_glk_start_new || mbt_glk_start_resend) && mbt_chk_safe |->
                                 mbt_glk_start_sp <= mbt_glk_fallback && mbt_glk_start_flags[MBT_FLG_SAFE]);
  // the link lowers with the checker's fallback of the same cycle, a record
  // that enters in safe state included
  a_fallback_checker :
  assert property (mbt_glk_fallback == mbt_chk_fallback);
  a_safe_intake :
  assert property (mbt_glk_q_push && mbt_chk_safe |-> mbt_glk_sp_in <= mbt_chk_fallback && mbt_glk_flags_in[MBT_FLG_SAFE]);
  a_cause_bits :
  assert property ((mbt_glk_cause & ~LINK_CAUSES) == '0);

  // ==========================================================================
  // One in-order frame per queued record
  // ==========================================================================
  // Shadow of the sequence numbers that entered the queue, in order
  logic [MBT_SEQ_W-1:0] shadow[8];
  int unsigned shadow_wr, shadow_rd;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr <= 0;
      shadow_rd <= 0;
    end else begin
      if (mbt_glk_q_push) begin
        shadow[shadow_wr%8] <= mbt_glk_rec_seq;
        shadow_wr <= shadow_wr + 1;
      end
      if (mbt_glk_start_new) shadow_rd <= shadow_rd + 1;
    end
  end
  a_in_order :
  assert property (mbt_glk_start_new |-> shadow_wr != shadow_rd && mbt_glk_start_seq == shadow[shadow_rd%8]);
  a_no_loss :
  assert property (shadow_wr - shadow_rd == mbt_glk_q_count);

  // Lowest fallback of the safe cycles since each queued record entered. A
  // record lowered at a safe entry stays lowered after the clear, whatever
  // fallback is loaded later.
  wire  [MBT_MA_W-1:0] safe_bound = mbt_chk_safe ? mbt_glk_fallback : {MBT_MA_W{1'b1}};
  logic [MBT_MA_W-1:0] shadow_bound[8];
  always @(posedge clk) begin
    foreach (shadow_bound[i]) begin
      if (mbt_glk_q_push && i == shadow_wr % 8) shadow_bound[i] <= safe_bound;
      else if (shadow_bound[i] > safe_bound) shadow_bound[i] <= safe_bound;
    end
  end
  a_lowered_kept :
  assert property (mbt_glk_start_new |-> mbt_glk_start_sp <= shadow_bound[shadow_rd%8] && mbt_glk_start_sp <= safe_bound);

  // ==========================================================================
  // Causes, one cycle after detection
  // ==========================================================================
  a_cause_ack :
  assert property (mbt_glk_give_up |=> mbt_glk_cause[MBT_CAUSE_ACK]);
  a_cause_overflow :
  assert property (mbt_glk_q_drop || mbt_glk_table_overflow |=> mbt_glk_cause[MBT_CAUSE_OVERFLOW]);
  a_cause_readback :
  assert property (mbt_glk_rb_trip_s3 |=> mbt_glk_cause[MBT_CAUSE_READBACK]);

  // ==========================================================================
  // A resend repeats its frame
  // ==========================================================================
  // Frames as sent, by table entry, lowered while safe like the table itself
  wire  [MBT_GLK_SLOT_W-1:0] start_slot = mbt_glk_start_seq[MBT_GLK_SLOT_W-1:0];
  logic [     MBT_SEQ_W-1:0] sent_seq   [MBT_GLK_SLOTS];
  logic [    MBT_VIEW_W-1:0] sent_target[MBT_GLK_SLOTS];
  logic [   MBT_FLAGS_W-1:0] sent_flags [MBT_GLK_SLOTS];
  logic [      MBT_MA_W-1:0] sent_sp    [MBT_GLK_SLOTS];
  bit                        sent_valid [MBT_GLK_SLOTS];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (sent_valid[i]) sent_valid[i] <= 1'b0;
    end else begin
      foreach (sent_valid[i]) begin
        if (mbt_glk_start_new && start_slot == i) begin
          sent_valid[i]  <= 1'b1;
          sent_seq[i]    <= mbt_glk_start_seq;
          sent_target[i] <= mbt_glk_start_target;
          sent_flags[i]  <= mbt_glk_start_flags;
          sent_sp[i]     <= mbt_glk_start_sp;
        end else if (mbt_chk_safe) begin
          sent_flags[i][MBT_FLG_SAFE] <= 1'b1;
          if (sent_sp[i] > mbt_glk_fallback) sent_sp[i] <= mbt_glk_fallback;
        end
      end
    end
  end
  a_resend_repeats :
  assert property (mbt_glk_start_resend |-> sent_valid[start_slot] &&
                   mbt_glk_start_seq == sent_seq[start_slot] &&
                   mbt_glk_start_target == sent_target[start_slot] &&
                   mbt_glk_start_flags == (sent_flags[start_slot] | (MBT_FLAGS_W'(1) << MBT_FLG_RESEND) |
                                   (mbt_chk_safe ? MBT_FLAGS_W'(1) << MBT_FLG_SAFE : '0)) &&
                   mbt_glk_start_sp == ((mbt_chk_safe && sent_sp[start_slot] > mbt_glk_fallback) ?
                                mbt_glk_fallback : sent_sp[start_slot]));
  a_internal_flags :
  assert property ((mbt_glk_start_new || mbt_glk_start_resend) |-> (mbt_glk_start_flags & ~MBT_FLG_SENT_MASK) == '0);

  // ==========================================================================
  // Latency, record to first byte, ready held high
  // ==========================================================================
  // Ages of the records in the queue, and whether ready was low or records
  // came closer than 21 cycles since each arrived, which voids the bound
  int age[8];
  bit void_bound[8];
  int since_rec;

  // A record queued behind one whose bound is void waits for it too
  logic backlog_void;
  always_comb begin
    backlog_void = 1'b0;
    for (int unsigned k = shadow_rd; k != shadow_wr; k++) backlog_void |= void_bound[k%8];
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_rec <= MBT_MIN_BEATS;
      foreach (void_bound[i]) void_bound[i] <= 1'b1;
    end else begin
      since_rec <= mbt_chk_rec_valid ? 1 : since_rec + 1;
      foreach (age[i]) begin
        age[i] <= age[i] + 1;
        if (!mbt_cmd_tready) void_bound[i] <= 1'b1;
      end
      if (mbt_glk_q_push) begin
        age[shadow_wr%8] <= 1;
        void_bound[shadow_wr%8] <= !mbt_cmd_tready || since_rec < MBT_MIN_BEATS || backlog_void;
      end
      if (mbt_chk_rec_valid && since_rec < MBT_MIN_BEATS) begin
        foreach (void_bound[i]) void_bound[i] <= 1'b1;
      end
    end
  end
  a_latency :
  assert property (mbt_glk_start_new && !void_bound[shadow_rd%8] |-> age[shadow_rd%8] < MBT_GLK_LAT_BUSY);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_flag_pred_only :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_PRED_ONLY]);
  c_flag_ref_only :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_REF_ONLY]);
  c_flag_safe :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_SAFE]);
  c_flag_cap_cut :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_CAP_CUT]);
  c_flag_safe_reduced :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_SAFE_REDUCED]);
  c_flag_resend :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_resend && mbt_glk_start_flags[MBT_FLG_RESEND]);
  c_flag_crc_bad :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_CRC_BAD]);
  c_flag_frame_err :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_FRAME_ERR]);
  c_flag_rot_start :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_ROT_START]);
  c_flag_commit :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_COMMIT]);
  c_flag_opp_used :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_OPP_USED]);
  c_flag_fit_used :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_start_new && mbt_glk_start_flags[MBT_FLG_FIT_USED]);
  c_queue_drop :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_q_drop);
  c_safe_entry_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mbt_chk_safe) && !mbt_glk_tx_free);
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_cmd_tvalid && !mbt_cmd_tready);

endmodule

// ============================================================================
// Readback monitor
// ============================================================================
module mbt_glk_rbmon_sva (
    input logic clk,
    input logic rst_n,
    input logic mbt_glk_wait_push,
    input logic mbt_glk_wait_pop,
    input logic mbt_glk_wait_full,
    input logic mbt_glk_hist_we,
    input logic mbt_glk_hist_read,
    input logic mbt_glk_compare_s1,
    input logic mbt_glk_valid_s3
);

  localparam int WORD_BOUND = 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_wait_room :
  assert property (mbt_glk_wait_push |-> !mbt_glk_wait_full || mbt_glk_wait_pop);
  a_port_one :
  assert property (!(mbt_glk_hist_we && mbt_glk_hist_read));

  // a compared word reaches the count stage within WORD_BOUND cycles
  int unsigned cycle;
  int unsigned taken[$];
  int unsigned head_age;
  bit have_word;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      taken.delete();
    end else begin
      cycle <= cycle + 1;
      if (mbt_glk_valid_s3 && taken.size() != 0) void'(taken.pop_front());
      if (mbt_glk_compare_s1) taken.push_back(cycle);
    end
  end
  always @(*) begin
    have_word = (taken.size() != 0);
    head_age  = have_word ? cycle - taken[0] : 0;
  end
  a_word_order :
  assert property (mbt_glk_valid_s3 |-> have_word);
  a_word_bound :
  assert property (mbt_glk_valid_s3 |-> head_age <= WORD_BOUND);

endmodule

// ============================================================================
// Ack table
// ============================================================================
module mbt_glk_acktab_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       mbt_glk_rs_start,
    input logic [2:0] rs_state
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a resend only starts for an entry that is pending
  a_pick_pending :
  assert property (mbt_glk_rs_start |-> rs_state == MBT_GLK_ST_PEND);

endmodule

bind mbt_glk mbt_glk_sva u_mbt_glk_sva (.*);
bind mbt_glk_acktab mbt_glk_acktab_sva u_mbt_glk_acktab_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .mbt_glk_rs_start(mbt_glk_rs_start),
    .rs_state        (mbt_glk_state[mbt_glk_rs_slot_q])
);
bind mbt_glk_rbmon mbt_glk_rbmon_sva u_mbt_glk_rbmon_sva (.*);

// ----------------------------------------------------------------------------
// Ack table coverage
// ----------------------------------------------------------------------------
module mbt_glk_acktab_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        ack_hit,
    input logic [ 3:0] ack_slot,
    input logic [ 2:0] ack_state,
    input logic        ack_armed,
    input logic [15:0] ack_timer,
    input logic [15:0] expire,
    input logic        rs_valid,
    input logic [ 3:0] rs_slot,
    input logic        tx_free,
    input logic        q_empty,
    input logic        overflow,
    input logic        give_up,
    input logic        ack_late,
    input logic        ack_unknown
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // expiries of the previous cycle
  logic [15:0] expire_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expire_q <= '0;
    else expire_q <= expire;
  end

  // An ack reaches the table one cycle after the port. One taken in the
  // deadline cycle therefore meets the expiry, with the timer at 0, and one
  // taken a cycle later meets the first cycle of PEND or GONE.
  logic on_deadline, after_deadline;
  assign on_deadline    = ack_armed && ack_timer == 16'd0;
  assign after_deadline = expire_q[ack_slot];

  // The cancelled start leaves the start signal low, so the resend that
  // would have started is found from the link state instead.
  logic ack_at_resend;
  assign ack_at_resend = rs_valid && rs_slot == ack_slot && tx_free && q_empty;

  c_ack_at_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_hit && ack_state == MBT_GLK_ST_WAIT1 && on_deadline);
  c_ack_after_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_hit && ack_state == MBT_GLK_ST_PEND && after_deadline);
  c_ack_cancels_resend :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_hit && ack_state == MBT_GLK_ST_PEND && !ack_at_resend);
  c_ack_at_resend_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_hit && ack_state == MBT_GLK_ST_PEND && ack_at_resend);
  c_ack_at_resend_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_hit && ack_state == MBT_GLK_ST_WAIT2 && on_deadline);
  c_ack_at_resend_expiry :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_hit && ack_state == MBT_GLK_ST_GONE && after_deadline);
  c_given_up :
  cover property (@(posedge clk) disable iff (!rst_n) give_up);
  c_table_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow);
  c_ack_late :
  cover property (@(posedge clk) disable iff (!rst_n) ack_late);
  c_ack_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) ack_unknown);

endmodule

// Bound on the link, whose free and queue state decide the resend start
bind mbt_glk mbt_glk_acktab_cov u_mbt_glk_acktab_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .ack_hit    (u_acktab.mbt_glk_ack_hit),
    .ack_slot   (u_acktab.mbt_glk_ack_slot),
    .ack_state  (u_acktab.mbt_glk_ack_state),
    .ack_armed  (u_acktab.mbt_glk_armed[u_acktab.mbt_glk_ack_slot]),
    .ack_timer  (u_acktab.mbt_glk_timer[u_acktab.mbt_glk_ack_slot]),
    .expire     (u_acktab.mbt_glk_expire),
    .rs_valid   (u_acktab.mbt_glk_rs_valid_q),
    .rs_slot    (u_acktab.mbt_glk_rs_slot_q),
    .tx_free    (mbt_glk_tx_free),
    .q_empty    (mbt_glk_q_count == 3'd0),
    .overflow   (mbt_glk_table_overflow),
    .give_up    (mbt_glk_give_up),
    .ack_late   (mbt_glk_ack_late_s1),
    .ack_unknown(mbt_glk_ack_unknown_s1)
);
