// ============================================================================
// chk_formal.sv : proof harness, checker caps, heat and safe-state entry
// ============================================================================

module chk_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire [15:0] in_malim,
    input wire        in_cut,
    input wire [ 7:0] glk_cause,
    input wire        safe_clear,
    input wire        hist_clear,
    input wire        skip_end,
    input wire        tap_valid,
    input wire [19:0] tap_angle,
    input wire        tap_bad,
    input wire [15:0] ma_min,
    input wire [15:0] ma_max,
    input wire [31:0] heat_init,
    input wire [15:0] slew_up,
    input wire [15:0] slew_down,
    input wire [31:0] power_cap,
    input wire [31:0] heat_limit,
    input wire [31:0] budget,
    input wire [15:0] fallback,
    input wire [23:0] view_period
);

  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"

  // ==========================================================================
  // Abstractions
  // ==========================================================================
  // Each task proves one group of properties by k-induction, the safe task
  // by a bounded run. chk.sby cuts the logic that a group does not read into
  // free values (the heat bound and H for caps and budget, S for caps, the
  // slew reference for budget and heat). A cut value can take any value in
  // any cycle, so it only adds behaviour. The heat tasks replace
  // mbt_chk_bound by heat_bound_free.sv, a free bound under the contract
  // that lim_bound.sby proves for the same coefficients, because its wide
  // product stalls the induction. The heat coefficients are fixed, so the
  // heat products are products with constants. The heat tasks run by
  // induction of depth 1 with k_cool = 2^-6, at K = 320 (kV 80, k_heat 4,
  // s = 8) and, in the heat300 tasks, at K = 300 (kV 100, k_heat 3, s = 4).
  // At K = 300 the solver decides no step that carries a heat product
  // across a register of the unit, so those tasks take the rounding and the
  // order of the heat products from heat_round.sby and carry the heat test
  // of the cap on delay lines.
  //
  // The limited setpoint is free in every record, so every check is
  // exercised. The register set is free and held, within what the register
  // unit validates.

  `include "heat_proof.svh"

  // register set as the register unit validates it
  always @(*) begin
    assume (view_period >= 24'd21 && view_period <= 24'd24);
    assume (ma_min <= ma_max);
    assume (fallback >= ma_min && fallback <= ma_max);
    assume ({24'd0, KV} * {16'd0, fallback} <= power_cap);
    assume ({16'd0, ma_min} * NVIEWS <= budget);
    assume ({24'd0, added(ma_min)} <= cool_at_limit);
    assume ({24'd0, added(fallback)} <= cool_at_limit);
    assume (heat_init <= heat_limit);
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // One reset in the first cycle, enable with history clear and heat load in
  // the second, then limited setpoints of any value at least MBT_CHK_II
  // cycles apart. Further history clears come while no record is in flight,
  // and a record waits eight cycles after a clear. Link causes, taps, view
  // ends and safe-state clears are free.
  reg        first_cycle = 1'b1;
  reg        second_cycle = 1'b0;
  reg  [4:0] age;
  reg  [3:0] since_load;
  reg  [3:0] since_fin;
  reg  [3:0] since_heat;
  reg  [3:0] since_init;

  wire       post = !first_cycle && !second_cycle;
  wire       in_flight = (age >= 5'd1) && (age <= MBT_CHK_LAT);
  wire       load = second_cycle || hist_clear;

  wire       chk_valid;
  wire [MBT_REC_W-1:0] chk_rec;
  wire       fin_valid;
  wire [15:0] fin_ma;
  wire       safe;
  wire [ 7:0] cause;
  wire       view_timeout;
  wire [31:0] chk_heat;

  reg load_d1;
  reg load_d2;

  always @(posedge clk) begin
    first_cycle  <= 1'b0;
    second_cycle <= first_cycle;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_d1 <= 1'b0;
      load_d2 <= 1'b0;
    end else begin
      load_d1 <= load;
      load_d2 <= load_d1;
    end
  end

  // the register set is free and held for the whole run
  wire [263:0] settings = {ma_min, ma_max, heat_init, slew_up, slew_down, power_cap, heat_limit,
                           budget, fallback, view_period};
  reg  [263:0] settings_q;

  always @(posedge clk) settings_q <= settings;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age        <= AGE_MAX;
      since_load <= 4'd0;
      since_fin  <= SINCE_MAX;
      since_heat <= SINCE_MAX;
      since_init <= SINCE_MAX;
    end else begin
      if (in_valid) age <= 5'd1;
      else if (age != AGE_MAX) age <= age + 5'd1;
      if (load) since_load <= 4'd0;
      else if (since_load != 4'd8) since_load <= since_load + 4'd1;
      if (fin_valid) since_fin <= 4'd1;
      else if (since_fin != SINCE_MAX) since_fin <= since_fin + 4'd1;
      if (second_cycle || since_fin == 4'd3) since_heat <= 4'd1;
      else if (since_heat != SINCE_MAX) since_heat <= since_heat + 4'd1;
      if (second_cycle) since_init <= 4'd1;
      else if (since_init != SINCE_MAX) since_init <= since_init + 4'd1;
    end
  end

  always @(*) begin
    if (first_cycle) assume (!rst_n);
    if (!first_cycle) assume (rst_n && settings == settings_q);
    if (in_valid) assume (post && age >= MBT_CHK_II && since_load == 4'd8);
    if (hist_clear) assume (post && !in_flight && !in_valid);
    assume ((glk_cause & 8'hC7) == 8'h00);
`ifdef SAFE_PROOF
    assume (!in_valid);
