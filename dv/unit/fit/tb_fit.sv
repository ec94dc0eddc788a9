// ============================================================================
// tb_fit.sv : fit unit testbench, stimulus file in, event log out
// ============================================================================

`timescale 1ns / 1ps

module tb_fit;

  parameter OPPOSITE_ON = 1;
  parameter RING_DEPTH = 4096;
  parameter RING_AW = 12;

  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"

  localparam WATCHDOG = 4_000_000;

  // ==========================================================================
  // Clock, reset and stimulus nets
  // ==========================================================================
  reg                        clk;
  reg                        rst_n;
  reg                        ref_rst_n;
  reg                        cfg_load;
  reg  [MBT_LOOKAHEAD_W-1:0] lookahead;
  reg  [               31:0] det_floor;
  reg  [   MBT_WINDOW_W-1:0] window;
  reg  [        MBT_P_W-1:0] shd_p_ref;
  reg  [      MBT_Q15_W-1:0] shd_blend;
  reg  [      MBT_Q15_W-1:0] shd_opp_weight;
  reg                        in_valid;
  reg  [      MBT_REC_W-1:0] in_rec;
  wire                       out_valid;
  wire [      MBT_REC_W-1:0] out_rec;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  mbt_fit #(
      .OPPOSITE_ON(OPPOSITE_ON),
      .RING_DEPTH (RING_DEPTH),
      .RING_AW    (RING_AW)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mbt_reg_cfg_load         (cfg_load),
      .mbt_reg_cfg_lookahead    (lookahead),
      .mbt_reg_cfg_fit_det_floor(det_floor),
      .mbt_reg_drv_window       (window),
      .mbt_reg_shd_p_ref        (shd_p_ref),
      .mbt_reg_shd_blend        (shd_blend),
      .mbt_reg_shd_opp_weight   (shd_opp_weight),
      .mbt_join_rec_valid       (in_valid),
      .mbt_join_rec             (in_rec),
      .mbt_fit_rec_valid        (out_valid),
      .mbt_fit_rec              (out_rec)
  );

  // ==========================================================================
  // Second sin and cos
  // ==========================================================================
  // A second instance, never reset in mid-run, logs the sin and cos of every
  // input angle, which must match the quarter-wave table of the model.
  wire               ref_valid;
  wire signed [15:0] ref_sin;
  wire signed [15:0] ref_cos;
  reg         [19:0] ref_angle_q[$];

  mbt_sincos u_ref_sincos (
      .clk                     (clk),
      .rst_n                   (ref_rst_n),
      .mbt_ang_sincos_in_valid (in_valid),
      .mbt_ang_sincos_in_angle (in_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W]),
      .mbt_ang_sincos_out_valid(ref_valid),
      .mbt_ang_sincos_out_sin2 (ref_sin),
      .mbt_ang_sincos_out_cos2 (ref_cos)
  );

  // ==========================================================================
  // Log
  // ==========================================================================
  integer log_fd;
  integer stim_fd;
  longint cycle;
  integer errors;
  longint in_cycle_q[$];
  reg [MBT_REC_W-1:0] in_rec_q[$];
  reg [15:0] sum_seq_q[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (in_valid && rst_n) begin
      ref_angle_q.push_back(in_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W]);
    end
    if (ref_valid) begin
      $fdisplay(log_fd, "TRIG %0d %0d %0d", ref_angle_q[0], ref_cos, ref_sin);
      void'(ref_angle_q.pop_front());
    end
  end

  // sums of every record, probed inside the unit
  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      sum_seq_q.push_back(in_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]);
    end
    if (rst_n && u_dut.u_sums.mbt_fit_sum_valid) begin
      $fdisplay(log_fd, "SUM %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", sum_seq_q[0],
                u_dut.u_sums.mbt_fit_sum_n, u_dut.u_sums.mbt_fit_sum_c, u_dut.u_sums.mbt_fit_sum_s,
                u_dut.u_sums.mbt_fit_sum_cc, u_dut.u_sums.mbt_fit_sum_ss,
                u_dut.u_sums.mbt_fit_sum_cs, u_dut.u_sums.mbt_fit_sum_p,
                u_dut.u_sums.mbt_fit_sum_pc, u_dut.u_sums.mbt_fit_sum_ps);
      void'(sum_seq_q.pop_front());
    end
  end

  // fit value of every record, probed inside the unit
  reg [15:0] fit_seq_q[$];

  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      fit_seq_q.push_back(in_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]);
    end
    if (rst_n && u_dut.mbt_fit_solve_valid) begin
      $fdisplay(log_fd, "FITP %0d %0d %0d", fit_seq_q[0], u_dut.mbt_fit_solve_p,
                u_dut.mbt_fit_solve_det_ok);
      void'(fit_seq_q.pop_front());
    end
  end

  // opposite value of every record, probed inside the unit
  reg [15:0] opp_seq_q[$];

  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      opp_seq_q.push_back(in_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]);
    end
    if (rst_n && u_dut.mbt_fit_side_push) begin
      $fdisplay(log_fd, "OPPV %0d %0d %0d", opp_seq_q[0], u_dut.mbt_fit_opp_ok,
                u_dut.mbt_fit_opp_metric);
      void'(opp_seq_q.pop_front());
    end
  end

  // output records: latency, untouched fields
  reg [MBT_REC_W-1:0] keep_mask;

  initial begin
    keep_mask = {MBT_REC_W{1'b1}};
    keep_mask[MBT_REC_PPRED_LSB+:MBT_P_W] = {MBT_P_W{1'b0}};
    keep_mask[MBT_REC_FLAGS_LSB+MBT_FLG_REF_ONLY] = 1'b0;
    keep_mask[MBT_REC_FLAGS_LSB+MBT_FLG_OPP_USED] = 1'b0;
    keep_mask[MBT_REC_FLAGS_LSB+MBT_FLG_FIT_USED] = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      in_cycle_q.push_back(cycle);
      in_rec_q.push_back(in_rec);
    end
    if (rst_n && out_valid) begin
      if (in_rec_q.size() == 0) begin
        $display("FAIL output record with no input");
        errors = errors + 1;
      end else begin
        if (cycle - in_cycle_q[0] != MBT_FIT_LAT) begin
          $display("FAIL latency %0d, expected %0d", cycle - in_cycle_q[0], MBT_FIT_LAT);
          errors = errors + 1;
        end
        if ((out_rec & keep_mask) != (in_rec_q[0] & keep_mask)) begin
          $display("FAIL seq %0d: fields other than PPRED and the fit flags changed",
                   in_rec_q[0][MBT_REC_SEQ_LSB+:MBT_SEQ_W]);
          errors = errors + 1;
        end
        void'(in_cycle_q.pop_front());
        void'(in_rec_q.pop_front());
      end
      $fdisplay(log_fd, "OUT %0d %0d %0d %0d", cycle, out_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W],
                out_rec[MBT_REC_PPRED_LSB+:MBT_P_W], out_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W]);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  string stim_name;
  string log_name;
  string command;
  integer code;
  integer value[0:9];
  integer gap;
  integer i;

  task automatic idle(input integer count);
    integer n;
    for (n = 0; n < count; n = n + 1) begin
      @(posedge clk);
      #0.1;
      in_valid = 1'b0;
      cfg_load = 1'b0;
    end
  endtask

  // Fields the unit passes through get random contents.
  task automatic fill_record(input integer seq, input integer angle, input integer metric,
                             input integer flags, input integer psin, input integer pcos);
    for (i = 0; i < MBT_REC_W; i = i + 32) begin
      in_rec[i+:32] = $urandom;
    end
    in_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]     = seq[15:0];
    in_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W] = angle[19:0];
    in_rec[MBT_REC_METRIC_LSB+:MBT_P_W]    = metric[15:0];
    in_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W] = flags[15:0];
    in_rec[MBT_REC_PSIN_LSB+:MBT_TRIG_W]   = psin[15:0];
    in_rec[MBT_REC_PCOS_LSB+:MBT_TRIG_W]   = pcos[15:0];
    in_rec[MBT_REC_PPRED_LSB+:MBT_P_W]     = 16'h0000;
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("stim=%s", stim_name)) stim_name = "stim.txt";
    if (!$value$plusargs("log=%s", log_name)) log_name = "sim.log";
    stim_fd = $fopen(stim_name, "r");
    log_fd  = $fopen(log_name, "w");
    if (stim_fd == 0 || log_fd == 0) begin
      $display("FAIL cannot open %s or %s", stim_name, log_name);
      $finish;
    end
    rst_n     = 1'b0;
    ref_rst_n = 1'b0;
    cfg_load  = 1'b0;
    in_valid  = 1'b0;
    in_rec    = {MBT_REC_W{1'b0}};
    lookahead = 9'd1;
    det_floor = 32'd0;
    window    = 12'd0;
    shd_p_ref = 16'd0;
    shd_blend = 16'd0;
    shd_opp_weight = 16'd0;
    repeat (4) @(posedge clk);
    #0.1;
    rst_n     = 1'b1;
    ref_rst_n = 1'b1;
    $fdisplay(log_fd, "RESET %0d", cycle);

    while (!$feof(
        stim_fd
    )) begin
      code = $fscanf(stim_fd, "%s", command);
      if (code != 1) break;
      if (command == "cfg") begin
        // cfg window lookahead floor
        code = $fscanf(stim_fd, "%d %d %d", value[0], value[1], value[2]);
        window    = value[0][11:0];
        lookahead = value[1][8:0];
        det_floor = value[2];
        $fdisplay(log_fd, "CFG %0d %0d %0d", value[0], value[1], value[2]);
      end else if (command == "shadow") begin
        // shadow p_ref blend opp_weight
        code = $fscanf(stim_fd, "%d %d %d", value[0], value[1], value[2]);
        shd_p_ref = value[0][15:0];
        shd_blend = value[1][15:0];
        shd_opp_weight = value[2][15:0];
        $fdisplay(log_fd, "SHADOW %0d %0d %0d", value[0], value[1], value[2]);
      end else if (command == "load") begin
        // load: pulse alone, then idle one cycle
        cfg_load = 1'b1;
        $fdisplay(log_fd, "LOAD %0d", cycle);
        idle(1);
      end else if (command == "rec") begin
        // rec seq angle metric flags psin pcos gap with_load
        code = $fscanf(
            stim_fd,
            "%d %d %d %d %d %d %d %d",
            value[0],
            value[1],
            value[2],
            value[3],
            value[4],
            value[5],
            value[6],
            value[7]
        );
        fill_record(value[0], value[1], value[2], value[3], value[4], value[5]);
        in_valid = 1'b1;
        if (value[7] != 0) begin
          cfg_load = 1'b1;
          $fdisplay(log_fd, "LOAD %0d", cycle);
        end
        $fdisplay(log_fd, "IN %0d %0d %0d %0d %0d %0d %0d", cycle, value[0], value[1], value[2],
                  value[3], value[4], value[5]);
        idle(value[6]);
      end else if (command == "idle") begin
        code = $fscanf(stim_fd, "%d", value[0]);
        idle(value[0]);
      end else if (command == "reset") begin
        // reset asserted between clock edges, in mid-traffic
        code = $fscanf(stim_fd, "%d", value[0]);
        #0.7;
        rst_n = 1'b0;
        $fdisplay(log_fd, "RESET %0d", cycle);
        repeat (value[0]) @(posedge clk);
        #0.1;
        rst_n = 1'b1;
      end else begin
        $display("FAIL unknown stimulus command %s", command);
        errors = errors + 1;
      end
    end

    idle(MBT_FIT_LAT + 8);
    if (in_rec_q.size() != 0) begin
      $display("FAIL %0d records never left the unit", in_rec_q.size());
      errors = errors + 1;
    end
    $fdisplay(log_fd, "END %0d", cycle);
    $fclose(log_fd);
    $display("SIM %0d cycles, %0d errors", cycle, errors);
    $finish;
  end

  // records cut by a reset never come out
  always @(negedge rst_n) begin
    in_cycle_q.delete();
    in_rec_q.delete();
    sum_seq_q.delete();
    fit_seq_q.delete();
    opp_seq_q.delete();
  end

  initial begin
    #(WATCHDOG * 3);
    $display("FAIL watchdog: %0d cycles without finishing", WATCHDOG);
    $finish;
  end

endmodule
