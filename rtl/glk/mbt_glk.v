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
    mbt_glk_frame_new_offer,
    mbt_glk_resend_offer,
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
  output wire [MBT_GLK_BYTE_W-1:0] mbt_cmd_tdata;
  output wire mbt_cmd_tlast;
  input wire mbt_rb_tvalid;
  output wire mbt_rb_tready;
  input wire [MBT_MA_W-1:0] mbt_rb_tdata;
  input wire [MBT_SEQ_W-1:0] mbt_rb_tuser;
  output reg [MBT_CAUSE_W-1:0] mbt_glk_cause;
  output reg mbt_glk_commit_done;
  output reg [MBT_SEQ_W-1:0] mbt_glk_seq_next;
  output wire mbt_glk_frame_new_offer;
  output wire mbt_glk_resend_offer;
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
  wire [MBT_SEQ_W-1:0] mbt_glk_rec_seq = mbt_chk_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W];
  wire [MBT_VIEW_W-1:0] mbt_glk_rec_target = mbt_chk_rec[MBT_REC_TARGET_LSB+:MBT_VIEW_W];
  wire [MBT_FLAGS_W-1:0] mbt_glk_rec_flags = mbt_chk_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W];
  wire [MBT_MA_W-1:0] mbt_glk_rec_sp = mbt_chk_rec[MBT_REC_MAFIN_LSB+:MBT_MA_W];

  // ==========================================================================
  // Active copies
  // ==========================================================================
  // The fallback is the checker's active copy, so that limiter, checker and
  // link switch to a new fallback in the same cycle.
  wire [MBT_MA_W-1:0] mbt_glk_fallback = mbt_chk_fallback;
  reg [MBT_MA_W-1:0] mbt_glk_rb_tol;
  reg [MBT_GLK_RB_CNT_W-1:0] mbt_glk_rb_count;
  wire mbt_glk_commit_in;
  wire mbt_glk_load_now;

  assign mbt_glk_commit_in = mbt_chk_rec_valid && mbt_glk_rec_flags[MBT_FLG_COMMIT];
  assign mbt_glk_load_now  = mbt_reg_cfg_load || mbt_glk_commit_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_rb_tol   <= {MBT_MA_W{1'b0}};
      mbt_glk_rb_count <= {MBT_GLK_RB_CNT_W{1'b0}};
    end else if (mbt_glk_load_now) begin
      mbt_glk_rb_tol   <= mbt_reg_shd_rb_tol;
      mbt_glk_rb_count <= mbt_reg_shd_rb_count;
    end
  end

  // ==========================================================================
  // Record intake
  // ==========================================================================
  reg [MBT_GLK_RX_W-1:0] mbt_glk_rx_count;
  reg [MBT_SEQ_W-1:0] mbt_glk_newest_seq;
  wire [MBT_MA_W-1:0] mbt_glk_sp_in;
  wire [MBT_FLAGS_W-1:0] mbt_glk_flags_in;
  wire mbt_glk_ref_ok_in;

  assign mbt_glk_sp_in = (mbt_chk_safe && (mbt_glk_rec_sp > mbt_glk_fallback)) ?
      mbt_glk_fallback : mbt_glk_rec_sp;
  assign mbt_glk_flags_in = (mbt_glk_rec_flags & MBT_FLG_SENT_MASK & ~RESEND_MASK) |
      (mbt_chk_safe ? SAFE_MASK : {MBT_FLAGS_W{1'b0}});
  assign mbt_glk_ref_ok_in = (mbt_glk_rx_count >= {1'b0, mbt_reg_cfg_loop_latency});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_rx_count    <= {MBT_GLK_RX_W{1'b0}};
      mbt_glk_newest_seq  <= {MBT_SEQ_W{1'b0}};
      mbt_glk_seq_next    <= {MBT_SEQ_W{1'b0}};
      mbt_glk_commit_done <= 1'b0;
    end else begin
      mbt_glk_commit_done <= mbt_glk_commit_in;
      if (mbt_reg_cfg_load) begin
        mbt_glk_rx_count <= {MBT_GLK_RX_W{1'b0}};
      end else if (mbt_chk_rec_valid && (mbt_glk_rx_count != MBT_GLK_RX_SAT)) begin
        mbt_glk_rx_count <= mbt_glk_rx_count + 1'b1;
      end
      if (mbt_chk_rec_valid) begin
        mbt_glk_newest_seq <= mbt_glk_rec_seq;
        mbt_glk_seq_next   <= mbt_glk_rec_seq + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Record queue
  // ==========================================================================
  // Entries are lowered in place while the block is safe, so a clear never
  // releases a setpoint that was waiting at the safe entry.
  reg [MBT_SEQ_W-1:0] mbt_glk_q_seq[0:MBT_GLK_QDEPTH-1];
  reg [MBT_VIEW_W-1:0] mbt_glk_q_target[0:MBT_GLK_QDEPTH-1];
  reg [MBT_FLAGS_W-1:0] mbt_glk_q_flags[0:MBT_GLK_QDEPTH-1];
  reg [MBT_MA_W-1:0] mbt_glk_q_sp[0:MBT_GLK_QDEPTH-1];
  reg mbt_glk_q_ref_ok[0:MBT_GLK_QDEPTH-1];
  reg [MBT_GLK_QPTR_W-1:0] mbt_glk_q_rd;
  reg [MBT_GLK_QPTR_W-1:0] mbt_glk_q_wr;
  reg [MBT_GLK_QCOUNT_W-1:0] mbt_glk_q_count;
  wire mbt_glk_q_push;
  wire mbt_glk_q_drop;
  wire mbt_glk_start_new;
  wire mbt_glk_start_resend;
  wire mbt_glk_tx_free;

  assign mbt_glk_q_push = mbt_chk_rec_valid &&
      ((mbt_glk_q_count != MBT_GLK_QDEPTH[MBT_GLK_QCOUNT_W-1:0]) || mbt_glk_start_new);
  assign mbt_glk_q_drop = mbt_chk_rec_valid && !mbt_glk_q_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_q_rd    <= {MBT_GLK_QPTR_W{1'b0}};
      mbt_glk_q_wr    <= {MBT_GLK_QPTR_W{1'b0}};
      mbt_glk_q_count <= {MBT_GLK_QCOUNT_W{1'b0}};
    end else begin
      if (mbt_glk_q_push) begin
        mbt_glk_q_wr <= mbt_glk_q_wr + 1'b1;
      end
      if (mbt_glk_start_new) begin
        mbt_glk_q_rd <= mbt_glk_q_rd + 1'b1;
      end
      if (mbt_glk_q_push && !mbt_glk_start_new) begin
        mbt_glk_q_count <= mbt_glk_q_count + 1'b1;
      end else if (mbt_glk_start_new && !mbt_glk_q_push) begin
        mbt_glk_q_count <= mbt_glk_q_count - 1'b1;
      end
    end
  end

  genvar qi;
  generate
    for (qi = 0; qi < MBT_GLK_QDEPTH; qi = qi + 1) begin : g_queue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mbt_glk_q_seq[qi]    <= {MBT_SEQ_W{1'b0}};
          mbt_glk_q_target[qi] <= {MBT_VIEW_W{1'b0}};
          mbt_glk_q_flags[qi]  <= {MBT_FLAGS_W{1'b0}};
          mbt_glk_q_sp[qi]     <= {MBT_MA_W{1'b0}};
          mbt_glk_q_ref_ok[qi] <= 1'b0;
        end else if (mbt_glk_q_push && (mbt_glk_q_wr == qi)) begin
          mbt_glk_q_seq[qi]    <= mbt_glk_rec_seq;
          mbt_glk_q_target[qi] <= mbt_glk_rec_target;
          mbt_glk_q_flags[qi]  <= mbt_glk_flags_in;
          mbt_glk_q_sp[qi]     <= mbt_glk_sp_in;
          mbt_glk_q_ref_ok[qi] <= mbt_glk_ref_ok_in && !mbt_reg_cfg_load;
        end else begin
          if (mbt_chk_safe) begin
            mbt_glk_q_flags[qi][MBT_FLG_SAFE] <= 1'b1;
            if (mbt_glk_q_sp[qi] > mbt_glk_fallback) begin
              mbt_glk_q_sp[qi] <= mbt_glk_fallback;
            end
          end
          if (mbt_reg_cfg_load) begin
            mbt_glk_q_ref_ok[qi] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Frame start
  // ==========================================================================
  wire mbt_glk_rs_ready;
  wire [MBT_SEQ_W-1:0] mbt_glk_rs_seq;
  wire [MBT_VIEW_W-1:0] mbt_glk_rs_target;
  wire [MBT_FLAGS_W-1:0] mbt_glk_rs_flags;
  wire [MBT_MA_W-1:0] mbt_glk_rs_sp;
  reg [MBT_GLK_SLOT_W-1:0] mbt_glk_next_new_slot;
  reg [MBT_GLK_SLOT_W-1:0] mbt_glk_tx_slot;
  reg mbt_glk_tx_resend;
  wire mbt_glk_tx_done;
  wire mbt_glk_tx_first_offer;
  wire [MBT_SEQ_W-1:0] mbt_glk_start_seq;
  wire [MBT_VIEW_W-1:0] mbt_glk_start_target;
  wire [MBT_FLAGS_W-1:0] mbt_glk_start_flags_src;
  wire [MBT_MA_W-1:0] mbt_glk_start_sp_src;
  wire [MBT_MA_W-1:0] mbt_glk_start_sp;
  wire [MBT_FLAGS_W-1:0] mbt_glk_start_flags;

  assign mbt_glk_start_new = mbt_glk_tx_free && (mbt_glk_q_count != {MBT_GLK_QCOUNT_W{1'b0}});
  assign mbt_glk_start_resend = mbt_glk_tx_free &&
      (mbt_glk_q_count == {MBT_GLK_QCOUNT_W{1'b0}}) && mbt_glk_rs_ready;

  assign mbt_glk_start_seq = mbt_glk_start_new ? mbt_glk_q_seq[mbt_glk_q_rd] : mbt_glk_rs_seq;
  assign mbt_glk_start_target = mbt_glk_start_new ? mbt_glk_q_target[mbt_glk_q_rd] :
      mbt_glk_rs_target;
  assign mbt_glk_start_flags_src = mbt_glk_start_new ? mbt_glk_q_flags[mbt_glk_q_rd] :
      mbt_glk_rs_flags;
  assign mbt_glk_start_sp_src = mbt_glk_start_new ? mbt_glk_q_sp[mbt_glk_q_rd] : mbt_glk_rs_sp;

  assign mbt_glk_start_sp = (mbt_chk_safe && (mbt_glk_start_sp_src > mbt_glk_fallback)) ?
      mbt_glk_fallback : mbt_glk_start_sp_src;
  assign mbt_glk_start_flags = mbt_glk_start_flags_src |
      (mbt_chk_safe ? SAFE_MASK : {MBT_FLAGS_W{1'b0}}) |
      (mbt_glk_start_resend ? RESEND_MASK : {MBT_FLAGS_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_next_new_slot <= {MBT_GLK_SLOT_W{1'b0}};
      mbt_glk_tx_slot       <= {MBT_GLK_SLOT_W{1'b0}};
      mbt_glk_tx_resend     <= 1'b0;
    end else begin
      if (mbt_glk_start_new) begin
        mbt_glk_next_new_slot <= mbt_glk_start_seq[MBT_GLK_SLOT_W-1:0] + 1'b1;
      end
      if (mbt_glk_start_new || mbt_glk_start_resend) begin
        mbt_glk_tx_slot   <= mbt_glk_start_seq[MBT_GLK_SLOT_W-1:0];
        mbt_glk_tx_resend <= mbt_glk_start_resend;
      end
    end
  end

  mbt_glk_tx u_tx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbt_glk_tx_load       (mbt_glk_start_new || mbt_glk_start_resend),
      .mbt_glk_tx_word0      ({mbt_glk_start_flags, mbt_glk_start_seq}),
      .mbt_glk_tx_word1      (mbt_glk_start_target),
      .mbt_glk_tx_word2      ({{(MBT_GLK_WORD_W - MBT_MA_W) {1'b0}}, mbt_glk_start_sp}),
      .mbt_glk_tx_free       (mbt_glk_tx_free),
      .mbt_glk_tx_done       (mbt_glk_tx_done),
      .mbt_glk_tx_first_offer(mbt_glk_tx_first_offer),
      .mbt_cmd_tvalid        (mbt_cmd_tvalid),
      .mbt_cmd_tready        (mbt_cmd_tready),
      .mbt_cmd_tdata         (mbt_cmd_tdata),
      .mbt_cmd_tlast         (mbt_cmd_tlast)
  );

  // ==========================================================================
  // Readback input
  // ==========================================================================
  reg mbt_glk_ack_valid_s1;
  reg [MBT_SEQ_W-1:0] mbt_glk_ack_seq_s1;
  reg [MBT_MA_W-1:0] mbt_glk_ack_meas_s1;

  // Ready follows the synchronized reset, which is a flop, so a word offered
  // in the first cycle after reset is taken in that cycle.
  assign mbt_rb_tready = rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_ack_valid_s1 <= 1'b0;
      mbt_glk_ack_seq_s1   <= {MBT_SEQ_W{1'b0}};
      mbt_glk_ack_meas_s1  <= {MBT_MA_W{1'b0}};
    end else begin
      mbt_glk_ack_valid_s1 <= mbt_rb_tvalid && mbt_rb_tready;
      if (mbt_rb_tvalid && mbt_rb_tready) begin
        mbt_glk_ack_seq_s1  <= mbt_rb_tuser;
        mbt_glk_ack_meas_s1 <= mbt_rb_tdata;
      end
    end
  end

  // ==========================================================================
  // Ack table
  // ==========================================================================
  wire mbt_glk_ack_first_s1;
  wire mbt_glk_ack_ref_ok_s1;
  wire mbt_glk_ack_late_s1;
  wire mbt_glk_ack_unknown_s1;
  wire mbt_glk_table_overflow;
  wire mbt_glk_give_up;

  mbt_glk_acktab u_acktab (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_reg_cfg_load        (mbt_reg_cfg_load),
      .mbt_reg_cfg_ack_deadline(mbt_reg_cfg_ack_deadline),
      .mbt_glk_safe            (mbt_chk_safe),
      .mbt_glk_fallback        (mbt_glk_fallback),
      .mbt_glk_next_slot       (mbt_glk_next_new_slot),
      .mbt_glk_alloc           (mbt_glk_start_new),
      .mbt_glk_alloc_seq       (mbt_glk_start_seq),
      .mbt_glk_alloc_target    (mbt_glk_start_target),
      .mbt_glk_alloc_flags     (mbt_glk_start_flags),
      .mbt_glk_alloc_sp        (mbt_glk_start_sp),
      .mbt_glk_alloc_ref_ok    (mbt_glk_q_ref_ok[mbt_glk_q_rd]),
      .mbt_glk_rs_start        (mbt_glk_start_resend),
      .mbt_glk_rs_ready        (mbt_glk_rs_ready),
      .mbt_glk_rs_seq          (mbt_glk_rs_seq),
      .mbt_glk_rs_target       (mbt_glk_rs_target),
      .mbt_glk_rs_flags        (mbt_glk_rs_flags),
      .mbt_glk_rs_sp           (mbt_glk_rs_sp),
      .mbt_glk_tx_done         (mbt_glk_tx_done),
      .mbt_glk_tx_slot         (mbt_glk_tx_slot),
      .mbt_glk_tx_resend       (mbt_glk_tx_resend),
      .mbt_glk_ack_valid_s1    (mbt_glk_ack_valid_s1),
      .mbt_glk_ack_seq_s1      (mbt_glk_ack_seq_s1),
      .mbt_glk_ack_first_s1    (mbt_glk_ack_first_s1),
      .mbt_glk_ack_ref_ok_s1   (mbt_glk_ack_ref_ok_s1),
      .mbt_glk_ack_late_s1     (mbt_glk_ack_late_s1),
      .mbt_glk_ack_unknown_s1  (mbt_glk_ack_unknown_s1),
      .mbt_glk_overflow        (mbt_glk_table_overflow),
      .mbt_glk_give_up         (mbt_glk_give_up)
  );

  // ==========================================================================
  // Readback monitor
  // ==========================================================================
  wire mbt_glk_rb_trip_s3;
  wire mbt_glk_rb_bad_s3;

  generate
    if (READBACK_ON != 0) begin : g_rbmon
      wire [MBT_GLK_HIST_AW-1:0] mbt_glk_hist_seq;

      assign mbt_glk_hist_seq = mbt_glk_start_new ? mbt_glk_start_seq[MBT_GLK_HIST_AW-1:0] :
          mbt_glk_rec_seq[MBT_GLK_HIST_AW-1:0];

      mbt_glk_rbmon u_rbmon (
          .clk                     (clk),
          .rst_n                   (rst_n),
          .mbt_reg_cfg_load        (mbt_reg_cfg_load),
          .mbt_reg_cfg_loop_latency(mbt_reg_cfg_loop_latency),
          .mbt_glk_rb_tol          (mbt_glk_rb_tol),
          .mbt_glk_rb_count        (mbt_glk_rb_count),
          .mbt_glk_newest_seq      (mbt_glk_newest_seq),
          .mbt_glk_hist_we         (mbt_glk_start_new || mbt_glk_q_drop),
          .mbt_glk_hist_seq        (mbt_glk_hist_seq),
          .mbt_glk_hist_sp         (mbt_glk_start_new ? mbt_glk_start_sp : mbt_glk_sp_in),
          .mbt_glk_word_valid_s1   (mbt_glk_ack_first_s1),
          .mbt_glk_word_seq_s1     (mbt_glk_ack_seq_s1),
          .mbt_glk_word_meas_s1    (mbt_glk_ack_meas_s1),
          .mbt_glk_word_ref_ok_s1  (mbt_glk_ack_ref_ok_s1),
          .mbt_glk_rb_bad_s3       (mbt_glk_rb_bad_s3),
          .mbt_glk_rb_trip_s3      (mbt_glk_rb_trip_s3)
      );
    end else begin : g_no_rbmon
      // Read only by the monitor
      /* verilator lint_off UNUSEDSIGNAL */
      wire mbt_glk_unused_rb = |{mbt_glk_rb_tol, mbt_glk_rb_count, mbt_glk_newest_seq,
          mbt_glk_ack_meas_s1, mbt_glk_ack_ref_ok_s1, mbt_glk_ack_first_s1};
      /* verilator lint_on UNUSEDSIGNAL */
      assign mbt_glk_rb_bad_s3  = 1'b0;
      assign mbt_glk_rb_trip_s3 = 1'b0;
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
      mbt_glk_cause[MBT_CAUSE_OVERFLOW] <= mbt_glk_q_drop || mbt_glk_table_overflow;
      mbt_glk_cause[MBT_CAUSE_ACK]      <= mbt_glk_give_up;
      mbt_glk_cause[MBT_CAUSE_READBACK] <= mbt_glk_rb_trip_s3;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // An ack event leaves in the cycle after it is found. A resend event waits
  // in its own register for a cycle without an ack event.
  reg mbt_glk_rs_evt_pending;
  reg [MBT_SEQ_W-1:0] mbt_glk_rs_evt_seq;
  wire mbt_glk_ack_evt;

  assign mbt_glk_ack_evt = mbt_glk_ack_late_s1 || mbt_glk_ack_unknown_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_rs_evt_pending <= 1'b0;
      mbt_glk_rs_evt_seq     <= {MBT_SEQ_W{1'b0}};
    end else if (mbt_glk_start_resend) begin
      mbt_glk_rs_evt_pending <= 1'b1;
      mbt_glk_rs_evt_seq     <= mbt_glk_rs_seq;
    end else if (!mbt_glk_ack_evt) begin
      mbt_glk_rs_evt_pending <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_evt_valid <= 1'b0;
      mbt_glk_evt_code  <= MBT_EVT_NONE;
      mbt_glk_evt_seq   <= {MBT_SEQ_W{1'b0}};
      mbt_glk_evt_data  <= {MBT_EVT_DATA_W{1'b0}};
    end else begin
      mbt_glk_evt_valid <= mbt_glk_ack_evt || mbt_glk_rs_evt_pending;
      if (mbt_glk_ack_evt) begin
        mbt_glk_evt_code <= mbt_glk_ack_late_s1 ? MBT_EVT_ACK_LATE : MBT_EVT_ACK_UNKNOWN;
        mbt_glk_evt_seq  <= mbt_glk_ack_seq_s1;
        mbt_glk_evt_data <= {{(MBT_EVT_DATA_W - MBT_SEQ_W) {1'b0}}, mbt_glk_ack_seq_s1};
      end else if (mbt_glk_rs_evt_pending) begin
        mbt_glk_evt_code <= MBT_EVT_RESEND;
        mbt_glk_evt_seq  <= mbt_glk_rs_evt_seq;
        mbt_glk_evt_data <= {{(MBT_EVT_DATA_W - MBT_SEQ_W) {1'b0}}, mbt_glk_rs_evt_seq};
      end
    end
  end

  // ==========================================================================
  // Statistics facts
  // ==========================================================================
  // A frame counts when its first byte is transferred. The link only offers
  // the first byte, and the register unit ANDs the offer with the
  // serializer's ready, so that ready reaches registers only. The ack and
  // readback strobes are registered like the events and the cause they go
  // with.
  assign mbt_glk_frame_new_offer    = mbt_glk_tx_first_offer && !mbt_glk_tx_resend;
  assign mbt_glk_resend_offer = mbt_glk_tx_first_offer && mbt_glk_tx_resend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_ack_late    <= 1'b0;
      mbt_glk_ack_unknown <= 1'b0;
      mbt_glk_rb_mismatch <= 1'b0;
    end else begin
      mbt_glk_ack_late    <= mbt_glk_ack_late_s1;
      mbt_glk_ack_unknown <= mbt_glk_ack_unknown_s1;
      mbt_glk_rb_mismatch <= mbt_glk_rb_bad_s3;
    end
  end

endmodule
