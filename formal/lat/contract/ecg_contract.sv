// ============================================================================
// ecg_contract.sv : ECG weight queue contract for the top proof
// ============================================================================

module mbt_ecg (
    clk,
    rst_n,
    mbt_ecg_trigger,
    mbt_reg_cfg_ecg_enable,
    mbt_reg_cfg_ecg_mcode,
    mbt_reg_cfg_ecg_tol,
    mbt_reg_cfg_ecg_refract,
    mbt_reg_cfg_ecg_loss,
    mbt_reg_cfg_lookahead,
    mbt_reg_cfg_view_period,
    mbt_reg_cfg_load,
    mbt_reg_shd_ecg_gate,
    mbt_reg_shd_ecg_start,
    mbt_reg_shd_ecg_end,
    mbt_reg_shd_ecg_ramp,
    mbt_reg_shd_ecg_floor,
    mbt_reg_drv_ecg_slope,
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
    mbt_ecg_evt_data
);

  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"

  localparam DEPTH = MBT_ECG_QUEUE_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire mbt_ecg_trigger;
  input wire mbt_reg_cfg_ecg_enable;
  input wire [MBT_ECG_MCODE_W-1:0] mbt_reg_cfg_ecg_mcode;
  input wire [MBT_ECG_TOL_W-1:0] mbt_reg_cfg_ecg_tol;
  input wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract;
  input wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  input wire mbt_reg_cfg_load;
  input wire mbt_reg_shd_ecg_gate;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_start;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_end;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_ramp;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_ecg_floor;
  input wire [MBT_ECG_SLOPE_W-1:0] mbt_reg_drv_ecg_slope;
  input wire mbt_ang_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_ang_rec;
  input wire mbt_fit_rec_valid;
  output wire [MBT_Q15_W-1:0] mbt_ecg_weight;
  output wire mbt_ecg_rec_valid;
  output wire [MBT_PHASE_W-1:0] mbt_ecg_rec_phase;
  output wire [MBT_Q15_W-1:0] mbt_ecg_rec_weight;
  output wire mbt_ecg_rec_gated;
  output wire [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  output wire mbt_ecg_set_valid;
  output wire [MBT_ECG_COUNT_W-1:0] mbt_ecg_hist_count;
  output wire [MBT_ECG_TIME_W-1:0] mbt_ecg_last_rr;
  output wire [MBT_ECG_TIME_W-1:0] mbt_ecg_mean;
  output wire [MBT_ECG_TIME_W-1:0] mbt_ecg_r_count;
  output wire mbt_ecg_r_accepted;
  output wire mbt_ecg_edge_ignored;
  output wire mbt_ecg_suspend;
  output wire mbt_ecg_evt_valid;
  output wire [MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  output wire [MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;

  // ==========================================================================
  // Record to weight
  // ==========================================================================
  // Records MBT_ECG_II cycles apart or more enter the weight queue
  // MBT_ECG_LAT cycles after their sample cycle, in order and with their
  // sequence number (ecg:ecg_queue:queue)
  wire                 push;
  wire [MBT_SEQ_W-1:0] push_seq;

  fixed_latency #(
      .LAT(MBT_ECG_LAT),
      .GAP(MBT_ECG_II)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_ang_rec_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   (mbt_ang_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
      .out_valid(push),
      .out_kind (),
      .out_seq  (push_seq)
  );

  assign mbt_ecg_rec_valid = push;

  // ==========================================================================
  // Weight queue
  // ==========================================================================
  reg  [MBT_SEQ_W-1:0] queue_seq [0:DEPTH-1];
  reg  [          3:0] fill;
  wire [MBT_SEQ_W-1:0] head_seq = queue_seq[0];
  wire                 pop = mbt_fit_rec_valid;
  integer              i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= 4'd0;
    end else begin
      fill <= fill + push - pop;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (pop) queue_seq[i] <= (i + 1 < DEPTH) ? queue_seq[i+1] : queue_seq[i];
      if (push && i == fill - pop) queue_seq[i] <= push_seq;
    end
  end

  // ==========================================================================
  // Queue rules
  // ==========================================================================
  // The unit proof assumes that the k-th pop comes at least POP_MIN cycles
  // after the k-th sample cycle and before the (k + DEPTH)-th, so here they
  // are proof obligations on the stages around the unit. Records leave in
  // order, so the oldest record waiting is at least POP_MIN cycles old
  // exactly when more records wait than were sampled in the last
  // POP_MIN - 1 cycles.
  localparam POP_MIN = 25;

  reg  [          3:0] waiting;
  reg  [POP_MIN-1:1]   sampled;
  reg  [          3:0] recent;
  integer              j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 4'd0;
      sampled <= {(POP_MIN - 1) {1'b0}};
    end else begin
      waiting <= waiting + mbt_ang_rec_valid - pop;
      sampled <= {sampled[POP_MIN-2:1], mbt_ang_rec_valid};
    end
  end

  always @(*) begin
    recent = 4'd0;
    for (j = 1; j < POP_MIN; j = j + 1) recent = recent + sampled[j];
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pop) assert (waiting > recent);
      if (mbt_ang_rec_valid) assert (waiting - pop < DEPTH);
    end
  end

endmodule
