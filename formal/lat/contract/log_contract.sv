// ============================================================================
// log_contract.sv : log latency contract for the top proof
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

  `include "mbt_defs.vh"
  `include "mbt_log_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c1;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c2;
  input wire [MBT_LOG_BHC_C_W-1:0] mbt_reg_cfg_bhc_c3;
  input wire mbt_ing_smp_valid;
  input wire [MBT_KIND_W-1:0] mbt_ing_smp_kind;
  input wire [MBT_SAMPLE_W-1:0] mbt_ing_smp_data;
  input wire [9:0] mbt_ing_smp_ch;
  input wire [2:0] mbt_ing_smp_rg;
  output wire mbt_log_smp_valid;
  output wire [MBT_KIND_W-1:0] mbt_log_smp_kind;
  output wire [MBT_P_W-1:0] mbt_log_smp_p;
  output wire [9:0] mbt_log_smp_ch;
  output wire [2:0] mbt_log_smp_rg;

  // Every beat leaves MBT_LOG_LAT cycles after it arrives, whatever the
  // sequence (lat:unit_latency:log and log_min)
  fixed_latency #(
      .LAT(MBT_LOG_LAT),
      .GAP(1)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_ing_smp_valid),
      .in_kind  (mbt_ing_smp_kind),
      .in_seq   ({MBT_SEQ_W{1'b0}}),
      .out_valid(mbt_log_smp_valid),
      .out_kind (mbt_log_smp_kind),
      .out_seq  ()
  );

endmodule
