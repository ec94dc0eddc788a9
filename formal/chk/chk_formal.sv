// ============================================================================
// chk_formal.sv : proof harness, checker caps and safe-state entry
// ============================================================================

module chk_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire [15:0] in_malim,
    input wire        in_cut,
    input wire [ 7:0] glk_cause,
    input wire        safe_clear,
    input wire        hist_clear,
    input wire        skip_end,
    input wire        tap_valid,
    input wire [19:0] tap_angle,
    input wire        tap_bad
);

  localparam REC_W = 296;
  localparam MALIM_LSB = 248;
  localparam MAFIN_LSB = 264;
  localparam FLAGS_LSB = 280;
  localparam ANGLE_LSB = 80;
  localparam FLG_CAP_CUT = 3;
  localparam FLG_CRC_BAD = 6;
  localparam SPACING = 16;
  localparam CHK_LAT = 6;

  // ==========================================================================
  // Configuration, free initial values held for the whole run
  // ==========================================================================
  reg [15:0] ma_min;
  reg [15:0] ma_max;
  reg [31:0] heat_init;
  reg [15:0] slew_up;
  reg [15:0] slew_down;
  reg [31:0] power_cap;
  reg [31:0] heat_limit;
  reg [31:0] budget;
  reg [15:0] fallback;
  reg [23:0] view_period;

  always @(posedge clk) begin
    ma_min      <= ma_min;
    ma_max      <= ma_max;
    heat_init   <= heat_init;
    slew_up     <= slew_up;
    slew_down   <= slew_down;
    power_cap   <= power_cap;
    heat_limit  <= heat_limit;
    budget      <= budget;
    fallback    <= fallback;
    view_period <= view_period;
  end

  // Views per rotation are fixed per task, because the solver cannot relate
  // two multipliers with a free N.
`ifndef NVIEWS
`define NVIEWS 16
`endif
  wire [12:0] nviews = 13'd`NVIEWS;

  // Fixed coefficients turn the heat products into constant multiplications.
  // The cap task takes powers of two, so that every heat product is a shift
  // and the solver spends its effort on the other caps.
`ifdef HEAT_PROOF
  wire [ 7:0] kv = 8'd100;
  wire [15:0] kheat = 16'd3;
  wire [ 5:0] shift = 6'd4;
  wire [31:0] kcool = 32'h0400_0000;
  wire [47:0] recip = 48'd3665038759;  // floor(2^40 / 300)
`else
  wire [ 7:0] kv = 8'd64;
  wire [15:0] kheat = 16'd4;
  wire [ 5:0] shift = 6'd4;
  wire [31:0] kcool = 32'h0400_0000;
  wire [47:0] recip = 48'h0001_0000_0000;  // 2^40 / 256
`endif

  wire [23:0] heat_k = kv * kheat;
  wire [63:0] cool_at_limit = ({32'd0, heat_limit} * {32'd0, kcool}) >> 32;
  wire [63:0] heat_min = ({40'd0, heat_k} * {48'd0, ma_min}) >> shift;
  wire [63:0] heat_fallback = ({40'd0, heat_k} * {48'd0, fallback}) >> shift;

  always @(*) begin
    assume (view_period >= 24'd21 && view_period <= 24'd24);
    assume (ma_min <= ma_max);
    assume (fallback >= ma_min && fallback <= ma_max);
    assume ({24'd0, kv} * {16'd0, fallback} <= power_cap);
    assume ({16'd0, ma_min} * {19'd0, nviews} <= budget);
    assume (heat_min <= cool_at_limit && heat_fallback <= cool_at_limit);
    assume (heat_init <= heat_limit);
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg              first_cycle = 1'b1;
  reg              second_cycle = 1'b0;
  reg  [      4:0] since_input;
  reg              in_flight;

  wire             chk_valid;
  wire [REC_W-1:0] chk_rec;
  wire             fin_valid;
  wire [     15:0] fin_ma;
  wire             safe;
  wire [      7:0] cause;
  wire             view_timeout;
  wire [     31:0] chk_heat;

  // records reach the unit at least eight cycles after an enable or a clear
  reg [3:0] since_load;

  always @(posedge clk) begin
    first_cycle  <= 1'b0;
    second_cycle <= first_cycle;
    if (first_cycle || second_cycle || hist_clear) since_load <= 4'd0;
    else if (since_load != 4'd8) since_load <= since_load + 4'd1;
  end

  always @(*) begin
    if (first_cycle) assume (!rst_n);
    if (!first_cycle) assume (rst_n);
    if (in_valid) assume (since_input >= SPACING && !second_cycle && since_load == 4'd8);
    if (hist_clear) assume (!in_flight && !in_valid);
    assume ((glk_cause & 8'hC7) == 8'h00);
`ifdef SAFE_PROOF
    assume (!in_valid);
