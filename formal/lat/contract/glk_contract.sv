// ============================================================================
// glk_contract.sv : link latency contract for the top proof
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

  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"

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
  input wire [MBT_REC_W-1:0] mbt_chk_rec;
  output wire mbt_cmd_tvalid;
  input wire mbt_cmd_tready;
  output wire [7:0] mbt_cmd_tdata;
  output wire mbt_cmd_tlast;
  input wire mbt_rb_tvalid;
  output wire mbt_rb_tready;
  input wire [MBT_MA_W-1:0] mbt_rb_tdata;
  input wire [MBT_SEQ_W-1:0] mbt_rb_tuser;
  output wire [MBT_CAUSE_W-1:0] mbt_glk_cause;
  output wire mbt_glk_commit_done;
  output wire [MBT_SEQ_W-1:0] mbt_glk_seq_next;
  output wire mbt_glk_frame_new_offer;
  output wire mbt_glk_resend_offer;
  output wire mbt_glk_ack_late;
  output wire mbt_glk_ack_unknown;
  output wire mbt_glk_rb_mismatch;
  output wire mbt_glk_evt_valid;
  output wire [MBT_EVT_CODE_W-1:0] mbt_glk_evt_code;
  output wire [MBT_SEQ_W-1:0] mbt_glk_evt_seq;
  output wire [MBT_EVT_DATA_W-1:0] mbt_glk_evt_data;

  // ==========================================================================
  // Queue and link
  // ==========================================================================
  // With ready held high and records 20 cycles apart, at most one record
  // waits. A frame starts on a free link, a waiting record first, otherwise
  // a resend at any time, and it is 16 bytes long. The first byte of a
  // record's frame is offered at most 17 cycles after the record arrives
  // (glk:glk_frames:latency). Acks are not modelled, so a resend may start
  // whenever the queue is empty.
  localparam GAP = 20;

  wire                 resend_free;
  wire [          7:0] byte_free;
  reg                  queue_valid;
  reg  [MBT_SEQ_W-1:0] queue_seq;
  reg  [          4:0] queue_age;
  reg                  sent_any;
  reg  [MBT_SEQ_W-1:0] sent_seq;
  reg                  busy;
  reg  [          3:0] byte_index;
  reg  [MBT_SEQ_W-1:0] frame_seq;
  reg                  frame_resend;
  wire [MBT_SEQ_W-1:0] rec_seq = mbt_chk_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W];
  wire                 link_free = !busy || (byte_index == 4'd15 && mbt_cmd_tready);
  wire                 start_new = link_free && queue_valid;
  wire                 start_resend = link_free && !queue_valid && sent_any && resend_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid  <= 1'b0;
      queue_age    <= 5'd0;
      sent_any     <= 1'b0;
      busy         <= 1'b0;
      byte_index   <= 4'd0;
      frame_resend <= 1'b0;
    end else begin
      if (mbt_chk_rec_valid) begin
        queue_valid <= 1'b1;
        queue_seq   <= rec_seq;
        queue_age   <= 5'd1;
      end else if (start_new) begin
        queue_valid <= 1'b0;
      end else if (queue_valid && queue_age != 5'd31) begin
        queue_age <= queue_age + 1'b1;
      end
      if (start_new) begin
        sent_any <= 1'b1;
        sent_seq <= queue_seq;
      end
      if (start_new || start_resend) begin
        busy         <= 1'b1;
        byte_index   <= 4'd0;
        frame_seq    <= start_new ? queue_seq : sent_seq;
        frame_resend <= start_resend;
      end else if (busy && mbt_cmd_tready) begin
        busy       <= (byte_index != 4'd15);
        byte_index <= byte_index + 1'b1;
      end
    end
  end

  // word 0 is {flags, seq}, least-significant byte first
  reg [7:0] frame_byte;

  always @(*) begin
    case (byte_index)
      4'd0:    frame_byte = frame_seq[7:0];
      4'd1:    frame_byte = frame_seq[15:8];
      4'd2:    frame_byte = {byte_free[7:6], frame_resend, byte_free[4:0]};
      default: frame_byte = byte_free;
    endcase
  end

  assign mbt_cmd_tvalid = busy;
  assign mbt_cmd_tlast  = busy && (byte_index == 4'd15);
  assign mbt_cmd_tdata  = frame_byte;

  // ==========================================================================
  // Conditions and figure
  // ==========================================================================
  reg [5:0] since_rec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_rec <= GAP[5:0];
    end else if (mbt_chk_rec_valid) begin
      since_rec <= 6'd1;
    end else if (since_rec < GAP) begin
      since_rec <= since_rec + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (mbt_cmd_tready);
      if (mbt_chk_rec_valid) assert (since_rec >= GAP);
      if (mbt_chk_rec_valid) assert (!queue_valid || start_new);
      if (start_new) assert (queue_age < MBT_GLK_LAT_BUSY);
    end
  end

endmodule
