// ============================================================================
// mbt_fit_opp.v : opposite entry corrected by the odd part
// ============================================================================

module mbt_fit_opp (
    clk,
    rst_n,
    mbt_fit_in_valid,
    mbt_fit_in_metric,
    mbt_fit_in_pred_only,
    mbt_fit_in_weight,
    mbt_fit_ring_rdata,
    mbt_fit_rd_leave,
    mbt_fit_rd_opp,
    mbt_fit_rd_recent,
    mbt_fit_rd_older,
    mbt_fit_opp_allowed,
    mbt_fit_corr_allowed,
    mbt_fit_opp_valid,
    mbt_fit_opp_ok,
    mbt_fit_opp_metric
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_fit_in_valid;
  input wire [MBT_P_W-1:0] mbt_fit_in_metric;
  input wire mbt_fit_in_pred_only;
  input wire [MBT_Q15_W-1:0] mbt_fit_in_weight;
  // The angle field of the entries is not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MBT_FIT_ENTRY_W-1:0] mbt_fit_ring_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire mbt_fit_rd_leave;
  input wire mbt_fit_rd_opp;
  input wire mbt_fit_rd_recent;
  input wire mbt_fit_rd_older;
  input wire mbt_fit_opp_allowed;
  input wire mbt_fit_corr_allowed;
  output reg mbt_fit_opp_valid;
  output reg mbt_fit_opp_ok;
  output reg [MBT_P_W-1:0] mbt_fit_opp_metric;

  localparam ODD_W = MBT_P_W + 1;
  localparam EXT_W = MBT_FIT_OP_W;
  localparam PROD_W = MBT_Q15_W + 1 + EXT_W;

  wire [MBT_P_W-1:0] mbt_fit_ring_p;
  wire               mbt_fit_ring_ok;

  assign mbt_fit_ring_p  = mbt_fit_ring_rdata[MBT_FIT_ENT_P_LSB+:MBT_P_W];
  assign mbt_fit_ring_ok = mbt_fit_ring_rdata[MBT_FIT_ENT_VALID];

  // ==========================================================================
  // Values of the slot
  // ==========================================================================
  // Records are at least MBT_FIT_II cycles apart and every value below is
  // used within the slot, so one register per value is enough.
  reg        [  MBT_P_W-1:0] mbt_fit_p0;
  reg                        mbt_fit_p0_ok;
  reg        [MBT_Q15_W-1:0] mbt_fit_weight;
  reg signed [    ODD_W-1:0] mbt_fit_odd_new;
  reg                        mbt_fit_p1_ok;
  reg        [  MBT_P_W-1:0] mbt_fit_popp;
  reg                        mbt_fit_popp_ok;
  reg                        mbt_fit_corr_ok;
  reg        [  MBT_P_W-1:0] mbt_fit_p2;
  reg                        mbt_fit_p2_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_p0      <= {MBT_P_W{1'b0}};
      mbt_fit_p0_ok   <= 1'b0;
      mbt_fit_weight  <= {MBT_Q15_W{1'b0}};
      mbt_fit_odd_new <= {ODD_W{1'b0}};
      mbt_fit_p1_ok   <= 1'b0;
      mbt_fit_popp    <= {MBT_P_W{1'b0}};
      mbt_fit_popp_ok <= 1'b0;
      mbt_fit_corr_ok <= 1'b0;
      mbt_fit_p2      <= {MBT_P_W{1'b0}};
      mbt_fit_p2_ok   <= 1'b0;
    end else begin
      if (mbt_fit_in_valid) begin
        mbt_fit_p0     <= mbt_fit_in_metric;
        mbt_fit_p0_ok  <= !mbt_fit_in_pred_only;
        mbt_fit_weight <= mbt_fit_in_weight;
      end
      if (mbt_fit_rd_leave) begin
        mbt_fit_odd_new <= $signed({1'b0, mbt_fit_p0}) - $signed({1'b0, mbt_fit_ring_p});
        mbt_fit_p1_ok   <= mbt_fit_ring_ok;
      end
      if (mbt_fit_rd_opp) begin
        mbt_fit_popp    <= mbt_fit_ring_p;
        mbt_fit_popp_ok <= mbt_fit_opp_allowed && mbt_fit_ring_ok;
        mbt_fit_corr_ok <= mbt_fit_corr_allowed;
      end
      if (mbt_fit_rd_recent) begin
        mbt_fit_p2    <= mbt_fit_ring_p;
        mbt_fit_p2_ok <= mbt_fit_ring_ok;
      end
    end
  end

  // ==========================================================================
  // Extrapolated odd part
  // ==========================================================================
  wire signed [ODD_W-1:0] mbt_fit_odd_old;
  wire signed [ODD_W+1:0] mbt_fit_extra;
  wire                    mbt_fit_apply;

  assign mbt_fit_odd_old = $signed({1'b0, mbt_fit_p2}) - $signed({1'b0, mbt_fit_ring_p});
  assign mbt_fit_extra = {mbt_fit_odd_new[ODD_W-1], mbt_fit_odd_new, 1'b0} -
      {{2{mbt_fit_odd_old[ODD_W-1]}}, mbt_fit_odd_old};
  assign mbt_fit_apply = mbt_fit_popp_ok && mbt_fit_corr_ok && mbt_fit_p0_ok && mbt_fit_p1_ok &&
      mbt_fit_p2_ok && mbt_fit_ring_ok;

  // A correction that does not apply is carried as zero, so the weighted
  // term and the sum below leave the plain opposite entry.
  reg signed [  EXT_W-1:0] mbt_fit_extra_s6;
  reg                      mbt_fit_popp_ok_s6;
  reg        [MBT_P_W-1:0] mbt_fit_popp_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_extra_s6   <= {EXT_W{1'b0}};
      mbt_fit_popp_ok_s6 <= 1'b0;
      mbt_fit_popp_s6    <= {MBT_P_W{1'b0}};
    end else if (mbt_fit_rd_older) begin
      if (!mbt_fit_apply) begin
        mbt_fit_extra_s6 <= {EXT_W{1'b0}};
      end else if (mbt_fit_extra < -(1 <<< (EXT_W - 1))) begin
        mbt_fit_extra_s6 <= {1'b1, {(EXT_W - 1) {1'b0}}};
      end else if (mbt_fit_extra > (1 <<< (EXT_W - 1)) - 1) begin
        mbt_fit_extra_s6 <= {1'b0, {(EXT_W - 1) {1'b1}}};
      end else begin
        mbt_fit_extra_s6 <= mbt_fit_extra[EXT_W-1:0];
      end
      mbt_fit_popp_ok_s6 <= mbt_fit_popp_ok;
      mbt_fit_popp_s6    <= mbt_fit_popp;
    end
  end

  // ==========================================================================
  // Weighted correction and sum
  // ==========================================================================
  reg                      mbt_fit_valid_s6;
  reg                      mbt_fit_valid_s7;
  reg signed [ PROD_W-1:0] mbt_fit_weighted_s7;
  reg                      mbt_fit_popp_ok_s7;
  reg        [MBT_P_W-1:0] mbt_fit_popp_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_valid_s6  <= 1'b0;
      mbt_fit_valid_s7  <= 1'b0;
      mbt_fit_opp_valid <= 1'b0;
    end else begin
      mbt_fit_valid_s6  <= mbt_fit_rd_older;
      mbt_fit_valid_s7  <= mbt_fit_valid_s6;
      mbt_fit_opp_valid <= mbt_fit_valid_s7;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_weighted_s7 <= {PROD_W{1'b0}};
      mbt_fit_popp_ok_s7  <= 1'b0;
      mbt_fit_popp_s7     <= {MBT_P_W{1'b0}};
    end else if (mbt_fit_valid_s6) begin
      mbt_fit_weighted_s7 <= $signed({1'b0, mbt_fit_weight}) * mbt_fit_extra_s6;
      mbt_fit_popp_ok_s7  <= mbt_fit_popp_ok_s6;
      mbt_fit_popp_s7     <= mbt_fit_popp_s6;
    end
  end

  // rshr(omega * e', 15) lies within 18 bits signed
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] mbt_fit_corr_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EXT_W:0] mbt_fit_corr_sum;

  assign mbt_fit_corr_round = (mbt_fit_weighted_s7 + (1 <<< 14)) >>> 15;
  assign mbt_fit_corr_sum = $signed(
      {{(EXT_W + 1 - MBT_P_W) {1'b0}}, mbt_fit_popp_s7}
  ) + {mbt_fit_corr_round[EXT_W-1], mbt_fit_corr_round[EXT_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_opp_ok     <= 1'b0;
      mbt_fit_opp_metric <= {MBT_P_W{1'b0}};
    end else if (mbt_fit_valid_s7) begin
      mbt_fit_opp_ok <= mbt_fit_popp_ok_s7;
      if (mbt_fit_corr_sum < 0) begin
        mbt_fit_opp_metric <= {MBT_P_W{1'b0}};
      end else if (mbt_fit_corr_sum > $signed(
              {{(EXT_W + 1 - MBT_P_W) {1'b0}}, {MBT_P_W{1'b1}}}
          )) begin
        mbt_fit_opp_metric <= {MBT_P_W{1'b1}};
      end else begin
        mbt_fit_opp_metric <= mbt_fit_corr_sum[MBT_P_W-1:0];
      end
    end
  end

endmodule
