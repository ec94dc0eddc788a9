// ============================================================================
// tb_mod.sv : modulation testbench against the reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_mod #(
    parameter ORGAN_WINDOW_ON = 1
);

  localparam REC_W = 296;
  localparam STIM_W = 464;
  localparam MAX_OPS = 4096;
  localparam OP_RESET = 1;
  localparam OP_LOAD = 2;
  localparam OP_RECORD = 3;
  localparam OP_SHADOW = 6;
  localparam WATCHDOG = 500_000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              cfg_load = 1'b0;
  logic [      15:0] ma_ref = '0;
  logic [      15:0] gamma = '0;
  logic [      15:0] p_ref = '0;
  logic [      19:0] organ_start = '0;
  logic [      19:0] organ_width = '0;
  logic [      19:0] organ_ramp = '0;
  logic [      15:0] organ_floor = '0;
  logic              in_valid = 1'b0;
  logic [ REC_W-1:0] in_rec = '0;
  logic [      15:0] record_weight = 16'h8000;
  logic [      15:0] idle_weight = '0;
  logic [      15:0] ecg_weight;
  logic              out_valid;
  logic [ REC_W-1:0] out_rec;

  logic [STIM_W-1:0] stim             [MAX_OPS];
  logic [ REC_W-1:0] expect_rec       [MAX_OPS];
  int                n_ops;
  int                n_exp;
  int                got;
  int                errors;
  int                cycle;

  always #1.5 clk = !clk;

  // The weight is sampled with its record only, so it changes in every other
  // cycle.
  always @(posedge clk) idle_weight <= 16'($urandom);
  assign ecg_weight = in_valid ? record_weight : idle_weight;

  mbt_mod #(
      .ORGAN_WINDOW_ON(ORGAN_WINDOW_ON)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_load       (cfg_load),
      .mbt_reg_shd_ma_ref     (ma_ref),
      .mbt_reg_shd_gamma      (gamma),
      .mbt_reg_shd_p_ref      (p_ref),
      .mbt_reg_shd_organ_start(organ_start),
      .mbt_reg_shd_organ_width(organ_width),
      .mbt_reg_shd_organ_ramp (organ_ramp),
      .mbt_reg_shd_organ_floor(organ_floor),
      .mbt_fit_rec_valid      (in_valid),
      .mbt_fit_rec            (in_rec),
      .mbt_ecg_weight         (ecg_weight),
      .mbt_mod_rec_valid      (out_valid),
      .mbt_mod_rec            (out_rec)
  );

  `include "rec_check.svh"

  initial begin
    string stim_file, exp_file, count_file;
    int fd, gap, op;

    cycle = 0;
    got = 0;
    errors = 0;
    if (!$value$plusargs("stim=%s", stim_file)) stim_file = "stim.hex";
    if (!$value$plusargs("exp=%s", exp_file)) exp_file = "exp.hex";
    if (!$value$plusargs("counts=%s", count_file)) count_file = "counts.txt";
    fd = $fopen(count_file, "r");
    if (fd == 0 || $fscanf(fd, "%d %d", n_ops, n_exp) != 2) begin
      $display("FAIL cannot read %s", count_file);
      $finish;
    end
    $fclose(fd);
    $readmemh(stim_file, stim, 0, n_ops - 1);
    $readmemh(exp_file, expect_rec, 0, n_exp - 1);

    for (int i = 0; i < n_ops; i++) begin
      op  = int'(stim[i][439:436]);
      gap = int'(stim[i][435:420]);
      if (gap > 1) begin
        in_valid <= 1'b0;
        cfg_load <= 1'b0;
        wait_cycles(gap - 1);
      end
      in_valid <= 1'b0;
      cfg_load <= 1'b0;
      case (op)
        OP_RESET: begin
          rst_n <= 1'b0;
          wait_cycles(3);
          rst_n <= 1'b1;
        end
        OP_SHADOW: begin
          ma_ref      <= stim[i][311:296];
          gamma       <= stim[i][327:312];
          p_ref       <= stim[i][343:328];
          organ_start <= stim[i][363:344];
          organ_width <= stim[i][383:364];
          organ_ramp  <= stim[i][403:384];
          organ_floor <= stim[i][419:404];
          @(posedge clk);
        end
        OP_LOAD: begin
          cfg_load <= 1'b1;
          @(posedge clk);
        end
        default: begin
          in_valid      <= 1'b1;
          in_rec        <= stim[i][REC_W-1:0];
          record_weight <= stim[i][455:440];
          @(posedge clk);
        end
      endcase
    end
    in_valid <= 1'b0;
    cfg_load <= 1'b0;
    wait_cycles(50);

    check_record_count();
    if (errors == 0) $display("PASS tb_mod ORGAN_WINDOW_ON=%0d: %0d records", ORGAN_WINDOW_ON, got);
    else $display("FAIL tb_mod: %0d errors", errors);
    $finish;
  end

endmodule
