// ============================================================================
// safe_entry_formal.sv : proof harness, safe-state entry and clear
// ============================================================================

module safe_entry_formal (
    clk,
    enable,
    cfg_load,
    hist_clear,
    heat_init,
    safe_clear,
    shd_slew_up,
    shd_slew_down,
    shd_power_cap,
    shd_heat_limit,
    shd_budget,
    shd_fallback,
    heat_recip,
    ing_valid,
    ing_rec,
    skip_end,
    ing_busy,
    glk_cause,
    mod_valid,
    lim_valid,
    lim_rec,
    period,
    kv,
    ma_min,
    ma_max,
    nviews
);

  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"

  localparam BAD_MASK = (1 << MBT_FLG_PRED_ONLY) | (1 << MBT_FLG_CRC_BAD) | (1 << MBT_FLG_FRAME_ERR);
  localparam PIPE = MBT_CHK_CAP_SAFE;
  localparam WD_W = MBT_CHK_WD_W;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle. Static fields hold a free value
  // for the whole run, and limiter records keep the checker's spacing.
  input wire clk;
  input wire enable;
  input wire cfg_load;
  input wire hist_clear;
  input wire heat_init;
  input wire safe_clear;
  input wire [MBT_MA_W-1:0] shd_slew_up;
  input wire [MBT_MA_W-1:0] shd_slew_down;
  input wire [MBT_POWER_W-1:0] shd_power_cap;
  input wire [MBT_HEAT_W-1:0] shd_heat_limit;
  input wire [MBT_BUDGET_W-1:0] shd_budget;
  input wire [MBT_MA_W-1:0] shd_fallback;
  input wire [MBT_HEAT_RECIP_W-1:0] heat_recip;
  input wire ing_valid;
  input wire [MBT_REC_W-1:0] ing_rec;
  input wire skip_end;
  input wire ing_busy;
  input wire [MBT_CAUSE_W-1:0] glk_cause;
  input wire mod_valid;
  input wire lim_valid;
  input wire [MBT_REC_W-1:0] lim_rec;

  input wire [MBT_PERIOD_W-1:0] period;
  input wire [MBT_KV_W-1:0] kv;
  input wire [MBT_MA_W-1:0] ma_min;
  input wire [MBT_MA_W-1:0] ma_max;
  input wire [MBT_NVIEWS_W-1:0] nviews;

  reg [MBT_PERIOD_W-1:0] period_q;
  reg [    MBT_KV_W-1:0] kv_q;
  reg [    MBT_MA_W-1:0] ma_min_q;
  reg [    MBT_MA_W-1:0] ma_max_q;

  always @(posedge clk) begin
    period_q <= period;
    kv_q     <= kv;
    ma_min_q <= ma_min;
    ma_max_q <= ma_max;
  end

  reg       first_cycle = 1'b1;
  reg       settled = 1'b0;
  wire      rst_n = !first_cycle;
  reg [4:0] since_rec;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    settled     <= !first_cycle;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_rec <= MBT_CHK_II[4:0];
    end else if (lim_valid) begin
      since_rec <= 5'd1;
    end else if (since_rec < MBT_CHK_II) begin
      since_rec <= since_rec + 1'b1;
    end
  end

  always @(*) begin
    assume (period >= MBT_MIN_BEATS);
    if (!first_cycle) begin
      assume (period == period_q);
      assume (kv == kv_q);
      assume (ma_min == ma_min_q);
      assume (ma_max == ma_max_q);
    end
    if (lim_valid) assume (since_rec >= MBT_CHK_II);
  end

  // ==========================================================================
  // Checker
  // ==========================================================================
  wire                   chk_valid;
  wire [  MBT_REC_W-1:0] chk_rec;
  wire                   fin_valid;
  wire [   MBT_MA_W-1:0] fin_ma;
  wire                   safe;
  wire [MBT_CAUSE_W-1:0] cause;
  wire                   view_timeout;
  wire [ MBT_HEAT_W-1:0] chk_heat;
  wire                   evt_valid;
  wire [            7:0] evt_code;
  wire [  MBT_SEQ_W-1:0] evt_seq;
  wire [           31:0] evt_data;

  mbt_chk #(
      .RING_DEPTH(16),
      .RING_AW   (4)
  ) u_chk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (enable),
      .mbt_reg_cfg_load       (cfg_load),
      .mbt_reg_hist_clear     (hist_clear),
      .mbt_reg_heat_init      (heat_init),
      .mbt_reg_safe_clear     (safe_clear),
      .mbt_reg_cfg_nviews     (nviews),
      .mbt_reg_cfg_view_period(period),
      .mbt_reg_cfg_kv         (kv),
      .mbt_reg_cfg_ma_min     (ma_min),
      .mbt_reg_cfg_ma_max     (ma_max),
      .mbt_reg_cfg_heat_kcool (32'd0),
      .mbt_reg_cfg_heat_kheat (16'd0),
      .mbt_reg_cfg_heat_shift (6'd0),
      .mbt_reg_cfg_heat_init  (32'd0),
      .mbt_reg_shd_slew_up    (shd_slew_up),
      .mbt_reg_shd_slew_down  (shd_slew_down),
      .mbt_reg_shd_power_cap  (shd_power_cap),
      .mbt_reg_shd_heat_limit (shd_heat_limit),
      .mbt_reg_shd_budget     (shd_budget),
      .mbt_reg_shd_fallback   (shd_fallback),
      .mbt_reg_drv_heat_recip (heat_recip),
      .mbt_ing_rec_valid      (ing_valid),
      .mbt_ing_rec            (ing_rec),
      .mbt_ing_skip_end       (skip_end),
      .mbt_ing_busy           (ing_busy),
      .mbt_glk_cause          (glk_cause),
      .mbt_mod_rec_valid      (mod_valid),
      .mbt_lim_rec_valid      (lim_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_chk_rec_valid      (chk_valid),
      .mbt_chk_rec            (chk_rec),
      .mbt_chk_fin_valid      (fin_valid),
      .mbt_chk_fin_ma         (fin_ma),
      .mbt_chk_safe           (safe),
      .mbt_chk_fallback       (),
      .mbt_chk_cause          (cause),
      .mbt_chk_view_timeout   (view_timeout),
      .mbt_chk_heat           (chk_heat),
      .mbt_chk_evt_valid      (evt_valid),
      .mbt_chk_evt_code       (evt_code),
      .mbt_chk_evt_seq        (evt_seq),
      .mbt_chk_evt_data       (evt_data)
  );

  // ==========================================================================
  // Causes, detected from the specification
  // ==========================================================================
  // cap: the limiter's command against max, min and kV x m over the power
  // cap in force when the record arrives (a commit record brings its own)
  reg  [ MBT_POWER_W-1:0] m_power;
  wire                    m_load = cfg_load || (lim_valid && lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT]);
  wire [ MBT_POWER_W-1:0] power_use = m_load ? shd_power_cap : m_power;
  wire [    MBT_MA_W-1:0] cmd = lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W];
  wire [ MBT_LIM_K_W-1:0] cmd_product = {{(MBT_MA_W - MBT_KV_W) {1'b0}}, kv} * cmd;
  wire [ MBT_POWER_W-1:0] cmd_power = {{(MBT_POWER_W - MBT_LIM_K_W) {1'b0}}, cmd_product};
  wire                    over_max = cmd > ma_max;
  wire                    under_min = cmd < ma_min;
  wire                    over_power = cmd_power > power_use;
  wire                    cap_bad = lim_valid && (over_max || under_min || over_power);

  // backward angle between CRC-good views since the last load
  wire [MBT_FLAGS_W-1:0] tap_flags = ing_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W];
  wire [MBT_ANGLE_W-1:0] tap_angle = ing_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W];
  wire                   tap_good = ing_valid && ((tap_flags & BAD_MASK[MBT_FLAGS_W-1:0]) == 0);
  reg  [MBT_ANGLE_W-1:0] m_angle;
  reg                    m_have;
  wire [MBT_ANGLE_W-1:0] m_step = tap_angle - m_angle;
  wire                   back_bad = tap_good && m_have && m_step[MBT_ANGLE_W-1];

  // watchdog: cycles since the last accepted view, load, skipped view end,
  // clear or timeout, counted while enabled or while ingest holds a
  // candidate, and a cause only while enabled
  wire [WD_W-1:0] limit = {1'b0, period} + {2'b00, period[MBT_PERIOD_W-1:1]};
  reg  [WD_W-1:0] quiet;
  wire            restart = ing_valid || cfg_load || skip_end || safe_clear || view_timeout;
  wire            wd_bad = enable && !restart && settled && (quiet == limit - 1'b1);

  // A timeout of a block enabled in the cycle before it is a detection
  // cycle of its own, where the cause survives a clear
  reg             enable_q;
  wire            wd_timeout = view_timeout && enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_power    <= {MBT_POWER_W{1'b0}};
      m_angle    <= {MBT_ANGLE_W{1'b0}};
      m_have     <= 1'b0;
      quiet      <= {{(WD_W - 1) {1'b0}}, 1'b1};
      enable_q   <= 1'b0;
    end else begin
      m_power    <= power_use;
      enable_q   <= enable;
      if (cfg_load) begin
        m_have <= 1'b0;
      end else if (tap_good) begin
        m_angle <= tap_angle;
        m_have  <= 1'b1;
      end
      if (!(enable || ing_busy) || restart) quiet <= {{(WD_W - 1) {1'b0}}, 1'b1};
      else if (quiet != limit) quiet <= quiet + 1'b1;
    end
  end

  // ==========================================================================
  // History of the causes
  // ==========================================================================
  reg  [ MBT_LIM_K_W-1:0] power_held;
  reg  [      PIPE-1:0] cap_pipe;
  reg  [      PIPE-1:0] rec_pipe;
  reg  [MBT_CAUSE_W-1:0] past_cause;
  reg                    past_clear;
  reg                    past_safe;
  reg                    past_any;
  reg                    past_wd_kept;
  reg                    past_settled;
  wire                   any_cause = (glk_cause != 0) || back_bad || wd_bad || wd_timeout ||
      u_chk.mbt_chk_failed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_pipe   <= {PIPE{1'b0}};
      rec_pipe   <= {PIPE{1'b0}};
      past_cause <= {MBT_CAUSE_W{1'b0}};
      past_clear <= 1'b0;
      past_safe  <= 1'b1;
      past_any   <= 1'b0;
      past_wd_kept <= 1'b0;
      past_settled <= 1'b0;
    end else begin
      if (lim_valid) power_held <= cmd_product;
      cap_pipe   <= {cap_pipe[PIPE-2:0], cap_bad};
      rec_pipe   <= {rec_pipe[PIPE-2:0], lim_valid};
      past_cause <= glk_cause;
      past_cause[MBT_CAUSE_BACKWARD] <= glk_cause[MBT_CAUSE_BACKWARD] || back_bad;
      past_cause[MBT_CAUSE_WATCHDOG] <= glk_cause[MBT_CAUSE_WATCHDOG] || wd_bad || wd_timeout;
      past_clear <= safe_clear;
      past_safe  <= safe;
      past_any   <= any_cause;
      past_wd_kept <= cause[MBT_CAUSE_WATCHDOG] && !safe_clear;
      past_settled <= settled;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  integer b;

  always @(posedge clk) begin
    if (rst_n) begin
      // set by reset, with its cause
      if (!settled) assert (safe && cause[MBT_CAUSE_RESET]);

      // a cap failure is in safe state six cycles after the limiter's
      // record, within the eight allowed
      assert (PIPE <= 8);
      if (cap_pipe[PIPE-1]) assert (safe && cause[MBT_CAUSE_CAP]);

      // link causes, backward angle and watchdog in the next cycle
      for (b = 0; b < MBT_CAUSE_W; b = b + 1) begin
        if (past_cause[b]) assert (safe && cause[b]);
      end

      // only a clear with no cause present lowers the safe state, and such
      // a clear does lower it; nothing else raises it
      if (past_safe && !safe) assert (past_clear && !past_any);
      if (past_clear && !past_any) assert (!safe && cause == 0);
      if (!past_safe && safe) assert (past_any);

      // a timeout while disabled adds no watchdog cause
      if (past_settled && !past_cause[MBT_CAUSE_WATCHDOG] && !past_wd_kept) begin
        assert (!cause[MBT_CAUSE_WATCHDOG]);
      end

      // every failed verdict belongs to the record six cycles back
      if (u_chk.mbt_chk_failed) assert (rec_pipe[PIPE-2]);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_chk.mbt_chk_act_power == m_power);
      assert (u_chk.u_safe.mbt_chk_have_angle == m_have);
      if (m_have) assert (u_chk.u_safe.mbt_chk_last_angle == m_angle);
      if (settled) assert (u_chk.u_safe.mbt_chk_limit_m1 == limit - 2'd2);
      assert (quiet != 0 && quiet <= limit);
      assert (u_chk.u_safe.mbt_chk_count == quiet - 1'b1);
      assert (u_chk.u_safe.mbt_chk_timeout_enabled == wd_timeout);
      assert (u_chk.mbt_chk_valid_s == rec_pipe[PIPE-2:0]);
      assert ((rec_pipe & (rec_pipe - 1'b1)) == 0);
      if (rec_pipe != 0) assert (since_rec <= PIPE);
      if (rec_pipe[0]) begin
        assert (u_chk.mbt_chk_cmd_s1 == u_chk.mbt_chk_rec_s1[MBT_REC_MALIM_LSB+:MBT_MA_W]);
        assert (u_chk.mbt_chk_power_s1 == power_held);
      end
      if (rec_pipe[1]) begin
        assert (u_chk.mbt_chk_fail_s2[MBT_CHK_FAIL_MAX] || u_chk.mbt_chk_fail_s2[MBT_CHK_FAIL_MIN] ||
                u_chk.mbt_chk_fail_s2[MBT_CHK_FAIL_POWER] || !cap_pipe[1]);
      end
      if (rec_pipe[2]) assert (u_chk.mbt_chk_fail_s3 != 0 || !cap_pipe[2]);
      if (rec_pipe[3]) assert (u_chk.mbt_chk_fail_s4 != 0 || !cap_pipe[3]);
      if (rec_pipe[4]) assert (u_chk.mbt_chk_fail_s5 != 0 || !cap_pipe[4]);
      if (rec_pipe[0]) assert (cap_pipe[0] == (u_chk.mbt_chk_cmd_s1 > ma_max ||
                                               u_chk.mbt_chk_cmd_s1 < ma_min ||
                                               u_chk.mbt_chk_power_s1 > u_chk.mbt_chk_act_power));
      if (cap_pipe != 0) assert ((cap_pipe & ~rec_pipe) == 0);
    end
  end

`ifdef EVENT_PROOF
  // ==========================================================================
  // Event queue
  // ==========================================================================
  // Clears come from CMD writes, and an APB register write takes three
  // cycles. The link drives only its own three cause bits.
  localparam [MBT_CAUSE_W-1:0] LINK_BITS = (1 << MBT_CAUSE_READBACK) | (1 << MBT_CAUSE_ACK) |
      (1 << MBT_CAUSE_OVERFLOW);

  reg [1:0] since_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear <= 2'd2;
    end else if (safe_clear) begin
      since_clear <= 2'd0;
    end else if (since_clear != 2'd2) begin
      since_clear <= since_clear + 1'b1;
    end
  end

  always @(*) begin
    if (safe_clear) assume (since_clear == 2'd2);
    assume ((glk_cause & ~LINK_BITS) == 0);
  end

  reg past_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_waiting <= 1'b0;
    else past_waiting <= u_chk.mbt_chk_evt_count != 2'd0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_chk.mbt_chk_evt_need <= 3'd3);
      assert (evt_valid == past_waiting);
    end
  end

`endif

endmodule
