// ============================================================================
// mbt_lim_hist.v : heat, budget and slew history of one unit
// ============================================================================

module mbt_lim_hist (
    clk,
    rst_n,
    mbt_reg_enable,
    mbt_reg_hist_clear,
    mbt_reg_heat_init,
    mbt_reg_cfg_load,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_view_period,
    mbt_reg_cfg_ma_min,
    mbt_reg_cfg_heat_kcool,
    mbt_reg_cfg_heat_shift,
    mbt_reg_cfg_heat_init,
    mbt_lim_heat_k,
    mbt_lim_act_fallback,
    mbt_lim_fallback_next,
    mbt_chk_safe,
    mbt_mod_rec_valid,
    mbt_chk_fin_valid,
    mbt_chk_fin_ma,
    mbt_lim_ref,
    mbt_lim_ref_low,
    mbt_lim_sum,
    mbt_lim_heat,
    mbt_lim_decayed2,
    mbt_lim_snap,
    mbt_lim_fsnap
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
  input wire mbt_reg_enable;
  input wire mbt_reg_hist_clear;
  input wire mbt_reg_heat_init;
  input wire mbt_reg_cfg_load;
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  input wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  input wire [MBT_LIM_KCOOL_W-1:0] mbt_reg_cfg_heat_kcool;
  input wire [MBT_LIM_SHIFT_W-1:0] mbt_reg_cfg_heat_shift;
  input wire [MBT_HEAT_W-1:0] mbt_reg_cfg_heat_init;
  input wire [MBT_LIM_K_W-1:0] mbt_lim_heat_k;
  input wire [MBT_MA_W-1:0] mbt_lim_act_fallback;
  input wire [MBT_MA_W-1:0] mbt_lim_fallback_next;
  input wire mbt_chk_safe;
  input wire mbt_mod_rec_valid;
  input wire mbt_chk_fin_valid;
  input wire [MBT_MA_W-1:0] mbt_chk_fin_ma;
  output reg [MBT_MA_W-1:0] mbt_lim_ref;
  output reg [MBT_MA_W-1:0] mbt_lim_ref_low;
  output reg [MBT_BUDGET_W-1:0] mbt_lim_sum;
  output reg [MBT_HEAT_W-1:0] mbt_lim_heat;
  output reg [MBT_HEAT_W-1:0] mbt_lim_decayed2;
  output reg [MBT_HEAT_W-1:0] mbt_lim_snap;
  output reg [MBT_MA_W-1:0] mbt_lim_fsnap;

  // ==========================================================================
  // Slew reference
  // ==========================================================================
  wire [MBT_MA_W-1:0] mbt_lim_fin_capped = (mbt_chk_fin_ma < mbt_lim_act_fallback) ?
      mbt_chk_fin_ma : mbt_lim_act_fallback;
  wire [MBT_MA_W-1:0] mbt_lim_ref_capped = (mbt_lim_ref < mbt_lim_act_fallback) ? mbt_lim_ref :
      mbt_lim_act_fallback;

  reg [MBT_MA_W-1:0] mbt_lim_ref_next;

  always @(*) begin
    if (mbt_reg_hist_clear) begin
      mbt_lim_ref_next = mbt_reg_cfg_ma_min;
    end else if (mbt_chk_fin_valid) begin
      mbt_lim_ref_next = mbt_chk_safe ? mbt_lim_fin_capped : mbt_chk_fin_ma;
    end else if (mbt_chk_safe) begin
      mbt_lim_ref_next = mbt_lim_ref_capped;
    end else begin
      mbt_lim_ref_next = mbt_lim_ref;
    end
  end

  // The loop stage reads min(ref, fallback) in a safe cycle. It is kept
  // ready in a register so that the loop stage adds only a select on safe.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_ref     <= {MBT_MA_W{1'b0}};
      mbt_lim_ref_low <= {MBT_MA_W{1'b0}};
    end else begin
      mbt_lim_ref <= mbt_lim_ref_next;
      mbt_lim_ref_low <= (mbt_lim_ref_next < mbt_lim_fallback_next) ? mbt_lim_ref_next :
          mbt_lim_fallback_next;
    end
  end

  // ==========================================================================
  // Budget window
  // ==========================================================================
  localparam NV = MBT_NVIEWS_W;

  wire [NV-1:0] mbt_lim_slots = mbt_reg_cfg_nviews - 1'b1;
  wire [NV-1:0] mbt_lim_last_slot = mbt_reg_cfg_nviews - {{(NV - 2) {1'b0}}, 2'd2};

  reg [NV-1:0] mbt_lim_slot;
  reg [NV-1:0] mbt_lim_fill;
  reg [MBT_BUDGET_W-1:0] mbt_lim_pre_sum;
  reg mbt_lim_read_req;
  reg mbt_lim_read_data_valid;

  wire [MBT_MA_W-1:0] mbt_lim_ring_rdata;
  wire mbt_lim_ring_en = mbt_chk_fin_valid || mbt_lim_read_req;
  wire [RING_AW-1:0] mbt_lim_ring_addr = mbt_lim_slot[RING_AW-1:0];

  mbt_ram_sp #(
      .DEPTH (RING_DEPTH),
      .WIDTH (MBT_MA_W),
      .ADDR_W(RING_AW)
  ) u_ring (
      .clk  (clk),
      .en   (mbt_lim_ring_en),
      .we   (mbt_chk_fin_valid),
      .addr (mbt_lim_ring_addr),
      .wdata(mbt_chk_fin_ma),
      .rdata(mbt_lim_ring_rdata)
  );

  // (N - 1) x min for a clear, 13 x 16 bits
  wire [NV+MBT_MA_W-1:0] mbt_lim_slots_by_min = {{(MBT_MA_W - NV) {1'b0}}, mbt_lim_slots} *
      mbt_reg_cfg_ma_min;

  // A slot not written since the clear leaves as min
  wire [MBT_MA_W-1:0] mbt_lim_leaving = (mbt_lim_fill == mbt_lim_slots) ? mbt_lim_ring_rdata :
      mbt_reg_cfg_ma_min;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_slot            <= {NV{1'b0}};
      mbt_lim_fill            <= {NV{1'b0}};
      mbt_lim_sum             <= {MBT_BUDGET_W{1'b0}};
      mbt_lim_pre_sum         <= {MBT_BUDGET_W{1'b0}};
      mbt_lim_read_req        <= 1'b0;
      mbt_lim_read_data_valid <= 1'b0;
    end else begin
      mbt_lim_read_req        <= mbt_reg_hist_clear || mbt_chk_fin_valid;
      mbt_lim_read_data_valid <= mbt_lim_read_req;

      if (mbt_reg_hist_clear) begin
        mbt_lim_slot <= {NV{1'b0}};
        mbt_lim_fill <= {NV{1'b0}};
        mbt_lim_sum  <= {{(MBT_BUDGET_W - NV - MBT_MA_W) {1'b0}}, mbt_lim_slots_by_min};
      end else if (mbt_chk_fin_valid) begin
        mbt_lim_slot <= (mbt_lim_slot == mbt_lim_last_slot) ? {NV{1'b0}} : mbt_lim_slot + 1'b1;
        mbt_lim_fill <= (mbt_lim_fill == mbt_lim_slots) ? mbt_lim_fill : mbt_lim_fill + 1'b1;
        mbt_lim_sum  <= mbt_lim_pre_sum + {{(MBT_BUDGET_W - MBT_MA_W) {1'b0}}, mbt_chk_fin_ma};
      end

      if (mbt_lim_read_data_valid) begin
        mbt_lim_pre_sum <= mbt_lim_sum - {{(MBT_BUDGET_W - MBT_MA_W) {1'b0}}, mbt_lim_leaving};
      end
    end
  end

  // ==========================================================================
  // Anode heat
  // ==========================================================================

  // Heat of the final setpoint, (K x f) >> s over three stages
  localparam KHALF_W = MBT_LIM_K_W / 2;
  localparam ADD_W = KHALF_W + MBT_MA_W;

  reg [MBT_LIM_AHEAT_W-1:0] mbt_lim_add_prod_s2;
  reg [ADD_W-1:0] mbt_lim_add_hi_s1;
  reg [ADD_W-1:0] mbt_lim_add_lo_s1;
  reg [MBT_LIM_AHEAT_W-1:0] mbt_lim_add_heat_s3;
  reg mbt_lim_add_s1;
  reg mbt_lim_add_s2;
  reg mbt_lim_add_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_add_hi_s1   <= {ADD_W{1'b0}};
      mbt_lim_add_lo_s1   <= {ADD_W{1'b0}};
      mbt_lim_add_prod_s2 <= {MBT_LIM_AHEAT_W{1'b0}};
      mbt_lim_add_heat_s3 <= {MBT_LIM_AHEAT_W{1'b0}};
      mbt_lim_add_s1      <= 1'b0;
      mbt_lim_add_s2      <= 1'b0;
      mbt_lim_add_s3      <= 1'b0;
    end else begin
      mbt_lim_add_s1 <= mbt_chk_fin_valid;
      mbt_lim_add_s2 <= mbt_lim_add_s1;
      mbt_lim_add_s3 <= mbt_lim_add_s2;
      mbt_lim_add_hi_s1   <= {{(MBT_MA_W - KHALF_W) {1'b0}},
          mbt_lim_heat_k[MBT_LIM_K_W-1:KHALF_W]} * mbt_chk_fin_ma;
      mbt_lim_add_lo_s1   <= {{(MBT_MA_W - KHALF_W) {1'b0}}, mbt_lim_heat_k[KHALF_W-1:0]} *
          mbt_chk_fin_ma;
      mbt_lim_add_prod_s2 <= {mbt_lim_add_hi_s1, {KHALF_W{1'b0}}} +
          {{KHALF_W{1'b0}}, mbt_lim_add_lo_s1};
      mbt_lim_add_heat_s3 <= mbt_lim_add_prod_s2 >> mbt_reg_cfg_heat_shift;
    end
  end

  // Decay of H, then of decay(H), through one pipeline. H changes at most
  // once in a record interval, so both are formed again only after H or
  // k_cool changes. decay(H) leaves the pipeline three cycles after the
  // change and goes straight back in, so decay(H) is held from four cycles
  // and decay(decay(H)) from seven cycles after the change.
  localparam DECAY_CNT_W = 3;
  localparam [DECAY_CNT_W-1:0] DECAY_FIRST = 3'd3;
  localparam [DECAY_CNT_W-1:0] DECAY_SECOND = 3'd6;
  localparam [DECAY_CNT_W-1:0] DECAY_IDLE = 3'd7;

  reg [MBT_HEAT_W-1:0] mbt_lim_heat_decayed;
  reg [DECAY_CNT_W-1:0] mbt_lim_decay_count;
  reg [MBT_LIM_KCOOL_W-1:0] mbt_lim_decay_kcool;
  wire [MBT_HEAT_W-1:0] mbt_lim_decay_in;
  wire [MBT_HEAT_W-1:0] mbt_lim_decay_out;
  wire mbt_lim_heat_change;

  assign mbt_lim_decay_in = ((mbt_lim_decay_count >= DECAY_FIRST) &&
      (mbt_lim_decay_count < DECAY_SECOND)) ? mbt_lim_decay_out :
      mbt_lim_heat;

  mbt_lim_decay u_decay (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbt_lim_decay_heat_s0 (mbt_lim_decay_in),
      .mbt_lim_decay_kcool_s0(mbt_reg_cfg_heat_kcool),
      .mbt_lim_decay_heat_s3 (mbt_lim_decay_out)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_decay_count <= DECAY_IDLE;
      mbt_lim_decay_kcool <= {MBT_LIM_KCOOL_W{1'b0}};
      mbt_lim_heat_decayed <= {MBT_HEAT_W{1'b0}};
      mbt_lim_decayed2 <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_lim_decay_kcool <= mbt_reg_cfg_heat_kcool;
      if (mbt_lim_heat_change || (mbt_lim_decay_kcool != mbt_reg_cfg_heat_kcool)) begin
        mbt_lim_decay_count <= {DECAY_CNT_W{1'b0}};
      end else if (mbt_lim_decay_count != DECAY_IDLE) begin
        mbt_lim_decay_count <= mbt_lim_decay_count + 1'b1;
      end
      if (mbt_lim_decay_count == DECAY_FIRST) begin
        mbt_lim_heat_decayed <= mbt_lim_decay_out;
      end
      if (mbt_lim_decay_count == DECAY_SECOND) begin
        mbt_lim_decayed2 <= mbt_lim_decay_out;
      end
    end
  end

  // Cooling steps while disabled
  localparam QUIET_W = 4;

  reg [MBT_PERIOD_W-1:0] mbt_lim_period_count;
  reg mbt_lim_tick_due;
  reg mbt_lim_in_flight;
  reg [QUIET_W-1:0] mbt_lim_quiet;

  // A step must not take mbt_lim_heat_decayed while it is formed again after a
  // change of H or k_cool, because it then still holds the old decay.
  wire mbt_lim_decay_ready = (mbt_lim_decay_count > DECAY_FIRST) &&
      (mbt_lim_decay_kcool == mbt_reg_cfg_heat_kcool);
  wire mbt_lim_hold_tick = mbt_lim_in_flight || mbt_mod_rec_valid ||
      (mbt_lim_quiet != {QUIET_W{1'b0}}) || !mbt_lim_decay_ready;

  // A step falls due once the count reaches the present view period, so a
  // period written at or below the count, or 0, makes it due at once rather
  // than after the 24-bit count wraps.
  wire mbt_lim_period_due = (mbt_lim_period_count >= mbt_reg_cfg_view_period);
  wire mbt_lim_tick = (mbt_lim_tick_due || mbt_lim_period_due) && !mbt_lim_hold_tick &&
      !mbt_reg_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_period_count <= {MBT_PERIOD_W{1'b0}};
      mbt_lim_tick_due     <= 1'b0;
      mbt_lim_in_flight    <= 1'b0;
      mbt_lim_quiet        <= {QUIET_W{1'b0}};
    end else begin
      if (mbt_reg_enable) begin
        mbt_lim_period_count <= {MBT_PERIOD_W{1'b0}};
        mbt_lim_tick_due     <= 1'b0;
      end else begin
        mbt_lim_period_count <= mbt_lim_period_due ? {{(MBT_PERIOD_W - 1) {1'b0}}, 1'b1} :
            mbt_lim_period_count + 1'b1;
        mbt_lim_tick_due <= (mbt_lim_tick_due || mbt_lim_period_due) && !mbt_lim_tick;
      end

      if (mbt_mod_rec_valid) begin
        mbt_lim_in_flight <= 1'b1;
      end else if (mbt_chk_fin_valid) begin
        mbt_lim_in_flight <= 1'b0;
      end

      if (mbt_chk_fin_valid) begin
        mbt_lim_quiet <= MBT_LIM_TICK_QUIET[QUIET_W-1:0];
      end else if (mbt_lim_quiet != {QUIET_W{1'b0}}) begin
        mbt_lim_quiet <= mbt_lim_quiet - 1'b1;
      end
    end
  end

  // Heat state
  assign mbt_lim_heat_change = mbt_reg_heat_init || mbt_lim_add_s3 || mbt_lim_tick;

  wire [MBT_LIM_AHEAT_W:0] mbt_lim_heat_sum = {{(MBT_LIM_AHEAT_W - MBT_HEAT_W + 1) {1'b0}},
      mbt_lim_heat_decayed} + {1'b0, mbt_lim_add_heat_s3};
  wire mbt_lim_heat_over = |mbt_lim_heat_sum[MBT_LIM_AHEAT_W:MBT_HEAT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_heat  <= {MBT_HEAT_W{1'b0}};
      mbt_lim_snap  <= {MBT_HEAT_W{1'b0}};
      mbt_lim_fsnap <= {MBT_MA_W{1'b0}};
    end else begin
      if (mbt_reg_heat_init) begin
        mbt_lim_heat <= mbt_reg_cfg_heat_init;
      end else if (mbt_lim_add_s3) begin
        mbt_lim_heat <= mbt_lim_heat_over ? {MBT_HEAT_W{1'b1}} : mbt_lim_heat_sum[MBT_HEAT_W-1:0];
      end else if (mbt_lim_tick) begin
        mbt_lim_heat <= mbt_lim_heat_decayed;
      end

      // The heat coefficients may have changed while disabled, so an enable
      // restarts the bound from the heat itself.
      if (mbt_reg_heat_init) begin
        mbt_lim_snap  <= mbt_reg_cfg_heat_init;
        mbt_lim_fsnap <= {MBT_MA_W{1'b0}};
      end else if (mbt_reg_cfg_load) begin
        mbt_lim_snap  <= mbt_lim_heat;
        mbt_lim_fsnap <= {MBT_MA_W{1'b0}};
      end else if (mbt_chk_fin_valid) begin
        mbt_lim_snap  <= mbt_lim_decayed2;
        mbt_lim_fsnap <= mbt_chk_fin_ma;
      end
    end
  end

endmodule
