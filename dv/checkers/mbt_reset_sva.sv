// ============================================================================
// mbt_reset_sva.sv : reset state of limiter, checker and link registers
// ============================================================================

module mbt_reset_sva #(
    parameter WIDTH = 1
) (
    clk,
    rst_n,
    state
);

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] state;

  // A register with an asynchronous reset holds its reset value from the
  // first edge in reset, so the check starts one edge after reset is seen.
  // Before that the simulator's random initial values are still visible.
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  a_reset_clears :
  assert property (@(posedge clk) (!rst_n && reset_seen) |-> (state == {WIDTH{1'b0}}));

endmodule

// ============================================================================
// Limiter: heat bound pipeline and history
// ============================================================================
bind mbt_lim_bound mbt_reset_sva #(
    .WIDTH($bits(mbt_lim_prod_s4) + $bits(mbt_lim_sum_low_s3) + $bits(mbt_lim_sum_high_s3))
) u_mbt_lim_bound_reset_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .state({mbt_lim_prod_s4, mbt_lim_sum_low_s3, mbt_lim_sum_high_s3})
);

bind mbt_lim_hist mbt_reset_sva #(
    .WIDTH($bits(mbt_lim_ref) + $bits(mbt_lim_ref_low) + $bits(mbt_lim_sum) + $bits(mbt_lim_fsnap))
) u_mbt_lim_hist_reset_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .state({mbt_lim_ref, mbt_lim_ref_low, mbt_lim_sum, mbt_lim_fsnap})
);

// ============================================================================
// Checker: active copies, check pipeline and safe-record window
// ============================================================================
bind mbt_chk mbt_reset_sva #(
    .WIDTH($bits(mbt_chk_act_up) + $bits(mbt_chk_act_down) + $bits(mbt_chk_act_power) +
           $bits(mbt_chk_act_limit) + $bits(mbt_chk_act_budget) + $bits(mbt_chk_act_fallback) +
           $bits(mbt_chk_act_recip))
) u_mbt_chk_active_reset_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .state({
      mbt_chk_act_up,
      mbt_chk_act_down,
      mbt_chk_act_power,
      mbt_chk_act_limit,
      mbt_chk_act_budget,
      mbt_chk_act_fallback,
      mbt_chk_act_recip
    })
);

bind mbt_chk mbt_reset_sva #(
    .WIDTH($bits(mbt_chk_rise_s1) + $bits(mbt_chk_fall_s1) + $bits(mbt_chk_fail_s2) +
           $bits(mbt_chk_fail_s5))
) u_mbt_chk_pipe_reset_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .state({mbt_chk_rise_s1, mbt_chk_fall_s1, mbt_chk_fail_s2, mbt_chk_fail_s5})
);

// The seen flags of the safe-record window are set in reset, since safe
// state is high there, so their inverse is checked
bind mbt_chk mbt_reset_sva #(
    .WIDTH(4)
) u_mbt_chk_seen_reset_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .state(~{mbt_chk_seen_d1, mbt_chk_seen_d2, mbt_chk_seen_d3, mbt_chk_seen})
);

// ============================================================================
// Link: frame on the link
// ============================================================================
bind mbt_glk mbt_reset_sva #(
    .WIDTH($bits(mbt_glk_next_new_slot) + $bits(mbt_glk_tx_slot) + $bits(mbt_glk_tx_resend))
) u_mbt_glk_frame_reset_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .state({mbt_glk_next_new_slot, mbt_glk_tx_slot, mbt_glk_tx_resend})
);
