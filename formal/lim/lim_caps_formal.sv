// ============================================================================
// lim_caps_formal.sv : proof harness, limiter cap, budget and heat invariants
// ============================================================================

module lim_caps_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire [15:0] in_request,
    input wire        in_cut,
    input wire [15:0] fin_ma,
    input wire        safe,
    input wire        hist_clear,
    input wire [15:0] ma_min,
    input wire [15:0] ma_max,
    input wire [31:0] heat_init,
    input wire [15:0] slew_up,
    input wire [15:0] slew_down,
    input wire [31:0] heat_limit,
    input wire [31:0] budget,
    input wire [15:0] fallback,
    input wire [15:0] pcap_ma
);

  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"

  // ==========================================================================
  // Abstractions
  // ==========================================================================
  // Each task proves one group of properties by k-induction. lim_caps.sby
  // cuts the logic that a group does not read into free values (the heat
  // bound for caps and budget, S for caps, the slew reference for budget and
  // heat). A cut value can take any value in any cycle, so it only adds
  // behaviour. The heat tasks replace mbt_lim_bound by heat_bound_free.sv,
  // a free bound under the contract that lim_bound.sby proves for the same
  // coefficients, because the 80-bit product stalls the induction. The heat
  // coefficients are fixed, so the heat products are products with
  // constants. The heat tasks run by induction of depth 1 with k_cool =
  // 2^-6, at K = 320 (kV 80, k_heat 4, s = 8) and, in the heat300 tasks, at
  // K = 300 (kV 100, k_heat 3, s = 4). At K = 300 the solver decides no
  // step that carries a heat product across a register of the unit, so
  // those tasks take the rounding and the order of the heat products from
  // heat_round.sby and carry the heat test of the cap on delay lines.
  //
  // The final setpoint comes from a checker stand-in. Its value is free
  // within the caps that chk.sby proves for every final setpoint (at least
  // min, within the budget of its own window) and, in the heat tasks, within
  // the heat limit, which the heat tasks of chk.sby prove.

  localparam FIN_AT = MBT_LIM_LAT + MBT_CHK_LAT;

  `include "heat_proof.svh"

  // register set as the register unit validates it
  always @(*) begin
    assume (ma_min <= ma_max);
    assume (ma_min <= pcap_ma);
    assume (fallback >= ma_min && fallback <= ma_max);
    assume ({16'd0, ma_min} * NVIEWS <= budget);
`ifdef HEAT_PROOF
    assume ({24'd0, added(ma_min)} <= cool_at_limit);
    assume ({24'd0, added(fallback)} <= cool_at_limit);
    assume (heat_init <= heat_limit);
`endif
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // One reset in the first cycle, enable with history clear and heat load in
  // the second, then records at least MBT_LIM_II cycles apart. The final
  // setpoint of each record returns MBT_CHK_LAT cycles after the limiter
  // output. Its value is free within the caps that the checker proof
  // establishes for it. Further history clears come while no record is in
  // flight, and a record waits eight cycles after a clear.
  reg        first_cycle = 1'b1;
  reg        second_cycle = 1'b0;
  reg  [4:0] age;
  reg  [3:0] since_load;
  reg  [3:0] since_fin;
  reg  [3:0] since_heat;
  reg  [3:0] since_init;

  wire       post = !first_cycle && !second_cycle;
  wire       fin_valid = (age == FIN_AT);
  wire       in_flight = (age >= 5'd1) && (age <= FIN_AT);
  wire       load = second_cycle || hist_clear;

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
  wire [207:0] settings = {ma_min, ma_max, heat_init, slew_up, slew_down, heat_limit, budget,
                           fallback, pcap_ma};
  reg  [207:0] settings_q;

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
    if (in_valid) assume (post && age >= MBT_LIM_II && since_load == 4'd8);
    if (hist_clear) assume (post && !in_flight && !in_valid);
  end

  reg [MBT_REC_W-1:0] in_rec;
  always @(*) begin
    in_rec = {MBT_REC_W{1'b0}};
    in_rec[MBT_REC_MAREQ_LSB+:MBT_MA_W] = in_request;
    in_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT] = in_cut;
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  wire                 lim_valid;
  wire [MBT_REC_W-1:0] lim_rec;
  wire [ MBT_HEAT_W-1:0] lim_heat;

  mbt_lim #(
      .RING_DEPTH(RING_DEPTH),
      .RING_AW   (RING_AW)
  ) u_lim (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (1'b1),
      .mbt_reg_cfg_load       (second_cycle),
      .mbt_reg_hist_clear     (load),
      .mbt_reg_heat_init      (second_cycle),
      .mbt_reg_cfg_nviews     (nviews),
      .mbt_reg_cfg_view_period(24'd1000),
      .mbt_reg_cfg_kv         (KV),
      .mbt_reg_cfg_ma_min     (ma_min),
      .mbt_reg_cfg_ma_max     (ma_max),
      .mbt_reg_cfg_heat_kcool (KCOOL),
      .mbt_reg_cfg_heat_kheat (KHEAT),
      .mbt_reg_cfg_heat_shift (SHIFT),
      .mbt_reg_cfg_heat_init  (heat_init),
      .mbt_reg_shd_slew_up    (slew_up),
      .mbt_reg_shd_slew_down  (slew_down),
      .mbt_reg_shd_heat_limit (heat_limit),
      .mbt_reg_shd_budget     (budget),
      .mbt_reg_shd_fallback   (fallback),
      .mbt_reg_drv_pcap_ma    (pcap_ma),
      .mbt_reg_drv_heat_recip (RECIP),
      .mbt_chk_safe           (safe),
      .mbt_chk_fin_valid      (fin_valid),
      .mbt_chk_fin_ma         (fin_ma),
      .mbt_mod_rec_valid      (in_valid),
      .mbt_mod_rec            (in_rec),
      .mbt_lim_rec_valid      (lim_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_lim_heat           (lim_heat),
      .mbt_lim_evt_valid      (),
      .mbt_lim_evt_code       (),
      .mbt_lim_evt_seq        (),
      .mbt_lim_evt_data       ()
  );

  // ==========================================================================
  // History of the specification
  // ==========================================================================
  `include "spec_history.svh"

  // The checker proof establishes these for every final setpoint
  always @(*) begin
    if (fin_valid) begin
      assume (fin_ma >= ma_min);
      assume ({17'd0, fin_ma} + {1'b0, window_sum} <= {1'b0, budget});
`ifdef HEAT_PROOF
      assume ({8'd0, decay(heat_model)} + added(fin_ma) <= {8'd0, heat_limit});
`endif
    end
  end

  // slew reference in the loop stage, three cycles before the output
  reg [15:0] ref_d1;
  reg [15:0] ref_d2;
  reg [15:0] ref_d3;

  always @(posedge clk) begin
    ref_d1 <= ref_read;
    ref_d2 <= ref_d1;
    ref_d3 <= ref_d2;
  end

  // ==========================================================================
  // Properties of every limited setpoint
  // ==========================================================================
  // Each task proves one group with its own invariants. The logic that a
  // group does not read is cut in the script, which only adds behaviour.
  wire [15:0] malim = lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W];
  wire        cut = lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT];

  always @(*) begin
    if (post && lim_valid) begin
`ifdef CAPS_PROOF
      assert (malim >= ma_min);
      assert (malim <= ma_max);
      assert (malim <= pcap_ma);
      assert ({1'b0, malim} <= {1'b0, ref_d3} + {1'b0, slew_up});
      if ({1'b0, malim} + {1'b0, slew_down} < {1'b0, ref_d3}) assert (cut);
`endif
`ifdef BUDGET_PROOF
      assert ({17'd0, malim} + {1'b0, window_sum} <= {1'b0, budget});
`endif
`ifdef HEAT_PROOF
      `HEAT_CHECK(HEAT_TEST, {8'd0, decay(lim_heat)} + added(malim) <= {8'd0, heat_limit})
`endif
    end
`ifdef HEAT_PROOF
    if (post) `HEAT_CHECK(HEAT_TEST, lim_heat <= heat_limit)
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
      assert (u_lim.mbt_lim_valid_s == ((age >= 5'd1 && age <= 5'd7) ? (7'd1 << (age - 5'd1)) : 7'd0));
      assert (lim_valid == (age == MBT_LIM_LAT));
      assert (u_lim.mbt_lim_outstanding == {1'b0, in_flight});
      if (age >= 5'd1 && age <= FIN_AT + 5'd1) assert (since_load == 4'd8);
      if (load_d2) assert (since_load <= 4'd1);
      if (since_load == 4'd1) assert (load_d2 || second_cycle);
    end
    if (post) assert (load_d1 == (since_load == 4'd0));
  end

  // Active copies of the register set
  always @(*) begin
    if (post) begin
      assert (u_lim.mbt_lim_act_up == slew_up);
      assert (u_lim.mbt_lim_act_down == slew_down);
      assert (u_lim.mbt_lim_act_limit == heat_limit);
      assert (u_lim.mbt_lim_act_budget == budget);
      assert (u_lim.mbt_lim_act_fallback == fallback);
      assert (u_lim.mbt_lim_act_pcap == pcap_ma);
      assert (u_lim.mbt_lim_act_recip == RECIP);
    end
  end

  // The record in flight
  reg [15:0] request_held;
  reg        cut_held;

  always @(posedge clk) begin
    if (in_valid) begin
      request_held <= in_request;
      cut_held     <= in_cut;
    end
  end

  wire [15:0] static_cap = (ma_max < pcap_ma) ? ma_max : pcap_ma;
  wire [15:0] state_cap = (u_lim.mbt_lim_heat_cap_s6 < u_lim.mbt_lim_budget_cap_s6) ?
      u_lim.mbt_lim_heat_cap_s6 : u_lim.mbt_lim_budget_cap_s6;

  always @(*) begin
    if (post) begin
      if (age >= 5'd1 && age <= MBT_LIM_LAT) begin
        assert (u_lim.mbt_lim_rec_s1[MBT_REC_MAREQ_LSB+:MBT_MA_W] == request_held);
        assert (u_lim.mbt_lim_rec_s1[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT] == cut_held);
        assert (u_lim.mbt_lim_rec_s1[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT] == 1'b0);
      end
      if (age >= 5'd7 && age <= MBT_LIM_LAT) begin
        assert (u_lim.mbt_lim_upper_s7 == ((static_cap < state_cap) ? static_cap : state_cap));
      end
    end
  end

`ifdef CAPS_PROOF
  // Slew window from the loop stage to the output
  wire [15:0] ref_loop = (age == 5'd6) ? ref_d1 : (age == 5'd7) ? ref_d2 : ref_d3;
  wire [16:0] slew_top = {1'b0, ref_loop} + {1'b0, slew_up};
  wire [15:0] hi_model = slew_top[16] ? 16'hFFFF : slew_top[15:0];
  wire [15:0] lo_model = (ref_loop > slew_down) ? ref_loop - slew_down : 16'd0;
  wire [15:0] raised = (request_held < u_lim.mbt_lim_lo_s6) ? u_lim.mbt_lim_lo_s6 : request_held;
  wire [15:0] slewed = (raised > u_lim.mbt_lim_hi_s6) ? u_lim.mbt_lim_hi_s6 : raised;

  always @(*) begin
    if (post) begin
      assert (u_lim.u_hist.mbt_lim_ref == ref_model);
      assert (u_lim.u_hist.mbt_lim_ref_low == ref_low);
      assert (ref_model >= ma_min);
      if (since_load >= 4'd2) assert (ref_d1 >= ma_min);
      if (since_load >= 4'd3) assert (ref_d2 >= ma_min);
      if (since_load >= 4'd4) assert (ref_d3 >= ma_min);
      if (age >= 5'd6 && age <= MBT_LIM_LAT) begin
        assert (u_lim.mbt_lim_hi_s6 == hi_model);
        assert (u_lim.mbt_lim_lo_s6 == lo_model);
      end
      if (age >= 5'd7 && age <= MBT_LIM_LAT) begin
        assert (u_lim.mbt_lim_slewed_s7 == slewed);
        assert (u_lim.mbt_lim_lo_s7 == u_lim.mbt_lim_lo_s6);
      end
    end
  end
`endif

`ifdef BUDGET_PROOF
  // Budget window: p, fill, the ring, S and the read of the leaving value
  wire [31:0] budget_rest = (budget > window_sum) ? budget - window_sum : 32'd0;
  wire [15:0] budget_cap = (|budget_rest[31:16]) ? 16'hFFFF : budget_rest[15:0];
  reg  [ 4:0] slot_age;
  integer     i;

  always @(*) begin
    if (!first_cycle) begin
      assert (u_lim.u_hist.mbt_lim_read_req == ((age == FIN_AT + 5'd1) || load_d1));
      assert (u_lim.u_hist.mbt_lim_read_data_valid == ((age == FIN_AT + 5'd2) || load_d2));
    end
    if (post) begin
      if (age >= 5'd6 && age <= MBT_LIM_LAT) assert (u_lim.mbt_lim_budget_cap_s6 == budget_cap);
      assert (u_lim.u_hist.mbt_lim_slot < SLOTS);
      assert (u_lim.u_hist.mbt_lim_fill <= SLOTS);
      if (u_lim.u_hist.mbt_lim_fill < SLOTS) assert (u_lim.u_hist.mbt_lim_slot == u_lim.u_hist.mbt_lim_fill);
      for (j = 0; j < SLOTS; j = j + 1) begin
        assert (recent[j*16+:16] >= ma_min);
        if (j >= u_lim.u_hist.mbt_lim_fill) assert (recent[j*16+:16] == ma_min);
      end
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_age = u_lim.u_hist.mbt_lim_slot[4:0] + SLOTS - 1 - i;
        if (slot_age >= SLOTS) slot_age = slot_age - SLOTS;
        if (slot_age < u_lim.u_hist.mbt_lim_fill) begin
          assert (u_lim.u_hist.u_ring.g_model.mem[i] == recent[slot_age*16+:16]);
        end
      end
      assert (u_lim.u_hist.mbt_lim_sum == window_sum);
      assert ({1'b0, window_sum} + {17'd0, ma_min} <= {1'b0, budget});
      for (n = 1; n <= SLOTS; n = n + 1) begin
        assert (prefix[(n-1)*32+:32] <= 32'hFFFF * n);
        if (n == 1) assert (prefix[31:0] == {16'd0, recent[15:0]});
        else assert (prefix[(n-1)*32+:32] == prefix[(n-2)*32+:32] + {16'd0, recent[(n-1)*16+:16]});
      end
      if (!u_lim.u_hist.mbt_lim_read_req && !u_lim.u_hist.mbt_lim_read_data_valid) begin
        assert (u_lim.u_hist.mbt_lim_pre_sum == prefix[(SLOTS-2)*32+:32]);
      end
      if (u_lim.u_hist.mbt_lim_read_data_valid && u_lim.u_hist.mbt_lim_fill == SLOTS) begin
        assert (u_lim.u_hist.u_ring.g_model.rdata_q ==
                u_lim.u_hist.u_ring.g_model.mem[u_lim.u_hist.mbt_lim_slot[RING_AW-1:0]]);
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

  wire [15:0] cap_d1 = cap_of(u_lim.u_bound.bound_d1, fsnap_model);
  wire [15:0] cap_d2 = cap_of(u_lim.u_bound.bound_d2, fsnap_model);
  wire [15:0] cap_d3 = cap_of(u_lim.u_bound.bound_d3, fsnap_model);
  wire [15:0] cap_d4 = cap_of(u_lim.u_bound.bound_d4, fsnap_model);
  wire [15:0] cap_s6 = u_lim.mbt_lim_heat_cap_s6;

  // H, Psnap and fsnap
  always @(*) begin
    if (!first_cycle) begin
      `HEAT_CHECK(HEAT_STATE, lim_heat == ((since_fin >= 4'd1 && since_fin <= 4'd3) ? heat_before : heat_model))
      `HEAT_CHECK(HEAT_STATE, u_lim.u_hist.mbt_lim_snap == snap_model)
      `HEAT_CHECK(HEAT_STATE, u_lim.u_hist.mbt_lim_fsnap == fsnap_model)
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
      if (age > FIN_AT) begin
        `HEAT_CHECK(HEAT_COUNT, {1'b0, since_fin} == ((age - FIN_AT > SINCE_MAX) ? SINCE_MAX : age - FIN_AT))
      end
      if (since_init != SINCE_MAX) begin
        `HEAT_CHECK(HEAT_COUNT, since_fin == SINCE_MAX && since_heat == since_init)
        `HEAT_CHECK(HEAT_COUNT, since_load < since_init)
      end
      if (since_fin == SINCE_MAX && since_init == SINCE_MAX) `HEAT_CHECK(HEAT_COUNT, since_heat >= 4'd12)
      if (age >= 5'd1 && age <= FIN_AT) begin
        `HEAT_CHECK(HEAT_COUNT, {1'b0, since_init} >= ((age + 5'd8 > SINCE_MAX) ? SINCE_MAX : age + 5'd8))
        `HEAT_CHECK(HEAT_COUNT, {1'b0, since_fin} >= ((age + 5'd2 > SINCE_MAX) ? SINCE_MAX : age + 5'd2))
      end
    end
  end

  // Heat of the final setpoint on its way into H
  wire [40:0] heat_from_before = {9'd0, decay(heat_before)} + {1'b0, added(fsnap_model)};
  wire [39:0] kheat_fin = HEAT_K[23:0] * {24'd0, fsnap_model};

  always @(*) begin
    if (!first_cycle) begin
      `HEAT_CHECK(HEAT_PIPE, u_lim.mbt_lim_heat_k == (second_cycle ? 24'd0 : HEAT_K[23:0]))
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_add_s1 == (since_fin == 4'd1))
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_add_s2 == (since_fin == 4'd2))
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_add_s3 == (since_fin == 4'd3))
      if (since_fin >= 4'd1 && since_fin <= 4'd3) begin
        `HEAT_CHECK(HEAT_PIPE, heat_model == ((|heat_from_before[40:32]) ? 32'hFFFF_FFFF : heat_from_before[31:0]))
      end
      if (since_fin == 4'd1) begin
`ifdef FREE_COEFFICIENTS
        `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_add_hi_s1 == {4'd0, HEAT_K[23:12]} * fsnap_model)
        `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_add_lo_s1 == {4'd0, HEAT_K[11:0]} * fsnap_model)
`else
        `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_add_hi_s1 == 28'd0)
        `HEAT_CHECK(HEAT_PIPE, {12'd0, u_lim.u_hist.mbt_lim_add_lo_s1} == kheat_fin)
`endif
      end
      if (since_fin == 4'd2) `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_add_prod_s2 == kheat_fin)
      if (since_fin == 4'd3) `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_add_heat_s3 == added(fsnap_model))
    end
  end

  // Decay pipeline: each stage against its own input, and the input against
  // H by the cycles since H changed
  wire [31:0] decay_s1 = u_lim.u_hist.u_decay.mbt_lim_heat_s1;
  wire [31:0] decay_s2 = u_lim.u_hist.u_decay.mbt_lim_heat_s2;
  wire [31:0] lim_decayed = decay(lim_heat);

  always @(*) begin
    if (!first_cycle) begin
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_decay_kcool == (second_cycle ? 32'd0 : KCOOL))
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_decay_count == ((since_heat >= 4'd8) ? 3'd7 : since_heat[2:0] - 3'd1))
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.u_decay.mbt_lim_prod_hh_s1 == decay_s1[31:16] * KCOOL[31:16])
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.u_decay.mbt_lim_prod_hl_s1 == decay_s1[31:16] * KCOOL[15:0])
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.u_decay.mbt_lim_prod_lh_s1 == decay_s1[15:0] * KCOOL[31:16])
      `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.u_decay.mbt_lim_prod_ll_s1 == decay_s1[15:0] * KCOOL[15:0])
      `HEAT_CHECK(HEAT_PIPE, decay_s2 - (u_lim.u_hist.u_decay.mbt_lim_prod_hh_s2 + {15'd0, u_lim.u_hist.u_decay.mbt_lim_carry_s2}) ==
              decay(decay_s2))
      if (since_heat >= 4'd2) begin
        `HEAT_CHECK(HEAT_PIPE, decay_s1 == ((since_heat >= 4'd5 && since_heat <= 4'd7) ? lim_decayed : lim_heat))
      end
      if (since_heat >= 4'd3) begin
        `HEAT_CHECK(HEAT_PIPE, decay_s2 == ((since_heat >= 4'd6 && since_heat <= 4'd8) ? lim_decayed : lim_heat))
      end
      if (since_heat >= 4'd4) begin
        `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.u_decay.mbt_lim_decay_heat_s3 ==
                ((since_heat >= 4'd7 && since_heat <= 4'd9) ? decay(lim_decayed) : lim_decayed))
      end
      if (since_heat >= 4'd5) `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_heat_decayed == lim_decayed)
      if (since_heat >= 4'd8) `HEAT_CHECK(HEAT_PIPE, u_lim.u_hist.mbt_lim_decayed2 == decay(lim_decayed))
    end
  end

  // Heat bound of the record in flight, from the contract to the exact heat
  // test, one step per register of the bound abstraction
  always @(*) begin
    if (!first_cycle) begin
      if (age >= 5'd1 && age <= MBT_LIM_LAT) `HEAT_CHECK(HEAT_BOUND, u_lim.mbt_lim_headroom_s1 == headroom)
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
      if (age >= 5'd6 && age <= MBT_LIM_LAT) begin
        `HEAT_CHECK(HEAT_BOUND, cap_s6 == 16'd0 || {8'd0, heat_decayed} + added(cap_s6) <= {8'd0, heat_limit})
      end
`endif
      if (age == 5'd5) begin
        `HEAT_CHECK(HEAT_BOUND, u_lim.mbt_lim_heat_rest == ((u_lim.u_bound.bound_d4 > {1'b0, fsnap_model}) ?
                u_lim.u_bound.bound_d4 - {1'b0, fsnap_model} : 17'd0))
      end
    end
  end

`ifdef FREE_COEFFICIENTS
  // ==========================================================================
  // Free coefficients
  // ==========================================================================
  // The bound abstraction states no contract when K is free. A bound C with
  // K x C <= headroom x 2^s leaves a cap c with c + f <= C for any f, so the
  // weaker form below is assumed on the first bound register against the
  // headroom it was formed from. The product facts of heat_limb.sby are
  // assumed on the values of one cycle.
  reg [31:0] bound_headroom;

  always @(posedge clk) bound_headroom <= u_lim.mbt_lim_headroom_s1;

  always @(*) begin
    assume (KV != 8'd0 && KHEAT != 16'd0);
    assume (cap_d1 == 16'd0 ||
            HEAT_K * ({48'd0, cap_d1} + {48'd0, fsnap_model}) <= {32'd0, bound_headroom} << SHIFT);
    assume (lim_limbs(fsnap_model));
  end
`endif

`ifndef HEAT_COEFFICIENTS
  // ==========================================================================
  // Heat cap at K = 300 and with free coefficients
  // ==========================================================================
  localparam LINE_LAT = MBT_LIM_LAT;
  localparam LINE_TIED = MBT_LIM_LAT;

  wire [15:0] cap_unit = (age == 5'd3) ? cap_d2 : (age == 5'd4) ? cap_d3 : (age == 5'd5) ? cap_d4 : cap_s6;
  wire        line_valid = lim_valid;
  wire [15:0] line_ma = malim;

  `include "heat_line.svh"
`endif
`endif

endmodule
