// ============================================================================
// mbt_glk_rbmon.v : readback monitor with setpoint history
// ============================================================================

module mbt_glk_rbmon (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_loop_latency,
    mbt_glk_rb_tol,
    mbt_glk_rb_count,
    mbt_glk_newest_seq,
    mbt_glk_hist_we,
    mbt_glk_hist_seq,
    mbt_glk_hist_sp,
    mbt_glk_word_valid_s1,
    mbt_glk_word_seq_s1,
    mbt_glk_word_meas_s1,
    mbt_glk_word_ref_ok_s1,
    mbt_glk_rb_bad_s3,
    mbt_glk_rb_trip_s3
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_LOOP_LAT_W-1:0] mbt_reg_cfg_loop_latency;
  input wire [MBT_MA_W-1:0] mbt_glk_rb_tol;
  input wire [MBT_GLK_RB_CNT_W-1:0] mbt_glk_rb_count;
  input wire [MBT_SEQ_W-1:0] mbt_glk_newest_seq;
  input wire mbt_glk_hist_we;
  input wire [MBT_GLK_HIST_AW-1:0] mbt_glk_hist_seq;
  input wire [MBT_MA_W-1:0] mbt_glk_hist_sp;
  input wire mbt_glk_word_valid_s1;
  input wire [MBT_SEQ_W-1:0] mbt_glk_word_seq_s1;
  input wire [MBT_MA_W-1:0] mbt_glk_word_meas_s1;
  input wire mbt_glk_word_ref_ok_s1;
  output wire mbt_glk_rb_bad_s3;
  output wire mbt_glk_rb_trip_s3;

  localparam WAIT_W = MBT_GLK_HIST_AW + MBT_MA_W;

  // ==========================================================================
  // Which words are compared
  // ==========================================================================
  // The entry of S - L is still intact while fewer than 1,024 - L records
  // have arrived after S. Records still queued count as arrived, which errs
  // on the side of skipping the word.
  wire [MBT_GLK_HIST_AW-1:0] latency;
  wire [      MBT_SEQ_W-1:0] ahead_s1;
  wire [  MBT_GLK_HIST_AW:0] reach_s1;
  wire                       fresh_s1;
  wire                       compare_s1;
  wire [MBT_GLK_HIST_AW-1:0] ref_addr_s1;

  assign latency = {{(MBT_GLK_HIST_AW - MBT_LOOP_LAT_W) {1'b0}}, mbt_reg_cfg_loop_latency};
  assign ahead_s1 = mbt_glk_newest_seq - mbt_glk_word_seq_s1;
  assign reach_s1 = {1'b0, ahead_s1[MBT_GLK_HIST_AW-1:0]} + {1'b0, latency};
  assign fresh_s1 = (ahead_s1[MBT_SEQ_W-1:MBT_GLK_HIST_AW] == {(MBT_SEQ_W - MBT_GLK_HIST_AW) {1'b0}}) &&
      !reach_s1[MBT_GLK_HIST_AW];
  assign compare_s1 = mbt_glk_word_valid_s1 && mbt_glk_word_ref_ok_s1 && fresh_s1 &&
      (mbt_glk_rb_count != {MBT_GLK_RB_CNT_W{1'b0}});
  assign ref_addr_s1 = mbt_glk_word_seq_s1[MBT_GLK_HIST_AW-1:0] - latency;

  // ==========================================================================
  // History port, writes first
  // ==========================================================================
  wire                         wait_empty;
  // Occupancy is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         wait_full;
  wire [MBT_GLK_RB_WAIT_W-1:0] wait_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           WAIT_W-1:0] wait_head;
  wire                         direct;
  wire                         wait_pop;
  wire                         wait_push;
  wire                         hist_read;
  wire [  MBT_GLK_HIST_AW-1:0] read_addr;
  wire [         MBT_MA_W-1:0] read_meas;
  wire [  MBT_GLK_HIST_AW-1:0] hist_addr;
  wire [         MBT_MA_W-1:0] hist_rdata;

  assign direct    = compare_s1 && !mbt_glk_hist_we && wait_empty;
  assign wait_pop  = !mbt_glk_hist_we && !wait_empty;
  assign wait_push = compare_s1 && !direct;
  assign hist_read = direct || wait_pop;
  assign read_addr = direct ? ref_addr_s1 : wait_head[MBT_MA_W+:MBT_GLK_HIST_AW];
  assign read_meas = direct ? mbt_glk_word_meas_s1 : wait_head[MBT_MA_W-1:0];
  assign hist_addr = mbt_glk_hist_we ? mbt_glk_hist_seq : read_addr;

  mbt_fifo #(
      .WIDTH  (WAIT_W),
      .DEPTH  (MBT_GLK_RB_WAIT),
      .COUNT_W(MBT_GLK_RB_WAIT_W)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wait_push),
      .push_data({ref_addr_s1, mbt_glk_word_meas_s1}),
      .pop      (wait_pop),
      .pop_data (wait_head),
      .empty    (wait_empty),
      .full     (wait_full),
      .count    (wait_count)
  );

  mbt_ram_sp #(
      .DEPTH (MBT_GLK_HIST_DEPTH),
      .WIDTH (MBT_MA_W),
      .ADDR_W(MBT_GLK_HIST_AW)
  ) u_hist (
      .clk  (clk),
      .en   (mbt_glk_hist_we || hist_read),
      .we   (mbt_glk_hist_we),
      .addr (hist_addr),
      .wdata(mbt_glk_hist_sp),
      .rdata(hist_rdata)
  );

  // ==========================================================================
  // Difference
  // ==========================================================================
  reg                 valid_s2;
  reg  [MBT_MA_W-1:0] meas_s2;
  reg                 valid_s3;
  reg  [MBT_MA_W-1:0] abs_diff_s3;

  wire [  MBT_MA_W:0] up_s2 = {1'b0, meas_s2} - {1'b0, hist_rdata};
  wire [MBT_MA_W-1:0] down_s2 = hist_rdata - meas_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2    <= 1'b0;
      meas_s2     <= {MBT_MA_W{1'b0}};
      valid_s3    <= 1'b0;
      abs_diff_s3 <= {MBT_MA_W{1'b0}};
    end else begin
      valid_s2 <= hist_read;
      if (hist_read) begin
        meas_s2 <= read_meas;
      end
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        abs_diff_s3 <= up_s2[MBT_MA_W] ? down_s2 : up_s2[MBT_MA_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Consecutive count
  // ==========================================================================
  reg  [MBT_GLK_RB_CNT_W-1:0] bad_run;
  wire [  MBT_GLK_RB_CNT_W:0] bad_run_next;
  wire                        bad_s3;

  assign bad_s3 = valid_s3 && (abs_diff_s3 > mbt_glk_rb_tol);
  assign bad_run_next = {1'b0, bad_run} + 1'b1;
  assign mbt_glk_rb_bad_s3 = bad_s3;
  assign mbt_glk_rb_trip_s3 = bad_s3 && (bad_run_next >= {1'b0, mbt_glk_rb_count}) &&
      (mbt_glk_rb_count != {MBT_GLK_RB_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_run <= {MBT_GLK_RB_CNT_W{1'b0}};
    end else if (mbt_reg_cfg_load) begin
      bad_run <= {MBT_GLK_RB_CNT_W{1'b0}};
    end else if (valid_s3) begin
      if (!bad_s3 || mbt_glk_rb_trip_s3) begin
        bad_run <= {MBT_GLK_RB_CNT_W{1'b0}};
      end else begin
        bad_run <= bad_run_next[MBT_GLK_RB_CNT_W-1:0];
      end
    end
  end

endmodule
