// ============================================================================
// mbt_reg_sva.sv : bound assertions for the register unit
// ============================================================================

module mbt_reg_sva #(
    parameter VAL_LAT      = 151,
    parameter HEAT_RECORDS = 3,
    parameter ECG_ON       = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         mbt_psel,
    input logic         mbt_penable,
    input logic         mbt_pwrite,
    input logic [ 15:0] mbt_paddr,
    input logic [ 31:0] mbt_pwdata,
    input logic [  3:0] mbt_pstrb,
    input logic         mbt_pready,
    input logic         mbt_pslverr,
    input logic         mbt_irq,
    input logic         mbt_reg_enable,
    input logic         mbt_reg_cfg_load,
    input logic         mbt_reg_commit_armed,
    input logic         mbt_reg_hist_clear,
    input logic         mbt_reg_safe_clear,
    input logic         mbt_reg_heat_init,
    input logic         mbt_reg_gtab_req,
    input logic         mbt_reg_ztab_req,
    input logic         mbt_ang_commit_slot,
    input logic         commit_attach,
    input logic         mbt_glk_commit_done,
    input logic         attached,
    input logic         val_busy,
    input logic         val_done,
    input logic         val_pass,
    input logic [ 15:0] val_reasons,
    input logic         val_commit,
    input logic         armed_state,
    input logic         heat_refused,
    input logic         refused,
    input logic         val_slot_valid,
    input logic [ 41:0] heat_margin,
    input logic         mul_load,
    input logic [  5:0] mul_left,
    input logic [  7:0] cfg_kv,
    input logic [ 15:0] cfg_ma_max,
    input logic [ 15:0] cfg_heat_kheat,
    input logic [  5:0] cfg_heat_shift,
    input logic [ 31:0] cfg_heat_init,
    input logic [ 31:0] shd_heat_limit,
    input logic [ 31:0] mbt_lim_heat,
    input logic [ 31:0] mbt_chk_heat,
    input logic [  6:0] int_status,
    input logic [  6:0] int_enable,
    input logic [377:0] static_bus,
    input logic [436:0] shadow_bus,
    input logic [139:0] derived_bus,
    input logic [  3:0] src_valid,
    input logic [  3:0] src_full,
    input logic [  3:0] src_pop,
    input logic         evt_pop,
    input logic         evt_empty,
    input logic [  5:0] evt_count,
    input logic [ 31:0] evt_drops,
    input logic         drops_clear,
    input logic         done_event_drop,
    input logic         mbt_chk_rec_valid,
    input logic         drained,
    input logic         apb_decide,
    input logic         apb_refused,
    input logic [  2:0] apb_code,
    input logic         cfg_ecg_enable,
    input logic [ 16:0] cfg_ecg_tol,
    input logic [ 31:0] cfg_ecg_refract,
    input logic [ 31:0] cfg_ecg_loss,
    input logic [ 15:0] shd_ecg_ramp,
    input logic [ 15:0] shd_ecg_floor,
    input logic [ 31:0] drv_ecg_slope,
    input logic         ecg_evt_valid,
    input logic         ecg_event_drop,
    input logic         own_wait_ecg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // APB completer
  // --------------------------------------------------------------------------
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !mbt_pready);

  a_pslverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_pslverr |-> mbt_pready);

  a_pready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_pready |=> !mbt_pready);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_pready |-> mbt_psel && mbt_penable);

  a_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_psel && mbt_penable && !mbt_pready |=>
      $stable(
      mbt_paddr
  ) && $stable(
      mbt_pwrite
  ) && $stable(
      mbt_pwdata
  ));

  // An access waits at most for the refusal event of the access before it,
  // which leaves its slot within 25 cycles of that decision, or within 20
  // without the ECG queue in the own place.
  localparam int APB_WAIT_MAX = (ECG_ON != 0) ? 24 : 19;
  int unsigned apb_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait <= 0;
    end else begin
      apb_wait <= (mbt_psel && mbt_penable && !mbt_pready) ? apb_wait + 1 : 0;
    end
  end

  a_apb_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait <= APB_WAIT_MAX);

  // --------------------------------------------------------------------------
  // Enable and commit
  // --------------------------------------------------------------------------
  a_load_with_enable :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_reg_cfg_load |-> mbt_reg_enable);

  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_reg_cfg_load |=> !mbt_reg_cfg_load);

  a_enable_rises_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(mbt_reg_enable) |-> mbt_reg_cfg_load);

  a_heat_init_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_reg_heat_init |-> mbt_reg_cfg_load);

  a_hist_clear_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_hist_clear |-> mbt_reg_cfg_load || !mbt_reg_enable);

  // the checker's event queue is sized for clears three cycles apart
  a_safe_clear_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_safe_clear |=> !mbt_reg_safe_clear ##1 !mbt_reg_safe_clear);

  a_armed_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_reg_commit_armed |-> mbt_reg_enable);

  a_armed_or_attached :
  assert property (@(posedge clk) disable iff (!rst_n) !(mbt_reg_commit_armed && attached));

  a_arm_after_validation :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mbt_reg_commit_armed
  ) |-> $past(
      val_done
  ));

  // the attach is formed here from angle's slot and the unit's own armed
  a_attach_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_attach == (mbt_ang_commit_slot && mbt_reg_commit_armed));

  a_attach_only_armed :
  assert property (@(posedge clk) disable iff (!rst_n) commit_attach |-> mbt_reg_commit_armed);

  a_done_only_attached :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_glk_commit_done |-> attached);

  a_shadow_locked :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_reg_commit_armed || attached |=> $stable(
      shadow_bus
  ) && $stable(
      derived_bus
  ));

  a_static_locked :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_reg_enable |=> $stable(static_bus));

  // static fields hold for 16 cycles after a record reaches the link, while
  // limiter and checker finish its history update
  int unsigned since_link;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_link <= 16;
    else if (mbt_chk_rec_valid) since_link <= 1;
    else if (since_link < 16) since_link <= since_link + 1;
  end

  a_static_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_rec_valid || since_link <= 15 |=> $stable(static_bus));

  a_table_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_gtab_req || mbt_reg_ztab_req |-> !mbt_reg_enable);

  a_table_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_gtab_req || mbt_reg_ztab_req |=> !(mbt_reg_gtab_req || mbt_reg_ztab_req));

  // Validation ends within its latency plus the longest wait of its event
  // slot. The slot is in fact always free by then.
  int unsigned busy_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= val_busy ? busy_cycles + 1 : 0;
    end
  end

  a_validation_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles <= VAL_LAT + 20);

  // --------------------------------------------------------------------------
  // Heat check of an armed commit
  // --------------------------------------------------------------------------
  // The check is formed again here from the registers, independently of the
  // margin pipeline of the design.
  longint unsigned max_heat;
  longint unsigned present_heat;
  logic     [31:0] force_limit_q;
  logic     [31:0] force_limit;
  bit              first_enable;
  bit              limit_lowered;
  bit              heat_check_fails;
  bit              enable_check_fails;

  // An enable that passed shows as the load pulse one cycle after its edge,
  // with the shadow set still locked, so the shadow limit is the loaded one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_limit_q <= '0;
      first_enable  <= 1'b1;
    end else begin
      force_limit_q <= commit_attach ? shd_heat_limit : force_limit;
      if (mbt_reg_cfg_load) first_enable <= 1'b0;
    end
  end

  always_comb begin
    force_limit = mbt_reg_cfg_load ? shd_heat_limit : force_limit_q;
    max_heat = ((longint'(cfg_kv) * longint'(cfg_ma_max) * longint'(cfg_heat_kheat)) >>
                cfg_heat_shift);
    present_heat = (mbt_lim_heat > mbt_chk_heat) ? longint'(mbt_lim_heat) :
        longint'(mbt_chk_heat);
    limit_lowered = shd_heat_limit < force_limit;
    heat_check_fails = limit_lowered &&
        (present_heat + HEAT_RECORDS * max_heat > longint'(shd_heat_limit));
    enable_check_fails = (first_enable ? longint'(cfg_heat_init) : present_heat) >
        longint'(shd_heat_limit);
  end

  // bit 11 of a result follows the check of cycle 150
  a_heat_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      val_busy && busy_cycles == VAL_LAT - 2 |=>
      val_reasons[MBT_REF_HEAT_BELOW] ==
      $past(val_commit ? heat_check_fails : enable_check_fails));

  // An attach is decided by the check of the cycle before it
  a_attach_heat :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_attach |-> !$past(heat_check_fails));

  a_armed_heat :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && mbt_reg_commit_armed |-> !$past(heat_check_fails));

  a_heat_refusal_when_failing :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && armed_state && $past(heat_check_fails) |-> !mbt_reg_commit_armed);

  a_heat_refusal_not_attached :
  assert property (@(posedge clk) disable iff (!rst_n)
      heat_refused |-> !mbt_reg_commit_armed && !commit_attach);

  // a commit refused by the heat check stays dropped until a new one passes
  bit dropped_by_heat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_by_heat <= 1'b0;
    end else if (heat_refused) begin
      dropped_by_heat <= 1'b1;
    end else if (val_done && val_pass) begin
      dropped_by_heat <= 1'b0;
    end
  end

  a_refused_never_attaches :
  assert property (@(posedge clk) disable iff (!rst_n)
      dropped_by_heat |-> !commit_attach && !mbt_reg_commit_armed && !attached);

  // The margin is taken from the validation multiplier once and then held,
  // so it is compared with the registers wherever the check uses it.
  a_heat_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
      (val_busy && busy_cycles == VAL_LAT - 2) || armed_state |->
      longint'(heat_margin) == (val_commit ? HEAT_RECORDS * max_heat : 0));

  // a multiplier load never cuts the product before it short
  a_mul_load_done :
  assert property (@(posedge clk) disable iff (!rst_n) mul_load |-> mul_left == 6'd0);

  a_heat_refusal_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) heat_refused |-> !val_slot_valid);

  a_heat_refusal_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(heat_refused && refused));

  c_heat_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) heat_refused);
  c_kept_limit_above_ceiling :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_commit_armed && !limit_lowered &&
      present_heat + HEAT_RECORDS * max_heat > longint'(shd_heat_limit));
  c_lowered_limit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) heat_refused && limit_lowered);
  c_check_fails_at_attach :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_attach && heat_check_fails);

  // --------------------------------------------------------------------------
  // Events and interrupt
  // --------------------------------------------------------------------------
  localparam int ING_SOURCE = 0;
  localparam int LIM_SOURCE = 1;
  localparam int GLK_SOURCE = 3;

  logic [3:0] src_drop;
  int unsigned src_drops_now;
  longint unsigned drops_floor;

  always_comb begin
    src_drop = src_valid & src_full & ~src_pop;
    src_drops_now = 0;
    for (int i = 0; i < 4; i++) src_drops_now += int'(src_drop[i]);
    drops_floor = (drops_clear ? 0 : longint'(evt_drops)) + longint'(src_drops_now);
    if (drops_floor > 64'hFFFF_FFFF) drops_floor = 64'hFFFF_FFFF;
  end

  // Limiter and checker queues never overflow: the limiter by its rate, the
  // checker by its second move.
  a_source_rate_lim :
  assert property (@(posedge clk) disable iff (!rst_n) !src_drop[LIM_SOURCE]);

  a_source_rate_chk :
  assert property (@(posedge clk) disable iff (!rst_n) !src_drop[MBT_EVT_CHK_SOURCE]);

  // Ingest and link can outrun their queues under malformed input. Every
  // drop of a unit queue is counted and flagged.
  a_source_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_drop != 4'h0 |=> longint'(evt_drops) >= $past(
      drops_floor
  ) && int_status[MBT_INT_EVT_OVERFLOW]);

  c_ing_drop :
  cover property (@(posedge clk) disable iff (!rst_n) src_drop[ING_SOURCE]);
  c_glk_drop :
  cover property (@(posedge clk) disable iff (!rst_n) src_drop[GLK_SOURCE]);

  // a full checker queue moves its head in every cycle
  a_chk_full_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_full[MBT_EVT_CHK_SOURCE] |-> src_pop[MBT_EVT_CHK_SOURCE]);

  // the event FIFO takes up to two events and gives up one per cycle
  a_fifo_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) evt_count <= MBT_EVT_FIFO_DEPTH);

  a_fifo_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> evt_count <= $past(evt_count) + 6'd2 && evt_count + 6'd1 >= $past(evt_count));

  // Commits are a validation apart, far more than the own place needs to
  // move a commit done event.
  a_done_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !done_event_drop);

  c_chk_second_move :
  cover property (@(posedge clk) disable iff (!rst_n)
      src_pop[MBT_EVT_CHK_SOURCE] && ((src_pop & ~(4'b0001 << MBT_EVT_CHK_SOURCE)) != 4'b0000));

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) evt_pop |-> !evt_empty);

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> mbt_irq == $past(
      (int_status & int_enable) != 7'd0
  ));

  // --------------------------------------------------------------------------
  // ECG registers
  // --------------------------------------------------------------------------
  logic ecg_statics_valid;
  logic static_locked;
  logic ecg_ctrl_write;
  logic ecg_limit_write;
  longint unsigned slope_expected;

  always_comb begin
    ecg_statics_valid = (cfg_ecg_tol != 17'd0) && (cfg_ecg_tol < 17'h10000) &&
        (cfg_ecg_refract >= 32'd64) && (cfg_ecg_refract < cfg_ecg_loss);
    static_locked = mbt_reg_enable || val_busy || !drained || attached;
    ecg_ctrl_write = (ECG_ON != 0) && apb_decide && mbt_pwrite && mbt_paddr == 16'h0180 &&
        mbt_pstrb == 4'hF && !static_locked;
    ecg_limit_write = (ECG_ON != 0) && apb_decide && mbt_pwrite && mbt_pstrb == 4'hF &&
        !static_locked && (mbt_paddr == 16'h0184 || mbt_paddr == 16'h0188 || mbt_paddr == 16'h018C);
    if (shd_ecg_ramp == 16'd0 || shd_ecg_floor >= 16'h8000) slope_expected = 0;
    else slope_expected = ((64'h8000 - longint'(shd_ecg_floor)) << 16) / longint'(shd_ecg_ramp);
  end

  // The R-R machine never runs on unchecked values
  a_ecg_enable_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ecg_enable |-> ecg_statics_valid);

  // An ECG enable is refused for every invalid static value and for no valid one
  a_ecg_enable_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecg_ctrl_write && mbt_pwdata[0] && !cfg_ecg_enable |->
      (apb_refused == !ecg_statics_valid) && (!apb_refused || apb_code == MBT_APBREF_ECG_INVALID));

  a_ecg_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_ecg_enable && ((ecg_ctrl_write && mbt_pwdata[0]) || ecg_limit_write) |->
      apb_refused && apb_code == MBT_APBREF_ECG_LOCKED);

  a_ecg_disable_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecg_ctrl_write && !mbt_pwdata[0] |-> !apb_refused ##1 !cfg_ecg_enable);

  a_ecg_off_without_feature :
  assert property (@(posedge clk) disable iff (!rst_n) (ECG_ON == 0) |-> !cfg_ecg_enable);

  // the slope written with the constants follows the shadow set
  a_ecg_slope :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_cfg_load || $rose(mbt_reg_commit_armed) |->
      longint'(drv_ecg_slope) == ((ECG_ON != 0) ? slope_expected : 0));

  // The ECG unit raises at most two events in any 64 cycles, and its queue
  // never drops one at that rate.
  localparam int ECG_WINDOW = 64;
  localparam int ECG_EVENTS = 2;
  logic [ECG_WINDOW-2:0] ecg_history;
  int unsigned ecg_recent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ecg_history <= '0;
    else ecg_history <= {ecg_history[ECG_WINDOW-3:0], ecg_evt_valid};
  end

  always_comb ecg_recent = $countones({ecg_history, ecg_evt_valid});

  a_ecg_event_rate :
  assert property (@(posedge clk) disable iff (!rst_n) ecg_recent <= ECG_EVENTS);

  a_ecg_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !ecg_event_drop);

  a_ecg_event_off :
  assert property (@(posedge clk) disable iff (!rst_n) (ECG_ON == 0) |-> !own_wait_ecg);

  c_ecg_locked :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_refused && apb_code == MBT_APBREF_ECG_LOCKED);
  c_ecg_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_refused && apb_code == MBT_APBREF_ECG_INVALID);
  c_ecg_enable_taken :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(cfg_ecg_enable));
  c_ecg_queue_waits :
  cover property (@(posedge clk) disable iff (!rst_n) own_wait_ecg && ecg_evt_valid);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_access_after_reset :
  cover property (@(posedge clk) $past(!rst_n) && rst_n && mbt_psel && mbt_penable);
  c_first_enable :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_reg_cfg_load && mbt_reg_heat_init);
  c_enable_clears_history :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_cfg_load && mbt_reg_hist_clear && !mbt_reg_heat_init);
  c_commit_done :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_glk_commit_done);
  c_disable_at_attach :
  cover property (@(posedge clk) disable iff (!rst_n)
      $fell(mbt_reg_enable) && $past(commit_attach));
  c_event_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(int_status[MBT_INT_EVT_OVERFLOW]));

