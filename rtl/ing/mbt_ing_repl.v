// ============================================================================
// mbt_ing_repl.v : bad-channel replacement and sample stream
// ============================================================================

module mbt_ing_repl (
    clk,
    rst_n,
    mbt_ing_cor_valid_s4,
    mbt_ing_cor_kind_s4,
    mbt_ing_cor_data_s4,
    mbt_ing_cor_bad_s4,
    mbt_ing_cor_ch_s4,
    mbt_ing_cor_rg_s4,
    mbt_ing_smp_valid,
    mbt_ing_smp_kind,
    mbt_ing_smp_data,
    mbt_ing_smp_ch,
    mbt_ing_smp_rg
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ing_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_ing_cor_valid_s4;
  input wire [MBT_KIND_W-1:0] mbt_ing_cor_kind_s4;
  input wire [MBT_SAMPLE_W-1:0] mbt_ing_cor_data_s4;
  input wire mbt_ing_cor_bad_s4;
  input wire [MBT_ING_CH_W-1:0] mbt_ing_cor_ch_s4;
  input wire [MBT_ING_RG_W-1:0] mbt_ing_cor_rg_s4;
  output reg mbt_ing_smp_valid;
  output reg [MBT_KIND_W-1:0] mbt_ing_smp_kind;
  output reg [MBT_SAMPLE_W-1:0] mbt_ing_smp_data;
  output reg [MBT_ING_CH_W-1:0] mbt_ing_smp_ch;
  output reg [MBT_ING_RG_W-1:0] mbt_ing_smp_rg;

  localparam [MBT_SAMPLE_W-1:0] SAMPLE_MIN = 24'd1;

  // ==========================================================================
  // Holding stage
  // ==========================================================================
  // A sample is held until the next token arrives, which is its right
  // neighbour when both share a row group. Every sample is followed by a
  // token of its own packet (a sample, CLOSE or runt end), so nothing stays
  // held once a packet has ended. Other tokens leave after one cycle.
  reg                     mbt_ing_hold_valid_s5;
  reg  [  MBT_KIND_W-1:0] mbt_ing_hold_kind_s5;
  reg  [MBT_SAMPLE_W-1:0] mbt_ing_hold_data_s5;
  reg                     mbt_ing_hold_bad_s5;
  reg  [MBT_ING_CH_W-1:0] mbt_ing_hold_ch_s5;
  reg  [MBT_ING_RG_W-1:0] mbt_ing_hold_rg_s5;

  // left neighbour and previous output
  reg  [MBT_SAMPLE_W-1:0] mbt_ing_left_data_q;
  reg                     mbt_ing_left_good_q;
  reg  [MBT_SAMPLE_W-1:0] mbt_ing_prev_out_q;

  wire                    mbt_ing_hold_smp;
  wire                    mbt_ing_release;
  wire                    mbt_ing_left_ok;
  wire                    mbt_ing_right_ok;
  // Bit 0 of the rounded pair sum is dropped by the halving
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  MBT_SAMPLE_W:0] mbt_ing_pair_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [MBT_SAMPLE_W-1:0] mbt_ing_out_data;

  assign mbt_ing_hold_smp = (mbt_ing_hold_kind_s5 == MBT_KIND_SAMPLE);
  assign mbt_ing_release  = mbt_ing_hold_valid_s5 && (!mbt_ing_hold_smp || mbt_ing_cor_valid_s4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_hold_valid_s5 <= 1'b0;
      mbt_ing_hold_kind_s5  <= MBT_KIND_SAMPLE;
      mbt_ing_hold_data_s5  <= {MBT_SAMPLE_W{1'b0}};
      mbt_ing_hold_bad_s5   <= 1'b0;
      mbt_ing_hold_ch_s5    <= {MBT_ING_CH_W{1'b0}};
      mbt_ing_hold_rg_s5    <= {MBT_ING_RG_W{1'b0}};
    end else if (mbt_ing_cor_valid_s4) begin
      mbt_ing_hold_valid_s5 <= 1'b1;
      mbt_ing_hold_kind_s5  <= mbt_ing_cor_kind_s4;
      mbt_ing_hold_data_s5  <= mbt_ing_cor_data_s4;
      mbt_ing_hold_bad_s5   <= mbt_ing_cor_bad_s4;
      mbt_ing_hold_ch_s5    <= mbt_ing_cor_ch_s4;
      mbt_ing_hold_rg_s5    <= mbt_ing_cor_rg_s4;
    end else if (mbt_ing_release) begin
      mbt_ing_hold_valid_s5 <= 1'b0;
    end
  end

  // ==========================================================================
  // Replacement
  // ==========================================================================
  assign mbt_ing_left_ok = (mbt_ing_hold_ch_s5 != {MBT_ING_CH_W{1'b0}}) && mbt_ing_left_good_q;
  assign mbt_ing_right_ok = mbt_ing_cor_valid_s4 && (mbt_ing_cor_kind_s4 == MBT_KIND_SAMPLE) &&
      (mbt_ing_cor_rg_s4 == mbt_ing_hold_rg_s5) && !mbt_ing_cor_bad_s4;
  assign mbt_ing_pair_sum = {1'b0, mbt_ing_left_data_q} + {1'b0, mbt_ing_cor_data_s4} + 1'b1;

  always @(*) begin
    mbt_ing_out_data = mbt_ing_hold_data_s5;
    if (mbt_ing_hold_bad_s5) begin
      case ({
        mbt_ing_left_ok, mbt_ing_right_ok
      })
        2'b11:   mbt_ing_out_data = mbt_ing_pair_sum[MBT_SAMPLE_W:1];
        2'b10:   mbt_ing_out_data = mbt_ing_left_data_q;
        2'b01:   mbt_ing_out_data = mbt_ing_cor_data_s4;
        default: mbt_ing_out_data = mbt_ing_prev_out_q;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_left_data_q <= {MBT_SAMPLE_W{1'b0}};
      mbt_ing_left_good_q <= 1'b0;
      mbt_ing_prev_out_q  <= SAMPLE_MIN;
    end else if (mbt_ing_release) begin
      if (mbt_ing_hold_smp) begin
        mbt_ing_left_data_q <= mbt_ing_hold_data_s5;
        mbt_ing_left_good_q <= !mbt_ing_hold_bad_s5;
        mbt_ing_prev_out_q  <= mbt_ing_out_data;
      end else if (mbt_ing_hold_kind_s5 == MBT_KIND_I0) begin
        mbt_ing_prev_out_q <= (mbt_ing_hold_data_s5 == {MBT_SAMPLE_W{1'b0}}) ?
            SAMPLE_MIN : mbt_ing_hold_data_s5;
      end
    end
  end

  // ==========================================================================
  // Sample stream
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_smp_valid <= 1'b0;
      mbt_ing_smp_kind  <= MBT_KIND_SAMPLE;
      mbt_ing_smp_data  <= {MBT_SAMPLE_W{1'b0}};
      mbt_ing_smp_ch    <= {MBT_ING_CH_W{1'b0}};
      mbt_ing_smp_rg    <= {MBT_ING_RG_W{1'b0}};
    end else begin
      mbt_ing_smp_valid <= mbt_ing_release && (mbt_ing_hold_kind_s5 != MBT_ING_KIND_END);
      mbt_ing_smp_kind  <= mbt_ing_hold_kind_s5;
      mbt_ing_smp_data  <= {MBT_SAMPLE_W{1'b0}};
      mbt_ing_smp_ch    <= {MBT_ING_CH_W{1'b0}};
      mbt_ing_smp_rg    <= {MBT_ING_RG_W{1'b0}};
      if (mbt_ing_hold_smp) begin
        mbt_ing_smp_data <= mbt_ing_out_data;
        mbt_ing_smp_ch   <= mbt_ing_hold_ch_s5;
        mbt_ing_smp_rg   <= mbt_ing_hold_rg_s5;
      end else if (mbt_ing_hold_kind_s5 == MBT_KIND_I0) begin
        mbt_ing_smp_data <= mbt_ing_hold_data_s5;
      end
    end
  end

endmodule
