// ============================================================================
// rb_trip_formal.sv : proof harness, readback word to trip
// ============================================================================

module rb_trip_formal #(
    parameter BOUND = 4
) (
    clk,
    cfg_load,
    loop_latency,
    rb_tol,
    rb_count,
    newest_seq,
    frame_start,
    record_drop,
    hist_seq,
    hist_sp,
    word_valid,
    word_seq,
    word_meas,
    word_ref_ok,
    pick
);

  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"

  localparam AGE_W = 4;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // History writes come from frame starts, at least 16 cycles apart, and
  // from dropped records, at least 21 cycles apart. A word is the first ack
  // of a frame sent, so words never outnumber the frames started, and no
  // more than the 16 frames of the ack table wait for theirs. History read
  // data is free (ram_sp_free.sv).
  input wire clk;
  input wire cfg_load;
  input wire [MBT_LOOP_LAT_W-1:0] loop_latency;
  input wire [MBT_MA_W-1:0] rb_tol;
  input wire [MBT_GLK_RB_CNT_W-1:0] rb_count;
  input wire [MBT_SEQ_W-1:0] newest_seq;
  input wire frame_start;
  input wire record_drop;
  input wire [MBT_GLK_HIST_AW-1:0] hist_seq;
  input wire [MBT_MA_W-1:0] hist_sp;
  input wire word_valid;
  input wire [MBT_SEQ_W-1:0] word_seq;
  input wire [MBT_MA_W-1:0] word_meas;
  input wire word_ref_ok;
  input wire pick;

  reg        first_cycle = 1'b1;
  wire       rst_n = !first_cycle;
  reg  [4:0] since_start;
  reg  [4:0] since_drop;
  reg  [4:0] credits;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= 5'd16;
      since_drop  <= 5'd21;
      credits     <= 5'd0;
    end else begin
      if (frame_start) since_start <= 5'd1;
      else if (since_start < 5'd16) since_start <= since_start + 1'b1;
      if (record_drop) since_drop <= 5'd1;
      else if (since_drop < 5'd21) since_drop <= since_drop + 1'b1;
      if (frame_start && !word_valid && credits != 5'd16) credits <= credits + 1'b1;
      else if (!frame_start && word_valid) credits <= credits - 1'b1;
    end
  end

  always @(*) begin
    if (frame_start) assume (since_start >= 5'd16);
    if (record_drop) assume (since_drop >= 5'd21);
    if (word_valid) assume (credits != 5'd0 || frame_start);
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================
  wire trip;

  mbt_glk_rbmon u_rbmon (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_reg_cfg_load        (cfg_load),
      .mbt_reg_cfg_loop_latency(loop_latency),
      .mbt_glk_rb_tol          (rb_tol),
      .mbt_glk_rb_count        (rb_count),
      .mbt_glk_newest_seq      (newest_seq),
      .mbt_glk_hist_we         (frame_start || record_drop),
      .mbt_glk_hist_seq        (hist_seq),
      .mbt_glk_hist_sp         (hist_sp),
      .mbt_glk_word_valid_s1   (word_valid),
      .mbt_glk_word_seq_s1     (word_seq),
      .mbt_glk_word_meas_s1    (word_meas),
      .mbt_glk_word_ref_ok_s1  (word_ref_ok),
      .mbt_glk_rb_trip_s3      (trip)
  );

  // ==========================================================================
  // Words in flight
  // ==========================================================================
  // Every compared word reaches the count stage, where a trip is decided, at
  // most BOUND cycles after it is taken, in the order taken. One word, picked
  // freely, is followed with the number of words ahead of it, which proves
  // the bound for every word.
  wire             compare = u_rbmon.mbt_glk_compare_s1;
  wire             at_count = u_rbmon.mbt_glk_valid_s3;
  wire [      3:0] in_flight = u_rbmon.u_wait.fill + u_rbmon.mbt_glk_valid_s2 + u_rbmon.mbt_glk_valid_s3;
  reg              watched;
  reg  [      3:0] ahead;
  reg  [AGE_W-1:0] age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched <= 1'b0;
      ahead   <= 4'd0;
      age     <= {AGE_W{1'b0}};
    end else if (!watched) begin
      if (compare && pick) begin
        watched <= 1'b1;
        ahead   <= in_flight - (at_count ? 4'd1 : 4'd0);
        age     <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end
    end else begin
      if (at_count && ahead == 4'd0) watched <= 1'b0;
      if (at_count && ahead != 4'd0) ahead <= ahead - 1'b1;
      if (age != {AGE_W{1'b1}}) age <= age + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (watched) assert (age <= BOUND);
      if (watched && at_count && ahead == 4'd0) assert (age >= 2);
      if (watched) assert (ahead < in_flight);
    end
  end

endmodule
