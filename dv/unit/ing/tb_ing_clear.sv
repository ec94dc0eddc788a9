// ============================================================================
// tb_ing_clear.sv : ingest outputs cleared by reset
// ============================================================================

`timescale 1ns / 1ps

module tb_ing_clear;

  localparam NCH = 16;
  localparam VIEW_BEATS = 5 + NCH;
  localparam WATCHDOG = 5000;
  localparam [31:0] TABLE_WORD = 32'h2A5A_4001;

  reg          clk;
  reg          rst_n;
  reg          tvalid;
  reg  [ 31:0] tdata;
  reg          tlast;
  reg          enable;
  reg          gtab_req;
  reg          gtab_we;
  reg  [ 12:0] gtab_addr;
  reg  [ 31:0] gtab_wdata;

  wire         tready;
  wire [ 31:0] gtab_rdata;
  wire         smp_valid;
  wire [  1:0] smp_kind;
  wire [ 23:0] smp_data;
  wire [  9:0] smp_ch;
  wire [  2:0] smp_rg;
  wire         rec_valid;
  wire [295:0] rec;
  wire         busy;
  wire [ 15:0] seq_next;
  wire         skip_end;
  wire         evt_valid;
  wire [  7:0] evt_code;
  wire [ 15:0] evt_seq;
  wire [ 31:0] evt_data;

  mbt_ing dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mbt_das_tvalid      (tvalid),
      .mbt_das_tready      (tready),
      .mbt_das_tdata       (tdata),
      .mbt_das_tlast       (tlast),
      .mbt_reg_enable      (enable),
      .mbt_reg_cfg_nch     (11'd16),
      .mbt_reg_cfg_nrg     (4'd1),
      .mbt_reg_gtab_req    (gtab_req),
      .mbt_reg_gtab_we     (gtab_we),
      .mbt_reg_gtab_addr   (gtab_addr),
      .mbt_reg_gtab_wdata  (gtab_wdata),
      .mbt_ing_gtab_rdata  (gtab_rdata),
      .mbt_chk_view_timeout(1'b0),
      .mbt_ing_smp_valid   (smp_valid),
      .mbt_ing_smp_kind    (smp_kind),
      .mbt_ing_smp_data    (smp_data),
      .mbt_ing_smp_ch      (smp_ch),
      .mbt_ing_smp_rg      (smp_rg),
      .mbt_ing_rec_valid   (rec_valid),
      .mbt_ing_rec         (rec),
      .mbt_ing_busy        (busy),
      .mbt_ing_seq_next    (seq_next),
      .mbt_ing_skip_end    (skip_end),
      .mbt_ing_evt_valid   (evt_valid),
      .mbt_ing_evt_code    (evt_code),
      .mbt_ing_evt_seq     (evt_seq),
      .mbt_ing_evt_data    (evt_data)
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
  task automatic fail(input string what);
    errors = errors + 1;
    $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic check_clear(input string when);
    if (rec_valid !== 1'b0 || rec !== 296'd0) fail({"record not cleared ", when});
    if (seq_next !== 16'd0) fail({"sequence number not cleared ", when});
    if (gtab_rdata !== 32'd0) fail({"table read data not cleared ", when});
    if (evt_valid !== 1'b0 || evt_code !== 8'h00 || evt_seq !== 16'd0 || evt_data !== 32'd0)
      fail({"event not cleared ", when});
    if (smp_valid !== 1'b0 || smp_data !== 24'd0 || smp_ch !== 10'd0 || smp_rg !== 3'd0)
      fail({"sample output not cleared ", when});
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic beat(input [31:0] data, input last);
    @(negedge clk);
    tvalid = 1'b1;
    tdata  = data;
    tlast  = last;
  endtask

  task automatic idle(input integer cycles);
    repeat (cycles) begin
      @(negedge clk);
      tvalid   = 1'b0;
      tlast    = 1'b0;
      gtab_req = 1'b0;
      gtab_we  = 1'b0;
    end
  endtask

  function automatic [31:0] view_word(input integer view, input integer position);
    case (position)
      0:       view_word = 32'h0100_0000 + view;
      1:       view_word = 32'h0004_5000 + view;
      2:       view_word = 32'h0000_3000 + view;
      3:       view_word = 32'h00F0_0000;
      default: view_word = 32'h0010_0000 + position * 32'h101;
    endcase
  endfunction

  integer position;

  initial begin
    rst_n      = 1'b0;
    tvalid     = 1'b0;
    tdata      = 32'd0;
    tlast      = 1'b0;
    enable     = 1'b0;
    gtab_req   = 1'b0;
    gtab_we    = 1'b0;
    gtab_addr  = 13'd5;
    gtab_wdata = TABLE_WORD;

    // first reset from a random state
    repeat (3) @(negedge clk);
    check_clear("in reset");
    rst_n = 1'b1;
    #0.5;
    check_clear("after reset");

    // table word written and read back
    @(negedge clk);
    gtab_req = 1'b1;
    gtab_we  = 1'b1;
    @(negedge clk);
    gtab_we = 1'b0;
    idle(3);
    if (gtab_rdata !== TABLE_WORD) fail("table read data");

    // one whole view (its trailer is not its CRC, so the view is flagged)
    enable = 1'b1;
    for (position = 0; position < VIEW_BEATS; position = position + 1) begin
      beat(view_word(1, position), position == VIEW_BEATS - 1);
    end
    idle(1);
    #0.5;
    if (rec_valid !== 1'b1 || rec === 296'd0) fail("no record for the view");
    idle(12);

    // reset in mid-view
    for (position = 0; position < 9; position = position + 1) begin
      beat(view_word(2, position), 1'b0);
    end
    @(negedge clk);
    tvalid = 1'b0;
    rst_n  = 1'b0;
    #0.5;
    check_clear("by a reset in mid-view");
    idle(2);
    check_clear("in reset");
    rst_n = 1'b1;
    #0.5;
    check_clear("in the first cycle after reset");

    if (errors == 0) $display("PASS ing_clear: outputs cleared by reset");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
