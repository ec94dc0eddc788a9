// ============================================================================
// mbt_ang_div.v : mean increment divider, two bits per cycle
// ============================================================================

module mbt_ang_div (
    clk,
    rst_n,
    mbt_ang_div_abort,
    mbt_ang_div_start,
    mbt_ang_div_dividend,
    mbt_ang_div_divisor,
    mbt_ang_div_quotient
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ang_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_ang_div_abort;
  input wire mbt_ang_div_start;
  input wire [MBT_ANG_DIVD_W-1:0] mbt_ang_div_dividend;
  input wire [MBT_ANG_CNT_W-1:0] mbt_ang_div_divisor;
  output wire [MBT_INCR_W-1:0] mbt_ang_div_quotient;

  localparam REM_W = MBT_ANG_CNT_W + 1;
  localparam STEP_W = 5;
  localparam [STEP_W-1:0] STEPS = 5'd17;  // MBT_ANG_DIVD_W / 2

  reg  [MBT_ANG_DIVD_W-1:0] mbt_ang_div_bits;
  reg  [MBT_ANG_DIVD_W-1:0] mbt_ang_div_quot;
  reg  [ MBT_ANG_CNT_W-1:0] mbt_ang_div_den;
  reg  [ MBT_ANG_CNT_W-1:0] mbt_ang_div_rem;
  reg  [        STEP_W-1:0] mbt_ang_div_left;

  // --------------------------------------------------------------------------
  // Two restoring steps
  // --------------------------------------------------------------------------
  wire [         REM_W-1:0] mbt_ang_div_trial1;
  wire                      mbt_ang_div_take1;
  wire [ MBT_ANG_CNT_W-1:0] mbt_ang_div_rem1;
  wire [         REM_W-1:0] mbt_ang_div_trial2;
  wire                      mbt_ang_div_take2;
  wire [ MBT_ANG_CNT_W-1:0] mbt_ang_div_rem2;
  wire [         REM_W-1:0] mbt_ang_div_diff1;
  wire [         REM_W-1:0] mbt_ang_div_diff2;

  assign mbt_ang_div_trial1 = {mbt_ang_div_rem, mbt_ang_div_bits[MBT_ANG_DIVD_W-1]};
  assign mbt_ang_div_diff1 = mbt_ang_div_trial1 - {1'b0, mbt_ang_div_den};
  assign mbt_ang_div_take1 = !mbt_ang_div_diff1[REM_W-1] || mbt_ang_div_trial1[REM_W-1];
  assign mbt_ang_div_rem1   = mbt_ang_div_take1 ? mbt_ang_div_diff1[MBT_ANG_CNT_W-1:0] :
      mbt_ang_div_trial1[MBT_ANG_CNT_W-1:0];

  assign mbt_ang_div_trial2 = {mbt_ang_div_rem1, mbt_ang_div_bits[MBT_ANG_DIVD_W-2]};
  assign mbt_ang_div_diff2 = mbt_ang_div_trial2 - {1'b0, mbt_ang_div_den};
  assign mbt_ang_div_take2 = !mbt_ang_div_diff2[REM_W-1] || mbt_ang_div_trial2[REM_W-1];
  assign mbt_ang_div_rem2   = mbt_ang_div_take2 ? mbt_ang_div_diff2[MBT_ANG_CNT_W-1:0] :
      mbt_ang_div_trial2[MBT_ANG_CNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_div_bits <= {MBT_ANG_DIVD_W{1'b0}};
      mbt_ang_div_quot <= {MBT_ANG_DIVD_W{1'b0}};
      mbt_ang_div_den  <= {MBT_ANG_CNT_W{1'b0}};
      mbt_ang_div_rem  <= {MBT_ANG_CNT_W{1'b0}};
      mbt_ang_div_left <= {STEP_W{1'b0}};
    end else if (mbt_ang_div_abort) begin
      mbt_ang_div_left <= {STEP_W{1'b0}};
    end else if (mbt_ang_div_start) begin
      mbt_ang_div_bits <= mbt_ang_div_dividend;
      mbt_ang_div_quot <= {MBT_ANG_DIVD_W{1'b0}};
      mbt_ang_div_den  <= mbt_ang_div_divisor;
      mbt_ang_div_rem  <= {MBT_ANG_CNT_W{1'b0}};
      mbt_ang_div_left <= STEPS;
    end else if (mbt_ang_div_left != {STEP_W{1'b0}}) begin
      mbt_ang_div_bits <= {mbt_ang_div_bits[MBT_ANG_DIVD_W-3:0], 2'b00};
      mbt_ang_div_quot <= {
        mbt_ang_div_quot[MBT_ANG_DIVD_W-3:0], mbt_ang_div_take1, mbt_ang_div_take2
      };
      mbt_ang_div_rem <= mbt_ang_div_rem2;
      mbt_ang_div_left <= mbt_ang_div_left - 1'b1;
    end
  end

  // The two top quotient bits are zero because every rotation has at least
  // two views.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] mbt_ang_div_quot_top;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_ang_div_quot_top = mbt_ang_div_quot[MBT_ANG_DIVD_W-1:MBT_INCR_W];
  assign mbt_ang_div_quotient = mbt_ang_div_quot[MBT_INCR_W-1:0];

endmodule