endmodule

bind mbt_reg mbt_reg_sva #(
    .VAL_LAT     (MBT_REG_VAL_LAT),
    .HEAT_RECORDS(MBT_REG_HEAT_RECORDS),
    .ECG_ON      (ECG_ON)
) u_mbt_reg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mbt_psel(mbt_psel),
    .mbt_penable(mbt_penable),
    .mbt_pwrite(mbt_pwrite),
    .mbt_paddr(mbt_paddr),
    .mbt_pwdata(mbt_pwdata),
    .mbt_pstrb(mbt_pstrb),
    .mbt_pready(mbt_pready),
    .mbt_pslverr(mbt_pslverr),
    .mbt_irq(mbt_irq),
    .mbt_reg_enable(mbt_reg_enable),
    .mbt_reg_cfg_load(mbt_reg_cfg_load),
    .mbt_reg_commit_armed(mbt_reg_commit_armed),
    .mbt_reg_hist_clear(mbt_reg_hist_clear),
    .mbt_reg_safe_clear(mbt_reg_safe_clear),
    .mbt_reg_heat_init(mbt_reg_heat_init),
    .mbt_reg_gtab_req(mbt_reg_gtab_req),
    .mbt_reg_ztab_req(mbt_reg_ztab_req),
    .mbt_ang_commit_slot(mbt_ang_commit_slot),
    .commit_attach(mbt_reg_commit_attach),
    .mbt_glk_commit_done(mbt_glk_commit_done),
    .attached(mbt_reg_attached),
    .val_busy(mbt_reg_val_busy),
    .val_done(mbt_reg_val_done),
    .val_pass(mbt_reg_val_pass),
    .val_reasons(mbt_reg_val_reasons),
    .val_commit(u_ctl.mbt_reg_val_is_commit),
    .armed_state(u_ctl.mbt_reg_armed_state),
    .heat_refused(u_ctl.mbt_reg_heat_refused),
    .refused(u_ctl.mbt_reg_refused),
    .val_slot_valid(u_evt.mbt_reg_val_slot_valid),
    .heat_margin(u_valid.mbt_reg_heat_margin),
    .mul_load(u_valid.mbt_reg_mul_load),
    .mul_left(u_valid.mbt_reg_mul_left),
    .cfg_kv(mbt_reg_cfg_kv),
    .cfg_ma_max(mbt_reg_cfg_ma_max),
    .cfg_heat_kheat(mbt_reg_cfg_heat_kheat),
    .cfg_heat_shift(mbt_reg_cfg_heat_shift),
    .cfg_heat_init(mbt_reg_cfg_heat_init),
    .shd_heat_limit(mbt_reg_shd_heat_limit),
    .mbt_lim_heat(mbt_lim_heat),
    .mbt_chk_heat(mbt_chk_heat),
    .int_status(mbt_reg_int_status),
    .int_enable(mbt_reg_int_enable),
    .static_bus({
      mbt_reg_cfg_nch,
      mbt_reg_cfg_nrg,
      mbt_reg_cfg_nviews,
      mbt_reg_cfg_lookahead,
      mbt_reg_cfg_helical,
      mbt_reg_cfg_lead_last,
      mbt_reg_cfg_kv,
      mbt_reg_cfg_ma_min,
      mbt_reg_cfg_ma_max,
      mbt_reg_cfg_bhc_c1,
      mbt_reg_cfg_bhc_c2,
      mbt_reg_cfg_bhc_c3,
      mbt_reg_cfg_heat_kcool,
      mbt_reg_cfg_heat_kheat,
      mbt_reg_cfg_heat_shift,
      mbt_reg_cfg_heat_init,
      mbt_reg_cfg_ack_deadline,
      mbt_reg_cfg_loop_latency,
      mbt_reg_cfg_view_period,
      mbt_reg_cfg_fit_det_floor,
      mbt_reg_cfg_ecg_enable,
      mbt_reg_cfg_ecg_mcode,
      mbt_reg_cfg_ecg_tol,
      mbt_reg_cfg_ecg_refract,
      mbt_reg_cfg_ecg_loss
    }),
    .shadow_bus({
      mbt_reg_shd_ma_ref,
      mbt_reg_shd_gamma,
      mbt_reg_shd_p_ref,
      mbt_reg_shd_blend,
      mbt_reg_shd_organ_start,
      mbt_reg_shd_organ_width,
      mbt_reg_shd_organ_ramp,
      mbt_reg_shd_organ_floor,
      mbt_reg_shd_z_origin,
      mbt_reg_shd_z_scale,
      mbt_reg_shd_slew_up,
      mbt_reg_shd_slew_down,
      mbt_reg_shd_power_cap,
      mbt_reg_shd_heat_limit,
      mbt_reg_shd_budget,
      mbt_reg_shd_fallback,
      mbt_reg_shd_rb_tol,
      mbt_reg_shd_rb_count,
      mbt_reg_shd_ecg_gate,
      mbt_reg_shd_ecg_start,
      mbt_reg_shd_ecg_end,
      mbt_reg_shd_ecg_ramp,
      mbt_reg_shd_ecg_floor
    }),
    .derived_bus({
      mbt_reg_drv_pcap_ma,
      mbt_reg_drv_heat_recip,
      mbt_reg_drv_nom_incr,
      mbt_reg_drv_window,
      mbt_reg_drv_ecg_slope
    }),
    .src_valid(u_evt.mbt_reg_src_valid),
    .src_full(u_evt.mbt_reg_src_full),
    .src_pop(u_evt.mbt_reg_src_pop),
    .evt_pop(mbt_reg_evt_pop),
    .evt_empty(mbt_reg_evt_empty),
    .evt_count(mbt_reg_evt_count),
    .evt_drops(mbt_reg_evt_drops),
    .drops_clear(mbt_reg_evt_drops_clear),
    .done_event_drop(u_evt.mbt_reg_done_slot_drop),
    .mbt_chk_rec_valid(mbt_chk_rec_valid),
    .drained(mbt_reg_drained),
    .apb_decide(u_apb.mbt_reg_decide),
    .apb_refused(mbt_reg_apb_evt_push),
    .apb_code(u_apb.mbt_reg_refuse_code),
    .cfg_ecg_enable(mbt_reg_cfg_ecg_enable),
    .cfg_ecg_tol(mbt_reg_cfg_ecg_tol),
    .cfg_ecg_refract(mbt_reg_cfg_ecg_refract),
    .cfg_ecg_loss(mbt_reg_cfg_ecg_loss),
    .shd_ecg_ramp(mbt_reg_shd_ecg_ramp),
    .shd_ecg_floor(mbt_reg_shd_ecg_floor),
    .drv_ecg_slope(mbt_reg_drv_ecg_slope),
    .ecg_evt_valid(mbt_ecg_evt_valid),
    .ecg_event_drop(u_evt.mbt_reg_ecg_slot_drop),
    .own_wait_ecg(u_evt.mbt_reg_ecg_slot_valid)
);