`endif
  end

  reg [MBT_REC_W-1:0] in_rec;
  reg [MBT_REC_W-1:0] tap_rec;
  always @(*) begin
    in_rec = {MBT_REC_W{1'b0}};
    in_rec[MBT_REC_MALIM_LSB+:MBT_MA_W] = in_malim;
    in_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT] = in_cut;
    tap_rec = {MBT_REC_W{1'b0}};
    tap_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W] = tap_angle;
    tap_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CRC_BAD] = tap_bad;
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  mbt_chk #(
      .RING_DEPTH(RING_DEPTH),
      .RING_AW   (RING_AW)
  ) u_chk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (1'b1),
      .mbt_reg_cfg_load       (second_cycle),
      .mbt_reg_hist_clear     (load),
      .mbt_reg_heat_init      (second_cycle),
      .mbt_reg_safe_clear     (safe_clear),
      .mbt_reg_cfg_nviews     (nviews),
      .mbt_reg_cfg_view_period(view_period),
      .mbt_reg_cfg_kv         (KV),
      .mbt_reg_cfg_ma_min     (ma_min),
      .mbt_reg_cfg_ma_max     (ma_max),
      .mbt_reg_cfg_heat_kcool (KCOOL),
      .mbt_reg_cfg_heat_kheat (KHEAT),
      .mbt_reg_cfg_heat_shift (SHIFT),
      .mbt_reg_cfg_heat_init  (heat_init),
      .mbt_reg_shd_slew_up    (slew_up),
      .mbt_reg_shd_slew_down  (slew_down),
      .mbt_reg_shd_power_cap  (power_cap),
      .mbt_reg_shd_heat_limit (heat_limit),
      .mbt_reg_shd_budget     (budget),
      .mbt_reg_shd_fallback   (fallback),
      .mbt_reg_drv_heat_recip (RECIP),
      .mbt_ing_rec_valid      (tap_valid),
      .mbt_ing_rec            (tap_rec),
      .mbt_ing_skip_end       (skip_end),
      .mbt_ing_busy           (1'b0),
      .mbt_glk_cause          (glk_cause),
      .mbt_mod_rec_valid      (1'b0),
      .mbt_lim_rec_valid      (in_valid),
      .mbt_lim_rec            (in_rec),
      .mbt_chk_rec_valid      (chk_valid),
      .mbt_chk_rec            (chk_rec),
      .mbt_chk_fin_valid      (fin_valid),
      .mbt_chk_fin_ma         (fin_ma),
      .mbt_chk_safe           (safe),
      .mbt_chk_fallback       (),
      .mbt_chk_cause          (cause),
      .mbt_chk_view_timeout   (view_timeout),
      .mbt_chk_heat           (chk_heat),
      .mbt_chk_evt_valid      (),
      .mbt_chk_evt_code       (),
      .mbt_chk_evt_seq        (),
      .mbt_chk_evt_data       ()
  );

  // ==========================================================================
  // History of the specification
  // ==========================================================================
  `include "spec_history.svh"

  // slew reference three cycles before the record enters, held with it
  reg [15:0] ref_d1;
  reg [15:0] ref_d2;
  reg [15:0] ref_d3;
  reg [15:0] ref_held;
  reg [15:0] malim_held;
  reg        cut_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_d1 <= 16'd0;
      ref_d2 <= 16'd0;
      ref_d3 <= 16'd0;
    end else begin
      ref_d1 <= ref_read;
      ref_d2 <= ref_d1;
      ref_d3 <= ref_d2;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      ref_held   <= ref_d3;
      malim_held <= in_malim;
      cut_held   <= in_cut;
    end
  end

  // The harness's own verdict on the record in flight. The window sum and
  // the heat do not change between the input and the final setpoint.
  wire [16:0] rise = {1'b0, malim_held} - {1'b0, ref_held};
  wire [16:0] fall = {1'b0, ref_held} - {1'b0, malim_held};
  wire [ 6:0] failing_held;

  assign failing_held[MBT_CHK_FAIL_MIN] = (malim_held < ma_min);
  assign failing_held[MBT_CHK_FAIL_MAX] = (malim_held > ma_max);
  assign failing_held[MBT_CHK_FAIL_POWER] = ({24'd0, KV} * {16'd0, malim_held} > power_cap);
  assign failing_held[MBT_CHK_FAIL_SLEW_UP] = (!rise[16] && rise[15:0] > slew_up);
  assign failing_held[MBT_CHK_FAIL_SLEW_DOWN] = (!cut_held && !fall[16] && fall[15:0] > slew_down);
  assign failing_held[MBT_CHK_FAIL_HEAT] =
      ({8'd0, decay(heat_model)} + added(malim_held) > {8'd0, heat_limit});
  assign failing_held[MBT_CHK_FAIL_BUDGET] =
      ({17'd0, malim_held} + {1'b0, window_sum} > {1'b0, budget});

  // The checks that each task covers
  localparam [6:0] CAPS_TESTS = (7'd1 << MBT_CHK_FAIL_MIN) | (7'd1 << MBT_CHK_FAIL_MAX) |
      (7'd1 << MBT_CHK_FAIL_POWER) | (7'd1 << MBT_CHK_FAIL_SLEW_UP) |
      (7'd1 << MBT_CHK_FAIL_SLEW_DOWN);
  localparam [6:0] BUDGET_TESTS = 7'd1 << MBT_CHK_FAIL_BUDGET;
  localparam [6:0] HEAT_TESTS = 7'd1 << MBT_CHK_FAIL_HEAT;

`ifdef CAPS_PROOF
  localparam [6:0] TESTS = CAPS_TESTS;
`elsif BUDGET_PROOF
  localparam [6:0] TESTS = BUDGET_TESTS | (7'd1 << MBT_CHK_FAIL_MIN);
`else
  localparam [6:0] TESTS = HEAT_TESTS;
`endif

  wire bad_held = (failing_held & TESTS) != 7'd0;

  // ==========================================================================
  // Properties of every final setpoint
  // ==========================================================================
  // Each task proves one group with its own invariants. The logic that a
  // group does not read is cut in the script, which only adds behaviour.
  wire safe_flag = chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE];

`ifndef SAFE_PROOF
  always @(*) begin
    if (post && fin_valid) begin
      assert (chk_valid);
      assert (chk_rec[MBT_REC_MAFIN_LSB+:MBT_MA_W] == fin_ma);
`ifdef CAPS_PROOF
      assert (fin_ma >= ma_min);
      assert (fin_ma <= ma_max);
      assert ({24'd0, KV} * {16'd0, fin_ma} <= power_cap);
      assert ({1'b0, fin_ma} <= {1'b0, ref_held} + {1'b0, slew_up});
      if (!safe_flag) assert (fin_ma == malim_held);
`endif
`ifdef BUDGET_PROOF
      assert (fin_ma >= ma_min);
      assert ({17'd0, fin_ma} + {1'b0, window_sum} <= {1'b0, budget});
`endif
`ifdef HEAT_PROOF
      `HEAT_CHECK(HEAT_TEST, {8'd0, decay(chk_heat)} + added(fin_ma) <= {8'd0, heat_limit})
`endif
      // a failing command is replaced by the safe setpoint and never leaves
      if (bad_held) `HEAT_CHECK(HEAT_TEST, safe && safe_flag)
    end
`ifdef HEAT_PROOF
    if (post) `HEAT_CHECK(HEAT_TEST, chk_heat <= heat_limit)
`endif
  end

  // ==========================================================================
  // Strengthening invariants
  // ==========================================================================
  // Records in flight against the harness counters, from the cycle after
  // reset on
  always @(*) begin
    assert (!(first_cycle && second_cycle));
    if (second_cycle) begin
      assert (age == AGE_MAX && since_load == 4'd0 && since_fin == SINCE_MAX);
      assert (!load_d1 && !load_d2);
    end
    if (!first_cycle) begin
      assert (since_load <= 4'd8 && age != 5'd0);
      assert (u_chk.mbt_chk_valid_s ==
              ((age >= 5'd1 && age <= 5'd5) ? (5'd1 << (age - 5'd1)) : 5'd0));
      assert (fin_valid == (age == MBT_CHK_LAT));
      assert (chk_valid == fin_valid);
      if (age >= 5'd1 && age <= MBT_CHK_LAT + 1) assert (since_load == 4'd8);
      if (load_d2) assert (since_load <= 4'd1);
      if (since_load == 4'd1) assert (load_d2 || second_cycle);
    end
    if (post) assert (load_d1 == (since_load == 4'd0));
  end

  // Active copies of the register set
  always @(*) begin
    if (post) begin
      assert (u_chk.mbt_chk_act_up == slew_up);
      assert (u_chk.mbt_chk_act_down == slew_down);
      assert (u_chk.mbt_chk_act_power == power_cap);
      assert (u_chk.mbt_chk_act_limit == heat_limit);
      assert (u_chk.mbt_chk_act_budget == budget);
      assert (u_chk.mbt_chk_act_fallback == fallback);
      assert (u_chk.mbt_chk_act_recip == RECIP);
    end
  end

  // The record in flight and its verdict, for the tests of the task
  wire [16:0] safe_rise = {1'b0, ref_held} + {1'b0, slew_up};
  wire [15:0] safe_slew = safe_rise[16] ? 16'hFFFF : safe_rise[15:0];
  wire [31:0] budget_rest = (budget > window_sum) ? budget - window_sum : 32'd0;
  wire [15:0] budget_cap = (|budget_rest[31:16]) ? 16'hFFFF : budget_rest[15:0];
  wire [15:0] slew_budget = (safe_slew < budget_cap) ? safe_slew : budget_cap;
  wire [15:0] partial = (fallback < slew_budget) ? fallback : slew_budget;
  localparam [6:0] EARLY_TESTS = TESTS & ~(BUDGET_TESTS | HEAT_TESTS);
  localparam [6:0] MID_TESTS = TESTS & ~HEAT_TESTS;

  always @(*) begin
    if (post) begin
      if (age >= 5'd1 && age <= MBT_CHK_LAT) begin
        assert (u_chk.mbt_chk_rec_s1[MBT_REC_MALIM_LSB+:MBT_MA_W] == malim_held);
        assert (u_chk.mbt_chk_rec_s1[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W] ==
                ({15'd0, cut_held} << MBT_FLG_CAP_CUT));
        assert (u_chk.mbt_chk_cmd_s1 == malim_held);
      end
      if (age == 5'd1) assert (u_chk.mbt_chk_power_s1 == KV * malim_held);
      if (age >= 5'd2 && age <= MBT_CHK_LAT) begin
        assert ((u_chk.mbt_chk_fail_s2 & EARLY_TESTS) == (failing_held & EARLY_TESTS));
      end
      if (age >= 5'd3 && age <= MBT_CHK_LAT) begin
        assert ((u_chk.mbt_chk_fail_s3 & MID_TESTS) == (failing_held & MID_TESTS));
      end
      if (age >= 5'd4 && age <= MBT_CHK_LAT) begin
        assert ((u_chk.mbt_chk_fail_s4 & MID_TESTS) == (failing_held & MID_TESTS));
      end
      if (age >= 5'd5 && age <= MBT_CHK_LAT) begin
        `HEAT_CHECK(HEAT_TEST, (u_chk.mbt_chk_fail_s5 & TESTS) == (failing_held & TESTS))
      end
    end
  end

`ifdef CAPS_PROOF
  // Slew reference and the safe setpoint without the state caps
  always @(*) begin
    if (!first_cycle) begin
      assert (u_chk.u_hist.mbt_chk_ref == ref_model);
      assert (u_chk.mbt_chk_ref_d1 == ref_d1);
      assert (u_chk.mbt_chk_ref_d2 == ref_d2);
      assert (u_chk.mbt_chk_ref_d3 == ref_d3);
    end
    if (post) begin
      if (age >= 5'd1 && age <= MBT_CHK_LAT) begin
        assert (u_chk.mbt_chk_rise_s1 == {1'b0, malim_held} - {1'b0, ref_held});
        assert (u_chk.mbt_chk_fall_s1 == {1'b0, ref_held} - {1'b0, malim_held});
      end
      assert (ref_model >= ma_min);
      if (since_load >= 4'd2) assert (ref_d1 >= ma_min);
      if (since_load >= 4'd3) assert (ref_d2 >= ma_min);
      if (since_load >= 4'd4) assert (ref_d3 >= ma_min);
      if (age >= 5'd1 && age <= MBT_CHK_LAT) assert (ref_held >= ma_min);

      // Without a final setpoint or a load the reference only falls, so the
      // one that the safe setpoint reads in c3 is at most ref_held.
      if (since_fin >= 4'd2 && since_load >= 4'd1) assert (ref_model == ref_d1);
      if (since_fin >= 4'd3 && since_load >= 4'd2) assert (ref_d1 <= ref_d2);
      if (since_fin >= 4'd4 && since_load >= 4'd3) assert (ref_d2 <= ref_d3);
      if (age >= 5'd1 && age <= 5'd5) assert (ref_model <= ref_held);
      if (age >= 5'd4 && age <= MBT_CHK_LAT) begin
        assert (u_chk.mbt_chk_partial_s4 <= fallback && u_chk.mbt_chk_partial_s4 <= safe_slew);
      end
      if (age >= 5'd5 && age <= MBT_CHK_LAT) begin
        assert (u_chk.mbt_chk_partial_s5 <= fallback && u_chk.mbt_chk_partial_s5 <= safe_slew);
      end
    end
  end
`endif

`ifdef BUDGET_PROOF
  // Budget window: the ring is written downwards from slot N - 2, and the
  // leaving value is fetched after each write.
  reg [4:0] slot_age;
  integer   i;

  always @(*) begin
    if (!first_cycle) begin
      assert (u_chk.u_hist.mbt_chk_fetch == ((age == MBT_CHK_LAT + 1) || load_d1));
      assert (u_chk.u_hist.mbt_chk_fetched == ((age == MBT_CHK_LAT + 2) || load_d2));
    end
    if (post) begin
      if (age >= 5'd2 && age <= MBT_CHK_LAT) begin
        assert (u_chk.mbt_chk_window_s2 == {17'd0, malim_held} + {1'b0, window_sum});
      end
      if (age >= 5'd4 && age <= MBT_CHK_LAT) assert (u_chk.mbt_chk_partial_s4 <= budget_cap);
      if (age >= 5'd5 && age <= MBT_CHK_LAT) assert (u_chk.mbt_chk_partial_s5 <= budget_cap);
      assert (u_chk.u_hist.mbt_chk_slot < SLOTS);
      assert (u_chk.u_hist.mbt_chk_written <= SLOTS);
      if (u_chk.u_hist.mbt_chk_written < SLOTS) assert (u_chk.u_hist.mbt_chk_slot + u_chk.u_hist.mbt_chk_written == SLOTS - 1);
      for (j = 0; j < SLOTS; j = j + 1) begin
        assert (recent[j*16+:16] >= ma_min);
        if (j >= u_chk.u_hist.mbt_chk_written) assert (recent[j*16+:16] == ma_min);
      end
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_age = i + SLOTS - 1 - u_chk.u_hist.mbt_chk_slot[4:0];
        if (slot_age >= SLOTS) slot_age = slot_age - SLOTS;
        if (slot_age < u_chk.u_hist.mbt_chk_written) begin
          assert (u_chk.u_hist.u_ring.g_model.mem[i] == recent[slot_age*16+:16]);
        end
      end
      assert (u_chk.u_hist.mbt_chk_sum == window_sum);
      assert ({1'b0, window_sum} + {17'd0, ma_min} <= {1'b0, budget});
      for (n = 1; n <= SLOTS; n = n + 1) begin
        assert (prefix[(n-1)*32+:32] <= 32'hFFFF * n);
        if (n == 1) assert (prefix[31:0] == {16'd0, recent[15:0]});
        else assert (prefix[(n-1)*32+:32] == prefix[(n-2)*32+:32] + {16'd0, recent[(n-1)*16+:16]});
      end
      if (!u_chk.u_hist.mbt_chk_fetch && !u_chk.u_hist.mbt_chk_fetched) begin
        assert (u_chk.u_hist.mbt_chk_leaving == recent[(SLOTS-1)*16+:16]);
      end
      if (u_chk.u_hist.mbt_chk_fetched && u_chk.u_hist.mbt_chk_written == SLOTS) begin
        assert (u_chk.u_hist.u_ring.g_model.rdata_q ==
                u_chk.u_hist.u_ring.g_model.mem[u_chk.u_hist.mbt_chk_slot[RING_AW-1:0]]);
      end
    end
  end
`endif

`ifdef HEAT_PROOF
  // ==========================================================================
  // Heat invariants
  // ==========================================================================
  // Each arithmetic step of the heat argument is stated one cycle after the
  // values it rests on, so that the induction step needs one step of
  // reasoning at a time.
  wire [31:0] headroom = (heat_limit > snap_model) ? heat_limit - snap_model : 32'd0;
  wire [63:0] headroom_scaled = {32'd0, headroom} << SHIFT;
  wire [31:0] heat_decayed = decay(heat_model);
  wire [31:0] chk_decayed = decay(chk_heat);

  wire [15:0] cap_d1 = cap_of(u_chk.u_bound.bound_d1, fsnap_model);
  wire [15:0] cap_d2 = cap_of(u_chk.u_bound.bound_d2, fsnap_model);
  wire [15:0] cap_d3 = cap_of(u_chk.u_bound.bound_d3, fsnap_model);
  wire [15:0] cap_d4 = cap_of(u_chk.u_bound.bound_d4, fsnap_model);

  // H, Psnap and fsnap
  always @(*) begin
    if (!first_cycle) begin
      `HEAT_CHECK(HEAT_STATE, chk_heat == ((since_fin >= 4'd1 && since_fin <= 4'd3) ? heat_before : heat_model))
      `HEAT_CHECK(HEAT_STATE, u_chk.u_hist.mbt_chk_snap == snap_model)
      `HEAT_CHECK(HEAT_STATE, u_chk.u_hist.mbt_chk_fsnap == fsnap_model)
      `HEAT_CHECK(HEAT_STATE, heat_model <= heat_limit)
      `HEAT_CHECK(HEAT_LEMMA, {8'd0, heat_decayed} + added(ma_min) <= {8'd0, heat_limit})
      `HEAT_CHECK(HEAT_LEMMA, {8'd0, heat_decayed} <= {8'd0, snap_model} + added(fsnap_model))
      if (since_fin >= 4'd1 && since_fin <= 4'd3) begin
        `HEAT_CHECK(HEAT_STATE, heat_before <= heat_limit)
        `HEAT_CHECK(HEAT_STATE, snap_model == decay(decay(heat_before)))
      end
    end
  end

  // Event counters against each other and the record in flight
  always @(*) begin
    if (!first_cycle) begin
      `HEAT_CHECK(HEAT_COUNT, since_heat != 4'd0 && since_fin != 4'd0)
      if (since_fin >= 4'd4 && since_fin < SINCE_MAX) `HEAT_CHECK(HEAT_COUNT, since_heat == since_fin - 4'd3)
      if (since_fin <= 4'd3) `HEAT_CHECK(HEAT_COUNT, since_heat >= 4'd13)
      if (age > MBT_CHK_LAT) begin
        `HEAT_CHECK(HEAT_COUNT, {1'b0, since_fin} == ((age - MBT_CHK_LAT > SINCE_MAX) ? SINCE_MAX : age - MBT_CHK_LAT))
      end
      if (since_init != SINCE_MAX) begin
        `HEAT_CHECK(HEAT_COUNT, since_fin == SINCE_MAX && since_heat == since_init)
        `HEAT_CHECK(HEAT_COUNT, since_load < since_init)
      end
      if (since_fin == SINCE_MAX && since_init == SINCE_MAX) `HEAT_CHECK(HEAT_COUNT, since_heat >= 4'd12)
      if (age >= 5'd1 && age <= MBT_CHK_LAT) begin
        `HEAT_CHECK(HEAT_COUNT, {1'b0, since_init} >= ((age + 5'd8 > SINCE_MAX) ? SINCE_MAX : age + 5'd8))
        `HEAT_CHECK(HEAT_COUNT, {1'b0, since_fin} >= ((age + 5'd10 > SINCE_MAX) ? SINCE_MAX : age + 5'd10))
      end
    end
  end

  // Heat of the command and of the final setpoint through the shared
  // product stages
  wire [40:0] heat_from_before = {9'd0, decay(heat_before)} + {1'b0, added(fsnap_model)};
  wire [23:0] kv_fin = KV * fsnap_model;
  wire [23:0] kv_cmd = KV * malim_held;

  always @(*) begin
    if (!first_cycle) begin
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_add_stage[0] == (since_fin == 4'd1))
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_add_stage[1] == (since_fin == 4'd2))
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_add_stage[2] == (since_fin == 4'd3))
      if (since_fin >= 4'd1 && since_fin <= 4'd3) begin
        `HEAT_CHECK(HEAT_PIPE, heat_model == ((|heat_from_before[40:32]) ? 32'hFFFF_FFFF : heat_from_before[31:0]))
      end
      if (since_fin == 4'd1) `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_kv_ma_s1 == kv_fin)
      if (since_fin == 4'd2) begin
        `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_part_hi_s2 == kv_fin[23:12] * KHEAT)
        `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_part_lo_s2 == kv_fin[11:0] * KHEAT)
      end
      if (since_fin == 4'd3) `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_added_s3 == added(fsnap_model))
      if (age == 5'd2) begin
        `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_part_hi_s2 == kv_cmd[23:12] * KHEAT)
        `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_part_lo_s2 == kv_cmd[11:0] * KHEAT)
      end
      if (age == 5'd3) `HEAT_CHECK(HEAT_PIPE, u_chk.mbt_chk_cmd_heat_s3 == added(malim_held))
      if (age >= 5'd4 && age <= MBT_CHK_LAT) begin
        `HEAT_CHECK(HEAT_PIPE, u_chk.mbt_chk_heat_after_s4 == {9'd0, chk_decayed} + {1'b0, added(malim_held)})
      end
    end
  end

  // Decay pipeline: each stage against its own input, and the input against
  // H by the cycles since H changed
  wire [31:0] decay_s1 = u_chk.u_hist.u_decay.mbt_chk_heat_s1;
  wire [31:0] decay_s2 = u_chk.u_hist.u_decay.mbt_chk_heat_s2;
  wire [31:0] low_s1 = KCOOL[15:0] * decay_s1[15:0];

  always @(*) begin
    if (!first_cycle) begin
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_kcool_seen == (second_cycle ? 32'd0 : KCOOL))
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_decay_step == ((since_heat <= 4'd7) ? (7'd1 << (since_heat - 4'd1)) : 7'd0))
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.u_decay.mbt_chk_part_top_s1 == KCOOL[31:16] * decay_s1[31:16])
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.u_decay.mbt_chk_part_cross_a_s1 == KCOOL[15:0] * decay_s1[31:16])
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.u_decay.mbt_chk_part_cross_b_s1 == KCOOL[31:16] * decay_s1[15:0])
      `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.u_decay.mbt_chk_part_low_s1 == low_s1[31:16])
      `HEAT_CHECK(HEAT_PIPE, decay_s2 - u_chk.u_hist.u_decay.mbt_chk_upper_s2 - {30'd0, u_chk.u_hist.u_decay.mbt_chk_carry_s2} ==
              decay(decay_s2))
      if (since_heat >= 4'd2) begin
        `HEAT_CHECK(HEAT_PIPE, decay_s1 == ((since_heat >= 4'd5 && since_heat <= 4'd7) ? chk_decayed : chk_heat))
      end
      if (since_heat >= 4'd3) begin
        `HEAT_CHECK(HEAT_PIPE, decay_s2 == ((since_heat >= 4'd6 && since_heat <= 4'd8) ? chk_decayed : chk_heat))
      end
      if (since_heat >= 4'd4) begin
        `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.u_decay.mbt_chk_decay_heat_s3 ==
                ((since_heat >= 4'd7 && since_heat <= 4'd9) ? decay(chk_decayed) : chk_decayed))
      end
      if (since_heat >= 4'd5) `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_decayed == chk_decayed)
      if (since_heat >= 4'd8) `HEAT_CHECK(HEAT_PIPE, u_chk.u_hist.mbt_chk_heat_decayed2 == decay(chk_decayed))
    end
  end

  // The heat of a final setpoint enters H, so the runs before HEAT_TEST take
  // the exact heat test of the cycle before as an assumption. The run of
  // HEAT_TEST proves it, and ordering by cycle, then by group, keeps the
  // argument well founded.
  reg fin_heat_passed = 1'b1;

  always @(posedge clk) begin
    fin_heat_passed <= !(post && fin_valid) ||
        ({8'd0, decay(chk_heat)} + added(fin_ma) <= {8'd0, heat_limit});
  end

  always @(*) begin
    if (`HEAT_GROUP < HEAT_TEST) assume (fin_heat_passed);
  end

  // Heat bound of the safe setpoint, from the contract to the exact heat
  // test, one step per register of the bound abstraction
  always @(*) begin
    if (!first_cycle) begin
      if (age >= 5'd1 && age <= MBT_CHK_LAT) `HEAT_CHECK(HEAT_BOUND, u_chk.mbt_chk_headroom_s1 == headroom)
      if (age == 5'd2) begin
        `HEAT_CHECK(HEAT_BOUND, cap_d1 == 16'd0 || HEAT_K * ({48'd0, cap_d1} + {48'd0, fsnap_model}) <= headroom_scaled)
      end
`ifdef HEAT_COEFFICIENTS
      if (age == 5'd3) begin
        `HEAT_CHECK(HEAT_BOUND, cap_d2 == 16'd0 || added(cap_d2) + added(fsnap_model) <= {8'd0, headroom})
      end
      if (age == 5'd4) begin
        `HEAT_CHECK(HEAT_BOUND, cap_d3 == 16'd0 || {8'd0, heat_decayed} + added(cap_d3) <= {8'd0, heat_limit})
      end
      if (age == 5'd5) begin
        `HEAT_CHECK(HEAT_BOUND, cap_d4 == 16'd0 || {8'd0, heat_decayed} + added(cap_d4) <= {8'd0, heat_limit})
      end
`endif
      if (age == 5'd5) `HEAT_CHECK(HEAT_BOUND, u_chk.mbt_chk_heat_cap == cap_d4)
    end
  end

`ifdef FREE_COEFFICIENTS
  // ==========================================================================
  // Free coefficients
  // ==========================================================================
  // As in lim_caps_formal.sv, the weaker form of the bound contract is
  // assumed on the first bound register, and the product facts of
  // heat_limb.sby on the values of one cycle.
  reg [31:0] bound_headroom;

  always @(posedge clk) bound_headroom <= u_chk.mbt_chk_headroom_s1;

  always @(*) begin
    assume (KV != 8'd0 && KHEAT != 16'd0);
    assume (cap_d1 == 16'd0 ||
            HEAT_K * ({48'd0, cap_d1} + {48'd0, fsnap_model}) <= {32'd0, bound_headroom} << SHIFT);
    assume (chk_limbs(fsnap_model));
    assume (chk_limbs(malim_held));
  end
`endif

`ifndef HEAT_COEFFICIENTS
  // ==========================================================================
  // Heat cap at K = 300 and with free coefficients
  // ==========================================================================
  // The cap of the unit is held up to the heat cap register, and the final
  // setpoint may also be the limited setpoint.
  localparam LINE_LAT = MBT_CHK_LAT;
  localparam LINE_TIED = 5;

  wire [15:0] cap_unit = (age == 5'd3) ? cap_d2 : (age == 5'd4) ? cap_d3 : cap_d4;
  wire        line_valid = fin_valid;
  wire [15:0] line_ma = fin_ma;

  `include "heat_line.svh"

  always @(*) begin
    if (!first_cycle && post && fin_valid) assume (monotone(fin_ma, malim_held));
  end
`endif
`endif
`endif

  // ==========================================================================
  // Safe-state entry
  // ==========================================================================
  // watchdog age since the last restart, a timeout restarts it too
  reg  [ 5:0] quiet;
  wire [24:0] expiry = {1'b0, view_period} + {2'b0, view_period[23:1]};
  wire        restart = tap_valid || skip_end || safe_clear || second_cycle || view_timeout;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= 6'd0;
    else if (restart) quiet <= 6'd1;
    else if (quiet != 6'd63) quiet <= quiet + 6'd1;
  end

  // backward angle on good taps
  reg  [19:0] last_angle;
  reg         have_angle;
  wire [19:0] step_angle = tap_angle - last_angle;
  wire        backward = tap_valid && !tap_bad && have_angle && step_angle[19];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_angle <= 1'b0;
      last_angle <= 20'd0;
    end else if (second_cycle) begin
      have_angle <= 1'b0;
    end else if (tap_valid && !tap_bad) begin
      have_angle <= 1'b1;
      last_angle <= tap_angle;
    end
  end

  reg past_cause;
  always @(posedge clk) past_cause <= (glk_cause != 8'd0) || backward;

  always @(*) begin
    if (!first_cycle) begin
      assert (u_chk.u_safe.mbt_chk_have_angle == have_angle);
      if (have_angle) assert (u_chk.u_safe.mbt_chk_last_angle == last_angle);
    end
  end

  always @(*) begin
    if (!rst_n) begin
      assert (safe);
    end else if (post) begin
      // link causes and backward angles, safe in the next cycle
      if (past_cause) assert (safe);
`ifdef SAFE_PROOF
      // the watchdog expires exactly at 1.5 view periods and enters safe state
      if ({19'd0, quiet} == expiry) assert (view_timeout && safe);
      if (view_timeout) assert (safe && {19'd0, quiet} == expiry);
`endif
    end
  end

endmodule
