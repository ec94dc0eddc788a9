// ============================================================================
// mbt_lim_hist.v : heat, budget and slew history of one unit
// ============================================================================

module mbt_lim_hist (
    clk,
    rst_n,
    enable,
    hist_clear,
    heat_init,
    cfg_load,
    cfg_nviews,
    cfg_view_period,
    cfg_ma_min,
    cfg_kcool,
    cfg_shift,
    cfg_heat_init,
    heat_k,
    fallback,
    fallback_next,
    safe,
    rec_seen,
    fin_valid,
    fin_ma,
    slew_ref,
    slew_ref_low,
    window_sum,
    heat,
    heat_decayed2,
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
  input wire [MBT_MA_W-1:0] cfg_ma_min;
  input wire [31:0] cfg_kcool;
  input wire [5:0] cfg_shift;
  input wire [MBT_HEAT_W-1:0] cfg_heat_init;
  input wire [MBT_LIM_K_W-1:0] heat_k;
  input wire [MBT_MA_W-1:0] fallback;
  input wire [MBT_MA_W-1:0] fallback_next;
  input wire safe;
  input wire rec_seen;
  input wire fin_valid;
  input wire [MBT_MA_W-1:0] fin_ma;
  output reg [MBT_MA_W-1:0] slew_ref;
  output reg [MBT_MA_W-1:0] slew_ref_low;
  output reg [MBT_BUDGET_W-1:0] window_sum;
  output reg [MBT_HEAT_W-1:0] heat;
  output reg [MBT_HEAT_W-1:0] heat_decayed2;
  output reg [MBT_HEAT_W-1:0] heat_snap;
  output reg [MBT_MA_W-1:0] fin_snap;

  // ==========================================================================
  // Slew reference
  // ==========================================================================
  wire [MBT_MA_W-1:0] fin_capped = (fin_ma < fallback) ? fin_ma : fallback;
  wire [MBT_MA_W-1:0] ref_capped = (slew_ref < fallback) ? slew_ref : fallback;

  reg  [MBT_MA_W-1:0] ref_next;

  always @(*) begin
    if (hist_clear) begin
      ref_next = cfg_ma_min;
    end else if (fin_valid) begin
      ref_next = safe ? fin_capped : fin_ma;
    end else if (safe) begin
      ref_next = ref_capped;
    end else begin
      ref_next = slew_ref;
    end
  end

  // The loop stage reads min(ref, fallback) in a safe cycle. It is kept
  // ready in a register so that the loop stage adds only a select on safe.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_ref     <= {MBT_MA_W{1'b0}};
      slew_ref_low <= {MBT_MA_W{1'b0}};
    end else begin
      slew_ref     <= ref_next;
      slew_ref_low <= (ref_next < fallback_next) ? ref_next : fallback_next;
    end
  end

  // ==========================================================================
  // Budget window
  // ==========================================================================
  localparam NV = MBT_NVIEWS_W;

  wire [          NV-1:0] slots = cfg_nviews - 1'b1;
  wire [          NV-1:0] last_slot = cfg_nviews - {{(NV - 2) {1'b0}}, 2'd2};

  reg  [          NV-1:0] slot;
  reg  [          NV-1:0] fill;
  reg  [MBT_BUDGET_W-1:0] pre_sum;
  reg                     read_req;
  reg                     read_data_valid;

  wire [    MBT_MA_W-1:0] ring_rdata;
  wire                    ring_en = fin_valid || read_req;
  wire [     RING_AW-1:0] ring_addr = slot[RING_AW-1:0];

  mbt_ram_sp #(
      .DEPTH (RING_DEPTH),
      .WIDTH (MBT_MA_W),
      .ADDR_W(RING_AW)
  ) u_ring (
      .clk  (clk),
      .en   (ring_en),
      .we   (fin_valid),
      .addr (ring_addr),
      .wdata(fin_ma),
      .rdata(ring_rdata)
  );

  // (N - 1) x min for a clear, 13 x 16 bits
  wire [NV+MBT_MA_W-1:0] slots_by_min = {3'd0, slots} * cfg_ma_min;

  // A slot not written since the clear leaves as min
  wire [MBT_MA_W-1:0] leaving = (fill == slots) ? ring_rdata : cfg_ma_min;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot            <= {NV{1'b0}};
      fill            <= {NV{1'b0}};
      window_sum      <= {MBT_BUDGET_W{1'b0}};
      pre_sum         <= {MBT_BUDGET_W{1'b0}};
      read_req        <= 1'b0;
      read_data_valid <= 1'b0;
    end else begin
      read_req        <= hist_clear || fin_valid;
      read_data_valid <= read_req;

      if (hist_clear) begin
        slot       <= {NV{1'b0}};
        fill       <= {NV{1'b0}};
        window_sum <= {{(MBT_BUDGET_W - NV - MBT_MA_W) {1'b0}}, slots_by_min};
      end else if (fin_valid) begin
        slot       <= (slot == last_slot) ? {NV{1'b0}} : slot + 1'b1;
        fill       <= (fill == slots) ? fill : fill + 1'b1;
        window_sum <= pre_sum + {{(MBT_BUDGET_W - MBT_MA_W) {1'b0}}, fin_ma};
      end

      if (read_data_valid) begin
        pre_sum <= window_sum - {{(MBT_BUDGET_W - MBT_MA_W) {1'b0}}, leaving};
      end
    end
  end

  // ==========================================================================
  // Anode heat
  // ==========================================================================

  // Heat of the final setpoint, (K x f) >> s over three stages
  reg [MBT_LIM_AHEAT_W-1:0] add_prod_s2;
  reg [               27:0] add_hi_s1;
  reg [               27:0] add_lo_s1;
  reg [MBT_LIM_AHEAT_W-1:0] add_heat_s3;
  reg                       add_s1;
  reg                       add_s2;
  reg                       add_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_hi_s1   <= 28'd0;
      add_lo_s1   <= 28'd0;
      add_prod_s2 <= {MBT_LIM_AHEAT_W{1'b0}};
      add_heat_s3 <= {MBT_LIM_AHEAT_W{1'b0}};
      add_s1      <= 1'b0;
      add_s2      <= 1'b0;
      add_s3      <= 1'b0;
    end else begin
      add_s1      <= fin_valid;
      add_s2      <= add_s1;
      add_s3      <= add_s2;
      add_hi_s1   <= {4'd0, heat_k[23:12]} * fin_ma;
      add_lo_s1   <= {4'd0, heat_k[11:0]} * fin_ma;
      add_prod_s2 <= {add_hi_s1, 12'd0} + {12'd0, add_lo_s1};
      add_heat_s3 <= add_prod_s2 >> cfg_shift;
    end
  end

  // Decay of H, then of decay(H), through one pipeline. H changes at most
  // once in a record interval, so both are formed again only after H or
  // k_cool changes. decay(H) leaves the pipeline three cycles after the
  // change and goes straight back in, so decay(H) is held from four cycles
  // and decay(decay(H)) from seven cycles after the change.
  localparam [2:0] DECAY_FIRST = 3'd3;
  localparam [2:0] DECAY_SECOND = 3'd6;
  localparam [2:0] DECAY_IDLE = 3'd7;

  reg  [MBT_HEAT_W-1:0] heat_decayed;
  reg  [           2:0] decay_count;
  reg  [          31:0] decay_kcool;
  wire [MBT_HEAT_W-1:0] decay_in;
  wire [MBT_HEAT_W-1:0] decay_out;
  wire                  heat_change;

  assign decay_in = ((decay_count >= DECAY_FIRST) && (decay_count < DECAY_SECOND)) ? decay_out :
      heat;

  mbt_lim_decay u_decay (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbt_lim_decay_heat_s0 (decay_in),
      .mbt_lim_decay_kcool_s0(cfg_kcool),
      .mbt_lim_decay_heat_s3 (decay_out)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decay_count   <= DECAY_IDLE;
      decay_kcool   <= 32'd0;
      heat_decayed  <= {MBT_HEAT_W{1'b0}};
      heat_decayed2 <= {MBT_HEAT_W{1'b0}};
    end else begin
      decay_kcool <= cfg_kcool;
      if (heat_change || (decay_kcool != cfg_kcool)) begin
        decay_count <= 3'd0;
      end else if (decay_count != DECAY_IDLE) begin
        decay_count <= decay_count + 1'b1;
      end
      if (decay_count == DECAY_FIRST) begin
        heat_decayed <= decay_out;
      end
      if (decay_count == DECAY_SECOND) begin
        heat_decayed2 <= decay_out;
      end
    end
  end

  // Cooling steps while disabled
  reg  [MBT_PERIOD_W-1:0] period_count;
  reg                     tick_due;
  reg                     in_flight;
  reg  [             3:0] quiet;

  // A step must not take heat_decayed while it is formed again after a
  // change of H or k_cool, because it then still holds the old decay.
  wire                    decay_ready = (decay_count > DECAY_FIRST) && (decay_kcool == cfg_kcool);
  wire                    hold_tick = in_flight || rec_seen || (quiet != 4'd0) || !decay_ready;

  // A step falls due once the count reaches the present view period, so a
  // period written at or below the count, or 0, makes it due at once rather
  // than after the 24-bit count wraps.
  wire                    period_due = (period_count >= cfg_view_period);
  wire                    tick = (tick_due || period_due) && !hold_tick && !enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count <= {MBT_PERIOD_W{1'b0}};
      tick_due     <= 1'b0;
      in_flight    <= 1'b0;
      quiet        <= 4'd0;
    end else begin
      if (enable) begin
        period_count <= {MBT_PERIOD_W{1'b0}};
        tick_due     <= 1'b0;
      end else begin
        period_count <= period_due ? {{(MBT_PERIOD_W - 1) {1'b0}}, 1'b1} : period_count + 1'b1;
        tick_due     <= (tick_due || period_due) && !tick;
      end

      if (rec_seen) begin
        in_flight <= 1'b1;
      end else if (fin_valid) begin
        in_flight <= 1'b0;
      end

      if (fin_valid) begin
        quiet <= MBT_LIM_TICK_QUIET[3:0];
      end else if (quiet != 4'd0) begin
        quiet <= quiet - 1'b1;
      end
    end
  end

  // Heat state
  assign heat_change = heat_init || add_s3 || tick;

  wire [MBT_LIM_AHEAT_W:0] heat_sum = {9'd0, heat_decayed} + {1'b0, add_heat_s3};
  wire heat_over = |heat_sum[MBT_LIM_AHEAT_W:MBT_HEAT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heat      <= {MBT_HEAT_W{1'b0}};
      heat_snap <= {MBT_HEAT_W{1'b0}};
      fin_snap  <= {MBT_MA_W{1'b0}};
    end else begin
      if (heat_init) begin
        heat <= cfg_heat_init;
      end else if (add_s3) begin
        heat <= heat_over ? {MBT_HEAT_W{1'b1}} : heat_sum[MBT_HEAT_W-1:0];
      end else if (tick) begin
        heat <= heat_decayed;
      end

      // The heat coefficients may have changed while disabled, so an enable
      // restarts the bound from the heat itself.
      if (heat_init) begin
        heat_snap <= cfg_heat_init;
        fin_snap  <= {MBT_MA_W{1'b0}};
      end else if (cfg_load) begin
        heat_snap <= heat;
        fin_snap  <= {MBT_MA_W{1'b0}};
      end else if (fin_valid) begin
        heat_snap <= heat_decayed2;
        fin_snap  <= fin_ma;
      end
    end
  end

endmodule