`endif
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_input <= SPACING;
      in_flight   <= 1'b0;
    end else begin
      if (in_valid) since_input <= 5'd1;
      else if (since_input < SPACING) since_input <= since_input + 5'd1;
      if (in_valid) in_flight <= 1'b1;
      else if (fin_valid) in_flight <= 1'b0;
    end
  end

  reg [REC_W-1:0] in_rec;
  reg [REC_W-1:0] tap_rec;
  always @(*) begin
    in_rec = {REC_W{1'b0}};
    in_rec[MALIM_LSB+:16] = in_malim;
    in_rec[FLAGS_LSB+FLG_CAP_CUT] = in_cut;
    tap_rec = {REC_W{1'b0}};
    tap_rec[ANGLE_LSB+:20] = tap_angle;
    tap_rec[FLAGS_LSB+FLG_CRC_BAD] = tap_bad;
  end

  mbt_chk #(
      .RING_DEPTH(16),
      .RING_AW   (4)
  ) u_chk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (1'b1),
      .mbt_reg_cfg_load       (second_cycle),
      .mbt_reg_hist_clear     (second_cycle || hist_clear),
      .mbt_reg_heat_init      (second_cycle),
      .mbt_reg_safe_clear     (safe_clear),
      .mbt_reg_cfg_nviews     (nviews),
      .mbt_reg_cfg_view_period(view_period),
      .mbt_reg_cfg_kv         (kv),
      .mbt_reg_cfg_ma_min     (ma_min),
      .mbt_reg_cfg_ma_max     (ma_max),
      .mbt_reg_cfg_heat_kcool (kcool),
      .mbt_reg_cfg_heat_kheat (kheat),
      .mbt_reg_cfg_heat_shift (shift),
      .mbt_reg_cfg_heat_init  (heat_init),
      .mbt_reg_shd_slew_up    (slew_up),
      .mbt_reg_shd_slew_down  (slew_down),
      .mbt_reg_shd_power_cap  (power_cap),
      .mbt_reg_shd_heat_limit (heat_limit),
      .mbt_reg_shd_budget     (budget),
      .mbt_reg_shd_fallback   (fallback),
      .mbt_reg_drv_heat_recip (recip),
      .mbt_ing_rec_valid      (tap_valid),
      .mbt_ing_rec            (tap_rec),
      .mbt_ing_skip_end       (skip_end),
      .mbt_glk_cause          (glk_cause),
      .mbt_lim_rec_valid      (in_valid),
      .mbt_lim_rec            (in_rec),
      .mbt_chk_rec_valid      (chk_valid),
      .mbt_chk_rec            (chk_rec),
      .mbt_chk_fin_valid      (fin_valid),
      .mbt_chk_fin_ma         (fin_ma),
      .mbt_chk_safe           (safe),
      .mbt_chk_cause          (cause),
      .mbt_chk_view_timeout   (view_timeout),
      .mbt_chk_heat           (chk_heat),
      .mbt_chk_evt_valid      (),
      .mbt_chk_evt_code       (),
      .mbt_chk_evt_seq        (),
      .mbt_chk_evt_data       ()
  );

  // ==========================================================================
  // Own model of the slew reference and the window sum
  // ==========================================================================
  reg [15:0] ref_model;
  reg [31:0] sum_model;
  reg [15:0] window[0:15];
  reg [4:0] count;
  reg [3:0] head;

  wire [15:0] fin_cut = (fin_ma < fallback) ? fin_ma : fallback;
  wire [15:0] ref_cut = (ref_model < fallback) ? ref_model : fallback;
  wire [15:0] oldest = (count >= nviews - 1) ? window[(head+16-(nviews-1))&15] : ma_min;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_model <= 16'd0;
      sum_model <= 32'd0;
      count     <= 5'd0;
      head      <= 4'd0;
    end else if (second_cycle || hist_clear) begin
      ref_model <= ma_min;
      sum_model <= {16'd0, ma_min} * {19'd0, nviews - 13'd1};
      count     <= 5'd0;
    end else if (fin_valid) begin
      ref_model    <= safe ? fin_cut : fin_ma;
      sum_model    <= sum_model - oldest + fin_ma;
      window[head] <= fin_ma;
      head         <= head + 4'd1;
      count        <= (count == 5'd16) ? count : count + 5'd1;
    end else if (safe) begin
      ref_model <= ref_cut;
    end
  end

  // slew reference three cycles before the record enters, held with it
  reg [15:0] ref_d1;
  reg [15:0] ref_d2;
  reg [15:0] ref_d3;
  reg [15:0] ref_held;
  reg [15:0] malim_held;
  reg cut_held;
  reg bad_held;
  reg [2:0] age;
  reg tracking;

  wire [16:0] rise = {1'b0, in_malim} - {1'b0, ref_d3};
  wire [16:0] fall = {1'b0, ref_d3} - {1'b0, in_malim};
  wire        violates = (in_malim < ma_min) || (in_malim > ma_max) ||
                         ({24'd0, kv} * {16'd0, in_malim} > power_cap) ||
                         (!rise[16] && rise[15:0] > slew_up) ||
                         (!in_cut && !fall[16] && fall[15:0] > slew_down) ||
                         ({1'b0, sum_model} + {17'd0, in_malim} > {1'b0, budget});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      age      <= 3'd0;
    end else begin
      if (in_valid) begin
        tracking   <= 1'b1;
        age        <= 3'd1;
        malim_held <= in_malim;
        bad_held   <= violates;
      end else if (tracking && age != CHK_LAT) begin
        age <= age + 3'd1;
      end else begin
        tracking <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_d1 <= 16'd0;
      ref_d2 <= 16'd0;
      ref_d3 <= 16'd0;
    end else begin
      ref_d1 <= ref_model;
      ref_d2 <= ref_d1;
      ref_d3 <= ref_d2;
    end
  end

  always @(posedge clk) begin
    if (in_valid) ref_held <= ref_d3;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [63:0] heat_cool = ({32'd0, chk_heat} * {32'd0, kcool}) >> 32;
  wire [63:0] heat_after = {32'd0, chk_heat} - heat_cool +
                           (({40'd0, heat_k} * {48'd0, fin_ma}) >> shift);

  // watchdog age since the last restart, a timeout restarts it too
  reg [5:0] quiet;
  wire [24:0] expiry = {1'b0, view_period} + {2'b0, view_period[23:1]};
  wire restart = tap_valid || skip_end || safe_clear || second_cycle || view_timeout;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= 6'd0;
    else if (restart) quiet <= 6'd1;
    else if (quiet != 6'd63) quiet <= quiet + 6'd1;
  end

  // backward angle on good taps
  reg  [19:0] last_angle;
  reg         have_angle;
  wire [19:0] step_angle = tap_angle - last_angle;
  wire        backward = tap_valid && !tap_bad && have_angle && step_angle[19];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_angle <= 1'b0;
    end else if (second_cycle) begin
      have_angle <= 1'b0;
    end else if (tap_valid && !tap_bad) begin
      have_angle <= 1'b1;
      last_angle <= tap_angle;
    end
  end

  reg past_cause;
  always @(posedge clk) past_cause <= (glk_cause != 8'd0) || backward;

  always @(posedge clk) begin
    if (!rst_n) begin
      assert (safe);
    end else begin
`ifndef SAFE_PROOF
      if (fin_valid) begin
`ifdef HEAT_PROOF
        assert (heat_after <= {32'd0, heat_limit});
`else
        assert (fin_ma >= ma_min);
        assert (fin_ma <= ma_max);
        assert ({24'd0, kv} * {16'd0, fin_ma} <= power_cap);
        assert ({1'b0, fin_ma} <= {1'b0, ref_held} + {1'b0, slew_up});
        assert ({1'b0, sum_model} + {17'd0, fin_ma} <= {1'b0, budget});
        // a command above a cap never leaves, and the safe state follows
        if (bad_held) assert (safe && chk_rec[FLAGS_LSB+2]);
`endif
      end
`endif
      // link causes and backward angles, safe in the next cycle
      if (past_cause && !first_cycle && !second_cycle) assert (safe);
      // the watchdog expires exactly at 1.5 view periods and enters safe state
      if ({19'd0, quiet} == expiry) assert (view_timeout && safe);
      if (view_timeout) assert (safe && {19'd0, quiet} == expiry);
    end
  end

endmodule
