// ============================================================================
// mbt_red.v : row-group sums, boxcar maximum and view metric
// ============================================================================

module mbt_red (
    clk,
    rst_n,
    mbt_reg_cfg_nch,
    mbt_reg_cfg_nrg,
    mbt_reg_cfg_helical,
    mbt_reg_cfg_lead_last,
    mbt_log_smp_valid,
    mbt_log_smp_kind,
    mbt_log_smp_p,
    mbt_log_smp_ch,
    mbt_log_smp_rg,
    mbt_red_valid,
    mbt_red_metric
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_red_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // Row-group boundaries come from the row group of each beat, so NCH and
  // the channel are left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  input wire mbt_reg_cfg_helical;
  input wire mbt_reg_cfg_lead_last;
  input wire mbt_log_smp_valid;
  input wire [MBT_KIND_W-1:0] mbt_log_smp_kind;
  input wire [MBT_P_W-1:0] mbt_log_smp_p;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [9:0] mbt_log_smp_ch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MBT_RED_RG_W-1:0] mbt_log_smp_rg;
  output reg mbt_red_valid;
  output reg [MBT_P_W-1:0] mbt_red_metric;

  localparam [MBT_RED_RUN_W-1:0] RUN_FULL = MBT_RED_WIN;
  localparam [MBT_RED_SUM9_W-1:0] SUM9_ROUND = MBT_RED_ROUND;
  localparam [MBT_RED_RECIP_W-1:0] RECIP = MBT_RED_RECIP;
  localparam [MBT_RED_HALF_W-1:0] RECIP_HI = RECIP[MBT_RED_RECIP_W-1:MBT_RED_HALF_W];
  localparam [MBT_RED_HALF_W-1:0] RECIP_LO = RECIP[MBT_RED_HALF_W-1:0];
  localparam PART_W = 2 * MBT_RED_HALF_W;

  integer                    g;
  integer                    k;

  // ==========================================================================
  // s1: input
  // ==========================================================================
  reg                        mbt_red_valid_s1;
  reg     [  MBT_KIND_W-1:0] mbt_red_kind_s1;
  reg     [     MBT_P_W-1:0] mbt_red_p_s1;
  reg     [MBT_RED_RG_W-1:0] mbt_red_rg_s1;
  wire                       mbt_red_i0_s1;
  wire                       mbt_red_smp_s1;
  wire                       mbt_red_close_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_red_valid_s1 <= 1'b0;
      mbt_red_kind_s1  <= MBT_KIND_SAMPLE;
      mbt_red_p_s1     <= {MBT_P_W{1'b0}};
      mbt_red_rg_s1    <= {MBT_RED_RG_W{1'b0}};
    end else begin
      mbt_red_valid_s1 <= mbt_log_smp_valid;
      mbt_red_kind_s1  <= mbt_log_smp_kind;
      mbt_red_p_s1     <= mbt_log_smp_p;
      mbt_red_rg_s1    <= mbt_log_smp_rg;
    end
  end

  assign mbt_red_i0_s1    = mbt_red_valid_s1 && (mbt_red_kind_s1 == MBT_KIND_I0);
  assign mbt_red_smp_s1   = mbt_red_valid_s1 && (mbt_red_kind_s1 == MBT_KIND_SAMPLE);
  assign mbt_red_close_s1 = mbt_red_valid_s1 && (mbt_red_kind_s1 == MBT_KIND_CLOSE);

  // ==========================================================================
  // s2: run, window and running sum
  // ==========================================================================
  reg  [ MBT_RED_RUN_W-1:0] mbt_red_run;
  reg  [  MBT_RED_RG_W-1:0] mbt_red_prev_rg;
  reg  [       MBT_P_W-1:0] mbt_red_window       [0:MBT_RED_WIN-1];
  reg  [MBT_RED_SUM9_W-1:0] mbt_red_sum9;
  wire                      mbt_red_new_run_s1;
  wire [       MBT_P_W-1:0] mbt_red_leaving_s1;
  wire [MBT_RED_SUM9_W-1:0] mbt_red_sum9_next_s1;

  reg                       mbt_red_i0_s2;
  reg                       mbt_red_smp_s2;
  reg                       mbt_red_close_s2;
  reg                       mbt_red_full_s2;
  reg  [       MBT_P_W-1:0] mbt_red_p_s2;
  reg  [  MBT_RED_RG_W-1:0] mbt_red_rg_s2;

  assign mbt_red_new_run_s1 = (mbt_red_run == {MBT_RED_RUN_W{1'b0}}) ||
      (mbt_red_rg_s1 != mbt_red_prev_rg);
  assign mbt_red_leaving_s1 = (mbt_red_run == RUN_FULL) ?
      mbt_red_window[MBT_RED_WIN-1] : {MBT_P_W{1'b0}};
  assign mbt_red_sum9_next_s1 = mbt_red_new_run_s1 ?
      {{(MBT_RED_SUM9_W - MBT_P_W) {1'b0}}, mbt_red_p_s1} :
      mbt_red_sum9 + {{(MBT_RED_SUM9_W - MBT_P_W) {1'b0}}, mbt_red_p_s1} -
      {{(MBT_RED_SUM9_W - MBT_P_W) {1'b0}}, mbt_red_leaving_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_red_run     <= {MBT_RED_RUN_W{1'b0}};
      mbt_red_prev_rg <= {MBT_RED_RG_W{1'b0}};
      mbt_red_sum9    <= {MBT_RED_SUM9_W{1'b0}};
      for (k = 0; k < MBT_RED_WIN; k = k + 1) begin
        mbt_red_window[k] <= {MBT_P_W{1'b0}};
      end
    end else if (mbt_red_i0_s1) begin
      mbt_red_run     <= {MBT_RED_RUN_W{1'b0}};
      mbt_red_prev_rg <= {MBT_RED_RG_W{1'b0}};
      mbt_red_sum9    <= {MBT_RED_SUM9_W{1'b0}};
      for (k = 0; k < MBT_RED_WIN; k = k + 1) begin
        mbt_red_window[k] <= {MBT_P_W{1'b0}};
      end
    end else if (mbt_red_smp_s1) begin
      if (mbt_red_new_run_s1) begin
        mbt_red_run <= {{(MBT_RED_RUN_W - 1) {1'b0}}, 1'b1};
      end else if (mbt_red_run != RUN_FULL) begin
        mbt_red_run <= mbt_red_run + 1'b1;
      end
      mbt_red_prev_rg   <= mbt_red_rg_s1;
      mbt_red_sum9      <= mbt_red_sum9_next_s1;
      mbt_red_window[0] <= mbt_red_p_s1;
      for (k = 1; k < MBT_RED_WIN; k = k + 1) begin
        mbt_red_window[k] <= mbt_red_window[k-1];
      end
    end
  end

  // The window is full after this sample when the run was already 8 or 9
  // long and continues.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_red_i0_s2    <= 1'b0;
      mbt_red_smp_s2   <= 1'b0;
      mbt_red_close_s2 <= 1'b0;
      mbt_red_full_s2  <= 1'b0;
      mbt_red_p_s2     <= {MBT_P_W{1'b0}};
      mbt_red_rg_s2    <= {MBT_RED_RG_W{1'b0}};
    end else begin
      mbt_red_i0_s2    <= mbt_red_i0_s1;
      mbt_red_smp_s2   <= mbt_red_smp_s1;
      mbt_red_close_s2 <= mbt_red_close_s1;
      mbt_red_full_s2  <= !mbt_red_new_run_s1 && (mbt_red_run >= RUN_FULL - 1'b1);
      mbt_red_p_s2     <= mbt_red_p_s1;
      mbt_red_rg_s2    <= mbt_red_rg_s1;
    end
  end

  // ==========================================================================
  // s3: row-group maxima and sums
  // ==========================================================================
  reg [ MBT_RED_SUM9_W-1:0] mbt_red_maxsum[0:MBT_RED_NGROUPS-1];
  reg [MBT_RED_RGSUM_W-1:0] mbt_red_rgsum [0:MBT_RED_NGROUPS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < MBT_RED_NGROUPS; g = g + 1) begin
        mbt_red_maxsum[g] <= {MBT_RED_SUM9_W{1'b0}};
        mbt_red_rgsum[g]  <= {MBT_RED_RGSUM_W{1'b0}};
      end
    end else if (mbt_red_i0_s2) begin
      for (g = 0; g < MBT_RED_NGROUPS; g = g + 1) begin
        mbt_red_maxsum[g] <= {MBT_RED_SUM9_W{1'b0}};
        mbt_red_rgsum[g]  <= {MBT_RED_RGSUM_W{1'b0}};
      end
    end else if (mbt_red_smp_s2) begin
      for (g = 0; g < MBT_RED_NGROUPS; g = g + 1) begin
        if (mbt_red_rg_s2 == g[MBT_RED_RG_W-1:0]) begin
          mbt_red_rgsum[g] <= mbt_red_rgsum[g] +
              {{(MBT_RED_RGSUM_W - MBT_P_W) {1'b0}}, mbt_red_p_s2};
          if (mbt_red_full_s2 && (mbt_red_sum9 > mbt_red_maxsum[g])) begin
            mbt_red_maxsum[g] <= mbt_red_sum9;
          end
        end
      end
    end
  end

  // ==========================================================================
  // s3: first level of the maximum on CLOSE
  // ==========================================================================
  // A CLOSE in s2 follows the last sample by at least one cycle, so the
  // maxima read here already hold that sample.
  localparam NPAIRS = MBT_RED_NGROUPS / 2;

  reg                       mbt_red_close_s3;
  reg                       mbt_red_helical_s3;
  reg  [MBT_RED_SUM9_W-1:0] mbt_red_pair_s3    [0:NPAIRS-1];
  reg  [MBT_RED_SUM9_W-1:0] mbt_red_lead_s3;
  wire [  MBT_RED_RG_W-1:0] mbt_red_lead_rg;
  // Only the low three bits of NRG - 1 select a row group
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     MBT_NRG_W-1:0] mbt_red_nrg_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_red_nrg_last = mbt_reg_cfg_nrg - 1'b1;
  assign mbt_red_lead_rg  = mbt_reg_cfg_lead_last ?
      mbt_red_nrg_last[MBT_RED_RG_W-1:0] : {MBT_RED_RG_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_red_close_s3 <= 1'b0;
    end else begin
      mbt_red_close_s3 <= mbt_red_close_s2;
    end
  end

  always @(posedge clk) begin
    mbt_red_helical_s3 <= mbt_reg_cfg_helical;
    mbt_red_lead_s3    <= mbt_red_maxsum[mbt_red_lead_rg];
    for (g = 0; g < NPAIRS; g = g + 1) begin
      mbt_red_pair_s3[g] <= (mbt_red_maxsum[2*g+1] > mbt_red_maxsum[2*g]) ?
          mbt_red_maxsum[2*g+1] : mbt_red_maxsum[2*g];
    end
  end

  // ==========================================================================
  // s4: selected sum
  // ==========================================================================
  reg                       mbt_red_close_s4;
  reg  [MBT_RED_SUM9_W-1:0] mbt_red_smax_s4;
  wire [MBT_RED_SUM9_W-1:0] mbt_red_quad_lo_s3;
  wire [MBT_RED_SUM9_W-1:0] mbt_red_quad_hi_s3;
  wire [MBT_RED_SUM9_W-1:0] mbt_red_all_s3;

  assign mbt_red_quad_lo_s3 = (mbt_red_pair_s3[1] > mbt_red_pair_s3[0]) ?
      mbt_red_pair_s3[1] : mbt_red_pair_s3[0];
  assign mbt_red_quad_hi_s3 = (mbt_red_pair_s3[3] > mbt_red_pair_s3[2]) ?
      mbt_red_pair_s3[3] : mbt_red_pair_s3[2];
  assign mbt_red_all_s3 = (mbt_red_quad_hi_s3 > mbt_red_quad_lo_s3) ?
      mbt_red_quad_hi_s3 : mbt_red_quad_lo_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_red_close_s4 <= 1'b0;
    end else begin
      mbt_red_close_s4 <= mbt_red_close_s3;
    end
  end

  always @(posedge clk) begin
    mbt_red_smax_s4 <= (mbt_red_helical_s3 ? mbt_red_lead_s3 : mbt_red_all_s3) + SUM9_ROUND;
  end

  // ==========================================================================
  // s5: partial products of the reciprocal
  // ==========================================================================
  // (Smax + 4) x 932068 is split into four 10 x 10 products to stay inside
  // one multiplier per stage.
  reg                       mbt_red_close_s5;
  reg  [        PART_W-1:0] mbt_red_hh_s5;
  reg  [        PART_W-1:0] mbt_red_hl_s5;
  reg  [        PART_W-1:0] mbt_red_lh_s5;
  reg  [        PART_W-1:0] mbt_red_ll_s5;
  wire [MBT_RED_HALF_W-1:0] mbt_red_x_hi_s4;
  wire [MBT_RED_HALF_W-1:0] mbt_red_x_lo_s4;

  assign mbt_red_x_hi_s4 = mbt_red_smax_s4[MBT_RED_SUM9_W-1:MBT_RED_HALF_W];
  assign mbt_red_x_lo_s4 = mbt_red_smax_s4[MBT_RED_HALF_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_red_close_s5 <= 1'b0;
    end else begin
      mbt_red_close_s5 <= mbt_red_close_s4;
    end
  end

  always @(posedge clk) begin
    mbt_red_hh_s5 <= {{MBT_RED_HALF_W{1'b0}}, mbt_red_x_hi_s4} * {{MBT_RED_HALF_W{1'b0}}, RECIP_HI};
    mbt_red_hl_s5 <= {{MBT_RED_HALF_W{1'b0}}, mbt_red_x_hi_s4} * {{MBT_RED_HALF_W{1'b0}}, RECIP_LO};
    mbt_red_lh_s5 <= {{MBT_RED_HALF_W{1'b0}}, mbt_red_x_lo_s4} * {{MBT_RED_HALF_W{1'b0}}, RECIP_HI};
    mbt_red_ll_s5 <= {{MBT_RED_HALF_W{1'b0}}, mbt_red_x_lo_s4} * {{MBT_RED_HALF_W{1'b0}}, RECIP_LO};
  end

  // ==========================================================================
  // s6: metric
  // ==========================================================================
  // The product is below 2^40 and its top bits above the mean are zero,
  // because the mean of nine Q4.12 values fits 16 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_RED_PROD_W-1:0] mbt_red_prod_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_red_prod_s5 = {mbt_red_hh_s5, {PART_W{1'b0}}} +
      {{(MBT_RED_HALF_W) {1'b0}}, mbt_red_hl_s5, {MBT_RED_HALF_W{1'b0}}} +
      {{(MBT_RED_HALF_W) {1'b0}}, mbt_red_lh_s5, {MBT_RED_HALF_W{1'b0}}} +
      {{PART_W{1'b0}}, mbt_red_ll_s5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_red_valid  <= 1'b0;
      mbt_red_metric <= {MBT_P_W{1'b0}};
    end else begin
      mbt_red_valid <= mbt_red_close_s5;
      if (mbt_red_close_s5) begin
        mbt_red_metric <= mbt_red_prod_s5[MBT_RED_RECIP_SHIFT+:MBT_P_W];
      end
    end
  end

endmodule
