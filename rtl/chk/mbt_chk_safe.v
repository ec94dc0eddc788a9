// ============================================================================
// mbt_chk_safe.v : safe-state register, watchdog and backward angle
// ============================================================================

module mbt_chk_safe (
    clk,
    rst_n,
    mbt_reg_enable,
    mbt_reg_cfg_load,
    mbt_reg_safe_clear,
    mbt_reg_cfg_view_period,
    mbt_ing_rec_valid,
    mbt_ing_rec,
    mbt_ing_skip_end,
    mbt_ing_busy,
    mbt_glk_cause,
    mbt_chk_failed,
    mbt_chk_safe,
    mbt_chk_safe_next,
    mbt_chk_cause,
    mbt_chk_view_timeout,
    mbt_chk_entry_valid,
    mbt_chk_entry_bits,
    mbt_chk_clear_valid,
    mbt_chk_clear_bits
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_enable;
  input wire mbt_reg_cfg_load;
  input wire mbt_reg_safe_clear;
  input wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  input wire mbt_ing_rec_valid;
  // Only the flags and the angle of the tap are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MBT_REC_W-1:0] mbt_ing_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire mbt_ing_skip_end;
  input wire mbt_ing_busy;
  input wire [MBT_CAUSE_W-1:0] mbt_glk_cause;
  input wire mbt_chk_failed;
  output reg mbt_chk_safe;
  output wire mbt_chk_safe_next;
  output reg [MBT_CAUSE_W-1:0] mbt_chk_cause;
  output reg mbt_chk_view_timeout;
  output wire mbt_chk_entry_valid;
  output wire [MBT_CAUSE_W-1:0] mbt_chk_entry_bits;
  output wire mbt_chk_clear_valid;
  output wire [MBT_CAUSE_W-1:0] mbt_chk_clear_bits;

  // ==========================================================================
  // View watchdog
  // ==========================================================================
  reg [MBT_CHK_WD_W-1:0] mbt_chk_limit_m1;
  reg [MBT_CHK_WD_W-1:0] mbt_chk_count;
  reg mbt_chk_timeout_enabled;

  // The timeout itself restarts the count, so it repeats every T cycles
  wire mbt_chk_restart = mbt_ing_rec_valid || mbt_reg_cfg_load || mbt_ing_skip_end ||
      mbt_reg_safe_clear || mbt_chk_view_timeout;

  // While disabled the count keeps running for a candidate that ingest still
  // holds, so that a halted packet ends as a framing error and the block can
  // drain. Such a timeout is not a safe-state cause.
  wire mbt_chk_running = mbt_reg_enable || mbt_ing_busy;
  wire mbt_chk_expire = mbt_chk_running && !mbt_chk_restart && (mbt_chk_count == mbt_chk_limit_m1);
  wire mbt_chk_watchdog_fire = mbt_chk_expire && mbt_reg_enable;

  // The cause is detected a cycle early so that safe state is high in the
  // timeout cycle, and again in the timeout cycle so that a clear there keeps
  // it. Without a clear the bit is set by then and raises no second entry.
  wire mbt_chk_watchdog_cause = mbt_chk_watchdog_fire || mbt_chk_timeout_enabled;

  // Compare against T - 2 so that the registered timeout lands T cycles
  // after the restart.
  wire [MBT_CHK_WD_W-1:0] mbt_chk_period_ext = {
    {(MBT_CHK_WD_W - MBT_PERIOD_W) {1'b0}}, mbt_reg_cfg_view_period
  };
  wire [MBT_CHK_WD_W-1:0] mbt_chk_limit_full = mbt_chk_period_ext +
      {{(MBT_CHK_WD_W - MBT_PERIOD_W + 1) {1'b0}}, mbt_reg_cfg_view_period[MBT_PERIOD_W-1:1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_limit_m1        <= {MBT_CHK_WD_W{1'b0}};
      mbt_chk_count           <= {MBT_CHK_WD_W{1'b0}};
      mbt_chk_view_timeout    <= 1'b0;
      mbt_chk_timeout_enabled <= 1'b0;
    end else begin
      mbt_chk_limit_m1        <= mbt_chk_limit_full - {{(MBT_CHK_WD_W - 2) {1'b0}}, 2'd2};
      mbt_chk_view_timeout    <= mbt_chk_expire;
      mbt_chk_timeout_enabled <= mbt_chk_watchdog_fire;
      if (!mbt_chk_running || mbt_chk_restart) begin
        mbt_chk_count <= {MBT_CHK_WD_W{1'b0}};
      end else begin
        mbt_chk_count <= mbt_chk_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Backward angle on good views
  // ==========================================================================
  localparam BAD_MASK = (1 << MBT_FLG_PRED_ONLY) | (1 << MBT_FLG_CRC_BAD) |
      (1 << MBT_FLG_FRAME_ERR);

  wire [MBT_FLAGS_W-1:0] mbt_chk_tap_flags = mbt_ing_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W];
  wire [MBT_ANGLE_W-1:0] mbt_chk_tap_angle = mbt_ing_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W];
  wire mbt_chk_tap_good = mbt_ing_rec_valid &&
      ((mbt_chk_tap_flags & BAD_MASK[MBT_FLAGS_W-1:0]) == 0);

  reg [MBT_ANGLE_W-1:0] mbt_chk_last_angle;
  reg mbt_chk_have_angle;

  wire [MBT_ANGLE_W-1:0] mbt_chk_angle_step = mbt_chk_tap_angle - mbt_chk_last_angle;
  wire mbt_chk_backward = mbt_chk_tap_good && mbt_chk_have_angle &&
      mbt_chk_angle_step[MBT_ANGLE_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_last_angle <= {MBT_ANGLE_W{1'b0}};
      mbt_chk_have_angle <= 1'b0;
    end else if (mbt_reg_cfg_load) begin
      mbt_chk_have_angle <= 1'b0;
    end else if (mbt_chk_tap_good) begin
      mbt_chk_last_angle <= mbt_chk_tap_angle;
      mbt_chk_have_angle <= 1'b1;
    end
  end

  // ==========================================================================
  // Safe state
  // ==========================================================================
  wire [MBT_CAUSE_W-1:0] mbt_chk_detected;

  assign mbt_chk_detected = mbt_glk_cause |
                    ({{(MBT_CAUSE_W - 1) {1'b0}}, mbt_chk_failed} << MBT_CAUSE_CAP) |
                    ({{(MBT_CAUSE_W - 1) {1'b0}}, mbt_chk_watchdog_cause} << MBT_CAUSE_WATCHDOG) |
                    ({{(MBT_CAUSE_W - 1) {1'b0}}, mbt_chk_backward} << MBT_CAUSE_BACKWARD);

  // A cause in the cycle of a clear survives it
  wire [MBT_CAUSE_W-1:0] mbt_chk_kept = mbt_reg_safe_clear ? {MBT_CAUSE_W{1'b0}} : mbt_chk_cause;
  wire [MBT_CAUSE_W-1:0] mbt_chk_cause_next = mbt_chk_kept | mbt_chk_detected;

  assign mbt_chk_safe_next   = mbt_reg_safe_clear ? (mbt_chk_detected != 0) :
      (mbt_chk_safe || (mbt_chk_detected != 0));
  assign mbt_chk_entry_bits = mbt_chk_detected & ~mbt_chk_kept;
  assign mbt_chk_entry_valid = (mbt_chk_entry_bits != 0);
  assign mbt_chk_clear_valid = mbt_reg_safe_clear && (mbt_chk_cause != 0);
  assign mbt_chk_clear_bits = mbt_chk_cause;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_safe  <= 1'b1;
      mbt_chk_cause <= {{(MBT_CAUSE_W - 1) {1'b0}}, 1'b1} << MBT_CAUSE_RESET;
    end else begin
      mbt_chk_safe  <= mbt_chk_safe_next;
      mbt_chk_cause <= mbt_chk_cause_next;
    end
  end

endmodule
