// ============================================================================
// mbt_ecg_set.v : mean, reciprocal and thresholds of the R-R set
// ============================================================================

module mbt_ecg_set (
    clk,
    rst_n,
    mbt_reg_cfg_ecg_mcode,
    mbt_reg_cfg_ecg_tol,
    mbt_ecg_set_drop,
    mbt_ecg_set_abort,
    mbt_ecg_hist_start,
    mbt_ecg_hist_sum,
    mbt_ecg_set_switch,
    mbt_ecg_set_next_mean,
    mbt_ecg_set_valid,
    mbt_ecg_set_mean,
    mbt_ecg_set_lead,
    mbt_ecg_set_recip,
    mbt_ecg_set_l1,
    mbt_ecg_set_h1,
    mbt_ecg_set_l2,
    mbt_ecg_set_h2
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_ECG_MCODE_W-1:0] mbt_reg_cfg_ecg_mcode;
  input wire [MBT_ECG_TOL_W-1:0] mbt_reg_cfg_ecg_tol;
  input wire mbt_ecg_set_drop;
  input wire mbt_ecg_set_abort;
  input wire mbt_ecg_hist_start;
  input wire [MBT_ECG_SUM_W-1:0] mbt_ecg_hist_sum;
  output reg mbt_ecg_set_switch;
  output wire [MBT_ECG_TIME_W-1:0] mbt_ecg_set_next_mean;
  output reg mbt_ecg_set_valid;
  output reg [MBT_ECG_TIME_W-1:0] mbt_ecg_set_mean;
  output reg [MBT_ECG_LEAD_W-1:0] mbt_ecg_set_lead;
  output reg [MBT_ECG_RECIP_W-1:0] mbt_ecg_set_recip;
  output reg [MBT_ECG_THR_W-1:0] mbt_ecg_set_l1;
  output reg [MBT_ECG_THR_W-1:0] mbt_ecg_set_h1;
  output reg [MBT_ECG_THR_W-1:0] mbt_ecg_set_l2;
  output reg [MBT_ECG_THR_W-1:0] mbt_ecg_set_h2;

  localparam TIME_W = MBT_ECG_TIME_W;
  localparam [MBT_ECG_STEP_W-1:0] DIV_STEPS = MBT_ECG_DIV_STEPS;
  localparam [MBT_ECG_STEP_W-1:0] MUL_STEPS = MBT_ECG_TOL_W;
  localparam [MBT_ECG_STEP_W-1:0] ONE_STEP = 6'd1;

  // ==========================================================================
  // Mean and leading one
  // ==========================================================================
  // The sum of 8 intervals is below 2^35, so every shift leaves 32 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ MBT_ECG_SUM_W-1:0] mbt_ecg_set_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [        TIME_W-1:0] mbt_ecg_set_mean_in;
  wire    [        TIME_W-1:0] mbt_ecg_set_fill1;
  wire    [        TIME_W-1:0] mbt_ecg_set_fill2;
  wire    [        TIME_W-1:0] mbt_ecg_set_fill4;
  wire    [        TIME_W-1:0] mbt_ecg_set_fill8;
  wire    [        TIME_W-1:0] mbt_ecg_set_smear;
  reg     [MBT_ECG_LEAD_W-1:0] mbt_ecg_set_lead_in;
  integer                      bit_index;

  assign mbt_ecg_set_shifted = mbt_ecg_hist_sum >> mbt_reg_cfg_ecg_mcode;
  assign mbt_ecg_set_mean_in = mbt_ecg_set_shifted[TIME_W-1:0];

  // ones from the leading one down, so the first remainder is 2^q - 1
  assign mbt_ecg_set_fill1   = mbt_ecg_set_mean_in | (mbt_ecg_set_mean_in >> 1);
  assign mbt_ecg_set_fill2   = mbt_ecg_set_fill1 | (mbt_ecg_set_fill1 >> 2);
  assign mbt_ecg_set_fill4   = mbt_ecg_set_fill2 | (mbt_ecg_set_fill2 >> 4);
  assign mbt_ecg_set_fill8   = mbt_ecg_set_fill4 | (mbt_ecg_set_fill4 >> 8);
  assign mbt_ecg_set_smear   = mbt_ecg_set_fill8 | (mbt_ecg_set_fill8 >> 16);

  always @* begin
    mbt_ecg_set_lead_in = {MBT_ECG_LEAD_W{1'b0}};
    for (bit_index = 1; bit_index < TIME_W; bit_index = bit_index + 1) begin
      if (mbt_ecg_set_mean_in[bit_index]) begin
        mbt_ecg_set_lead_in = bit_index[MBT_ECG_LEAD_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Reciprocal, one quotient bit per cycle
  // ==========================================================================
  // R = floor((2^(32+q) - 1) / mean). The dividend is 2^q - 1 followed by 32
  // ones, so the remainder starts at 2^q - 1 and takes a one in every step.
  reg  [        TIME_W-1:0] mbt_ecg_set_den;
  reg  [MBT_ECG_LEAD_W-1:0] mbt_ecg_set_den_lead;
  reg  [        TIME_W-1:0] mbt_ecg_set_rem;
  reg  [        TIME_W-1:0] mbt_ecg_set_quot;
  reg  [MBT_ECG_STEP_W-1:0] mbt_ecg_set_div_left;
  wire [          TIME_W:0] mbt_ecg_set_trial;
  wire [          TIME_W:0] mbt_ecg_set_diff;
  wire                      mbt_ecg_set_take;

  assign mbt_ecg_set_trial = {mbt_ecg_set_rem, 1'b1};
  assign mbt_ecg_set_diff  = mbt_ecg_set_trial - {1'b0, mbt_ecg_set_den};
  assign mbt_ecg_set_take  = !mbt_ecg_set_diff[TIME_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_set_den      <= {TIME_W{1'b0}};
      mbt_ecg_set_den_lead <= {MBT_ECG_LEAD_W{1'b0}};
      mbt_ecg_set_rem      <= {TIME_W{1'b0}};
      mbt_ecg_set_quot     <= {TIME_W{1'b0}};
      mbt_ecg_set_div_left <= {MBT_ECG_STEP_W{1'b0}};
      mbt_ecg_set_switch   <= 1'b0;
    end else if (mbt_ecg_set_drop || mbt_ecg_set_abort) begin
      mbt_ecg_set_div_left <= {MBT_ECG_STEP_W{1'b0}};
      mbt_ecg_set_switch   <= 1'b0;
    end else if (mbt_ecg_hist_start) begin
      mbt_ecg_set_den      <= mbt_ecg_set_mean_in;
      mbt_ecg_set_den_lead <= mbt_ecg_set_lead_in;
      mbt_ecg_set_rem      <= mbt_ecg_set_smear >> 1;
      mbt_ecg_set_quot     <= {TIME_W{1'b0}};
      mbt_ecg_set_div_left <= DIV_STEPS;
      mbt_ecg_set_switch   <= 1'b0;
    end else begin
      mbt_ecg_set_switch <= (mbt_ecg_set_div_left == ONE_STEP);
      if (mbt_ecg_set_div_left != {MBT_ECG_STEP_W{1'b0}}) begin
        mbt_ecg_set_rem <= mbt_ecg_set_take ? mbt_ecg_set_diff[TIME_W-1:0] :
            mbt_ecg_set_trial[TIME_W-1:0];
        mbt_ecg_set_quot <= {mbt_ecg_set_quot[TIME_W-2:0], mbt_ecg_set_take};
        mbt_ecg_set_div_left <= mbt_ecg_set_div_left - ONE_STEP;
      end
    end
  end

  assign mbt_ecg_set_next_mean = mbt_ecg_set_den;

  // ==========================================================================
  // Tolerance, one multiplier bit per cycle
  // ==========================================================================
  reg  [  MBT_ECG_TOLPROD_W-1:0] mbt_ecg_set_acc;
  reg  [      MBT_ECG_TOL_W-1:0] mbt_ecg_set_tol_bits;
  reg  [     MBT_ECG_STEP_W-1:0] mbt_ecg_set_mul_left;
  wire [  MBT_ECG_TOLPROD_W-1:0] mbt_ecg_set_addend;
  wire [MBT_ECG_TOLERANCE_W-1:0] mbt_ecg_set_t;

  assign mbt_ecg_set_addend = mbt_ecg_set_tol_bits[MBT_ECG_TOL_W-1] ?
      {{(MBT_ECG_TOLPROD_W - TIME_W) {1'b0}}, mbt_ecg_set_den} : {MBT_ECG_TOLPROD_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_set_acc      <= {MBT_ECG_TOLPROD_W{1'b0}};
      mbt_ecg_set_tol_bits <= {MBT_ECG_TOL_W{1'b0}};
      mbt_ecg_set_mul_left <= {MBT_ECG_STEP_W{1'b0}};
    end else if (mbt_ecg_set_drop || mbt_ecg_set_abort) begin
      mbt_ecg_set_mul_left <= {MBT_ECG_STEP_W{1'b0}};
    end else if (mbt_ecg_hist_start) begin
      mbt_ecg_set_acc      <= {MBT_ECG_TOLPROD_W{1'b0}};
      mbt_ecg_set_tol_bits <= mbt_reg_cfg_ecg_tol;
      mbt_ecg_set_mul_left <= MUL_STEPS;
    end else if (mbt_ecg_set_mul_left != {MBT_ECG_STEP_W{1'b0}}) begin
      mbt_ecg_set_acc      <= {mbt_ecg_set_acc[MBT_ECG_TOLPROD_W-2:0], 1'b0} + mbt_ecg_set_addend;
      mbt_ecg_set_tol_bits <= {mbt_ecg_set_tol_bits[MBT_ECG_TOL_W-2:0], 1'b0};
      mbt_ecg_set_mul_left <= mbt_ecg_set_mul_left - ONE_STEP;
    end
  end

  assign mbt_ecg_set_t = mbt_ecg_set_acc[MBT_ECG_TOLPROD_W-1:16];

  // ==========================================================================
  // Set in use
  // ==========================================================================
  // The multiplier ends 15 cycles before the divider, so the thresholds are
  // settled in the switch cycle.
  wire [MBT_ECG_THR_W-1:0] mbt_ecg_set_once;
  wire [MBT_ECG_THR_W-1:0] mbt_ecg_set_twice;
  wire [MBT_ECG_THR_W-1:0] mbt_ecg_set_margin;

  assign mbt_ecg_set_once   = {2'b00, mbt_ecg_set_den};
  assign mbt_ecg_set_twice  = {1'b0, mbt_ecg_set_den, 1'b0};
  assign mbt_ecg_set_margin = {1'b0, mbt_ecg_set_t};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_set_valid <= 1'b0;
      mbt_ecg_set_mean  <= {TIME_W{1'b0}};
      mbt_ecg_set_lead  <= {MBT_ECG_LEAD_W{1'b0}};
      mbt_ecg_set_recip <= {MBT_ECG_RECIP_W{1'b0}};
      mbt_ecg_set_l1    <= {MBT_ECG_THR_W{1'b0}};
      mbt_ecg_set_h1    <= {MBT_ECG_THR_W{1'b0}};
      mbt_ecg_set_l2    <= {MBT_ECG_THR_W{1'b0}};
      mbt_ecg_set_h2    <= {MBT_ECG_THR_W{1'b0}};
    end else if (mbt_ecg_set_drop) begin
      mbt_ecg_set_valid <= 1'b0;
      mbt_ecg_set_mean  <= {TIME_W{1'b0}};
      mbt_ecg_set_lead  <= {MBT_ECG_LEAD_W{1'b0}};
      mbt_ecg_set_recip <= {MBT_ECG_RECIP_W{1'b0}};
      mbt_ecg_set_l1    <= {MBT_ECG_THR_W{1'b0}};
      mbt_ecg_set_h1    <= {MBT_ECG_THR_W{1'b0}};
      mbt_ecg_set_l2    <= {MBT_ECG_THR_W{1'b0}};
      mbt_ecg_set_h2    <= {MBT_ECG_THR_W{1'b0}};
    end else if (mbt_ecg_set_abort) begin
      mbt_ecg_set_valid <= 1'b0;
    end else if (mbt_ecg_set_switch) begin
      mbt_ecg_set_valid <= 1'b1;
      mbt_ecg_set_mean  <= mbt_ecg_set_den;
      mbt_ecg_set_lead  <= mbt_ecg_set_den_lead;
      mbt_ecg_set_recip <= mbt_ecg_set_quot;
      mbt_ecg_set_l1    <= mbt_ecg_set_once - mbt_ecg_set_margin;
      mbt_ecg_set_h1    <= mbt_ecg_set_once + mbt_ecg_set_margin;
      mbt_ecg_set_l2    <= mbt_ecg_set_twice - mbt_ecg_set_margin;
      mbt_ecg_set_h2    <= mbt_ecg_set_twice + mbt_ecg_set_margin;
    end
  end

endmodule
