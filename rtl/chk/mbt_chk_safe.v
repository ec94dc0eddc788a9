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
    cap_fail,
    safe,
    safe_next,
    cause,
    view_timeout,
    entry_valid,
    entry_bits,
    clear_valid,
    clear_bits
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
  input wire cap_fail;
  output reg safe;
  output wire safe_next;
  output reg [MBT_CAUSE_W-1:0] cause;
  output reg view_timeout;
  output wire entry_valid;
  output wire [MBT_CAUSE_W-1:0] entry_bits;
  output wire clear_valid;
  output wire [MBT_CAUSE_W-1:0] clear_bits;

  // ==========================================================================
  // View watchdog
  // ==========================================================================
  reg [MBT_CHK_WD_W-1:0] limit_m1;
  reg [MBT_CHK_WD_W-1:0] count;

  // The timeout itself restarts the count, so it repeats every T cycles
  wire restart = mbt_ing_rec_valid || mbt_reg_cfg_load || mbt_ing_skip_end ||
      mbt_reg_safe_clear || view_timeout;

  // While disabled the count keeps running for a candidate that ingest still
  // holds, so that a halted packet ends as a framing error and the block can
  // drain. Such a timeout is not a safe-state cause.
  wire running = mbt_reg_enable || mbt_ing_busy;
  wire expire = running && !restart && (count == limit_m1);
  wire watchdog_fire = expire && mbt_reg_enable;

  // Compare against T - 2 so that the registered timeout lands T cycles
  // after the restart.
  wire [MBT_CHK_WD_W-1:0] period_ext = {1'b0, mbt_reg_cfg_view_period};
  wire [MBT_CHK_WD_W-1:0] limit_full = period_ext + {2'b0, mbt_reg_cfg_view_period[MBT_PERIOD_W-1:1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_m1     <= {MBT_CHK_WD_W{1'b0}};
      count        <= {MBT_CHK_WD_W{1'b0}};
      view_timeout <= 1'b0;
    end else begin
      limit_m1     <= limit_full - {{(MBT_CHK_WD_W - 2) {1'b0}}, 2'd2};
      view_timeout <= expire;
      if (!running || restart) begin
        count <= {MBT_CHK_WD_W{1'b0}};
      end else begin
        count <= count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Backward angle on good views
  // ==========================================================================
  localparam BAD_MASK = (1 << MBT_FLG_PRED_ONLY) | (1 << MBT_FLG_CRC_BAD) | (1 << MBT_FLG_FRAME_ERR);

  wire [MBT_FLAGS_W-1:0] tap_flags = mbt_ing_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W];
  wire [MBT_ANGLE_W-1:0] tap_angle = mbt_ing_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W];
  wire tap_good = mbt_ing_rec_valid && ((tap_flags & BAD_MASK[MBT_FLAGS_W-1:0]) == 0);

  reg [MBT_ANGLE_W-1:0] last_angle;
  reg have_angle;

  wire [MBT_ANGLE_W-1:0] angle_step = tap_angle - last_angle;
  wire backward = tap_good && have_angle && angle_step[MBT_ANGLE_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_angle <= {MBT_ANGLE_W{1'b0}};
      have_angle <= 1'b0;
    end else if (mbt_reg_cfg_load) begin
      have_angle <= 1'b0;
    end else if (tap_good) begin
      last_angle <= tap_angle;
      have_angle <= 1'b1;
    end
  end

  // ==========================================================================
  // Safe state
  // ==========================================================================
  wire [MBT_CAUSE_W-1:0] detected;

  assign detected = mbt_glk_cause |
                    ({{(MBT_CAUSE_W - 1) {1'b0}}, cap_fail} << MBT_CAUSE_CAP) |
                    ({{(MBT_CAUSE_W - 1) {1'b0}}, watchdog_fire} << MBT_CAUSE_WATCHDOG) |
                    ({{(MBT_CAUSE_W - 1) {1'b0}}, backward} << MBT_CAUSE_BACKWARD);

  // A cause in the cycle of a clear survives it
  wire [MBT_CAUSE_W-1:0] kept = mbt_reg_safe_clear ? {MBT_CAUSE_W{1'b0}} : cause;
  wire [MBT_CAUSE_W-1:0] cause_next = kept | detected;

  assign safe_next   = mbt_reg_safe_clear ? (detected != 0) : (safe || (detected != 0));
  assign entry_bits  = detected & ~kept;
  assign entry_valid = (entry_bits != 0);
  assign clear_valid = mbt_reg_safe_clear && (cause != 0);
  assign clear_bits  = cause;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safe  <= 1'b1;
      cause <= {{(MBT_CAUSE_W - 1) {1'b0}}, 1'b1} << MBT_CAUSE_RESET;
    end else begin
      safe  <= safe_next;
      cause <= cause_next;
    end
  end

endmodule
