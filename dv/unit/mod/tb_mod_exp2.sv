// ============================================================================
// tb_mod_exp2.sv : power of two against float64 and the model
// ============================================================================

`timescale 1ns / 1ps

module tb_mod_exp2;

  localparam LAT = 5;
  localparam MAX = 32768;
  localparam real TOLERANCE = 1.0 / 2048.0;
  localparam WATCHDOG = 200_000;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic [   21:0] x = '0;
  logic           x_valid = 1'b0;
  logic [   15:0] mant;
  logic [    5:0] int_part;

  logic [   47:0] grid           [MAX];
  int             n_grid;
  int             sent_index     [  $];
  int             sent;
  logic [LAT-1:0] valid_pipe;
  int             errors;
  int             checked;
  int             cycle;
  real            worst;

  always #1.5 clk = !clk;

  mbt_mod_exp2 dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .mbt_mod_exp2_x   (x),
      .mbt_mod_exp2_mant(mant),
      .mbt_mod_exp2_int (int_part)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LAT-2:0], x_valid};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_index.delete();
    end else begin
      if (x_valid) begin
        sent_index.push_back(sent);
        sent <= sent + 1;
      end
      if (valid_pipe[LAT-1]) begin
        int k;
        real want, got, rel;
        k = sent_index.pop_front();
        want = $pow(2.0, real'($signed(grid[k][45:24])) / 65536.0);
        got = real'(mant) * $pow(2.0, real'($signed(int_part)) - 15.0);
        rel = (got - want) / want;
        if (rel < 0) rel = -rel;
        if (rel > worst) worst = rel;
        if (rel > TOLERANCE) begin
          $display("FAIL x %06x relative error %e", grid[k][45:24], rel);
          errors <= errors + 1;
        end
        if ({mant, 2'b00, int_part} !== grid[k][23:0]) begin
          $display("FAIL x %06x got %04x %0d model %04x %0d", grid[k][45:24], mant,
                   $signed(int_part), grid[k][23:8], $signed(grid[k][5:0]));
          errors <= errors + 1;
        end
        checked <= checked + 1;
      end
    end
  end

  initial begin
    string grid_file, count_file;
    int fd;
    errors = 0;
    checked = 0;
    sent = 0;
    cycle = 0;
    worst = 0.0;
    if (!$value$plusargs("grid=%s", grid_file)) grid_file = "grid.hex";
    if (!$value$plusargs("counts=%s", count_file)) count_file = "counts.txt";
    fd = $fopen(count_file, "r");
    if (fd == 0 || $fscanf(fd, "%d", n_grid) != 1) begin
      $display("FAIL cannot read %s", count_file);
      $finish;
    end
    $fclose(fd);
    $readmemh(grid_file, grid, 0, n_grid - 1);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int k = 0; k < n_grid; k++) begin
      x_valid <= 1'b1;
      x <= grid[k][45:24];
      @(posedge clk);
    end
    x_valid <= 1'b0;
    repeat (10) @(posedge clk);

    if (checked != n_grid) begin
      $display("FAIL %0d of %0d results", checked, n_grid);
      errors++;
    end
    if (errors == 0)
      $display("PASS tb_mod_exp2: %0d points, worst relative error %e", checked, worst);
    else $display("FAIL tb_mod_exp2: %0d errors", errors);
    $finish;
  end

endmodule
