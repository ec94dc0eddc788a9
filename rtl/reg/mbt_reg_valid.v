// ============================================================================
// mbt_reg_valid.v : validation sequencer and derived constants
// ============================================================================

module mbt_reg_valid (
    clk,
    rst_n,
    mbt_reg_val_start,
    mbt_reg_val_commit,
    mbt_reg_val_abort,
    mbt_reg_cfg_nch,
    mbt_reg_cfg_nrg,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_lookahead,
    mbt_reg_cfg_kv,
    mbt_reg_cfg_ma_min,
    mbt_reg_cfg_ma_max,
    mbt_reg_cfg_heat_kcool,
    mbt_reg_cfg_heat_kheat,
    mbt_reg_cfg_heat_shift,
    mbt_reg_cfg_heat_init,
    mbt_reg_cfg_ack_deadline,
    mbt_reg_cfg_view_period,
    mbt_reg_cfg_ecg_enable,
    mbt_reg_shd_power_cap,
    mbt_reg_shd_heat_limit,
    mbt_reg_shd_budget,
    mbt_reg_shd_fallback,
    mbt_reg_shd_ecg_gate,
    mbt_reg_shd_ecg_start,
    mbt_reg_shd_ecg_end,
    mbt_reg_shd_ecg_ramp,
    mbt_reg_shd_ecg_floor,
    mbt_lim_heat,
    mbt_chk_heat,
    mbt_reg_val_not_drained,
    mbt_reg_first,
    mbt_reg_hist_kept,
    mbt_reg_hist_budget,
    mbt_reg_limit_in_force,
    mbt_reg_last_nviews,
    mbt_reg_last_kv,
    mbt_reg_last_min,
    mbt_reg_last_max,
    mbt_reg_val_slot_free,
    mbt_reg_val_busy,
    mbt_reg_val_done,
    mbt_reg_val_pass,
    mbt_reg_val_reasons,
    mbt_reg_val_clear,
    mbt_reg_val_heat_over,
    mbt_reg_drv_pcap_ma,
    mbt_reg_drv_heat_recip,
    mbt_reg_drv_nom_incr,
    mbt_reg_drv_window,
    mbt_reg_drv_ecg_slope
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter ECG_ON = 1;

  input wire clk;
  input wire rst_n;

  // command
  input wire mbt_reg_val_start;
  input wire mbt_reg_val_commit;
  input wire mbt_reg_val_abort;

  // register set
  input wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  input wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_KV_W-1:0] mbt_reg_cfg_kv;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_max;
  input wire [MBT_KCOOL_W-1:0] mbt_reg_cfg_heat_kcool;
  input wire [MBT_KHEAT_W-1:0] mbt_reg_cfg_heat_kheat;
  input wire [MBT_HEAT_SHIFT_W-1:0] mbt_reg_cfg_heat_shift;
  input wire [MBT_HEAT_W-1:0] mbt_reg_cfg_heat_init;
  input wire [MBT_DEADLINE_W-1:0] mbt_reg_cfg_ack_deadline;
  input wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  input wire mbt_reg_cfg_ecg_enable;
  input wire [MBT_POWER_W-1:0] mbt_reg_shd_power_cap;
  input wire [MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit;
  input wire [MBT_BUDGET_W-1:0] mbt_reg_shd_budget;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_fallback;
  input wire mbt_reg_shd_ecg_gate;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_start;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_end;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_ramp;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_ecg_floor;

  // present state and history
  input wire [MBT_HEAT_W-1:0] mbt_lim_heat;
  input wire [MBT_HEAT_W-1:0] mbt_chk_heat;
  input wire mbt_reg_val_not_drained;
  input wire mbt_reg_first;
  input wire mbt_reg_hist_kept;
  input wire [MBT_BUDGET_W-1:0] mbt_reg_hist_budget;
  input wire [MBT_HEAT_W-1:0] mbt_reg_limit_in_force;
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_last_nviews;
  input wire [MBT_KV_W-1:0] mbt_reg_last_kv;
  input wire [MBT_MA_W-1:0] mbt_reg_last_min;
  input wire [MBT_MA_W-1:0] mbt_reg_last_max;
  input wire mbt_reg_val_slot_free;

  // result
  output wire mbt_reg_val_busy;
  output wire mbt_reg_val_done;
  output wire mbt_reg_val_pass;
  output wire [MBT_REF_W-1:0] mbt_reg_val_reasons;
  output wire mbt_reg_val_clear;
  output reg mbt_reg_val_heat_over;
  output reg [MBT_MA_W-1:0] mbt_reg_drv_pcap_ma;
  output reg [MBT_HEAT_RECIP_W-1:0] mbt_reg_drv_heat_recip;
  output reg [MBT_INCR_W-1:0] mbt_reg_drv_nom_incr;
  output reg [MBT_WINDOW_W-1:0] mbt_reg_drv_window;
  output reg [MBT_ECG_SLOPE_W-1:0] mbt_reg_drv_ecg_slope;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  localparam STATE_W = 3;
  localparam S_IDLE = 3'd0;
  localparam S_PREP = 3'd1;
  localparam S_LOAD = 3'd2;
  localparam S_STEP = 3'd3;
  localparam S_CAPTURE = 3'd4;
  localparam S_EVAL = 3'd5;
  localparam S_DONE = 3'd6;

  localparam ROUND_W = 2;
  localparam COUNT_W = 6;
  localparam DIVIDEND_W = 48;
  localparam DIVISOR_W = 32;
  localparam OPERAND_W = 32;
  localparam PROD_W = 2 * OPERAND_W;
  localparam HEAT_PROD_W = 40;
  localparam KVMA_W = MBT_KV_W + MBT_MA_W;
  localparam NMA_W = MBT_NVIEWS_W + MBT_MA_W;
  localparam CELLS_W = MBT_NCH_W + MBT_NRG_W;
  localparam KVKH_W = MBT_KV_W + 16;
  localparam MARGIN_W = HEAT_PROD_W + 2;

  // k_heat and max are 16 bits, so a heat product needs only 16 steps
  localparam HEAT_STEPS = 16;
  localparam HEAT_LSB = OPERAND_W - HEAT_STEPS;

  localparam [COUNT_W-1:0] LAST_STEP = MBT_REG_DIV_STEPS - 1;
  localparam [COUNT_W-1:0] RELOAD_STEP = LAST_STEP - HEAT_STEPS;
  localparam [COUNT_W-1:0] MUL_STEPS = MBT_REG_MUL_STEPS;
  localparam [COUNT_W-1:0] MUL_HEAT_STEPS = HEAT_STEPS;
  localparam [DIVIDEND_W-1:0] TWO_POW_40 = 48'h0100_0000_0000;
  localparam [DIVIDEND_W-1:0] TWO_POW_32 = 48'h0000_0001_0000_0000;

  reg  [    STATE_W-1:0] mbt_reg_state;
  reg  [    ROUND_W-1:0] mbt_reg_round;
  reg  [    COUNT_W-1:0] mbt_reg_count;
  reg                    mbt_reg_commit_mode;

  // input sampled at start
  reg                    mbt_reg_not_drained;

  // small products, single stage
  reg  [     KVMA_W-1:0] mbt_reg_kv_min;
  reg  [     KVMA_W-1:0] mbt_reg_kv_fb;
  reg  [      NMA_W-1:0] mbt_reg_n_min;
  reg  [      NMA_W-1:0] mbt_reg_n_fb;
  reg  [    CELLS_W-1:0] mbt_reg_cells;
  reg  [     KVKH_W-1:0] mbt_reg_kv_kheat;

  // engine results
  reg  [HEAT_PROD_W-1:0] mbt_reg_heat_min;
  reg  [HEAT_PROD_W-1:0] mbt_reg_heat_fb;
  reg  [HEAT_PROD_W-1:0] mbt_reg_heat_max;
  reg  [ MBT_HEAT_W-1:0] mbt_reg_cool;
  reg  [ DIVIDEND_W-1:0] mbt_reg_quo_pcap;
  reg  [ DIVIDEND_W-1:0] mbt_reg_quo_recip;
  reg  [ MBT_INCR_W-1:0] mbt_reg_quo_incr;

  // evaluated result
  reg  [  MBT_REF_W-1:0] mbt_reg_reasons;
  reg                    mbt_reg_clear_now;

  wire                   mbt_reg_eng_load;
  wire                   mbt_reg_div_step;
  wire                   mbt_reg_mul_reload;
  wire                   mbt_reg_mul_load;
  wire                   mbt_reg_mul_step;
  reg  [    COUNT_W-1:0] mbt_reg_mul_left;
  reg  [  OPERAND_W-1:0] mbt_reg_mul_a;
  reg  [  OPERAND_W-1:0] mbt_reg_mul_b;
  reg  [ DIVIDEND_W-1:0] mbt_reg_div_n;
  reg  [  DIVISOR_W-1:0] mbt_reg_div_d;
  // The low 16 bits hold the zero half of a heat product's operand
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     PROD_W-1:0] mbt_reg_mul_p;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ DIVIDEND_W-1:0] mbt_reg_div_q;
  wire                   mbt_reg_done;

  assign mbt_reg_eng_load = (mbt_reg_state == S_LOAD);
  assign mbt_reg_div_step = (mbt_reg_state == S_STEP);

  // Round 0 reloads the multiplier once its first product is done and forms
  // kV * k_heat * max in the same round, so the margin costs no cycle.
  assign mbt_reg_mul_reload = (mbt_reg_state == S_STEP) && (mbt_reg_round == 2'd0) && (mbt_reg_count == RELOAD_STEP);
  assign mbt_reg_mul_load = mbt_reg_eng_load || mbt_reg_mul_reload;
  assign mbt_reg_mul_step = (mbt_reg_mul_left != {COUNT_W{1'b0}});

  // a refusal waits for its event slot
  assign mbt_reg_done = (mbt_reg_state == S_DONE) && ((mbt_reg_reasons == {MBT_REF_W{1'b0}}) || mbt_reg_val_slot_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_state       <= S_IDLE;
      mbt_reg_round       <= {ROUND_W{1'b0}};
      mbt_reg_count       <= {COUNT_W{1'b0}};
      mbt_reg_commit_mode <= 1'b0;
    end else if (mbt_reg_val_abort) begin
      mbt_reg_state <= S_IDLE;
    end else begin
      case (mbt_reg_state)
        S_IDLE: begin
          if (mbt_reg_val_start) begin
            mbt_reg_state       <= S_PREP;
            mbt_reg_commit_mode <= mbt_reg_val_commit;
          end
        end
        S_PREP: begin
          mbt_reg_state <= S_LOAD;
          mbt_reg_round <= {ROUND_W{1'b0}};
        end
        S_LOAD: begin
          mbt_reg_state <= S_STEP;
          mbt_reg_count <= LAST_STEP;
        end
        S_STEP: begin
          if (mbt_reg_count == {COUNT_W{1'b0}}) begin
            if (mbt_reg_round == 2'd2) begin
              mbt_reg_state <= S_CAPTURE;
            end else begin
              mbt_reg_state <= S_LOAD;
              mbt_reg_round <= mbt_reg_round + 1'b1;
            end
          end else begin
            mbt_reg_count <= mbt_reg_count - 1'b1;
          end
        end
        S_CAPTURE: mbt_reg_state <= S_EVAL;
        S_EVAL:    mbt_reg_state <= S_DONE;
        S_DONE: begin
          if (mbt_reg_done) begin
            mbt_reg_state <= S_IDLE;
          end
        end
        default: mbt_reg_state <= S_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Sampled inputs and small products
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_not_drained <= 1'b0;
    end else if ((mbt_reg_state == S_IDLE) && mbt_reg_val_start) begin
      mbt_reg_not_drained <= mbt_reg_val_not_drained;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_kv_min   <= {KVMA_W{1'b0}};
      mbt_reg_kv_fb    <= {KVMA_W{1'b0}};
      mbt_reg_n_min    <= {NMA_W{1'b0}};
      mbt_reg_n_fb     <= {NMA_W{1'b0}};
      mbt_reg_cells    <= {CELLS_W{1'b0}};
      mbt_reg_kv_kheat <= {KVKH_W{1'b0}};
    end else if (mbt_reg_state == S_PREP) begin
      mbt_reg_kv_min <= {{MBT_MA_W{1'b0}}, mbt_reg_cfg_kv} * {{MBT_KV_W{1'b0}}, mbt_reg_cfg_ma_min};
      mbt_reg_kv_fb <= {{MBT_MA_W{1'b0}}, mbt_reg_cfg_kv} * {{MBT_KV_W{1'b0}}, mbt_reg_shd_fallback};
      mbt_reg_n_min <= {{MBT_MA_W{1'b0}}, mbt_reg_cfg_nviews} * {{MBT_NVIEWS_W{1'b0}}, mbt_reg_cfg_ma_min};
      mbt_reg_n_fb <= {{MBT_MA_W{1'b0}}, mbt_reg_cfg_nviews} * {{MBT_NVIEWS_W{1'b0}}, mbt_reg_shd_fallback};
      mbt_reg_cells <= {{MBT_NRG_W{1'b0}}, mbt_reg_cfg_nch} * {{MBT_NCH_W{1'b0}}, mbt_reg_cfg_nrg};
      mbt_reg_kv_kheat <= {16'h0000, mbt_reg_cfg_kv} * {{MBT_KV_W{1'b0}}, mbt_reg_cfg_heat_kheat};
    end
  end

  // ==========================================================================
  // Multiplier and divider rounds
  // ==========================================================================
  // Round 0 forms kV * min * k_heat and then kV * k_heat * max, round 1
  // kV * fb * k_heat and round 2 heat_limit * k_cool.
  always @(*) begin
    case (mbt_reg_round)
      2'd0: begin
        if (mbt_reg_mul_reload) begin
          mbt_reg_mul_a = {{(OPERAND_W - KVKH_W) {1'b0}}, mbt_reg_kv_kheat};
          mbt_reg_mul_b = {{(OPERAND_W - MBT_MA_W) {1'b0}}, mbt_reg_cfg_ma_max};
        end else begin
          mbt_reg_mul_a = {{(OPERAND_W - KVMA_W) {1'b0}}, mbt_reg_kv_min};
          mbt_reg_mul_b = {16'h0000, mbt_reg_cfg_heat_kheat};
        end
        mbt_reg_div_n = {{(DIVIDEND_W - MBT_POWER_W) {1'b0}}, mbt_reg_shd_power_cap};
        mbt_reg_div_d = {{(DIVISOR_W - MBT_KV_W) {1'b0}}, mbt_reg_cfg_kv};
      end
      2'd1: begin
        mbt_reg_mul_a = {{(OPERAND_W - KVMA_W) {1'b0}}, mbt_reg_kv_fb};
        mbt_reg_mul_b = {16'h0000, mbt_reg_cfg_heat_kheat};
        mbt_reg_div_n = TWO_POW_40;
        mbt_reg_div_d = {{(DIVISOR_W - KVKH_W) {1'b0}}, mbt_reg_kv_kheat};
      end
      default: begin
        mbt_reg_mul_a = mbt_reg_shd_heat_limit;
        mbt_reg_mul_b = mbt_reg_cfg_heat_kcool;
        mbt_reg_div_n = TWO_POW_32;
        mbt_reg_div_d = {{(DIVISOR_W - MBT_NVIEWS_W) {1'b0}}, mbt_reg_cfg_nviews};
      end
    endcase
  end

  // multiplier steps left in the present product
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_mul_left <= {COUNT_W{1'b0}};
    end else if (mbt_reg_val_abort) begin
      mbt_reg_mul_left <= {COUNT_W{1'b0}};
    end else if (mbt_reg_mul_load) begin
      mbt_reg_mul_left <= (mbt_reg_round == 2'd2) ? MUL_STEPS : MUL_HEAT_STEPS;
    end else if (mbt_reg_mul_step) begin
      mbt_reg_mul_left <= mbt_reg_mul_left - 1'b1;
    end
  end

  mbt_reg_mul #(
      .OPERAND_W(OPERAND_W)
  ) u_mul (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_reg_mul_load        (mbt_reg_mul_load),
      .mbt_reg_mul_step        (mbt_reg_mul_step),
      .mbt_reg_mul_multiplicand(mbt_reg_mul_a),
      .mbt_reg_mul_multiplier  (mbt_reg_mul_b),
      .mbt_reg_mul_product     (mbt_reg_mul_p)
  );

  mbt_reg_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_div (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mbt_reg_div_load    (mbt_reg_eng_load),
      .mbt_reg_div_step    (mbt_reg_div_step),
      .mbt_reg_div_dividend(mbt_reg_div_n),
      .mbt_reg_div_divisor (mbt_reg_div_d),
      .mbt_reg_div_quotient(mbt_reg_div_q)
  );

  // After 16 steps a product sits 16 bits up, because the zero half of the
  // multiplier operand still fills the low end. Every heat product passes
  // this one shifter on its way to its register.
  wire [HEAT_PROD_W-1:0] mbt_reg_heat_prod = mbt_reg_mul_p[HEAT_LSB+HEAT_PROD_W-1:HEAT_LSB];
  wire [HEAT_PROD_W-1:0] mbt_reg_heat_shifted = mbt_reg_heat_prod >> mbt_reg_cfg_heat_shift;

  // results are taken when their engine loads again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_heat_min  <= {HEAT_PROD_W{1'b0}};
      mbt_reg_heat_max  <= {HEAT_PROD_W{1'b0}};
      mbt_reg_heat_fb   <= {HEAT_PROD_W{1'b0}};
      mbt_reg_cool      <= {MBT_HEAT_W{1'b0}};
      mbt_reg_quo_pcap  <= {DIVIDEND_W{1'b0}};
      mbt_reg_quo_recip <= {DIVIDEND_W{1'b0}};
      mbt_reg_quo_incr  <= {MBT_INCR_W{1'b0}};
    end else begin
      if (mbt_reg_mul_reload) begin
        mbt_reg_heat_min <= mbt_reg_heat_shifted;
      end
      if ((mbt_reg_state == S_LOAD) && (mbt_reg_round == 2'd1)) begin
        mbt_reg_heat_max <= mbt_reg_heat_shifted;
        mbt_reg_quo_pcap <= mbt_reg_div_q;
      end
      if ((mbt_reg_state == S_LOAD) && (mbt_reg_round == 2'd2)) begin
        mbt_reg_heat_fb   <= mbt_reg_heat_shifted;
        mbt_reg_quo_recip <= mbt_reg_div_q;
      end
      if (mbt_reg_state == S_CAPTURE) begin
        mbt_reg_cool     <= mbt_reg_mul_p[PROD_W-1:OPERAND_W];
        mbt_reg_quo_incr <= mbt_reg_div_q[MBT_INCR_W-1:0];
      end
    end
  end

  // ==========================================================================
  // ECG ramp slope
  // ==========================================================================
  // K = floor((2^15 - F) * 2^16 / W) takes a divider of its own, which runs
  // its 32 steps in the first 32 cycles of round 0, so the slope adds no
  // cycle to the validation. The shadow set cannot change while it runs.
  // A floor at or above 1.0 gives K = 0.
  wire [MBT_ECG_SLOPE_W-1:0] mbt_reg_slope;

  generate
    if (ECG_ON != 0) begin : g_slope
      localparam [COUNT_W-1:0] SLOPE_LAST = LAST_STEP - MBT_REG_SLOPE_STEPS;

      wire [MBT_Q15_W-1:0] mbt_reg_rise = (mbt_reg_shd_ecg_floor >= MBT_Q15_ONE) ? {MBT_Q15_W{1'b0}} :
          MBT_Q15_ONE - mbt_reg_shd_ecg_floor;
      wire mbt_reg_slope_load = mbt_reg_eng_load && (mbt_reg_round == 2'd0);
      wire mbt_reg_slope_step = mbt_reg_div_step && (mbt_reg_round == 2'd0) && (mbt_reg_count > SLOPE_LAST);
      wire [MBT_ECG_SLOPE_W-1:0] mbt_reg_slope_q;

      mbt_reg_div #(
          .DIVIDEND_W(MBT_ECG_SLOPE_W),
          .DIVISOR_W (MBT_PHASE_W)
      ) u_slope_div (
          .clk                 (clk),
          .rst_n               (rst_n),
          .mbt_reg_div_load    (mbt_reg_slope_load),
          .mbt_reg_div_step    (mbt_reg_slope_step),
          .mbt_reg_div_dividend({mbt_reg_rise, {(MBT_ECG_SLOPE_W - MBT_Q15_W) {1'b0}}}),
          .mbt_reg_div_divisor (mbt_reg_shd_ecg_ramp),
          .mbt_reg_div_quotient(mbt_reg_slope_q)
      );

      assign mbt_reg_slope = (mbt_reg_shd_ecg_ramp == {MBT_PHASE_W{1'b0}}) ? {MBT_ECG_SLOPE_W{1'b0}} :
          mbt_reg_slope_q;
    end else begin : g_no_slope
      // Read only by the slope divider
      /* verilator lint_off UNUSEDSIGNAL */
      wire mbt_reg_unused_slope = |{mbt_reg_shd_ecg_ramp, mbt_reg_shd_ecg_floor};
      /* verilator lint_on UNUSEDSIGNAL */
      assign mbt_reg_slope = {MBT_ECG_SLOPE_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Heat margin and heat check
  // ==========================================================================
  // heat(max) holds from cycle 52 of a validation until the next validation
  // reaches that cycle. Its inputs and the shadow limit cannot change while
  // a commit is armed, so the ceiling stays valid for as long as the check
  // is used. A commit that keeps or raises the limit in force is never
  // checked, because limiter and checker already hold the heat at or below
  // that limit on every record ahead of the marked one.
  localparam [MARGIN_W-1:0] HEAT_RECORDS = MBT_REG_HEAT_RECORDS;

  reg [  MARGIN_W-1:0] mbt_reg_heat_margin;
  reg [MBT_HEAT_W-1:0] mbt_reg_heat_ceiling;
  reg                  mbt_reg_ceiling_none;
  reg                  mbt_reg_limit_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_heat_margin  <= {MARGIN_W{1'b0}};
      mbt_reg_heat_ceiling <= {MBT_HEAT_W{1'b0}};
      mbt_reg_ceiling_none <= 1'b0;
      mbt_reg_limit_kept   <= 1'b0;
    end else begin
      // a constant factor, so synthesis builds an adder
      mbt_reg_heat_margin <= mbt_reg_commit_mode ? {2'b00, mbt_reg_heat_max} * HEAT_RECORDS : {MARGIN_W{1'b0}};

      mbt_reg_heat_ceiling <= mbt_reg_shd_heat_limit - mbt_reg_heat_margin[MBT_HEAT_W-1:0];
      mbt_reg_ceiling_none <= (mbt_reg_heat_margin[MARGIN_W-1:MBT_HEAT_W] != {(MARGIN_W - MBT_HEAT_W) {1'b0}}) ||
          (mbt_reg_heat_margin[MBT_HEAT_W-1:0] > mbt_reg_shd_heat_limit);
      mbt_reg_limit_kept <= mbt_reg_commit_mode && (mbt_reg_shd_heat_limit >= mbt_reg_limit_in_force);
    end
  end

  // P + M > L is formed as P > L - M, and every P fails when M > L
  wire [MBT_HEAT_W-1:0] mbt_reg_heat_a = mbt_reg_first ? mbt_reg_cfg_heat_init : mbt_lim_heat;
  wire [MBT_HEAT_W-1:0] mbt_reg_heat_b = mbt_reg_first ? mbt_reg_cfg_heat_init : mbt_chk_heat;
  wire mbt_reg_heat_over = !mbt_reg_limit_kept &&
      (mbt_reg_ceiling_none || (mbt_reg_heat_a > mbt_reg_heat_ceiling) || (mbt_reg_heat_b > mbt_reg_heat_ceiling));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_val_heat_over <= 1'b0;
    end else begin
      mbt_reg_val_heat_over <= mbt_reg_heat_over;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  wire [HEAT_PROD_W-1:0] mbt_reg_cool_wide = {{(HEAT_PROD_W - MBT_HEAT_W) {1'b0}}, mbt_reg_cool};

  wire mbt_reg_static_bad =
      (mbt_reg_cfg_nch < MBT_NCH_MIN[MBT_NCH_W-1:0]) ||
      (mbt_reg_cfg_nch > MBT_NCH_MAX[MBT_NCH_W-1:0]) ||
      (mbt_reg_cfg_nrg < MBT_NRG_MIN[MBT_NRG_W-1:0]) ||
      (mbt_reg_cfg_nrg > MBT_NRG_MAX[MBT_NRG_W-1:0]) ||
      (mbt_reg_cells > MBT_REG_CELLS_MAX[CELLS_W-1:0]) ||
      (mbt_reg_cfg_nviews < MBT_NVIEWS_MIN[MBT_NVIEWS_W-1:0]) ||
      (mbt_reg_cfg_nviews > MBT_NVIEWS_MAX[MBT_NVIEWS_W-1:0]) ||
      mbt_reg_cfg_nviews[0] ||
      (mbt_reg_cfg_lookahead < MBT_LOOKAHEAD_MIN[MBT_LOOKAHEAD_W-1:0]) ||
      (mbt_reg_cfg_lookahead > MBT_LOOKAHEAD_MAX[MBT_LOOKAHEAD_W-1:0]) ||
      (mbt_reg_cfg_kv == {MBT_KV_W{1'b0}}) ||
      (mbt_reg_cfg_heat_kheat == 16'h0000) ||
      (mbt_reg_cfg_ack_deadline == {MBT_DEADLINE_W{1'b0}}) ||
      (mbt_reg_cfg_view_period < MBT_REG_PERIOD_MIN[MBT_PERIOD_W-1:0]);

  wire mbt_reg_changed =
      mbt_reg_first ||
      (mbt_reg_cfg_nviews != mbt_reg_last_nviews) ||
      (mbt_reg_cfg_kv != mbt_reg_last_kv) ||
      (mbt_reg_cfg_ma_min != mbt_reg_last_min) ||
      (mbt_reg_cfg_ma_max != mbt_reg_last_max);

  wire mbt_reg_budget_low = mbt_reg_shd_budget < mbt_reg_hist_budget;

  // ECG window, only with the ECG enable and gating on
  localparam [MBT_PHASE_W:0] PHASE_FULL = {1'b1, {MBT_PHASE_W{1'b0}}};

  wire mbt_reg_ecg_check = (ECG_ON != 0) && mbt_reg_cfg_ecg_enable && mbt_reg_shd_ecg_gate;
  wire [MBT_PHASE_W-1:0] mbt_reg_ecg_inside = mbt_reg_shd_ecg_end - mbt_reg_shd_ecg_start;
  wire [MBT_PHASE_W:0] mbt_reg_ecg_outside = PHASE_FULL - {1'b0, mbt_reg_ecg_inside};
  wire [MBT_PHASE_W:0] mbt_reg_ecg_ramps = {mbt_reg_shd_ecg_ramp, 1'b0};

  reg [MBT_REF_W-1:0] mbt_reg_reasons_next;

  always @(*) begin
    mbt_reg_reasons_next = {MBT_REF_W{1'b0}};
    mbt_reg_reasons_next[MBT_REF_MIN_MAX] = mbt_reg_cfg_ma_min > mbt_reg_cfg_ma_max;
    mbt_reg_reasons_next[MBT_REF_MIN_POWER] = {8'h00, mbt_reg_kv_min} > mbt_reg_shd_power_cap;
    mbt_reg_reasons_next[MBT_REF_MIN_HEAT] = mbt_reg_heat_min > mbt_reg_cool_wide;
    mbt_reg_reasons_next[MBT_REF_MIN_BUDGET] = {3'b000, mbt_reg_n_min} > mbt_reg_shd_budget;
    mbt_reg_reasons_next[MBT_REF_FB_RANGE] = (mbt_reg_shd_fallback < mbt_reg_cfg_ma_min) ||
        (mbt_reg_shd_fallback > mbt_reg_cfg_ma_max);
    mbt_reg_reasons_next[MBT_REF_FB_POWER] = {8'h00, mbt_reg_kv_fb} > mbt_reg_shd_power_cap;
    mbt_reg_reasons_next[MBT_REF_FB_HEAT] = mbt_reg_heat_fb > mbt_reg_cool_wide;
    mbt_reg_reasons_next[MBT_REF_FB_BUDGET] = {3'b000, mbt_reg_n_fb} > mbt_reg_shd_budget;
    if (mbt_reg_commit_mode) begin
      mbt_reg_reasons_next[MBT_REF_BUDGET_LOWERED] = mbt_reg_budget_low;
    end else begin
      mbt_reg_reasons_next[MBT_REF_BUDGET_LOWERED] = mbt_reg_hist_kept && !mbt_reg_changed && mbt_reg_budget_low;
      mbt_reg_reasons_next[MBT_REF_STATIC_RANGE] = mbt_reg_static_bad;
      mbt_reg_reasons_next[MBT_REF_NOT_DRAINED] = mbt_reg_not_drained;
    end
    mbt_reg_reasons_next[MBT_REF_HEAT_BELOW] = mbt_reg_heat_over;
    if (mbt_reg_ecg_check) begin
      mbt_reg_reasons_next[MBT_REF_ECG_FLOOR]  = mbt_reg_shd_ecg_floor > MBT_Q15_ONE;
      mbt_reg_reasons_next[MBT_REF_ECG_WINDOW] = mbt_reg_shd_ecg_start == mbt_reg_shd_ecg_end;
      mbt_reg_reasons_next[MBT_REF_ECG_RAMP]   = mbt_reg_ecg_ramps > mbt_reg_ecg_outside;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_reasons   <= {MBT_REF_W{1'b0}};
      mbt_reg_clear_now <= 1'b0;
    end else if (mbt_reg_state == S_EVAL) begin
      mbt_reg_reasons   <= mbt_reg_reasons_next;
      mbt_reg_clear_now <= mbt_reg_changed;
    end
  end

  // ==========================================================================
  // Derived constants, written only by a passing validation
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_drv_pcap_ma    <= {MBT_MA_W{1'b0}};
      mbt_reg_drv_heat_recip <= {MBT_HEAT_RECIP_W{1'b0}};
      mbt_reg_drv_nom_incr   <= {MBT_INCR_W{1'b0}};
      mbt_reg_drv_window     <= {MBT_WINDOW_W{1'b0}};
      mbt_reg_drv_ecg_slope  <= {MBT_ECG_SLOPE_W{1'b0}};
    end else if (mbt_reg_done && !mbt_reg_val_abort && (mbt_reg_reasons == {MBT_REF_W{1'b0}})) begin
      mbt_reg_drv_pcap_ma <= (mbt_reg_quo_pcap[DIVIDEND_W-1:MBT_MA_W] != {(DIVIDEND_W - MBT_MA_W) {1'b0}}) ?
          {MBT_MA_W{1'b1}} : mbt_reg_quo_pcap[MBT_MA_W-1:0];
      mbt_reg_drv_heat_recip <= mbt_reg_quo_recip;
      mbt_reg_drv_nom_incr <= mbt_reg_quo_incr;
      mbt_reg_drv_window <= mbt_reg_cfg_nviews[MBT_NVIEWS_W-1:1];
      mbt_reg_drv_ecg_slope <= mbt_reg_slope;
    end
  end

  assign mbt_reg_val_busy    = (mbt_reg_state != S_IDLE);
  assign mbt_reg_val_done    = mbt_reg_done;
  assign mbt_reg_val_pass    = (mbt_reg_reasons == {MBT_REF_W{1'b0}});
  assign mbt_reg_val_reasons = mbt_reg_reasons;
  assign mbt_reg_val_clear   = mbt_reg_clear_now;

endmodule
