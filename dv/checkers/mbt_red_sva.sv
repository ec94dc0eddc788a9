// ============================================================================
// mbt_red_sva.sv : reduce unit assertions
// ============================================================================

module mbt_red_sva (
    clk,
    rst_n,
    mbt_reg_cfg_nch,
    mbt_reg_cfg_nrg,
    mbt_log_smp_valid,
    mbt_log_smp_kind,
    mbt_log_smp_ch,
    mbt_log_smp_rg,
    mbt_red_valid,
    mbt_red_metric,
    mbt_red_run,
    mbt_red_sum9,
    mbt_red_window,
    mbt_red_maxsum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_red_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  input wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  input wire mbt_log_smp_valid;
  input wire [MBT_KIND_W-1:0] mbt_log_smp_kind;
  input wire [MBT_CH_W-1:0] mbt_log_smp_ch;
  input wire [MBT_RG_W-1:0] mbt_log_smp_rg;
  input wire mbt_red_valid;
  input wire [MBT_P_W-1:0] mbt_red_metric;
  input wire [MBT_RED_RUN_W-1:0] mbt_red_run;
  input wire [MBT_RED_SUM9_W-1:0] mbt_red_sum9;
  input wire [MBT_P_W-1:0] mbt_red_window[0:MBT_RED_WIN-1];
  input wire [MBT_RED_SUM9_W-1:0] mbt_red_maxsum[0:MBT_RED_NGROUPS-1];

  localparam [MBT_RED_SUM9_W-1:0] SUM9_MAX = MBT_RED_WIN * {MBT_P_W{1'b1}};

  wire close_in = mbt_log_smp_valid && (mbt_log_smp_kind == MBT_KIND_CLOSE);
  wire sample_in = mbt_log_smp_valid && (mbt_log_smp_kind == MBT_KIND_SAMPLE);

  function automatic [MBT_RED_SUM9_W-1:0] window_sum(input [MBT_RED_RUN_W-1:0] count);
    window_sum = {MBT_RED_SUM9_W{1'b0}};
    for (int k = 0; k < MBT_RED_WIN; k++) begin
      if (k < count) begin
        window_sum = window_sum + {{(MBT_RED_SUM9_W - MBT_P_W) {1'b0}}, mbt_red_window[k]};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Input contract
  // --------------------------------------------------------------------------
  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_log_smp_valid |-> (mbt_log_smp_kind == MBT_KIND_I0 || mbt_log_smp_kind == MBT_KIND_SAMPLE ||
                          mbt_log_smp_kind == MBT_KIND_CLOSE));

  a_sample_in_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_in |-> {1'b0, mbt_log_smp_ch} < mbt_reg_cfg_nch
      && {1'b0, mbt_log_smp_rg} < mbt_reg_cfg_nrg);

  // --------------------------------------------------------------------------
  // One metric per CLOSE, at the fixed latency
  // --------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(mbt_red_valid));

  a_metric_per_close :
  assert property (@(posedge clk) disable iff (!rst_n) close_in |-> ##MBT_RED_LAT mbt_red_valid);

  a_metric_from_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_red_valid |-> $past(close_in, MBT_RED_LAT));

  a_metric_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(mbt_red_metric) |-> mbt_red_valid);

  // --------------------------------------------------------------------------
  // Boxcar state
  // --------------------------------------------------------------------------
  a_run_range :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_red_run <= MBT_RED_WIN);

  a_sum_is_window :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_red_sum9 == window_sum(mbt_red_run));

  a_maxsum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_red_maxsum[0] <= SUM9_MAX && mbt_red_maxsum[1] <= SUM9_MAX
      && mbt_red_maxsum[2] <= SUM9_MAX && mbt_red_maxsum[3] <= SUM9_MAX
      && mbt_red_maxsum[4] <= SUM9_MAX && mbt_red_maxsum[5] <= SUM9_MAX
      && mbt_red_maxsum[6] <= SUM9_MAX && mbt_red_maxsum[7] <= SUM9_MAX);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_window_full :
  cover property (@(posedge clk) mbt_red_run == MBT_RED_WIN);
  c_close_then_i0 :
  cover property (@(posedge clk)
    close_in ##1 (mbt_log_smp_valid && mbt_log_smp_kind == MBT_KIND_I0));
  c_metric_max :
  cover property (@(posedge clk) mbt_red_valid && mbt_red_metric == {MBT_P_W{1'b1}});

endmodule

bind mbt_red mbt_red_sva u_red_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .mbt_reg_cfg_nch  (mbt_reg_cfg_nch),
    .mbt_reg_cfg_nrg  (mbt_reg_cfg_nrg),
    .mbt_log_smp_valid(mbt_log_smp_valid),
    .mbt_log_smp_kind (mbt_log_smp_kind),
    .mbt_log_smp_ch   (mbt_log_smp_ch),
    .mbt_log_smp_rg   (mbt_log_smp_rg),
    .mbt_red_valid    (mbt_red_valid),
    .mbt_red_metric   (mbt_red_metric),
    .mbt_red_run      (mbt_red_run),
    .mbt_red_sum9     (mbt_red_sum9),
    .mbt_red_window   (mbt_red_window),
    .mbt_red_maxsum   (mbt_red_maxsum)
);
