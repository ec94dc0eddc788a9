// ============================================================================
// mbt_heat_margin_sva.sv : records covered by the commit heat margin
// ============================================================================

module mbt_heat_margin_sva (
    input logic clk,
    input logic rst_n,
    input logic mbt_ang_valid_s9,
    input logic mbt_chk_rec_valid
);

  // The includes hold every format of the block, most unused here
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"

  // A final setpoint leaving the checker reaches mbt_lim_heat and
  // mbt_chk_heat four cycles later.
  localparam HEAT_VISIBLE = 4;

  logic [HEAT_VISIBLE-1:0] final_pipe;
  int unsigned             pending;
  int unsigned             pending_now;

  assign pending_now = pending + (mbt_ang_valid_s9 ? 1 : 0) -
      (final_pipe[HEAT_VISIBLE-1] ? 1 : 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_pipe <= '0;
      pending    <= 0;
    end else begin
      final_pipe <= {final_pipe[HEAT_VISIBLE-2:0], mbt_chk_rec_valid};
      pending    <= pending_now;
    end
  end

  // Records past s9 whose heat was still missing in the cycle before a
  // possible attach, which is the heat check that allows it
  a_heat_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_valid_s9 |-> pending <= MBT_REG_HEAT_RECORDS);

endmodule

bind mbt_top mbt_heat_margin_sva u_mbt_heat_margin_sva (
    .clk              (mbt_clk),
    .rst_n            (mbt_rst_sync_n),
    .mbt_ang_valid_s9 (u_ang.mbt_ang_valid_s9),
    .mbt_chk_rec_valid(mbt_chk_rec_valid)
);
