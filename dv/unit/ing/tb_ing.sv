// ============================================================================
// tb_ing.sv : ingest testbench, file-driven
// ============================================================================

`timescale 1ns / 1ps

module tb_ing;

  // --------------------------------------------------------------------------
  // Clock and stimulus
  // --------------------------------------------------------------------------
  // Every stimulus line holds the inputs of one cycle. They are applied at
  // the falling edge and sampled by the design at the next rising edge. The
  // registered outputs seen after the same falling edge are logged with the
  // cycle number whenever they carry something.
  localparam MAX_CYCLES = 2000000;
  localparam LOG_FROM = 2;

  reg          clk;
  reg          rst_n;
  reg          tvalid;
  reg  [ 31:0] tdata;
  reg          tlast;
  reg          enable;
  reg          timeout;
  reg  [ 10:0] nch;
  reg  [  3:0] nrg;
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
      .mbt_reg_cfg_nch     (nch),
      .mbt_reg_cfg_nrg     (nrg),
      .mbt_reg_gtab_req    (gtab_req),
      .mbt_reg_gtab_we     (gtab_we),
      .mbt_reg_gtab_addr   (gtab_addr),
      .mbt_reg_gtab_wdata  (gtab_wdata),
      .mbt_ing_gtab_rdata  (gtab_rdata),
      .mbt_chk_view_timeout(timeout),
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

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  integer        fin;
  integer        fout;
  integer        cycle;
  integer        fields;
  integer        errors;
  string         stim_path;
  string         out_path;
  reg     [31:0] v_rst;
  reg     [31:0] v_en;
  reg     [31:0] v_to;
  reg     [31:0] v_tv;
  reg     [31:0] v_tl;
  reg     [31:0] v_td;
  reg     [31:0] v_req;
  reg     [31:0] v_we;
  reg     [31:0] v_addr;
  reg     [31:0] v_wdata;
  reg     [31:0] v_nch;
  reg     [31:0] v_nrg;
  reg            last_busy;
  reg     [15:0] last_seq;
  reg     [31:0] last_rdata;
  reg            logged_any;

  initial begin
    rst_n      = 1'b0;
    tvalid     = 1'b0;
    tdata      = 32'd0;
    tlast      = 1'b0;
    enable     = 1'b0;
    timeout    = 1'b0;
    nch        = 11'd16;
    nrg        = 4'd1;
    gtab_req   = 1'b0;
    gtab_we    = 1'b0;
    gtab_addr  = 13'd0;
    gtab_wdata = 32'd0;
    errors     = 0;
    logged_any = 1'b0;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("FAIL missing +stim= or +out=");
      $finish;
    end
    fin  = $fopen(stim_path, "r");
    fout = $fopen(out_path, "w");
    if (fin == 0 || fout == 0) begin
      $display("FAIL cannot open %s or %s", stim_path, out_path);
      $finish;
    end

    cycle = 0;
    while (!$feof(
        fin
    )) begin
      @(negedge clk);
      fields = $fscanf(
          fin,
          "%h %h %h %h %h %h %h %h %h %h %h %h\n",
          v_rst,
          v_en,
          v_to,
          v_tv,
          v_tl,
          v_td,
          v_req,
          v_we,
          v_addr,
          v_wdata,
          v_nch,
          v_nrg
      );
      if (fields != 12) begin
        break;
      end
      rst_n      = v_rst[0];
      enable     = v_en[0];
      timeout    = v_to[0];
      tvalid     = v_tv[0];
      tlast      = v_tl[0];
      tdata      = v_td;
      gtab_req   = v_req[0];
      gtab_we    = v_we[0];
      gtab_addr  = v_addr[12:0];
      gtab_wdata = v_wdata;
      nch        = v_nch[10:0];
      nrg        = v_nrg[3:0];
      // let an asynchronous reset settle before the outputs are read
      #0.5;

      if (tready !== rst_n) begin
        errors = errors + 1;
        if (errors < 10) $display("FAIL cycle %0d: tready %b with rst_n %b", cycle, tready, rst_n);
      end

      if (cycle >= LOG_FROM) begin
        if (smp_valid) begin
          $fwrite(fout, "S %0d %0d %06x %0d %0d\n", cycle, smp_kind, smp_data, smp_ch, smp_rg);
        end
        if (rec_valid) begin
          $fwrite(fout, "R %0d %074x\n", cycle, rec);
        end
        if (evt_valid) begin
          $fwrite(fout, "E %0d %02x %04x %08x\n", cycle, evt_code, evt_seq, evt_data);
        end
        if (skip_end) begin
          $fwrite(fout, "K %0d\n", cycle);
        end
        if (!logged_any || busy !== last_busy) begin
          $fwrite(fout, "B %0d %0d\n", cycle, busy);
        end
        if (!logged_any || seq_next !== last_seq) begin
          $fwrite(fout, "Q %0d %04x\n", cycle, seq_next);
        end
        if (!logged_any || gtab_rdata !== last_rdata) begin
          $fwrite(fout, "G %0d %08x\n", cycle, gtab_rdata);
        end
        last_busy  = busy;
        last_seq   = seq_next;
        last_rdata = gtab_rdata;
        logged_any = 1'b1;
      end

      cycle = cycle + 1;
      if (cycle > MAX_CYCLES) begin
        $display("FAIL watchdog: %0d cycles", cycle);
        $finish;
      end
    end
    $fclose(fin);
    $fclose(fout);
    if (errors == 0) begin
      $display("SIM_DONE %0d cycles", cycle);
    end
    $finish;
  end

endmodule
