// ============================================================================
// fit_terms_formal.sv : proof harness, nine window sums by k-induction
// ============================================================================

module fit_terms_formal #(
    parameter TERM = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        cfg_load,
    input wire [ 8:0] lookahead,
    input wire        in_valid,
    input wire [19:0] in_angle,
    input wire [15:0] in_metric,
    input wire        in_pred_only
);

  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"

  localparam DEPTH = 16;
  localparam AW = 4;
  localparam WINDOW = 8;
  localparam SPACING = MBT_FIT_II;
  localparam NEW_AT = 2 + MBT_SINCOS_LAT;  // terms of the new entry in the add stage
  localparam LEAVE_AT = NEW_AT + 1;  // terms of the leaving entry
  localparam AGE_MAX = 31;
  localparam ALL = 9;  // n, c, s, cc, ss, cs, p, pc, ps
  localparam QTY = 2;  // n and the sum of the task
  localparam TW = 43;  // every term and sum, sign-extended
  localparam SLOTS = WINDOW + 1;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Records at least MBT_FIT_II cycles apart, loads between records and
  // reset at any time.
  reg        first_cycle = 1'b1;
  reg [15:0] seq;
  reg [ 4:0] age;

  wire       in_flight = (age <= MBT_FIT_SUM_LAT);

  always @(posedge clk) first_cycle <= 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= AGE_MAX;
    else if (in_valid) age <= 5'd1;
    else if (age != AGE_MAX) age <= age + 5'd1;
  end

  always @(*) begin
    if (first_cycle) assume (!rst_n);
    if (in_valid) assume (age >= SPACING);
    if (cfg_load) assume (!in_flight && !in_valid);
  end

  reg pred_only_held;

  always @(posedge clk) begin
    if (in_valid) begin
      seq            <= seq + 16'd1;
      pred_only_held <= in_pred_only;
    end
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  wire        [12:0] sum_n;
  wire signed [27:0] sum_c;
  wire signed [27:0] sum_s;
  wire signed [41:0] sum_cc;
  wire signed [41:0] sum_ss;
  wire signed [41:0] sum_cs;
  wire signed [29:0] sum_p;
  wire signed [42:0] sum_pc;
  wire signed [42:0] sum_ps;
  wire               sum_valid;

  mbt_fit_sums #(
      .OPPOSITE_ON(1),
      .RING_DEPTH (DEPTH),
      .RING_AW    (AW)
  ) u_sums (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_load     (cfg_load),
      .mbt_reg_cfg_lookahead(lookahead),
      .mbt_reg_drv_window   (WINDOW[11:0]),
      .mbt_fit_in_valid     (in_valid),
      .mbt_fit_in_seq       (seq),
      .mbt_fit_in_angle     (in_angle),
      .mbt_fit_in_metric    (in_metric),
      .mbt_fit_in_pred_only (in_pred_only),
      .mbt_fit_sum_valid    (sum_valid),
      .mbt_fit_sum_n        (sum_n),
      .mbt_fit_sum_c        (sum_c),
      .mbt_fit_sum_s        (sum_s),
      .mbt_fit_sum_cc       (sum_cc),
      .mbt_fit_sum_ss       (sum_ss),
      .mbt_fit_sum_cs       (sum_cs),
      .mbt_fit_sum_p        (sum_p),
      .mbt_fit_sum_pc       (sum_pc),
      .mbt_fit_sum_ps       (sum_ps),
      .mbt_fit_sum_window   (),
      .mbt_fit_sum_full     (),
      .mbt_fit_ring_rdata   (),
      .mbt_fit_rd_leave     (),
      .mbt_fit_rd_opp       (),
      .mbt_fit_rd_recent    (),
      .mbt_fit_rd_older     (),
      .mbt_fit_opp_allowed  (),
      .mbt_fit_corr_allowed ()
  );

  // ==========================================================================
  // Terms in the add stage, as the unit forms them
  // ==========================================================================
  // The script cuts the term registers and the ring read data, so every
  // term and every stored valid bit is a free value. The unit forms a
  // leaving entry's terms with the same sin and cos instance and the same
  // products from the angle, metric and valid bit it was stored with (tasks
  // count and leave of fit_sums.sby), so it subtracts the terms it added.
  // That is assumed below, together with the ranges of the products of
  // 16-bit operands, and this harness proves the accumulation.
  wire [ALL*TW-1:0] all_terms = {
    {{(TW - 33) {u_sums.mbt_fit_add_ps[32]}}, u_sums.mbt_fit_add_ps},
    {{(TW - 33) {u_sums.mbt_fit_add_pc[32]}}, u_sums.mbt_fit_add_pc},
    {{(TW - 17) {u_sums.mbt_fit_add_p[16]}}, u_sums.mbt_fit_add_p},
    {{(TW - 32) {u_sums.mbt_fit_add_cs[31]}}, u_sums.mbt_fit_add_cs},
    {{(TW - 32) {u_sums.mbt_fit_add_ss[31]}}, u_sums.mbt_fit_add_ss},
    {{(TW - 32) {u_sums.mbt_fit_add_cc[31]}}, u_sums.mbt_fit_add_cc},
    {{(TW - 16) {u_sums.mbt_fit_add_s[15]}}, u_sums.mbt_fit_add_s},
    {{(TW - 16) {u_sums.mbt_fit_add_c[15]}}, u_sums.mbt_fit_add_c},
    {{(TW - 1) {1'b0}}, 1'b1}
  };

  wire [ALL*TW-1:0] all_sums = {
    {{(TW - 43) {sum_ps[42]}}, sum_ps},
    {{(TW - 43) {sum_pc[42]}}, sum_pc},
    {{(TW - 30) {sum_p[29]}}, sum_p},
    {{(TW - 42) {sum_cs[41]}}, sum_cs},
    {{(TW - 42) {sum_ss[41]}}, sum_ss},
    {{(TW - 42) {sum_cc[41]}}, sum_cc},
    {{(TW - 28) {sum_s[27]}}, sum_s},
    {{(TW - 28) {sum_c[27]}}, sum_c},
    {{(TW - 13) {1'b0}}, sum_n}
  };

  wire [QTY*TW-1:0] add_terms = {all_terms[TERM*TW+:TW], all_terms[0+:TW]};
  wire [QTY*TW-1:0] sums = {all_sums[TERM*TW+:TW], all_sums[0+:TW]};

  // ==========================================================================
  // Window of the specification
  // ==========================================================================
  // Entry k is the record k places back, with the terms it added, or zero
  // when it was invalid or not yet written since the load. Slice k - 1 of
  // prefix holds the sums of the newest k entries, so each step of the
  // induction is one addition. Entry WINDOW is the one that leaves. Each
  // task follows the count and one of the other eight sums.
  reg  [4:0] views;
  reg  [3:0] window;
  reg  [SLOTS*QTY*TW-1:0] prefix;
  reg  [SLOTS*QTY*TW-1:0] entries;
  wire [QTY*TW-1:0] pushed = u_sums.mbt_fit_add_valid ? add_terms : {(QTY * TW) {1'b0}};
  integer k;
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      views   <= 5'd0;
      window  <= 4'd0;
      prefix  <= {(SLOTS * QTY * TW) {1'b0}};
      entries <= {(SLOTS * QTY * TW) {1'b0}};
    end else if (cfg_load) begin
      views   <= 5'd0;
      window  <= WINDOW[3:0];
      prefix  <= {(SLOTS * QTY * TW) {1'b0}};
      entries <= {(SLOTS * QTY * TW) {1'b0}};
    end else if (age == NEW_AT) begin
      if (views != SLOTS) views <= views + 5'd1;
      entries <= {entries[0+:(SLOTS-1)*QTY*TW], pushed};
      prefix[0+:QTY*TW] <= pushed;
      for (k = 2; k <= SLOTS; k = k + 1) begin
        for (q = 0; q < QTY; q = q + 1) begin
          prefix[(k-1)*QTY*TW+q*TW+:TW] <= prefix[(k-2)*QTY*TW+q*TW+:TW] + pushed[q*TW+:TW];
        end
      end
    end
  end

  function automatic [QTY*TW-1:0] entry(input integer index);
    entry = entries[index*QTY*TW+:QTY*TW];
  endfunction

  wire [QTY*TW-1:0] leaving = entry(WINDOW);

  // Ranges of the terms of a 16-bit sine and cosine and a 16-bit metric.
  // The cut removed them, and the widths of the sums rely on them.
  localparam signed [TW-1:0] TRIG_LIMIT = 43'sd32768;
  localparam signed [TW-1:0] SQUARE_LIMIT = 43'sd1073741824;
  localparam signed [TW-1:0] METRIC_LIMIT = 43'sd65535;
  localparam signed [TW-1:0] PRODUCT_LIMIT = 43'sd2147483648;

  localparam signed [TW-1:0] LIMIT = (TERM <= 2) ? TRIG_LIMIT : (TERM <= 5) ? SQUARE_LIMIT :
      (TERM == 6) ? METRIC_LIMIT : PRODUCT_LIMIT;
  localparam signed [TW-1:0] FLOOR = (TERM == 6) ? 43'sd0 : -LIMIT;

  function automatic in_range(input [QTY*TW-1:0] terms);
    reg signed [TW-1:0] value;
    begin
      value    = terms[TW+:TW];
      in_range = (value <= LIMIT) && (value >= FLOOR);
    end
  endfunction

  always @(*) begin
    if (rst_n && u_sums.mbt_fit_add_valid) assume (in_range(add_terms));
  end

  // The leaving entry is subtracted exactly when it was valid, with its terms
  always @(*) begin
    if (rst_n && age == LEAVE_AT) begin
      assume (u_sums.mbt_fit_add_valid == (leaving[TW-1:0] == {{(TW - 1) {1'b0}}, 1'b1}));
      if (u_sums.mbt_fit_add_valid) assume (add_terms[QTY*TW-1:TW] == leaving[QTY*TW-1:TW]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // After every record, and whenever none is in flight, the nine sums are
  // the sums over the window.
  always @(*) begin
    if (rst_n && !first_cycle && age != LEAVE_AT) begin
      assert (sums == prefix[(WINDOW-1)*QTY*TW+:QTY*TW]);
    end
    // between the new entry and the leaving one the sums hold both
    if (rst_n && !first_cycle && age == LEAVE_AT) begin
      assert (sums == prefix[(SLOTS-1)*QTY*TW+:QTY*TW]);
    end
  end

  // ==========================================================================
  // Strengthening invariants
  // ==========================================================================
  reg [QTY*TW-1:0] one;

  // Record in flight through the shared sine and cosine instance: the new
  // entry enters at age 1 and the leaving one at age 2 when the window is
  // active.
  localparam TAG_W = 2 + MBT_P_W;
  wire active = (window != 4'd0);

  always @(*) begin
    if (rst_n && !first_cycle) begin
      if (age >= 5'd1 && age <= LEAVE_AT) begin
        assert (u_sums.mbt_fit_active_s1 == active);
        assert (u_sums.mbt_fit_entry_ok_s1 == !pred_only_held);
      end
      if (age >= 5'd2 && age <= LEAVE_AT) assert (u_sums.mbt_fit_active_s2 == active);
      assert (u_sums.u_sincos.mbt_ang_valid_s1 == ((age == 5'd2) || (age == 5'd3 && active)));
      assert (u_sums.u_sincos.mbt_ang_valid_s2 == ((age == 5'd3) || (age == 5'd4 && active)));
      assert (u_sums.mbt_fit_trig_valid == ((age == 5'd4) || (age == 5'd5 && active)));
      for (k = 0; k < MBT_SINCOS_LAT; k = k + 1) begin
        if (age == k + 2) begin
          assert (u_sums.mbt_fit_trig_tag[k][TAG_W-1] == (active && !pred_only_held));
          assert (!u_sums.mbt_fit_trig_tag[k][TAG_W-2]);
        end else if (age == k + 3 && active) begin
          assert (u_sums.mbt_fit_trig_tag[k][TAG_W-2]);
        end else begin
          assert (u_sums.mbt_fit_trig_tag[k][TAG_W-1:TAG_W-2] == 2'b00);
        end
      end
      if (age == LEAVE_AT) assert (u_sums.mbt_fit_add_sub == active);
    end
  end

  always @(*) begin
    if (rst_n && !first_cycle) begin
      assert (age != 5'd0);
      assert (views <= SLOTS);
      assert (window == 4'd0 || window == WINDOW[3:0]);
      assert (u_sums.mbt_fit_sum_window == {8'd0, window});
      if (age >= 5'd1 && age <= NEW_AT) begin
        if (views < WINDOW) assert (u_sums.mbt_fit_views == {8'd0, views} + 13'd1);
        else assert (u_sums.mbt_fit_views > WINDOW);
      end else begin
        if (views <= WINDOW) assert (u_sums.mbt_fit_views == {8'd0, views});
        else assert (u_sums.mbt_fit_views > WINDOW);
      end
      assert (u_sums.mbt_fit_valid_s1 == (age == 5'd1));
      assert (u_sums.mbt_fit_valid_s2 == (age == 5'd2));
      assert (u_sums.mbt_fit_valid_s3 == (age == 5'd3));
      assert (u_sums.mbt_fit_valid_s4 == (age == 5'd4));
      assert (u_sums.mbt_fit_valid_s5 == (age == 5'd5));
      if (age != NEW_AT && age != LEAVE_AT) assert (!u_sums.mbt_fit_add_valid);
      if (age == NEW_AT) assert (u_sums.mbt_fit_add_valid == (active && !pred_only_held));
      if (age == NEW_AT) assert (!u_sums.mbt_fit_add_sub);
      if (age == LEAVE_AT && u_sums.mbt_fit_add_valid) assert (u_sums.mbt_fit_add_sub);
      // an entry counts one or nothing, and an entry that counts nothing is zero
      for (k = 0; k <= WINDOW; k = k + 1) begin
        one = entry(k);
        assert (one[TW-1:0] == {TW{1'b0}} || one[TW-1:0] == {{(TW - 1) {1'b0}}, 1'b1});
        if (one[TW-1:0] == {TW{1'b0}}) assert (one == {(QTY * TW) {1'b0}});
        assert (in_range(one));
        for (q = 0; q < QTY; q = q + 1) begin
          if (k == 0) assert (prefix[q*TW+:TW] == one[q*TW+:TW]);
          else assert (prefix[k*QTY*TW+q*TW+:TW] == prefix[(k-1)*QTY*TW+q*TW+:TW] + one[q*TW+:TW]);
        end
        if (k >= views) assert (one == {(QTY * TW) {1'b0}});
      end
    end
  end

endmodule
