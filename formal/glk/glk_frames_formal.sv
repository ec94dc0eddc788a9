// ============================================================================
// glk_frames_formal.sv : proof harness, frame order and latency
// ============================================================================

module glk_frames_formal #(
    parameter LATENCY = 0
) (
    clk,
    rec_valid,
    rec_free,
    tready,
    safe,
    cfg_load,
    chk_fallback,
    deadline,
    loop_latency,
    rb_tvalid,
    rb_tdata,
    rb_tuser,
    watch
);

  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"

  localparam QD = MBT_GLK_QDEPTH;
  localparam SLOTS = MBT_GLK_SLOTS;
  localparam [MBT_FLAGS_W-1:0] SAFE_MASK = 1 << MBT_FLG_SAFE;
  localparam [MBT_FLAGS_W-1:0] RESEND_MASK = 1 << MBT_FLG_RESEND;
  localparam GAP = 20;
  localparam AGE_W = 6;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle, apart from the sequence field of the
  // record, which counts records from a free start, and the static deadline
  // and the watched table entry, which hold a free value. The latency task
  // holds ready high and spaces records by 20 cycles, the closest that the
  // join can emit views in the minimum build.
  input wire clk;
  input wire rec_valid;
  input wire [MBT_REC_W-1:0] rec_free;
  input wire tready;
  input wire safe;
  input wire cfg_load;
  input wire [MBT_MA_W-1:0] chk_fallback;
  input wire [MBT_DEADLINE_W-1:0] deadline;
  input wire [MBT_LOOP_LAT_W-1:0] loop_latency;
  input wire rb_tvalid;
  input wire [MBT_MA_W-1:0] rb_tdata;
  input wire [MBT_SEQ_W-1:0] rb_tuser;
  input wire [MBT_GLK_SLOT_W-1:0] watch;

  reg                 first_cycle = 1'b1;
  wire                rst_n = !first_cycle;
  reg [MBT_SEQ_W-1:0] rec_seq;
  reg [    AGE_W-1:0] since_rec;

  // the sequence count starts anywhere, so it has no reset
  always @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rec_valid) rec_seq <= rec_seq + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_rec <= GAP[AGE_W-1:0];
    end else begin
      if (rec_valid) since_rec <= 1;
      else if (since_rec < GAP) since_rec <= since_rec + 1'b1;
    end
  end

  always @(*) begin
    if (LATENCY != 0) begin
      assume (tready);
      if (rec_valid) assume (since_rec >= GAP);
    end
  end

  reg [MBT_REC_W-1:0] rec;
  always @(*) begin
    rec = rec_free;
    rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W] = rec_seq;
  end

  wire [ MBT_VIEW_W-1:0] rec_target = rec[MBT_REC_TARGET_LSB+:MBT_VIEW_W];
  wire [MBT_FLAGS_W-1:0] rec_flags = rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W];
  wire [   MBT_MA_W-1:0] rec_sp = rec[MBT_REC_MAFIN_LSB+:MBT_MA_W];

  // ==========================================================================
  // Link
  // ==========================================================================
  wire                   cmd_tvalid;
  wire [            7:0] cmd_tdata;
  wire                   cmd_tlast;
  wire                   rb_tready;
  wire [MBT_CAUSE_W-1:0] cause;
  wire                   commit_done;
  wire [  MBT_SEQ_W-1:0] seq_next;
  wire                   evt_valid;
  wire [            7:0] evt_code;
  wire [  MBT_SEQ_W-1:0] evt_seq;
  wire [           31:0] evt_data;

  mbt_glk #(
      .READBACK_ON(0)
  ) u_glk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_reg_cfg_load        (cfg_load),
      .mbt_reg_cfg_ack_deadline(deadline),
      .mbt_reg_cfg_loop_latency(loop_latency),
      .mbt_reg_shd_rb_tol      (16'd16),
      .mbt_reg_shd_rb_count    (8'd2),
      .mbt_chk_safe            (safe),
      .mbt_chk_fallback        (chk_fallback),
      .mbt_chk_rec_valid       (rec_valid),
      .mbt_chk_rec             (rec),
      .mbt_cmd_tvalid          (cmd_tvalid),
      .mbt_cmd_tready          (tready),
      .mbt_cmd_tdata           (cmd_tdata),
      .mbt_cmd_tlast           (cmd_tlast),
      .mbt_rb_tvalid           (rb_tvalid),
      .mbt_rb_tready           (rb_tready),
      .mbt_rb_tdata            (rb_tdata),
      .mbt_rb_tuser            (rb_tuser),
      .mbt_glk_cause           (cause),
      .mbt_glk_commit_done     (commit_done),
      .mbt_glk_seq_next        (seq_next),
      .mbt_glk_evt_valid       (evt_valid),
      .mbt_glk_evt_code        (evt_code),
      .mbt_glk_evt_seq         (evt_seq),
      .mbt_glk_evt_data        (evt_data)
  );

  // Frame starts are taken from the link, which chooses them. What each one
  // carries, and when one must start, is checked against the model below.
  wire                 start_new = u_glk.mbt_glk_start_new;
  wire                 start_resend = u_glk.mbt_glk_start_resend;
  wire [MBT_SEQ_W-1:0] resend_seq = u_glk.mbt_glk_rs_seq;
  wire [          3:0] resend_slot = resend_seq[3:0];
  wire                 transfer = cmd_tvalid && tready;
  wire                 link_free = !cmd_tvalid || (transfer && cmd_tlast);

  // ==========================================================================
  // Reference model of the queue, the frames sent and the link
  // ==========================================================================
  // The active fallback is the checker's, free in every cycle
  wire [MBT_MA_W-1:0] m_fallback = chk_fallback;

  // queue
  reg  [   MBT_SEQ_W-1:0] m_q_seq     [0:QD-1];
  reg  [  MBT_VIEW_W-1:0] m_q_target  [0:QD-1];
  reg  [ MBT_FLAGS_W-1:0] m_q_flags   [0:QD-1];
  reg  [    MBT_MA_W-1:0] m_q_sp      [0:QD-1];
  reg  [     AGE_W-1:0] m_q_age     [0:QD-1];
  reg  [             1:0] m_rd;
  reg  [             1:0] m_wr;
  reg  [             2:0] m_count;
  wire                    m_push = rec_valid && (m_count != QD || start_new);
  wire                    m_drop = rec_valid && !m_push;
  reg                     m_drop_last;

  // frames sent, by table entry
  reg                     m_sent_valid  [0:SLOTS-1];
  reg  [   MBT_SEQ_W-1:0] m_sent_seq    [0:SLOTS-1];
  reg  [  MBT_VIEW_W-1:0] m_sent_target [0:SLOTS-1];
  reg  [ MBT_FLAGS_W-1:0] m_sent_flags  [0:SLOTS-1];
  reg  [    MBT_MA_W-1:0] m_sent_sp     [0:SLOTS-1];

  // frame on the link
  reg                     m_busy;
  reg  [             3:0] m_byte;
  reg  [            95:0] m_frame;

  // the frame a start forms
  wire [   MBT_SEQ_W-1:0] head_seq = m_q_seq[m_rd];
  wire [  MBT_VIEW_W-1:0] head_target = m_q_target[m_rd];
  wire [ MBT_FLAGS_W-1:0] head_flags = m_q_flags[m_rd];
  wire [    MBT_MA_W-1:0] head_sp = m_q_sp[m_rd];
  wire [    MBT_MA_W-1:0] new_sp = (safe && head_sp > m_fallback) ? m_fallback : head_sp;
  wire [ MBT_FLAGS_W-1:0] new_flags = head_flags | (safe ? SAFE_MASK : 16'd0);
  wire [    MBT_MA_W-1:0] old_sp = m_sent_sp[resend_slot];
  wire [    MBT_MA_W-1:0] resend_sp = (safe && old_sp > m_fallback) ? m_fallback : old_sp;
  wire [ MBT_FLAGS_W-1:0] resend_flags = m_sent_flags[resend_slot] | RESEND_MASK |
      (safe ? SAFE_MASK : 16'd0);

  // a record as it enters the queue
  wire [    MBT_MA_W-1:0] in_sp = (safe && rec_sp > m_fallback) ? m_fallback : rec_sp;
  wire [ MBT_FLAGS_W-1:0] in_flags = (rec_flags & MBT_FLG_SENT_MASK & ~RESEND_MASK) |
      (safe ? SAFE_MASK : 16'd0);

  wire [   MBT_SEQ_W-1:0] new_slot_seq = head_seq;
  wire [             3:0] new_slot = new_slot_seq[3:0];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_rd        <= 2'd0;
      m_wr        <= 2'd0;
      m_count     <= 3'd0;
      m_drop_last <= 1'b0;
      m_busy      <= 1'b0;
      m_byte      <= 4'd0;
      m_frame     <= 96'd0;
      for (i = 0; i < QD; i = i + 1) begin
        m_q_seq[i]    <= {MBT_SEQ_W{1'b0}};
        m_q_target[i] <= {MBT_VIEW_W{1'b0}};
        m_q_flags[i]  <= {MBT_FLAGS_W{1'b0}};
        m_q_sp[i]     <= {MBT_MA_W{1'b0}};
        m_q_age[i]    <= {AGE_W{1'b0}};
      end
      for (i = 0; i < SLOTS; i = i + 1) begin
        m_sent_valid[i]  <= 1'b0;
        m_sent_seq[i]    <= {MBT_SEQ_W{1'b0}};
        m_sent_target[i] <= {MBT_VIEW_W{1'b0}};
        m_sent_flags[i]  <= {MBT_FLAGS_W{1'b0}};
        m_sent_sp[i]     <= {MBT_MA_W{1'b0}};
      end
    end else begin
      m_drop_last <= m_drop;

      // queue, lowered in place while safe
      for (i = 0; i < QD; i = i + 1) begin
        if (m_q_age[i] != {AGE_W{1'b1}}) m_q_age[i] <= m_q_age[i] + 1'b1;
        if (m_push && m_wr == i) begin
          m_q_seq[i]    <= rec_seq;
          m_q_target[i] <= rec_target;
          m_q_flags[i]  <= in_flags;
          m_q_sp[i]     <= in_sp;
          m_q_age[i]    <= 1;
        end else if (safe) begin
          m_q_flags[i] <= m_q_flags[i] | SAFE_MASK;
          if (m_q_sp[i] > m_fallback) m_q_sp[i] <= m_fallback;
        end
      end
      if (m_push) m_wr <= m_wr + 1'b1;
      if (start_new) m_rd <= m_rd + 1'b1;
      m_count <= m_count + (m_push ? 3'd1 : 3'd0) - (start_new ? 3'd1 : 3'd0);

      // frames sent, lowered in place while safe
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (start_new && new_slot == i) begin
          m_sent_valid[i]  <= 1'b1;
          m_sent_seq[i]    <= head_seq;
          m_sent_target[i] <= head_target;
          m_sent_flags[i]  <= new_flags;
          m_sent_sp[i]     <= new_sp;
        end else if (safe) begin
          m_sent_flags[i] <= m_sent_flags[i] | SAFE_MASK;
          if (m_sent_sp[i] > m_fallback) m_sent_sp[i] <= m_fallback;
        end
      end

      // frame on the link
      if (start_new) begin
        m_busy  <= 1'b1;
        m_byte  <= 4'd0;
        m_frame <= {16'h0000, new_sp, head_target, new_flags, head_seq};
      end else if (start_resend) begin
        m_busy  <= 1'b1;
        m_byte  <= 4'd0;
        m_frame <= {16'h0000, resend_sp, m_sent_target[resend_slot], resend_flags, resend_seq};
      end else if (transfer) begin
        if (m_byte == 4'd15) m_busy <= 1'b0;
        m_byte <= m_byte + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [7:0] m_data = m_frame[{m_byte, 3'b000}+:8];

  always @(posedge clk) begin
    if (rst_n) begin
      // a frame starts only on a free link, a record never waits for a
      // resend, and a resend starts only with the queue empty
      if (start_new || start_resend) assert (link_free);
      assert (!(start_new && start_resend));
      if (link_free && m_count != 3'd0) assert (start_new);
      if (start_new) assert (m_count != 3'd0);
      if (start_resend) assert (m_count == 3'd0);

      // a resend repeats a frame sent before under its sequence number
      if (start_resend) begin
        assert (m_sent_valid[resend_slot]);
        assert (m_sent_seq[resend_slot] == resend_seq);
      end

      // the stream carries the model's frame, sixteen bytes, payload exact;
      // the CRC bytes come from a free step and are left to simulation
      assert (cmd_tvalid == m_busy);
      if (m_busy) assert (cmd_tlast == (m_byte == 4'd15));
      if (!m_busy) assert (!cmd_tlast);
      if (m_busy && m_byte < 4'd12) assert (cmd_tdata == m_data);

      // a record that does not fit is reported
      if (m_drop_last) assert (cause[MBT_CAUSE_OVERFLOW]);

      if (LATENCY != 0) begin
        // record to first byte within the busy-link figure
        if (start_new) assert (m_q_age[m_rd] < MBT_GLK_LAT_BUSY);
        assert (m_count <= 3'd1);
        if (m_count != 3'd0) begin
          assert (m_q_age[m_rd] == since_rec);
          if (m_busy) assert (m_q_age[m_rd] <= m_byte + 1'b1);
          else assert (m_q_age[m_rd] == 1);
        end
      end
    end
  end

  // ==========================================================================
  // Watched ack table entry
  // ==========================================================================
  // One entry, chosen freely and held, follows the states, deadlines and
  // acks of the specification. The entries are alike, so the proof covers
  // all sixteen. The deadline is static and held too.
  reg  [MBT_GLK_SLOT_W-1:0] watch_q;
  reg  [MBT_DEADLINE_W-1:0] deadline_q;

  always @(posedge clk) begin
    watch_q    <= watch;
    deadline_q <= deadline;
  end

  always @(*) begin
    if (!first_cycle) begin
      assume (watch == watch_q);
      assume (deadline == deadline_q);
    end
  end

  reg  [  MBT_GLK_ST_W-1:0] w_state;
  reg                       w_armed;
  reg  [MBT_DEADLINE_W-1:0] w_timer;
  reg                       ack_valid_d;
  reg  [     MBT_SEQ_W-1:0] ack_seq_d;
  reg                       w_give_up_last;
  reg                       w_evict_last;

  wire w_hit = ack_valid_d && (w_state != MBT_GLK_ST_FREE) &&
      (ack_seq_d[MBT_GLK_SLOT_W-1:0] == watch) && (m_sent_seq[watch] == ack_seq_d);
  wire w_expire = w_armed && (w_timer == {MBT_DEADLINE_W{1'b0}});
  wire w_alloc = start_new && (new_slot == watch);
  wire w_resend = start_resend && (resend_slot == watch);
  wire w_last = transfer && cmd_tlast && (m_frame[MBT_GLK_SLOT_W-1:0] == watch);
  wire w_last_resend = m_frame[MBT_SEQ_W+MBT_FLG_RESEND];
  wire w_arm = !w_hit && w_last && (w_last_resend ? (w_state == MBT_GLK_ST_WAIT2) :
                                                    (w_state == MBT_GLK_ST_WAIT1));
  reg  [MBT_GLK_ST_W-1:0] w_after;

  // state after this cycle's ack and expiry
  always @(*) begin
    w_after = w_state;
    if (w_hit) begin
      case (w_state)
        MBT_GLK_ST_WAIT2: w_after = MBT_GLK_ST_ACKRS;
        MBT_GLK_ST_GONE:  w_after = MBT_GLK_ST_GONE;
        default:          w_after = MBT_GLK_ST_FREE;
      endcase
    end else if (w_expire) begin
      if (w_state == MBT_GLK_ST_WAIT1) w_after = MBT_GLK_ST_PEND;
      if (w_state == MBT_GLK_ST_WAIT2) w_after = MBT_GLK_ST_GONE;
    end
  end

  wire w_give_up = w_expire && !w_hit && (w_state == MBT_GLK_ST_WAIT2);
  wire w_evict = w_alloc && ((w_after == MBT_GLK_ST_WAIT1) || (w_after == MBT_GLK_ST_PEND) ||
                             (w_after == MBT_GLK_ST_WAIT2));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_state        <= MBT_GLK_ST_FREE;
      w_armed        <= 1'b0;
      w_timer        <= {MBT_DEADLINE_W{1'b0}};
      ack_valid_d    <= 1'b0;
      ack_seq_d      <= {MBT_SEQ_W{1'b0}};
      w_give_up_last <= 1'b0;
      w_evict_last   <= 1'b0;
    end else begin
      ack_valid_d    <= rb_tvalid;
      if (rb_tvalid) ack_seq_d <= rb_tuser;
      w_give_up_last <= w_give_up;
      w_evict_last   <= w_evict;
      if (w_alloc) begin
        w_state <= MBT_GLK_ST_WAIT1;
        w_armed <= 1'b0;
      end else begin
        w_state <= (w_after == MBT_GLK_ST_PEND && w_state == MBT_GLK_ST_PEND && w_resend) ?
            MBT_GLK_ST_WAIT2 : w_after;
        if (w_arm) begin
          w_armed <= 1'b1;
          w_timer <= deadline;
        end else if (w_expire || w_hit) begin
          w_armed <= 1'b0;
        end else if (w_armed) begin
          w_timer <= w_timer - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // the resend's deadline expiring without its ack is in the link's
      // causes in the next cycle, and so is a new frame evicting one
      if (w_give_up_last) assert (cause[MBT_CAUSE_ACK]);
      if (w_evict_last) assert (cause[MBT_CAUSE_OVERFLOW]);

      // a resend starts only for a pending frame whose ack is not just in
      if (w_resend) assert (w_state == MBT_GLK_ST_PEND && !w_hit);

      // invariants of the watched entry
      assert (u_glk.u_acktab.mbt_glk_state[watch] == w_state);
      assert (u_glk.u_acktab.mbt_glk_armed[watch] == w_armed);
      if (w_armed) assert (u_glk.u_acktab.mbt_glk_timer[watch] == w_timer);
      assert (w_state <= MBT_GLK_ST_GONE);
      if (w_armed) assert (w_state == MBT_GLK_ST_WAIT1 || w_state == MBT_GLK_ST_WAIT2);
      if ((w_state == MBT_GLK_ST_WAIT1 || w_state == MBT_GLK_ST_WAIT2) && !w_armed) begin
        assert (m_busy && m_frame[MBT_GLK_SLOT_W-1:0] == watch);
        assert (w_last_resend == (w_state == MBT_GLK_ST_WAIT2));
      end
      if (m_busy && m_frame[MBT_GLK_SLOT_W-1:0] == watch) begin
        assert (!w_armed);
        if (w_last_resend) assert (w_state == MBT_GLK_ST_WAIT2 || w_state == MBT_GLK_ST_ACKRS ||
                                   w_state == MBT_GLK_ST_FREE);
        else assert (w_state == MBT_GLK_ST_WAIT1 || w_state == MBT_GLK_ST_FREE);
      end
      assert (u_glk.mbt_glk_ack_valid_s1 == ack_valid_d);
      if (ack_valid_d) assert (u_glk.mbt_glk_ack_seq_s1 == ack_seq_d);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The model against the state of the link: queue pointers and entries, the
  // ack table entries and the resend pick, the serializer and the active
  // fallback.
  always @(posedge clk) begin
    if (rst_n) begin
      assert (m_count <= QD);
      assert (m_wr == m_rd + m_count[1:0]);
      assert (u_glk.mbt_glk_q_rd == m_rd);
      assert (u_glk.mbt_glk_q_wr == m_wr);
      assert (u_glk.mbt_glk_q_count == m_count);
      assert (u_glk.mbt_glk_fallback == m_fallback);
      for (i = 0; i < QD; i = i + 1) begin
        assert (u_glk.mbt_glk_q_seq[i] == m_q_seq[i]);
        assert (u_glk.mbt_glk_q_target[i] == m_q_target[i]);
        assert (u_glk.mbt_glk_q_flags[i] == m_q_flags[i]);
        assert (u_glk.mbt_glk_q_sp[i] == m_q_sp[i]);
        assert ((m_q_flags[i] & ~MBT_FLG_SENT_MASK) == 0 && !m_q_flags[i][MBT_FLG_RESEND]);
      end
      for (i = 0; i < SLOTS; i = i + 1) begin
        assert (u_glk.u_acktab.mbt_glk_entry_seq[i] == m_sent_seq[i]);
        assert (u_glk.u_acktab.mbt_glk_entry_target[i] == m_sent_target[i]);
        assert (u_glk.u_acktab.mbt_glk_entry_flags[i] == m_sent_flags[i]);
        assert (u_glk.u_acktab.mbt_glk_entry_sp[i] == m_sent_sp[i]);
        if (u_glk.u_acktab.mbt_glk_state[i] != MBT_GLK_ST_FREE) assert (m_sent_valid[i]);
        if (m_sent_valid[i]) assert (m_sent_seq[i][3:0] == i);
        assert ((m_sent_flags[i] & ~MBT_FLG_SENT_MASK) == 0 && !m_sent_flags[i][MBT_FLG_RESEND]);
      end
      if (u_glk.u_acktab.mbt_glk_rs_valid_q) assert (m_sent_valid[u_glk.u_acktab.mbt_glk_rs_slot_q]);
      if (m_busy) begin
        assert (u_glk.u_tx.mbt_glk_payload == m_frame);
        assert (u_glk.u_tx.mbt_glk_byte_idx == m_byte);
        assert (u_glk.mbt_glk_tx_slot == m_frame[MBT_GLK_SLOT_W-1:0]);
        assert (u_glk.mbt_glk_tx_resend == m_frame[MBT_SEQ_W+MBT_FLG_RESEND]);
      end
    end
  end

`ifdef LOWERED_PROOF
  // ==========================================================================
  // Safe lowering kept for good
  // ==========================================================================
  // Each queue entry and each ack table entry has a bound, all ones when it
  // is written outside safe state, lowered to the fallback of every safe
  // cycle since. An entry stays at or below its bound whatever the fallback
  // and the safe state do later, and a frame carries at most the bound of
  // its entry and, when it starts in a safe cycle, that cycle's fallback.
  localparam [MBT_MA_W-1:0] NO_BOUND = {MBT_MA_W{1'b1}};

  function automatic [MBT_MA_W-1:0] lower(input [MBT_MA_W-1:0] a, input [MBT_MA_W-1:0] b);
    lower = (a < b) ? a : b;
  endfunction

  reg  [MBT_MA_W-1:0] q_bound       [0:QD-1];
  reg  [MBT_MA_W-1:0] sent_bound    [0:SLOTS-1];
  reg  [MBT_MA_W-1:0] frame_bound;
  reg  [MBT_MA_W-1:0] frame_fallback;
  reg                 frame_safe;

  wire [MBT_MA_W-1:0] safe_bound = safe ? m_fallback : NO_BOUND;
  wire [MBT_MA_W-1:0] head_bound = lower(q_bound[m_rd], safe_bound);
  wire [MBT_MA_W-1:0] resend_bound = lower(sent_bound[resend_slot], safe_bound);
  wire [MBT_MA_W-1:0] frame_sp = u_glk.u_tx.mbt_glk_payload[64+:MBT_MA_W];
  wire                frame_flag = u_glk.u_tx.mbt_glk_payload[MBT_SEQ_W+MBT_FLG_SAFE];

  always @(posedge clk) begin
    for (i = 0; i < QD; i = i + 1) begin
      if (m_push && m_wr == i) q_bound[i] <= safe_bound;
      else q_bound[i] <= lower(q_bound[i], safe_bound);
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (start_new && new_slot == i) sent_bound[i] <= head_bound;
      else sent_bound[i] <= lower(sent_bound[i], safe_bound);
    end
    if (start_new || start_resend) begin
      frame_bound    <= start_new ? head_bound : resend_bound;
      frame_fallback <= m_fallback;
      frame_safe     <= safe;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (i = 0; i < QD; i = i + 1) assert (u_glk.mbt_glk_q_sp[i] <= q_bound[i]);
      for (i = 0; i < SLOTS; i = i + 1) assert (u_glk.u_acktab.mbt_glk_entry_sp[i] <= sent_bound[i]);
      if (m_busy) begin
        assert (frame_sp <= frame_bound);
        if (frame_safe) assert (frame_sp <= frame_fallback && frame_flag);
      end
    end
  end
`endif

endmodule
