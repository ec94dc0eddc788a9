// ============================================================================
// tb_sincos.sv : sine-cosine pipeline against float64 and the model
// ============================================================================

`timescale 1ns / 1ps

module tb_sincos;

  localparam N_ANGLES = 1 << 20;
  localparam LAT = 3;
  localparam real TOLERANCE = 1.001;
  localparam WATCHDOG = 3_000_000;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               in_valid = 1'b0;
  logic        [19:0] in_angle = '0;
  logic               out_valid;
  logic signed [15:0] out_sin2;
  logic signed [15:0] out_cos2;

  logic        [31:0] model           [N_ANGLES];
  logic        [19:0] sent            [       $];
  int                 errors;
  int                 checked;
  int                 cycle;
  real                worst;

  always #1.5 clk = !clk;

  mbt_sincos dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_ang_sincos_in_valid (in_valid),
      .mbt_ang_sincos_in_angle (in_angle),
      .mbt_ang_sincos_out_valid(out_valid),
      .mbt_ang_sincos_out_sin2 (out_sin2),
      .mbt_ang_sincos_out_cos2 (out_cos2)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // latency: out_valid exactly LAT cycles after in_valid
  logic [LAT-1:0] valid_pipe;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LAT-2:0], in_valid};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sent.delete();
    end else begin
      if (in_valid) sent.push_back(in_angle);
      if (out_valid !== valid_pipe[LAT-1]) begin
        $display("FAIL out_valid %0b, expected %0b", out_valid, valid_pipe[LAT-1]);
        errors <= errors + 1;
      end
      if (out_valid) begin
        logic [19:0] angle;
        real theta, want_sin, want_cos, err_sin, err_cos;
        angle = sent.pop_front();
        theta = 2.0 * 3.14159265358979323846 * real'(angle) / real'(N_ANGLES);
        want_sin = 16384.0 * $sin(2.0 * theta);
        want_cos = 16384.0 * $cos(2.0 * theta);
        err_sin = real'(out_sin2) - want_sin;
        err_cos = real'(out_cos2) - want_cos;
        if (err_sin < 0) err_sin = -err_sin;
        if (err_cos < 0) err_cos = -err_cos;
        if (err_sin > worst) worst = err_sin;
        if (err_cos > worst) worst = err_cos;
        if (err_sin > TOLERANCE || err_cos > TOLERANCE) begin
          $display("FAIL angle %05x float64 error sin %f cos %f", angle, err_sin, err_cos);
          errors <= errors + 1;
        end
        if ({out_sin2, out_cos2} !== model[angle]) begin
          $display("FAIL angle %05x got %0d %0d model %08x", angle, out_sin2, out_cos2,
                   model[angle]);
          errors <= errors + 1;
        end
        if (out_sin2 > 16384 || out_sin2 < -16384 || out_cos2 > 16384 || out_cos2 < -16384) begin
          $display("FAIL angle %05x out of range", angle);
          errors <= errors + 1;
        end
        checked <= checked + 1;
      end
    end
  end

  initial begin
    string model_file;
    errors  = 0;
    checked = 0;
    cycle   = 0;
    worst   = 0.0;
    if (!$value$plusargs("model=%s", model_file)) model_file = "sincos.hex";
    $readmemh(model_file, model);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // a short burst, then reset with angles in flight
    for (int a = 0; a < 40; a++) begin
      in_valid <= 1'b1;
      in_angle <= 20'(a * 4099);
      @(posedge clk);
    end
    in_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    // every angle, one per cycle from the first cycle after reset
    for (int a = 0; a < N_ANGLES; a++) begin
      in_valid <= 1'b1;
      in_angle <= 20'(a);
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (10) @(posedge clk);

    if (sent.size() != 0 || checked < N_ANGLES) begin
      $display("FAIL %0d results, %0d angles without a result", checked, sent.size());
      errors++;
    end
    if (errors == 0) $display("PASS tb_sincos: %0d angles, worst error %f LSB", checked, worst);
    else $display("FAIL tb_sincos: %0d errors", errors);
    $finish;
  end

endmodule
