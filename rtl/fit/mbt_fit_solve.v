// ============================================================================
// mbt_fit_solve.v : harmonic fit solve on four shared multipliers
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
  output reg mbt_fit_solve_valid;
  output reg [MBT_P_W-1:0] mbt_fit_solve_p;
  output reg mbt_fit_solve_det_ok;

  localparam OP_W = MBT_FIT_OP_W;
  localparam PROD_W = MBT_FIT_PROD_W;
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
  // Step counter
  // ==========================================================================
  // The sums of a record start the sequence. The next record's sums come
  // MBT_FIT_II cycles later at the earliest, after the last step.
  reg  [MBT_FIT_STEP_W-1:0] mbt_fit_step;
  wire                      mbt_fit_busy;

  assign mbt_fit_busy = (mbt_fit_step != MBT_FIT_STEP_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_step        <= MBT_FIT_STEP_IDLE;
      mbt_fit_solve_valid <= 1'b0;
    end else begin
      mbt_fit_solve_valid <= (mbt_fit_step == MBT_FIT_STEP_ROUND);
      if (mbt_fit_sum_valid) begin
        mbt_fit_step <= MBT_FIT_STEP_COF_A;
      end else if (mbt_fit_step == MBT_FIT_STEP_ROUND) begin
        mbt_fit_step <= MBT_FIT_STEP_IDLE;
      end else if (mbt_fit_busy) begin
        mbt_fit_step <= mbt_fit_step + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Scaling, in the cycle of the sums
  // ==========================================================================
  reg signed  [  OP_W-1:0] mbt_fit_a00;
  reg signed  [  OP_W-1:0] mbt_fit_a01;
  reg signed  [  OP_W-1:0] mbt_fit_a02;
  reg signed  [  OP_W-1:0] mbt_fit_a11;
  reg signed  [  OP_W-1:0] mbt_fit_a22;
  reg signed  [  OP_W-1:0] mbt_fit_a12;
  reg signed  [  OP_W-1:0] mbt_fit_b0;
  reg signed  [  OP_W-1:0] mbt_fit_b1;
  reg signed  [  OP_W-1:0] mbt_fit_b2;
  reg signed  [  OP_W-1:0] mbt_fit_t1;
  reg signed  [  OP_W-1:0] mbt_fit_t2;

  // A 13-bit count has a length below 16.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       6:0] mbt_fit_n_length;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [       3:0] mbt_fit_scale;
  wire        [       4:0] mbt_fit_shift_n;
  wire        [       4:0] mbt_fit_shift_trig;
  wire        [       4:0] mbt_fit_shift_trig2;
  wire        [       4:0] mbt_fit_shift_p;
  wire        [       4:0] mbt_fit_shift_ptrig;
  wire        [  OP_W-1:0] mbt_fit_a00_next;
  wire signed [WIDE_W-1:0] mbt_fit_wide_c;
  wire signed [WIDE_W-1:0] mbt_fit_wide_s;
  wire signed [WIDE_W-1:0] mbt_fit_wide_cc;
  wire signed [WIDE_W-1:0] mbt_fit_wide_ss;
  wire signed [WIDE_W-1:0] mbt_fit_wide_cs;
  wire signed [WIDE_W-1:0] mbt_fit_wide_p;
  wire signed [WIDE_W-1:0] mbt_fit_wide_pc;
  wire signed [WIDE_W-1:0] mbt_fit_wide_ps;

  assign mbt_fit_n_length = bit_length({{(64 - MBT_FIT_N_W) {1'b0}}, mbt_fit_sum_n});
  assign mbt_fit_scale = (mbt_fit_n_length < 7'd3) ? 4'd3 : mbt_fit_n_length[3:0];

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

  assign mbt_fit_shift_n = 5'd17 - {1'b0, mbt_fit_scale};
  assign mbt_fit_shift_trig = {1'b0, mbt_fit_scale} - 5'd3;
  assign mbt_fit_shift_trig2 = {1'b0, mbt_fit_scale} + 5'd11;
  assign mbt_fit_shift_p = {1'b0, mbt_fit_scale} - 5'd1;
  assign mbt_fit_shift_ptrig = {1'b0, mbt_fit_scale} + 5'd13;
  assign mbt_fit_a00_next = {{(OP_W - MBT_FIT_N_W) {1'b0}}, mbt_fit_sum_n} << mbt_fit_shift_n;

  always @(posedge clk) begin
    if (mbt_fit_sum_valid) begin
      mbt_fit_a00 <= $signed(mbt_fit_a00_next);
      mbt_fit_a01 <= round_shift(mbt_fit_wide_c, mbt_fit_shift_trig);
      mbt_fit_a02 <= round_shift(mbt_fit_wide_s, mbt_fit_shift_trig);
      mbt_fit_a11 <= round_shift(mbt_fit_wide_cc, mbt_fit_shift_trig2);
      mbt_fit_a22 <= round_shift(mbt_fit_wide_ss, mbt_fit_shift_trig2);
      mbt_fit_a12 <= round_shift(mbt_fit_wide_cs, mbt_fit_shift_trig2);
      mbt_fit_b0  <= round_shift(mbt_fit_wide_p, mbt_fit_shift_p);
      mbt_fit_b1  <= round_shift(mbt_fit_wide_pc, mbt_fit_shift_ptrig);
      mbt_fit_b2  <= round_shift(mbt_fit_wide_ps, mbt_fit_shift_ptrig);
      mbt_fit_t1  <= {{(OP_W - MBT_TRIG_W) {mbt_fit_pcos[MBT_TRIG_W-1]}}, mbt_fit_pcos};
      mbt_fit_t2  <= {{(OP_W - MBT_TRIG_W) {mbt_fit_psin[MBT_TRIG_W-1]}}, mbt_fit_psin};
    end
  end

  // ==========================================================================
  // Shared multipliers
  // ==========================================================================
  // Every product is 18 x 18 bits signed, registered, and usable in the next
  // step. Operands are zero outside the steps that use them.
  reg signed [OP_W-1:0] mbt_fit_mul0_a;
  reg signed [OP_W-1:0] mbt_fit_mul0_b;
  reg signed [OP_W-1:0] mbt_fit_mul1_a;
  reg signed [OP_W-1:0] mbt_fit_mul1_b;
  reg signed [OP_W-1:0] mbt_fit_mul2_a;
  reg signed [OP_W-1:0] mbt_fit_mul2_b;
  reg signed [OP_W-1:0] mbt_fit_mul3_a;
  reg signed [OP_W-1:0] mbt_fit_mul3_b;
  reg signed [PROD_W-1:0] mbt_fit_prod0;
  reg signed [PROD_W-1:0] mbt_fit_prod1;
  reg signed [PROD_W-1:0] mbt_fit_prod2;
  reg signed [PROD_W-1:0] mbt_fit_prod3;

  // normalized cofactors, vector and numerator, seed and reciprocal
  reg signed [OP_W-1:0] mbt_fit_n00;
  reg signed [OP_W-1:0] mbt_fit_n11;
  reg signed [OP_W-1:0] mbt_fit_n22;
  reg signed [OP_W-1:0] mbt_fit_n01;
  reg signed [OP_W-1:0] mbt_fit_n02;
  reg signed [OP_W-1:0] mbt_fit_n12;
  reg signed [OP_W-1:0] mbt_fit_v0;
  reg signed [OP_W-1:0] mbt_fit_v1;
  reg signed [OP_W-1:0] mbt_fit_v2;
  reg signed [OP_W-1:0] mbt_fit_numn;
  reg signed [OP_W-1:0] mbt_fit_resid;
  reg [MBT_FIT_SEED_W-1:0] mbt_fit_mant_low;
  reg [MBT_FIT_SEED_W-1:0] mbt_fit_seed;
  reg [MBT_FIT_SEED_W-1:0] mbt_fit_recip;

  wire signed [OP_W-1:0] mbt_fit_seed_op;
  wire signed [OP_W-1:0] mbt_fit_mant_op;
  wire signed [OP_W-1:0] mbt_fit_recip_op;

  assign mbt_fit_seed_op  = $signed({1'b0, mbt_fit_seed});
  assign mbt_fit_mant_op  = $signed({1'b0, mbt_fit_mant_low});
  assign mbt_fit_recip_op = $signed({1'b0, mbt_fit_recip});

  always @(*) begin
    mbt_fit_mul0_a = {OP_W{1'b0}};
    mbt_fit_mul0_b = {OP_W{1'b0}};
    mbt_fit_mul1_a = {OP_W{1'b0}};
    mbt_fit_mul1_b = {OP_W{1'b0}};
    mbt_fit_mul2_a = {OP_W{1'b0}};
    mbt_fit_mul2_b = {OP_W{1'b0}};
    mbt_fit_mul3_a = {OP_W{1'b0}};
    mbt_fit_mul3_b = {OP_W{1'b0}};
    case (mbt_fit_step)
      MBT_FIT_STEP_COF_A: begin
        mbt_fit_mul0_a = mbt_fit_a11;
        mbt_fit_mul0_b = mbt_fit_a22;
        mbt_fit_mul1_a = mbt_fit_a12;
        mbt_fit_mul1_b = mbt_fit_a12;
        mbt_fit_mul2_a = mbt_fit_a00;
        mbt_fit_mul2_b = mbt_fit_a22;
        mbt_fit_mul3_a = mbt_fit_a02;
        mbt_fit_mul3_b = mbt_fit_a02;
      end
      MBT_FIT_STEP_COF_B: begin
        mbt_fit_mul0_a = mbt_fit_a00;
        mbt_fit_mul0_b = mbt_fit_a11;
        mbt_fit_mul1_a = mbt_fit_a01;
        mbt_fit_mul1_b = mbt_fit_a01;
        mbt_fit_mul2_a = mbt_fit_a02;
        mbt_fit_mul2_b = mbt_fit_a12;
        mbt_fit_mul3_a = mbt_fit_a01;
        mbt_fit_mul3_b = mbt_fit_a22;
      end
      MBT_FIT_STEP_COF_C: begin
        mbt_fit_mul0_a = mbt_fit_a01;
        mbt_fit_mul0_b = mbt_fit_a12;
        mbt_fit_mul1_a = mbt_fit_a02;
        mbt_fit_mul1_b = mbt_fit_a11;
        mbt_fit_mul2_a = mbt_fit_a01;
        mbt_fit_mul2_b = mbt_fit_a02;
        mbt_fit_mul3_a = mbt_fit_a00;
        mbt_fit_mul3_b = mbt_fit_a12;
      end
      MBT_FIT_STEP_DET_A: begin
        mbt_fit_mul0_a = mbt_fit_a00;
        mbt_fit_mul0_b = mbt_fit_n00;
        mbt_fit_mul1_a = mbt_fit_a01;
        mbt_fit_mul1_b = mbt_fit_n01;
        mbt_fit_mul2_a = mbt_fit_a02;
        mbt_fit_mul2_b = mbt_fit_n02;
        mbt_fit_mul3_a = mbt_fit_t1;
        mbt_fit_mul3_b = mbt_fit_n01;
      end
      MBT_FIT_STEP_DET_B: begin
        mbt_fit_mul0_a = mbt_fit_t2;
        mbt_fit_mul0_b = mbt_fit_n02;
        mbt_fit_mul1_a = mbt_fit_t1;
        mbt_fit_mul1_b = mbt_fit_n11;
        mbt_fit_mul2_a = mbt_fit_t2;
        mbt_fit_mul2_b = mbt_fit_n12;
        mbt_fit_mul3_a = mbt_fit_t1;
        mbt_fit_mul3_b = mbt_fit_n12;
      end
      MBT_FIT_STEP_SEED: begin
        mbt_fit_mul0_a = mbt_fit_t2;
        mbt_fit_mul0_b = mbt_fit_n22;
      end
      MBT_FIT_STEP_CHECK: begin
        mbt_fit_mul0_a = mbt_fit_mant_op;
        mbt_fit_mul0_b = mbt_fit_seed_op;
      end
      MBT_FIT_STEP_CORR: begin
        mbt_fit_mul0_a = mbt_fit_seed_op;
        mbt_fit_mul0_b = mbt_fit_resid;
        mbt_fit_mul1_a = mbt_fit_v0;
        mbt_fit_mul1_b = mbt_fit_b0;
        mbt_fit_mul2_a = mbt_fit_v1;
        mbt_fit_mul2_b = mbt_fit_b1;
        mbt_fit_mul3_a = mbt_fit_v2;
        mbt_fit_mul3_b = mbt_fit_b2;
      end
      MBT_FIT_STEP_FINAL: begin
        mbt_fit_mul0_a = mbt_fit_numn;
        mbt_fit_mul0_b = mbt_fit_recip_op;
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (mbt_fit_busy) begin
      mbt_fit_prod0 <= mbt_fit_mul0_a * mbt_fit_mul0_b;
      mbt_fit_prod1 <= mbt_fit_mul1_a * mbt_fit_mul1_b;
      mbt_fit_prod2 <= mbt_fit_mul2_a * mbt_fit_mul2_b;
      mbt_fit_prod3 <= mbt_fit_mul3_a * mbt_fit_mul3_b;
    end
  end

  // ==========================================================================
  // Cofactors
  // ==========================================================================
  reg signed  [MBT_FIT_COF_W-1:0] mbt_fit_c00;
  reg signed  [MBT_FIT_COF_W-1:0] mbt_fit_c11;
  reg signed  [MBT_FIT_COF_W-1:0] mbt_fit_c22;
  reg signed  [MBT_FIT_COF_W-1:0] mbt_fit_c01;
  reg signed  [MBT_FIT_COF_W-1:0] mbt_fit_c02;
  reg signed  [MBT_FIT_COF_W-1:0] mbt_fit_c12;
  reg         [              4:0] mbt_fit_q;

  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_diff_lo;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_diff_hi;
  wire        [MBT_FIT_COF_W-1:0] mbt_fit_cof_bits;
  wire        [              4:0] mbt_fit_q_next;

  assign mbt_fit_diff_lo = mbt_fit_prod0 - mbt_fit_prod1;
  assign mbt_fit_diff_hi = mbt_fit_prod2 - mbt_fit_prod3;

  always @(posedge clk) begin
    case (mbt_fit_step)
      MBT_FIT_STEP_COF_B: begin
        mbt_fit_c00 <= mbt_fit_diff_lo;
        mbt_fit_c11 <= mbt_fit_diff_hi;
      end
      MBT_FIT_STEP_COF_C: begin
        mbt_fit_c22 <= mbt_fit_diff_lo;
        mbt_fit_c01 <= mbt_fit_diff_hi;
      end
      MBT_FIT_STEP_COF_D: begin
        mbt_fit_c02 <= mbt_fit_diff_lo;
        mbt_fit_c12 <= mbt_fit_diff_hi;
      end
      default: begin
      end
    endcase
  end

  // -x - 1 is ~x, so one OR over the folded values gives the longest magnitude
  assign mbt_fit_cof_bits =
      (mbt_fit_c00[MBT_FIT_COF_W-1] ? ~mbt_fit_c00 : mbt_fit_c00) |
      (mbt_fit_c11[MBT_FIT_COF_W-1] ? ~mbt_fit_c11 : mbt_fit_c11) |
      (mbt_fit_c22[MBT_FIT_COF_W-1] ? ~mbt_fit_c22 : mbt_fit_c22) |
      (mbt_fit_c01[MBT_FIT_COF_W-1] ? ~mbt_fit_c01 : mbt_fit_c01) |
      (mbt_fit_c02[MBT_FIT_COF_W-1] ? ~mbt_fit_c02 : mbt_fit_c02) |
      (mbt_fit_c12[MBT_FIT_COF_W-1] ? ~mbt_fit_c12 : mbt_fit_c12);
  assign mbt_fit_q_next = group_shift(
      bit_length({{(64 - MBT_FIT_COF_W) {1'b0}}, mbt_fit_cof_bits})
  );

  // Bits above 17 repeat the sign after the group shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n00_next;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n11_next;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n22_next;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n01_next;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n02_next;
  wire signed [MBT_FIT_COF_W-1:0] mbt_fit_n12_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_fit_n00_next = mbt_fit_c00 >>> mbt_fit_q_next;
  assign mbt_fit_n11_next = mbt_fit_c11 >>> mbt_fit_q_next;
  assign mbt_fit_n22_next = mbt_fit_c22 >>> mbt_fit_q_next;
  assign mbt_fit_n01_next = mbt_fit_c01 >>> mbt_fit_q_next;
  assign mbt_fit_n02_next = mbt_fit_c02 >>> mbt_fit_q_next;
  assign mbt_fit_n12_next = mbt_fit_c12 >>> mbt_fit_q_next;

  always @(posedge clk) begin
    if (mbt_fit_step == MBT_FIT_STEP_COF_N) begin
      mbt_fit_q   <= mbt_fit_q_next;
      mbt_fit_n00 <= mbt_fit_n00_next[OP_W-1:0];
      mbt_fit_n11 <= mbt_fit_n11_next[OP_W-1:0];
      mbt_fit_n22 <= mbt_fit_n22_next[OP_W-1:0];
      mbt_fit_n01 <= mbt_fit_n01_next[OP_W-1:0];
      mbt_fit_n02 <= mbt_fit_n02_next[OP_W-1:0];
      mbt_fit_n12 <= mbt_fit_n12_next[OP_W-1:0];
    end
  end

  // ==========================================================================
  // Determinant and evaluation vector
  // ==========================================================================
  reg signed  [MBT_FIT_DET_W-1:0] mbt_fit_det;
  reg signed  [       PROD_W-1:0] mbt_fit_cos01;
  reg signed  [       PROD_W-1:0] mbt_fit_cos12;
  reg signed  [  MBT_FIT_U_W-1:0] mbt_fit_u0;
  reg signed  [  MBT_FIT_U_W-1:0] mbt_fit_u1;
  reg signed  [  MBT_FIT_U_W-1:0] mbt_fit_u2;

  wire signed [MBT_FIT_DET_W-1:0] mbt_fit_det_sum;
  // |u| stays below 2^34 for |t| <= 2^15, so the top sum bit is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [       PROD_W-1:0] mbt_fit_u0_sum;
  wire signed [       PROD_W-1:0] mbt_fit_u1_sum;
  wire signed [       PROD_W-1:0] mbt_fit_u2_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_fit_det_sum = {{(2){mbt_fit_prod0[PROD_W-1]}}, mbt_fit_prod0} +
      {{(2){mbt_fit_prod1[PROD_W-1]}}, mbt_fit_prod1} +
      {{(2){mbt_fit_prod2[PROD_W-1]}}, mbt_fit_prod2};
  assign mbt_fit_u0_sum = {{(4){mbt_fit_n00[OP_W-1]}}, mbt_fit_n00, 14'd0} + mbt_fit_cos01 +
      mbt_fit_prod0;
  assign mbt_fit_u1_sum = {{(4){mbt_fit_n01[OP_W-1]}}, mbt_fit_n01, 14'd0} + mbt_fit_prod1 +
      mbt_fit_prod2;
  assign mbt_fit_u2_sum = {{(4){mbt_fit_n02[OP_W-1]}}, mbt_fit_n02, 14'd0} + mbt_fit_cos12 +
      mbt_fit_prod0;

  always @(posedge clk) begin
    case (mbt_fit_step)
      MBT_FIT_STEP_DET_B: begin
        mbt_fit_det   <= mbt_fit_det_sum;
        mbt_fit_cos01 <= mbt_fit_prod3;
      end
      MBT_FIT_STEP_SEED: begin
        mbt_fit_u0    <= mbt_fit_u0_sum[MBT_FIT_U_W-1:0];
        mbt_fit_u1    <= mbt_fit_u1_sum[MBT_FIT_U_W-1:0];
        mbt_fit_cos12 <= mbt_fit_prod3;
      end
      MBT_FIT_STEP_CHECK: begin
        mbt_fit_u2 <= mbt_fit_u2_sum[MBT_FIT_U_W-1:0];
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Reciprocal of the determinant
  // ==========================================================================
  reg  [               5:0] mbt_fit_exp;
  reg                       mbt_fit_det_pos;
  reg                       mbt_fit_det_ok;
  reg  [MBT_FIT_DETQ_W-1:0] mbt_fit_detq;

  // A 38-bit value has a length below 64.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               6:0] mbt_fit_det_length;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               5:0] mbt_fit_exp_next;
  wire [MBT_FIT_DETQ_W-1:0] mbt_fit_det_wide;
  // Only the 17 bits below the leading one survive.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ MBT_FIT_DET_W-1:0] mbt_fit_mant_down;
  wire [ MBT_FIT_DET_W-1:0] mbt_fit_mant_up;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MBT_FIT_SEED_W-1:0] mbt_fit_mant_next;
  wire [MBT_FIT_SEED_W-1:0] mbt_fit_seed_next;

  assign mbt_fit_det_length = bit_length({{(64 - MBT_FIT_DET_W) {1'b0}}, mbt_fit_det});
  assign mbt_fit_exp_next = mbt_fit_det_length[5:0] - 6'd1;
  assign mbt_fit_det_wide = {{(MBT_FIT_DETQ_W - MBT_FIT_DET_W) {1'b0}}, mbt_fit_det};
  assign mbt_fit_mant_down = $unsigned(mbt_fit_det) >> (mbt_fit_exp_next - 6'd17);
  assign mbt_fit_mant_up = $unsigned(mbt_fit_det) << (6'd17 - mbt_fit_exp_next);
  assign mbt_fit_mant_next = (mbt_fit_exp_next >= 6'd17) ?
      mbt_fit_mant_down[MBT_FIT_SEED_W-1:0] : mbt_fit_mant_up[MBT_FIT_SEED_W-1:0];

  mbt_fit_recip_rom u_recip_rom (
      .index(mbt_fit_mant_next[16:9]),
      .seed (mbt_fit_seed_next)
  );

  // The mantissa M = 2^17 + mant_low is above the range of a signed 18-bit
  // operand, so the product holds mant_low * Y0 and the 2^17 * Y0 part is
  // subtracted here. Only the low 27 bits of R = 2^34 - M * Y0 are formed,
  // which is all that R >>> 9 keeps.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_FIT_RESID_W-1:0] mbt_fit_resid_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_fit_resid_full = {MBT_FIT_RESID_W{1'b0}} - {mbt_fit_seed[9:0], 17'd0} -
      mbt_fit_prod0[MBT_FIT_RESID_W-1:0];

  // The correction keeps the bits that reach the 17-bit reciprocal.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [      PROD_W-1:0] mbt_fit_corr_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [MBT_FIT_SEED_W:0] mbt_fit_recip_raw;

  assign mbt_fit_corr_shift = mbt_fit_prod0 >>> 25;
  assign mbt_fit_recip_raw  = {1'b0, mbt_fit_seed} + mbt_fit_corr_shift[MBT_FIT_SEED_W:0];

  always @(posedge clk) begin
    case (mbt_fit_step)
      MBT_FIT_STEP_SEED: begin
        mbt_fit_exp      <= mbt_fit_exp_next;
        mbt_fit_det_pos  <= !mbt_fit_det[MBT_FIT_DET_W-1] && (mbt_fit_det != 0);
        mbt_fit_detq     <= mbt_fit_det_wide << mbt_fit_q;
        mbt_fit_mant_low <= mbt_fit_mant_next;
        mbt_fit_seed     <= mbt_fit_seed_next;
      end
      MBT_FIT_STEP_CHECK: begin
        mbt_fit_det_ok <= mbt_fit_det_pos &&
            (mbt_fit_detq > {{(MBT_FIT_DETQ_W - 48) {1'b0}}, mbt_reg_cfg_fit_det_floor, 16'h0000});
      end
      MBT_FIT_STEP_RESID: begin
        mbt_fit_resid <= $signed(mbt_fit_resid_full[MBT_FIT_RESID_W-1:9]);
      end
      MBT_FIT_STEP_RECIP: begin
        mbt_fit_recip <= mbt_fit_recip_raw[MBT_FIT_SEED_W] ? MBT_FIT_Y_MAX :
            mbt_fit_recip_raw[MBT_FIT_SEED_W-1:0];
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Numerator
  // ==========================================================================
  reg         [              4:0] mbt_fit_q2;
  reg signed  [MBT_FIT_NUM_W-1:0] mbt_fit_num;
  reg signed  [              7:0] mbt_fit_k;

  wire        [  MBT_FIT_U_W-1:0] mbt_fit_u_bits;
  wire        [              4:0] mbt_fit_q2_next;
  wire        [MBT_FIT_NUM_W-1:0] mbt_fit_num_bits;
  wire        [              4:0] mbt_fit_q3_next;
  // Bits above 17 repeat the sign after the shifts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  MBT_FIT_U_W-1:0] mbt_fit_v0_next;
  wire signed [  MBT_FIT_U_W-1:0] mbt_fit_v1_next;
  wire signed [  MBT_FIT_U_W-1:0] mbt_fit_v2_next;
  wire signed [MBT_FIT_NUM_W-1:0] mbt_fit_numn_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [MBT_FIT_NUM_W-1:0] mbt_fit_num_sum;

  assign mbt_fit_u_bits =
      (mbt_fit_u0[MBT_FIT_U_W-1] ? ~mbt_fit_u0 : mbt_fit_u0) |
      (mbt_fit_u1[MBT_FIT_U_W-1] ? ~mbt_fit_u1 : mbt_fit_u1) |
      (mbt_fit_u2[MBT_FIT_U_W-1] ? ~mbt_fit_u2 : mbt_fit_u2);
  assign mbt_fit_q2_next = group_shift(bit_length({{(64 - MBT_FIT_U_W) {1'b0}}, mbt_fit_u_bits}));
  assign mbt_fit_v0_next = mbt_fit_u0 >>> mbt_fit_q2_next;
  assign mbt_fit_v1_next = mbt_fit_u1 >>> mbt_fit_q2_next;
  assign mbt_fit_v2_next = mbt_fit_u2 >>> mbt_fit_q2_next;

  assign mbt_fit_num_sum = {{(2){mbt_fit_prod1[PROD_W-1]}}, mbt_fit_prod1} +
      {{(2){mbt_fit_prod2[PROD_W-1]}}, mbt_fit_prod2} +
      {{(2){mbt_fit_prod3[PROD_W-1]}}, mbt_fit_prod3};

  assign mbt_fit_num_bits = mbt_fit_num[MBT_FIT_NUM_W-1] ? ~mbt_fit_num : mbt_fit_num;
  assign mbt_fit_q3_next = group_shift(
      bit_length({{(64 - MBT_FIT_NUM_W) {1'b0}}, mbt_fit_num_bits})
  );
  assign mbt_fit_numn_next = mbt_fit_num >>> mbt_fit_q3_next;

  always @(posedge clk) begin
    case (mbt_fit_step)
      MBT_FIT_STEP_RESID: begin
        mbt_fit_q2 <= mbt_fit_q2_next;
        mbt_fit_v0 <= mbt_fit_v0_next[OP_W-1:0];
        mbt_fit_v1 <= mbt_fit_v1_next[OP_W-1:0];
        mbt_fit_v2 <= mbt_fit_v2_next[OP_W-1:0];
      end
      MBT_FIT_STEP_RECIP: begin
        mbt_fit_num <= mbt_fit_num_sum;
      end
      MBT_FIT_STEP_NUM_N: begin
        mbt_fit_numn <= mbt_fit_numn_next[OP_W-1:0];
        mbt_fit_k <= $signed(
            {2'b00, mbt_fit_exp}
        ) + 8'sd15 - $signed(
            {3'b000, mbt_fit_q2}
        ) - $signed(
            {3'b000, mbt_fit_q3_next}
        );
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Fit value
  // ==========================================================================
  wire signed [PROD_W:0] mbt_fit_value_wide;
  wire        [     5:0] mbt_fit_k_amount;
  reg signed  [PROD_W:0] mbt_fit_value_round;

  assign mbt_fit_value_wide = {mbt_fit_prod0[PROD_W-1], mbt_fit_prod0};
  assign mbt_fit_k_amount   = (mbt_fit_k > 8'sd40) ? 6'd40 : mbt_fit_k[5:0];

  always @(*) begin
    if (mbt_fit_k_amount == 6'd0) begin
      mbt_fit_value_round = mbt_fit_value_wide;
    end else begin
      mbt_fit_value_round = (mbt_fit_value_wide >>> (mbt_fit_k_amount - 6'd1)) + 37'sd1;
      mbt_fit_value_round = mbt_fit_value_round >>> 1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_solve_p      <= {MBT_P_W{1'b0}};
      mbt_fit_solve_det_ok <= 1'b0;
    end else if (mbt_fit_step == MBT_FIT_STEP_ROUND) begin
      mbt_fit_solve_det_ok <= mbt_fit_det_ok;
      if (!mbt_fit_det_pos || (mbt_fit_prod0 <= 0)) begin
        mbt_fit_solve_p <= {MBT_P_W{1'b0}};
      end else if (mbt_fit_k < 0) begin
        mbt_fit_solve_p <= {MBT_P_W{1'b1}};
      end else if (mbt_fit_value_round > 37'sh0FFFF) begin
        mbt_fit_solve_p <= {MBT_P_W{1'b1}};
      end else begin
        mbt_fit_solve_p <= mbt_fit_value_round[MBT_P_W-1:0];
      end
    end
  end

endmodule
