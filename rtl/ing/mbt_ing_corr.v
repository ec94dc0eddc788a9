// ============================================================================
// mbt_ing_corr.v : offset, gain and clamp pipeline
// ============================================================================

module mbt_ing_corr (
    clk,
    rst_n,
    mbt_ing_tok_valid,
    mbt_ing_tok_kind,
    mbt_ing_tok_data,
    mbt_ing_tok_ch,
    mbt_ing_tok_rg,
    mbt_ing_gtab_word,
    mbt_ing_cor_valid_s4,
    mbt_ing_cor_kind_s4,
    mbt_ing_cor_data_s4,
    mbt_ing_cor_bad_s4,
    mbt_ing_cor_ch_s4,
    mbt_ing_cor_rg_s4
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ing_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_ing_tok_valid;
  input wire [MBT_KIND_W-1:0] mbt_ing_tok_kind;
  input wire [MBT_SAMPLE_W-1:0] mbt_ing_tok_data;
  input wire [MBT_ING_CH_W-1:0] mbt_ing_tok_ch;
  input wire [MBT_ING_RG_W-1:0] mbt_ing_tok_rg;
  input wire [MBT_GTAB_W-1:0] mbt_ing_gtab_word;
  output reg mbt_ing_cor_valid_s4;
  output reg [MBT_KIND_W-1:0] mbt_ing_cor_kind_s4;
  output reg [MBT_SAMPLE_W-1:0] mbt_ing_cor_data_s4;
  output reg mbt_ing_cor_bad_s4;
  output reg [MBT_ING_CH_W-1:0] mbt_ing_cor_ch_s4;
  output reg [MBT_ING_RG_W-1:0] mbt_ing_cor_rg_s4;

  localparam [MBT_GTAB_GAIN_W-1:0] GAIN_ONE = 16'h4000;
  localparam [MBT_SAMPLE_W-1:0] SAMPLE_MIN = 24'd1;

  // ==========================================================================
  // Stage 1: table word arrives, subtract the offset
  // ==========================================================================
  // Tokens other than samples pass the datapath unchanged with a zero offset
  // and a gain of 1.0, which reproduces their data exactly.
  reg                       mbt_ing_valid_s1;
  reg  [    MBT_KIND_W-1:0] mbt_ing_kind_s1;
  reg  [  MBT_SAMPLE_W-1:0] mbt_ing_raw_s1;
  reg  [  MBT_ING_CH_W-1:0] mbt_ing_ch_s1;
  reg  [  MBT_ING_RG_W-1:0] mbt_ing_rg_s1;
  wire                      mbt_ing_is_smp_s1;
  wire [MBT_GTAB_OFS_W-1:0] mbt_ing_ofs_s1;
  wire [MBT_ING_DIFF_W-1:0] mbt_ing_diff_s1;

  assign mbt_ing_is_smp_s1 = (mbt_ing_kind_s1 == MBT_KIND_SAMPLE);
  assign mbt_ing_ofs_s1 = mbt_ing_is_smp_s1 ?
      mbt_ing_gtab_word[MBT_GTAB_OFS_LSB+:MBT_GTAB_OFS_W] : {MBT_GTAB_OFS_W{1'b0}};
  assign mbt_ing_diff_s1 = {1'b0, mbt_ing_raw_s1} -
      {{(MBT_ING_DIFF_W - MBT_GTAB_OFS_W) {1'b0}}, mbt_ing_ofs_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_valid_s1 <= 1'b0;
      mbt_ing_kind_s1  <= MBT_KIND_SAMPLE;
      mbt_ing_raw_s1   <= {MBT_SAMPLE_W{1'b0}};
      mbt_ing_ch_s1    <= {MBT_ING_CH_W{1'b0}};
      mbt_ing_rg_s1    <= {MBT_ING_RG_W{1'b0}};
    end else begin
      mbt_ing_valid_s1 <= mbt_ing_tok_valid;
      mbt_ing_kind_s1  <= mbt_ing_tok_kind;
      mbt_ing_raw_s1   <= mbt_ing_tok_data;
      mbt_ing_ch_s1    <= mbt_ing_tok_ch;
      mbt_ing_rg_s1    <= mbt_ing_tok_rg;
    end
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================
  reg                       mbt_ing_valid_s2;
  reg [     MBT_KIND_W-1:0] mbt_ing_kind_s2;
  reg [   MBT_SAMPLE_W-1:0] mbt_ing_diff_s2;
  reg [MBT_GTAB_GAIN_W-1:0] mbt_ing_gain_s2;
  reg                       mbt_ing_bad_s2;
  reg [   MBT_ING_CH_W-1:0] mbt_ing_ch_s2;
  reg [   MBT_ING_RG_W-1:0] mbt_ing_rg_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_valid_s2 <= 1'b0;
      mbt_ing_kind_s2  <= MBT_KIND_SAMPLE;
      mbt_ing_diff_s2  <= {MBT_SAMPLE_W{1'b0}};
      mbt_ing_gain_s2  <= {MBT_GTAB_GAIN_W{1'b0}};
      mbt_ing_bad_s2   <= 1'b0;
      mbt_ing_ch_s2    <= {MBT_ING_CH_W{1'b0}};
      mbt_ing_rg_s2    <= {MBT_ING_RG_W{1'b0}};
    end else begin
      mbt_ing_valid_s2 <= mbt_ing_valid_s1;
      mbt_ing_kind_s2 <= mbt_ing_kind_s1;
      mbt_ing_diff_s2  <= mbt_ing_diff_s1[MBT_ING_DIFF_W-1] ?
          {MBT_SAMPLE_W{1'b0}} : mbt_ing_diff_s1[MBT_SAMPLE_W-1:0];
      mbt_ing_gain_s2  <= mbt_ing_is_smp_s1 ?
          mbt_ing_gtab_word[MBT_GTAB_GAIN_LSB+:MBT_GTAB_GAIN_W] : GAIN_ONE;
      mbt_ing_bad_s2 <= mbt_ing_is_smp_s1 && mbt_ing_gtab_word[MBT_GTAB_MASK_BIT];
      mbt_ing_ch_s2 <= mbt_ing_ch_s1;
      mbt_ing_rg_s2 <= mbt_ing_rg_s1;
    end
  end

  // ==========================================================================
  // Stage 3: product, rounding and clamp
  // ==========================================================================
  // The 24 x 16 multiply is split into two 12 x 16 halves, one stage ahead of
  // the add, to keep every multiplier within 18 x 18.
  reg                                         mbt_ing_valid_s3;
  reg  [                      MBT_KIND_W-1:0] mbt_ing_kind_s3;
  reg  [                  MBT_ING_PART_W-1:0] mbt_ing_part_hi_s3;
  reg  [                  MBT_ING_PART_W-1:0] mbt_ing_part_lo_s3;
  reg                                         mbt_ing_bad_s3;
  reg  [                    MBT_ING_CH_W-1:0] mbt_ing_ch_s3;
  reg  [                    MBT_ING_RG_W-1:0] mbt_ing_rg_s3;
  // The fraction bits of the rounded product are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  MBT_ING_PROD_W-1:0] mbt_ing_prod_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MBT_ING_PROD_W-MBT_ING_GAIN_FRAC-1:0] mbt_ing_quot_s3;
  wire                                        mbt_ing_over_s3;
  wire                                        mbt_ing_zero_s3;
  reg  [                    MBT_SAMPLE_W-1:0] mbt_ing_clamp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_valid_s3   <= 1'b0;
      mbt_ing_kind_s3    <= MBT_KIND_SAMPLE;
      mbt_ing_part_hi_s3 <= {MBT_ING_PART_W{1'b0}};
      mbt_ing_part_lo_s3 <= {MBT_ING_PART_W{1'b0}};
      mbt_ing_bad_s3     <= 1'b0;
      mbt_ing_ch_s3      <= {MBT_ING_CH_W{1'b0}};
      mbt_ing_rg_s3      <= {MBT_ING_RG_W{1'b0}};
    end else begin
      mbt_ing_valid_s3 <= mbt_ing_valid_s2;
      mbt_ing_kind_s3 <= mbt_ing_kind_s2;
      mbt_ing_part_hi_s3 <= {4'd0, mbt_ing_diff_s2[MBT_SAMPLE_W-1:MBT_ING_HALF_W]} * mbt_ing_gain_s2;
      mbt_ing_part_lo_s3 <= {4'd0, mbt_ing_diff_s2[MBT_ING_HALF_W-1:0]} * mbt_ing_gain_s2;
      mbt_ing_bad_s3 <= mbt_ing_bad_s2;
      mbt_ing_ch_s3 <= mbt_ing_ch_s2;
      mbt_ing_rg_s3 <= mbt_ing_rg_s2;
    end
  end

  assign mbt_ing_prod_s3 = ({{(MBT_ING_PROD_W - MBT_ING_PART_W) {1'b0}}, mbt_ing_part_hi_s3} <<
      MBT_ING_HALF_W) + {{(MBT_ING_PROD_W - MBT_ING_PART_W) {1'b0}}, mbt_ing_part_lo_s3} +
      MBT_ING_ROUND;
  assign mbt_ing_quot_s3 = mbt_ing_prod_s3[MBT_ING_PROD_W-1:MBT_ING_GAIN_FRAC];
  assign mbt_ing_over_s3 = |mbt_ing_quot_s3[MBT_ING_PROD_W-MBT_ING_GAIN_FRAC-1:MBT_SAMPLE_W];
  assign mbt_ing_zero_s3 = ~|mbt_ing_quot_s3;

  always @(*) begin
    mbt_ing_clamp_s3 = mbt_ing_quot_s3[MBT_SAMPLE_W-1:0];
    if (mbt_ing_kind_s3 == MBT_KIND_SAMPLE) begin
      if (mbt_ing_over_s3) begin
        mbt_ing_clamp_s3 = MBT_ING_SAMPLE_MAX;
      end else if (mbt_ing_zero_s3) begin
        mbt_ing_clamp_s3 = SAMPLE_MIN;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_cor_valid_s4 <= 1'b0;
      mbt_ing_cor_kind_s4  <= MBT_KIND_SAMPLE;
      mbt_ing_cor_data_s4  <= {MBT_SAMPLE_W{1'b0}};
      mbt_ing_cor_bad_s4   <= 1'b0;
      mbt_ing_cor_ch_s4    <= {MBT_ING_CH_W{1'b0}};
      mbt_ing_cor_rg_s4    <= {MBT_ING_RG_W{1'b0}};
    end else begin
      mbt_ing_cor_valid_s4 <= mbt_ing_valid_s3;
      mbt_ing_cor_kind_s4  <= mbt_ing_kind_s3;
      mbt_ing_cor_data_s4  <= mbt_ing_clamp_s3;
      mbt_ing_cor_bad_s4   <= mbt_ing_bad_s3;
      mbt_ing_cor_ch_s4    <= mbt_ing_ch_s3;
      mbt_ing_cor_rg_s4    <= mbt_ing_rg_s3;
    end
  end

endmodule
