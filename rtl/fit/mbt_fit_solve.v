// ============================================================================
// mbt_fit_solve.v : harmonic fit solve by Cramer's rule
// ============================================================================

module mbt_fit_solve (
    clk,
    rst_n,
    mbt_reg_cfg_fit_det_floor,
    mbt_fit_sum_valid,
    mbt_fit_sum_n,
    mbt_fit_sum_c,
    mbt_fit_sum_s,
    mbt_fit_sum_cc,
    mbt_fit_sum_ss,
    mbt_fit_sum_cs,
    mbt_fit_sum_p,
    mbt_fit_sum_pc,
    mbt_fit_sum_ps,
    mbt_fit_pcos,
    mbt_fit_psin,
    mbt_fit_solve_valid,
    mbt_fit_solve_p,
    mbt_fit_solve_det_ok
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [31:0] mbt_reg_cfg_fit_det_floor;
  input wire mbt_fit_sum_valid;
  input wire [MBT_FIT_N_W-1:0] mbt_fit_sum_n;
  input signed [MBT_FIT_S1_W-1:0] mbt_fit_sum_c;
  input signed [MBT_FIT_S1_W-1:0] mbt_fit_sum_s;
  input signed [MBT_FIT_S2_W-1:0] mbt_fit_sum_cc;
  input signed [MBT_FIT_S2_W-1:0] mbt_fit_sum_ss;
  input signed [MBT_FIT_S2_W-1:0] mbt_fit_sum_cs;
  input signed [MBT_FIT_SP_W-1:0] mbt_fit_sum_p;
  input signed [MBT_FIT_SPT_W-1:0] mbt_fit_sum_pc;
  input signed [MBT_FIT_SPT_W-1:0] mbt_fit_sum_ps;
  input signed [MBT_TRIG_W-1:0] mbt_fit_pcos;
  input signed [MBT_TRIG_W-1:0] mbt_fit_psin;
  output wire mbt_fit_solve_valid;
  output reg [MBT_P_W-1:0] mbt_fit_solve_p;
  output reg mbt_fit_solve_det_ok;

  localparam OP_W = MBT_FIT_OP_W;
  localparam WIDE_W = 44;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [6:0] bit_length;
    input [63:0] value;
    integer i;
    begin
      bit_length = 7'd0;
      for (i = 0; i < 64; i = i + 1) begin
        if (value[i]) begin
          bit_length = i[6:0] + 7'd1;
        end
      end
    end
  endfunction

  // floor((value + 2^(amount-1)) / 2^amount), in two shifts
  function signed [OP_W-1:0] round_shift;
    input signed [WIDE_W-1:0] value;
    input [4:0] amount;
    reg signed [WIDE_W-1:0] partial;
    begin
      if (amount == 5'd0) begin
        partial = value;
      end else begin
        partial = (value >>> (amount - 5'd1)) + 44'sd1;
        partial = partial >>> 1;
      end
      round_shift = partial[OP_W-1:0];
    end
  endfunction

  // shift that brings the largest magnitude of a group to 17 bits
  function [4:0] group_shift;
    input [6:0] length;
    begin
      group_shift = (length > 7'd17) ? length[4:0] - 5'd17 : 5'd0;
    end
  endfunction

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg [MBT_FIT_SOLVE_LAT:1] mbt_fit_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_valid <= {MBT_FIT_SOLVE_LAT{1'b0}};
    end else begin
      mbt_fit_valid <= {mbt_fit_valid[MBT_FIT_SOLVE_LAT-1:1], mbt_fit_sum_valid};
    end
  end

  assign mbt_fit_solve_valid = mbt_fit_valid[MBT_FIT_SOLVE_LAT];

  // ==========================================================================
  // Stage 1: scale exponent
  // ==========================================================================
  reg [3:0] mbt_fit_scale_s1;
  reg signed [MBT_TRIG_W-1:0] mbt_fit_pcos_s1;
  reg signed [MBT_TRIG_W-1:0] mbt_fit_psin_s1;
  wire [6:0] mbt_fit_n_length;

  assign mbt_fit_n_length = bit_length({{(64 - MBT_FIT_N_W) {1'b0}}, mbt_fit_sum_n});

  always @(posedge clk) begin
    if (mbt_fit_sum_valid) begin
      mbt_fit_scale_s1 <= (mbt_fit_n_length < 7'd3) ? 4'd3 : mbt_fit_n_length[3:0];
      mbt_fit_pcos_s1  <= mbt_fit_pcos;
      mbt_fit_psin_s1  <= mbt_fit_psin;
    end
  end

  // ==========================================================================
  // Stage 2: one binary point, one scale
  // ==========================================================================
  // The sums are read again here, one cycle after their valid. The next
  // record changes them no earlier than MBT_FIT_II - 2 cycles later.
  reg signed [OP_W-1:0] mbt_fit_a00_s2;
  reg signed [OP_W-1:0] mbt_fit_a01_s2;
  reg signed [OP_W-1:0] mbt_fit_a02_s2;
  reg signed [OP_W-1:0] mbt_fit_a11_s2;
  reg signed [OP_W-1:0] mbt_fit_a22_s2;
  reg signed [OP_W-1:0] mbt_fit_a12_s2;
  reg signed [OP_W-1:0] mbt_fit_b0_s2;
  reg signed [OP_W-1:0] mbt_fit_b1_s2;
  reg signed [OP_W-1:0] mbt_fit_b2_s2;
  reg signed [MBT_TRIG_W-1:0] mbt_fit_pcos_s2;
  reg signed [MBT_TRIG_W-1:0] mbt_fit_psin_s2;

  wire [4:0] mbt_fit_shift_n;
  wire [4:0] mbt_fit_shift_trig;
  wire [4:0] mbt_fit_shift_trig2;
  wire [4:0] mbt_fit_shift_p;
  wire [4:0] mbt_fit_shift_ptrig;
  wire [OP_W-1:0] mbt_fit_a00;
  wire signed [WIDE_W-1:0] mbt_fit_wide_c;
  wire signed [WIDE_W-1:0] mbt_fit_wide_s;
  wire signed [WIDE_W-1:0] mbt_fit_wide_cc;
  wire signed [WIDE_W-1:0] mbt_fit_wide_ss;
  wire signed [WIDE_W-1:0] mbt_fit_wide_cs;
  wire signed [WIDE_W-1:0] mbt_fit_wide_p;
  wire signed [WIDE_W-1:0] mbt_fit_wide_pc;
  wire signed [WIDE_W-1:0] mbt_fit_wide_ps;

  assign mbt_fit_wide_c = {
    {(WIDE_W - MBT_FIT_S1_W) {mbt_fit_sum_c[MBT_FIT_S1_W-1]}}, mbt_fit_sum_c
  };
  assign mbt_fit_wide_s = {
    {(WIDE_W - MBT_FIT_S1_W) {mbt_fit_sum_s[MBT_FIT_S1_W-1]}}, mbt_fit_sum_s
  };
  assign mbt_fit_wide_cc = {
    {(WIDE_W - MBT_FIT_S2_W) {mbt_fit_sum_cc[MBT_FIT_S2_W-1]}}, mbt_fit_sum_cc
  };
  assign mbt_fit_wide_ss = {
    {(WIDE_W - MBT_FIT_S2_W) {mbt_fit_sum_ss[MBT_FIT_S2_W-1]}}, mbt_fit_sum_ss
  };
  assign mbt_fit_wide_cs = {
    {(WIDE_W - MBT_FIT_S2_W) {mbt_fit_sum_cs[MBT_FIT_S2_W-1]}}, mbt_fit_sum_cs
  };
  assign mbt_fit_wide_p = {
    {(WIDE_W - MBT_FIT_SP_W) {mbt_fit_sum_p[MBT_FIT_SP_W-1]}}, mbt_fit_sum_p
  };
  assign mbt_fit_wide_pc = {
    {(WIDE_W - MBT_FIT_SPT_W) {mbt_fit_sum_pc[MBT_FIT_SPT_W-1]}}, mbt_fit_sum_pc
  };
  assign mbt_fit_wide_ps = {
    {(WIDE_W - MBT_FIT_SPT_W) {mbt_fit_sum_ps[MBT_FIT_SPT_W-1]}}, mbt_fit_sum_ps
  };

  assign mbt_fit_shift_n = 5'd17 - {1'b0, mbt_fit_scale_s1};
  assign mbt_fit_shift_trig = {1'b0, mbt_fit_scale_s1} - 5'd3;
  assign mbt_fit_shift_trig2 = {1'b0, mbt_fit_scale_s1} + 5'd11;
  assign mbt_fit_shift_p = {1'b0, mbt_fit_scale_s1} - 5'd1;
  assign mbt_fit_shift_ptrig = {1'b0, mbt_fit_scale_s1} + 5'd13;
  assign mbt_fit_a00 = {{(OP_W - MBT_FIT_N_W) {1'b0}}, mbt_fit_sum_n} << mbt_fit_shift_n;

  always @(posedge clk) begin
    if (mbt_fit_valid[1]) begin
      mbt_fit_a00_s2  <= $signed(mbt_fit_a00);
      mbt_fit_a01_s2  <= round_shift(mbt_fit_wide_c, mbt_fit_shift_trig);
      mbt_fit_a02_s2  <= round_shift(mbt_fit_wide_s, mbt_fit_shift_trig);
      mbt_fit_a11_s2  <= round_shift(mbt_fit_wide_cc, mbt_fit_shift_trig2);
      mbt_fit_a22_s2  <= round_shift(mbt_fit_wide_ss, mbt_fit_shift_trig2);
      mbt_fit_a12_s2  <= round_shift(mbt_fit_wide_cs, mbt_fit_shift_trig2);
      mbt_fit_b0_s2   <= round_shift(mbt_fit_wide_p, mbt_fit_shift_p);
      mbt_fit_b1_s2   <= round_shift(mbt_fit_wide_pc, mbt_fit_shift_ptrig);
      mbt_fit_b2_s2   <= round_shift(mbt_fit_wide_ps, mbt_fit_shift_ptrig);
      mbt_fit_pcos_s2 <= mbt_fit_pcos_s1;
      mbt_fit_psin_s2 <= mbt_fit_psin_s1;
    end
  end

  // ==========================================================================
  // Stages 3 and 4: cofactors
  // ==========================================================================
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m1122_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m1212_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0022_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0202_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0011_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0101_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0212_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0122_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0112_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0211_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0102_s3;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_m0012_s3;

  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c00_s4;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c11_s4;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c22_s4;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c01_s4;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c02_s4;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c12_s4;

  // a00, a01, a02, b and t ride along to the stages that use them
  reg signed [OP_W-1:0] mbt_fit_a00_d[3:6];
  reg signed [OP_W-1:0] mbt_fit_a01_d[3:6];
  reg signed [OP_W-1:0] mbt_fit_a02_d[3:6];
  reg signed [OP_W-1:0] mbt_fit_b0_d[3:10];
  reg signed [OP_W-1:0] mbt_fit_b1_d[3:10];
  reg signed [OP_W-1:0] mbt_fit_b2_d[3:10];
  reg signed [MBT_TRIG_W-1:0] mbt_fit_pcos_d[3:6];
  reg signed [MBT_TRIG_W-1:0] mbt_fit_psin_d[3:6];
  integer stage;

  always @(posedge clk) begin
    if (mbt_fit_valid[2]) begin
      mbt_fit_m1122_s3  <= mbt_fit_a11_s2 * mbt_fit_a22_s2;
      mbt_fit_m1212_s3  <= mbt_fit_a12_s2 * mbt_fit_a12_s2;
      mbt_fit_m0022_s3  <= mbt_fit_a00_s2 * mbt_fit_a22_s2;
      mbt_fit_m0202_s3  <= mbt_fit_a02_s2 * mbt_fit_a02_s2;
      mbt_fit_m0011_s3  <= mbt_fit_a00_s2 * mbt_fit_a11_s2;
      mbt_fit_m0101_s3  <= mbt_fit_a01_s2 * mbt_fit_a01_s2;
      mbt_fit_m0212_s3  <= mbt_fit_a02_s2 * mbt_fit_a12_s2;
      mbt_fit_m0122_s3  <= mbt_fit_a01_s2 * mbt_fit_a22_s2;
      mbt_fit_m0112_s3  <= mbt_fit_a01_s2 * mbt_fit_a12_s2;
      mbt_fit_m0211_s3  <= mbt_fit_a02_s2 * mbt_fit_a11_s2;
      mbt_fit_m0102_s3  <= mbt_fit_a01_s2 * mbt_fit_a02_s2;
      mbt_fit_m0012_s3  <= mbt_fit_a00_s2 * mbt_fit_a12_s2;
      mbt_fit_a00_d[3]  <= mbt_fit_a00_s2;
      mbt_fit_a01_d[3]  <= mbt_fit_a01_s2;
      mbt_fit_a02_d[3]  <= mbt_fit_a02_s2;
      mbt_fit_b0_d[3]   <= mbt_fit_b0_s2;
      mbt_fit_b1_d[3]   <= mbt_fit_b1_s2;
      mbt_fit_b2_d[3]   <= mbt_fit_b2_s2;
      mbt_fit_pcos_d[3] <= mbt_fit_pcos_s2;
      mbt_fit_psin_d[3] <= mbt_fit_psin_s2;
    end
    if (mbt_fit_valid[3]) begin
      mbt_fit_c00_s4 <= mbt_fit_m1122_s3 - mbt_fit_m1212_s3;
      mbt_fit_c11_s4 <= mbt_fit_m0022_s3 - mbt_fit_m0202_s3;
      mbt_fit_c22_s4 <= mbt_fit_m0011_s3 - mbt_fit_m0101_s3;
      mbt_fit_c01_s4 <= mbt_fit_m0212_s3 - mbt_fit_m0122_s3;
      mbt_fit_c02_s4 <= mbt_fit_m0112_s3 - mbt_fit_m0211_s3;
      mbt_fit_c12_s4 <= mbt_fit_m0102_s3 - mbt_fit_m0012_s3;
    end
    for (stage = 4; stage <= 6; stage = stage + 1) begin
      if (mbt_fit_valid[stage-1]) begin
        mbt_fit_a00_d[stage]  <= mbt_fit_a00_d[stage-1];
        mbt_fit_a01_d[stage]  <= mbt_fit_a01_d[stage-1];
        mbt_fit_a02_d[stage]  <= mbt_fit_a02_d[stage-1];
        mbt_fit_pcos_d[stage] <= mbt_fit_pcos_d[stage-1];
        mbt_fit_psin_d[stage] <= mbt_fit_psin_d[stage-1];
      end
    end
    for (stage = 4; stage <= 10; stage = stage + 1) begin
      if (mbt_fit_valid[stage-1]) begin
        mbt_fit_b0_d[stage] <= mbt_fit_b0_d[stage-1];
        mbt_fit_b1_d[stage] <= mbt_fit_b1_d[stage-1];
        mbt_fit_b2_d[stage] <= mbt_fit_b2_d[stage-1];
      end
    end
  end

  // ==========================================================================
  // Stages 5 and 6: cofactor normalization
  // ==========================================================================
  reg [4:0] mbt_fit_q_s5;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c00_s5;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c11_s5;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c22_s5;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c01_s5;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c02_s5;
  reg signed [MBT_FIT_COF_W-1:0] mbt_fit_c12_s5;
  wire [MBT_FIT_COF_W-1:0] mbt_fit_cof_bits;

  // -x - 1 is ~x, so one OR over the folded values gives the longest magnitude
  assign mbt_fit_cof_bits =
      (mbt_fit_c00_s4[MBT_FIT_COF_W-1] ? ~mbt_fit_c00_s4 : mbt_fit_c00_s4) |
      (mbt_fit_c11_s4[MBT_FIT_COF_W-1] ? ~mbt_fit_c11_s4 : mbt_fit_c11_s4) |
      (mbt_fit_c22_s4[MBT_FIT_COF_W-1] ? ~mbt_fit_c22_s4 : mbt_fit_c22_s4) |
      (mbt_fit_c01_s4[MBT_FIT_COF_W-1] ? ~mbt_fit_c01_s4 : mbt_fit_c01_s4) |
      (mbt_fit_c02_s4[MBT_FIT_COF_W-1] ? ~mbt_fit_c02_s4 : mbt_fit_c02_s4) |
      (mbt_fit_c12_s4[MBT_FIT_COF_W-1] ? ~mbt_fit_c12_s4 : mbt_fit_c12_s4);

  reg signed [OP_W-1:0] mbt_fit_n00_s6;
  reg signed [OP_W-1:0] mbt_fit_n11_s6;
  reg signed [OP_W-1:0] mbt_fit_n22_s6;
  reg signed [OP_W-1:0] mbt_fit_n01_s6;
  reg signed [OP_W-1:0] mbt_fit_n02_s6;
  reg signed [OP_W-1:0] mbt_fit_n12_s6;
  reg [4:0] mbt_fit_q_d[6:9];

  // Bits above 17 repeat the sign after the group shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n00;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n11;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n22;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n01;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n02;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n12;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_fit_n00 = mbt_fit_c00_s5 >>> mbt_fit_q_s5;
  assign mbt_fit_n11 = mbt_fit_c11_s5 >>> mbt_fit_q_s5;
  assign mbt_fit_n22 = mbt_fit_c22_s5 >>> mbt_fit_q_s5;
  assign mbt_fit_n01 = mbt_fit_c01_s5 >>> mbt_fit_q_s5;
  assign mbt_fit_n02 = mbt_fit_c02_s5 >>> mbt_fit_q_s5;
  assign mbt_fit_n12 = mbt_fit_c12_s5 >>> mbt_fit_q_s5;

  always @(posedge clk) begin
    if (mbt_fit_valid[4]) begin
      mbt_fit_q_s5   <= group_shift(bit_length({{(64 - MBT_FIT_COF_W) {1'b0}}, mbt_fit_cof_bits}));
      mbt_fit_c00_s5 <= mbt_fit_c00_s4;
      mbt_fit_c11_s5 <= mbt_fit_c11_s4;
      mbt_fit_c22_s5 <= mbt_fit_c22_s4;
      mbt_fit_c01_s5 <= mbt_fit_c01_s4;
      mbt_fit_c02_s5 <= mbt_fit_c02_s4;
      mbt_fit_c12_s5 <= mbt_fit_c12_s4;
    end
    if (mbt_fit_valid[5]) begin
      mbt_fit_n00_s6 <= mbt_fit_n00[OP_W-1:0];
      mbt_fit_n11_s6 <= mbt_fit_n11[OP_W-1:0];
      mbt_fit_n22_s6 <= mbt_fit_n22[OP_W-1:0];
      mbt_fit_n01_s6 <= mbt_fit_n01[OP_W-1:0];
      mbt_fit_n02_s6 <= mbt_fit_n02[OP_W-1:0];
      mbt_fit_n12_s6 <= mbt_fit_n12[OP_W-1:0];
      mbt_fit_q_d[6] <= mbt_fit_q_s5;
    end
    for (stage = 7; stage <= 9; stage = stage + 1) begin
      if (mbt_fit_valid[stage-1]) begin
        mbt_fit_q_d[stage] <= mbt_fit_q_d[stage-1];
      end
    end
  end

  // ==========================================================================
  // Stages 7 and 8: determinant and evaluation vector
  // ==========================================================================
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_d0_s7;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_d1_s7;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_d2_s7;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_cos01_s7;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_sin02_s7;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_cos11_s7;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_sin12_s7;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_cos12_s7;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_sin22_s7;
  reg signed [OP_W-1:0] mbt_fit_n00_s7;
  reg signed [OP_W-1:0] mbt_fit_n01_s7;
  reg signed [OP_W-1:0] mbt_fit_n02_s7;

  reg signed [MBT_FIT_DET_W-1:0] mbt_fit_det_s8;
  reg signed [MBT_FIT_U_W-1:0] mbt_fit_u0_s8;
  reg signed [MBT_FIT_U_W-1:0] mbt_fit_u1_s8;
  reg signed [MBT_FIT_U_W-1:0] mbt_fit_u2_s8;

  wire signed [MBT_FIT_DET_W-1:0] mbt_fit_det_sum;
  // Bit 35 repeats the sign, see below.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MBT_FIT_PROD_W-1:0] mbt_fit_u0_sum;
  wire signed [MBT_FIT_PROD_W-1:0] mbt_fit_u1_sum;
  wire signed [MBT_FIT_PROD_W-1:0] mbt_fit_u2_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // |u| stays below 2^34 for |t| <= 2^15, so the top sum bit is dropped
  assign mbt_fit_det_sum = {{(2){mbt_fit_d0_s7[MBT_FIT_PROD_W-1]}}, mbt_fit_d0_s7} +
      {{(2){mbt_fit_d1_s7[MBT_FIT_PROD_W-1]}}, mbt_fit_d1_s7} +
      {{(2){mbt_fit_d2_s7[MBT_FIT_PROD_W-1]}}, mbt_fit_d2_s7};
  assign mbt_fit_u0_sum = {{(4){mbt_fit_n00_s7[OP_W-1]}}, mbt_fit_n00_s7, 14'd0} + mbt_fit_cos01_s7 + mbt_fit_sin02_s7;
  assign mbt_fit_u1_sum = {{(4){mbt_fit_n01_s7[OP_W-1]}}, mbt_fit_n01_s7, 14'd0} + mbt_fit_cos11_s7 + mbt_fit_sin12_s7;
  assign mbt_fit_u2_sum = {{(4){mbt_fit_n02_s7[OP_W-1]}}, mbt_fit_n02_s7, 14'd0} + mbt_fit_cos12_s7 + mbt_fit_sin22_s7;

  always @(posedge clk) begin
    if (mbt_fit_valid[6]) begin
      mbt_fit_d0_s7    <= mbt_fit_a00_d[6] * mbt_fit_n00_s6;
      mbt_fit_d1_s7    <= mbt_fit_a01_d[6] * mbt_fit_n01_s6;
      mbt_fit_d2_s7    <= mbt_fit_a02_d[6] * mbt_fit_n02_s6;
      mbt_fit_cos01_s7 <= mbt_fit_pcos_d[6] * mbt_fit_n01_s6;
      mbt_fit_sin02_s7 <= mbt_fit_psin_d[6] * mbt_fit_n02_s6;
      mbt_fit_cos11_s7 <= mbt_fit_pcos_d[6] * mbt_fit_n11_s6;
      mbt_fit_sin12_s7 <= mbt_fit_psin_d[6] * mbt_fit_n12_s6;
      mbt_fit_cos12_s7 <= mbt_fit_pcos_d[6] * mbt_fit_n12_s6;
      mbt_fit_sin22_s7 <= mbt_fit_psin_d[6] * mbt_fit_n22_s6;
      mbt_fit_n00_s7   <= mbt_fit_n00_s6;
      mbt_fit_n01_s7   <= mbt_fit_n01_s6;
      mbt_fit_n02_s7   <= mbt_fit_n02_s6;
    end
    if (mbt_fit_valid[7]) begin
      mbt_fit_det_s8 <= mbt_fit_det_sum;
      mbt_fit_u0_s8  <= mbt_fit_u0_sum[MBT_FIT_U_W-1:0];
      mbt_fit_u1_s8  <= mbt_fit_u1_sum[MBT_FIT_U_W-1:0];
      mbt_fit_u2_s8  <= mbt_fit_u2_sum[MBT_FIT_U_W-1:0];
    end
  end

  // ==========================================================================
  // Stages 9 and 10: normalize determinant and vector, floor test
  // ==========================================================================
  reg [5:0] mbt_fit_exp_s9;
  reg mbt_fit_det_pos_s9;
  reg [4:0] mbt_fit_q2_s9;
  reg [MBT_FIT_DETQ_W-1:0] mbt_fit_detq_s9;
  reg signed [MBT_FIT_DET_W-1:0] mbt_fit_det_s9;
  reg signed [MBT_FIT_U_W-1:0] mbt_fit_u0_s9;
  reg signed [MBT_FIT_U_W-1:0] mbt_fit_u1_s9;
  reg signed [MBT_FIT_U_W-1:0] mbt_fit_u2_s9;
  wire [MBT_FIT_U_W-1:0] mbt_fit_u_bits;
  // A 38-bit value has a length below 64.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] mbt_fit_det_length;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MBT_FIT_DETQ_W-1:0] mbt_fit_det_wide;

  assign mbt_fit_u_bits =
      (mbt_fit_u0_s8[MBT_FIT_U_W-1] ? ~mbt_fit_u0_s8 : mbt_fit_u0_s8) |
      (mbt_fit_u1_s8[MBT_FIT_U_W-1] ? ~mbt_fit_u1_s8 : mbt_fit_u1_s8) |
      (mbt_fit_u2_s8[MBT_FIT_U_W-1] ? ~mbt_fit_u2_s8 : mbt_fit_u2_s8);
  assign mbt_fit_det_wide = {{(MBT_FIT_DETQ_W - MBT_FIT_DET_W) {1'b0}}, mbt_fit_det_s8};
  assign mbt_fit_det_length = bit_length({{(64 - MBT_FIT_DET_W) {1'b0}}, mbt_fit_det_s8});

  reg [OP_W-1:0] mbt_fit_mant_s10;
  reg [5:0] mbt_fit_exp_s10;
  reg mbt_fit_det_pos_s10;
  reg mbt_fit_det_ok_s10;
  reg [4:0] mbt_fit_q2_s10;
  reg signed [OP_W-1:0] mbt_fit_v0_s10;
  reg signed [OP_W-1:0] mbt_fit_v1_s10;
  reg signed [OP_W-1:0] mbt_fit_v2_s10;
  // Only the 18 bits below the leading one and the sign survive.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_FIT_DET_W-1:0] mbt_fit_mant_down;
  wire [MBT_FIT_DET_W-1:0] mbt_fit_mant_up;
  wire signed [MBT_FIT_U_W-1:0] mbt_fit_v0;
  wire signed [MBT_FIT_U_W-1:0] mbt_fit_v1;
  wire signed [MBT_FIT_U_W-1:0] mbt_fit_v2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_fit_mant_down = $unsigned(mbt_fit_det_s9) >> (mbt_fit_exp_s9 - 6'd17);
  assign mbt_fit_mant_up   = $unsigned(mbt_fit_det_s9) << (6'd17 - mbt_fit_exp_s9);
  assign mbt_fit_v0        = mbt_fit_u0_s9 >>> mbt_fit_q2_s9;
  assign mbt_fit_v1        = mbt_fit_u1_s9 >>> mbt_fit_q2_s9;
  assign mbt_fit_v2        = mbt_fit_u2_s9 >>> mbt_fit_q2_s9;

  always @(posedge clk) begin
    if (mbt_fit_valid[8]) begin
      mbt_fit_exp_s9     <= mbt_fit_det_length[5:0] - 6'd1;
      mbt_fit_det_pos_s9 <= !mbt_fit_det_s8[MBT_FIT_DET_W-1] && (mbt_fit_det_s8 != 0);
      mbt_fit_q2_s9      <= group_shift(bit_length({{(64 - MBT_FIT_U_W) {1'b0}}, mbt_fit_u_bits}));
      mbt_fit_detq_s9    <= mbt_fit_det_wide << mbt_fit_q_d[8];
      mbt_fit_det_s9     <= mbt_fit_det_s8;
      mbt_fit_u0_s9      <= mbt_fit_u0_s8;
      mbt_fit_u1_s9      <= mbt_fit_u1_s8;
      mbt_fit_u2_s9      <= mbt_fit_u2_s8;
    end
    if (mbt_fit_valid[9]) begin
      mbt_fit_mant_s10 <= (mbt_fit_exp_s9 >= 6'd17) ? mbt_fit_mant_down[OP_W-1:0] :
          mbt_fit_mant_up[OP_W-1:0];
      mbt_fit_exp_s10 <= mbt_fit_exp_s9;
      mbt_fit_det_pos_s10 <= mbt_fit_det_pos_s9;
      mbt_fit_det_ok_s10 <= mbt_fit_det_pos_s9 &&
          (mbt_fit_detq_s9 > {{(MBT_FIT_DETQ_W - 48) {1'b0}}, mbt_reg_cfg_fit_det_floor, 16'h0000});
      mbt_fit_q2_s10 <= mbt_fit_q2_s9;
      mbt_fit_v0_s10 <= mbt_fit_v0[OP_W-1:0];
      mbt_fit_v1_s10 <= mbt_fit_v1[OP_W-1:0];
      mbt_fit_v2_s10 <= mbt_fit_v2[OP_W-1:0];
    end
  end

  // ==========================================================================
  // Stages 11 to 15: reciprocal and numerator
  // ==========================================================================
  wire [MBT_FIT_SEED_W-1:0] mbt_fit_seed;

  mbt_fit_recip_rom u_recip_rom (
      .index(mbt_fit_mant_s10[16:9]),
      .seed (mbt_fit_seed)
  );

  reg [OP_W-1:0] mbt_fit_mant_s11;
  reg [MBT_FIT_SEED_W-1:0] mbt_fit_seed_s11;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_t0_s11;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_t1_s11;
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_t2_s11;

  reg [MBT_FIT_PROD_W-1:0] mbt_fit_check_s12;
  reg [MBT_FIT_SEED_W-1:0] mbt_fit_seed_s12;
  reg signed [MBT_FIT_NUM_W-1:0] mbt_fit_num_s12;

  reg signed [OP_W-1:0] mbt_fit_resid_s13;
  reg [MBT_FIT_SEED_W-1:0] mbt_fit_seed_s13;
  reg signed [MBT_FIT_NUM_W-1:0] mbt_fit_num_s13;
  reg [4:0] mbt_fit_q3_s13;

  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_corr_s14;
  reg [MBT_FIT_SEED_W-1:0] mbt_fit_seed_s14;
  reg signed [OP_W-1:0] mbt_fit_numn_s14;
  reg signed [7:0] mbt_fit_k_s14;

  reg [MBT_FIT_SEED_W-1:0] mbt_fit_recip_s15;
  reg signed [OP_W-1:0] mbt_fit_numn_s15;
  reg signed [7:0] mbt_fit_k_s15;

  reg [5:0] mbt_fit_exp_d[11:13];
  reg [4:0] mbt_fit_q2_d[11:13];
  reg mbt_fit_det_pos_d[11:16];
  reg mbt_fit_det_ok_d[11:16];

  wire [MBT_FIT_PROD_W-1:0] mbt_fit_resid;
  // Bits above 17 repeat the sign after the shifts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MBT_FIT_PROD_W-1:0] mbt_fit_resid_shift;
  wire [MBT_FIT_NUM_W-1:0] mbt_fit_num_bits;
  wire signed [MBT_FIT_NUM_W-1:0] mbt_fit_numn;
  wire [MBT_FIT_SEED_W:0] mbt_fit_recip_raw;
  wire signed [MBT_FIT_PROD_W-1:0] mbt_fit_corr_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_fit_resid = MBT_FIT_RECIP_ONE - mbt_fit_check_s12;
  assign mbt_fit_resid_shift = $signed(mbt_fit_resid) >>> 9;
  assign mbt_fit_num_bits = mbt_fit_num_s12[MBT_FIT_NUM_W-1] ? ~mbt_fit_num_s12 : mbt_fit_num_s12;
  assign mbt_fit_numn = mbt_fit_num_s13 >>> mbt_fit_q3_s13;
  assign mbt_fit_corr_shift = mbt_fit_corr_s14 >>> 25;
  assign mbt_fit_recip_raw = {1'b0, mbt_fit_seed_s14} + mbt_fit_corr_shift[MBT_FIT_SEED_W:0];

  always @(posedge clk) begin
    if (mbt_fit_valid[10]) begin
      mbt_fit_mant_s11 <= mbt_fit_mant_s10;
      mbt_fit_seed_s11 <= mbt_fit_seed;
      mbt_fit_t0_s11 <= mbt_fit_v0_s10 * mbt_fit_b0_d[10];
      mbt_fit_t1_s11 <= mbt_fit_v1_s10 * mbt_fit_b1_d[10];
      mbt_fit_t2_s11 <= mbt_fit_v2_s10 * mbt_fit_b2_d[10];
      mbt_fit_exp_d[11] <= mbt_fit_exp_s10;
      mbt_fit_q2_d[11] <= mbt_fit_q2_s10;
      mbt_fit_det_pos_d[11] <= mbt_fit_det_pos_s10;
      mbt_fit_det_ok_d[11] <= mbt_fit_det_ok_s10;
    end
    if (mbt_fit_valid[11]) begin
      mbt_fit_check_s12 <= mbt_fit_mant_s11 * mbt_fit_seed_s11;
      mbt_fit_seed_s12 <= mbt_fit_seed_s11;
      mbt_fit_num_s12 <= {{(2){mbt_fit_t0_s11[MBT_FIT_PROD_W-1]}}, mbt_fit_t0_s11} +
          {{(2){mbt_fit_t1_s11[MBT_FIT_PROD_W-1]}}, mbt_fit_t1_s11} +
          {{(2){mbt_fit_t2_s11[MBT_FIT_PROD_W-1]}}, mbt_fit_t2_s11};
    end
    if (mbt_fit_valid[12]) begin
      mbt_fit_resid_s13 <= mbt_fit_resid_shift[OP_W-1:0];
      mbt_fit_seed_s13 <= mbt_fit_seed_s12;
      mbt_fit_num_s13 <= mbt_fit_num_s12;
      mbt_fit_q3_s13 <= group_shift(bit_length({{(64 - MBT_FIT_NUM_W) {1'b0}}, mbt_fit_num_bits}));
    end
    if (mbt_fit_valid[13]) begin
      mbt_fit_corr_s14 <= $signed({1'b0, mbt_fit_seed_s13}) * mbt_fit_resid_s13;
      mbt_fit_seed_s14 <= mbt_fit_seed_s13;
      mbt_fit_numn_s14 <= mbt_fit_numn[OP_W-1:0];
      mbt_fit_k_s14 <= $signed(
          {2'b00, mbt_fit_exp_d[13]}
      ) + 8'sd15 - $signed(
          {3'b000, mbt_fit_q2_d[13]}
      ) - $signed(
          {3'b000, mbt_fit_q3_s13}
      );
    end
    if (mbt_fit_valid[14]) begin
      mbt_fit_recip_s15 <= mbt_fit_recip_raw[MBT_FIT_SEED_W] ? MBT_FIT_Y_MAX :
          mbt_fit_recip_raw[MBT_FIT_SEED_W-1:0];
      mbt_fit_numn_s15 <= mbt_fit_numn_s14;
      mbt_fit_k_s15 <= mbt_fit_k_s14;
    end
    for (stage = 12; stage <= 13; stage = stage + 1) begin
      if (mbt_fit_valid[stage-1]) begin
        mbt_fit_exp_d[stage] <= mbt_fit_exp_d[stage-1];
        mbt_fit_q2_d[stage]  <= mbt_fit_q2_d[stage-1];
      end
    end
    for (stage = 12; stage <= 16; stage = stage + 1) begin
      if (mbt_fit_valid[stage-1]) begin
        mbt_fit_det_pos_d[stage] <= mbt_fit_det_pos_d[stage-1];
        mbt_fit_det_ok_d[stage]  <= mbt_fit_det_ok_d[stage-1];
      end
    end
  end

  // ==========================================================================
  // Stages 16 and 17: fit value
  // ==========================================================================
  reg signed [MBT_FIT_PROD_W-1:0] mbt_fit_value_s16;
  reg signed [7:0] mbt_fit_k_s16;
  wire signed [MBT_FIT_PROD_W:0] mbt_fit_value_wide;
  wire [5:0] mbt_fit_k_amount;
  reg signed [MBT_FIT_PROD_W:0] mbt_fit_value_round;

  assign mbt_fit_value_wide = {mbt_fit_value_s16[MBT_FIT_PROD_W-1], mbt_fit_value_s16};
  assign mbt_fit_k_amount   = (mbt_fit_k_s16 > 8'sd40) ? 6'd40 : mbt_fit_k_s16[5:0];

  always @(*) begin
    if (mbt_fit_k_amount == 6'd0) begin
      mbt_fit_value_round = mbt_fit_value_wide;
    end else begin
      mbt_fit_value_round = (mbt_fit_value_wide >>> (mbt_fit_k_amount - 6'd1)) + 37'sd1;
      mbt_fit_value_round = mbt_fit_value_round >>> 1;
    end
  end

  always @(posedge clk) begin
    if (mbt_fit_valid[15]) begin
      mbt_fit_value_s16 <= mbt_fit_numn_s15 * $signed({1'b0, mbt_fit_recip_s15});
      mbt_fit_k_s16 <= mbt_fit_k_s15;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_solve_p      <= {MBT_P_W{1'b0}};
      mbt_fit_solve_det_ok <= 1'b0;
    end else if (mbt_fit_valid[16]) begin
      mbt_fit_solve_det_ok <= mbt_fit_det_ok_d[16];
      if (!mbt_fit_det_pos_d[16] || (mbt_fit_value_s16 <= 0)) begin
        mbt_fit_solve_p <= {MBT_P_W{1'b0}};
      end else if (mbt_fit_k_s16 < 0) begin
        mbt_fit_solve_p <= {MBT_P_W{1'b1}};
      end else if (mbt_fit_value_round > 37'sh0FFFF) begin
        mbt_fit_solve_p <= {MBT_P_W{1'b1}};
      end else begin
        mbt_fit_solve_p <= mbt_fit_value_round[MBT_P_W-1:0];
      end
    end
  end

endmodule

