// ============================================================================
// mbt_log_bhc.v : cubic beam-hardening correction by Horner's rule
// ============================================================================

module mbt_log_bhc #(
    parameter BEAM_HARDENING_ON = 1
) (
    clk,
    mbt_reg_cfg_bhc_c1,
    mbt_reg_cfg_bhc_c2,
    mbt_reg_cfg_bhc_c3,
    mbt_log_p_s6,
    mbt_log_p_s12
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_log_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c1;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c2;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c3;
  input wire [MBT_P_W-1:0] mbt_log_p_s6;
  output wire [MBT_P_W-1:0] mbt_log_p_s12;

  generate
    if (BEAM_HARDENING_ON != 0) begin : g_horner

      localparam signed [MBT_LOG_BHC_A_W-1:0] A_HALF = 1 <<< (MBT_LOG_BHC_H_SHIFT - 1);
      localparam signed [MBT_LOG_BHC_B_W-1:0] B_HALF = 1 <<< (MBT_LOG_BHC_H_SHIFT - 1);
      localparam signed [MBT_LOG_BHC_B_W-1:0] C_HALF = 1 <<< (MBT_LOG_BHC_P_SHIFT - 1);
      localparam A_TOP_W = MBT_LOG_BHC_A_W - MBT_LOG_BHC_H_SHIFT;
      localparam B_TOP_W = MBT_LOG_BHC_B_W - MBT_LOG_BHC_H_SHIFT;
      localparam C_TOP_W = MBT_LOG_BHC_B_W - MBT_LOG_BHC_P_SHIFT;

      wire signed [MBT_LOG_BHC_H_W-1:0] mbt_log_c2;
      wire signed [MBT_LOG_BHC_C_W-1:0] mbt_log_c3;
      wire signed [MBT_LOG_BHC_H_W-1:0] mbt_log_c1;

      assign mbt_log_c1 = $signed(
          {{(MBT_LOG_BHC_H_W - MBT_LOG_BHC_C_W) {1'b0}}, mbt_reg_cfg_bhc_c1}
      );
      assign mbt_log_c2 = $signed(
          {
            {(MBT_LOG_BHC_H_W - MBT_LOG_BHC_C_W) {mbt_reg_cfg_bhc_c2[MBT_LOG_BHC_C_W-1]}},
            mbt_reg_cfg_bhc_c2
          }
      );
      assign mbt_log_c3 = $signed(mbt_reg_cfg_bhc_c3);

      // ------------------------------------------------------------------------
      // s7: p * c3
      // ------------------------------------------------------------------------
      wire signed [MBT_LOG_BHC_OP_W-1:0] mbt_log_op_s6;
      reg signed  [ MBT_LOG_BHC_A_W-1:0] mbt_log_a_s7;
      reg         [         MBT_P_W-1:0] mbt_log_p_s7;

      assign mbt_log_op_s6 = $signed({1'b0, mbt_log_p_s6});

      always @(posedge clk) begin
        mbt_log_a_s7 <= mbt_log_op_s6 * mbt_log_c3;
        mbt_log_p_s7 <= mbt_log_p_s6;
      end

      // ------------------------------------------------------------------------
      // s8: h1 = c2 + p * c3
      // ------------------------------------------------------------------------
      // Bits below the rounding point are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [MBT_LOG_BHC_A_W-1:0] mbt_log_a_rnd_s7;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [        A_TOP_W-1:0] mbt_log_a_top_s7;
      reg signed  [MBT_LOG_BHC_H_W-1:0] mbt_log_h1_s8;
      reg         [        MBT_P_W-1:0] mbt_log_p_s8;

      assign mbt_log_a_rnd_s7 = mbt_log_a_s7 + A_HALF;
      assign mbt_log_a_top_s7 = $signed(mbt_log_a_rnd_s7[MBT_LOG_BHC_A_W-1:MBT_LOG_BHC_H_SHIFT]);

      always @(posedge clk) begin
        mbt_log_h1_s8 <= mbt_log_c2 + $signed({mbt_log_a_top_s7[A_TOP_W-1], mbt_log_a_top_s7});
        mbt_log_p_s8  <= mbt_log_p_s7;
      end

      // ------------------------------------------------------------------------
      // s9: p * h1
      // ------------------------------------------------------------------------
      wire signed [MBT_LOG_BHC_OP_W-1:0] mbt_log_op_s8;
      reg signed  [ MBT_LOG_BHC_B_W-1:0] mbt_log_b_s9;
      reg         [         MBT_P_W-1:0] mbt_log_p_s9;

      assign mbt_log_op_s8 = $signed({1'b0, mbt_log_p_s8});

      always @(posedge clk) begin
        mbt_log_b_s9 <= mbt_log_op_s8 * mbt_log_h1_s8;
        mbt_log_p_s9 <= mbt_log_p_s8;
      end

      // ------------------------------------------------------------------------
      // s10: h2 = c1 + p * h1
      // ------------------------------------------------------------------------
      // The top of the rounded product is 19 bits wide, but its value lies
      // within +-2^16, so its low 18 bits are exact. Bits below the rounding
      // point are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [MBT_LOG_BHC_B_W-1:0] mbt_log_b_rnd_s9;
      wire signed [        B_TOP_W-1:0] mbt_log_b_top_s9;
      reg signed  [MBT_LOG_BHC_H_W-1:0] mbt_log_h2_s10;
      reg         [        MBT_P_W-1:0] mbt_log_p_s10;

      assign mbt_log_b_rnd_s9 = mbt_log_b_s9 + B_HALF;
      assign mbt_log_b_top_s9 = $signed(mbt_log_b_rnd_s9[MBT_LOG_BHC_B_W-1:MBT_LOG_BHC_H_SHIFT]);

      always @(posedge clk) begin
        mbt_log_h2_s10 <= mbt_log_c1 + $signed(mbt_log_b_top_s9[MBT_LOG_BHC_H_W-1:0]);
        mbt_log_p_s10  <= mbt_log_p_s9;
      end

      // ------------------------------------------------------------------------
      // s11: p * h2
      // ------------------------------------------------------------------------
      wire signed [MBT_LOG_BHC_OP_W-1:0] mbt_log_op_s10;
      reg signed  [ MBT_LOG_BHC_B_W-1:0] mbt_log_c_s11;

      assign mbt_log_op_s10 = $signed({1'b0, mbt_log_p_s10});

      always @(posedge clk) begin
        mbt_log_c_s11 <= mbt_log_op_s10 * mbt_log_h2_s10;
      end

      // ------------------------------------------------------------------------
      // s12: round to Q4.12 and limit
      // ------------------------------------------------------------------------
      // Bits below the rounding point are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [MBT_LOG_BHC_B_W-1:0] mbt_log_c_rnd_s11;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [        C_TOP_W-1:0] mbt_log_c_top_s11;
      reg         [        MBT_P_W-1:0] mbt_log_p_s12_r;

      assign mbt_log_c_rnd_s11 = mbt_log_c_s11 + C_HALF;
      assign mbt_log_c_top_s11 = $signed(mbt_log_c_rnd_s11[MBT_LOG_BHC_B_W-1:MBT_LOG_BHC_P_SHIFT]);

      always @(posedge clk) begin
        if (mbt_log_c_top_s11[C_TOP_W-1]) begin
          mbt_log_p_s12_r <= {MBT_P_W{1'b0}};
        end else if (|mbt_log_c_top_s11[C_TOP_W-2:MBT_P_W]) begin
          mbt_log_p_s12_r <= {MBT_P_W{1'b1}};
        end else begin
          mbt_log_p_s12_r <= mbt_log_c_top_s11[MBT_P_W-1:0];
        end
      end

      assign mbt_log_p_s12 = mbt_log_p_s12_r;

    end else begin : g_delay

      // Same latency as the correction, so that the build does not change the
      // timing of the sample path.
      reg [MBT_P_W-1:0] mbt_log_p_pipe[1:MBT_LOG_BHC_LAT];
      integer stage;

      always @(posedge clk) begin
        mbt_log_p_pipe[1] <= mbt_log_p_s6;
        for (stage = 2; stage <= MBT_LOG_BHC_LAT; stage = stage + 1) begin
          mbt_log_p_pipe[stage] <= mbt_log_p_pipe[stage-1];
        end
      end

      assign mbt_log_p_s12 = mbt_log_p_pipe[MBT_LOG_BHC_LAT];

      // The coefficients are not used in this build.
      wire mbt_log_unused_coefficients = &{1'b0, mbt_reg_cfg_bhc_c1, mbt_reg_cfg_bhc_c2, mbt_reg_cfg_bhc_c3};

    end
  endgenerate

endmodule
