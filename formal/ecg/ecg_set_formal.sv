// ============================================================================
// ecg_set_formal.sv : proof harness, set in use formed from one mean
// ============================================================================

module ecg_set_formal (
    clk,
    mcode,
    tol,
    drop,
    abort,
    hist_start,
    hist_sum
);

  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"

  localparam TIME_W = MBT_ECG_TIME_W;
  localparam THR_W = MBT_ECG_THR_W;
  localparam MEAN_W = 8;
  localparam WIDE_W = 41;
  localparam TOLP_W = MBT_ECG_TOLPROD_W;
  localparam [5:0] DIV_STEPS = MBT_ECG_DIV_STEPS;
  localparam [5:0] MUL_STEPS = MBT_ECG_TOL_W;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The history start, sum, clear and the ECG enable are free in every
  // cycle. M and tol hold one valid value. A started mean is at least 1,
  // because every interval is at least ECG_REFRACT, and below 2^MEAN_W, the
  // size of these runs.
  input wire clk;
  input wire [MBT_ECG_MCODE_W-1:0] mcode;
  input wire [MBT_ECG_TOL_W-1:0] tol;
  input wire drop;
  input wire abort;
  input wire hist_start;
  input wire [MBT_ECG_SUM_W-1:0] hist_sum;

  reg                       first_cycle = 1'b1;
  wire                      rst_n = !first_cycle;
  reg [MBT_ECG_MCODE_W-1:0] mcode_q;
  reg [  MBT_ECG_TOL_W-1:0] tol_q;
  wire [MBT_ECG_SUM_W-1:0] mean_in = hist_sum >> mcode;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    mcode_q     <= mcode;
    tol_q       <= tol;
  end

  always @(*) begin
    assume (tol != 0 && tol < MBT_ECG_TOL_ONE);
    if (!first_cycle) assume (mcode == mcode_q && tol == tol_q);
    if (hist_start) assume (mean_in != 0 && mean_in < (1 << MEAN_W));
  end

  // ==========================================================================
  // Set computation
  // ==========================================================================
  wire                       set_switch;
  wire [         TIME_W-1:0] set_next_mean;
  wire                       set_valid;
  wire [         TIME_W-1:0] set_mean;
  wire [ MBT_ECG_LEAD_W-1:0] set_lead;
  wire [MBT_ECG_RECIP_W-1:0] set_recip;
  wire [          THR_W-1:0] set_l1;
  wire [          THR_W-1:0] set_h1;
  wire [          THR_W-1:0] set_l2;
  wire [          THR_W-1:0] set_h2;

  mbt_ecg_set u_set (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_ecg_mcode(mcode),
      .mbt_reg_cfg_ecg_tol  (tol),
      .mbt_ecg_set_drop     (drop),
      .mbt_ecg_set_abort    (abort),
      .mbt_ecg_hist_start   (hist_start),
      .mbt_ecg_hist_sum     (hist_sum),
      .mbt_ecg_set_switch   (set_switch),
      .mbt_ecg_set_next_mean(set_next_mean),
      .mbt_ecg_set_valid    (set_valid),
      .mbt_ecg_set_mean     (set_mean),
      .mbt_ecg_set_lead     (set_lead),
      .mbt_ecg_set_recip    (set_recip),
      .mbt_ecg_set_l1       (set_l1),
      .mbt_ecg_set_h1       (set_h1),
      .mbt_ecg_set_l2       (set_l2),
      .mbt_ecg_set_h2       (set_h2)
  );

  // ==========================================================================
  // Set in use
  // ==========================================================================
  // Every field of the set in use is formed from its mean: q is the leading
  // one of the mean, R = floor((2^(32+q) - 1) / mean), t = floor(mean x tol
  // / 2^16) and the four thresholds are mean -/+ t and 2 mean -/+ t. After
  // reset and with the ECG enable off every field is 0.
  function automatic [4:0] lead_of(input [TIME_W-1:0] value);
    integer b;
    begin
      lead_of = 5'd0;
      for (b = 1; b < TIME_W; b = b + 1) if (value[b]) lead_of = b;
    end
  endfunction

  wire [WIDE_W-1:0] mean_w = {{(WIDE_W - TIME_W) {1'b0}}, set_mean};
  wire [WIDE_W-1:0] recip_w = {{(WIDE_W - MBT_ECG_RECIP_W) {1'b0}}, set_recip};
  wire [WIDE_W-1:0] top_w = ({{(WIDE_W - 1) {1'b0}}, 1'b1} << (32 + set_lead)) - 1'b1;
  wire [TOLP_W-1:0] den_tol = {{(TOLP_W - TIME_W) {1'b0}}, u_set.mbt_ecg_set_den} *
                               {{(TOLP_W - MBT_ECG_TOL_W) {1'b0}}, tol};

  // t of the set in use, formed from its mean when it is switched in
  reg  [THR_W-1:0]  margin_spec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) margin_spec <= {THR_W{1'b0}};
    else if (drop) margin_spec <= {THR_W{1'b0}};
    else if (!abort && set_switch) margin_spec <= {1'b0, den_tol[TOLP_W-1:16]};
  end

  wire [WIDE_W-1:0] product_w = recip_w * mean_w;
  wire [THR_W-1:0]  once = {2'b00, set_mean};
  wire [THR_W-1:0]  twice = {1'b0, set_mean, 1'b0};
  wire [THR_W-1:0]  margin = set_h1 - once;

  always @(posedge clk) begin
    if (rst_n) begin
      if (set_mean == 0) begin
        assert (!set_valid);
        assert (set_lead == 0 && set_recip == 0);
        assert (set_l1 == 0 && set_h1 == 0 && set_l2 == 0 && set_h2 == 0);
      end else begin
        assert (set_mean < (1 << MEAN_W));
        assert (set_lead == lead_of(set_mean));
`ifdef GROUP_THR
        assert (set_l1 == once - margin && set_h1 == once + margin);
        assert (set_l2 == twice - margin && set_h2 == twice + margin);
        assert (margin == margin_spec);
`endif
`ifdef GROUP_DIV
        assert (product_w <= top_w && top_w - product_w < mean_w);
`endif
      end
    end
  end

  // ==========================================================================
  // Invariants of a running computation
  // ==========================================================================
  // After i quotient steps quot x mean + rem = 2^(q+i) - 1 with rem below
  // the mean, and after j multiplier steps acc = mean x (tol >> (17 - j)).
  wire [         5:0] div_left = u_set.mbt_ecg_set_div_left;
  wire [         5:0] mul_left = u_set.mbt_ecg_set_mul_left;
  wire [  TIME_W-1:0] den = u_set.mbt_ecg_set_den;
  wire [         4:0] den_lead = u_set.mbt_ecg_set_den_lead;
  wire [WIDE_W-1:0]   den_w = {{(WIDE_W - TIME_W) {1'b0}}, den};
  wire [WIDE_W-1:0]   quot_w = {{(WIDE_W - TIME_W) {1'b0}}, u_set.mbt_ecg_set_quot};
  wire [WIDE_W-1:0]   rem_w = {{(WIDE_W - TIME_W) {1'b0}}, u_set.mbt_ecg_set_rem};
  wire [         5:0] steps = DIV_STEPS - div_left;
  wire [WIDE_W-1:0]   prefix_w = ({{(WIDE_W - 1) {1'b0}}, 1'b1} << (den_lead + steps)) - 1'b1;
  wire [MBT_ECG_TOLPROD_W-1:0] acc = u_set.mbt_ecg_set_acc;
  integer m;

  // tol >> mul_left, the multiplier bits taken so far, built up as the
  // multiplier takes them
  reg  [MBT_ECG_TOL_W-1:0] tol_done;

  always @(posedge clk) begin
    if (hist_start) tol_done <= {MBT_ECG_TOL_W{1'b0}};
    else if (mul_left != 0) tol_done <= {tol_done[MBT_ECG_TOL_W-2:0], u_set.mbt_ecg_set_tol_bits[MBT_ECG_TOL_W-1]};
  end

  wire                active = div_left != 0 || set_switch;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (div_left <= DIV_STEPS);
      if (set_switch) assert (div_left == 0);
      if (active) begin
        assert (den != 0 && den < (1 << MEAN_W));
        assert (den_lead == lead_of(den));
        assert (mul_left == ((div_left > DIV_STEPS - MUL_STEPS) ?
                             div_left - (DIV_STEPS - MUL_STEPS) : 6'd0));
`ifdef GROUP_TOL
        for (m = 0; m <= MUL_STEPS; m = m + 1) begin
          if (mul_left == m) begin
            assert (u_set.mbt_ecg_set_tol_bits == tol << (MUL_STEPS - m));
            assert (tol_done == tol >> m);
          end
        end
        assert (acc == {{(TOLP_W - TIME_W) {1'b0}}, den} * {{(TOLP_W - MBT_ECG_TOL_W) {1'b0}}, tol_done});
`endif
`ifdef GROUP_DIV
        assert (quot_w * den_w + rem_w == prefix_w);
        assert (rem_w < den_w);
`endif
      end
    end
  end

  // The thresholds run takes the multiplier invariants of the tol run as
  // proved.
`ifdef GROUP_THR
  always @(*) begin
    if (rst_n && (div_left != 0 || set_switch)) begin
      assume (mul_left == 0 || div_left > DIV_STEPS - MUL_STEPS);
      if (mul_left == 0) assume (acc == {{(TOLP_W - TIME_W) {1'b0}}, den} *
                                        {{(TOLP_W - MBT_ECG_TOL_W) {1'b0}}, tol});
    end
  end
`endif

  // a set switched in from a start
  always @(posedge clk) begin
    if (rst_n) cover (set_switch && !drop && !abort);
  end

endmodule
