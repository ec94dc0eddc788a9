// ============================================================================
// mbt_ecg_sva.sv : ECG gating unit assertions
// ============================================================================

module mbt_ecg_sva (
    clk,
    rst_n,
    mbt_reg_cfg_ecg_enable,
    mbt_reg_cfg_ecg_tol,
    mbt_reg_cfg_ecg_refract,
    mbt_reg_cfg_ecg_loss,
    mbt_reg_cfg_lookahead,
    mbt_reg_cfg_view_period,
    mbt_reg_cfg_load,
    mbt_reg_shd_ecg_gate,
    mbt_reg_shd_ecg_floor,
    mbt_ang_rec_valid,
    mbt_ang_rec,
    mbt_fit_rec_valid,
    mbt_ecg_weight,
    mbt_ecg_rec_valid,
    mbt_ecg_rec_phase,
    mbt_ecg_rec_weight,
    mbt_ecg_rec_gated,
    mbt_ecg_state,
    mbt_ecg_set_valid,
    mbt_ecg_hist_count,
    mbt_ecg_last_rr,
    mbt_ecg_mean,
    mbt_ecg_r_count,
    mbt_ecg_r_accepted,
    mbt_ecg_edge_ignored,
    mbt_ecg_suspend,
    mbt_ecg_evt_valid,
    mbt_ecg_evt_code,
    mbt_ecg_evt_data,
    mbt_ecg_timer_a,
    mbt_ecg_set_switch,
    mbt_ecg_set_lead,
    mbt_ecg_set_recip,
    mbt_ecg_set_l1,
    mbt_ecg_set_h1,
    mbt_ecg_set_l2,
    mbt_ecg_set_h2,
    mbt_ecg_queue_empty,
    mbt_ecg_queue_full
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic mbt_reg_cfg_ecg_enable;
  input logic [MBT_ECG_TOL_W-1:0] mbt_reg_cfg_ecg_tol;
  input logic [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract;
  input logic [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss;
  input logic [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input logic [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  input logic mbt_reg_cfg_load;
  input logic mbt_reg_shd_ecg_gate;
  input logic [MBT_Q15_W-1:0] mbt_reg_shd_ecg_floor;
  input logic mbt_ang_rec_valid;
  input logic [MBT_REC_W-1:0] mbt_ang_rec;
  input logic mbt_fit_rec_valid;
  input logic [MBT_Q15_W-1:0] mbt_ecg_weight;
  input logic mbt_ecg_rec_valid;
  input logic [MBT_PHASE_W-1:0] mbt_ecg_rec_phase;
  input logic [MBT_Q15_W-1:0] mbt_ecg_rec_weight;
  input logic mbt_ecg_rec_gated;
  input logic [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  input logic mbt_ecg_set_valid;
  input logic [MBT_ECG_COUNT_W-1:0] mbt_ecg_hist_count;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_last_rr;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_mean;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_r_count;
  input logic mbt_ecg_r_accepted;
  input logic mbt_ecg_edge_ignored;
  input logic mbt_ecg_suspend;
  input logic mbt_ecg_evt_valid;
  input logic [MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  input logic [MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_timer_a;
  input logic mbt_ecg_set_switch;
  input logic [MBT_ECG_LEAD_W-1:0] mbt_ecg_set_lead;
  input logic [MBT_ECG_RECIP_W-1:0] mbt_ecg_set_recip;
  input logic [MBT_ECG_THR_W-1:0] mbt_ecg_set_l1;
  input logic [MBT_ECG_THR_W-1:0] mbt_ecg_set_h1;
  input logic [MBT_ECG_THR_W-1:0] mbt_ecg_set_l2;
  input logic [MBT_ECG_THR_W-1:0] mbt_ecg_set_h2;
  input logic mbt_ecg_queue_empty;
  input logic mbt_ecg_queue_full;

  localparam int WIDE_W = 100;
  localparam int RATE_WINDOW = MBT_ECG_REFRACT_MIN;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  // $past reaches back before reset, so history checks wait for it to fill.
  int unsigned since_reset;
  int unsigned since_record;
  logic        seen_record;
  int unsigned since_r_wave;
  logic        seen_r_wave;
  logic        config_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_record <= 0;
      seen_record  <= 1'b0;
    end else if (mbt_ang_rec_valid) begin
      since_record <= 1;
      seen_record  <= 1'b1;
    end else if (since_record < 1000) begin
      since_record <= since_record + 1;
    end
  end

  // Cycles from the pulse of the last accepted R wave, within one period of
  // the ECG enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_r_wave <= 0;
      seen_r_wave  <= 1'b0;
    end else if (!mbt_reg_cfg_ecg_enable) begin
      since_r_wave <= 0;
      seen_r_wave  <= 1'b0;
    end else if (mbt_ecg_r_accepted) begin
      since_r_wave <= 1;
      seen_r_wave  <= 1'b1;
    end else if (since_r_wave != 32'hFFFF_FFFF) begin
      since_r_wave <= since_r_wave + 1;
    end
  end

  // The rate and timing rules below rely on a configuration that the
  // register unit accepts.
  assign config_legal = (mbt_reg_cfg_ecg_tol != '0) && (mbt_reg_cfg_ecg_tol < MBT_ECG_TOL_ONE) &&
      (mbt_reg_cfg_ecg_refract >= MBT_ECG_REFRACT_MIN) &&
      (mbt_reg_cfg_ecg_refract < mbt_reg_cfg_ecg_loss);

  // ==========================================================================
  // Reset values
  // ==========================================================================
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  a_reset_outputs :
  assert property (@(posedge clk) (!rst_n && reset_seen) |->
      !mbt_ecg_rec_valid && mbt_ecg_rec_phase == '0 && mbt_ecg_rec_weight == '0 &&
      !mbt_ecg_rec_gated && mbt_ecg_state == MBT_ECG_ST_ACQUIRE && !mbt_ecg_set_valid &&
      mbt_ecg_hist_count == '0 && mbt_ecg_last_rr == '0 && mbt_ecg_mean == '0 &&
      mbt_ecg_r_count == '0 && !mbt_ecg_r_accepted && !mbt_ecg_edge_ignored &&
      !mbt_ecg_suspend && !mbt_ecg_evt_valid && mbt_ecg_evt_code == MBT_EVT_NONE &&
      mbt_ecg_evt_data == '0 && mbt_ecg_timer_a == '0 && mbt_ecg_set_recip == '0 &&
      mbt_ecg_set_lead == '0 && mbt_ecg_queue_empty && mbt_ecg_weight == MBT_Q15_ONE)
  else $error("ECG output not at its reset value");

  // ==========================================================================
  // Records
  // ==========================================================================
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid && seen_record |-> since_record >= MBT_ECG_II)
  else $error("records closer than MBT_ECG_II");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid |-> ##MBT_ECG_LAT mbt_ecg_rec_valid)
  else $error("record weight not formed after MBT_ECG_LAT cycles");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_rec_valid |-> since_reset >= MBT_ECG_LAT && $past(
      mbt_ang_rec_valid, MBT_ECG_LAT
  ))
  else $error("record weight without a record");

  // Window copies kept here from the shadow registers, loaded like the
  // unit's own. A commit record takes the new copies, a load in its sample
  // cycle does not.
  logic                   copy_gate;
  logic [  MBT_Q15_W-1:0] copy_floor;
  logic                   commit_in;
  logic                   gate_in;
  logic [  MBT_Q15_W-1:0] floor_in;
  logic                   gated_at_sample;
  logic [  MBT_Q15_W-1:0] floor_at_sample;
  logic [MBT_PHASE_W-1:0] phase_at_sample;

  assign commit_in = mbt_ang_rec_valid && mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT];
  assign gate_in   = commit_in ? mbt_reg_shd_ecg_gate : copy_gate;
  assign floor_in  = commit_in ? mbt_reg_shd_ecg_floor : copy_floor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_gate  <= 1'b0;
      copy_floor <= '0;
    end else if (mbt_reg_cfg_load || commit_in) begin
      copy_gate  <= mbt_reg_shd_ecg_gate;
      copy_floor <= mbt_reg_shd_ecg_floor;
    end
  end

  // Phase of the record from A(s), d, VIEW_PERIOD and the set in use in its
  // sample cycle, in wide arithmetic. A record that mixed two sets, or took
  // them in another cycle, shows a different phase.
  function automatic logic [MBT_PHASE_W-1:0] phase_of(
      input logic [MBT_ECG_TIME_W-1:0] timer, input logic [MBT_LOOKAHEAD_W-1:0] ahead,
      input logic [MBT_PERIOD_W-1:0] period, input logic [MBT_ECG_RECIP_W-1:0] recip,
      input logic [MBT_ECG_LEAD_W-1:0] lead);
    logic [WIDE_W-1:0] elapsed;
    logic [WIDE_W-1:0] product;
    elapsed = WIDE_W'(timer) + WIDE_W'(ahead) * WIDE_W'(period);
    product = (elapsed * WIDE_W'(recip)) >> (16 + lead);
    return product[MBT_PHASE_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gated_at_sample <= 1'b0;
      floor_at_sample <= '0;
      phase_at_sample <= '0;
    end else if (mbt_ang_rec_valid) begin
      gated_at_sample <= mbt_reg_cfg_ecg_enable && mbt_ecg_state == MBT_ECG_ST_GATING && gate_in;
      floor_at_sample <= (floor_in > MBT_Q15_ONE) ? MBT_Q15_ONE : floor_in;
      phase_at_sample <= mbt_reg_cfg_ecg_enable ?
          phase_of(mbt_ecg_timer_a, mbt_reg_cfg_lookahead, mbt_reg_cfg_view_period,
                   mbt_ecg_set_recip, mbt_ecg_set_lead) : '0;
    end
  end

  a_gated_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_rec_valid |-> mbt_ecg_rec_gated == gated_at_sample)
  else $error("gated flag differs from state and gating in the sample cycle");

  a_weight_not_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_rec_valid && !gated_at_sample |-> mbt_ecg_rec_weight == MBT_Q15_ONE)
  else $error("record outside GATING or with gating off got a weight below 1.0");

  a_weight_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_rec_valid && gated_at_sample |->
      mbt_ecg_rec_weight >= floor_at_sample && mbt_ecg_rec_weight <= MBT_Q15_ONE)
  else $error("gated weight outside floor to 1.0");

  a_phase_one_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_rec_valid |-> mbt_ecg_rec_phase == phase_at_sample)
  else $error("record phase not formed from the set and timer of its sample cycle");

  a_head_range :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_ecg_weight <= MBT_Q15_ONE)
  else $error("weight queue head above 1.0");

  // ==========================================================================
  // Weight queue
  // ==========================================================================
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_rec_valid |-> !mbt_ecg_queue_full || mbt_fit_rec_valid)
  else $error("weight pushed into a full queue");

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid |-> !mbt_ecg_queue_empty)
  else $error("weight queue popped empty");

  // ==========================================================================
  // Set in use
  // ==========================================================================
  // Every field changes in one cycle, after a switch or with the ECG enable
  // off, and the fields agree with each other. The agreement is checked
  // after each switch and in each sample cycle, which keeps the wide
  // division out of every other cycle.
  function automatic logic set_consistent(
      input logic [MBT_ECG_TIME_W-1:0] mean, input logic [MBT_ECG_LEAD_W-1:0] lead,
      input logic [MBT_ECG_RECIP_W-1:0] recip, input logic [MBT_ECG_TOL_W-1:0] tol,
      input logic [MBT_ECG_THR_W-1:0] l1, input logic [MBT_ECG_THR_W-1:0] h1,
      input logic [MBT_ECG_THR_W-1:0] l2, input logic [MBT_ECG_THR_W-1:0] h2);
    logic [WIDE_W-1:0] margin;
    logic [WIDE_W-1:0] expect_recip;
    logic [WIDE_W-1:0] wide_mean;
    if (mean == '0) begin
      return lead == '0 && recip == '0 && l1 == '0 && h1 == '0 && l2 == '0 && h2 == '0;
    end
    wide_mean    = WIDE_W'(mean);
    margin       = (wide_mean * WIDE_W'(tol)) >> 16;
    expect_recip = ((WIDE_W'(1) << (32 + lead)) - 1) / wide_mean;
    return (mean >> lead) == 32'd1 && expect_recip == WIDE_W'(recip) &&
        WIDE_W'(l1) == ((wide_mean - margin) & ((WIDE_W'(1) << MBT_ECG_THR_W) - 1)) &&
        WIDE_W'(h1) == wide_mean + margin &&
        WIDE_W'(l2) == ((2 * wide_mean - margin) & ((WIDE_W'(1) << MBT_ECG_THR_W) - 1)) &&
        WIDE_W'(h2) == 2 * wide_mean + margin;
  endfunction

  a_set_together :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 1 && $changed(
      {
        mbt_ecg_mean,
        mbt_ecg_set_lead,
        mbt_ecg_set_recip,
        mbt_ecg_set_l1,
        mbt_ecg_set_h1,
        mbt_ecg_set_l2,
        mbt_ecg_set_h2
      }
  ) |-> $past(
      mbt_ecg_set_switch || !mbt_reg_cfg_ecg_enable
  ))
  else $error("set in use changed without a switch");

  a_set_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && config_legal && mbt_reg_cfg_ecg_enable &&
      (mbt_ang_rec_valid || $past(mbt_ecg_set_switch)) |-> set_consistent(
      mbt_ecg_mean,
      mbt_ecg_set_lead,
      mbt_ecg_set_recip,
      mbt_reg_cfg_ecg_tol,
      mbt_ecg_set_l1,
      mbt_ecg_set_h1,
      mbt_ecg_set_l2,
      mbt_ecg_set_h2
  ))
  else $error("set in use not formed from one mean");

  a_set_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_set_switch && config_legal |-> seen_r_wave &&
      since_r_wave + 1 <= MBT_ECG_SET_LAT)
  else $error("set switched more than MBT_ECG_SET_LAT cycles after its interval");

  a_set_valid_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_evt_valid && mbt_ecg_evt_code == MBT_EVT_ECG_CLEAR |-> !mbt_ecg_set_valid)
  else $error("set valid after a clear of the history");

  // ==========================================================================
  // States
  // ==========================================================================
  logic [MBT_ECG_ST_W-1:0] state_prev;
  logic                    enable_prev;
  logic                    gating_event;
  logic                    clear_event;
  logic                    suspend_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev  <= MBT_ECG_ST_ACQUIRE;
      enable_prev <= 1'b0;
    end else begin
      state_prev  <= mbt_ecg_state;
      enable_prev <= mbt_reg_cfg_ecg_enable;
    end
  end

  assign gating_event  = mbt_ecg_evt_valid && mbt_ecg_evt_code == MBT_EVT_ECG_GATING;
  assign clear_event   = mbt_ecg_evt_valid && mbt_ecg_evt_code == MBT_EVT_ECG_CLEAR;
  assign suspend_event = mbt_ecg_evt_valid && mbt_ecg_evt_code == MBT_EVT_ECG_SUSPEND;

  a_state_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_state == MBT_ECG_ST_ACQUIRE || mbt_ecg_state == MBT_ECG_ST_GATING ||
      mbt_ecg_state == MBT_ECG_ST_SUSPENDED)
  else $error("illegal ECG state code");

  a_enable_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && !enable_prev |-> mbt_ecg_state == MBT_ECG_ST_ACQUIRE &&
      !mbt_ecg_set_valid && mbt_ecg_hist_count == '0 && !mbt_ecg_evt_valid)
  else $error("ECG enable off did not hold ACQUIRE and an empty history");

  a_acquire_to_suspended :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_prev == MBT_ECG_ST_ACQUIRE |-> mbt_ecg_state != MBT_ECG_ST_SUSPENDED)
  else $error("ACQUIRE went to SUSPENDED");

  a_acquire_to_gating :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && state_prev == MBT_ECG_ST_ACQUIRE && mbt_ecg_state == MBT_ECG_ST_GATING
      |-> $past(
      mbt_ecg_set_switch
  ) && gating_event && mbt_ecg_set_valid && mbt_ecg_evt_data == mbt_ecg_mean)
  else $error("ACQUIRE left for GATING without a set switch");

  a_gating_to_suspended :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_prev == MBT_ECG_ST_GATING && mbt_ecg_state == MBT_ECG_ST_SUSPENDED) ==
      (mbt_ecg_suspend))
  else $error("SUSPENDED entered without its pulse, or pulse without the entry");

  a_suspend_event :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_ecg_suspend == suspend_event)
  else $error("SUSPEND event and pulse differ");

  a_gating_to_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_prev == MBT_ECG_ST_GATING && mbt_ecg_state == MBT_ECG_ST_ACQUIRE |->
      !enable_prev || (clear_event && mbt_ecg_evt_data[31:30] == MBT_ECG_CLR_LOSS))
  else $error("GATING went to ACQUIRE without a loss");

  a_suspended_to_gating :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_prev == MBT_ECG_ST_SUSPENDED && mbt_ecg_state == MBT_ECG_ST_GATING |->
      mbt_ecg_r_accepted && gating_event && mbt_ecg_evt_data == mbt_ecg_mean)
  else $error("SUSPENDED left for GATING without an R wave");

  a_suspended_to_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_prev == MBT_ECG_ST_SUSPENDED && mbt_ecg_state == MBT_ECG_ST_ACQUIRE |->
      !enable_prev || clear_event)
  else $error("SUSPENDED went to ACQUIRE without a clear");

  a_clear_r_wave :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_event && mbt_ecg_evt_data[31:30] == MBT_ECG_CLR_RWAVE |->
      mbt_ecg_r_accepted && state_prev == MBT_ECG_ST_SUSPENDED)
  else $error("CLEAR by R wave without an R wave in SUSPENDED");

  a_event_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_evt_valid |->
      (gating_event && mbt_ecg_state == MBT_ECG_ST_GATING) ||
      (clear_event && mbt_ecg_state == MBT_ECG_ST_ACQUIRE &&
       mbt_ecg_evt_data[31:30] != 2'd3) ||
      (suspend_event && mbt_ecg_state == MBT_ECG_ST_SUSPENDED))
  else $error("event code does not match the new state");

  // ==========================================================================
  // Trigger
  // ==========================================================================
  a_refractory :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_r_accepted && seen_r_wave |-> since_r_wave >= mbt_reg_cfg_ecg_refract)
  else $error("R wave accepted within the refractory time");

  a_ignored_refractory :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_edge_ignored |-> seen_r_wave && since_r_wave < mbt_reg_cfg_ecg_refract)
  else $error("edge ignored outside the refractory time");

  a_edge_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_r_accepted || mbt_ecg_edge_ignored |-> enable_prev)
  else $error("edge taken with the ECG enable off");

  a_last_rr :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_r_accepted && seen_r_wave |-> mbt_ecg_last_rr == since_r_wave)
  else $error("last interval differs from the spacing of the R waves");

  a_r_count :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 1 |->
      mbt_ecg_r_count == $past(
      mbt_ecg_r_count
  ) + 32'(mbt_ecg_r_accepted))
  else $error("R-wave count does not follow the accepted R waves");

  // ==========================================================================
  // Pulses and events
  // ==========================================================================
  logic [RATE_WINDOW-1:0] event_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) event_history <= '0;
    else event_history <= {event_history[RATE_WINDOW-2:0], mbt_ecg_evt_valid};
  end

  a_pulse_r_wave :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_r_accepted |=> !mbt_ecg_r_accepted)
  else $error("R-wave pulse wider than one cycle");

  a_pulse_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_edge_ignored |=> !mbt_ecg_edge_ignored)
  else $error("ignored-edge pulse wider than one cycle");

  a_pulse_suspend :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_ecg_suspend |=> !mbt_ecg_suspend)
  else $error("SUSPENDED pulse wider than one cycle");

  a_pulse_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_rec_valid |=> !mbt_ecg_rec_valid)
  else $error("record pulse wider than one cycle");

  // Two events in consecutive cycles are two events, each one cycle wide.
  a_event_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_evt_valid && event_history[0] |->
      clear_event && (($past(
      mbt_ecg_evt_code
  ) == MBT_EVT_ECG_SUSPEND) || ($past(
      mbt_ecg_evt_code
  ) == MBT_EVT_ECG_CLEAR)))
  else $error("events in consecutive cycles other than a clear after a suspend or clear");

  a_event_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_legal && mbt_ecg_evt_valid |->
      $countones(event_history[RATE_WINDOW-2:0]) <= 1)
  else $error("more than two ECG events in MBT_ECG_REFRACT_MIN cycles");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_gated_reduced :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_rec_valid && mbt_ecg_rec_weight < MBT_Q15_ONE);
  c_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_r_accepted && state_prev == MBT_ECG_ST_SUSPENDED &&
      mbt_ecg_state == MBT_ECG_ST_SUSPENDED);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_ecg_queue_full);

