// ============================================================================
// mbt_chk_sva.sv : checker and safe-state assertions
// ============================================================================

module mbt_chk_sva (
    clk,
    rst_n,
    mbt_lim_rec_valid,
    mbt_lim_rec,
    mbt_reg_hist_clear,
    mbt_reg_cfg_nviews,
    mbt_chk_rec_valid,
    mbt_chk_rec,
    mbt_chk_fin_valid,
    mbt_chk_fin_ma,
    mbt_chk_safe,
    mbt_chk_cause,
    mbt_chk_view_timeout,
    mbt_chk_evt_valid,
    mbt_chk_evt_code,
    mbt_chk_evt_data,
    evt_count,
    evt_lost,
    mbt_glk_cause,
    mbt_reg_safe_clear,
    mbt_reg_enable,
    mbt_ing_busy,
    mbt_reg_cfg_ma_min,
    mbt_reg_cfg_ma_max,
    mbt_reg_cfg_kv,
    mbt_reg_cfg_heat_kheat,
    mbt_reg_cfg_heat_shift,
    mbt_reg_cfg_heat_kcool,
    mbt_chk_act_up,
    mbt_chk_act_power,
    mbt_chk_act_limit,
    mbt_chk_act_budget,
    mbt_chk_act_fallback,
    mbt_chk_ref,
    mbt_chk_ref_d1,
    mbt_chk_ref_d3,
    mbt_reg_cfg_load,
    mbt_chk_sum,
    mbt_chk_heat,
    cap_fail,
    backward,
    expire,
    watchdog_fire,
    heat_test,
    step_now,
    heat_decayed,
    heat_decayed2,
    decay_step,
    kcool_seen
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_lim_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_lim_rec;
  input wire mbt_reg_hist_clear;
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  input wire mbt_chk_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_chk_rec;
  input wire mbt_chk_fin_valid;
  input wire [MBT_MA_W-1:0] mbt_chk_fin_ma;
  input wire mbt_chk_safe;
  input wire [MBT_CAUSE_W-1:0] mbt_chk_cause;
  input wire mbt_chk_view_timeout;
  input wire mbt_chk_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_chk_evt_code;
  input wire [MBT_EVT_DATA_W-1:0] mbt_chk_evt_data;
  input wire [1:0] evt_count;
  input wire evt_lost;
  input wire [MBT_CAUSE_W-1:0] mbt_glk_cause;
  input wire mbt_reg_safe_clear;
  input wire mbt_reg_enable;
  input wire mbt_ing_busy;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_max;
  input wire [MBT_KV_W-1:0] mbt_reg_cfg_kv;
  input wire [15:0] mbt_reg_cfg_heat_kheat;
  input wire [5:0] mbt_reg_cfg_heat_shift;
  input wire [31:0] mbt_reg_cfg_heat_kcool;
  input wire [MBT_MA_W-1:0] mbt_chk_act_up;
  input wire [MBT_POWER_W-1:0] mbt_chk_act_power;
  input wire [MBT_HEAT_W-1:0] mbt_chk_act_limit;
  input wire [MBT_BUDGET_W-1:0] mbt_chk_act_budget;
  input wire [MBT_MA_W-1:0] mbt_chk_act_fallback;
  input wire [MBT_MA_W-1:0] mbt_chk_ref;
  input wire [MBT_MA_W-1:0] mbt_chk_ref_d1;
  input wire [MBT_MA_W-1:0] mbt_chk_ref_d3;
  input wire mbt_reg_cfg_load;
  input wire [MBT_BUDGET_W-1:0] mbt_chk_sum;
  input wire [MBT_HEAT_W-1:0] mbt_chk_heat;
  input wire cap_fail;
  input wire backward;
  input wire expire;
  input wire watchdog_fire;
  input wire heat_test;
  input wire step_now;
  input wire [MBT_HEAT_W-1:0] heat_decayed;
  input wire [MBT_HEAT_W-1:0] heat_decayed2;
  input wire [6:0] decay_step;
  input wire [31:0] kcool_seen;

  localparam SAFE_BOUND = 8;

  wire [MBT_MA_W-1:0] fin = mbt_chk_fin_ma;

  wire [63:0] heat_k = 64'(mbt_reg_cfg_kv) * 64'(mbt_reg_cfg_heat_kheat);
  wire [63:0] heat_add = (heat_k * 64'(fin)) >> mbt_reg_cfg_heat_shift;
  wire [63:0] heat_cool = (64'(mbt_chk_heat) * 64'(mbt_reg_cfg_heat_kcool)) >> 32;
  wire [63:0] heat_after = 64'(mbt_chk_heat) - heat_cool + heat_add;

  // timeout of a block enabled in the cycle before it
  logic enable_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_q <= 1'b0;
    else enable_q <= mbt_reg_enable;
  end
  wire timeout_enabled = mbt_chk_view_timeout && enable_q;

  // cycles since each kind of cause, for the bound of the safe state
  int unsigned since_cause;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_cause <= 0;
    else if ((mbt_glk_cause != 0) || cap_fail || backward || watchdog_fire || timeout_enabled)
      since_cause <= 1;
    else if (since_cause != 0 && since_cause < SAFE_BOUND + 1) since_cause <= since_cause + 1;
    else since_cause <= 0;
  end

  // ==========================================================================
  // Pipeline and outputs
  // ==========================================================================
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_chk_rec_valid |-> $past(
      mbt_lim_rec_valid, MBT_CHK_LAT
  ));

  a_final_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid == mbt_chk_rec_valid &&
      (!mbt_chk_rec_valid || mbt_chk_fin_ma == mbt_chk_rec[MBT_REC_MAFIN_LSB+:MBT_MA_W]));

  // ==========================================================================
  // Every final setpoint meets every cap
  // ==========================================================================
  a_min :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_chk_fin_valid |-> fin >= mbt_reg_cfg_ma_min);

  a_max :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_chk_fin_valid |-> fin <= mbt_reg_cfg_ma_max);

  a_power :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid |-> 32'(mbt_reg_cfg_kv) * 32'(fin) <= mbt_chk_act_power);

  // against the reference read in the limiter's loop stage
  a_slew_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid |-> 17'(fin) <= 17'($past(mbt_chk_ref_d3, MBT_CHK_LAT)) + 17'(mbt_chk_act_up));

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid |-> 33'(mbt_chk_sum) + 33'(fin) <= 33'(mbt_chk_act_budget));

  a_heat :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid |-> heat_after <= 64'(mbt_chk_act_limit));

  // Final setpoints of the last N - 1 views, kept apart from the unit's own
  // window. A slot not written since the last clear counts as min.
  int unsigned window_q[$];
  longint unsigned window_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q.delete();
      window_total <= 0;
    end else if (mbt_reg_hist_clear) begin
      window_q.delete();
      for (int i = 1; i < int'(mbt_reg_cfg_nviews); i++) window_q.push_back(32'(mbt_reg_cfg_ma_min));
      window_total <= longint'(mbt_reg_cfg_nviews - 1) * longint'(mbt_reg_cfg_ma_min);
    end else if (mbt_chk_fin_valid && window_q.size() != 0) begin
      window_total <= window_total + longint'(fin) - longint'(window_q[$]);
      void'(window_q.pop_back());
      window_q.push_front(32'(fin));
    end
  end

  a_window_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid && window_q.size() != 0 |->
      window_total + longint'(fin) <= longint'(mbt_chk_act_budget));

  // A command leaves unchanged unless the safe state replaced it
  a_command_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid && !mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE] |->
      fin == $past(mbt_lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W], MBT_CHK_LAT));

  // ==========================================================================
  // Shared decay pipeline
  // ==========================================================================
  wire [63:0] decay_1 = 64'(mbt_chk_heat) - ((64'(mbt_chk_heat) * 64'(mbt_reg_cfg_heat_kcool)) >> 32);
  wire [63:0] decay_2 = 64'(heat_decayed) - ((64'(heat_decayed) * 64'(mbt_reg_cfg_heat_kcool)) >> 32);

  a_decay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      decay_step == 7'd0 && kcool_seen == mbt_reg_cfg_heat_kcool
      |-> 64'(heat_decayed) == decay_1 && 64'(heat_decayed2) == decay_2);

  a_decay_ready_for_heat_test :
  assert property (@(posedge clk) disable iff (!rst_n) heat_test |-> decay_step[3:0] == 4'd0);

  a_decay_ready_for_cooling :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_now |-> decay_step[3:0] == 4'd0 && kcool_seen == mbt_reg_cfg_heat_kcool);

  // a cooling step takes the decay of the present heat with the present k_cool
  a_cooling_present_decay :
  assert property (@(posedge clk) disable iff (!rst_n) step_now |-> 64'(heat_decayed) == decay_1);

  a_heat_pipeline_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(mbt_lim_rec_valid && mbt_chk_fin_valid));

  a_decay_ready_for_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_chk_fin_valid |-> decay_step == 7'd0);

  // ==========================================================================
  // Safe state
  // ==========================================================================
  a_safe_in_reset :
  assert property (@(posedge clk) !rst_n |-> mbt_chk_safe);

  a_safe_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_cause == SAFE_BOUND |-> mbt_chk_safe || $past(
      mbt_reg_safe_clear, 1
  ) || $past(
      mbt_reg_safe_clear, 2
  ) || $past(
      mbt_reg_safe_clear, 3
  ) || $past(
      mbt_reg_safe_clear, 4
  ) || $past(
      mbt_reg_safe_clear, 5
  ) || $past(
      mbt_reg_safe_clear, 6
  ) || $past(
      mbt_reg_safe_clear, 7
  ));

  a_link_cause_next :
  assert property (@(posedge clk) disable iff (!rst_n) (mbt_glk_cause != 0) |=> mbt_chk_safe);

  a_failure_next :
  assert property (@(posedge clk) disable iff (!rst_n) cap_fail |=> mbt_chk_safe);

  a_timeout_safe :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_enabled |-> mbt_chk_safe);

  // the timeout cycle is a detection cycle, so a clear there keeps the cause
  a_clear_in_timeout_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_safe_clear && timeout_enabled |=> mbt_chk_safe && mbt_chk_cause[MBT_CAUSE_WATCHDOG]);

  // a timeout while disabled ends a halted candidate and adds no cause
  a_timeout_disabled_no_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire && !mbt_reg_enable |=> mbt_chk_cause[MBT_CAUSE_WATCHDOG] == ($past(
      mbt_chk_cause[MBT_CAUSE_WATCHDOG]
  ) && !$past(
      mbt_reg_safe_clear
  )));

  a_clear_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_safe_clear && (mbt_glk_cause == 0) && !cap_fail && !backward && !mbt_chk_view_timeout
      |=> !mbt_chk_safe || mbt_chk_view_timeout);

  a_cause_with_safe :
  assert property (@(posedge clk) disable iff (!rst_n) (mbt_chk_cause != 0) == mbt_chk_safe);

  a_safe_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_rec_valid && mbt_chk_safe |-> mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE]);

  a_safe_record_setpoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_rec_valid && mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE] |->
      fin <= mbt_chk_act_fallback || fin == mbt_reg_cfg_ma_min);

  // Safe state from the record's loop stage, MBT_CHK_REF_DELAY cycles before
  // it entered, up to the cycle in which it leaves
  localparam SEEN_SPAN = MBT_CHK_REF_DELAY + MBT_CHK_LAT;
  logic [SEEN_SPAN-1:0] safe_hist;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) safe_hist <= {SEEN_SPAN{1'b1}};
    else safe_hist <= {safe_hist[SEEN_SPAN-2:0], mbt_chk_safe};
  end
  wire saw_safe = mbt_chk_safe || (|safe_hist);

  a_saw_safe_leaves_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_rec_valid && saw_safe |-> mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE] &&
      (fin <= mbt_chk_act_fallback || fin == mbt_reg_cfg_ma_min));

  a_unseen_not_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_rec_valid && !saw_safe && !$past(mbt_lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE], MBT_CHK_LAT)
      |-> !mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE]);

  // the reference read in a safe cycle is at or below the fallback of that cycle
  a_ref_lowered_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_safe |=> mbt_chk_ref_d1 == (($past(mbt_chk_ref) < $past(mbt_chk_act_fallback)) ?
                                          $past(mbt_chk_ref) : $past(mbt_chk_act_fallback)));

  // Final setpoint against the previous one, from the first after a history
  // clear or a register load
  logic            prev_known;
  logic [MBT_MA_W-1:0] prev_fin;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prev_known <= 1'b0;
    else if (mbt_reg_hist_clear || mbt_reg_cfg_load) prev_known <= 1'b0;
    else if (mbt_chk_fin_valid) begin
      prev_known <= 1'b1;
      prev_fin   <= fin;
    end
  end

  a_final_slew :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid && prev_known |-> 17'(fin) <= 17'(prev_fin) + 17'(mbt_chk_act_up));

  a_no_timeout_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mbt_reg_enable && !mbt_ing_busy |-> ##1 !mbt_chk_view_timeout);

  // only a clear with no cause present lowers the safe state
  a_only_clear_lowers :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(mbt_chk_safe) |-> $past(mbt_reg_safe_clear && (mbt_glk_cause == 0) && !cap_fail &&
                                    !backward && !watchdog_fire && !timeout_enabled));

  // a command above max or below min is in safe state six cycles after the
  // limiter's record
  a_cap_from_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && ((mbt_lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W] > mbt_reg_cfg_ma_max) ||
                            (mbt_lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W] < mbt_reg_cfg_ma_min))
      |-> ##MBT_CHK_CAP_SAFE mbt_chk_safe);

  // ==========================================================================
  // Events
  // ==========================================================================
  // Cause bits as the event log shows them, including the event leaving now
  wire [MBT_CAUSE_W-1:0] evt_bits = mbt_chk_evt_data[MBT_CAUSE_W-1:0];
  wire evt_entry = mbt_chk_evt_valid && mbt_chk_evt_code == MBT_EVT_SAFE_ENTRY;
  wire evt_clear = mbt_chk_evt_valid && mbt_chk_evt_code == MBT_EVT_SAFE_CLEAR;
  wire evt_fail = mbt_chk_evt_valid && mbt_chk_evt_code == MBT_EVT_CHK_FAIL;

  logic [MBT_CAUSE_W-1:0] logged;
  logic [MBT_CAUSE_W-1:0] logged_now;
  logic                   last_entry;
  logic                   last_entry_now;

  always_comb begin
    logged_now = logged;
    last_entry_now = last_entry;
    if (evt_entry) begin
      logged_now = logged | evt_bits;
      last_entry_now = 1'b1;
    end
    if (evt_clear) begin
      logged_now = logged & ~evt_bits;
      last_entry_now = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logged     <= MBT_CAUSE_W'(1) << MBT_CAUSE_RESET;
      last_entry <= 1'b1;
    end else begin
      logged     <= logged_now;
      last_entry <= last_entry_now;
    end
  end

  a_evt_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !evt_lost);

  a_evt_head_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_evt_valid == ($past(evt_count) != 2'd0));

  a_evt_known_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_evt_valid |-> evt_entry || evt_clear || evt_fail);

  // a clear only of causes whose entry is already in the log
  a_evt_clear_after_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_clear |-> evt_bits != 0 && (evt_bits & ~logged) == 0 &&
                    mbt_chk_evt_data[MBT_EVT_DATA_W-1:MBT_CAUSE_W] == 0);

  a_evt_entry_new_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_entry |-> evt_bits != 0 && (evt_bits & logged) == 0 &&
                    mbt_chk_evt_data[MBT_EVT_DATA_W-1:MBT_CAUSE_W] == 0);

  // the entry of a check failure leaves right after the failure
  a_evt_cap_entry_after_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_entry && evt_bits[MBT_CAUSE_CAP] |-> $past(evt_fail));

  // with nothing waiting, the log agrees with the cause set and safe state
  a_evt_quiet_log_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_count == 2'd0 |-> logged_now == mbt_chk_cause && (logged_now != 0) == mbt_chk_safe);

  // and its last safe event is an entry exactly while safe state is high
  a_evt_quiet_last_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_count == 2'd0 |-> last_entry_now == mbt_chk_safe);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_cause_cap :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mbt_chk_cause[MBT_CAUSE_CAP]));
  c_cause_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mbt_chk_cause[MBT_CAUSE_WATCHDOG]));
  c_cause_backward :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mbt_chk_cause[MBT_CAUSE_BACKWARD]));
  c_cause_readback :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mbt_chk_cause[MBT_CAUSE_READBACK]));
  c_cause_ack :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mbt_chk_cause[MBT_CAUSE_ACK]));
  c_cause_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mbt_chk_cause[MBT_CAUSE_OVERFLOW]));
  c_clear_with_cause :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_safe_clear && (cap_fail || backward || mbt_chk_view_timeout || |mbt_glk_cause));
  c_clear_in_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_reg_safe_clear && timeout_enabled);
  c_timeout_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) expire && !mbt_reg_enable);
  c_cap_fail :
  cover property (@(posedge clk) disable iff (!rst_n) cap_fail);
  c_safe_reduced :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_rec_valid && mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE_REDUCED]);
  c_evt_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) evt_count == 2'd3);
  c_evt_clear_after_cap_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_clear && evt_bits[MBT_CAUSE_CAP] && $past(evt_entry && evt_bits[MBT_CAUSE_CAP]));
  c_evt_merged_entry :
  cover property (@(posedge clk) disable iff (!rst_n) evt_entry && $countones(evt_bits) > 1);
  c_cap_cut_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_rec_valid && mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT] && !mbt_chk_safe);

