// ============================================================================
// mbt_chk_hist.v : checker heat, budget and slew history
// ============================================================================

module mbt_chk_hist (
    clk,
    rst_n,
    enable,
    hist_clear,
    heat_init,
    cfg_load,
    cfg_nviews,
    cfg_view_period,
    cfg_kv,
    cfg_ma_min,
    cfg_kcool,
    cfg_kheat,
    cfg_shift,
    cfg_heat_init,
    fallback,
    safe,
    rec_seen,
    fin_valid,
    fin_ma,
    cmd_valid,
    cmd_ma,
    cmd_power,
    cmd_heat,
    slew_ref,
    window_sum,
    heat,
    heat_decayed,
    heat_snap,
    fin_snap
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter RING_DEPTH = MBT_LIM_RING_DEPTH;
  parameter RING_AW = MBT_LIM_RING_AW;

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire hist_clear;
  input wire heat_init;
  input wire cfg_load;
  input wire [MBT_NVIEWS_W-1:0] cfg_nviews;
  input wire [MBT_PERIOD_W-1:0] cfg_view_period;
  input wire [MBT_KV_W-1:0] cfg_kv;
  input wire [MBT_MA_W-1:0] cfg_ma_min;
  input wire [31:0] cfg_kcool;
  input wire [15:0] cfg_kheat;
  input wire [5:0] cfg_shift;
  input wire [MBT_HEAT_W-1:0] cfg_heat_init;
  input wire [MBT_MA_W-1:0] fallback;
  input wire safe;
  input wire rec_seen;
  input wire fin_valid;
  input wire [MBT_MA_W-1:0] fin_ma;
  input wire cmd_valid;
  input wire [MBT_MA_W-1:0] cmd_ma;
  output wire [MBT_LIM_K_W-1:0] cmd_power;
  output wire [MBT_LIM_AHEAT_W-1:0] cmd_heat;
  output reg [MBT_MA_W-1:0] slew_ref;
  output reg [MBT_BUDGET_W-1:0] window_sum;
  output reg [MBT_HEAT_W-1:0] heat;
  output reg [MBT_HEAT_W-1:0] heat_decayed;
  output reg [MBT_HEAT_W-1:0] heat_snap;
  output reg [MBT_MA_W-1:0] fin_snap;

  localparam NV = MBT_NVIEWS_W;
  localparam PROD_W = NV + MBT_MA_W;

  // ==========================================================================
  // Slew reference
  // ==========================================================================
  wire [MBT_MA_W-1:0] ref_source = fin_valid ? fin_ma : slew_ref;
  wire                ref_lower = safe && (fallback < ref_source);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_ref <= {MBT_MA_W{1'b0}};
    end else if (hist_clear) begin
      slew_ref <= cfg_ma_min;
    end else if (fin_valid || safe) begin
      slew_ref <= ref_lower ? fallback : ref_source;
    end
  end

  // ==========================================================================
  // Budget window, written downwards from slot N - 2
  // ==========================================================================
  wire [      NV-1:0] top_slot = cfg_nviews - {{(NV - 2) {1'b0}}, 2'd2};
  wire [      NV-1:0] full_count = cfg_nviews - {{(NV - 1) {1'b0}}, 1'b1};

  reg  [      NV-1:0] slot;
  reg  [      NV-1:0] written;
  reg  [MBT_MA_W-1:0] leaving;
  reg                 fetch;
  reg                 fetched;

  wire [MBT_MA_W-1:0] ring_rdata;

  mbt_ram_sp #(
      .DEPTH (RING_DEPTH),
      .WIDTH (MBT_MA_W),
      .ADDR_W(RING_AW)
  ) u_ring (
      .clk  (clk),
      .en   (fin_valid || fetch),
      .we   (fin_valid),
      .addr (slot[RING_AW-1:0]),
      .wdata(fin_ma),
      .rdata(ring_rdata)
  );

  // N x min - min, the slots before the clear counted as min
  wire [PROD_W-1:0] n_by_min = {3'd0, cfg_nviews} * cfg_ma_min;
  wire [PROD_W-1:0] clear_value = n_by_min - {{NV{1'b0}}, cfg_ma_min};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot       <= {NV{1'b0}};
      written    <= {NV{1'b0}};
      leaving    <= {MBT_MA_W{1'b0}};
      fetch      <= 1'b0;
      fetched    <= 1'b0;
      window_sum <= {MBT_BUDGET_W{1'b0}};
    end else begin
      fetch   <= hist_clear || fin_valid;
      fetched <= fetch;

      if (hist_clear) begin
        slot       <= top_slot;
        written    <= {NV{1'b0}};
        window_sum <= {{(MBT_BUDGET_W - PROD_W) {1'b0}}, clear_value};
      end else if (fin_valid) begin
        slot <= (slot == {NV{1'b0}}) ? top_slot : slot - 1'b1;
        written <= (written < full_count) ? written + 1'b1 : written;
        window_sum <= window_sum + {{(MBT_BUDGET_W - MBT_MA_W) {1'b0}}, fin_ma} -
            {{(MBT_BUDGET_W - MBT_MA_W) {1'b0}}, leaving};
      end

      if (fetched) begin
        leaving <= (written < full_count) ? cfg_ma_min : ring_rdata;
      end
    end
  end

  // ==========================================================================
  // Anode heat
  // ==========================================================================

  // Heat of a setpoint as ((kV x m) x k_heat) >> s, for the command in the
  // cycle it enters and for the final setpoint in every other cycle. The
  // next command comes ten cycles after a final setpoint at the earliest,
  // so the two never meet.
  wire [       MBT_MA_W-1:0] heat_source = cmd_valid ? cmd_ma : fin_ma;
  reg  [    MBT_LIM_K_W-1:0] kv_ma_s1;
  reg  [               27:0] part_hi_s2;
  reg  [               27:0] part_lo_s2;
  reg  [MBT_LIM_AHEAT_W-1:0] added_s3;
  reg  [                2:0] add_stage;

  wire [MBT_LIM_AHEAT_W-1:0] added_full = {part_hi_s2, 12'd0} + {12'd0, part_lo_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kv_ma_s1   <= {MBT_LIM_K_W{1'b0}};
      part_hi_s2 <= 28'd0;
      part_lo_s2 <= 28'd0;
      added_s3   <= {MBT_LIM_AHEAT_W{1'b0}};
      add_stage  <= 3'd0;
    end else begin
      add_stage  <= {add_stage[1:0], fin_valid};
      kv_ma_s1   <= {8'd0, cfg_kv} * heat_source;
      part_hi_s2 <= {4'd0, kv_ma_s1[23:12]} * cfg_kheat;
      part_lo_s2 <= {4'd0, kv_ma_s1[11:0]} * cfg_kheat;
      added_s3   <= added_full >> cfg_shift;
    end
  end

  assign cmd_power = kv_ma_s1;
  assign cmd_heat  = added_s3;

  // Decay of H, then of decay(H), through one pipeline, formed again after
  // H or k_cool changes. decay(H) is fed back as it leaves, so it is held
  // from four cycles and decay(decay(H)) from seven cycles after the change.
  reg  [           6:0] decay_step;
  reg  [          31:0] kcool_seen;
  reg  [MBT_HEAT_W-1:0] heat_decayed2;
  wire [MBT_HEAT_W-1:0] decay_result;
  wire [MBT_HEAT_W-1:0] decay_source = (|decay_step[5:3]) ? decay_result : heat;
  wire                  decay_restart;
  wire                  heat_update;

  mbt_chk_decay u_decay (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbt_chk_decay_heat_s0 (decay_source),
      .mbt_chk_decay_kcool_s0(cfg_kcool),
      .mbt_chk_decay_heat_s3 (decay_result)
  );

  assign decay_restart = heat_update || (kcool_seen != cfg_kcool);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decay_step    <= 7'd0;
      kcool_seen    <= 32'd0;
      heat_decayed  <= {MBT_HEAT_W{1'b0}};
      heat_decayed2 <= {MBT_HEAT_W{1'b0}};
    end else begin
      kcool_seen <= cfg_kcool;
      decay_step <= decay_restart ? 7'd1 : {decay_step[5:0], 1'b0};
      if (decay_step[3]) begin
        heat_decayed <= decay_result;
      end
      if (decay_step[6]) begin
        heat_decayed2 <= decay_result;
      end
    end
  end

  // Cooling steps while disabled
  reg  [MBT_PERIOD_W-1:0] since_step;
  reg                     step_due;
  reg                     busy;
  reg  [             3:0] settle;

  // decay(H) is stale from the cycle k_cool changes until the restarted
  // pipeline has delivered it again
  wire                    decay_fresh = !(|decay_step[3:0]) && (kcool_seen == cfg_kcool);

  // Due when the view period left is zero or negative, so that a period
  // lowered below the count takes effect at once
  wire [  MBT_PERIOD_W:0] period_left = {1'b0, cfg_view_period} - {1'b0, since_step};
  wire                    period_end = period_left[MBT_PERIOD_W] || !(|period_left);
  wire                    step_now = (step_due || period_end) && !enable && !busy && !rec_seen &&
      (settle == 4'd0) && decay_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_step <= {MBT_PERIOD_W{1'b0}};
      step_due   <= 1'b0;
      busy       <= 1'b0;
      settle     <= 4'd0;
    end else begin
      since_step <= enable ? {MBT_PERIOD_W{1'b0}} :
          (period_end ? {{(MBT_PERIOD_W - 1) {1'b0}}, 1'b1} : since_step + 1'b1);
      step_due   <= !enable && (step_due || period_end) && !step_now;
      busy       <= rec_seen || (busy && !fin_valid);
      settle     <= fin_valid ? MBT_LIM_TICK_QUIET[3:0] : ((settle == 4'd0) ? 4'd0 : settle - 1'b1);
    end
  end

  // Heat state
  assign heat_update = heat_init || add_stage[2] || step_now;

  wire [MBT_LIM_AHEAT_W:0] heat_next = {9'd0, heat_decayed} + {1'b0, added_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heat      <= {MBT_HEAT_W{1'b0}};
      heat_snap <= {MBT_HEAT_W{1'b0}};
      fin_snap  <= {MBT_MA_W{1'b0}};
    end else begin
      if (heat_init) begin
        heat <= cfg_heat_init;
      end else if (add_stage[2]) begin
        heat <= (heat_next > {9'd0, {MBT_HEAT_W{1'b1}}}) ? {MBT_HEAT_W{1'b1}} :
            heat_next[MBT_HEAT_W-1:0];
      end else if (step_now) begin
        heat <= heat_decayed;
      end

      if (heat_init || cfg_load) begin
        heat_snap <= heat_init ? cfg_heat_init : heat;
        fin_snap  <= {MBT_MA_W{1'b0}};
      end else if (fin_valid) begin
        heat_snap <= heat_decayed2;
        fin_snap  <= fin_ma;
      end
    end
  end

endmodule
