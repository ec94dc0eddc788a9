// ============================================================================
// mbt_log_sva.sv : log unit assertions
// ============================================================================

module mbt_log_sva (
    clk,
    rst_n,
    mbt_ing_smp_valid,
    mbt_ing_smp_kind,
    mbt_ing_smp_ch,
    mbt_ing_smp_rg,
    mbt_log_smp_valid,
    mbt_log_smp_kind,
    mbt_log_smp_p,
    mbt_log_smp_ch,
    mbt_log_smp_rg,
    mbt_log_valid_s5,
    mbt_log_kind_s5,
    mbt_log_ln_s5,
    mbt_log_ln0
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_log_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_ing_smp_valid;
  input wire [MBT_KIND_W-1:0] mbt_ing_smp_kind;
  input wire [MBT_CH_W-1:0] mbt_ing_smp_ch;
  input wire [MBT_RG_W-1:0] mbt_ing_smp_rg;
  input wire mbt_log_smp_valid;
  input wire [MBT_KIND_W-1:0] mbt_log_smp_kind;
  input wire [MBT_P_W-1:0] mbt_log_smp_p;
  input wire [MBT_CH_W-1:0] mbt_log_smp_ch;
  input wire [MBT_RG_W-1:0] mbt_log_smp_rg;
  input wire mbt_log_valid_s5;
  input wire [MBT_KIND_W-1:0] mbt_log_kind_s5;
  input wire [MBT_LOG_LN_W-1:0] mbt_log_ln_s5;
  input wire [MBT_LOG_LN_W-1:0] mbt_log_ln0;

  localparam [MBT_LOG_LN_W-1:0] LN_MAX = 25'd17443608;  // L(2^24 - 1), the largest logarithm

  // --------------------------------------------------------------------------
  // Input contract
  // --------------------------------------------------------------------------
  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_smp_valid |-> (mbt_ing_smp_kind == MBT_KIND_I0 || mbt_ing_smp_kind == MBT_KIND_SAMPLE ||
                          mbt_ing_smp_kind == MBT_KIND_CLOSE));

  // --------------------------------------------------------------------------
  // Fixed latency and beat alignment
  // --------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(mbt_log_smp_valid));

  a_every_beat_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_smp_valid |-> ##MBT_LOG_LAT mbt_log_smp_valid);

  a_no_beat_from_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_log_smp_valid |-> $past(
      mbt_ing_smp_valid, MBT_LOG_LAT
  ));

  a_tag_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_log_smp_valid |-> mbt_log_smp_kind == $past(
      mbt_ing_smp_kind, MBT_LOG_LAT
  ) && mbt_log_smp_ch == $past(
      mbt_ing_smp_ch, MBT_LOG_LAT
  ) && mbt_log_smp_rg == $past(
      mbt_ing_smp_rg, MBT_LOG_LAT
  ));

  a_p_zero_off_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_log_smp_valid && mbt_log_smp_kind != MBT_KIND_SAMPLE |-> mbt_log_smp_p == {MBT_P_W{1'b0}});

  // --------------------------------------------------------------------------
  // ln(I0) of the view
  // --------------------------------------------------------------------------
  a_ln0_loaded_by_i0 :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      mbt_log_ln0
  ) |-> $past(
      mbt_log_valid_s5 && mbt_log_kind_s5 == MBT_KIND_I0
  ));

  a_ln0_follows_i0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_log_valid_s5 && mbt_log_kind_s5 == MBT_KIND_I0 |=> mbt_log_ln0 == $past(
      mbt_log_ln_s5
  ));

  a_ln_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_log_valid_s5 |-> mbt_log_ln_s5 <= LN_MAX);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_i0_then_sample :
  cover property (@(posedge clk) mbt_log_valid_s5 && mbt_log_kind_s5 == MBT_KIND_I0 ##1
    mbt_log_valid_s5 && mbt_log_kind_s5 == MBT_KIND_SAMPLE);
  c_saturated :
  cover property (@(posedge clk) mbt_log_smp_valid && mbt_log_smp_p == {MBT_P_W{1'b1}});
  c_clamped :
  cover property (@(posedge clk)
    mbt_log_smp_valid && mbt_log_smp_kind == MBT_KIND_SAMPLE && mbt_log_smp_p == {MBT_P_W{1'b0}});

endmodule

bind mbt_log mbt_log_sva u_log_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .mbt_ing_smp_valid(mbt_ing_smp_valid),
    .mbt_ing_smp_kind (mbt_ing_smp_kind),
    .mbt_ing_smp_ch   (mbt_ing_smp_ch),
    .mbt_ing_smp_rg   (mbt_ing_smp_rg),
    .mbt_log_smp_valid(mbt_log_smp_valid),
    .mbt_log_smp_kind (mbt_log_smp_kind),
    .mbt_log_smp_p    (mbt_log_smp_p),
    .mbt_log_smp_ch   (mbt_log_smp_ch),
    .mbt_log_smp_rg   (mbt_log_smp_rg),
    .mbt_log_valid_s5 (mbt_log_valid_s5),
    .mbt_log_kind_s5  (mbt_log_kind_s5),
    .mbt_log_ln_s5    (mbt_log_ln_s5),
    .mbt_log_ln0      (mbt_log_ln0)
);
