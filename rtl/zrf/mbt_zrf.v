// ============================================================================
// mbt_zrf.v : couch prediction and z reference profile
// ============================================================================

module mbt_zrf #(
    parameter ZREF_ON = 1
) (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_lookahead,
    mbt_reg_shd_z_origin,
    mbt_reg_shd_z_scale,
    mbt_reg_ztab_req,
    mbt_reg_ztab_we,
    mbt_reg_ztab_addr,
    mbt_reg_ztab_wdata,
    mbt_zrf_ztab_rdata,
    mbt_ang_rec_valid,
    mbt_ang_rec,
    mbt_zrf_rec_valid,
    mbt_zrf_rec
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_zrf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_COUCH_W-1:0] mbt_reg_shd_z_origin;
  input wire [MBT_ZRF_SCALE_W-1:0] mbt_reg_shd_z_scale;
  input wire mbt_reg_ztab_req;
  input wire mbt_reg_ztab_we;
  input wire [MBT_ZTAB_AW-1:0] mbt_reg_ztab_addr;
  input wire [MBT_ZTAB_W-1:0] mbt_reg_ztab_wdata;
  output wire [MBT_ZTAB_W-1:0] mbt_zrf_ztab_rdata;
  input wire mbt_ang_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_ang_rec;
  output wire mbt_zrf_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_zrf_rec;

  generate
    if (ZREF_ON != 0) begin : g_zref

      mbt_zrf_core u_core (
          .clk                  (clk),
          .rst_n                (rst_n),
          .mbt_reg_cfg_load     (mbt_reg_cfg_load),
          .mbt_reg_cfg_lookahead(mbt_reg_cfg_lookahead),
          .mbt_reg_shd_z_origin (mbt_reg_shd_z_origin),
          .mbt_reg_shd_z_scale  (mbt_reg_shd_z_scale),
          .mbt_reg_ztab_req     (mbt_reg_ztab_req),
          .mbt_reg_ztab_we      (mbt_reg_ztab_we),
          .mbt_reg_ztab_addr    (mbt_reg_ztab_addr),
          .mbt_reg_ztab_wdata   (mbt_reg_ztab_wdata),
          .mbt_zrf_ztab_rdata   (mbt_zrf_ztab_rdata),
          .mbt_ang_rec_valid    (mbt_ang_rec_valid),
          .mbt_ang_rec          (mbt_ang_rec),
          .mbt_zrf_rec_valid    (mbt_zrf_rec_valid),
          .mbt_zrf_rec          (mbt_zrf_rec)
      );

    end else begin : g_pass

      // Configuration and table ports are not used without the z reference.
      /* verilator lint_off UNUSEDSIGNAL */
      wire mbt_zrf_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign mbt_zrf_unused = mbt_reg_cfg_load ^ (^mbt_reg_cfg_lookahead) ^
          (^mbt_reg_shd_z_origin) ^ (^mbt_reg_shd_z_scale) ^ mbt_reg_ztab_req ^
          mbt_reg_ztab_we ^ (^mbt_reg_ztab_addr) ^ (^mbt_reg_ztab_wdata);
      assign mbt_zrf_ztab_rdata = {MBT_ZTAB_W{1'b0}};

      reg                 mbt_zrf_pass_valid;
      reg [MBT_REC_W-1:0] mbt_zrf_pass_rec;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mbt_zrf_pass_valid <= 1'b0;
          mbt_zrf_pass_rec   <= {MBT_REC_W{1'b0}};
        end else begin
          mbt_zrf_pass_valid <= mbt_ang_rec_valid;
          if (mbt_ang_rec_valid) begin
            mbt_zrf_pass_rec <= mbt_ang_rec;
            mbt_zrf_pass_rec[MBT_REC_ZFAC_LSB+:MBT_ZFAC_W] <= MBT_ZFAC_ONE;
          end
        end
      end

      assign mbt_zrf_rec_valid = mbt_zrf_pass_valid;
      assign mbt_zrf_rec       = mbt_zrf_pass_rec;

    end
  endgenerate

endmodule
