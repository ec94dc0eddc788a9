// ============================================================================
// red_contract.sv : reduce latency contract for the top proof
// ============================================================================

module mbt_red (
    clk,
    rst_n,
    mbt_reg_cfg_nch,
    mbt_reg_cfg_nrg,
    mbt_reg_cfg_helical,
    mbt_reg_cfg_lead_last,
    mbt_log_smp_valid,
    mbt_log_smp_kind,
    mbt_log_smp_p,
    mbt_log_smp_ch,
    mbt_log_smp_rg,
    mbt_red_valid,
    mbt_red_metric
);

  `include "mbt_defs.vh"
  `include "mbt_red_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  input wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  input wire mbt_reg_cfg_helical;
  input wire mbt_reg_cfg_lead_last;
  input wire mbt_log_smp_valid;
  input wire [MBT_KIND_W-1:0] mbt_log_smp_kind;
  input wire [MBT_P_W-1:0] mbt_log_smp_p;
  input wire [9:0] mbt_log_smp_ch;
  input wire [MBT_RED_RG_W-1:0] mbt_log_smp_rg;
  output wire mbt_red_valid;
  output wire [MBT_P_W-1:0] mbt_red_metric;

  // The metric follows the CLOSE beat of a view by MBT_RED_LAT cycles,
  // whatever the sequence (lat:unit_latency:red)
  fixed_latency #(
      .LAT(MBT_RED_LAT),
      .GAP(1)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_log_smp_valid && (mbt_log_smp_kind == MBT_KIND_CLOSE)),
      .in_kind  (mbt_log_smp_kind),
      .in_seq   ({MBT_SEQ_W{1'b0}}),
      .out_valid(mbt_red_valid),
      .out_kind (),
      .out_seq  ()
  );

endmodule
