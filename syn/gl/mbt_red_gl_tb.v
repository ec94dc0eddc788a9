// ============================================================================
// mbt_red_gl_tb.v : routed reduce netlist, reset check from X
// ============================================================================

`timescale 1ns / 1ps

module mbt_red_gl_tb;

  localparam HALF_PERIOD  = 1.5;
  localparam RESET_CYCLES = 16;
  localparam RUN_CYCLES   = 200;
  localparam CHANNELS     = 16;

  localparam KIND_I0     = 2'd0;
  localparam KIND_SAMPLE = 2'd1;
  localparam KIND_CLOSE  = 2'd2;

  reg         clk;
  reg         rst_n;
  reg         smp_valid;
  reg  [ 1:0] smp_kind;
  reg  [15:0] smp_p;
  reg  [ 9:0] smp_ch;
  reg  [ 2:0] smp_rg;

  wire        red_valid;
  wire [15:0] red_metric;

  mbt_red u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_nch      (11'd16),
      .mbt_reg_cfg_nrg      (4'd1),
      .mbt_reg_cfg_helical  (1'b0),
      .mbt_reg_cfg_lead_last(1'b0),
      .mbt_log_smp_valid    (smp_valid),
      .mbt_log_smp_kind     (smp_kind),
      .mbt_log_smp_p        (smp_p),
      .mbt_log_smp_ch       (smp_ch),
      .mbt_log_smp_rg       (smp_rg),
      .mbt_red_valid        (red_valid),
      .mbt_red_metric       (red_metric)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // ==========================================================================
  // Valid check every cycle
  // ==========================================================================
  integer cycle;
  integer errors;
  integer views;

  initial begin
    cycle  = 0;
    errors = 0;
    views  = 0;
    forever begin
      @(negedge clk);
      cycle = cycle + 1;
      if (red_valid !== 1'b0 && red_valid !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("ERROR cycle %0d: mbt_red_valid is %b", cycle, red_valid);
        end
      end else if (!rst_n && red_valid) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: mbt_red_valid high in reset", cycle);
      end else if (red_valid) begin
        views = views + 1;
      end
    end
  end

  // ==========================================================================
  // Reset, then one view
  // ==========================================================================
  task send;
    input [1:0] kind;
    input [15:0] p;
    input [9:0] channel;
    begin
      @(posedge clk);
      #0.2;
      smp_valid = 1'b1;
      smp_kind  = kind;
      smp_p     = p;
      smp_ch    = channel;
      smp_rg    = 3'd0;
    end
  endtask

  integer channel;

  initial begin
    rst_n     = 1'b0;
    smp_valid = 1'b0;
    smp_kind  = KIND_I0;
    smp_p     = 16'd0;
    smp_ch    = 10'd0;
    smp_rg    = 3'd0;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;
    repeat (8) @(posedge clk);

    send(KIND_I0, 16'd0, 10'd0);
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      send(KIND_SAMPLE, 16'h1000 + channel * 16'h0100, channel);
    end
    send(KIND_CLOSE, 16'd0, 10'd0);
    @(posedge clk);
    #0.2 smp_valid = 1'b0;

    repeat (RUN_CYCLES) @(posedge clk);
    if (errors == 0 && views == 1) begin
      $display("PASS gl reset mbt_red: valid known in every cycle, one view out");
    end else begin
      $display("FAIL gl reset mbt_red: %0d errors, %0d views out", errors, views);
    end
    $finish;
  end

endmodule
