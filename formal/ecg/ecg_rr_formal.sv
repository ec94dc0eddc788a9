// ============================================================================
// ecg_rr_formal.sv : proof harness, refractory time and SUSPENDED rules
// ============================================================================

module ecg_rr_formal (
    clk,
    trigger,
    enable,
    refract,
    loss,
    set_switch,
    set_next_mean,
    set_mean,
    set_l1,
    set_h1,
    set_l2,
    set_h2
);

  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"

  localparam TIME_W = MBT_ECG_TIME_W;
  localparam THR_W = MBT_ECG_THR_W;
  localparam [TIME_W-1:0] TIME_MAX = {TIME_W{1'b1}};
  localparam [TIME_W-1:0] DATA30_MAX = 32'h3FFF_FFFF;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The trigger pin and the ECG enable are free in every cycle. The
  // refractory time and the loss timeout hold one value that the register
  // unit accepts. The set in use, its switch and the thresholds are free in
  // every cycle, so the rules are proved for any set.
  input wire clk;
  input wire trigger;
  input wire enable;
  input wire [TIME_W-1:0] refract;
  input wire [TIME_W-1:0] loss;
  input wire set_switch;
  input wire [TIME_W-1:0] set_next_mean;
  input wire [TIME_W-1:0] set_mean;
  input wire [THR_W-1:0] set_l1;
  input wire [THR_W-1:0] set_h1;
  input wire [THR_W-1:0] set_l2;
  input wire [THR_W-1:0] set_h2;

  reg              first_cycle = 1'b1;
  wire             rst_n = !first_cycle;
  reg [TIME_W-1:0] refract_q;
  reg [TIME_W-1:0] loss_q;

  reg              enable_q;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    enable_q    <= enable && !first_cycle;
    refract_q   <= refract;
    loss_q      <= loss;
  end

  always @(*) begin
    assume (refract >= MBT_ECG_REFRACT_MIN);
    assume (refract < loss);
    if (!first_cycle) assume (refract == refract_q && loss == loss_q);
  end

  // ==========================================================================
  // Trigger and R-R unit
  // ==========================================================================
  wire                      edge_rtl;
  wire                      hist_clear;
  wire                      hist_add;
  wire [        TIME_W-1:0] hist_value;
  wire [        TIME_W-1:0] timer_a;
  wire [  MBT_ECG_ST_W-1:0] state;
  wire [        TIME_W-1:0] last_rr;
  wire [        TIME_W-1:0] r_count;
  wire                      r_accepted;
  wire                      edge_ignored;
  wire                      suspend;
  wire                      evt_valid;
  wire [MBT_EVT_CODE_W-1:0] evt_code;
  wire [MBT_EVT_DATA_W-1:0] evt_data;

  mbt_ecg_trig u_trig (
      .clk            (clk),
      .rst_n          (rst_n),
      .mbt_ecg_trigger(trigger),
      .mbt_ecg_edge   (edge_rtl)
  );

  mbt_ecg_rr u_rr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_ecg_enable (enable),
      .mbt_reg_cfg_ecg_refract(refract),
      .mbt_reg_cfg_ecg_loss   (loss),
      .mbt_ecg_edge           (edge_rtl),
      .mbt_ecg_set_switch     (set_switch),
      .mbt_ecg_set_next_mean  (set_next_mean),
      .mbt_ecg_set_mean       (set_mean),
      .mbt_ecg_set_l1         (set_l1),
      .mbt_ecg_set_h1         (set_h1),
      .mbt_ecg_set_l2         (set_l2),
      .mbt_ecg_set_h2         (set_h2),
      .mbt_ecg_hist_clear     (hist_clear),
      .mbt_ecg_hist_add       (hist_add),
      .mbt_ecg_hist_value     (hist_value),
      .mbt_ecg_timer_a        (timer_a),
      .mbt_ecg_state          (state),
      .mbt_ecg_last_rr        (last_rr),
      .mbt_ecg_r_count        (r_count),
      .mbt_ecg_r_accepted     (r_accepted),
      .mbt_ecg_edge_ignored   (edge_ignored),
      .mbt_ecg_suspend        (suspend),
      .mbt_ecg_evt_valid      (evt_valid),
      .mbt_ecg_evt_code       (evt_code),
      .mbt_ecg_evt_data       (evt_data)
  );

  // ==========================================================================
  // Specification model
  // ==========================================================================
  // The pin is taken as low before reset. An edge is detected in cycle r
  // when the pin was high in r - 3 and low in r - 4.
  reg  [        4:1] pin;
  wire               edge_spec = pin[3] && !pin[4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pin <= 4'd0;
    else pin <= {pin[3:1], trigger};
  end

  // timers, the last accepted R wave and the first R wave of a history
  reg  [ TIME_W-1:0] timer_a_spec;
  reg  [ TIME_W-1:0] timer_t_spec;
  reg                seen_spec;
  reg                started_spec;
  reg                above_loss_prev;
  reg                above_h2_prev;
  wire               refractory = seen_spec && timer_a_spec < refract;
  wire               accepted = enable && edge_spec && !refractory;
  wire               ignored = enable && edge_spec && refractory;
  wire [THR_W-1:0]   t_wide = {2'b00, timer_t_spec};
  wire               in_first = t_wide >= set_l1 && t_wide <= set_h1;
  wire               in_second = t_wide >= set_l2 && t_wide <= set_h2;
  wire               below_l1 = t_wide < set_l1;
  wire               above_loss = timer_a_spec > loss;
  wire               above_h2 = t_wide > set_h2;
  wire               cross_loss = above_loss && !above_loss_prev;
  wire               cross_h2 = above_h2 && !above_h2_prev;
  wire               acquire = state == MBT_ECG_ST_ACQUIRE;
  wire               gating = state == MBT_ECG_ST_GATING;
  wire               suspended = state == MBT_ECG_ST_SUSPENDED;
  wire               normal = accepted && (acquire || (gating && in_first) ||
                                           (suspended && (in_first || in_second)));
  wire               clears_r = accepted && suspended && !in_first && !in_second && !below_l1;
  wire               clears_x = !accepted && cross_loss ||
                                !accepted && suspended && cross_h2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_a_spec    <= {TIME_W{1'b0}};
      timer_t_spec    <= {TIME_W{1'b0}};
      seen_spec       <= 1'b0;
      started_spec    <= 1'b0;
      above_loss_prev <= 1'b0;
      above_h2_prev   <= 1'b0;
    end else if (!enable) begin
      timer_a_spec    <= {TIME_W{1'b0}};
      timer_t_spec    <= {TIME_W{1'b0}};
      seen_spec       <= 1'b0;
      started_spec    <= 1'b0;
      above_loss_prev <= 1'b0;
      above_h2_prev   <= 1'b0;
    end else begin
      above_loss_prev <= above_loss;
      above_h2_prev   <= above_h2;
      if (accepted) begin
        timer_a_spec <= 1;
        seen_spec    <= 1'b1;
      end else if (timer_a_spec != TIME_MAX) begin
        timer_a_spec <= timer_a_spec + 1'b1;
      end
      if (normal) timer_t_spec <= 1;
      else if (timer_t_spec != TIME_MAX) timer_t_spec <= timer_t_spec + 1'b1;
      if ((accepted && acquire) || clears_r) started_spec <= 1'b1;
      else if (clears_x) started_spec <= 1'b0;
    end
  end

  // ==========================================================================
  // Trigger and refractory time
  // ==========================================================================
  // An edge is accepted in its detection cycle exactly when the ECG enable
  // is on and no R wave was accepted within the refractory time before it,
  // and ignored and counted when one was.
  reg accepted_q;
  reg ignored_q;
  reg seen_q;
  reg [TIME_W-1:0] timer_a_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 1'b0;
      ignored_q  <= 1'b0;
      seen_q     <= 1'b0;
      timer_a_q  <= {TIME_W{1'b0}};
    end else begin
      accepted_q <= accepted;
      ignored_q  <= ignored;
      seen_q     <= seen_spec;
      timer_a_q  <= timer_a_spec;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (r_accepted == accepted_q);
      assert (edge_ignored == ignored_q);
      if (r_accepted) assert (!seen_q || timer_a_q >= refract);
      if (edge_ignored) assert (seen_q && timer_a_q < refract);
    end
  end

  // Every interval that enters the history after an accepted R wave is at
  // least the refractory time, because T is never below A.
  always @(posedge clk) begin
    if (rst_n) begin
      assert (timer_t_spec >= timer_a_spec);
      if (started_spec) assert (seen_spec);
      if (hist_add && seen_spec) assert (hist_value >= refract);
    end
  end

  // invariants of the trigger path and timers
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_trig.u_sync.mbt_sync_q == pin[2:1]);
      assert (u_trig.mbt_ecg_level_prev == pin[3]);
      assert (edge_rtl == edge_spec);
      assert (timer_a == timer_a_spec);
      assert (u_rr.mbt_ecg_seen == seen_spec);
      assert (u_rr.mbt_ecg_timer_t == timer_t_spec);
      assert (u_rr.mbt_ecg_above_loss_prev == above_loss_prev);
      assert (u_rr.mbt_ecg_above_h2_prev == above_h2_prev);
      assert (state == MBT_ECG_ST_ACQUIRE || gating || suspended);
      assert (u_rr.mbt_ecg_started == started_spec);
      if (!enable_q) assert (acquire);
    end
  end

`ifdef SUSPEND_PROOF
  // ==========================================================================
  // SUSPENDED rules
  // ==========================================================================
  // Each row of the table for SUSPENDED, decided in cycle c from T(c),
  // A(c) and the set in use in c. The outcome is the state, the event and
  // timer T of cycle c + 1, and the history clear or add of cycle c.
  localparam ROW_STAY     = 3'd0;
  localparam ROW_RETURN   = 3'd1;
  localparam ROW_ABSORB   = 3'd2;
  localparam ROW_CLEAR_R  = 3'd3;
  localparam ROW_LOSS     = 3'd4;
  localparam ROW_PASSED   = 3'd5;

  reg [2:0] row;

  always @(*) begin
    if (accepted && (in_first || in_second)) row = ROW_RETURN;
    else if (accepted && below_l1) row = ROW_ABSORB;
    else if (accepted) row = ROW_CLEAR_R;
    else if (cross_loss) row = ROW_LOSS;
    else if (cross_h2) row = ROW_PASSED;
    else row = ROW_STAY;
  end

  reg                      decided;
  reg [               2:0] row_q;
  reg [      TIME_W-1:0] mean_q;
  reg                      switch_q;
  reg [              29:0] t_data_q;
  reg [              29:0] a_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided <= 1'b0;
    end else begin
      decided  <= enable && suspended;
      row_q    <= row;
      mean_q   <= set_mean;
      switch_q <= set_switch;
      t_data_q <= (timer_t_spec > DATA30_MAX) ? DATA30_MAX[29:0] : timer_t_spec[29:0];
      a_data_q <= (timer_a_spec > DATA30_MAX) ? DATA30_MAX[29:0] : timer_a_spec[29:0];
    end
  end

  // in the decision cycle
  always @(posedge clk) begin
    if (rst_n && enable && suspended) begin
      assert (!hist_add);
      assert (hist_clear == (row == ROW_CLEAR_R || row == ROW_LOSS || row == ROW_PASSED));
      if (row == ROW_CLEAR_R) assert (u_rr.mbt_ecg_started_next);
      if (row == ROW_LOSS || row == ROW_PASSED) assert (!u_rr.mbt_ecg_started_next);
      if (row == ROW_RETURN || row == ROW_ABSORB || row == ROW_STAY)
        assert (u_rr.mbt_ecg_started_next == u_rr.mbt_ecg_started);
    end
  end

  // in the cycle after it
  always @(posedge clk) begin
    if (rst_n && decided) begin
      assert (!suspend);
      case (row_q)
        ROW_RETURN: begin
          assert (gating);
          assert (evt_valid && evt_code == MBT_EVT_ECG_GATING);
          if (!switch_q) assert (evt_data == mean_q);
        end
        ROW_ABSORB, ROW_STAY: begin
          assert (suspended);
          assert (!evt_valid);
        end
        ROW_CLEAR_R: begin
          assert (acquire);
          assert (evt_valid && evt_code == MBT_EVT_ECG_CLEAR);
          assert (evt_data == {MBT_ECG_CLR_RWAVE, t_data_q});
        end
        ROW_LOSS: begin
          assert (acquire);
          assert (evt_valid && evt_code == MBT_EVT_ECG_CLEAR);
          assert (evt_data == {MBT_ECG_CLR_LOSS, a_data_q});
        end
        ROW_PASSED: begin
          assert (acquire);
          assert (evt_valid && evt_code == MBT_EVT_ECG_CLEAR);
          assert (evt_data == {MBT_ECG_CLR_PASSED, t_data_q});
        end
        default: assert (0);
      endcase
    end
  end

  // every row is reached
  always @(posedge clk) begin
    if (rst_n && decided) begin
      cover (row_q == ROW_RETURN);
      cover (row_q == ROW_ABSORB);
      cover (row_q == ROW_CLEAR_R);
      cover (row_q == ROW_LOSS);
      cover (row_q == ROW_PASSED);
    end
  end
`endif

endmodule