endmodule

bind mbt_chk mbt_chk_sva u_mbt_chk_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mbt_lim_rec_valid     (mbt_lim_rec_valid),
    .mbt_lim_rec           (mbt_lim_rec),
    .mbt_reg_hist_clear    (mbt_reg_hist_clear),
    .mbt_reg_cfg_nviews    (mbt_reg_cfg_nviews),
    .mbt_chk_rec_valid     (mbt_chk_rec_valid),
    .mbt_chk_rec           (mbt_chk_rec),
    .mbt_chk_fin_valid     (mbt_chk_fin_valid),
    .mbt_chk_fin_ma        (mbt_chk_fin_ma),
    .mbt_chk_safe          (mbt_chk_safe),
    .mbt_chk_cause         (mbt_chk_cause),
    .mbt_chk_view_timeout  (mbt_chk_view_timeout),
    .mbt_chk_evt_valid     (mbt_chk_evt_valid),
    .mbt_chk_evt_code      (mbt_chk_evt_code),
    .mbt_chk_evt_data      (mbt_chk_evt_data),
    .evt_count             (mbt_chk_evt_count),
    .evt_lost              (mbt_chk_evt_need > EVT_DEPTH),
    .mbt_glk_cause         (mbt_glk_cause),
    .mbt_reg_safe_clear    (mbt_reg_safe_clear),
    .mbt_reg_enable        (mbt_reg_enable),
    .mbt_ing_busy          (mbt_ing_busy),
    .mbt_reg_cfg_ma_min    (mbt_reg_cfg_ma_min),
    .mbt_reg_cfg_ma_max    (mbt_reg_cfg_ma_max),
    .mbt_reg_cfg_kv        (mbt_reg_cfg_kv),
    .mbt_reg_cfg_heat_kheat(mbt_reg_cfg_heat_kheat),
    .mbt_reg_cfg_heat_shift(mbt_reg_cfg_heat_shift),
    .mbt_reg_cfg_heat_kcool(mbt_reg_cfg_heat_kcool),
    .mbt_chk_act_up        (mbt_chk_act_up),
    .mbt_chk_act_power     (mbt_chk_act_power),
    .mbt_chk_act_limit     (mbt_chk_act_limit),
    .mbt_chk_act_budget    (mbt_chk_act_budget),
    .mbt_chk_act_fallback  (mbt_chk_act_fallback),
    .mbt_chk_ref           (mbt_chk_ref),
    .mbt_chk_ref_d1        (mbt_chk_ref_d1),
    .mbt_chk_ref_d3        (mbt_chk_ref_d3),
    .mbt_reg_cfg_load      (mbt_reg_cfg_load),
    .mbt_chk_sum           (mbt_chk_sum),
    .mbt_chk_heat          (mbt_chk_heat),
    .cap_fail              (u_safe.mbt_chk_failed),
    .backward              (u_safe.mbt_chk_backward),
    .expire                (u_safe.mbt_chk_expire),
    .watchdog_fire         (u_safe.mbt_chk_watchdog_fire),
    .heat_test             (mbt_chk_valid_s[2]),
    .step_now              (u_hist.mbt_chk_step_now),
    .heat_decayed          (u_hist.mbt_chk_decayed),
    .heat_decayed2         (u_hist.mbt_chk_heat_decayed2),
    .decay_step            (u_hist.mbt_chk_decay_step),
    .kcool_seen            (u_hist.mbt_chk_kcool_seen)
);

