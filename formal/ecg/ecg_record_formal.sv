// ============================================================================
// ecg_record_formal.sv : proof harness, ECG record weight and queue
// ============================================================================

module ecg_record_formal (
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
    ang_rec,
    fit_valid
);

  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"

  localparam DEPTH   = MBT_ECG_QUEUE_DEPTH;
  localparam LAT     = MBT_ECG_LAT;
  localparam GAP     = MBT_ECG_II;
  localparam POP_MIN = 25;
  localparam AGE_W   = 6;
  localparam AGE_CAP = 2 * POP_MIN;
  localparam [MBT_Q15_W-1:0] ONE = MBT_Q15_ONE;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle. Records keep MBT_ECG_II, and in the
  // queue run the k-th pop of fit comes at least POP_MIN cycles after the
  // k-th sample cycle and before the (k + DEPTH)-th.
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
  input wire [MBT_REC_W-1:0] ang_rec;
  input wire fit_valid;

  reg  first_cycle = 1'b1;
  reg  settled = 1'b0;
  wire rst_n = !first_cycle;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    settled     <= !first_cycle;
  end

  reg [5:0] since_rec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_rec <= GAP[5:0];
    else if (ang_valid) since_rec <= 6'd1;
    else if (since_rec < GAP) since_rec <= since_rec + 1'b1;
  end

  always @(*) begin
    if (ang_valid) assume (since_rec >= GAP);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  // Trigger, states, history and set are free (ecg_rr_free.sv), so state,
  // A and the set in use take any value in every cycle.
  wire [        MBT_Q15_W-1:0] weight;
  wire                         rec_valid;
  wire [      MBT_PHASE_W-1:0] rec_phase;
  wire [        MBT_Q15_W-1:0] rec_weight;
  wire                         rec_gated;
  wire [     MBT_ECG_ST_W-1:0] state;
  wire                         set_valid;
  wire [  MBT_ECG_COUNT_W-1:0] hist_count;
  wire [   MBT_ECG_TIME_W-1:0] last_rr;
  wire [   MBT_ECG_TIME_W-1:0] mean;
  wire [   MBT_ECG_TIME_W-1:0] r_count;
  wire                         r_accepted;
  wire                         edge_ignored;
  wire                         suspend;
  wire                         evt_valid;
  wire [   MBT_EVT_CODE_W-1:0] evt_code;
  wire [   MBT_EVT_DATA_W-1:0] evt_data;

  mbt_ecg u_ecg (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_ecg_trigger        (1'b0),
      .mbt_reg_cfg_ecg_enable (enable),
      .mbt_reg_cfg_ecg_mcode  (2'd0),
      .mbt_reg_cfg_ecg_tol    (17'd0),
      .mbt_reg_cfg_ecg_refract(32'd0),
      .mbt_reg_cfg_ecg_loss   (32'd0),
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
      .mbt_ang_rec            (ang_rec),
      .mbt_fit_rec_valid      (fit_valid),
      .mbt_ecg_weight         (weight),
      .mbt_ecg_rec_valid      (rec_valid),
      .mbt_ecg_rec_phase      (rec_phase),
      .mbt_ecg_rec_weight     (rec_weight),
      .mbt_ecg_rec_gated      (rec_gated),
      .mbt_ecg_state          (state),
      .mbt_ecg_set_valid      (set_valid),
      .mbt_ecg_hist_count     (hist_count),
      .mbt_ecg_last_rr        (last_rr),
      .mbt_ecg_mean           (mean),
      .mbt_ecg_r_count        (r_count),
      .mbt_ecg_r_accepted     (r_accepted),
      .mbt_ecg_edge_ignored   (edge_ignored),
      .mbt_ecg_suspend        (suspend),
      .mbt_ecg_evt_valid      (evt_valid),
      .mbt_ecg_evt_code       (evt_code),
      .mbt_ecg_evt_data       (evt_data)
  );

  // ==========================================================================
  // Window copies and the sampled record
  // ==========================================================================
  // Copies are loaded at a load and with a commit record, which already
  // takes the new values. A load in a sample cycle reaches the next record.
  reg                  copy_gate;
  reg  [MBT_Q15_W-1:0] copy_floor;
  wire                 commit = ang_valid && ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT];
  wire                 gate_in = commit ? shd_gate : copy_gate;
  wire [MBT_Q15_W-1:0] floor_in = commit ? shd_floor : copy_floor;
  reg                  sample_gated;
  reg  [MBT_Q15_W-1:0] sample_floor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_gate  <= 1'b0;
      copy_floor <= {MBT_Q15_W{1'b0}};
    end else if (cfg_load || commit) begin
      copy_gate  <= shd_gate;
      copy_floor <= shd_floor;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_gated <= 1'b0;
      sample_floor <= {MBT_Q15_W{1'b0}};
    end else if (ang_valid) begin
      sample_gated <= state == MBT_ECG_ST_GATING && gate_in;
      sample_floor <= (floor_in > ONE) ? ONE : floor_in;
    end
  end

  // ==========================================================================
  // Weight of every record
  // ==========================================================================
  // min(F, 1.0) <= e <= 1.0, and e = 1.0 when the state in the sample cycle
  // is not GATING or gating is off in the record's copies
  always @(posedge clk) begin
    if (rst_n && rec_valid) begin
      assert (rec_weight <= ONE);
      assert (rec_weight >= sample_floor);
      if (!sample_gated) assert (rec_weight == ONE);
    end
  end

  // pipeline against the sampled record
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_ecg.u_phase.mbt_ecg_act_gate == copy_gate);
      assert (u_ecg.u_phase.mbt_ecg_act_floor == copy_floor);
      if (!sample_gated) assert (!u_ecg.u_phase.mbt_ecg_gated_s1);
      assert (((u_ecg.u_phase.mbt_ecg_floor_s1 > ONE) ? ONE : u_ecg.u_phase.mbt_ecg_floor_s1) ==
              sample_floor);
      assert (u_ecg.u_phase.mbt_ecg_win_floor_one ==
              (u_ecg.u_phase.mbt_ecg_floor_s1 >= ONE) || u_ecg.u_phase.mbt_ecg_valid_pipe[1]);
      if (settled && !u_ecg.u_phase.mbt_ecg_valid_pipe[1])
        assert (u_ecg.u_phase.mbt_ecg_win_margin == ONE - u_ecg.u_phase.mbt_ecg_floor_s1);
    end
  end

  // ==========================================================================
  // Record timing
  // ==========================================================================
  // The weight of a record is formed exactly MBT_ECG_LAT cycles after its
  // sample cycle, and at no other time.
  integer j;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (since_rec <= GAP);
      assert (rec_valid == (since_rec == LAT));
      for (j = 1; j < LAT; j = j + 1)
        assert (u_ecg.u_phase.mbt_ecg_valid_pipe[j] == (since_rec == j));
    end
  end

`ifdef QUEUE_PROOF
  // ==========================================================================
  // Weight queue
  // ==========================================================================
  // A model of the queue holds the weight of every record between its push
  // and its pop. The queue never overflows, is never popped empty, and the
  // head at each pop is the weight of the record popped.
  // Records not yet popped, oldest first, with their age in cycles from the
  // sample cycle (1 in the cycle after it), held at AGE_CAP
  reg  [    AGE_W-1:0] age         [0:DEPTH-1];
  reg  [          3:0] waiting;
  wire [    AGE_W-1:0] newest_age = age[waiting-1'b1];
  wire                 pop = fit_valid;
  reg  [MBT_Q15_W-1:0] model_weight[0:DEPTH-1];
  reg  [          3:0] model_count;
  wire [          3:0] queue_fill = u_ecg.u_queue.fill;
  wire [          2:0] queue_rd = u_ecg.u_queue.rd_ptr;
  wire [          2:0] queue_wr = u_ecg.u_queue.wr_ptr;
  integer              k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting <= 4'd0;
    else waiting <= waiting + ang_valid - pop;
  end

  always @(posedge clk) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (pop) age[k] <= (k + 1 < DEPTH) ? age[k+1] + (age[k+1] != AGE_CAP) : age[k];
      else age[k] <= age[k] + (age[k] != AGE_CAP);
      if (ang_valid && k == waiting - pop) age[k] <= 1;
    end
  end

  always @(*) begin
    if (pop) assume (waiting != 4'd0 && age[0] >= POP_MIN);
    if (ang_valid) assume (waiting - pop < DEPTH);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_count <= 4'd0;
    else model_count <= model_count + rec_valid - pop;
  end

  always @(posedge clk) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (pop) model_weight[k] <= (k + 1 < DEPTH) ? model_weight[k+1] : model_weight[k];
      if (rec_valid && k == model_count - pop) model_weight[k] <= rec_weight;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pop) assert (queue_fill != 4'd0);
      if (pop) assert (model_count != 4'd0 && weight == model_weight[0]);
      if (rec_valid) assert (queue_fill != DEPTH || pop);
      assert (weight <= ONE);

      // invariants
      assert (waiting <= DEPTH);
      if (waiting != 4'd0) assert (since_rec == ((newest_age < GAP) ? newest_age : GAP));
      else assert (since_rec == GAP);
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (k < waiting) assert (age[k] != 0 && age[k] <= AGE_CAP);
        if (k + 1 < waiting) assert (age[k] >= GAP + 1);
        if (k + 1 < waiting && age[k] != AGE_CAP) assert (age[k] >= age[k+1] + GAP);
      end
      assert (queue_fill == model_count);
      assert (queue_wr == queue_rd + queue_fill[2:0]);
      assert (model_count == waiting - (waiting != 4'd0 && newest_age <= LAT));
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (k < model_count) begin
          assert (u_ecg.u_queue.mem[queue_rd+k[2:0]] == model_weight[k]);
          assert (model_weight[k] <= ONE);
        end
      end
    end
  end

  // a pop at the closest spacing and a full queue
  always @(posedge clk) begin
    if (rst_n) begin
      cover (pop && age[0] == POP_MIN);
      cover (queue_fill == DEPTH);
    end
  end
`endif

endmodule
