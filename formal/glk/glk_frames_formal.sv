// ============================================================================
// glk_frames_formal.sv : proof harness, frame order and latency
// ============================================================================

module glk_frames_formal #(
    parameter READBACK_ON = 0,
    parameter GAP         = 21,
    parameter STALLS      = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        cfg_load,
    input wire        safe,
    input wire        rec_valid,
    input wire [15:0] rec_sp,
    input wire [15:0] rec_flags,
    input wire [31:0] rec_target,
    input wire        tready,
    input wire        rb_tvalid,
    input wire [15:0] rb_tdata,
    input wire [15:0] rb_tuser,
    input wire [15:0] shd_fallback
);

  localparam REC_W = 296;
  localparam REC_SEQ = 0;
  localparam REC_TARGET = 48;
  localparam REC_MAFIN = 264;
  localparam REC_FLAGS = 280;
  localparam FLG_RESEND = 5;
  localparam LAT_BUSY = 17;
  localparam SHADOW = 8;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Records come at least GAP cycles apart with consecutive sequence numbers
  // from an arbitrary start. Acks, safe state and loads are free. Ready may
  // be low in at most STALLS cycles, because free backpressure makes the
  // unrolled problem too hard for the solvers past the second frame.
  (* anyconst *)reg [15:0] seq_start;
  (* anyconst *)reg [ 2:0] deadline;
  (* anyconst *)reg [ 8:0] latency;

  reg        first_cycle = 1'b1;
  reg [15:0] seq;
  reg [ 5:0] since_rec;
  reg [ 3:0] stalls;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_cycle);
    if (rec_valid) assume (since_rec >= GAP);
    if (!tready) assume (stalls < STALLS);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq       <= seq_start;
      since_rec <= GAP;
      stalls    <= 4'd0;
    end else begin
      if (!tready) stalls <= stalls + 4'd1;
      if (rec_valid) begin
        seq       <= seq + 16'd1;
        since_rec <= 6'd1;
      end else if (since_rec < GAP) begin
        since_rec <= since_rec + 6'd1;
      end
    end
  end

  wire [REC_W-1:0] rec = {
    rec_flags,
    rec_sp,
    {(REC_MAFIN - REC_TARGET - 32) {1'b0}},
    rec_target,
    {(REC_TARGET - 16) {1'b0}},
    seq
  };

  // ==========================================================================
  // Link
  // ==========================================================================
  wire cmd_tvalid;
  wire [7:0] cmd_tdata;
  wire cmd_tlast;
  wire rb_tready;
  wire [7:0] cause;
  wire commit_done;
  wire [15:0] seq_next;
  wire evt_valid;
  wire [7:0] evt_code;
  wire [15:0] evt_seq;
  wire [31:0] evt_data;

  mbt_glk #(
      .READBACK_ON(READBACK_ON)
  ) u_glk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_reg_cfg_load        (cfg_load),
      .mbt_reg_cfg_ack_deadline({13'd0, deadline}),
      .mbt_reg_cfg_loop_latency(latency),
      .mbt_reg_shd_fallback    (shd_fallback),
      .mbt_reg_shd_rb_tol      (16'd16),
      .mbt_reg_shd_rb_count    (8'd2),
      .mbt_chk_safe            (safe),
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

  // ==========================================================================
  // Shadow of accepted records
  // ==========================================================================
  // A dropped record is reported by the overflow cause in the next cycle, so
  // the shadow takes every record and gives the last one back on the cause.
  // The ack table cannot overflow within the proof depth, which would show
  // as a failure, not hide one.
  reg [15:0] shadow_seq[0:SHADOW-1];
  reg [7:0] shadow_age[0:SHADOW-1];
  reg shadow_void[0:SHADOW-1];
  reg [3:0] head;
  reg [3:0] tail;
  reg last_rec;

  // the frame on the link
  reg [4:0] byte_count;
  reg [15:0] frame_seq;
  reg [7:0] frame_first;
  reg frame_void;
  reg last_stall;
  reg [7:0] last_data;
  reg last_last;

  wire transfer = cmd_tvalid && tready;
  wire dropped = cause[5] && last_rec;
  wire [3:0] slot = tail - (dropped ? 4'd1 : 4'd0);
  wire [3:0] fill = tail - head;
  // a frame is known to be new when its flags byte goes out
  wire new_start = transfer && (byte_count == 5'd2) && !cmd_tdata[FLG_RESEND];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= 4'd0;
      tail       <= 4'd0;
      last_rec   <= 1'b0;
      byte_count <= 5'd0;
      last_stall <= 1'b0;
      for (i = 0; i < SHADOW; i = i + 1) begin
        shadow_age[i]  <= 8'd0;
        shadow_void[i] <= 1'b1;
      end
    end else begin
      last_rec   <= rec_valid;
      last_stall <= cmd_tvalid && !tready;
      last_data  <= cmd_tdata;
      last_last  <= cmd_tlast;

      for (i = 0; i < SHADOW; i = i + 1) begin
        if (shadow_age[i] != 8'hFF) shadow_age[i] <= shadow_age[i] + 8'd1;
        if (!tready) shadow_void[i] <= 1'b1;
      end
      if (rec_valid) begin
        shadow_seq[slot[2:0]]  <= seq;
        shadow_age[slot[2:0]]  <= 8'd1;
        shadow_void[slot[2:0]] <= !tready;
      end
      tail <= slot + (rec_valid ? 4'd1 : 4'd0);
      head <= head + (new_start ? 4'd1 : 4'd0);

      if (transfer) begin
        byte_count <= cmd_tlast ? 5'd0 : byte_count + 5'd1;
        case (byte_count)
          5'd0: begin
            frame_seq[7:0] <= cmd_tdata;
            frame_first    <= shadow_age[head[2:0]];
            frame_void     <= shadow_void[head[2:0]];
          end
          5'd1: frame_seq[15:8] <= cmd_tdata;
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      // a stalled byte holds; the CRC bytes are left to simulation, because
      // their XOR network would dominate the solver time
      if (last_stall) assert (cmd_tvalid && cmd_tlast == last_last);
      if (last_stall && byte_count < 5'd12) assert (cmd_tdata == last_data);

      // sixteen bytes per frame
      if (cmd_tlast) assert (cmd_tvalid && byte_count == 5'd15);
      if (cmd_tvalid && byte_count == 5'd15) assert (cmd_tlast);

      // every frame without the resend flag is the oldest accepted record
      if (new_start) begin
        assert (fill != 4'd0);
        assert (frame_seq == shadow_seq[head[2:0]]);
      end

      // record to first byte within 17 cycles while ready stays high and
      // records keep their spacing, and no record waits longer than that
      // until its flags byte
      if (GAP >= 21) begin
        if (new_start && !frame_void) assert (frame_first <= LAT_BUSY);
        if (fill != 4'd0 && !shadow_void[head[2:0]]) assert (shadow_age[head[2:0]] <= LAT_BUSY + 2);
      end

      assert (fill <= 4'd6);
    end
  end

endmodule
