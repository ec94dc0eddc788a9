// ============================================================================
// ecg_state_formal.sv : proof harness, ECG enable only on checked values
// ============================================================================

module ecg_state_formal (
    clk
);

  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  `include "mbt_ecg_defs.vh"

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The whole register unit with every input but the clock free in every
  // cycle, so APB traffic and the state of the other units are arbitrary.
  input wire clk;

  reg  first_cycle = 1'b1;
  wire rst_n = !first_cycle;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  wire                      ecg_enable;
  wire [ MBT_ECG_TOL_W-1:0] ecg_tol;
  wire [MBT_ECG_TIME_W-1:0] ecg_refract;
  wire [MBT_ECG_TIME_W-1:0] ecg_loss;

  mbt_reg u_reg (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_ecg_enable (ecg_enable),
      .mbt_reg_cfg_ecg_tol    (ecg_tol),
      .mbt_reg_cfg_ecg_refract(ecg_refract),
      .mbt_reg_cfg_ecg_loss   (ecg_loss)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (ecg_enable) begin
        assert (ecg_tol != 17'd0);
        assert (ecg_tol < 17'h10000);
        assert (ecg_refract >= 32'd64);
        assert (ecg_refract < ecg_loss);
      end
    end
  end

endmodule
