// ============================================================================
// mbt_ecg_hist.v : R-R interval history and exact sum
// ============================================================================

module mbt_ecg_hist (
    clk,
    rst_n,
    mbt_reg_cfg_ecg_mcode,
    mbt_ecg_hist_clear,
    mbt_ecg_hist_add,
    mbt_ecg_hist_value,
    mbt_ecg_hist_count,
    mbt_ecg_hist_sum,
    mbt_ecg_hist_start
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_ECG_MCODE_W-1:0] mbt_reg_cfg_ecg_mcode;
  input wire mbt_ecg_hist_clear;
  input wire mbt_ecg_hist_add;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_hist_value;
  output reg [MBT_ECG_COUNT_W-1:0] mbt_ecg_hist_count;
  output reg [MBT_ECG_SUM_W-1:0] mbt_ecg_hist_sum;
  output reg mbt_ecg_hist_start;

  localparam [MBT_ECG_COUNT_W-1:0] ONE_INTERVAL = 4'd1;
  localparam [MBT_ECG_PTR_W-1:0] ONE_SLOT = 3'd1;

  // --------------------------------------------------------------------------
  // Size of the history
  // --------------------------------------------------------------------------
  wire [MBT_ECG_COUNT_W-1:0] mbt_ecg_hist_size;
  wire [  MBT_ECG_PTR_W-1:0] mbt_ecg_hist_wrap;
  wire                       mbt_ecg_hist_full;

  assign mbt_ecg_hist_size = ONE_INTERVAL << mbt_reg_cfg_ecg_mcode;
  assign mbt_ecg_hist_wrap = mbt_ecg_hist_size[MBT_ECG_PTR_W-1:0] - ONE_SLOT;
  assign mbt_ecg_hist_full = (mbt_ecg_hist_count == mbt_ecg_hist_size);

  // --------------------------------------------------------------------------
  // Ring
  // --------------------------------------------------------------------------
  // Once the history is full the slot at the pointer holds the oldest
  // interval. Every slot is written after a clear before it is read, so the
  // ring holds data only and is not reset.
  reg [MBT_ECG_TIME_W-1:0] mbt_ecg_hist_ring    [0:MBT_ECG_HIST_MAX-1];
  reg [ MBT_ECG_PTR_W-1:0] mbt_ecg_hist_ptr;
  reg [MBT_ECG_TIME_W-1:0] mbt_ecg_hist_new;
  reg [MBT_ECG_TIME_W-1:0] mbt_ecg_hist_old;
  reg                      mbt_ecg_hist_pending;

  always @(posedge clk) begin
    if (mbt_ecg_hist_add && !mbt_ecg_hist_clear) begin
      mbt_ecg_hist_ring[mbt_ecg_hist_ptr] <= mbt_ecg_hist_value;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_hist_ptr     <= {MBT_ECG_PTR_W{1'b0}};
      mbt_ecg_hist_count   <= {MBT_ECG_COUNT_W{1'b0}};
      mbt_ecg_hist_new     <= {MBT_ECG_TIME_W{1'b0}};
      mbt_ecg_hist_old     <= {MBT_ECG_TIME_W{1'b0}};
      mbt_ecg_hist_pending <= 1'b0;
    end else if (mbt_ecg_hist_clear) begin
      mbt_ecg_hist_ptr     <= {MBT_ECG_PTR_W{1'b0}};
      mbt_ecg_hist_count   <= {MBT_ECG_COUNT_W{1'b0}};
      mbt_ecg_hist_pending <= 1'b0;
    end else begin
      mbt_ecg_hist_pending <= mbt_ecg_hist_add;
      if (mbt_ecg_hist_add) begin
        mbt_ecg_hist_new <= mbt_ecg_hist_value;
        mbt_ecg_hist_old <= mbt_ecg_hist_full ? mbt_ecg_hist_ring[mbt_ecg_hist_ptr] :
            {MBT_ECG_TIME_W{1'b0}};
        mbt_ecg_hist_ptr <= (mbt_ecg_hist_ptr == mbt_ecg_hist_wrap) ? {MBT_ECG_PTR_W{1'b0}} :
            mbt_ecg_hist_ptr + ONE_SLOT;
        if (!mbt_ecg_hist_full) begin
          mbt_ecg_hist_count <= mbt_ecg_hist_count + ONE_INTERVAL;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sum, one cycle after the ring
  // --------------------------------------------------------------------------
  // The set computation starts in the cycle in which the new sum is seen.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_hist_sum   <= {MBT_ECG_SUM_W{1'b0}};
      mbt_ecg_hist_start <= 1'b0;
    end else if (mbt_ecg_hist_clear) begin
      mbt_ecg_hist_sum   <= {MBT_ECG_SUM_W{1'b0}};
      mbt_ecg_hist_start <= 1'b0;
    end else begin
      mbt_ecg_hist_start <= mbt_ecg_hist_pending && mbt_ecg_hist_full;
      if (mbt_ecg_hist_pending) begin
        mbt_ecg_hist_sum <= mbt_ecg_hist_sum + {3'b000, mbt_ecg_hist_new} -
            {3'b000, mbt_ecg_hist_old};
      end
    end
  end

endmodule
