// ============================================================================
// tb_zrf_clear.sv : z table read data cleared by reset
// ============================================================================

`timescale 1ns / 1ps

module tb_zrf_clear;

  localparam WATCHDOG = 2000;
  localparam [15:0] TABLE_WORD = 16'hBE5F;

  reg          clk;
  reg          rst_n;
  reg          ztab_req;
  reg          ztab_we;
  reg  [ 11:0] ztab_addr;
  reg  [ 15:0] ztab_wdata;

  wire [ 15:0] ztab_rdata;
  wire         rec_valid;
  wire [295:0] rec;

  mbt_zrf #(
      .ZREF_ON(1)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_load     (1'b0),
      .mbt_reg_cfg_lookahead(9'd0),
      .mbt_reg_shd_z_origin (32'd0),
      .mbt_reg_shd_z_scale  (32'd0),
      .mbt_reg_ztab_req     (ztab_req),
      .mbt_reg_ztab_we      (ztab_we),
      .mbt_reg_ztab_addr    (ztab_addr),
      .mbt_reg_ztab_wdata   (ztab_wdata),
      .mbt_zrf_ztab_rdata   (ztab_rdata),
      .mbt_ang_rec_valid    (1'b0),
      .mbt_ang_rec          (296'd0),
      .mbt_zrf_rec_valid    (rec_valid),
      .mbt_zrf_rec          (rec)
  );

  // --------------------------------------------------------------------------
  // Clock and watchdog
  // --------------------------------------------------------------------------
  integer cycle = 0;
  integer errors = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  task automatic expect_rdata(input [15:0] value, input string when);
    if (ztab_rdata !== value) begin
      errors = errors + 1;
      $display("FAIL cycle %0d: read data %h %s, expected %h", cycle, ztab_rdata, when, value);
    end
    if (rec_valid !== 1'b0) begin
      errors = errors + 1;
      $display("FAIL cycle %0d: record valid %s", cycle, when);
    end
  endtask

  integer wait_cycle;

  initial begin
    rst_n      = 1'b0;
    ztab_req   = 1'b0;
    ztab_we    = 1'b0;
    ztab_addr  = 12'd7;
    ztab_wdata = TABLE_WORD;

    // first reset from a random state
    repeat (3) @(negedge clk);
    expect_rdata(16'd0, "in reset");
    rst_n = 1'b1;
    #0.5;
    expect_rdata(16'd0, "after reset");

    // table word written and read back
    @(negedge clk);
    ztab_req = 1'b1;
    ztab_we  = 1'b1;
    @(negedge clk);
    ztab_we = 1'b0;
    @(negedge clk);
    ztab_req = 1'b0;
    repeat (3) @(negedge clk);
    expect_rdata(TABLE_WORD, "after the read");

    // reset, then the data stays clear until the next read request
    rst_n = 1'b0;
    #0.5;
    expect_rdata(16'd0, "at reset");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (wait_cycle = 0; wait_cycle < 4; wait_cycle = wait_cycle + 1) begin
      #0.5;
      expect_rdata(16'd0, "after reset without a request");
      @(negedge clk);
    end

    if (errors == 0) $display("PASS zrf_clear: table read data cleared by reset");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
