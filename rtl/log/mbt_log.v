// ============================================================================
// mbt_log.v : line integral ln(I0/I) and beam-hardening correction
// ============================================================================

module mbt_log #(
    parameter BEAM_HARDENING_ON = 1
) (
    clk,
    rst_n,
    mbt_reg_cfg_bhc_c1,
    mbt_reg_cfg_bhc_c2,
    mbt_reg_cfg_bhc_c3,
    mbt_ing_smp_valid,
    mbt_ing_smp_kind,
    mbt_ing_smp_data,
    mbt_ing_smp_ch,
    mbt_ing_smp_rg,
    mbt_log_smp_valid,
    mbt_log_smp_kind,
    mbt_log_smp_p,
    mbt_log_smp_ch,
    mbt_log_smp_rg
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_log_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c1;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c2;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c3;
  input wire mbt_ing_smp_valid;
  input wire [MBT_KIND_W-1:0] mbt_ing_smp_kind;
  input wire [MBT_SAMPLE_W-1:0] mbt_ing_smp_data;
  input wire [MBT_CH_W-1:0] mbt_ing_smp_ch;
  input wire [MBT_RG_W-1:0] mbt_ing_smp_rg;
  output wire mbt_log_smp_valid;
  output wire [MBT_KIND_W-1:0] mbt_log_smp_kind;
  output wire [MBT_P_W-1:0] mbt_log_smp_p;
  output wire [MBT_CH_W-1:0] mbt_log_smp_ch;
  output wire [MBT_RG_W-1:0] mbt_log_smp_rg;

  // beat tag: valid, kind, channel and row group
  localparam TAG_W = 1 + MBT_KIND_W + 10 + 3;
  localparam [MBT_LOG_EXP_W-1:0] EXP_TOP = MBT_SAMPLE_W - 1;
  localparam [MBT_LOG_LN_W-1:0] LN2 = MBT_LOG_LN2_Q20;
  localparam [MBT_LOG_PROD_W-1:0] INTERP_HALF = 1 << (MBT_LOG_FRAC_W - 1);
  localparam [MBT_LOG_DIFF_W-1:0] P_HALF = 1 << (MBT_LOG_P_SHIFT - 1);
  localparam [MBT_P_W-1:0] P_MAX = {MBT_P_W{1'b1}};

  function [MBT_LOG_EXP_W-1:0] lead_one;
    input [MBT_SAMPLE_W-1:0] value;
    integer k;
    begin
      lead_one = {MBT_LOG_EXP_W{1'b0}};
      for (k = 0; k < MBT_SAMPLE_W; k = k + 1) begin
        if (value[k]) begin
          lead_one = k[MBT_LOG_EXP_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Beat tags
  // ==========================================================================
  // The tag of every beat runs beside the datapath through all stages. Only
  // the tags are reset, the datapath is qualified by them.
  reg     [     TAG_W-1:0] mbt_log_tag_pipe [1:MBT_LOG_LAT];
  wire    [     TAG_W-1:0] mbt_log_tag_in;
  wire                     mbt_log_valid_s5;
  wire    [MBT_KIND_W-1:0] mbt_log_kind_s5;
  integer                  stage;

  assign mbt_log_tag_in = {mbt_ing_smp_valid, mbt_ing_smp_kind, mbt_ing_smp_ch, mbt_ing_smp_rg};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= MBT_LOG_LAT; stage = stage + 1) begin
        mbt_log_tag_pipe[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      mbt_log_tag_pipe[1] <= mbt_log_tag_in;
      for (stage = 2; stage <= MBT_LOG_LAT; stage = stage + 1) begin
        mbt_log_tag_pipe[stage] <= mbt_log_tag_pipe[stage-1];
      end
    end
  end

  assign mbt_log_valid_s5 = mbt_log_tag_pipe[MBT_LOG_LN_LAT-1][TAG_W-1];
  assign mbt_log_kind_s5  = mbt_log_tag_pipe[MBT_LOG_LN_LAT-1][TAG_W-2-:MBT_KIND_W];

  // ==========================================================================
  // s1: leading one
  // ==========================================================================
  reg [ MBT_SAMPLE_W-1:0] mbt_log_data_s1;
  reg [MBT_LOG_EXP_W-1:0] mbt_log_exp_s1;

  always @(posedge clk) begin
    mbt_log_data_s1 <= mbt_ing_smp_data;
    mbt_log_exp_s1  <= lead_one(mbt_ing_smp_data);
  end

  // ==========================================================================
  // s2: normalization
  // ==========================================================================
  // An input of 0 gives a zero mantissa and exponent, which reads T[0] = 0
  // with a zero fraction, the same as an input of 1. Bit 23 of the mantissa
  // is the leading one itself and is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ MBT_SAMPLE_W-1:0] mbt_log_mant_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MBT_LOG_EXP_W-1:0] mbt_log_exp_s2;

  always @(posedge clk) begin
    mbt_log_mant_s2 <= mbt_log_data_s1 << (EXP_TOP - mbt_log_exp_s1);
    mbt_log_exp_s2  <= mbt_log_exp_s1;
  end

  // ==========================================================================
  // s3: table read and exponent term
  // ==========================================================================
  wire [     MBT_LOG_IDX_W-1:0] mbt_log_index_s2;
  wire [     MBT_LOG_TAB_W-1:0] mbt_log_word_s2;
  wire [      MBT_LOG_LN_W-1:0] mbt_log_exp_ext_s2;
  reg  [ MBT_LOG_TAB_VAL_W-1:0] mbt_log_val_s3;
  reg  [MBT_LOG_TAB_STEP_W-1:0] mbt_log_step_s3;
  reg  [    MBT_LOG_FRAC_W-1:0] mbt_log_frac_s3;
  reg  [      MBT_LOG_LN_W-1:0] mbt_log_eln2_s3;

  assign mbt_log_index_s2   = mbt_log_mant_s2[MBT_LOG_FRAC_W+:MBT_LOG_IDX_W];
  assign mbt_log_exp_ext_s2 = {{(MBT_LOG_LN_W - MBT_LOG_EXP_W) {1'b0}}, mbt_log_exp_s2};

  mbt_log_lntab u_lntab (
      .mbt_log_tab_index(mbt_log_index_s2),
      .mbt_log_tab_word (mbt_log_word_s2)
  );

  always @(posedge clk) begin
    mbt_log_val_s3  <= mbt_log_word_s2[MBT_LOG_TAB_STEP_W+:MBT_LOG_TAB_VAL_W];
    mbt_log_step_s3 <= mbt_log_word_s2[MBT_LOG_TAB_STEP_W-1:0];
    mbt_log_frac_s3 <= mbt_log_mant_s2[MBT_LOG_FRAC_W-1:0];
    mbt_log_eln2_s3 <= mbt_log_exp_ext_s2 * LN2;
  end

  // ==========================================================================
  // s4: interpolation product and base
  // ==========================================================================
  reg [MBT_LOG_PROD_W-1:0] mbt_log_prod_s4;
  reg [  MBT_LOG_LN_W-1:0] mbt_log_base_s4;

  always @(posedge clk) begin
    mbt_log_prod_s4 <= {{(MBT_LOG_PROD_W - MBT_LOG_TAB_STEP_W) {1'b0}}, mbt_log_step_s3} *
        {{(MBT_LOG_PROD_W - MBT_LOG_FRAC_W) {1'b0}}, mbt_log_frac_s3};
    mbt_log_base_s4 <= mbt_log_eln2_s3 +
        {{(MBT_LOG_LN_W - MBT_LOG_TAB_VAL_W) {1'b0}}, mbt_log_val_s3};
  end

  // ==========================================================================
  // s5: logarithm
  // ==========================================================================
  // The fraction bits of the rounded product fall below the Q5.20 point
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_LOG_PROD_W-1:0] mbt_log_prod_rnd_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  MBT_LOG_LN_W-1:0] mbt_log_ln_s5;

  assign mbt_log_prod_rnd_s4 = mbt_log_prod_s4 + INTERP_HALF;

  always @(posedge clk) begin
    mbt_log_ln_s5 <= mbt_log_base_s4 + {{(MBT_LOG_LN_W - MBT_LOG_PROD_W + MBT_LOG_FRAC_W) {1'b0}},
        mbt_log_prod_rnd_s4[MBT_LOG_PROD_W-1:MBT_LOG_FRAC_W]};
  end

  // ==========================================================================
  // s6: ln(I0) of the view and the line integral
  // ==========================================================================
  reg  [  MBT_LOG_LN_W-1:0] mbt_log_ln0;
  wire [MBT_LOG_DIFF_W-1:0] mbt_log_diff_s5;
  wire [MBT_LOG_DIFF_W-1:0] mbt_log_diff_rnd_s5;
  wire                      mbt_log_neg_s5;
  wire                      mbt_log_over_s5;
  wire                      mbt_log_is_smp_s5;
  reg  [       MBT_P_W-1:0] mbt_log_p_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_log_ln0 <= {MBT_LOG_LN_W{1'b0}};
    end else if (mbt_log_valid_s5 && (mbt_log_kind_s5 == MBT_KIND_I0)) begin
      mbt_log_ln0 <= mbt_log_ln_s5;
    end
  end

  assign mbt_log_diff_s5     = {1'b0, mbt_log_ln0} - {1'b0, mbt_log_ln_s5};
  assign mbt_log_diff_rnd_s5 = mbt_log_diff_s5 + P_HALF;
  assign mbt_log_neg_s5      = mbt_log_diff_rnd_s5[MBT_LOG_DIFF_W-1];
  assign mbt_log_over_s5     = |mbt_log_diff_rnd_s5[MBT_LOG_DIFF_W-2:MBT_LOG_P_SHIFT+MBT_P_W];
  assign mbt_log_is_smp_s5   = (mbt_log_kind_s5 == MBT_KIND_SAMPLE);

  always @(posedge clk) begin
    if (!mbt_log_is_smp_s5 || mbt_log_neg_s5) begin
      mbt_log_p_s6 <= {MBT_P_W{1'b0}};
    end else if (mbt_log_over_s5) begin
      mbt_log_p_s6 <= P_MAX;
    end else begin
      mbt_log_p_s6 <= mbt_log_diff_rnd_s5[MBT_LOG_P_SHIFT+:MBT_P_W];
    end
  end

  // ==========================================================================
  // s7 to s12: beam-hardening correction
  // ==========================================================================
  mbt_log_bhc #(
      .BEAM_HARDENING_ON(BEAM_HARDENING_ON)
  ) u_bhc (
      .clk               (clk),
      .mbt_reg_cfg_bhc_c1(mbt_reg_cfg_bhc_c1),
      .mbt_reg_cfg_bhc_c2(mbt_reg_cfg_bhc_c2),
      .mbt_reg_cfg_bhc_c3(mbt_reg_cfg_bhc_c3),
      .mbt_log_p_s6      (mbt_log_p_s6),
      .mbt_log_p_s12     (mbt_log_smp_p)
  );

  // ==========================================================================
  // Output
  // ==========================================================================
  assign {mbt_log_smp_valid, mbt_log_smp_kind, mbt_log_smp_ch, mbt_log_smp_rg} =
      mbt_log_tag_pipe[MBT_LOG_LAT];

endmodule
