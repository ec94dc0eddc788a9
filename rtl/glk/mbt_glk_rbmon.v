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
  wire [MBT_GLK_HIST_AW-1:0] mbt_glk_latency;
  wire [MBT_SEQ_W-1:0] mbt_glk_ahead_s1;
  wire [MBT_GLK_HIST_AW:0] mbt_glk_reach_s1;
  wire mbt_glk_fresh_s1;
  wire mbt_glk_compare_s1;
  wire [MBT_GLK_HIST_AW-1:0] mbt_glk_ref_addr_s1;

  assign mbt_glk_latency = {{(MBT_GLK_HIST_AW - MBT_LOOP_LAT_W) {1'b0}}, mbt_reg_cfg_loop_latency};
  assign mbt_glk_ahead_s1 = mbt_glk_newest_seq - mbt_glk_word_seq_s1;
  assign mbt_glk_reach_s1 = {1'b0, mbt_glk_ahead_s1[MBT_GLK_HIST_AW-1:0]} + {1'b0, mbt_glk_latency};
  assign mbt_glk_fresh_s1 = (mbt_glk_ahead_s1[MBT_SEQ_W-1:MBT_GLK_HIST_AW] ==
      {(MBT_SEQ_W - MBT_GLK_HIST_AW) {1'b0}}) &&
      !mbt_glk_reach_s1[MBT_GLK_HIST_AW];
  assign mbt_glk_compare_s1 = mbt_glk_word_valid_s1 && mbt_glk_word_ref_ok_s1 && mbt_glk_fresh_s1 &&
      (mbt_glk_rb_count != {MBT_GLK_RB_CNT_W{1'b0}});
  assign mbt_glk_ref_addr_s1 = mbt_glk_word_seq_s1[MBT_GLK_HIST_AW-1:0] - mbt_glk_latency;

  // ==========================================================================
  // History port, writes first
  // ==========================================================================
  wire mbt_glk_wait_empty;
  // Occupancy is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire mbt_glk_wait_full;
  wire [MBT_GLK_RB_WAIT_W-1:0] mbt_glk_wait_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WAIT_W-1:0] mbt_glk_wait_head;
  wire mbt_glk_direct;
  wire mbt_glk_wait_pop;
  wire mbt_glk_wait_push;
  wire mbt_glk_hist_read;
  wire [MBT_GLK_HIST_AW-1:0] mbt_glk_read_addr;
  wire [MBT_MA_W-1:0] mbt_glk_read_meas;
  wire [MBT_GLK_HIST_AW-1:0] mbt_glk_hist_addr;
  wire [MBT_MA_W-1:0] mbt_glk_hist_rdata;

  assign mbt_glk_direct = mbt_glk_compare_s1 && !mbt_glk_hist_we && mbt_glk_wait_empty;
  assign mbt_glk_wait_pop = !mbt_glk_hist_we && !mbt_glk_wait_empty;
  assign mbt_glk_wait_push = mbt_glk_compare_s1 && !mbt_glk_direct;
  assign mbt_glk_hist_read = mbt_glk_direct || mbt_glk_wait_pop;
  assign mbt_glk_read_addr = mbt_glk_direct ? mbt_glk_ref_addr_s1 :
      mbt_glk_wait_head[MBT_MA_W+:MBT_GLK_HIST_AW];
  assign mbt_glk_read_meas = mbt_glk_direct ? mbt_glk_word_meas_s1 :
      mbt_glk_wait_head[MBT_MA_W-1:0];
  assign mbt_glk_hist_addr = mbt_glk_hist_we ? mbt_glk_hist_seq : mbt_glk_read_addr;

  mbt_fifo #(
      .WIDTH  (WAIT_W),
      .DEPTH  (MBT_GLK_RB_WAIT),
      .COUNT_W(MBT_GLK_RB_WAIT_W)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_glk_wait_push),
      .push_data({mbt_glk_ref_addr_s1, mbt_glk_word_meas_s1}),
      .pop      (mbt_glk_wait_pop),
      .pop_data (mbt_glk_wait_head),
      .empty    (mbt_glk_wait_empty),
      .full     (mbt_glk_wait_full),
      .count    (mbt_glk_wait_count)
  );

  mbt_ram_sp #(
      .DEPTH (MBT_GLK_HIST_DEPTH),
      .WIDTH (MBT_MA_W),
      .ADDR_W(MBT_GLK_HIST_AW)
  ) u_hist (
      .clk  (clk),
      .en   (mbt_glk_hist_we || mbt_glk_hist_read),
      .we   (mbt_glk_hist_we),
      .addr (mbt_glk_hist_addr),
      .wdata(mbt_glk_hist_sp),
      .rdata(mbt_glk_hist_rdata)
  );

  // ==========================================================================
  // Difference
  // ==========================================================================
  reg mbt_glk_valid_s2;
  reg [MBT_MA_W-1:0] mbt_glk_meas_s2;
  reg mbt_glk_valid_s3;
  reg [MBT_MA_W-1:0] mbt_glk_abs_diff_s3;

  wire [MBT_MA_W:0] mbt_glk_up_s2 = {1'b0, mbt_glk_meas_s2} - {1'b0, mbt_glk_hist_rdata};
  wire [MBT_MA_W-1:0] mbt_glk_down_s2 = mbt_glk_hist_rdata - mbt_glk_meas_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_valid_s2    <= 1'b0;
      mbt_glk_meas_s2     <= {MBT_MA_W{1'b0}};
      mbt_glk_valid_s3    <= 1'b0;
      mbt_glk_abs_diff_s3 <= {MBT_MA_W{1'b0}};
    end else begin
      mbt_glk_valid_s2 <= mbt_glk_hist_read;
      if (mbt_glk_hist_read) begin
        mbt_glk_meas_s2 <= mbt_glk_read_meas;
      end
      mbt_glk_valid_s3 <= mbt_glk_valid_s2;
      if (mbt_glk_valid_s2) begin
        mbt_glk_abs_diff_s3 <= mbt_glk_up_s2[MBT_MA_W] ? mbt_glk_down_s2 :
            mbt_glk_up_s2[MBT_MA_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Consecutive count
  // ==========================================================================
  reg [MBT_GLK_RB_CNT_W-1:0] mbt_glk_bad_run;
  wire [MBT_GLK_RB_CNT_W:0] mbt_glk_bad_run_next;
  wire mbt_glk_bad_s3;

  assign mbt_glk_bad_s3 = mbt_glk_valid_s3 && (mbt_glk_abs_diff_s3 > mbt_glk_rb_tol);
  assign mbt_glk_bad_run_next = {1'b0, mbt_glk_bad_run} + 1'b1;
  assign mbt_glk_rb_bad_s3 = mbt_glk_bad_s3;
  assign mbt_glk_rb_trip_s3 = mbt_glk_bad_s3 &&
      (mbt_glk_bad_run_next >= {1'b0, mbt_glk_rb_count}) &&
      (mbt_glk_rb_count != {MBT_GLK_RB_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_bad_run <= {MBT_GLK_RB_CNT_W{1'b0}};
    end else if (mbt_reg_cfg_load) begin
      mbt_glk_bad_run <= {MBT_GLK_RB_CNT_W{1'b0}};
    end else if (mbt_glk_valid_s3) begin
      if (!mbt_glk_bad_s3 || mbt_glk_rb_trip_s3) begin
        mbt_glk_bad_run <= {MBT_GLK_RB_CNT_W{1'b0}};
      end else begin
        mbt_glk_bad_run <= mbt_glk_bad_run_next[MBT_GLK_RB_CNT_W-1:0];
      end
    end
  end

endmodule
