// ============================================================================
// tb_chk_bound.sv : checker heat bound against the reference model
// ============================================================================

module tb_chk_bound;

  import limchk_model_pkg::*;

  localparam LAT = 4;
  localparam RANDOM_VECTORS = 200_000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg  [31:0] headroom;
  reg  [47:0] recip;
  reg  [ 5:0] shift;
  wire [16:0] bound;

  // The shift is a static field that the bound reads in its last stage, so
  // each vector's shift follows it by three cycles.
  reg  [ 5:0] shift_d1;
  reg  [ 5:0] shift_d2;
  reg  [ 5:0] shift_d3;

  always @(posedge clk) begin
    shift_d1 <= shift;
    shift_d2 <= shift_d1;
    shift_d3 <= shift_d2;
  end

  mbt_chk_bound u_bound (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbt_chk_headroom_s1   (headroom),
      .mbt_chk_act_recip     (recip),
      .mbt_reg_cfg_heat_shift(shift_d3),
      .mbt_chk_bound_s5      (bound)
  );

  // ==========================================================================
  // Expected values, one per cycle, LAT cycles later
  // ==========================================================================
  int unsigned expect_q[$];
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned saturated = 0;
  int unsigned zero = 0;

  always @(negedge clk) begin
    if (rst_n && expect_q.size() > LAT) begin
      int unsigned e;
      e = expect_q.pop_front();
      checked++;
      if (e == 32'h1FFFF) saturated++;
      if (e == 0) zero++;
      if (bound !== 17'(e)) begin
        errors++;
        if (errors <= 20) $display("FAIL bound %0d, expected %0d", bound, e);
      end
    end
  end

  // Reset clears the pipeline and the inputs are zero until the first
  // vector, so the bound reads zero in the cycles before that vector's
  // result, whatever the pipeline held before reset.
  int unsigned after_reset = 0;

  always @(negedge clk) begin
    if (rst_n && after_reset < LAT) begin
      after_reset++;
      if (bound !== 17'd0) begin
        errors++;
        $display("FAIL bound %0d in cycle %0d after reset, expected 0", bound, after_reset);
      end
    end
  end

  task automatic apply(longint unsigned h, longint unsigned r, int unsigned s);
    @(posedge clk);
    #1;
    headroom = 32'(h);
    recip    = 48'(r);
    shift    = 6'(s);
    // the limit is the headroom itself against an empty heat state
    expect_q.push_back(limchk_model_pkg::bound(h, 0, r, s));
  endtask

  function automatic longint unsigned random_bits(int unsigned width);
    longint unsigned v = {$urandom, $urandom};
    int unsigned keep = $urandom_range(1, width);
    return (keep >= 64) ? v : (v & ((64'd1 << keep) - 1));
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  longint unsigned corner_h[] = '{0, 1, 2, 32'h3FFFF, 32'h40000, 32'hFFFF, 32'h10000, 32'h7FFFFFFF,
                                   32'hFFFFFFFF, 32'h00040001};
  longint unsigned corner_r[] = '{0, 1, 48'h3FFFF, 48'h40000, 48'hFFFFFFFFF, 48'h1000000000,
                                   48'hFFFFFFFFFFFF, 48'h800000000000, 48'h000FFFFC0000};

  initial begin
    headroom = '0;
    recip    = '0;
    shift    = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    process::self().srandom(4711);

    // corners of every operand and every shift
    for (int s = 0; s < 64; s++) begin
      foreach (corner_h[i]) begin
        foreach (corner_r[j]) apply(corner_h[i], corner_r[j], s);
      end
    end

    // reciprocals of real coefficients, headroom across its range
    for (int n = 0; n < 20_000; n++) begin
      longint unsigned k = longint'($urandom_range(70, 150)) * $urandom_range(1, 65535);
      apply(random_bits(32), (64'd1 << 40) / k, $urandom_range(0, 30));
    end

    // random operands of random length
    for (int n = 0; n < RANDOM_VECTORS; n++)
      apply(random_bits(32), random_bits(48), $urandom_range(0, 63));
    repeat (LAT) apply(0, 0, 0);

    repeat (LAT + 2) @(negedge clk);
    if (expect_q.size() != LAT) begin
      errors++;
      $display("FAIL %0d results left over", expect_q.size());
    end
    $display("bounds: %0d checked, %0d saturated, %0d zero", checked, saturated, zero);
    if (saturated == 0 || zero == 0) begin
      errors++;
      $display("FAIL saturation or zero never reached");
    end
    if (errors == 0) begin
      $display("PASS chk_bound");
      $finish;
    end else begin
      $display("FAIL chk_bound with %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
