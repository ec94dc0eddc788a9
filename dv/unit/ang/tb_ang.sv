// ============================================================================
// tb_ang.sv : angle unit testbench against the reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_ang;

  localparam REC_W = 296;
  localparam STIM_W = 384;
  localparam MAX_OPS = 65536;
  localparam FLAGS_LSB = 280;
  localparam FLG_COMMIT = 9;
  localparam OP_RESET = 1;
  localparam OP_LOAD = 2;
  localparam OP_RECORD = 3;
  localparam CTRL_ARM = 1;
  localparam CTRL_CANCEL = 2;
  localparam CTRL_STICKY_ON = 3;
  localparam CTRL_STICKY_OFF = 4;
  localparam WATCHDOG = 2_000_000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              cfg_load = 1'b0;
  logic [      12:0] nviews = 13'd1200;
  logic [       8:0] lookahead = 9'd1;
  logic [      31:0] nom_incr = 32'd0;
  logic              armed = 1'b0;
  logic              slot;
  logic              attached;
  logic              in_valid = 1'b0;
  logic [ REC_W-1:0] in_rec = '0;
  logic              out_valid;
  logic [ REC_W-1:0] out_rec;

  logic [STIM_W-1:0] stim              [MAX_OPS];
  logic [ REC_W-1:0] expect_rec        [MAX_OPS];
  int                n_ops;
  int                n_exp;
  int                n_attach;
  int                got;
  int                errors;
  int                attach_seen;
  int                cycle;
  bit                sticky;
  bit                attached_q;
  bit                done;

  always #1.5 clk = !clk;

  mbt_ang dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_load       (cfg_load),
      .mbt_reg_cfg_nviews     (nviews),
      .mbt_reg_cfg_lookahead  (lookahead),
      .mbt_reg_drv_nom_incr   (nom_incr),
      .mbt_reg_commit_armed   (armed),
      .mbt_ang_commit_slot    (slot),
      .mbt_ing_rec_valid      (in_valid),
      .mbt_ing_rec            (in_rec),
      .mbt_ang_rec_valid      (out_valid),
      .mbt_ang_rec            (out_rec)
  );

  `include "rec_check.svh"

  // --------------------------------------------------------------------------
  // Register unit stand-in for the commit handshake
  // --------------------------------------------------------------------------
  assign attached = slot && armed;

  always @(posedge clk) begin
    attached_q <= attached && rst_n;
    if (attached && rst_n) begin
      attach_seen <= attach_seen + 1;
      if (!sticky) armed <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Commit flag of every output record
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (out_rec[FLAGS_LSB+FLG_COMMIT] !== attached_q) begin
        $display("FAIL record %0d commit flag %0b without matching attach pulse", got,
                 out_rec[FLAGS_LSB+FLG_COMMIT]);
        errors <= errors + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  initial begin
    string stim_file;
    string exp_file;
    string count_file;
    int    fd;
    int    gap;
    int    op;
    int    ctrl;

    cycle = 0;
    got = 0;
    errors = 0;
    attach_seen = 0;
    sticky = 1'b0;
    if (!$value$plusargs("stim=%s", stim_file)) stim_file = "stim.hex";
    if (!$value$plusargs("exp=%s", exp_file)) exp_file = "exp.hex";
    if (!$value$plusargs("counts=%s", count_file)) count_file = "counts.txt";
    fd = $fopen(count_file, "r");
    if (fd == 0 || $fscanf(fd, "%d %d %d", n_ops, n_exp, n_attach) != 3) begin
      $display("FAIL cannot read %s", count_file);
      $finish;
    end
    $fclose(fd);
    $readmemh(stim_file, stim, 0, n_ops - 1);
    $readmemh(exp_file, expect_rec, 0, n_exp - 1);

    for (int i = 0; i < n_ops; i++) begin
      op   = int'(stim[i][371:368]);
      gap  = int'(stim[i][367:352]);
      ctrl = int'(stim[i][351:344]);
      wait_cycles(gap - 1);
      case (op)
        OP_RESET: begin
          rst_n <= 1'b0;
          armed <= 1'b0;
          sticky = 1'b0;
          wait_cycles(3);
          rst_n <= 1'b1;
        end
        OP_LOAD: begin
          lookahead <= stim[i][304:296];
          nom_incr  <= stim[i][343:312];
          cfg_load  <= 1'b1;
          @(posedge clk);
          cfg_load <= 1'b0;
        end
        default: begin
          in_valid <= 1'b1;
          in_rec   <= stim[i][REC_W-1:0];
          case (ctrl)
            CTRL_ARM:    armed <= 1'b1;
            CTRL_CANCEL: armed <= 1'b0;
            CTRL_STICKY_ON: begin
              sticky = 1'b1;
              armed <= 1'b1;
            end
            CTRL_STICKY_OFF: begin
              sticky = 1'b0;
              armed <= 1'b0;
            end
            default:     ;
          endcase
          @(posedge clk);
          in_valid <= 1'b0;
        end
      endcase
    end
    wait_cycles(50);

    check_record_count();
    if (attach_seen != n_attach) begin
      $display("FAIL %0d commit attachments, %0d expected", attach_seen, n_attach);
      errors++;
    end
    if (errors == 0) $display("PASS tb_ang: %0d records, %0d commits", got, attach_seen);
    else $display("FAIL tb_ang: %0d errors", errors);
    $finish;
  end

endmodule
