// ============================================================================
// ecg_enable_formal.sv : proof harness, ECG enable check of the APB rules
// ============================================================================

module ecg_enable_formal (
    clk,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    enabled,
    vbusy,
    armed,
    attached,
    drained,
    commit_attach,
    evt_free,
    evt_empty,
    ecg_enable,
    ecg_tol,
    ecg_refract,
    ecg_loss
);

  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  `include "mbt_ecg_defs.vh"

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle, the present static values too.
  input wire clk;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [MBT_REG_AW-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire enabled;
  input wire vbusy;
  input wire armed;
  input wire attached;
  input wire drained;
  input wire commit_attach;
  input wire evt_free;
  input wire evt_empty;
  input wire ecg_enable;
  input wire [MBT_ECG_TOL_W-1:0] ecg_tol;
  input wire [MBT_ECG_TIME_W-1:0] ecg_refract;
  input wire [MBT_ECG_TIME_W-1:0] ecg_loss;

  reg  first_cycle = 1'b1;
  wire rst_n = !first_cycle;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ==========================================================================
  // APB rules
  // ==========================================================================
  wire                    refused;
  wire [MBT_EVT_DATA_W-1:0] refusal;
  wire                    we;
  wire [MBT_REG_WA_W-1:0] waddr;

  mbt_reg_apb u_apb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_psel               (psel),
      .mbt_penable            (penable),
      .mbt_pwrite             (pwrite),
      .mbt_paddr              (paddr),
      .mbt_pwdata             (pwdata),
      .mbt_pstrb              (pstrb),
      .mbt_prdata             (),
      .mbt_pready             (),
      .mbt_pslverr            (),
      .mbt_reg_enabled        (enabled),
      .mbt_reg_vbusy          (vbusy),
      .mbt_reg_armed          (armed),
      .mbt_reg_attached       (attached),
      .mbt_reg_drained        (drained),
      .mbt_reg_ecg_enable     (ecg_enable),
      .mbt_reg_ecg_tol        (ecg_tol),
      .mbt_reg_ecg_refract    (ecg_refract),
      .mbt_reg_ecg_loss       (ecg_loss),
      .mbt_reg_commit_attach  (commit_attach),
      .mbt_reg_apb_evt_free   (evt_free),
      .mbt_reg_rdata          (32'd0),
      .mbt_reg_evt_empty      (evt_empty),
      .mbt_ing_gtab_rdata     ({MBT_GTAB_W{1'b0}}),
      .mbt_zrf_ztab_rdata     ({MBT_ZTAB_W{1'b0}}),
      .mbt_reg_we             (we),
      .mbt_reg_waddr          (waddr),
      .mbt_reg_wdata          (),
      .mbt_reg_cmd            (),
      .mbt_reg_evt_pop        (),
      .mbt_reg_apb_evt_push   (refused),
      .mbt_reg_apb_evt_data   (refusal),
      .mbt_reg_gtab_req       (),
      .mbt_reg_gtab_we        (),
      .mbt_reg_gtab_addr      (),
      .mbt_reg_gtab_wdata     (),
      .mbt_reg_ztab_req       (),
      .mbt_reg_ztab_we        (),
      .mbt_reg_ztab_addr      (),
      .mbt_reg_ztab_wdata     ()
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The rules written again from the register section: a decided write of
  // ECG_CTRL with bit 0 set, past the strobe and static rules, is refused
  // with code 7 exactly when a static value is invalid, and with code 6
  // while the ECG enable is on.
  wire [2:0] code = refusal[MBT_APBREF_CODE_LSB+:MBT_APBREF_W];
  wire [9:0] word = paddr[11:2];
  wire decided = u_apb.mbt_reg_decide;
  wire static_free = !enabled && !vbusy && drained && !attached;
  wire static_write = decided && pwrite && (paddr[15:12] == 4'h0) && (pstrb == 4'hF) && static_free;
  wire ctrl_write = static_write && (word == 10'h060);
  wire limit_write = static_write && ((word == 10'h061) || (word == 10'h062) || (word == 10'h063));
  wire invalid = (ecg_tol == 17'd0) || (ecg_tol >= 17'h10000) || (ecg_refract < 32'd64) ||
      (ecg_refract >= ecg_loss);

  always @(posedge clk) begin
    if (rst_n) begin
      // every invalid static value is refused, every valid one is taken
      if (ctrl_write && pwdata[0] && !ecg_enable) begin
        assert (refused == invalid);
        if (invalid) assert (code == MBT_APBREF_ECG_INVALID);
        else assert (we && (waddr == MBT_RA_ECG_CTRL));
      end

      // nothing that would change the values in use while the ECG enable is on
      if ((ctrl_write && pwdata[0] || limit_write) && ecg_enable) begin
        assert (refused && (code == MBT_APBREF_ECG_LOCKED));
      end

      // turning the ECG enable off is never refused by the ECG rules
      if (ctrl_write && !pwdata[0]) assert (!refused && we);

      // the static values are written only with the ECG enable off
      if (limit_write && !ecg_enable) assert (!refused && we);

      // code 7 only for an ECG enable, code 6 only for the four statics
      if (refused && (code == MBT_APBREF_ECG_INVALID)) assert (ctrl_write && pwdata[0] && !ecg_enable);
      if (refused && (code == MBT_APBREF_ECG_LOCKED)) assert (ecg_enable && (ctrl_write || limit_write));
    end
  end

endmodule
