// ============================================================================
// lim_caps_formal.sv : proof harness, limiter cap invariants
// ============================================================================

module lim_caps_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire [15:0] in_request,
    input wire        in_cut,
    input wire [15:0] fin_value,
    input wire        safe,
    input wire        hist_clear
);

  localparam REC_W = 296;
  localparam MAREQ_LSB = 232;
  localparam MALIM_LSB = 248;
  localparam FLAGS_LSB = 280;
  localparam FLG_CAP_CUT = 3;
  localparam SPACING = 16;
  localparam LIM_LAT = 8;
  localparam CHK_LAT = 6;

  // ==========================================================================
  // Configuration, constant and valid
  // ==========================================================================
  reg [15:0] ma_min;
  reg [15:0] ma_max;
  reg [31:0] heat_init;
  reg [15:0] slew_up;
  reg [15:0] slew_down;
  reg [31:0] heat_limit;
  reg [31:0] budget;
  reg [15:0] fallback;
  reg [15:0] pcap_ma;


  // free initial values, held for the whole run
  always @(posedge clk) begin
    ma_min <= ma_min;
    ma_max <= ma_max;
    heat_init <= heat_init;
    slew_up <= slew_up;
    slew_down <= slew_down;
    heat_limit <= heat_limit;
    budget <= budget;
    fallback <= fallback;
    pcap_ma <= pcap_ma;
  end

  // Views per rotation are fixed per task, because the solver cannot relate
  // two multipliers with a free N.
`ifndef NVIEWS
`define NVIEWS 16
`endif
  wire [12:0] nviews = 13'd`NVIEWS;

  // Fixed coefficients turn the heat products into constant multiplications.
  // The cap task takes powers of two, so that every heat product is a shift.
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

  always @(*) begin
    assume (ma_min <= ma_max);
    assume (ma_min <= pcap_ma);
    assume (fallback >= ma_min && fallback <= ma_max);
    assume ({16'd0, ma_min} * {19'd0, nviews} <= budget);
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg       first_cycle = 1'b1;
  reg       second_cycle = 1'b0;
  reg [4:0] since_input;
  reg [4:0] to_final;
  reg       in_flight;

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
  end

  wire             lim_valid;
  wire [REC_W-1:0] lim_rec;
  wire [     31:0] lim_heat;
  wire             fin_valid = (to_final == 5'd1);

  // final setpoint returned by a checker stand-in, any value
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_input <= SPACING;
      to_final    <= 5'd0;
      in_flight   <= 1'b0;
    end else begin
      if (in_valid) since_input <= 5'd1;
      else if (since_input < SPACING) since_input <= since_input + 5'd1;
      if (lim_valid) to_final <= CHK_LAT;
      else if (to_final != 5'd0) to_final <= to_final - 5'd1;
      if (in_valid) in_flight <= 1'b1;
      else if (fin_valid) in_flight <= 1'b0;
    end
  end

  reg [REC_W-1:0] in_rec;
  always @(*) begin
    in_rec = {REC_W{1'b0}};
    in_rec[MAREQ_LSB+:16] = in_request;
    in_rec[FLAGS_LSB+FLG_CAP_CUT] = in_cut;
  end

  mbt_lim #(
      .RING_DEPTH(16),
      .RING_AW   (4)
  ) u_lim (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (1'b1),
      .mbt_reg_cfg_load       (second_cycle),
      .mbt_reg_hist_clear     (second_cycle || hist_clear),
      .mbt_reg_heat_init      (second_cycle),
      .mbt_reg_cfg_nviews     (nviews),
      .mbt_reg_cfg_view_period(24'd1000),
      .mbt_reg_cfg_kv         (kv),
      .mbt_reg_cfg_ma_min     (ma_min),
      .mbt_reg_cfg_ma_max     (ma_max),
      .mbt_reg_cfg_heat_kcool (kcool),
      .mbt_reg_cfg_heat_kheat (kheat),
      .mbt_reg_cfg_heat_shift (shift),
      .mbt_reg_cfg_heat_init  (heat_init),
      .mbt_reg_shd_slew_up    (slew_up),
      .mbt_reg_shd_slew_down  (slew_down),
      .mbt_reg_shd_heat_limit (heat_limit),
      .mbt_reg_shd_budget     (budget),
      .mbt_reg_shd_fallback   (fallback),
      .mbt_reg_drv_pcap_ma    (pcap_ma),
      .mbt_reg_drv_heat_recip (recip),
      .mbt_chk_safe           (safe),
      .mbt_chk_fin_valid      (fin_valid),
      .mbt_chk_fin_ma         (fin_value),
      .mbt_mod_rec_valid      (in_valid),
      .mbt_mod_rec            (in_rec),
      .mbt_lim_rec_valid      (lim_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_lim_heat           (lim_heat),
      .mbt_lim_evt_valid      (),
      .mbt_lim_evt_code       (),
      .mbt_lim_evt_seq        (),
      .mbt_lim_evt_data       ()
  );

  // ==========================================================================
  // Own model of the slew reference and the window sum
  // ==========================================================================
  reg [15:0] ref_model;
  reg [31:0] sum_model;
  reg [15:0] window [0:15];
  reg [ 4:0] count;
  reg [ 3:0] head;
  reg [15:0] ref_at_loop;
  integer    i;

  wire [15:0] fin_cut = (fin_value < fallback) ? fin_value : fallback;
  wire [15:0] ref_cut = (ref_model < fallback) ? ref_model : fallback;
  wire [15:0] oldest = (count >= nviews - 1) ? window[(head + 16 - (nviews - 1)) & 15] : ma_min;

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
      ref_model    <= safe ? fin_cut : fin_value;
      sum_model    <= sum_model - oldest + fin_value;
      window[head] <= fin_value;
      head         <= head + 4'd1;
      count        <= (count == 5'd16) ? count : count + 5'd1;
    end else if (safe) begin
      ref_model <= ref_cut;
    end
  end

  // reference in the loop stage, three cycles before the output
  reg [15:0] ref_d1;
  reg [15:0] ref_d2;
  reg [15:0] ref_d3;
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

  // ==========================================================================
  // Invariants of the limited setpoint
  // ==========================================================================
  wire [15:0] malim = lim_rec[MALIM_LSB+:16];
  wire floor = (malim == ma_min);
  wire [63:0] heat_cool = ({32'd0, lim_heat} * {32'd0, kcool}) >> 32;
  wire [63:0] heat_after = {32'd0, lim_heat} - heat_cool +
                           (({40'd0, heat_k} * {48'd0, malim}) >> shift);

  always @(posedge clk) begin
    if (rst_n && lim_valid) begin
      assert (malim >= ma_min);
      if (!floor) begin
`ifdef HEAT_PROOF
        assert (heat_after <= {32'd0, heat_limit});
`else
        assert (malim <= ma_max);
        assert (malim <= pcap_ma);
        assert ({1'b0, malim} <= {1'b0, ref_d3} + {1'b0, slew_up});
        assert ({1'b0, sum_model} + {17'd0, malim} <= {1'b0, budget});
`endif
      end
    end
  end

endmodule
