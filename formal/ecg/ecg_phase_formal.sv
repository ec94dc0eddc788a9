// ============================================================================
// ecg_phase_formal.sv : proof harness, one set per record
// ============================================================================

module ecg_phase_formal (
    clk,
    enable,
    lookahead,
    period,
    cfg_load,
    shd_gate,
    shd_start,
    shd_end,
    shd_ramp,
    shd_floor,
    drv_slope,
    ang_valid,
    commit,
    state,
    timer,
    recip,
    lead,
    rec_valid,
    rec_phase,
    rec_weight,
    rec_gated
);

  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"

  localparam LAT = MBT_ECG_LAT;
  localparam GAP = MBT_ECG_II;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle, the state, timer A and set in use
  // too. Records keep MBT_ECG_II.
  input wire clk;
  input wire enable;
  input wire [MBT_LOOKAHEAD_W-1:0] lookahead;
  input wire [MBT_PERIOD_W-1:0] period;
  input wire cfg_load;
  input wire shd_gate;
  input wire [MBT_PHASE_W-1:0] shd_start;
  input wire [MBT_PHASE_W-1:0] shd_end;
  input wire [MBT_PHASE_W-1:0] shd_ramp;
  input wire [MBT_Q15_W-1:0] shd_floor;
  input wire [MBT_ECG_SLOPE_W-1:0] drv_slope;
  input wire ang_valid;
  input wire commit;
  input wire [MBT_ECG_ST_W-1:0] state;
  input wire [MBT_ECG_TIME_W-1:0] timer;
  input wire [MBT_ECG_RECIP_W-1:0] recip;
  input wire [MBT_ECG_LEAD_W-1:0] lead;
  output wire rec_valid;
  output wire [MBT_PHASE_W-1:0] rec_phase;
  output wire [MBT_Q15_W-1:0] rec_weight;
  output wire rec_gated;

  reg       first_cycle = 1'b1;
  wire      rst_n = !first_cycle;
  reg [5:0] since_rec;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_rec <= GAP[5:0];
    else if (ang_valid) since_rec <= 6'd1;
    else if (since_rec < GAP) since_rec <= since_rec + 1'b1;
  end

  always @(*) begin
    if (ang_valid) assume (since_rec >= GAP);
  end

  // ==========================================================================
  // Record pipeline
  // ==========================================================================
  // The .sby script checks that the state, A and the set in use reach no
  // register but the four entry registers of stage s1, so the record's
  // phase and weight depend on these inputs only through them. The record
  // outputs are ports of the harness, so no stage is optimized away before
  // that check.

  mbt_ecg_phase u_phase (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_ecg_enable (enable),
      .mbt_reg_cfg_lookahead  (lookahead),
      .mbt_reg_cfg_view_period(period),
      .mbt_reg_cfg_load       (cfg_load),
      .mbt_reg_shd_ecg_gate   (shd_gate),
      .mbt_reg_shd_ecg_start  (shd_start),
      .mbt_reg_shd_ecg_end    (shd_end),
      .mbt_reg_shd_ecg_ramp   (shd_ramp),
      .mbt_reg_shd_ecg_floor  (shd_floor),
      .mbt_reg_drv_ecg_slope  (drv_slope),
      .mbt_ang_rec_valid      (ang_valid),
      .mbt_ecg_rec_commit     (commit),
      .mbt_ecg_state          (state),
      .mbt_ecg_timer_a        (timer),
      .mbt_ecg_set_recip      (recip),
      .mbt_ecg_set_lead       (lead),
      .mbt_ecg_rec_valid      (rec_valid),
      .mbt_ecg_rec_phase      (rec_phase),
      .mbt_ecg_rec_weight     (rec_weight),
      .mbt_ecg_rec_gated      (rec_gated)
  );

  // ==========================================================================
  // One set per record
  // ==========================================================================
  // The entry registers hold the timer, R, q and state of the sample cycle
  // from the cycle after it until the next record, so every stage of the
  // record sees the set in use in its sample cycle. With the ECG enable off
  // the record takes A = 0 and the cleared set.
  reg  [MBT_ECG_TIME_W-1:0] sample_timer;
  reg  [MBT_ECG_RECIP_W-1:0] sample_recip;
  reg  [MBT_ECG_LEAD_W-1:0] sample_lead;
  reg                       sample_gating;
  reg  [MBT_ECG_ELAPSED_W-1:0] sample_ahead;
  reg                       sampled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled <= 1'b0;
    end else if (ang_valid) begin
      sampled       <= 1'b1;
      sample_timer  <= enable ? timer : {MBT_ECG_TIME_W{1'b0}};
      sample_recip  <= enable ? recip : {MBT_ECG_RECIP_W{1'b0}};
      sample_lead   <= enable ? lead : {MBT_ECG_LEAD_W{1'b0}};
      sample_gating <= enable && state == MBT_ECG_ST_GATING;
      sample_ahead  <= u_phase.mbt_ecg_ahead;
    end
  end

  always @(posedge clk) begin
    if (rst_n && sampled) begin
      assert (u_phase.mbt_ecg_elapsed_s1 == {1'b0, sample_timer} + sample_ahead);
      assert (u_phase.mbt_ecg_recip_s1 == sample_recip);
      assert (u_phase.mbt_ecg_lead_s1 == sample_lead);
      if (!sample_gating) assert (!u_phase.mbt_ecg_gated_s1);
    end
  end

endmodule
