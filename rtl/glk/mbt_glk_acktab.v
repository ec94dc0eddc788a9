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
  reg  [   MBT_GLK_ST_W-1:0] state        [0:MBT_GLK_SLOTS-1];
  reg  [      MBT_SEQ_W-1:0] entry_seq    [0:MBT_GLK_SLOTS-1];
  reg  [     MBT_VIEW_W-1:0] entry_target [0:MBT_GLK_SLOTS-1];
  reg  [    MBT_FLAGS_W-1:0] entry_flags  [0:MBT_GLK_SLOTS-1];
  reg  [       MBT_MA_W-1:0] entry_sp     [0:MBT_GLK_SLOTS-1];
  reg                        entry_ref_ok [0:MBT_GLK_SLOTS-1];
  reg                        armed        [0:MBT_GLK_SLOTS-1];
  reg  [MBT_GLK_TIMER_W-1:0] timer        [0:MBT_GLK_SLOTS-1];

  wire [ MBT_GLK_SLOT_W-1:0] ack_slot;
  wire [ MBT_GLK_SLOT_W-1:0] alloc_slot;
  wire [   MBT_GLK_ST_W-1:0] ack_state;
  wire                       ack_hit;
  wire [  MBT_GLK_SLOTS-1:0] expire;
  wire [  MBT_GLK_SLOTS-1:0] pending_next;
  wire [  MBT_GLK_SLOTS-1:0] give_up_vec;
  reg  [ MBT_GLK_SLOT_W-1:0] rs_slot_q;
  reg                        rs_valid_q;

  assign ack_slot = mbt_glk_ack_seq_s1[MBT_GLK_SLOT_W-1:0];
  assign alloc_slot = mbt_glk_alloc_seq[MBT_GLK_SLOT_W-1:0];

  // --------------------------------------------------------------------------
  // Ack lookup
  // --------------------------------------------------------------------------
  // An ack is applied ahead of the expiry and the resend start of its cycle.
  assign ack_state = state[ack_slot];
  assign ack_hit = mbt_glk_ack_valid_s1 && (ack_state != MBT_GLK_ST_FREE) &&
      (entry_seq[ack_slot] == mbt_glk_ack_seq_s1);

  assign mbt_glk_ack_first_s1 = ack_hit && ((ack_state == MBT_GLK_ST_WAIT1) ||
                                            (ack_state == MBT_GLK_ST_PEND) ||
                                            (ack_state == MBT_GLK_ST_WAIT2));
  assign mbt_glk_ack_late_s1 = ack_hit && (ack_state == MBT_GLK_ST_GONE);
  assign mbt_glk_ack_unknown_s1 = mbt_glk_ack_valid_s1 && !ack_hit;
  assign mbt_glk_ack_ref_ok_s1 = entry_ref_ok[ack_slot];

  // --------------------------------------------------------------------------
  // Table overflow, the new frame evicts an outstanding one
  // --------------------------------------------------------------------------
  // The entry counts as outstanding after this cycle's expiry and ack
  wire [MBT_GLK_ST_W-1:0] alloc_state = state[alloc_slot];
  wire alloc_acked = ack_hit && (ack_slot == alloc_slot);
  wire alloc_busy = !alloc_acked && ((alloc_state == MBT_GLK_ST_WAIT1) ||
      (alloc_state == MBT_GLK_ST_PEND) ||
      ((alloc_state == MBT_GLK_ST_WAIT2) && !expire[alloc_slot]));

  assign mbt_glk_overflow = mbt_glk_alloc && alloc_busy;
  assign mbt_glk_give_up  = |give_up_vec;

  // --------------------------------------------------------------------------
  // Per-entry state
  // --------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < MBT_GLK_SLOTS; i = i + 1) begin : g_entry
      wire hit_here = ack_hit && (ack_slot == i);
      wire alloc_here = mbt_glk_alloc && (alloc_slot == i);
      wire resend_here = mbt_glk_rs_start && (rs_slot_q == i);
      wire done_here = mbt_glk_tx_done && (mbt_glk_tx_slot == i);
      wire arm_here = done_here && !hit_here &&
          (mbt_glk_tx_resend ? (state[i] == MBT_GLK_ST_WAIT2) : (state[i] == MBT_GLK_ST_WAIT1));

      assign expire[i] = armed[i] && (timer[i] == {MBT_GLK_TIMER_W{1'b0}});
      assign give_up_vec[i] = expire[i] && !hit_here && (state[i] == MBT_GLK_ST_WAIT2);
      assign pending_next[i] = !hit_here &&
          (((state[i] == MBT_GLK_ST_WAIT1) && expire[i]) || (state[i] == MBT_GLK_ST_PEND));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state[i] <= MBT_GLK_ST_FREE;
          armed[i] <= 1'b0;
          timer[i] <= {MBT_GLK_TIMER_W{1'b0}};
        end else if (alloc_here) begin
          state[i] <= MBT_GLK_ST_WAIT1;
          armed[i] <= 1'b0;
        end else begin
          case (state[i])
            MBT_GLK_ST_WAIT1: begin
              if (hit_here) begin
                state[i] <= MBT_GLK_ST_FREE;
              end else if (expire[i]) begin
                state[i] <= MBT_GLK_ST_PEND;
              end
            end
            MBT_GLK_ST_PEND: begin
              if (hit_here) begin
                state[i] <= MBT_GLK_ST_FREE;
              end else if (resend_here) begin
                state[i] <= MBT_GLK_ST_WAIT2;
              end
            end
            MBT_GLK_ST_WAIT2: begin
              if (hit_here) begin
                state[i] <= MBT_GLK_ST_ACKRS;
              end else if (expire[i]) begin
                state[i] <= MBT_GLK_ST_GONE;
              end
            end
            MBT_GLK_ST_ACKRS: begin
              if (hit_here) begin
                state[i] <= MBT_GLK_ST_FREE;
              end
            end
            default: begin
            end
          endcase

          // The timer is loaded with D in the cycle of the last byte and
          // expires D + 1 cycles later, so an ack taken on the port in the
          // deadline cycle reaches the table together with the expiry.
          if (arm_here) begin
            armed[i] <= 1'b1;
            timer[i] <= mbt_reg_cfg_ack_deadline;
          end else if (expire[i] || hit_here) begin
            armed[i] <= 1'b0;
          end else if (armed[i]) begin
            timer[i] <= timer[i] - 1'b1;
          end
        end
      end

      // frame as sent, lowered for good while the block is safe
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_seq[i]    <= {MBT_SEQ_W{1'b0}};
          entry_target[i] <= {MBT_VIEW_W{1'b0}};
          entry_flags[i]  <= {MBT_FLAGS_W{1'b0}};
          entry_sp[i]     <= {MBT_MA_W{1'b0}};
          entry_ref_ok[i] <= 1'b0;
        end else if (alloc_here) begin
          entry_seq[i]    <= mbt_glk_alloc_seq;
          entry_target[i] <= mbt_glk_alloc_target;
          entry_flags[i]  <= mbt_glk_alloc_flags;
          entry_sp[i]     <= mbt_glk_alloc_sp;
          entry_ref_ok[i] <= mbt_glk_alloc_ref_ok && !mbt_reg_cfg_load;
        end else begin
          if (mbt_glk_safe) begin
            entry_flags[i][MBT_FLG_SAFE] <= 1'b1;
            if (entry_sp[i] > mbt_glk_fallback) begin
              entry_sp[i] <= mbt_glk_fallback;
            end
          end
          if (mbt_reg_cfg_load) begin
            entry_ref_ok[i] <= 1'b0;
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
  wire [MBT_GLK_SLOTS-1:0] from_base;
  wire [MBT_GLK_SLOTS-1:0] pending_from_base;
  reg [MBT_GLK_SLOT_W-1:0] pick_from_base;
  reg [MBT_GLK_SLOT_W-1:0] pick_any;
  integer k;

  assign from_base = {MBT_GLK_SLOTS{1'b1}} << mbt_glk_next_slot;

  assign pending_from_base = pending_next & from_base;

  always @(*) begin
    pick_from_base = {MBT_GLK_SLOT_W{1'b0}};
    pick_any = {MBT_GLK_SLOT_W{1'b0}};
    for (k = MBT_GLK_SLOTS - 1; k >= 0; k = k - 1) begin
      if (pending_from_base[k]) begin
        pick_from_base = k[MBT_GLK_SLOT_W-1:0];
      end
      if (pending_next[k]) begin
        pick_any = k[MBT_GLK_SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_slot_q  <= {MBT_GLK_SLOT_W{1'b0}};
      rs_valid_q <= 1'b0;
    end else begin
      rs_slot_q  <= (|pending_from_base) ? pick_from_base : pick_any;
      rs_valid_q <= |pending_next;
    end
  end

  assign mbt_glk_rs_ready  = rs_valid_q && !(ack_hit && (ack_slot == rs_slot_q));
  assign mbt_glk_rs_seq    = entry_seq[rs_slot_q];
  assign mbt_glk_rs_target = entry_target[rs_slot_q];
  assign mbt_glk_rs_flags  = entry_flags[rs_slot_q];
  assign mbt_glk_rs_sp     = entry_sp[rs_slot_q];

endmodule