// ----------------------------------------------------------------------------
// Refusal coverage
// ----------------------------------------------------------------------------
module mbt_reg_valid_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        val_done,
    input logic [15:0] val_reasons
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  c_min_max :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_MIN_MAX]);
  c_min_power :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_MIN_POWER]);
  c_min_heat :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_MIN_HEAT]);
  c_min_budget :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_MIN_BUDGET]);
  c_fb_range :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_FB_RANGE]);
  c_fb_power :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_FB_POWER]);
  c_fb_heat :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_FB_HEAT]);
  c_fb_budget :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_FB_BUDGET]);
  c_budget_lowered :
  cover property (@(posedge clk) disable iff (!rst_n)
      val_done && val_reasons[MBT_REF_BUDGET_LOWERED]);
  c_static_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      val_done && val_reasons[MBT_REF_STATIC_RANGE]);
  c_heat_below :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_HEAT_BELOW]);
  c_not_drained :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_NOT_DRAINED]);
  c_ecg_floor :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_ECG_FLOOR]);
  c_ecg_window :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_ECG_WINDOW]);
  c_ecg_ramp :
  cover property (@(posedge clk) disable iff (!rst_n) val_done && val_reasons[MBT_REF_ECG_RAMP]);

endmodule

bind mbt_reg mbt_reg_valid_cov u_mbt_reg_valid_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .val_done   (mbt_reg_val_done),
    .val_reasons(mbt_reg_val_reasons)
);

