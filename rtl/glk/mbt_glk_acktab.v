// ============================================================================
// mbt_glk_acktab.v : table of sent frames awaiting their ack
// ============================================================================

module mbt_glk_acktab (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_ack_deadline,
    mbt_glk_safe,
    mbt_glk_fallback,
    mbt_glk_next_slot,
    mbt_glk_alloc,
    mbt_glk_alloc_seq,
    mbt_glk_alloc_target,
    mbt_glk_alloc_flags,
    mbt_glk_alloc_sp,
    mbt_glk_alloc_ref_ok,
    mbt_glk_rs_start,
    mbt_glk_rs_ready,
    mbt_glk_rs_seq,
    mbt_glk_rs_target,
    mbt_glk_rs_flags,
    mbt_glk_rs_sp,
    mbt_glk_tx_done,
    mbt_glk_tx_slot,
    mbt_glk_tx_resend,
    mbt_glk_ack_valid_s1,
    mbt_glk_ack_seq_s1,
    mbt_glk_ack_first_s1,
    mbt_glk_ack_ref_ok_s1,
    mbt_glk_ack_late_s1,
    mbt_glk_ack_unknown_s1,
    mbt_glk_overflow,
    mbt_glk_give_up
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_DEADLINE_W-1:0] mbt_reg_cfg_ack_deadline;
  input wire mbt_glk_safe;
  input wire [MBT_MA_W-1:0] mbt_glk_fallback;
  input wire [MBT_GLK_SLOT_W-1:0] mbt_glk_next_slot;
  input wire mbt_glk_alloc;
  input wire [MBT_SEQ_W-1:0] mbt_glk_alloc_seq;
  input wire [MBT_VIEW_W-1:0] mbt_glk_alloc_target;
  input wire [MBT_FLAGS_W-1:0] mbt_glk_alloc_flags;
  input wire [MBT_MA_W-1:0] mbt_glk_alloc_sp;
  input wire mbt_glk_alloc_ref_ok;
  input wire mbt_glk_rs_start;
  output wire mbt_glk_rs_ready;
  output wire [MBT_SEQ_W-1:0] mbt_glk_rs_seq;
  output wire [MBT_VIEW_W-1:0] mbt_glk_rs_target;
  output wire [MBT_FLAGS_W-1:0] mbt_glk_rs_flags;
  output wire [MBT_MA_W-1:0] mbt_glk_rs_sp;
  input wire mbt_glk_tx_done;
  input wire [MBT_GLK_SLOT_W-1:0] mbt_glk_tx_slot;
  input wire mbt_glk_tx_resend;
  input wire mbt_glk_ack_valid_s1;
  input wire [MBT_SEQ_W-1:0] mbt_glk_ack_seq_s1;
  output wire mbt_glk_ack_first_s1;
  output wire mbt_glk_ack_ref_ok_s1;
  output wire mbt_glk_ack_late_s1;
  output wire mbt_glk_ack_unknown_s1;
  output wire mbt_glk_overflow;
  output wire mbt_glk_give_up;

  // ==========================================================================
  // Entries
  // ==========================================================================
  reg [MBT_GLK_ST_W-1:0] mbt_glk_state[0:MBT_GLK_SLOTS-1];
  reg [MBT_SEQ_W-1:0] mbt_glk_entry_seq[0:MBT_GLK_SLOTS-1];
  reg [MBT_VIEW_W-1:0] mbt_glk_entry_target[0:MBT_GLK_SLOTS-1];
  reg [MBT_FLAGS_W-1:0] mbt_glk_entry_flags[0:MBT_GLK_SLOTS-1];
  reg [MBT_MA_W-1:0] mbt_glk_entry_sp[0:MBT_GLK_SLOTS-1];
  reg mbt_glk_entry_ref_ok[0:MBT_GLK_SLOTS-1];
  reg mbt_glk_armed[0:MBT_GLK_SLOTS-1];
  reg [MBT_GLK_TIMER_W-1:0] mbt_glk_timer[0:MBT_GLK_SLOTS-1];

  wire [MBT_GLK_SLOT_W-1:0] mbt_glk_ack_slot;
  wire [MBT_GLK_SLOT_W-1:0] mbt_glk_alloc_slot;
  wire [MBT_GLK_ST_W-1:0] mbt_glk_ack_state;
  wire mbt_glk_ack_hit;
  wire [MBT_GLK_SLOTS-1:0] mbt_glk_expire;
  wire [MBT_GLK_SLOTS-1:0] mbt_glk_pending_next;
  wire [MBT_GLK_SLOTS-1:0] mbt_glk_give_up_vec;
  reg [MBT_GLK_SLOT_W-1:0] mbt_glk_rs_slot_q;
  reg mbt_glk_rs_valid_q;

  assign mbt_glk_ack_slot = mbt_glk_ack_seq_s1[MBT_GLK_SLOT_W-1:0];
  assign mbt_glk_alloc_slot = mbt_glk_alloc_seq[MBT_GLK_SLOT_W-1:0];

  // --------------------------------------------------------------------------
  // Ack lookup
  // --------------------------------------------------------------------------
  // An ack is applied ahead of the expiry and the resend start of its cycle.
  assign mbt_glk_ack_state = mbt_glk_state[mbt_glk_ack_slot];
  assign mbt_glk_ack_hit = mbt_glk_ack_valid_s1 && (mbt_glk_ack_state != MBT_GLK_ST_FREE) &&
      (mbt_glk_entry_seq[mbt_glk_ack_slot] == mbt_glk_ack_seq_s1);

  assign mbt_glk_ack_first_s1 = mbt_glk_ack_hit && ((mbt_glk_ack_state == MBT_GLK_ST_WAIT1) ||
                                            (mbt_glk_ack_state == MBT_GLK_ST_PEND) ||
                                            (mbt_glk_ack_state == MBT_GLK_ST_WAIT2));
  assign mbt_glk_ack_late_s1 = mbt_glk_ack_hit && (mbt_glk_ack_state == MBT_GLK_ST_GONE);
  assign mbt_glk_ack_unknown_s1 = mbt_glk_ack_valid_s1 && !mbt_glk_ack_hit;
  assign mbt_glk_ack_ref_ok_s1 = mbt_glk_entry_ref_ok[mbt_glk_ack_slot];

  // --------------------------------------------------------------------------
  // Table overflow, the new frame evicts an outstanding one
  // --------------------------------------------------------------------------
  // The entry counts as outstanding after this cycle's expiry and ack
  wire [MBT_GLK_ST_W-1:0] mbt_glk_alloc_state = mbt_glk_state[mbt_glk_alloc_slot];
  wire mbt_glk_alloc_acked = mbt_glk_ack_hit && (mbt_glk_ack_slot == mbt_glk_alloc_slot);
  wire mbt_glk_alloc_busy = !mbt_glk_alloc_acked && ((mbt_glk_alloc_state == MBT_GLK_ST_WAIT1) ||
      (mbt_glk_alloc_state == MBT_GLK_ST_PEND) ||
      ((mbt_glk_alloc_state == MBT_GLK_ST_WAIT2) && !mbt_glk_expire[mbt_glk_alloc_slot]));

  assign mbt_glk_overflow = mbt_glk_alloc && mbt_glk_alloc_busy;
  assign mbt_glk_give_up  = |mbt_glk_give_up_vec;

  // --------------------------------------------------------------------------
  // Per-entry state
  // --------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < MBT_GLK_SLOTS; i = i + 1) begin : g_entry
      wire mbt_glk_hit_here = mbt_glk_ack_hit && (mbt_glk_ack_slot == i);
      wire mbt_glk_alloc_here = mbt_glk_alloc && (mbt_glk_alloc_slot == i);
      wire mbt_glk_resend_here = mbt_glk_rs_start && (mbt_glk_rs_slot_q == i);
      wire mbt_glk_done_here = mbt_glk_tx_done && (mbt_glk_tx_slot == i);
      wire mbt_glk_arm_here = mbt_glk_done_here && !mbt_glk_hit_here &&
          (mbt_glk_tx_resend ? (mbt_glk_state[i] == MBT_GLK_ST_WAIT2) :
              (mbt_glk_state[i] == MBT_GLK_ST_WAIT1));

      assign mbt_glk_expire[i] = mbt_glk_armed[i] && (mbt_glk_timer[i] == {MBT_GLK_TIMER_W{1'b0}});
      assign mbt_glk_give_up_vec[i] = mbt_glk_expire[i] && !mbt_glk_hit_here &&
          (mbt_glk_state[i] == MBT_GLK_ST_WAIT2);
      assign mbt_glk_pending_next[i] = !mbt_glk_hit_here &&
          (((mbt_glk_state[i] == MBT_GLK_ST_WAIT1) && mbt_glk_expire[i]) ||
              (mbt_glk_state[i] == MBT_GLK_ST_PEND));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mbt_glk_state[i] <= MBT_GLK_ST_FREE;
          mbt_glk_armed[i] <= 1'b0;
          mbt_glk_timer[i] <= {MBT_GLK_TIMER_W{1'b0}};
        end else if (mbt_glk_alloc_here) begin
          mbt_glk_state[i] <= MBT_GLK_ST_WAIT1;
          mbt_glk_armed[i] <= 1'b0;
        end else begin
          case (mbt_glk_state[i])
            MBT_GLK_ST_WAIT1: begin
              if (mbt_glk_hit_here) begin
                mbt_glk_state[i] <= MBT_GLK_ST_FREE;
              end else if (mbt_glk_expire[i]) begin
                mbt_glk_state[i] <= MBT_GLK_ST_PEND;
              end
            end
            MBT_GLK_ST_PEND: begin
              if (mbt_glk_hit_here) begin
                mbt_glk_state[i] <= MBT_GLK_ST_FREE;
              end else if (mbt_glk_resend_here) begin
                mbt_glk_state[i] <= MBT_GLK_ST_WAIT2;
              end
            end
            MBT_GLK_ST_WAIT2: begin
              if (mbt_glk_hit_here) begin
                mbt_glk_state[i] <= MBT_GLK_ST_ACKRS;
              end else if (mbt_glk_expire[i]) begin
                mbt_glk_state[i] <= MBT_GLK_ST_GONE;
              end
            end
            MBT_GLK_ST_ACKRS: begin
              if (mbt_glk_hit_here) begin
                mbt_glk_state[i] <= MBT_GLK_ST_FREE;
              end
            end
            default: begin
            end
          endcase

          // The timer is loaded with D in the cycle of the last byte and
          // expires D + 1 cycles later, so an ack taken on the port in the
          // deadline cycle reaches the table together with the expiry.
          if (mbt_glk_arm_here) begin
            mbt_glk_armed[i] <= 1'b1;
            mbt_glk_timer[i] <= mbt_reg_cfg_ack_deadline;
          end else if (mbt_glk_expire[i] || mbt_glk_hit_here) begin
            mbt_glk_armed[i] <= 1'b0;
          end else if (mbt_glk_armed[i]) begin
            mbt_glk_timer[i] <= mbt_glk_timer[i] - 1'b1;
          end
        end
      end

      // frame as sent, lowered for good while the block is safe
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mbt_glk_entry_seq[i]    <= {MBT_SEQ_W{1'b0}};
          mbt_glk_entry_target[i] <= {MBT_VIEW_W{1'b0}};
          mbt_glk_entry_flags[i]  <= {MBT_FLAGS_W{1'b0}};
          mbt_glk_entry_sp[i]     <= {MBT_MA_W{1'b0}};
          mbt_glk_entry_ref_ok[i] <= 1'b0;
        end else if (mbt_glk_alloc_here) begin
          mbt_glk_entry_seq[i]    <= mbt_glk_alloc_seq;
          mbt_glk_entry_target[i] <= mbt_glk_alloc_target;
          mbt_glk_entry_flags[i]  <= mbt_glk_alloc_flags;
          mbt_glk_entry_sp[i]     <= mbt_glk_alloc_sp;
          mbt_glk_entry_ref_ok[i] <= mbt_glk_alloc_ref_ok && !mbt_reg_cfg_load;
        end else begin
          if (mbt_glk_safe) begin
            mbt_glk_entry_flags[i][MBT_FLG_SAFE] <= 1'b1;
            if (mbt_glk_entry_sp[i] > mbt_glk_fallback) begin
              mbt_glk_entry_sp[i] <= mbt_glk_fallback;
            end
          end
          if (mbt_reg_cfg_load) begin
            mbt_glk_entry_ref_ok[i] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Resend pick
  // ==========================================================================
  // The oldest entry that is pending in the next cycle is found from the
  // entry of the next new sequence number upward and registered, to keep the
  // priority encoders off the start path. An ack for the picked frame in the
  // start cycle cancels it. A frame that starts in this cycle is left out of
  // the search, which keeps the command ready off this path. That is safe
  // because the link is then busy in the next cycle and the pick is unused.
  wire [MBT_GLK_SLOTS-1:0] mbt_glk_from_base;
  wire [MBT_GLK_SLOTS-1:0] mbt_glk_pending_from_base;
  reg [MBT_GLK_SLOT_W-1:0] mbt_glk_pick_from_base;
  reg [MBT_GLK_SLOT_W-1:0] mbt_glk_pick_any;
  integer k;

  assign mbt_glk_from_base = {MBT_GLK_SLOTS{1'b1}} << mbt_glk_next_slot;

  assign mbt_glk_pending_from_base = mbt_glk_pending_next & mbt_glk_from_base;

  always @(*) begin
    mbt_glk_pick_from_base = {MBT_GLK_SLOT_W{1'b0}};
    mbt_glk_pick_any = {MBT_GLK_SLOT_W{1'b0}};
    for (k = MBT_GLK_SLOTS - 1; k >= 0; k = k - 1) begin
      if (mbt_glk_pending_from_base[k]) begin
        mbt_glk_pick_from_base = k[MBT_GLK_SLOT_W-1:0];
      end
      if (mbt_glk_pending_next[k]) begin
        mbt_glk_pick_any = k[MBT_GLK_SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_rs_slot_q  <= {MBT_GLK_SLOT_W{1'b0}};
      mbt_glk_rs_valid_q <= 1'b0;
    end else begin
      mbt_glk_rs_slot_q <= (|mbt_glk_pending_from_base) ? mbt_glk_pick_from_base : mbt_glk_pick_any;
      mbt_glk_rs_valid_q <= |mbt_glk_pending_next;
    end
  end

  assign mbt_glk_rs_ready  = mbt_glk_rs_valid_q &&
      !(mbt_glk_ack_hit && (mbt_glk_ack_slot == mbt_glk_rs_slot_q));
  assign mbt_glk_rs_seq = mbt_glk_entry_seq[mbt_glk_rs_slot_q];
  assign mbt_glk_rs_target = mbt_glk_entry_target[mbt_glk_rs_slot_q];
  assign mbt_glk_rs_flags = mbt_glk_entry_flags[mbt_glk_rs_slot_q];
  assign mbt_glk_rs_sp = mbt_glk_entry_sp[mbt_glk_rs_slot_q];

endmodule
