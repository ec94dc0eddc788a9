// ============================================================================
// mbt_ecg_rr.v : R-R timers, gating states and events
// ============================================================================

module mbt_ecg_rr (
    clk,
    rst_n,
    mbt_reg_cfg_ecg_enable,
    mbt_reg_cfg_ecg_refract,
    mbt_reg_cfg_ecg_loss,
    mbt_ecg_edge,
    mbt_ecg_set_switch,
    mbt_ecg_set_next_mean,
    mbt_ecg_set_mean,
    mbt_ecg_set_l1,
    mbt_ecg_set_h1,
    mbt_ecg_set_l2,
    mbt_ecg_set_h2,
    mbt_ecg_hist_clear,
    mbt_ecg_hist_add,
    mbt_ecg_hist_value,
    mbt_ecg_timer_a,
    mbt_ecg_state,
    mbt_ecg_last_rr,
    mbt_ecg_r_count,
    mbt_ecg_r_accepted,
    mbt_ecg_edge_ignored,
    mbt_ecg_suspend,
    mbt_ecg_evt_valid,
    mbt_ecg_evt_code,
    mbt_ecg_evt_data
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_ecg_enable;
  input wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract;
  input wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss;
  input wire mbt_ecg_edge;
  input wire mbt_ecg_set_switch;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_set_next_mean;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_set_mean;
  input wire [MBT_ECG_THR_W-1:0] mbt_ecg_set_l1;
  input wire [MBT_ECG_THR_W-1:0] mbt_ecg_set_h1;
  input wire [MBT_ECG_THR_W-1:0] mbt_ecg_set_l2;
  input wire [MBT_ECG_THR_W-1:0] mbt_ecg_set_h2;
  output wire mbt_ecg_hist_clear;
  output reg mbt_ecg_hist_add;
  output reg [MBT_ECG_TIME_W-1:0] mbt_ecg_hist_value;
  output reg [MBT_ECG_TIME_W-1:0] mbt_ecg_timer_a;
  output reg [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  output reg [MBT_ECG_TIME_W-1:0] mbt_ecg_last_rr;
  output reg [MBT_ECG_TIME_W-1:0] mbt_ecg_r_count;
  output reg mbt_ecg_r_accepted;
  output reg mbt_ecg_edge_ignored;
  output reg mbt_ecg_suspend;
  output reg mbt_ecg_evt_valid;
  output reg [MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  output reg [MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;

  localparam TIME_W = MBT_ECG_TIME_W;
  localparam [TIME_W-1:0] TIME_ONE = 32'd1;
  localparam [TIME_W-1:0] TIME_MAX = 32'hFFFF_FFFF;
  localparam [TIME_W-1:0] DATA31_MAX = 32'h7FFF_FFFF;
  localparam [TIME_W-1:0] DATA30_MAX = 32'h3FFF_FFFF;

  wire mbt_ecg_enable;

  assign mbt_ecg_enable = mbt_reg_cfg_ecg_enable;

  // ==========================================================================
  // Timers
  // ==========================================================================
  // A counts from the last accepted R wave and T from the last normal one.
  // Both hold 0 while the ECG enable is off, so they read 0 in the first
  // cycle it is on, and 1 in the cycle after their R wave.
  reg  [TIME_W-1:0] mbt_ecg_timer_t;
  reg               mbt_ecg_seen;
  wire              mbt_ecg_accept;
  reg               mbt_ecg_restart_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_timer_a <= {TIME_W{1'b0}};
      mbt_ecg_timer_t <= {TIME_W{1'b0}};
      mbt_ecg_seen    <= 1'b0;
    end else if (!mbt_ecg_enable) begin
      mbt_ecg_timer_a <= {TIME_W{1'b0}};
      mbt_ecg_timer_t <= {TIME_W{1'b0}};
      mbt_ecg_seen    <= 1'b0;
    end else begin
      if (mbt_ecg_accept) begin
        mbt_ecg_timer_a <= TIME_ONE;
        mbt_ecg_seen    <= 1'b1;
      end else if (mbt_ecg_timer_a != TIME_MAX) begin
        mbt_ecg_timer_a <= mbt_ecg_timer_a + TIME_ONE;
      end
      if (mbt_ecg_restart_t) begin
        mbt_ecg_timer_t <= TIME_ONE;
      end else if (mbt_ecg_timer_t != TIME_MAX) begin
        mbt_ecg_timer_t <= mbt_ecg_timer_t + TIME_ONE;
      end
    end
  end

  // ==========================================================================
  // R wave and refractory time
  // ==========================================================================
  wire mbt_ecg_refractory;
  wire mbt_ecg_ignore;

  assign mbt_ecg_refractory = mbt_ecg_seen && (mbt_ecg_timer_a < mbt_reg_cfg_ecg_refract);
  assign mbt_ecg_accept = mbt_ecg_enable && mbt_ecg_edge && !mbt_ecg_refractory;
  assign mbt_ecg_ignore = mbt_ecg_enable && mbt_ecg_edge && mbt_ecg_refractory;

  // ==========================================================================
  // Threshold tests
  // ==========================================================================
  // A crossing acts only in the first cycle its timer is above the limit, so
  // each test remembers its result of the cycle before.
  wire [MBT_ECG_THR_W-1:0] mbt_ecg_t_wide;
  wire                     mbt_ecg_below_l1;
  wire                     mbt_ecg_above_h1;
  wire                     mbt_ecg_in_second;
  wire                     mbt_ecg_above_h2;
  wire                     mbt_ecg_above_loss;
  reg                      mbt_ecg_above_h1_prev;
  reg                      mbt_ecg_above_h2_prev;
  reg                      mbt_ecg_above_loss_prev;
  wire                     mbt_ecg_cross_h1;
  wire                     mbt_ecg_cross_h2;
  wire                     mbt_ecg_cross_loss;

  assign mbt_ecg_t_wide     = {2'b00, mbt_ecg_timer_t};
  assign mbt_ecg_below_l1   = mbt_ecg_t_wide < mbt_ecg_set_l1;
  assign mbt_ecg_above_h1   = mbt_ecg_t_wide > mbt_ecg_set_h1;
  assign mbt_ecg_above_h2   = mbt_ecg_t_wide > mbt_ecg_set_h2;
  assign mbt_ecg_in_second  = (mbt_ecg_t_wide >= mbt_ecg_set_l2) && !mbt_ecg_above_h2;
  assign mbt_ecg_above_loss = mbt_ecg_timer_a > mbt_reg_cfg_ecg_loss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_above_h1_prev   <= 1'b0;
      mbt_ecg_above_h2_prev   <= 1'b0;
      mbt_ecg_above_loss_prev <= 1'b0;
    end else begin
      mbt_ecg_above_h1_prev   <= mbt_ecg_enable && mbt_ecg_above_h1;
      mbt_ecg_above_h2_prev   <= mbt_ecg_enable && mbt_ecg_above_h2;
      mbt_ecg_above_loss_prev <= mbt_ecg_enable && mbt_ecg_above_loss;
    end
  end

  assign mbt_ecg_cross_h1   = mbt_ecg_above_h1 && !mbt_ecg_above_h1_prev;
  assign mbt_ecg_cross_h2   = mbt_ecg_above_h2 && !mbt_ecg_above_h2_prev;
  assign mbt_ecg_cross_loss = mbt_ecg_above_loss && !mbt_ecg_above_loss_prev;

  // ==========================================================================
  // State rules
  // ==========================================================================
  // An accepted R wave takes precedence over every crossing, and a loss over
  // the rules of the state.
  reg  [  MBT_ECG_ST_W-1:0] mbt_ecg_state_next;
  reg                       mbt_ecg_started;
  reg                       mbt_ecg_started_next;
  reg                       mbt_ecg_rule_clear;
  reg                       mbt_ecg_add;
  reg  [        TIME_W-1:0] mbt_ecg_add_value;
  reg                       mbt_ecg_enter_suspend;
  reg                       mbt_ecg_evt_next;
  reg  [MBT_EVT_CODE_W-1:0] mbt_ecg_code_next;
  reg  [MBT_EVT_DATA_W-1:0] mbt_ecg_data_next;
  wire [              30:0] mbt_ecg_t_data31;
  wire [              29:0] mbt_ecg_t_data30;
  wire [              29:0] mbt_ecg_a_data30;

  assign mbt_ecg_t_data31 = (mbt_ecg_timer_t > DATA31_MAX) ? DATA31_MAX[30:0] :
      mbt_ecg_timer_t[30:0];
  assign mbt_ecg_t_data30 = (mbt_ecg_timer_t > DATA30_MAX) ? DATA30_MAX[29:0] :
      mbt_ecg_timer_t[29:0];
  assign mbt_ecg_a_data30 = (mbt_ecg_timer_a > DATA30_MAX) ? DATA30_MAX[29:0] :
      mbt_ecg_timer_a[29:0];

  always @* begin
    mbt_ecg_state_next    = mbt_ecg_state;
    mbt_ecg_started_next  = mbt_ecg_started;
    mbt_ecg_restart_t     = 1'b0;
    mbt_ecg_rule_clear    = 1'b0;
    mbt_ecg_add           = 1'b0;
    mbt_ecg_add_value     = mbt_ecg_timer_a;
    mbt_ecg_enter_suspend = 1'b0;
    mbt_ecg_evt_next      = 1'b0;
    mbt_ecg_code_next     = MBT_EVT_NONE;
    mbt_ecg_data_next     = {MBT_EVT_DATA_W{1'b0}};

    if (mbt_ecg_accept) begin
      case (mbt_ecg_state)
        MBT_ECG_ST_ACQUIRE: begin
          mbt_ecg_restart_t    = 1'b1;
          mbt_ecg_started_next = 1'b1;
          mbt_ecg_add          = mbt_ecg_started;
          mbt_ecg_add_value    = mbt_ecg_timer_a;
        end

        MBT_ECG_ST_GATING: begin
          if (mbt_ecg_below_l1 || mbt_ecg_above_h1) begin
            mbt_ecg_state_next    = MBT_ECG_ST_SUSPENDED;
            mbt_ecg_enter_suspend = 1'b1;
            mbt_ecg_evt_next      = 1'b1;
            mbt_ecg_code_next     = MBT_EVT_ECG_SUSPEND;
            mbt_ecg_data_next     = {mbt_ecg_above_h1, mbt_ecg_t_data31};
          end else begin
            mbt_ecg_restart_t = 1'b1;
            mbt_ecg_add       = 1'b1;
            mbt_ecg_add_value = mbt_ecg_timer_t;
          end
        end

        MBT_ECG_ST_SUSPENDED: begin
          if ((!mbt_ecg_below_l1 && !mbt_ecg_above_h1) || mbt_ecg_in_second) begin
            mbt_ecg_state_next = MBT_ECG_ST_GATING;
            mbt_ecg_restart_t  = 1'b1;
            mbt_ecg_evt_next   = 1'b1;
            mbt_ecg_code_next  = MBT_EVT_ECG_GATING;
            mbt_ecg_data_next  = mbt_ecg_set_mean;
          end else if (!mbt_ecg_below_l1) begin
            // This R wave is the first of the new history.
            mbt_ecg_state_next   = MBT_ECG_ST_ACQUIRE;
            mbt_ecg_rule_clear   = 1'b1;
            mbt_ecg_started_next = 1'b1;
            mbt_ecg_evt_next     = 1'b1;
            mbt_ecg_code_next    = MBT_EVT_ECG_CLEAR;
            mbt_ecg_data_next    = {MBT_ECG_CLR_RWAVE, mbt_ecg_t_data30};
          end
        end

        default: begin
          mbt_ecg_state_next = MBT_ECG_ST_ACQUIRE;
        end
      endcase
    end else if (mbt_ecg_cross_loss) begin
      mbt_ecg_state_next   = MBT_ECG_ST_ACQUIRE;
      mbt_ecg_rule_clear   = 1'b1;
      mbt_ecg_started_next = 1'b0;
      mbt_ecg_evt_next     = 1'b1;
      mbt_ecg_code_next    = MBT_EVT_ECG_CLEAR;
      mbt_ecg_data_next    = {MBT_ECG_CLR_LOSS, mbt_ecg_a_data30};
    end else begin
      case (mbt_ecg_state)
        MBT_ECG_ST_ACQUIRE: begin
          if (mbt_ecg_set_switch) begin
            mbt_ecg_state_next = MBT_ECG_ST_GATING;
            mbt_ecg_evt_next   = 1'b1;
            mbt_ecg_code_next  = MBT_EVT_ECG_GATING;
            mbt_ecg_data_next  = mbt_ecg_set_next_mean;
          end
        end

        MBT_ECG_ST_GATING: begin
          if (mbt_ecg_cross_h1) begin
            mbt_ecg_state_next    = MBT_ECG_ST_SUSPENDED;
            mbt_ecg_enter_suspend = 1'b1;
            mbt_ecg_evt_next      = 1'b1;
            mbt_ecg_code_next     = MBT_EVT_ECG_SUSPEND;
            mbt_ecg_data_next     = {1'b1, mbt_ecg_t_data31};
          end
        end

        MBT_ECG_ST_SUSPENDED: begin
          if (mbt_ecg_cross_h2) begin
            mbt_ecg_state_next   = MBT_ECG_ST_ACQUIRE;
            mbt_ecg_rule_clear   = 1'b1;
            mbt_ecg_started_next = 1'b0;
            mbt_ecg_evt_next     = 1'b1;
            mbt_ecg_code_next    = MBT_EVT_ECG_CLEAR;
            mbt_ecg_data_next    = {MBT_ECG_CLR_PASSED, mbt_ecg_t_data30};
          end
        end

        default: begin
          mbt_ecg_state_next = MBT_ECG_ST_ACQUIRE;
        end
      endcase
    end
  end

  assign mbt_ecg_hist_clear = !mbt_ecg_enable || mbt_ecg_rule_clear;

  // ==========================================================================
  // State, history request and status
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_state      <= MBT_ECG_ST_ACQUIRE;
      mbt_ecg_started    <= 1'b0;
      mbt_ecg_hist_add   <= 1'b0;
      mbt_ecg_hist_value <= {TIME_W{1'b0}};
    end else if (!mbt_ecg_enable) begin
      mbt_ecg_state    <= MBT_ECG_ST_ACQUIRE;
      mbt_ecg_started  <= 1'b0;
      mbt_ecg_hist_add <= 1'b0;
    end else begin
      mbt_ecg_state    <= mbt_ecg_state_next;
      mbt_ecg_started  <= mbt_ecg_started_next;
      mbt_ecg_hist_add <= mbt_ecg_add;
      if (mbt_ecg_add) begin
        mbt_ecg_hist_value <= mbt_ecg_add_value;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_last_rr      <= {TIME_W{1'b0}};
      mbt_ecg_r_count      <= {TIME_W{1'b0}};
      mbt_ecg_r_accepted   <= 1'b0;
      mbt_ecg_edge_ignored <= 1'b0;
      mbt_ecg_suspend      <= 1'b0;
      mbt_ecg_evt_valid    <= 1'b0;
      mbt_ecg_evt_code     <= MBT_EVT_NONE;
      mbt_ecg_evt_data     <= {MBT_EVT_DATA_W{1'b0}};
    end else begin
      if (mbt_ecg_accept) begin
        mbt_ecg_last_rr <= mbt_ecg_timer_a;
        mbt_ecg_r_count <= mbt_ecg_r_count + TIME_ONE;
      end
      mbt_ecg_r_accepted   <= mbt_ecg_accept;
      mbt_ecg_edge_ignored <= mbt_ecg_ignore;
      mbt_ecg_suspend      <= mbt_ecg_enable && mbt_ecg_enter_suspend;
      mbt_ecg_evt_valid    <= mbt_ecg_enable && mbt_ecg_evt_next;
      if (mbt_ecg_enable && mbt_ecg_evt_next) begin
        mbt_ecg_evt_code <= mbt_ecg_code_next;
        mbt_ecg_evt_data <= mbt_ecg_data_next;
      end
    end
  end

endmodule