module mbt_reg_apb_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       refused,
    input logic [2:0] code
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  c_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) refused && code == MBT_APBREF_UNMAPPED);
  c_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) refused && code == MBT_APBREF_READ_ONLY);
  c_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) refused && code == MBT_APBREF_STROBE);
  c_static_locked :
  cover property (@(posedge clk) disable iff (!rst_n) refused && code == MBT_APBREF_STATIC);
  c_shadow_locked :
  cover property (@(posedge clk) disable iff (!rst_n) refused && code == MBT_APBREF_SHADOW);
  c_command :
  cover property (@(posedge clk) disable iff (!rst_n) refused && code == MBT_APBREF_COMMAND);
  c_ecg_locked :
  cover property (@(posedge clk) disable iff (!rst_n) refused && code == MBT_APBREF_ECG_LOCKED);
  c_ecg_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) refused && code == MBT_APBREF_ECG_INVALID);

endmodule

bind mbt_reg_apb mbt_reg_apb_cov u_mbt_reg_apb_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .refused(mbt_reg_apb_evt_push),
    .code   (mbt_reg_refuse_code)
);

// ----------------------------------------------------------------------------
// Per-rotation statistics
// ----------------------------------------------------------------------------
module mbt_reg_stats_sva #(
    parameter CNT_N    = 20,
    parameter CNT_W    = 16,
    parameter HEAT_TAP = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   mbt_reg_enable,
    input logic                   mbt_chk_rec_valid,
    input logic                   enable_pass,
    input logic                   close,
    input logic                   close_full,
    input logic                   close_partial,
    input logic                   live_has_rec,
    input logic                   rec_valid_s1,
    input logic [ HEAT_TAP-1:0]   heat_pipe,
    input logic [CNT_N*CNT_W-1:0] live_count,
    input logic [CNT_N*CNT_W-1:0] snap_count,
    input logic [           31:0] rotations,
    input logic [           31:0] snap_ma_sum,
    input logic [           31:0] snap_heat_lim,
    input logic                   apb_read_decided,
    input logic                   stat_word,
    input logic                   close_event_drop,
    input logic [            1:0] close_queue_count
);

  // --------------------------------------------------------------------------
  // Timing the statistics rely on
  // --------------------------------------------------------------------------
  // Records are far enough apart that each heat tap falls before the next
  // record can close a rotation.
  a_record_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_rec_valid |-> heat_pipe == '0);

  a_enable_without_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_pass |-> !mbt_reg_enable && !mbt_chk_rec_valid && !rec_valid_s1 && heat_pipe == '0);

  // --------------------------------------------------------------------------
  // Close
  // --------------------------------------------------------------------------
  a_close_kinds_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(close_full && close_partial));

  a_close_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> live_has_rec);

  a_partial_after_heat :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_partial |-> !mbt_reg_enable && !rec_valid_s1 && heat_pipe == '0);

  a_rotation_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> rotations == $past(rotations) + ($past(close) ? 32'd1 : 32'd0));

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !close |=> $stable(snap_count) && $stable(snap_ma_sum) && $stable(snap_heat_lim));

  a_snapshot_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      close |=> snap_count == $past(live_count));

  // Counters stop at their maximum until a close or an enable clears them
  genvar g;
  generate
    for (g = 0; g < CNT_N; g++) begin : g_sat
      a_count_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          live_count[g*CNT_W+:CNT_W] == '1 && !close && !enable_pass |=>
          live_count[g*CNT_W+:CNT_W] == '1);
    end
  endgenerate

  // An enable passes only after the drain, and the partial close at the
  // drain has already taken every record out of the live set.
  a_enable_live_empty :
  assert property (@(posedge clk) disable iff (!rst_n) enable_pass |-> !live_has_rec);

  // Two queued close events cover the shortest spacing of two closes,
  // whatever the unit sources raise.
  a_close_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !close_event_drop);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_close_queue_two :
  cover property (@(posedge clk) disable iff (!rst_n) close_queue_count == 2'd2);
  c_rot_close :
  cover property (@(posedge clk) disable iff (!rst_n) close_full);
  c_partial_close :
  cover property (@(posedge clk) disable iff (!rst_n) close_partial);
  c_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      live_count[CNT_W-1:0] == '1 && rec_valid_s1 && !close);
  c_read_at_close :
  cover property (@(posedge clk) disable iff (!rst_n) close && apb_read_decided && stat_word);

endmodule

bind mbt_reg mbt_reg_stats_sva #(
    .CNT_N   (MBT_STAT_CNT_N),
    .CNT_W   (MBT_STAT_CNT_W),
    .HEAT_TAP(MBT_STAT_HEAT_TAP)
) u_mbt_reg_stats_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .mbt_reg_enable   (mbt_reg_enable),
    .mbt_chk_rec_valid(mbt_chk_rec_valid),
    .enable_pass      (mbt_reg_enable_pass),
    .close            (u_stats.mbt_reg_close),
    .close_full       (u_stats.mbt_reg_close_full),
    .close_partial    (u_stats.mbt_reg_close_partial),
    .live_has_rec     (u_stats.mbt_reg_live_has_rec),
    .rec_valid_s1     (u_stats.mbt_reg_rec_valid_s1),
    .heat_pipe        (u_stats.mbt_reg_heat_pipe),
    .live_count       (u_stats.mbt_reg_live_count),
    .snap_count       (u_stats.mbt_reg_snap_count),
    .rotations        (u_stats.mbt_reg_rotations),
    .snap_ma_sum      (u_stats.mbt_reg_snap_ma_sum),
    .snap_heat_lim    (u_stats.mbt_reg_snap_heat_lim),
    .apb_read_decided (u_apb.mbt_reg_decide && !mbt_pwrite && !u_apb.mbt_reg_refuse),
    .stat_word        (mbt_reg_read_word >= MBT_RA_STAT_ROTATIONS && mbt_reg_read_word <= MBT_RA_STAT_ECG_GATE &&
                       mbt_paddr[15:12] == 4'h0),
    .close_event_drop (u_evt.mbt_reg_rot_slot_drop),
    .close_queue_count(u_evt.mbt_reg_rot_count)
);
