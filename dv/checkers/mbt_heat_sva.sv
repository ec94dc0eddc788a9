// ============================================================================
// mbt_heat_sva.sv : heat state assertions of limiter and checker
// ============================================================================

module mbt_heat_sva #(
    parameter int UPDATE_LAT = 4,
    parameter int DECAY_LAT  = 3
) (
    clk,
    rst_n,
    cfg_kv,
    cfg_kheat,
    cfg_shift,
    cfg_kcool,
    enable,
    heat_init,
    heat,
    limit,
    fin_valid,
    fin_ma,
    heat_snap,
    fin_snap,
    add_busy,
    decay_in,
    decay_out,
    cap_valid,
    heat_cap,
    view_period,
    step,
    step_hold
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_KV_W-1:0] cfg_kv;
  input wire [MBT_KHEAT_W-1:0] cfg_kheat;
  input wire [MBT_HEAT_SHIFT_W-1:0] cfg_shift;
  input wire [MBT_KCOOL_W-1:0] cfg_kcool;
  input wire enable;
  input wire heat_init;
  input wire [MBT_HEAT_W-1:0] heat;
  input wire [MBT_HEAT_W-1:0] limit;
  input wire fin_valid;
  input wire [MBT_MA_W-1:0] fin_ma;
  input wire [MBT_HEAT_W-1:0] heat_snap;
  input wire [MBT_MA_W-1:0] fin_snap;
  input wire add_busy;
  input wire [MBT_HEAT_W-1:0] decay_in;
  input wire [MBT_HEAT_W-1:0] decay_out;
  input wire cap_valid;
  input wire [MBT_MA_W-1:0] heat_cap;
  input wire [MBT_PERIOD_W-1:0] view_period;
  input wire step;
  input wire step_hold;

  // --------------------------------------------------------------------------
  // Heat arithmetic of the specification
  // --------------------------------------------------------------------------
  wire [63:0] heat_k = 64'(cfg_kv) * 64'(cfg_kheat);
  wire [63:0] heat_cool = (64'(heat) * 64'(cfg_kcool)) >> 32;
  wire [63:0] fin_heat_after = 64'(heat) - heat_cool + ((heat_k * 64'(fin_ma)) >> cfg_shift);
  wire [63:0] snap_heat = 64'(heat_snap) + ((heat_k * 64'(fin_snap)) >> cfg_shift);
  wire [63:0] cap_heat_after = 64'(heat) - heat_cool + ((heat_k * 64'(heat_cap)) >> cfg_shift);
  wire [63:0] decay_of_input = 64'(decay_in) - ((64'(decay_in) * 64'(cfg_kcool)) >> 32);
  wire [63:0] heat_full = 64'(32'hFFFF_FFFF);

  // --------------------------------------------------------------------------
  // Recent resets and heat loads
  // --------------------------------------------------------------------------
  // Bit i is set when a heat load or reset came i + 1 cycles back
  logic [UPDATE_LAT-1:0] load_history;
  logic [ DECAY_LAT-1:0] reset_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_history  <= '1;
      reset_history <= '1;
    end else begin
      load_history  <= {load_history[UPDATE_LAT-2:0], heat_init};
      reset_history <= {reset_history[DECAY_LAT-2:0], 1'b0};
    end
  end

  // ==========================================================================

  // H takes the heat of each final setpoint UPDATE_LAT cycles after it
  a_heat_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(fin_valid, UPDATE_LAT) && load_history == '0
      |-> 64'(heat) == (($past(fin_heat_after, UPDATE_LAT) > heat_full) ? heat_full :
      $past(fin_heat_after, UPDATE_LAT)));

  // decay(H) <= Psnap + heat of fsnap, which the heat bound rests on. Only
  // the cycles between a final setpoint and its heat entering H, and the
  // coefficient changes while disabled, are exempt.
  a_heat_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && $past(enable) && !add_busy |-> 64'(heat) - heat_cool <= snap_heat);

  // A heat cap other than zero passes the exact heat test itself
  a_heat_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid && heat_cap != {MBT_MA_W{1'b0}} |-> cap_heat_after <= 64'(limit));

  // --------------------------------------------------------------------------
  // Cooling steps while disabled
  // --------------------------------------------------------------------------
  // Cycles since the last step, or since the first disabled cycle. Every
  // step falls due at most T_v cycles after the one before, so once T_v
  // cycles have passed a step is taken in every cycle without a hold.
  int unsigned since_step;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_step <= 0;
    else if (enable) since_step <= 0;
    else if (step) since_step <= 1;
    else if (since_step != 32'hFFFF_FFFF) since_step <= since_step + 1;
  end

  a_cooling_step_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable && !step_hold && since_step >= 32'(view_period) |-> step);

  a_cooling_step_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !enable && !step_hold);

  c_cooling_period_lowered :
  cover property (@(posedge clk) disable iff (!rst_n)
      !enable && $past(!enable) && view_period < $past(view_period) &&
      since_step > 32'(view_period));

  a_decay_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_history == '0 |-> 64'(decay_out) == $past(decay_of_input, DECAY_LAT));

endmodule
