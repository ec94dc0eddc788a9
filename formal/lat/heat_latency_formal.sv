// ============================================================================
// heat_latency_formal.sv : proof harness, record to heat update
// ============================================================================

module heat_latency_formal (
    clk,
    in_valid,
    in_rec,
    heat_init,
    kcool,
    free
);

  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"
  `include "mbt_reg_defs.vh"

  // The register unit reads the heat MBT_STAT_HEAT_TAP cycles after the
  // checker's record, the cycle after the add stage.
  localparam FREE_W   = 512;
  localparam GAP      = MBT_LIM_II;
  localparam LIM_LAT  = MBT_LIM_LAT;
  localparam CHK_LAT  = MBT_CHK_LAT;
  localparam ADD_LAT  = MBT_STAT_HEAT_TAP - 1;
  localparam PATH_LAT = LIM_LAT + CHK_LAT + ADD_LAT;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Limiter and checker are connected as in mbt_top. Records enter the
  // limiter GAP cycles apart or more. Every other input is free, except the
  // heat load and k_cool, which the register unit changes only while no
  // record is in flight.
  input wire clk;
  input wire in_valid;
  input wire [MBT_REC_W-1:0] in_rec;
  input wire heat_init;
  input wire [31:0] kcool;
  input wire [FREE_W-1:0] free;

  reg                first_cycle = 1'b1;
  wire               rst_n = !first_cycle;
  reg  [ PATH_LAT:1] delay_valid;
  reg  [       31:0] kcool_seen;
  wire               in_flight = in_valid || (|delay_valid);

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= {PATH_LAT{1'b0}};
      kcool_seen  <= 32'd0;
    end else begin
      kcool_seen  <= kcool;
      delay_valid <= {delay_valid[PATH_LAT-1:1], in_valid};
    end
  end

  always @(*) begin
    if (in_flight) assume (!heat_init);
    if (rst_n && in_flight) assume (kcool == kcool_seen);
  end

  record_spacing #(
      .GAP       (GAP),
      .DEPTH     (PATH_LAT),
      .INVARIANTS(1)
  ) u_spacing (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .delay_valid(delay_valid)
  );

  // ==========================================================================
  // Limiter and checker
  // ==========================================================================
  // RAM read data and every data and configuration input are free, so the
  // result holds for every stored value and operand.
  wire                      lim_rec_valid;
  wire [     MBT_REC_W-1:0] lim_rec;
  wire [    MBT_HEAT_W-1:0] lim_heat;
  wire                      lim_evt_valid;
  wire [MBT_EVT_CODE_W-1:0] lim_evt_code;
  wire [     MBT_SEQ_W-1:0] lim_evt_seq;
  wire [MBT_EVT_DATA_W-1:0] lim_evt_data;
  wire                      chk_rec_valid;
  wire [     MBT_REC_W-1:0] chk_rec;
  wire                      chk_fin_valid;
  wire [      MBT_MA_W-1:0] chk_fin_ma;
  wire                      chk_safe;
  wire [   MBT_CAUSE_W-1:0] chk_cause;
  wire                      chk_timeout;
  wire [    MBT_HEAT_W-1:0] chk_heat;
  wire                      chk_evt_valid;
  wire [MBT_EVT_CODE_W-1:0] chk_evt_code;
  wire [     MBT_SEQ_W-1:0] chk_evt_seq;
  wire [MBT_EVT_DATA_W-1:0] chk_evt_data;

  mbt_lim #(
      .RING_DEPTH(16),
      .RING_AW   (4)
  ) u_lim (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (free[0]),
      .mbt_reg_cfg_load       (free[1]),
      .mbt_reg_hist_clear     (free[2]),
      .mbt_reg_heat_init      (heat_init),
      .mbt_reg_cfg_nviews     (free[MBT_NVIEWS_W+15:16]),
      .mbt_reg_cfg_view_period(free[MBT_PERIOD_W+31:32]),
      .mbt_reg_cfg_kv         (free[MBT_KV_W+63:64]),
      .mbt_reg_cfg_ma_min     (free[MBT_MA_W+79:80]),
      .mbt_reg_cfg_ma_max     (free[MBT_MA_W+95:96]),
      .mbt_reg_cfg_heat_kcool (kcool),
      .mbt_reg_cfg_heat_kheat (free[143:128]),
      .mbt_reg_cfg_heat_shift (free[149:144]),
      .mbt_reg_cfg_heat_init  (free[MBT_HEAT_W+159:160]),
      .mbt_reg_shd_slew_up    (free[MBT_MA_W+191:192]),
      .mbt_reg_shd_slew_down  (free[MBT_MA_W+207:208]),
      .mbt_reg_shd_heat_limit (free[MBT_HEAT_W+223:224]),
      .mbt_reg_shd_budget     (free[MBT_BUDGET_W+255:256]),
      .mbt_reg_shd_fallback   (free[MBT_MA_W+287:288]),
      .mbt_reg_drv_pcap_ma    (free[MBT_MA_W+303:304]),
      .mbt_reg_drv_heat_recip (free[MBT_HEAT_RECIP_W+319:320]),
      .mbt_chk_safe           (chk_safe),
      .mbt_chk_fin_valid      (chk_fin_valid),
      .mbt_chk_fin_ma         (chk_fin_ma),
      .mbt_mod_rec_valid      (in_valid),
      .mbt_mod_rec            (in_rec),
      .mbt_lim_rec_valid      (lim_rec_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_lim_heat           (lim_heat),
      .mbt_lim_evt_valid      (lim_evt_valid),
      .mbt_lim_evt_code       (lim_evt_code),
      .mbt_lim_evt_seq        (lim_evt_seq),
      .mbt_lim_evt_data       (lim_evt_data)
  );

  mbt_chk #(
      .RING_DEPTH(16),
      .RING_AW   (4)
  ) u_chk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (free[0]),
      .mbt_reg_cfg_load       (free[1]),
      .mbt_reg_hist_clear     (free[2]),
      .mbt_reg_heat_init      (heat_init),
      .mbt_reg_safe_clear     (free[4]),
      .mbt_reg_cfg_nviews     (free[MBT_NVIEWS_W+15:16]),
      .mbt_reg_cfg_view_period(free[MBT_PERIOD_W+31:32]),
      .mbt_reg_cfg_kv         (free[MBT_KV_W+63:64]),
      .mbt_reg_cfg_ma_min     (free[MBT_MA_W+79:80]),
      .mbt_reg_cfg_ma_max     (free[MBT_MA_W+95:96]),
      .mbt_reg_cfg_heat_kcool (kcool),
      .mbt_reg_cfg_heat_kheat (free[143:128]),
      .mbt_reg_cfg_heat_shift (free[149:144]),
      .mbt_reg_cfg_heat_init  (free[MBT_HEAT_W+159:160]),
      .mbt_reg_shd_slew_up    (free[MBT_MA_W+191:192]),
      .mbt_reg_shd_slew_down  (free[MBT_MA_W+207:208]),
      .mbt_reg_shd_power_cap  (free[MBT_POWER_W+351:352]),
      .mbt_reg_shd_heat_limit (free[MBT_HEAT_W+223:224]),
      .mbt_reg_shd_budget     (free[MBT_BUDGET_W+255:256]),
      .mbt_reg_shd_fallback   (free[MBT_MA_W+287:288]),
      .mbt_reg_drv_heat_recip (free[MBT_HEAT_RECIP_W+319:320]),
      .mbt_ing_rec_valid      (free[5]),
      .mbt_ing_rec            ({(MBT_REC_W / 8) {free[391:384]}}),
      .mbt_ing_skip_end       (free[6]),
      .mbt_ing_busy           (free[7]),
      .mbt_glk_cause          (free[407:400]),
      .mbt_mod_rec_valid      (in_valid),
      .mbt_lim_rec_valid      (lim_rec_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_chk_rec_valid      (chk_rec_valid),
      .mbt_chk_rec            (chk_rec),
      .mbt_chk_fin_valid      (chk_fin_valid),
      .mbt_chk_fin_ma         (chk_fin_ma),
      .mbt_chk_safe           (chk_safe),
      .mbt_chk_fallback       (),
      .mbt_chk_cause          (chk_cause),
      .mbt_chk_view_timeout   (chk_timeout),
      .mbt_chk_heat           (chk_heat),
      .mbt_chk_evt_valid      (chk_evt_valid),
      .mbt_chk_evt_code       (chk_evt_code),
      .mbt_chk_evt_seq        (chk_evt_seq),
      .mbt_chk_evt_data       (chk_evt_data)
  );

  // ==========================================================================
  // Heat update
  // ==========================================================================
  // The final setpoint leaves with the record, and both heat registers take
  // its heat in the add stage, ADD_LAT cycles after it. The add stage is
  // the write enable of H and no heat load can meet it. The add uses the
  // decay of the present H, so a record raises H by its own heat at most.
  wire                  lim_add = u_lim.u_hist.mbt_lim_add_s3;
  wire                  chk_add = u_chk.u_hist.mbt_chk_add_stage[2];

  always @(posedge clk) begin
    if (rst_n) begin
      assert (lim_rec_valid == delay_valid[LIM_LAT]);
      assert (chk_rec_valid == delay_valid[LIM_LAT+CHK_LAT]);
      assert (chk_fin_valid == chk_rec_valid);
      assert (lim_add == delay_valid[PATH_LAT]);
      assert (chk_add == delay_valid[PATH_LAT]);

      // the checker forms the heat of the final setpoint, not of a command
      if (chk_fin_valid) assert (!lim_rec_valid);

      // decay(H) is formed from the present H and k_cool
      assert (u_lim.u_hist.mbt_lim_decay_kcool == kcool_seen);
      assert (u_chk.u_hist.mbt_chk_kcool_seen == kcool_seen);
      if (lim_add) begin
        assert (u_lim.u_hist.mbt_lim_decay_count > 3'd3);
        assert (u_lim.u_hist.mbt_lim_decay_kcool == kcool);
      end
      if (chk_add) begin
        assert (u_chk.u_hist.mbt_chk_decay_step[3:0] == 4'd0);
        assert (u_chk.u_hist.mbt_chk_kcool_seen == kcool);
      end
    end
  end

  // Both heat ports carry the new H from the cycle after the add stage. The
  // expected value is the saturated sum of decay(H) and the record's heat,
  // taken in the add cycle.
  localparam AHEAT_W = MBT_LIM_AHEAT_W;

  wire [AHEAT_W:0] lim_sum = {{(AHEAT_W - MBT_HEAT_W + 1) {1'b0}}, u_lim.u_hist.mbt_lim_heat_decayed} +
                             {1'b0, u_lim.u_hist.mbt_lim_add_heat_s3};
  wire [AHEAT_W:0] chk_sum = {{(AHEAT_W - MBT_HEAT_W + 1) {1'b0}}, u_chk.u_hist.mbt_chk_decayed} +
                             {1'b0, u_chk.u_hist.mbt_chk_added_s3};
  wire             lim_sat = |lim_sum[AHEAT_W:MBT_HEAT_W];
  wire             chk_sat = |chk_sum[AHEAT_W:MBT_HEAT_W];

  reg                  lim_add_seen;
  reg                  chk_add_seen;
  reg [MBT_HEAT_W-1:0] lim_heat_next;
  reg [MBT_HEAT_W-1:0] chk_heat_next;
  reg [MBT_HEAT_W-1:0] lim_heat_before;
  reg [MBT_HEAT_W-1:0] chk_heat_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lim_add_seen    <= 1'b0;
      chk_add_seen    <= 1'b0;
      lim_heat_next   <= {MBT_HEAT_W{1'b0}};
      chk_heat_next   <= {MBT_HEAT_W{1'b0}};
      lim_heat_before <= {MBT_HEAT_W{1'b0}};
      chk_heat_before <= {MBT_HEAT_W{1'b0}};
    end else begin
      lim_add_seen    <= lim_add;
      chk_add_seen    <= chk_add;
      lim_heat_next   <= lim_sat ? {MBT_HEAT_W{1'b1}} : lim_sum[MBT_HEAT_W-1:0];
      chk_heat_next   <= chk_sat ? {MBT_HEAT_W{1'b1}} : chk_sum[MBT_HEAT_W-1:0];
      lim_heat_before <= lim_heat;
      chk_heat_before <= chk_heat;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (lim_add_seen) assert (lim_heat == lim_heat_next);
      if (chk_add_seen) assert (chk_heat == chk_heat_next);
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  // A record raises both heat ports PATH_LAT + 1 cycles after it entered
  // the limiter, and a second record at the closest spacing does the same.
  always @(posedge clk) begin
    if (rst_n) begin
      cover (lim_add_seen && chk_add_seen && (lim_heat > lim_heat_before) &&
             (chk_heat > chk_heat_before));
    end
  end

  spacing_cover #(
      .GAP(GAP)
  ) u_add_spacing (
      .clk  (clk),
      .rst_n(rst_n),
      .pulse(lim_add)
  );

endmodule
