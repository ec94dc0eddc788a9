// ============================================================================
// mbt_top_gl_tb.v : gate-level reset check from X
// ============================================================================

`timescale 1ns / 1ps

module mbt_top_gl_tb;

  localparam HALF_PERIOD  = 1.5;
  localparam RESET_CYCLES = 16;
  localparam RUN_CYCLES   = 400;

  reg         clk;
  reg         rst_n;
  reg         das_tvalid;
  reg  [31:0] das_tdata;
  reg         das_tlast;
  reg         rb_tvalid;
  reg  [15:0] rb_tdata;
  reg  [15:0] rb_tuser;
  reg         psel;
  reg         penable;
  reg         pwrite;
  reg  [15:0] paddr;
  reg  [31:0] pwdata;
  reg  [ 3:0] pstrb;
  reg  [ 2:0] pprot;
  reg         cmd_tready;

  wire        das_tready;
  wire        rb_tready;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        cmd_tvalid;
  wire [ 7:0] cmd_tdata;
  wire        cmd_tlast;
  wire        irq;
  wire        safe_state;

  // Control outputs
  wire [ 7:0] control;

  assign control = {das_tready, rb_tready, pready, pslverr, cmd_tvalid, cmd_tlast, irq, safe_state};

  mbt_top u_dut (
      .mbt_clk       (clk),
      .mbt_rst_n     (rst_n),
      .mbt_das_tvalid(das_tvalid),
      .mbt_das_tready(das_tready),
      .mbt_das_tdata (das_tdata),
      .mbt_das_tlast (das_tlast),
      .mbt_rb_tvalid (rb_tvalid),
      .mbt_rb_tready (rb_tready),
      .mbt_rb_tdata  (rb_tdata),
      .mbt_rb_tuser  (rb_tuser),
      .mbt_psel      (psel),
      .mbt_penable   (penable),
      .mbt_pwrite    (pwrite),
      .mbt_paddr     (paddr),
      .mbt_pwdata    (pwdata),
      .mbt_pstrb     (pstrb),
      .mbt_pprot     (pprot),
      .mbt_prdata    (prdata),
      .mbt_pready    (pready),
      .mbt_pslverr   (pslverr),
      .mbt_cmd_tvalid(cmd_tvalid),
      .mbt_cmd_tready(cmd_tready),
      .mbt_cmd_tdata (cmd_tdata),
      .mbt_cmd_tlast (cmd_tlast),
      .mbt_irq       (irq),
      .mbt_safe_state(safe_state)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // ==========================================================================
  // Reset from X
  // ==========================================================================
  integer cycle;
  integer errors;

  task check_control;
    input reset_on;
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("ERROR cycle %0d: control outputs %b not known", cycle, control);
        end
      end else if (reset_on && (das_tready || rb_tready || pready || cmd_tvalid || !safe_state)) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("ERROR cycle %0d: control outputs %b not at their reset values", cycle, control);
        end
      end
    end
  endtask

  initial begin
    errors     = 0;
    rst_n      = 1'b0;
    das_tvalid = 1'b0;
    das_tdata  = 32'd0;
    das_tlast  = 1'b0;
    rb_tvalid  = 1'b0;
    rb_tdata   = 16'd0;
    rb_tuser   = 16'd0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = 16'd0;
    pwdata     = 32'd0;
    pstrb      = 4'd0;
    pprot      = 3'd0;
    cmd_tready = 1'b1;

    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_control(1'b1);
    end

    rst_n = 1'b1;
    for (cycle = RESET_CYCLES; cycle < RESET_CYCLES + RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_control(1'b0);
    end

    if (errors == 0) begin
      $display("PASS gl reset: control outputs known for %0d cycles after reset, final %b",
               RUN_CYCLES, control);
    end else begin
      $display("FAIL gl reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