bind mbt_chk mbt_heat_sva u_mbt_heat_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_kv     (mbt_reg_cfg_kv),
    .cfg_kheat  (mbt_reg_cfg_heat_kheat),
    .cfg_shift  (mbt_reg_cfg_heat_shift),
    .cfg_kcool  (mbt_reg_cfg_heat_kcool),
    .enable     (mbt_reg_enable),
    .heat_init  (mbt_reg_heat_init),
    .heat       (mbt_chk_heat),
    .limit      (mbt_chk_act_limit),
    .fin_valid  (mbt_chk_fin_valid),
    .fin_ma     (mbt_chk_fin_ma),
    .heat_snap  (u_hist.mbt_chk_snap),
    .fin_snap   (u_hist.mbt_chk_fsnap),
    .add_busy   (|u_hist.mbt_chk_add_stage),
    .decay_in   (u_hist.mbt_chk_decay_source),
    .decay_out  (u_hist.mbt_chk_decay_result),
    .cap_valid  (mbt_chk_verdict_valid),
    .heat_cap   (mbt_chk_heat_cap),
    .view_period(mbt_reg_cfg_view_period),
    .step       (u_hist.mbt_chk_step_now),
    .step_hold  (u_hist.mbt_chk_busy || u_hist.mbt_mod_rec_valid || (u_hist.mbt_chk_settle != 4'd0) || !u_hist.mbt_chk_decay_fresh)
);
