// ============================================================================
// safe_setpoint_formal.sv : proof harness, slew and safe setpoint across safe state
// ============================================================================

module safe_setpoint_formal (
    input wire        clk,
    input wire        in_valid,
    input wire [15:0] in_request,
    input wire        in_cut,
    input wire        in_commit,
    input wire        enable,
    input wire        cfg_load,
    input wire        hist_clear,
    input wire        safe_clear,
    input wire [ 7:0] glk_cause,
    input wire        tap_valid,
    input wire [19:0] tap_angle,
    input wire        tap_bad,
    input wire        skip_end,
    input wire        ing_busy,
    input wire [15:0] ma_min,
    input wire [15:0] ma_max,
    input wire [ 7:0] kv,
    input wire [23:0] view_period,
    input wire [15:0] slew_up,
    input wire [15:0] slew_down,
    input wire [31:0] power_cap,
    input wire [31:0] heat_limit,
    input wire [31:0] budget,
    input wire [15:0] fallback,
    input wire [15:0] pcap_ma,
    input wire [47:0] heat_recip
);

  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"

  localparam NVIEWS = 16;
  localparam RING_DEPTH = 16;
  localparam RING_AW = 4;
  localparam FIN_AT = MBT_LIM_LAT + MBT_CHK_LAT;
  localparam LOOP_AT = MBT_LIM_LOOP_STAGE;
  localparam AGE_MAX = 31;
  localparam [7:0] LINK_CAUSES = (8'd1 << MBT_CAUSE_READBACK) | (8'd1 << MBT_CAUSE_ACK) |
      (8'd1 << MBT_CAUSE_OVERFLOW);

  // ==========================================================================
  // Abstractions
  // ==========================================================================
  // safe_setpoint.sby cuts the heat bound and S of both units and the
  // checker's heat after the command into free values, so every cap, budget
  // and heat verdict of the checker can fail in any record and the state
  // caps of the limiter take any value. The properties rest only on the
  // slew references, the active copies and the safe state, which are kept
  // whole.

  // ==========================================================================
  // Environment
  // ==========================================================================
  // One reset in the first cycle, enable with history clear and load in the
  // second. The link's causes, angle taps, view ends, busy, enable and
  // safe-state clears are free in every cycle. Records come at least
  // MBT_LIM_II cycles apart and may carry a commit. Loads and history clears
  // come only with no record in flight, because the register unit waits for
  // the drain, and a record waits eight cycles after them.
  reg        first_cycle = 1'b1;
  reg        second_cycle = 1'b0;
  wire       rst_n = !first_cycle;
  wire       post = !first_cycle && !second_cycle;
  wire       load = second_cycle || cfg_load;
  wire       clear = second_cycle || hist_clear;

  reg  [4:0] age;
  reg  [3:0] since_load;
  reg        commit_held;
  wire       in_flight = (age >= 5'd1) && (age <= FIN_AT);

  always @(posedge clk) begin
    first_cycle  <= 1'b0;
    second_cycle <= first_cycle;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age         <= AGE_MAX;
      since_load  <= 4'd0;
      commit_held <= 1'b0;
    end else begin
      if (in_valid) age <= 5'd1;
      else if (age != AGE_MAX) age <= age + 5'd1;
      if (in_valid) commit_held <= in_commit;
      if (load || clear) since_load <= 4'd0;
      else if (since_load != 4'd8) since_load <= since_load + 4'd1;
    end
  end

  // static fields held for the whole run
  wire [71:0] statics = {ma_min, ma_max, kv, view_period};
  reg  [71:0] statics_q;

  always @(posedge clk) statics_q <= statics;

  // The shadow set is free, but held while a commit record carries it from
  // the limiter's input to the checker's input, where the last copy loads.
  wire [255:0] shadow = {slew_up, slew_down, power_cap, heat_limit, budget, fallback, pcap_ma,
                         heat_recip};
  reg  [255:0] shadow_q;
  wire         commit_travel = commit_held && (age >= 5'd1) && (age <= MBT_LIM_LAT);

  always @(posedge clk) shadow_q <= shadow;

  always @(*) begin
    if (!first_cycle) assume (statics == statics_q);
    if (commit_travel) assume (shadow == shadow_q);
    if (in_valid) assume (post && age >= MBT_LIM_II && since_load == 4'd8);
    if (cfg_load || hist_clear) assume (post && !in_flight && !in_valid);
    assume (view_period >= MBT_MIN_BEATS);
    assume ((glk_cause & LINK_CAUSES) == glk_cause);

    // register set as the register unit validates it
    assume (ma_min <= ma_max);
    assume (ma_min <= pcap_ma);
    assume (fallback >= ma_min && fallback <= ma_max);
    assume ({24'd0, kv} * {16'd0, fallback} <= power_cap);
  end

  reg [MBT_REC_W-1:0] in_rec;
  reg [MBT_REC_W-1:0] tap_rec;

  always @(*) begin
    in_rec = {MBT_REC_W{1'b0}};
    in_rec[MBT_REC_MAREQ_LSB+:MBT_MA_W] = in_request;
    in_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT] = in_cut;
    in_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT] = in_commit;
    tap_rec = {MBT_REC_W{1'b0}};
    tap_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W] = tap_angle;
    tap_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CRC_BAD] = tap_bad;
  end

  // ==========================================================================
  // Limiter and checker, connected as in mbt_top
  // ==========================================================================
  wire                   lim_valid;
  wire [  MBT_REC_W-1:0] lim_rec;
  wire                   chk_valid;
  wire [  MBT_REC_W-1:0] chk_rec;
  wire                   fin_valid;
  wire [   MBT_MA_W-1:0] fin_ma;
  wire                   safe;
  wire [MBT_CAUSE_W-1:0] cause;
  wire                   view_timeout;

  mbt_lim #(
      .RING_DEPTH(RING_DEPTH),
      .RING_AW   (RING_AW)
  ) u_lim (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (enable),
      .mbt_reg_cfg_load       (load),
      .mbt_reg_hist_clear     (clear),
      .mbt_reg_heat_init      (second_cycle),
      .mbt_reg_cfg_nviews     (NVIEWS[MBT_NVIEWS_W-1:0]),
      .mbt_reg_cfg_view_period(view_period),
      .mbt_reg_cfg_kv         (kv),
      .mbt_reg_cfg_ma_min     (ma_min),
      .mbt_reg_cfg_ma_max     (ma_max),
      .mbt_reg_cfg_heat_kcool (32'h0400_0000),
      .mbt_reg_cfg_heat_kheat (16'd3),
      .mbt_reg_cfg_heat_shift (6'd4),
      .mbt_reg_cfg_heat_init  (32'd0),
      .mbt_reg_shd_slew_up    (slew_up),
      .mbt_reg_shd_slew_down  (slew_down),
      .mbt_reg_shd_heat_limit (heat_limit),
      .mbt_reg_shd_budget     (budget),
      .mbt_reg_shd_fallback   (fallback),
      .mbt_reg_drv_pcap_ma    (pcap_ma),
      .mbt_reg_drv_heat_recip (heat_recip),
      .mbt_chk_safe           (safe),
      .mbt_chk_fin_valid      (fin_valid),
      .mbt_chk_fin_ma         (fin_ma),
      .mbt_mod_rec_valid      (in_valid),
      .mbt_mod_rec            (in_rec),
      .mbt_lim_rec_valid      (lim_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_lim_heat           (),
      .mbt_lim_evt_valid      (),
      .mbt_lim_evt_code       (),
      .mbt_lim_evt_seq        (),
      .mbt_lim_evt_data       ()
  );

  mbt_chk #(
      .RING_DEPTH(RING_DEPTH),
      .RING_AW   (RING_AW)
  ) u_chk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (enable),
      .mbt_reg_cfg_load       (load),
      .mbt_reg_hist_clear     (clear),
      .mbt_reg_heat_init      (second_cycle),
      .mbt_reg_safe_clear     (safe_clear),
      .mbt_reg_cfg_nviews     (NVIEWS[MBT_NVIEWS_W-1:0]),
      .mbt_reg_cfg_view_period(view_period),
      .mbt_reg_cfg_kv         (kv),
      .mbt_reg_cfg_ma_min     (ma_min),
      .mbt_reg_cfg_ma_max     (ma_max),
      .mbt_reg_cfg_heat_kcool (32'h0400_0000),
      .mbt_reg_cfg_heat_kheat (16'd3),
      .mbt_reg_cfg_heat_shift (6'd4),
      .mbt_reg_cfg_heat_init  (32'd0),
      .mbt_reg_shd_slew_up    (slew_up),
      .mbt_reg_shd_slew_down  (slew_down),
      .mbt_reg_shd_power_cap  (power_cap),
      .mbt_reg_shd_heat_limit (heat_limit),
      .mbt_reg_shd_budget     (budget),
      .mbt_reg_shd_fallback   (fallback),
      .mbt_reg_drv_heat_recip (heat_recip),
      .mbt_ing_rec_valid      (tap_valid),
      .mbt_ing_rec            (tap_rec),
      .mbt_ing_skip_end       (skip_end),
      .mbt_ing_busy           (ing_busy),
      .mbt_glk_cause          (glk_cause),
      .mbt_mod_rec_valid      (in_valid),
      .mbt_lim_rec_valid      (lim_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_chk_rec_valid      (chk_valid),
      .mbt_chk_rec            (chk_rec),
      .mbt_chk_fin_valid      (fin_valid),
      .mbt_chk_fin_ma         (fin_ma),
      .mbt_chk_safe           (safe),
      .mbt_chk_cause          (cause),
      .mbt_chk_view_timeout   (view_timeout),
      .mbt_chk_heat           (),
      .mbt_chk_evt_valid      (),
      .mbt_chk_evt_code       (),
      .mbt_chk_evt_seq        (),
      .mbt_chk_evt_data       ()
  );

  // ==========================================================================
  // Sets in force
  // ==========================================================================
  // A record is limited and checked with the up slew of its own set, the new
  // set for a commit record. The fallback in force changes at a load and in
  // the cycle in which a commit record enters the checker.
  reg  [15:0] up_model;
  reg  [15:0] up_checker;
  reg  [15:0] up_record;
  reg  [15:0] fb_model;
  wire        commit_enter = commit_held && (age == MBT_LIM_LAT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_model   <= 16'd0;
      up_checker <= 16'd0;
      fb_model   <= 16'd0;
    end else begin
      if (load || (in_valid && in_commit)) up_model <= slew_up;
      if (load || commit_enter) up_checker <= slew_up;
      if (load || commit_enter) fb_model <= fallback;
    end
  end

  always @(posedge clk) begin
    if (in_valid) up_record <= in_commit ? slew_up : up_model;
  end

  // ==========================================================================
  // Slew reference of the specification
  // ==========================================================================
  // ref_model is the previous final setpoint, min after a history clear, and
  // lowered to the fallback in every safe cycle. ref_read is what a record
  // reads in this cycle, already lowered when safe state is high.
  reg  [15:0] ref_model;
  wire [15:0] ref_low = (ref_model < fb_model) ? ref_model : fb_model;
  wire [15:0] ref_read = safe ? ref_low : ref_model;
  wire [15:0] fin_low = (fin_ma < fb_model) ? fin_ma : fb_model;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_model <= 16'd0;
    else if (clear) ref_model <= ma_min;
    else if (fin_valid) ref_model <= safe ? fin_low : fin_ma;
    else if (safe) ref_model <= ref_low;
  end

  // previous final setpoint, forgotten at a history clear
  reg        prev_valid;
  reg [15:0] prev_fin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_fin   <= 16'd0;
    end else if (clear) begin
      prev_valid <= 1'b0;
    end else if (fin_valid) begin
      prev_valid <= 1'b1;
      prev_fin   <= fin_ma;
    end
  end

  // ==========================================================================
  // Safe state seen by the record in flight
  // ==========================================================================
  // From the loop stage s5 to the cycle before the record leaves. The
  // leaving cycle itself is added where the property reads it.
  reg        seen;
  reg [15:0] malim_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen <= 1'b0;
    else if (age == LOOP_AT) seen <= safe;
    else if (age > LOOP_AT && age < FIN_AT) seen <= seen || safe;
  end

  always @(posedge clk) begin
    if (lim_valid) malim_held <= lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W];
  end

  // ==========================================================================
  // Properties of every final setpoint
  // ==========================================================================
  wire safe_flag = chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE];
  wire seen_all = seen || safe;

  always @(*) begin
    if (post && fin_valid) begin
      assert (chk_valid);
      assert (chk_rec[MBT_REC_MAFIN_LSB+:MBT_MA_W] == fin_ma);

      // upward slew against the reference in force and the record's own set
      assert ({1'b0, fin_ma} <= {1'b0, ref_read} + {1'b0, up_record});
      if (prev_valid) assert ({1'b0, fin_ma} <= {1'b0, prev_fin} + {1'b0, up_record});

      // a record that saw safe state leaves as a safe record
      if (seen_all) assert (fin_ma <= fb_model && safe_flag);
      if (!seen_all) assert (!safe_flag && fin_ma == malim_held);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Pipeline registers are rewritten within one record, which the depth of
  // the run covers. The state that lives longer is tied to the models.
  always @(*) begin
    if (post) begin
      assert (since_load <= 4'd8 && age != 5'd0);
      assert (lim_valid == (age == MBT_LIM_LAT));
      assert (fin_valid == (age == FIN_AT));
      if (in_flight) assert (since_load == 4'd8);

      assert (u_lim.u_hist.mbt_lim_ref == ref_model);
      assert (u_chk.u_hist.mbt_chk_ref == ref_model);
      assert (ref_model >= ma_min);
      if (prev_valid) assert (ref_model <= prev_fin);
      else assert (ref_model == ma_min);
      assert (fb_model >= ma_min && fb_model <= ma_max);
      assert (u_lim.mbt_lim_act_fallback == fb_model);
      assert (u_chk.mbt_chk_act_fallback == fb_model);
      assert (u_lim.mbt_lim_act_up == up_model);
      assert (u_chk.mbt_chk_act_up == up_checker);
      if (in_flight) assert (up_record == up_model);
      if (!commit_travel) assert (up_checker == up_model);
      if (age > MBT_LIM_LAT && age <= FIN_AT) assert (up_checker == up_record);
    end
  end

endmodule
