// ============================================================================
// mbt_reg_ctl.v : enable, commit, history and interrupt control
// ============================================================================

module mbt_reg_ctl (
    clk,
    rst_n,
    mbt_reg_cmd,
    mbt_reg_val_busy,
    mbt_reg_val_done,
    mbt_reg_val_pass,
    mbt_reg_val_reasons,
    mbt_reg_val_clear,
    mbt_reg_val_heat_over,
    mbt_reg_commit_attach,
    mbt_glk_commit_done,
    mbt_chk_safe,
    mbt_reg_evt_empty,
    mbt_reg_evt_dropped,
    mbt_reg_stat_close,
    mbt_reg_int_clear,
    mbt_reg_int_enable_we,
    mbt_reg_wdata,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_kv,
    mbt_reg_cfg_ma_min,
    mbt_reg_cfg_ma_max,
    mbt_reg_shd_budget,
    mbt_reg_shd_heat_limit,
    mbt_reg_enable,
    mbt_reg_cfg_load,
    mbt_reg_commit_armed,
    mbt_reg_attached,
    mbt_reg_hist_clear,
    mbt_reg_heat_init,
    mbt_reg_safe_clear,
    mbt_reg_first,
    mbt_reg_hist_kept,
    mbt_reg_hist_budget,
    mbt_reg_limit_in_force,
    mbt_reg_last_nviews,
    mbt_reg_last_kv,
    mbt_reg_last_min,
    mbt_reg_last_max,
    mbt_reg_val_start,
    mbt_reg_val_commit,
    mbt_reg_val_abort,
    mbt_reg_val_result,
    mbt_reg_int_status,
    mbt_reg_int_enable,
    mbt_irq,
    mbt_reg_commit_count,
    mbt_reg_enable_pass,
    mbt_reg_safe_rise,
    mbt_reg_val_evt_push,
    mbt_reg_val_evt_code,
    mbt_reg_val_evt_data,
    mbt_reg_done_evt_push,
    mbt_reg_done_evt_data,
    mbt_reg_evt_drops_clear
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // requests
  input wire [MBT_CMD_W-1:0] mbt_reg_cmd;
  input wire mbt_reg_val_busy;
  input wire mbt_reg_val_done;
  input wire mbt_reg_val_pass;
  input wire [MBT_REF_W-1:0] mbt_reg_val_reasons;
  input wire mbt_reg_val_clear;
  input wire mbt_reg_val_heat_over;
  input wire mbt_reg_commit_attach;
  input wire mbt_glk_commit_done;
  input wire mbt_chk_safe;
  input wire mbt_reg_evt_empty;
  input wire mbt_reg_evt_dropped;
  input wire mbt_reg_stat_close;
  input wire mbt_reg_int_clear;
  input wire mbt_reg_int_enable_we;
  input wire [MBT_WORD_W-1:0] mbt_reg_wdata;

  // active set
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  input wire [MBT_KV_W-1:0] mbt_reg_cfg_kv;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_max;
  input wire [MBT_BUDGET_W-1:0] mbt_reg_shd_budget;
  input wire [MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit;

  // control outputs
  output reg mbt_reg_enable;
  output reg mbt_reg_cfg_load;
  output wire mbt_reg_commit_armed;
  output reg mbt_reg_attached;
  output reg mbt_reg_hist_clear;
  output reg mbt_reg_heat_init;
  output reg mbt_reg_safe_clear;

  // history
  output reg mbt_reg_first;
  output reg mbt_reg_hist_kept;
  output reg [MBT_BUDGET_W-1:0] mbt_reg_hist_budget;
  output reg [MBT_HEAT_W-1:0] mbt_reg_limit_in_force;
  output reg [MBT_NVIEWS_W-1:0] mbt_reg_last_nviews;
  output reg [MBT_KV_W-1:0] mbt_reg_last_kv;
  output reg [MBT_MA_W-1:0] mbt_reg_last_min;
  output reg [MBT_MA_W-1:0] mbt_reg_last_max;

  // validation
  output wire mbt_reg_val_start;
  output wire mbt_reg_val_commit;
  output wire mbt_reg_val_abort;
  output reg [MBT_VR_DONE:0] mbt_reg_val_result;

  // interrupt
  output wire [MBT_INT_W-1:0] mbt_reg_int_status;
  output reg [MBT_INT_W-1:0] mbt_reg_int_enable;
  output reg mbt_irq;
  output reg [MBT_WORD_W-1:0] mbt_reg_commit_count;

  // statistics
  output wire mbt_reg_enable_pass;
  output wire mbt_reg_safe_rise;

  // own events
  output wire mbt_reg_val_evt_push;
  output wire [MBT_EVT_CODE_W-1:0] mbt_reg_val_evt_code;
  output wire [MBT_EVT_DATA_W-1:0] mbt_reg_val_evt_data;
  output wire mbt_reg_done_evt_push;
  output wire [MBT_EVT_DATA_W-1:0] mbt_reg_done_evt_data;
  output wire mbt_reg_evt_drops_clear;

  // ==========================================================================
  // Requests
  // ==========================================================================
  wire mbt_reg_cmd_enable = mbt_reg_cmd[MBT_CMD_ENABLE];
  wire mbt_reg_cmd_disable = mbt_reg_cmd[MBT_CMD_DISABLE];
  wire mbt_reg_cmd_commit = mbt_reg_cmd[MBT_CMD_COMMIT];
  wire mbt_reg_cmd_cancel = mbt_reg_cmd[MBT_CMD_CANCEL];
  wire mbt_reg_cmd_hist_clear = mbt_reg_cmd[MBT_CMD_HIST_CLEAR];
  wire mbt_reg_cmd_safe_clear = mbt_reg_cmd[MBT_CMD_SAFE_CLEAR];

  // a disable wins over a result in the same cycle
  wire mbt_reg_result = mbt_reg_val_done && !mbt_reg_cmd_disable;
  reg  mbt_reg_val_is_commit;
  wire mbt_reg_pass_enable = mbt_reg_result && mbt_reg_val_pass && !mbt_reg_val_is_commit;
  wire mbt_reg_pass_commit = mbt_reg_result && mbt_reg_val_pass && mbt_reg_val_is_commit;
  wire mbt_reg_refused = mbt_reg_result && !mbt_reg_val_pass;
  wire mbt_reg_complete = mbt_glk_commit_done && mbt_reg_attached;

  // The heat check of the previous cycle withdraws the armed commit in this
  // cycle, before angle or an APB decision can see it, and refuses it at the
  // edge. A disable in the same cycle drops it without a refusal.
  reg  mbt_reg_armed_state;
  wire mbt_reg_heat_refused = mbt_reg_armed_state && mbt_reg_val_heat_over && !mbt_reg_cmd_disable;

  assign mbt_reg_commit_armed = mbt_reg_armed_state && !mbt_reg_val_heat_over;

  assign mbt_reg_val_start = mbt_reg_cmd_enable || mbt_reg_cmd_commit;
  assign mbt_reg_val_commit = mbt_reg_cmd_commit;
  assign mbt_reg_val_abort = mbt_reg_cmd_disable && mbt_reg_val_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_val_is_commit <= 1'b0;
    end else if (mbt_reg_val_start) begin
      mbt_reg_val_is_commit <= mbt_reg_cmd_commit;
    end
  end

  // ==========================================================================
  // Enable and commit state
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_enable      <= 1'b0;
      mbt_reg_cfg_load    <= 1'b0;
      mbt_reg_armed_state <= 1'b0;
      mbt_reg_attached    <= 1'b0;
      mbt_reg_hist_clear  <= 1'b0;
      mbt_reg_heat_init   <= 1'b0;
      mbt_reg_safe_clear  <= 1'b0;
    end else begin
      mbt_reg_cfg_load   <= mbt_reg_pass_enable;
      mbt_reg_hist_clear <= (mbt_reg_pass_enable && mbt_reg_val_clear) || mbt_reg_cmd_hist_clear;
      mbt_reg_heat_init  <= mbt_reg_pass_enable && mbt_reg_first;
      mbt_reg_safe_clear <= mbt_reg_cmd_safe_clear;

      if (mbt_reg_cmd_disable) begin
        mbt_reg_enable <= 1'b0;
      end else if (mbt_reg_pass_enable) begin
        mbt_reg_enable <= 1'b1;
      end

      if (mbt_reg_commit_attach) begin
        mbt_reg_armed_state <= 1'b0;
      end else if (mbt_reg_cmd_disable || mbt_reg_cmd_cancel || mbt_reg_heat_refused) begin
        mbt_reg_armed_state <= 1'b0;
      end else if (mbt_reg_pass_commit) begin
        mbt_reg_armed_state <= 1'b1;
      end

      if (mbt_reg_commit_attach) begin
        mbt_reg_attached <= 1'b1;
      end else if (mbt_reg_complete) begin
        mbt_reg_attached <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // History
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_first       <= 1'b1;
      mbt_reg_hist_kept   <= 1'b0;
      mbt_reg_hist_budget <= {MBT_BUDGET_W{1'b0}};
      mbt_reg_last_nviews <= {MBT_NVIEWS_W{1'b0}};
      mbt_reg_last_kv     <= {MBT_KV_W{1'b0}};
      mbt_reg_last_min    <= {MBT_MA_W{1'b0}};
      mbt_reg_last_max    <= {MBT_MA_W{1'b0}};
    end else begin
      if (mbt_reg_pass_enable) begin
        mbt_reg_first       <= 1'b0;
        mbt_reg_hist_kept   <= 1'b1;
        mbt_reg_hist_budget <= mbt_reg_shd_budget;
        mbt_reg_last_nviews <= mbt_reg_cfg_nviews;
        mbt_reg_last_kv     <= mbt_reg_cfg_kv;
        mbt_reg_last_min    <= mbt_reg_cfg_ma_min;
        mbt_reg_last_max    <= mbt_reg_cfg_ma_max;
      end else if (mbt_reg_cmd_hist_clear) begin
        mbt_reg_hist_kept <= 1'b0;
      end else if (mbt_reg_commit_attach) begin
        mbt_reg_hist_budget <= mbt_reg_shd_budget;
      end
    end
  end

  // heat limit in force
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_limit_in_force <= {MBT_HEAT_W{1'b0}};
    end else if (mbt_reg_pass_enable || mbt_reg_commit_attach) begin
      mbt_reg_limit_in_force <= mbt_reg_shd_heat_limit;
    end
  end

  // ==========================================================================
  // Validation result and commit count
  // ==========================================================================
  localparam [MBT_REF_W-1:0] HEAT_REASON = {{(MBT_REF_W - 1) {1'b0}}, 1'b1} << MBT_REF_HEAT_BELOW;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_val_result   <= {(MBT_VR_DONE + 1) {1'b0}};
      mbt_reg_commit_count <= 32'd0;
    end else begin
      if (mbt_reg_result) begin
        mbt_reg_val_result <= {1'b1, mbt_reg_val_is_commit, mbt_reg_val_reasons};
      end else if (mbt_reg_heat_refused) begin
        mbt_reg_val_result <= {1'b1, 1'b1, HEAT_REASON};
      end
      if (mbt_reg_complete) begin
        mbt_reg_commit_count <= mbt_reg_commit_count + 32'd1;
      end
    end
  end

  assign mbt_reg_val_evt_push = mbt_reg_refused || mbt_reg_heat_refused;
  assign mbt_reg_val_evt_code = (mbt_reg_val_is_commit || mbt_reg_heat_refused) ? MBT_EVT_COMMIT_REF :
      MBT_EVT_ENABLE_REF;
  assign mbt_reg_val_evt_data = {
    {(MBT_EVT_DATA_W - MBT_REF_W) {1'b0}}, mbt_reg_heat_refused ? HEAT_REASON : mbt_reg_val_reasons
  };
  assign mbt_reg_done_evt_push = mbt_reg_complete;
  assign mbt_reg_done_evt_data = mbt_reg_commit_count + 32'd1;

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  reg  [MBT_INT_W-1:0] mbt_reg_sticky;
  reg                  mbt_reg_safe_prev;
  wire [MBT_INT_W-1:0] mbt_reg_sticky_set;
  wire [MBT_INT_W-1:0] mbt_reg_sticky_clear;

  assign mbt_reg_sticky_set[MBT_INT_EVT_PENDING] = 1'b0;
  assign mbt_reg_sticky_set[MBT_INT_EVT_OVERFLOW] = mbt_reg_evt_dropped;
  assign mbt_reg_sticky_set[MBT_INT_SAFE_ENTRY] = mbt_reg_safe_rise;
  assign mbt_reg_sticky_set[MBT_INT_COMMIT_DONE] = mbt_reg_complete;
  assign mbt_reg_sticky_set[MBT_INT_COMMIT_REF] = (mbt_reg_refused && mbt_reg_val_is_commit) || mbt_reg_heat_refused;
  assign mbt_reg_sticky_set[MBT_INT_ENABLE_REF] = mbt_reg_refused && !mbt_reg_val_is_commit;
  assign mbt_reg_sticky_set[MBT_INT_ROT_CLOSE] = mbt_reg_stat_close;

  assign mbt_reg_sticky_clear = mbt_reg_int_clear ? mbt_reg_wdata[MBT_INT_W-1:0] : {MBT_INT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_sticky     <= {MBT_INT_W{1'b0}};
      mbt_reg_safe_prev  <= 1'b1;
      mbt_reg_int_enable <= {MBT_INT_W{1'b0}};
      mbt_irq            <= 1'b0;
    end else begin
      mbt_reg_sticky    <= (mbt_reg_sticky & ~mbt_reg_sticky_clear) | mbt_reg_sticky_set;
      mbt_reg_safe_prev <= mbt_chk_safe;
      if (mbt_reg_int_enable_we) begin
        mbt_reg_int_enable <= mbt_reg_wdata[MBT_INT_W-1:0];
      end
      mbt_irq <= ((mbt_reg_int_status & mbt_reg_int_enable) != {MBT_INT_W{1'b0}});
    end
  end

  assign mbt_reg_safe_rise = mbt_chk_safe && !mbt_reg_safe_prev;
  assign mbt_reg_enable_pass = mbt_reg_pass_enable;
  assign mbt_reg_int_status = {
    mbt_reg_sticky[MBT_INT_W-1:MBT_INT_EVT_PENDING+1], !mbt_reg_evt_empty
  };
  assign mbt_reg_evt_drops_clear = mbt_reg_int_clear && mbt_reg_wdata[MBT_INT_EVT_OVERFLOW];

endmodule
