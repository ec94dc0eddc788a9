// ============================================================================
// tb_ecg.sv : ECG gating unit testbench, file-driven
// ============================================================================

`timescale 1ns / 1ps

module tb_ecg;

  `include "mbt_defs.vh"

  // --------------------------------------------------------------------------
  // Stimulus operations
  // --------------------------------------------------------------------------
  localparam OP_RESET = 0;
  localparam OP_TRIGGER = 1;
  localparam OP_ENABLE = 2;
  localparam OP_STATIC = 3;
  localparam OP_SHADOW = 4;
  localparam OP_LOAD = 5;
  localparam OP_RECORD = 6;
  localparam OP_POP = 7;
  localparam OP_END = 15;

  reg                  clk;
  reg                  rst_n;
  reg                  trigger;
  reg                  ecg_enable;
  reg  [          1:0] mcode;
  reg  [         16:0] tol;
  reg  [         31:0] refract;
  reg  [         31:0] loss;
  reg  [          8:0] lookahead;
  reg  [         23:0] view_period;
  reg                  cfg_load;
  reg                  shd_gate;
  reg  [         15:0] shd_start;
  reg  [         15:0] shd_end;
  reg  [         15:0] shd_ramp;
  reg  [         15:0] shd_floor;
  reg  [         31:0] drv_slope;
  reg                  ang_valid;
  reg  [MBT_REC_W-1:0] ang_rec;
  reg                  fit_valid;

  wire [         15:0] weight;
  wire                 rec_valid;
  wire [         15:0] rec_phase;
  wire [         15:0] rec_weight;
  wire                 rec_gated;
  wire [          1:0] state;
  wire                 set_valid;
  wire [          3:0] hist_count;
  wire [         31:0] last_rr;
  wire [         31:0] mean;
  wire [         31:0] r_count;
  wire                 r_accepted;
  wire                 edge_ignored;
  wire                 suspend;
  wire                 evt_valid;
  wire [          7:0] evt_code;
  wire [         31:0] evt_data;

  mbt_ecg dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_ecg_trigger         (trigger),
      .mbt_reg_cfg_ecg_enable  (ecg_enable),
      .mbt_reg_cfg_ecg_mcode   (mcode),
      .mbt_reg_cfg_ecg_tol     (tol),
      .mbt_reg_cfg_ecg_refract (refract),
      .mbt_reg_cfg_ecg_loss    (loss),
      .mbt_reg_cfg_lookahead   (lookahead),
      .mbt_reg_cfg_view_period (view_period),
      .mbt_reg_cfg_load        (cfg_load),
      .mbt_reg_shd_ecg_gate    (shd_gate),
      .mbt_reg_shd_ecg_start   (shd_start),
      .mbt_reg_shd_ecg_end     (shd_end),
      .mbt_reg_shd_ecg_ramp    (shd_ramp),
      .mbt_reg_shd_ecg_floor   (shd_floor),
      .mbt_reg_drv_ecg_slope   (drv_slope),
      .mbt_ang_rec_valid       (ang_valid),
      .mbt_ang_rec             (ang_rec),
      .mbt_fit_rec_valid       (fit_valid),
      .mbt_ecg_weight          (weight),
      .mbt_ecg_rec_valid       (rec_valid),
      .mbt_ecg_rec_phase       (rec_phase),
      .mbt_ecg_rec_weight      (rec_weight),
      .mbt_ecg_rec_gated       (rec_gated),
      .mbt_ecg_state           (state),
      .mbt_ecg_set_valid       (set_valid),
      .mbt_ecg_hist_count      (hist_count),
      .mbt_ecg_last_rr         (last_rr),
      .mbt_ecg_mean            (mean),
      .mbt_ecg_r_count         (r_count),
      .mbt_ecg_r_accepted      (r_accepted),
      .mbt_ecg_edge_ignored    (edge_ignored),
      .mbt_ecg_suspend         (suspend),
      .mbt_ecg_evt_valid       (evt_valid),
      .mbt_ecg_evt_code        (evt_code),
      .mbt_ecg_evt_data        (evt_data)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  // Each stimulus line holds a cycle, an operation and six values. Inputs are
  // applied at the falling edge of their cycle and sampled at the rising edge
  // that ends it. Outputs are read after the same falling edge, so a register
  // is logged in the cycle in which it holds its value.
  integer        fin;
  integer        fout;
  integer        cycle;
  integer        fields;
  integer        have;
  integer        words;
  string         stim_path;
  string         out_path;
  reg     [31:0] l_cycle;
  reg     [31:0] l_op;
  reg     [31:0] v0;
  reg     [31:0] v1;
  reg     [31:0] v2;
  reg     [31:0] v3;
  reg     [31:0] v4;
  reg     [31:0] v5;
  reg            done;
  reg     [ 1:0] last_state;
  reg            last_set_valid;
  reg     [ 3:0] last_count;
  reg     [31:0] last_last_rr;
  reg     [31:0] last_mean;
  reg     [31:0] last_r_count;
  reg     [15:0] last_head;
  reg            logged_any;

  task automatic read_line;
    fields = $fscanf(fin, "%d %h %h %h %h %h %h %h\n", l_cycle, l_op, v0, v1, v2, v3, v4, v5);
    have = (fields == 8) ? 1 : 0;
  endtask

  task automatic apply;
    case (l_op)
      OP_RESET:   rst_n = v0[0];
      OP_TRIGGER: trigger = v0[0];
      OP_ENABLE:  ecg_enable = v0[0];
      OP_STATIC: begin
        mcode       = v0[1:0];
        tol         = v1[16:0];
        refract     = v2;
        loss        = v3;
        lookahead   = v4[8:0];
        view_period = v5[23:0];
      end
      OP_SHADOW: begin
        shd_gate  = v0[0];
        shd_start = v1[15:0];
        shd_end   = v2[15:0];
        shd_ramp  = v3[15:0];
        shd_floor = v4[15:0];
        drv_slope = v5;
      end
      OP_LOAD: cfg_load = 1'b1;
      OP_RECORD: begin
        // every field but FLAGS.COMMIT is noise to the unit
        for (words = 0; words < (MBT_REC_W + 31) / 32; words = words + 1) begin
          ang_rec[words*32+:32] = $urandom;
        end
        ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT] = v0[0];
        ang_valid = 1'b1;
      end
      OP_POP: fit_valid = 1'b1;
      OP_END: done = 1'b1;
      default: begin
        $display("FAIL stimulus operation %0d in cycle %0d", l_op, l_cycle);
        $finish;
      end
    endcase
  endtask

  initial begin
    rst_n       = 1'b0;
    trigger     = 1'b0;
    ecg_enable  = 1'b0;
    mcode       = 2'd0;
    tol         = 17'd0;
    refract     = 32'd0;
    loss        = 32'd0;
    lookahead   = 9'd1;
    view_period = 24'd1;
    cfg_load    = 1'b0;
    shd_gate    = 1'b0;
    shd_start   = 16'd0;
    shd_end     = 16'd0;
    shd_ramp    = 16'd0;
    shd_floor   = 16'd0;
    drv_slope   = 32'd0;
    ang_valid   = 1'b0;
    ang_rec     = '0;
    fit_valid   = 1'b0;
    done        = 1'b0;
    logged_any  = 1'b0;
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

    read_line();
    cycle = 0;
    while (!done) begin
      @(negedge clk);
      cfg_load  = 1'b0;
      ang_valid = 1'b0;
      fit_valid = 1'b0;
      while (have == 1 && l_cycle == cycle) begin
        apply();
        read_line();
      end
      if (have == 1 && l_cycle < cycle) begin
        $display("FAIL stimulus out of order at cycle %0d", l_cycle);
        $finish;
      end
      if (have == 0 && !done) begin
        $display("FAIL stimulus ends without an end line at cycle %0d", cycle);
        $finish;
      end
      // let an asynchronous reset settle before the outputs are read
      #0.5;

      if (rec_valid) $fwrite(fout, "V %0d %04x %04x %0d\n", cycle, rec_phase, rec_weight, rec_gated);
      if (fit_valid) $fwrite(fout, "W %0d %04x\n", cycle, weight);
      if (!logged_any || weight !== last_head) $fwrite(fout, "H %0d %04x\n", cycle, weight);
      if (evt_valid) $fwrite(fout, "E %0d %02x %08x\n", cycle, evt_code, evt_data);
      if (r_accepted) $fwrite(fout, "P %0d r_accepted\n", cycle);
      if (edge_ignored) $fwrite(fout, "P %0d edge_ignored\n", cycle);
      if (suspend) $fwrite(fout, "P %0d suspend\n", cycle);
      if (!logged_any || state !== last_state || set_valid !== last_set_valid ||
          hist_count !== last_count || last_rr !== last_last_rr || mean !== last_mean ||
          r_count !== last_r_count) begin
        $fwrite(fout, "S %0d %0d %0d %0d %0d %0d %0d\n", cycle, state, set_valid, hist_count,
                last_rr, mean, r_count);
      end
      last_state     = state;
      last_set_valid = set_valid;
      last_count     = hist_count;
      last_last_rr   = last_rr;
      last_mean      = mean;
      last_r_count   = r_count;
      last_head      = weight;
      logged_any     = 1'b1;
      cycle          = cycle + 1;
    end
    $fclose(fin);
    $fclose(fout);
    $display("SIM_DONE %0d cycles", cycle);
    $finish;
  end

endmodule