endmodule

bind mbt_ecg mbt_ecg_sva u_mbt_ecg_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .mbt_reg_cfg_ecg_enable (mbt_reg_cfg_ecg_enable),
    .mbt_reg_cfg_ecg_tol    (mbt_reg_cfg_ecg_tol),
    .mbt_reg_cfg_ecg_refract(mbt_reg_cfg_ecg_refract),
    .mbt_reg_cfg_ecg_loss   (mbt_reg_cfg_ecg_loss),
    .mbt_reg_cfg_lookahead  (mbt_reg_cfg_lookahead),
    .mbt_reg_cfg_view_period(mbt_reg_cfg_view_period),
    .mbt_reg_cfg_load       (mbt_reg_cfg_load),
    .mbt_reg_shd_ecg_gate   (mbt_reg_shd_ecg_gate),
    .mbt_reg_shd_ecg_floor  (mbt_reg_shd_ecg_floor),
    .mbt_ang_rec_valid      (mbt_ang_rec_valid),
    .mbt_ang_rec            (mbt_ang_rec),
    .mbt_fit_rec_valid      (mbt_fit_rec_valid),
    .mbt_ecg_weight         (mbt_ecg_weight),
    .mbt_ecg_rec_valid      (mbt_ecg_rec_valid),
    .mbt_ecg_rec_phase      (mbt_ecg_rec_phase),
    .mbt_ecg_rec_weight     (mbt_ecg_rec_weight),
    .mbt_ecg_rec_gated      (mbt_ecg_rec_gated),
    .mbt_ecg_state          (mbt_ecg_state),
    .mbt_ecg_set_valid      (mbt_ecg_set_valid),
    .mbt_ecg_hist_count     (mbt_ecg_hist_count),
    .mbt_ecg_last_rr        (mbt_ecg_last_rr),
    .mbt_ecg_mean           (mbt_ecg_mean),
    .mbt_ecg_r_count        (mbt_ecg_r_count),
    .mbt_ecg_r_accepted     (mbt_ecg_r_accepted),
    .mbt_ecg_edge_ignored   (mbt_ecg_edge_ignored),
    .mbt_ecg_suspend        (mbt_ecg_suspend),
    .mbt_ecg_evt_valid      (mbt_ecg_evt_valid),
    .mbt_ecg_evt_code       (mbt_ecg_evt_code),
    .mbt_ecg_evt_data       (mbt_ecg_evt_data),
    .mbt_ecg_timer_a        (mbt_ecg_timer_a),
    .mbt_ecg_set_switch     (mbt_ecg_set_switch),
    .mbt_ecg_set_lead       (mbt_ecg_set_lead),
    .mbt_ecg_set_recip      (mbt_ecg_set_recip),
    .mbt_ecg_set_l1         (mbt_ecg_set_l1),
    .mbt_ecg_set_h1         (mbt_ecg_set_h1),
    .mbt_ecg_set_l2         (mbt_ecg_set_l2),
    .mbt_ecg_set_h2         (mbt_ecg_set_h2),
    .mbt_ecg_queue_empty    (mbt_ecg_queue_empty),
    .mbt_ecg_queue_full     (mbt_ecg_queue_full)
);
