// ============================================================================
// mbt_glk.v : generator command link
// ============================================================================

module mbt_glk #(
    parameter READBACK_ON = 1
) (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_ack_deadline,
    mbt_reg_cfg_loop_latency,
    mbt_reg_shd_rb_tol,
    mbt_reg_shd_rb_count,
    mbt_chk_safe,
    mbt_chk_fallback,
    mbt_chk_rec_valid,
    mbt_chk_rec,
    mbt_cmd_tvalid,
    mbt_cmd_tready,
    mbt_cmd_tdata,
    mbt_cmd_tlast,
    mbt_rb_tvalid,
    mbt_rb_tready,
    mbt_rb_tdata,
    mbt_rb_tuser,
    mbt_glk_cause,
    mbt_glk_commit_done,
    mbt_glk_seq_next,
    mbt_glk_frame_new,
    mbt_glk_frame_resend,
    mbt_glk_ack_late,
    mbt_glk_ack_unknown,
    mbt_glk_rb_mismatch,
    mbt_glk_evt_valid,
    mbt_glk_evt_code,
    mbt_glk_evt_seq,
    mbt_glk_evt_data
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
  input wire [MBT_LOOP_LAT_W-1:0] mbt_reg_cfg_loop_latency;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_rb_tol;
  input wire [MBT_GLK_RB_CNT_W-1:0] mbt_reg_shd_rb_count;
  input wire mbt_chk_safe;
  input wire [MBT_MA_W-1:0] mbt_chk_fallback;
  input wire mbt_chk_rec_valid;
  // Only SEQ, TARGET, FLAGS and MAFIN are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MBT_REC_W-1:0] mbt_chk_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire mbt_cmd_tvalid;
  input wire mbt_cmd_tready;
  output wire [7:0] mbt_cmd_tdata;
  output wire mbt_cmd_tlast;
  input wire mbt_rb_tvalid;
  output wire mbt_rb_tready;
  input wire [MBT_MA_W-1:0] mbt_rb_tdata;
  input wire [MBT_SEQ_W-1:0] mbt_rb_tuser;
  output reg [MBT_CAUSE_W-1:0] mbt_glk_cause;
  output reg mbt_glk_commit_done;
  output reg [MBT_SEQ_W-1:0] mbt_glk_seq_next;
  output wire mbt_glk_frame_new;
  output wire mbt_glk_frame_resend;
  output reg mbt_glk_ack_late;
  output reg mbt_glk_ack_unknown;
  output reg mbt_glk_rb_mismatch;
  output reg mbt_glk_evt_valid;
  output reg [MBT_EVT_CODE_W-1:0] mbt_glk_evt_code;
  output reg [MBT_SEQ_W-1:0] mbt_glk_evt_seq;
  output reg [MBT_EVT_DATA_W-1:0] mbt_glk_evt_data;

  localparam [MBT_FLAGS_W-1:0] SAFE_MASK = 1 << MBT_FLG_SAFE;
  localparam [MBT_FLAGS_W-1:0] RESEND_MASK = 1 << MBT_FLG_RESEND;

  // ==========================================================================
  // Record fields
  // ==========================================================================
  wire [       MBT_SEQ_W-1:0] rec_seq = mbt_chk_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W];
  wire [      MBT_VIEW_W-1:0] rec_target = mbt_chk_rec[MBT_REC_TARGET_LSB+:MBT_VIEW_W];
  wire [     MBT_FLAGS_W-1:0] rec_flags = mbt_chk_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W];
  wire [        MBT_MA_W-1:0] rec_sp = mbt_chk_rec[MBT_REC_MAFIN_LSB+:MBT_MA_W];

  // ==========================================================================
  // Active copies
  // ==========================================================================
  // The fallback is the checker's active copy, so that limiter, checker and
  // link switch to a new fallback in the same cycle.
  wire [        MBT_MA_W-1:0] fallback = mbt_chk_fallback;
  reg  [        MBT_MA_W-1:0] rb_tol;
  reg  [MBT_GLK_RB_CNT_W-1:0] rb_count;
  wire                        commit_in;
  wire                        load_now;

  assign commit_in = mbt_chk_rec_valid && rec_flags[MBT_FLG_COMMIT];
  assign load_now  = mbt_reg_cfg_load || commit_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_tol   <= {MBT_MA_W{1'b0}};
      rb_count <= {MBT_GLK_RB_CNT_W{1'b0}};
    end else if (load_now) begin
      rb_tol   <= mbt_reg_shd_rb_tol;
      rb_count <= mbt_reg_shd_rb_count;
    end
  end

  // ==========================================================================
  // Record intake
  // ==========================================================================
  reg  [MBT_GLK_RX_W-1:0] rx_count;
  reg  [   MBT_SEQ_W-1:0] newest_seq;
  wire [    MBT_MA_W-1:0] sp_in;
  wire [ MBT_FLAGS_W-1:0] flags_in;
  wire                    ref_ok_in;

  assign sp_in = (mbt_chk_safe && (rec_sp > fallback)) ? fallback : rec_sp;
  assign flags_in = (rec_flags & MBT_FLG_SENT_MASK & ~RESEND_MASK) | (mbt_chk_safe ? SAFE_MASK : {MBT_FLAGS_W{1'b0}});
  assign ref_ok_in = (rx_count >= {1'b0, mbt_reg_cfg_loop_latency});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_count            <= {MBT_GLK_RX_W{1'b0}};
      newest_seq          <= {MBT_SEQ_W{1'b0}};
      mbt_glk_seq_next    <= {MBT_SEQ_W{1'b0}};
      mbt_glk_commit_done <= 1'b0;
    end else begin
      mbt_glk_commit_done <= commit_in;
      if (mbt_reg_cfg_load) begin
        rx_count <= {MBT_GLK_RX_W{1'b0}};
      end else if (mbt_chk_rec_valid && (rx_count != MBT_GLK_RX_SAT)) begin
        rx_count <= rx_count + 1'b1;
      end
      if (mbt_chk_rec_valid) begin
        newest_seq       <= rec_seq;
        mbt_glk_seq_next <= rec_seq + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Record queue
  // ==========================================================================
  // Entries are lowered in place while the block is safe, so a clear never
  // releases a setpoint that was waiting at the safe entry.
  reg  [       MBT_SEQ_W-1:0] q_seq        [0:MBT_GLK_QDEPTH-1];
  reg  [      MBT_VIEW_W-1:0] q_target     [0:MBT_GLK_QDEPTH-1];
  reg  [     MBT_FLAGS_W-1:0] q_flags      [0:MBT_GLK_QDEPTH-1];
  reg  [        MBT_MA_W-1:0] q_sp         [0:MBT_GLK_QDEPTH-1];
  reg                         q_ref_ok     [0:MBT_GLK_QDEPTH-1];
  reg  [  MBT_GLK_QPTR_W-1:0] q_rd;
  reg  [  MBT_GLK_QPTR_W-1:0] q_wr;
  reg  [MBT_GLK_QCOUNT_W-1:0] q_count;
  wire                        q_push;
  wire                        q_drop;
  wire                        start_new;
  wire                        start_resend;
  wire                        tx_free;

  assign q_push = mbt_chk_rec_valid &&
      ((q_count != MBT_GLK_QDEPTH[MBT_GLK_QCOUNT_W-1:0]) || start_new);
  assign q_drop = mbt_chk_rec_valid && !q_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_rd    <= {MBT_GLK_QPTR_W{1'b0}};
      q_wr    <= {MBT_GLK_QPTR_W{1'b0}};
      q_count <= {MBT_GLK_QCOUNT_W{1'b0}};
    end else begin
      if (q_push) begin
        q_wr <= q_wr + 1'b1;
      end
      if (start_new) begin
        q_rd <= q_rd + 1'b1;
      end
      if (q_push && !start_new) begin
        q_count <= q_count + 1'b1;
      end else if (start_new && !q_push) begin
        q_count <= q_count - 1'b1;
      end
    end
  end

  genvar qi;
  generate
    for (qi = 0; qi < MBT_GLK_QDEPTH; qi = qi + 1) begin : g_queue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_seq[qi]    <= {MBT_SEQ_W{1'b0}};
          q_target[qi] <= {MBT_VIEW_W{1'b0}};
          q_flags[qi]  <= {MBT_FLAGS_W{1'b0}};
          q_sp[qi]     <= {MBT_MA_W{1'b0}};
          q_ref_ok[qi] <= 1'b0;
        end else if (q_push && (q_wr == qi)) begin
          q_seq[qi]    <= rec_seq;
          q_target[qi] <= rec_target;
          q_flags[qi]  <= flags_in;
          q_sp[qi]     <= sp_in;
          q_ref_ok[qi] <= ref_ok_in && !mbt_reg_cfg_load;
        end else begin
          if (mbt_chk_safe) begin
            q_flags[qi][MBT_FLG_SAFE] <= 1'b1;
            if (q_sp[qi] > fallback) begin
              q_sp[qi] <= fallback;
            end
          end
          if (mbt_reg_cfg_load) begin
            q_ref_ok[qi] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Frame start
  // ==========================================================================
  wire                      rs_ready;
  wire [     MBT_SEQ_W-1:0] rs_seq;
  wire [    MBT_VIEW_W-1:0] rs_target;
  wire [   MBT_FLAGS_W-1:0] rs_flags;
  wire [      MBT_MA_W-1:0] rs_sp;
  reg  [MBT_GLK_SLOT_W-1:0] next_new_slot;
  reg  [MBT_GLK_SLOT_W-1:0] tx_slot;
  reg                       tx_resend;
  wire                      tx_done;
  wire                      tx_first;
  wire [     MBT_SEQ_W-1:0] start_seq;
  wire [    MBT_VIEW_W-1:0] start_target;
  wire [   MBT_FLAGS_W-1:0] start_flags_src;
  wire [      MBT_MA_W-1:0] start_sp_src;
  wire [      MBT_MA_W-1:0] start_sp;
  wire [   MBT_FLAGS_W-1:0] start_flags;

  assign start_new = tx_free && (q_count != {MBT_GLK_QCOUNT_W{1'b0}});
  assign start_resend = tx_free && (q_count == {MBT_GLK_QCOUNT_W{1'b0}}) && rs_ready;

  assign start_seq = start_new ? q_seq[q_rd] : rs_seq;
  assign start_target = start_new ? q_target[q_rd] : rs_target;
  assign start_flags_src = start_new ? q_flags[q_rd] : rs_flags;
  assign start_sp_src = start_new ? q_sp[q_rd] : rs_sp;

  assign start_sp = (mbt_chk_safe && (start_sp_src > fallback)) ? fallback : start_sp_src;
  assign start_flags = start_flags_src | (mbt_chk_safe ? SAFE_MASK : {MBT_FLAGS_W{1'b0}}) |
      (start_resend ? RESEND_MASK : {MBT_FLAGS_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_new_slot <= {MBT_GLK_SLOT_W{1'b0}};
      tx_slot       <= {MBT_GLK_SLOT_W{1'b0}};
      tx_resend     <= 1'b0;
    end else begin
      if (start_new) begin
        next_new_slot <= start_seq[MBT_GLK_SLOT_W-1:0] + 1'b1;
      end
      if (start_new || start_resend) begin
        tx_slot   <= start_seq[MBT_GLK_SLOT_W-1:0];
        tx_resend <= start_resend;
      end
    end
  end

  mbt_glk_tx u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .mbt_glk_tx_load (start_new || start_resend),
      .mbt_glk_tx_word0({start_flags, start_seq}),
      .mbt_glk_tx_word1(start_target),
      .mbt_glk_tx_word2({16'h0000, start_sp}),
      .mbt_glk_tx_free (tx_free),
      .mbt_glk_tx_done (tx_done),
      .mbt_glk_tx_first(tx_first),
      .mbt_cmd_tvalid  (mbt_cmd_tvalid),
      .mbt_cmd_tready  (mbt_cmd_tready),
      .mbt_cmd_tdata   (mbt_cmd_tdata),
      .mbt_cmd_tlast   (mbt_cmd_tlast)
  );

  // ==========================================================================
  // Readback input
  // ==========================================================================
  reg                 ack_valid_s1;
  reg [MBT_SEQ_W-1:0] ack_seq_s1;
  reg [ MBT_MA_W-1:0] ack_meas_s1;

  // Ready follows the synchronized reset, which is a flop, so a word offered
  // in the first cycle after reset is taken in that cycle.
  assign mbt_rb_tready = rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_s1 <= 1'b0;
      ack_seq_s1   <= {MBT_SEQ_W{1'b0}};
      ack_meas_s1  <= {MBT_MA_W{1'b0}};
    end else begin
      ack_valid_s1 <= mbt_rb_tvalid && mbt_rb_tready;
      if (mbt_rb_tvalid && mbt_rb_tready) begin
        ack_seq_s1  <= mbt_rb_tuser;
        ack_meas_s1 <= mbt_rb_tdata;
      end
    end
  end

  // ==========================================================================
  // Ack table
  // ==========================================================================
  wire ack_first_s1;
  wire ack_ref_ok_s1;
  wire ack_late_s1;
  wire ack_unknown_s1;
  wire table_overflow;
  wire give_up;

  mbt_glk_acktab u_acktab (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_reg_cfg_load        (mbt_reg_cfg_load),
      .mbt_reg_cfg_ack_deadline(mbt_reg_cfg_ack_deadline),
      .mbt_glk_safe            (mbt_chk_safe),
      .mbt_glk_fallback        (fallback),
      .mbt_glk_next_slot       (next_new_slot),
      .mbt_glk_alloc           (start_new),
      .mbt_glk_alloc_seq       (start_seq),
      .mbt_glk_alloc_target    (start_target),
      .mbt_glk_alloc_flags     (start_flags),
      .mbt_glk_alloc_sp        (start_sp),
      .mbt_glk_alloc_ref_ok    (q_ref_ok[q_rd]),
      .mbt_glk_rs_start        (start_resend),
      .mbt_glk_rs_ready        (rs_ready),
      .mbt_glk_rs_seq          (rs_seq),
      .mbt_glk_rs_target       (rs_target),
      .mbt_glk_rs_flags        (rs_flags),
      .mbt_glk_rs_sp           (rs_sp),
      .mbt_glk_tx_done         (tx_done),
      .mbt_glk_tx_slot         (tx_slot),
      .mbt_glk_tx_resend       (tx_resend),
      .mbt_glk_ack_valid_s1    (ack_valid_s1),
      .mbt_glk_ack_seq_s1      (ack_seq_s1),
      .mbt_glk_ack_first_s1    (ack_first_s1),
      .mbt_glk_ack_ref_ok_s1   (ack_ref_ok_s1),
      .mbt_glk_ack_late_s1     (ack_late_s1),
      .mbt_glk_ack_unknown_s1  (ack_unknown_s1),
      .mbt_glk_overflow        (table_overflow),
      .mbt_glk_give_up         (give_up)
  );

  // ==========================================================================
  // Readback monitor
  // ==========================================================================
  wire rb_trip_s3;
  wire rb_bad_s3;

  generate
    if (READBACK_ON != 0) begin : g_rbmon
      wire [MBT_GLK_HIST_AW-1:0] hist_seq;

      assign hist_seq = start_new ? start_seq[MBT_GLK_HIST_AW-1:0] : rec_seq[MBT_GLK_HIST_AW-1:0];

      mbt_glk_rbmon u_rbmon (
          .clk                     (clk),
          .rst_n                   (rst_n),
          .mbt_reg_cfg_load        (mbt_reg_cfg_load),
          .mbt_reg_cfg_loop_latency(mbt_reg_cfg_loop_latency),
          .mbt_glk_rb_tol          (rb_tol),
          .mbt_glk_rb_count        (rb_count),
          .mbt_glk_newest_seq      (newest_seq),
          .mbt_glk_hist_we         (start_new || q_drop),
          .mbt_glk_hist_seq        (hist_seq),
          .mbt_glk_hist_sp         (start_new ? start_sp : sp_in),
          .mbt_glk_word_valid_s1   (ack_first_s1),
          .mbt_glk_word_seq_s1     (ack_seq_s1),
          .mbt_glk_word_meas_s1    (ack_meas_s1),
          .mbt_glk_word_ref_ok_s1  (ack_ref_ok_s1),
          .mbt_glk_rb_bad_s3       (rb_bad_s3),
          .mbt_glk_rb_trip_s3      (rb_trip_s3)
      );
    end else begin : g_no_rbmon
      // Read only by the monitor
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_rb = |{rb_tol, rb_count, newest_seq, ack_meas_s1, ack_ref_ok_s1, ack_first_s1};
      /* verilator lint_on UNUSEDSIGNAL */
      assign rb_bad_s3  = 1'b0;
      assign rb_trip_s3 = 1'b0;
    end
  endgenerate

  // ==========================================================================
  // Causes
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_cause <= {MBT_CAUSE_W{1'b0}};
    end else begin
      mbt_glk_cause                     <= {MBT_CAUSE_W{1'b0}};
      mbt_glk_cause[MBT_CAUSE_OVERFLOW] <= q_drop || table_overflow;
      mbt_glk_cause[MBT_CAUSE_ACK]      <= give_up;
      mbt_glk_cause[MBT_CAUSE_READBACK] <= rb_trip_s3;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // An ack event leaves in the cycle after it is found. A resend event waits
  // in its own register for a cycle without an ack event.
  reg                  rs_evt_pending;
  reg  [MBT_SEQ_W-1:0] rs_evt_seq;
  wire                 ack_evt;

  assign ack_evt = ack_late_s1 || ack_unknown_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_evt_pending <= 1'b0;
      rs_evt_seq     <= {MBT_SEQ_W{1'b0}};
    end else if (start_resend) begin
      rs_evt_pending <= 1'b1;
      rs_evt_seq     <= rs_seq;
    end else if (!ack_evt) begin
      rs_evt_pending <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_evt_valid <= 1'b0;
      mbt_glk_evt_code  <= MBT_EVT_NONE;
      mbt_glk_evt_seq   <= {MBT_SEQ_W{1'b0}};
      mbt_glk_evt_data  <= {MBT_EVT_DATA_W{1'b0}};
    end else begin
      mbt_glk_evt_valid <= ack_evt || rs_evt_pending;
      if (ack_evt) begin
        mbt_glk_evt_code <= ack_late_s1 ? MBT_EVT_ACK_LATE : MBT_EVT_ACK_UNKNOWN;
        mbt_glk_evt_seq  <= ack_seq_s1;
        mbt_glk_evt_data <= {16'h0000, ack_seq_s1};
      end else if (rs_evt_pending) begin
        mbt_glk_evt_code <= MBT_EVT_RESEND;
        mbt_glk_evt_seq  <= rs_evt_seq;
        mbt_glk_evt_data <= {16'h0000, rs_evt_seq};
      end
    end
  end

  // ==========================================================================
  // Statistics facts
  // ==========================================================================
  // A frame counts when its first byte is transferred. The ack and readback
  // strobes are registered like the events and the cause they go with.
  assign mbt_glk_frame_new    = tx_first && !tx_resend;
  assign mbt_glk_frame_resend = tx_first && tx_resend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_ack_late    <= 1'b0;
      mbt_glk_ack_unknown <= 1'b0;
      mbt_glk_rb_mismatch <= 1'b0;
    end else begin
      mbt_glk_ack_late    <= ack_late_s1;
      mbt_glk_ack_unknown <= ack_unknown_s1;
      mbt_glk_rb_mismatch <= rb_bad_s3;
    end
  end

endmodule
