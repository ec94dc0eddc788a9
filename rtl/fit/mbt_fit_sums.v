// ============================================================================
// mbt_fit_sums.v : fit ring and exact window sums
// ============================================================================

module mbt_fit_sums (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_lookahead,
    mbt_reg_drv_window,
    mbt_fit_in_valid,
    mbt_fit_in_seq,
    mbt_fit_in_angle,
    mbt_fit_in_metric,
    mbt_fit_in_pred_only,
    mbt_fit_sum_valid,
    mbt_fit_sum_n,
    mbt_fit_sum_c,
    mbt_fit_sum_s,
    mbt_fit_sum_cc,
    mbt_fit_sum_ss,
    mbt_fit_sum_cs,
    mbt_fit_sum_p,
    mbt_fit_sum_pc,
    mbt_fit_sum_ps,
    mbt_fit_sum_window,
    mbt_fit_sum_full,
    mbt_fit_ring_rdata,
    mbt_fit_rd_leave,
    mbt_fit_rd_opp,
    mbt_fit_rd_recent,
    mbt_fit_rd_older,
    mbt_fit_opp_allowed,
    mbt_fit_corr_allowed
);

  parameter OPPOSITE_ON = 1;
  parameter RING_DEPTH = 4096;
  parameter RING_AW = 12;

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_WINDOW_W-1:0] mbt_reg_drv_window;
  input wire mbt_fit_in_valid;
  // The ring uses the low RING_AW bits, the bound checker all of them.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MBT_SEQ_W-1:0] mbt_fit_in_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MBT_ANGLE_W-1:0] mbt_fit_in_angle;
  input wire [MBT_P_W-1:0] mbt_fit_in_metric;
  input wire mbt_fit_in_pred_only;
  output wire mbt_fit_sum_valid;
  output reg [MBT_FIT_N_W-1:0] mbt_fit_sum_n;
  output reg signed [MBT_FIT_S1_W-1:0] mbt_fit_sum_c;
  output reg signed [MBT_FIT_S1_W-1:0] mbt_fit_sum_s;
  output reg signed [MBT_FIT_S2_W-1:0] mbt_fit_sum_cc;
  output reg signed [MBT_FIT_S2_W-1:0] mbt_fit_sum_ss;
  output reg signed [MBT_FIT_S2_W-1:0] mbt_fit_sum_cs;
  output reg signed [MBT_FIT_SP_W-1:0] mbt_fit_sum_p;
  output reg signed [MBT_FIT_SPT_W-1:0] mbt_fit_sum_pc;
  output reg signed [MBT_FIT_SPT_W-1:0] mbt_fit_sum_ps;
  output reg [MBT_WINDOW_W-1:0] mbt_fit_sum_window;
  output reg mbt_fit_sum_full;
  output wire [MBT_FIT_ENTRY_W-1:0] mbt_fit_ring_rdata;
  output wire mbt_fit_rd_leave;
  output wire mbt_fit_rd_opp;
  output wire mbt_fit_rd_recent;
  output wire mbt_fit_rd_older;
  output wire mbt_fit_opp_allowed;
  output wire mbt_fit_corr_allowed;

  // ==========================================================================
  // Views since load
  // ==========================================================================
  reg  [MBT_FIT_VIEWS_W-1:0] mbt_fit_views;
  wire [MBT_FIT_VIEWS_W-1:0] mbt_fit_views_base;
  wire [MBT_FIT_VIEWS_W-1:0] mbt_fit_views_next;
  wire [   MBT_WINDOW_W-1:0] mbt_fit_window_next;
  wire                       mbt_fit_full_next;
  wire                       mbt_fit_lookahead_ok;
  wire [MBT_FIT_VIEWS_W-1:0] mbt_fit_reach;
  wire                       mbt_fit_corr_next;

  // A record in the cycle of the load is the first view of the new scan.
  assign mbt_fit_views_base = mbt_reg_cfg_load ? {MBT_FIT_VIEWS_W{1'b0}} : mbt_fit_views;
  assign mbt_fit_views_next = (mbt_fit_views_base == MBT_FIT_VIEWS_MAX) ?
      mbt_fit_views_base : mbt_fit_views_base + 1'b1;
  assign mbt_fit_window_next = mbt_reg_cfg_load ? mbt_reg_drv_window : mbt_fit_sum_window;
  assign mbt_fit_full_next = (mbt_fit_views_next > {1'b0, mbt_fit_window_next});
  assign mbt_fit_lookahead_ok = ({3'b000, mbt_reg_cfg_lookahead} < mbt_fit_window_next);

  // The oldest correction entry, k - d - W, must be written since the load
  // and must not have been overwritten in the ring.
  assign mbt_fit_reach = {1'b0, mbt_fit_window_next} + {4'b0000, mbt_reg_cfg_lookahead};
  assign mbt_fit_corr_next = (mbt_fit_views_next > mbt_fit_reach) &&
      (mbt_fit_reach < RING_DEPTH[MBT_FIT_VIEWS_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_views      <= {MBT_FIT_VIEWS_W{1'b0}};
      mbt_fit_sum_window <= {MBT_WINDOW_W{1'b0}};
    end else begin
      mbt_fit_sum_window <= mbt_fit_window_next;
      if (mbt_fit_in_valid) begin
        mbt_fit_views <= mbt_fit_views_next;
      end else if (mbt_reg_cfg_load) begin
        mbt_fit_views <= {MBT_FIT_VIEWS_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Stage 1: addresses
  // ==========================================================================
  reg                     mbt_fit_valid_s1;
  reg  [     RING_AW-1:0] mbt_fit_addr_new_s1;
  reg  [     RING_AW-1:0] mbt_fit_addr_leave_s1;
  reg  [     RING_AW-1:0] mbt_fit_addr_opp_s1;
  reg  [     RING_AW-1:0] mbt_fit_addr_recent_s1;
  reg  [     RING_AW-1:0] mbt_fit_addr_older_s1;
  reg  [ MBT_ANGLE_W-1:0] mbt_fit_angle_s1;
  reg  [     MBT_P_W-1:0] mbt_fit_metric_s1;
  reg                     mbt_fit_entry_ok_s1;
  reg                     mbt_fit_active_s1;
  reg                     mbt_fit_full_s1;
  reg                     mbt_fit_opp_allowed_s1;
  reg                     mbt_fit_corr_allowed_s1;

  wire [     RING_AW-1:0] mbt_fit_seq_addr;
  wire [     RING_AW-1:0] mbt_fit_window_addr;
  wire [     RING_AW-1:0] mbt_fit_lookahead_addr;
  wire [MBT_WINDOW_W-1:0] mbt_fit_lookahead_wide;

  // RING_AW is at most the window width
  assign mbt_fit_lookahead_wide = {
    {(MBT_WINDOW_W - MBT_LOOKAHEAD_W) {1'b0}}, mbt_reg_cfg_lookahead
  };

  // Addresses wrap modulo the ring depth, a power of two.
  assign mbt_fit_seq_addr = mbt_fit_in_seq[RING_AW-1:0];
  assign mbt_fit_window_addr = mbt_fit_window_next[RING_AW-1:0];
  assign mbt_fit_lookahead_addr = mbt_fit_lookahead_wide[RING_AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_valid_s1 <= 1'b0;
    end else begin
      mbt_fit_valid_s1 <= mbt_fit_in_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_addr_new_s1     <= {RING_AW{1'b0}};
      mbt_fit_addr_leave_s1   <= {RING_AW{1'b0}};
      mbt_fit_addr_opp_s1     <= {RING_AW{1'b0}};
      mbt_fit_addr_recent_s1  <= {RING_AW{1'b0}};
      mbt_fit_addr_older_s1   <= {RING_AW{1'b0}};
      mbt_fit_angle_s1        <= {MBT_ANGLE_W{1'b0}};
      mbt_fit_metric_s1       <= {MBT_P_W{1'b0}};
      mbt_fit_entry_ok_s1     <= 1'b0;
      mbt_fit_active_s1       <= 1'b0;
      mbt_fit_full_s1         <= 1'b0;
      mbt_fit_opp_allowed_s1  <= 1'b0;
      mbt_fit_corr_allowed_s1 <= 1'b0;
    end else if (mbt_fit_in_valid) begin
      mbt_fit_addr_new_s1     <= mbt_fit_seq_addr;
      mbt_fit_addr_leave_s1   <= mbt_fit_seq_addr - mbt_fit_window_addr;
      mbt_fit_addr_opp_s1     <= mbt_fit_seq_addr + mbt_fit_lookahead_addr - mbt_fit_window_addr;
      mbt_fit_addr_recent_s1  <= mbt_fit_seq_addr - mbt_fit_lookahead_addr;
      mbt_fit_addr_older_s1   <= mbt_fit_seq_addr - mbt_fit_lookahead_addr - mbt_fit_window_addr;
      mbt_fit_angle_s1        <= mbt_fit_in_angle;
      mbt_fit_metric_s1       <= mbt_fit_in_metric;
      mbt_fit_entry_ok_s1     <= !mbt_fit_in_pred_only;
      mbt_fit_active_s1       <= (mbt_fit_window_next != {MBT_WINDOW_W{1'b0}});
      mbt_fit_full_s1         <= mbt_fit_full_next;
      mbt_fit_opp_allowed_s1  <= mbt_fit_full_next && mbt_fit_lookahead_ok;
      mbt_fit_corr_allowed_s1 <= mbt_fit_corr_next;
    end
  end

  // ==========================================================================
  // Stages 2 to 5: ring accesses
  // ==========================================================================
  reg                        mbt_fit_valid_s2;
  reg                        mbt_fit_valid_s3;
  reg                        mbt_fit_valid_s4;
  reg                        mbt_fit_valid_s5;
  reg  [        RING_AW-1:0] mbt_fit_addr_new_s2;
  reg  [        RING_AW-1:0] mbt_fit_addr_new_s3;
  reg  [        RING_AW-1:0] mbt_fit_addr_new_s4;
  reg  [        RING_AW-1:0] mbt_fit_addr_new_s5;
  reg  [        RING_AW-1:0] mbt_fit_addr_opp_s2;
  reg  [        RING_AW-1:0] mbt_fit_addr_recent_s2;
  reg  [        RING_AW-1:0] mbt_fit_addr_recent_s3;
  reg  [        RING_AW-1:0] mbt_fit_addr_older_s2;
  reg  [        RING_AW-1:0] mbt_fit_addr_older_s3;
  reg  [        RING_AW-1:0] mbt_fit_addr_older_s4;
  reg  [    MBT_ANGLE_W-1:0] mbt_fit_angle_s2;
  reg  [    MBT_ANGLE_W-1:0] mbt_fit_angle_s3;
  reg  [    MBT_ANGLE_W-1:0] mbt_fit_angle_s4;
  reg  [    MBT_ANGLE_W-1:0] mbt_fit_angle_s5;
  reg  [        MBT_P_W-1:0] mbt_fit_metric_s2;
  reg  [        MBT_P_W-1:0] mbt_fit_metric_s3;
  reg  [        MBT_P_W-1:0] mbt_fit_metric_s4;
  reg  [        MBT_P_W-1:0] mbt_fit_metric_s5;
  reg                        mbt_fit_entry_ok_s2;
  reg                        mbt_fit_entry_ok_s3;
  reg                        mbt_fit_entry_ok_s4;
  reg                        mbt_fit_entry_ok_s5;
  reg                        mbt_fit_active_s2;
  reg                        mbt_fit_leave_ok_s2;
  reg                        mbt_fit_opp_allowed_s2;
  reg                        mbt_fit_opp_allowed_s3;
  reg                        mbt_fit_corr_allowed_s2;
  reg                        mbt_fit_corr_allowed_s3;
  reg                        mbt_fit_full_s2;
  reg                        mbt_fit_full_s3;

  reg                        mbt_fit_ram_en;
  reg                        mbt_fit_ram_we;
  reg  [        RING_AW-1:0] mbt_fit_ram_addr;
  wire [MBT_FIT_ENTRY_W-1:0] mbt_fit_ram_wdata;
  wire [MBT_FIT_ENTRY_W-1:0] mbt_fit_ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_valid_s2 <= 1'b0;
      mbt_fit_valid_s3 <= 1'b0;
      mbt_fit_valid_s4 <= 1'b0;
      mbt_fit_valid_s5 <= 1'b0;
    end else begin
      mbt_fit_valid_s2 <= mbt_fit_valid_s1;
      mbt_fit_valid_s3 <= mbt_fit_valid_s2;
      mbt_fit_valid_s4 <= mbt_fit_valid_s3;
      mbt_fit_valid_s5 <= mbt_fit_valid_s4;
    end
  end

  always @(posedge clk) begin
    if (mbt_fit_valid_s1) begin
      mbt_fit_addr_new_s2     <= mbt_fit_addr_new_s1;
      mbt_fit_addr_opp_s2     <= mbt_fit_addr_opp_s1;
      mbt_fit_addr_recent_s2  <= mbt_fit_addr_recent_s1;
      mbt_fit_addr_older_s2   <= mbt_fit_addr_older_s1;
      mbt_fit_angle_s2        <= mbt_fit_angle_s1;
      mbt_fit_metric_s2       <= mbt_fit_metric_s1;
      mbt_fit_entry_ok_s2     <= mbt_fit_entry_ok_s1;
      mbt_fit_active_s2       <= mbt_fit_active_s1;
      mbt_fit_leave_ok_s2     <= mbt_fit_full_s1 && mbt_fit_active_s1;
      mbt_fit_opp_allowed_s2  <= mbt_fit_opp_allowed_s1;
      mbt_fit_corr_allowed_s2 <= mbt_fit_corr_allowed_s1;
      mbt_fit_full_s2         <= mbt_fit_full_s1;
    end
    if (mbt_fit_valid_s2) begin
      mbt_fit_addr_new_s3     <= mbt_fit_addr_new_s2;
      mbt_fit_addr_recent_s3  <= mbt_fit_addr_recent_s2;
      mbt_fit_addr_older_s3   <= mbt_fit_addr_older_s2;
      mbt_fit_angle_s3        <= mbt_fit_angle_s2;
      mbt_fit_metric_s3       <= mbt_fit_metric_s2;
      mbt_fit_entry_ok_s3     <= mbt_fit_entry_ok_s2;
      mbt_fit_opp_allowed_s3  <= mbt_fit_opp_allowed_s2;
      mbt_fit_corr_allowed_s3 <= mbt_fit_corr_allowed_s2;
      mbt_fit_full_s3         <= mbt_fit_full_s2;
    end
    if (mbt_fit_valid_s3) begin
      mbt_fit_addr_new_s4   <= mbt_fit_addr_new_s3;
      mbt_fit_addr_older_s4 <= mbt_fit_addr_older_s3;
      mbt_fit_angle_s4      <= mbt_fit_angle_s3;
      mbt_fit_metric_s4     <= mbt_fit_metric_s3;
      mbt_fit_entry_ok_s4   <= mbt_fit_entry_ok_s3;
    end
    if (mbt_fit_valid_s4) begin
      mbt_fit_addr_new_s5 <= mbt_fit_addr_new_s4;
      mbt_fit_angle_s5    <= mbt_fit_angle_s4;
      mbt_fit_metric_s5   <= mbt_fit_metric_s4;
      mbt_fit_entry_ok_s5 <= mbt_fit_entry_ok_s4;
    end
  end

  // Leaving entry read in stage 1, opposite entry in stage 2, correction
  // entries k - d and k - d - W in stages 3 and 4, and the new entry written
  // last, in stage 5, so every read sees the ring as the earlier records
  // left it. Records are at least five cycles apart, so the slots of two
  // records never meet on the port.
  always @(*) begin
    mbt_fit_ram_en   = 1'b0;
    mbt_fit_ram_we   = 1'b0;
    mbt_fit_ram_addr = mbt_fit_addr_leave_s1;
    if (mbt_fit_valid_s1) begin
      mbt_fit_ram_en   = 1'b1;
      mbt_fit_ram_addr = mbt_fit_addr_leave_s1;
    end else if (mbt_fit_valid_s2 && (OPPOSITE_ON != 0)) begin
      mbt_fit_ram_en   = 1'b1;
      mbt_fit_ram_addr = mbt_fit_addr_opp_s2;
    end else if (mbt_fit_valid_s3 && (OPPOSITE_ON != 0)) begin
      mbt_fit_ram_en   = 1'b1;
      mbt_fit_ram_addr = mbt_fit_addr_recent_s3;
    end else if (mbt_fit_valid_s4 && (OPPOSITE_ON != 0)) begin
      mbt_fit_ram_en   = 1'b1;
      mbt_fit_ram_addr = mbt_fit_addr_older_s4;
    end else if (mbt_fit_valid_s5) begin
      mbt_fit_ram_en   = 1'b1;
      mbt_fit_ram_we   = 1'b1;
      mbt_fit_ram_addr = mbt_fit_addr_new_s5;
    end
  end

  assign mbt_fit_ram_wdata = {mbt_fit_entry_ok_s5, mbt_fit_angle_s5, mbt_fit_metric_s5};

  mbt_ram_sp #(
      .DEPTH (RING_DEPTH),
      .WIDTH (MBT_FIT_ENTRY_W),
      .ADDR_W(RING_AW)
  ) u_ring (
      .clk  (clk),
      .en   (mbt_fit_ram_en),
      .we   (mbt_fit_ram_we),
      .addr (mbt_fit_ram_addr),
      .wdata(mbt_fit_ram_wdata),
      .rdata(mbt_fit_ram_rdata)
  );

  // ==========================================================================
  // Entries read for the opposite view
  // ==========================================================================
  // Each strobe marks the cycle in which the read data holds that entry.
  assign mbt_fit_ring_rdata   = mbt_fit_ram_rdata;
  assign mbt_fit_rd_leave     = mbt_fit_valid_s2;
  assign mbt_fit_rd_opp       = mbt_fit_valid_s3 && (OPPOSITE_ON != 0);
  assign mbt_fit_rd_recent    = mbt_fit_valid_s4 && (OPPOSITE_ON != 0);
  assign mbt_fit_rd_older     = mbt_fit_valid_s5 && (OPPOSITE_ON != 0);
  assign mbt_fit_opp_allowed  = mbt_fit_opp_allowed_s3;
  assign mbt_fit_corr_allowed = mbt_fit_corr_allowed_s3;

  // ==========================================================================
  // Shared sin and cos
  // ==========================================================================
  // The new angle enters in stage 1 and the stored angle of the leaving entry
  // in stage 2, through the one instance, so both terms of an entry come from
  // the same table and interpolation.
  localparam TAG_W = 2 + MBT_P_W;

  wire                          mbt_fit_trig_in_valid;
  wire        [MBT_ANGLE_W-1:0] mbt_fit_trig_in_angle;
  wire        [      TAG_W-1:0] mbt_fit_trig_in_tag;
  wire                          mbt_fit_trig_valid;
  wire signed [ MBT_TRIG_W-1:0] mbt_fit_trig_sin;
  wire signed [ MBT_TRIG_W-1:0] mbt_fit_trig_cos;
  reg         [      TAG_W-1:0] mbt_fit_trig_tag      [0:MBT_SINCOS_LAT-1];
  wire                          mbt_fit_leave_use;

  assign mbt_fit_leave_use = mbt_fit_leave_ok_s2 && mbt_fit_ram_rdata[MBT_FIT_ENT_VALID];

  assign mbt_fit_trig_in_valid = mbt_fit_valid_s1 || (mbt_fit_valid_s2 && mbt_fit_active_s2);
  assign mbt_fit_trig_in_angle = mbt_fit_valid_s1 ?
      mbt_fit_angle_s1 : mbt_fit_ram_rdata[MBT_FIT_ENT_A_LSB+:MBT_ANGLE_W];

  // tag: {use, leaving, metric}
  assign mbt_fit_trig_in_tag = mbt_fit_valid_s1 ?
      {mbt_fit_entry_ok_s1 && mbt_fit_active_s1, 1'b0, mbt_fit_metric_s1} :
      {mbt_fit_leave_use, 1'b1, mbt_fit_ram_rdata[MBT_FIT_ENT_P_LSB+:MBT_P_W]};

  mbt_sincos u_sincos (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_ang_sincos_in_valid (mbt_fit_trig_in_valid),
      .mbt_ang_sincos_in_angle (mbt_fit_trig_in_angle),
      .mbt_ang_sincos_out_valid(mbt_fit_trig_valid),
      .mbt_ang_sincos_out_sin2 (mbt_fit_trig_sin),
      .mbt_ang_sincos_out_cos2 (mbt_fit_trig_cos)
  );

  integer tap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap = 0; tap < MBT_SINCOS_LAT; tap = tap + 1) begin
        mbt_fit_trig_tag[tap] <= {TAG_W{1'b0}};
      end
    end else begin
      mbt_fit_trig_tag[0] <= mbt_fit_trig_in_valid ? mbt_fit_trig_in_tag : {TAG_W{1'b0}};
      for (tap = 1; tap < MBT_SINCOS_LAT; tap = tap + 1) begin
        mbt_fit_trig_tag[tap] <= mbt_fit_trig_tag[tap-1];
      end
    end
  end

  // ==========================================================================
  // Terms
  // ==========================================================================
  wire                               mbt_fit_term_use;
  wire                               mbt_fit_term_leave;
  wire signed [           MBT_P_W:0] mbt_fit_term_p;
  reg                                mbt_fit_add_valid;
  reg                                mbt_fit_add_sub;
  reg signed  [      MBT_TRIG_W-1:0] mbt_fit_add_c;
  reg signed  [      MBT_TRIG_W-1:0] mbt_fit_add_s;
  reg signed  [    2*MBT_TRIG_W-1:0] mbt_fit_add_cc;
  reg signed  [    2*MBT_TRIG_W-1:0] mbt_fit_add_ss;
  reg signed  [    2*MBT_TRIG_W-1:0] mbt_fit_add_cs;
  reg signed  [           MBT_P_W:0] mbt_fit_add_p;
  reg signed  [MBT_P_W+MBT_TRIG_W:0] mbt_fit_add_pc;
  reg signed  [MBT_P_W+MBT_TRIG_W:0] mbt_fit_add_ps;

  assign mbt_fit_term_use   = mbt_fit_trig_tag[MBT_SINCOS_LAT-1][TAG_W-1];
  assign mbt_fit_term_leave = mbt_fit_trig_tag[MBT_SINCOS_LAT-1][TAG_W-2];
  assign mbt_fit_term_p     = $signed({1'b0, mbt_fit_trig_tag[MBT_SINCOS_LAT-1][MBT_P_W-1:0]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_add_valid <= 1'b0;
      mbt_fit_add_sub   <= 1'b0;
    end else begin
      mbt_fit_add_valid <= mbt_fit_trig_valid && mbt_fit_term_use;
      mbt_fit_add_sub   <= mbt_fit_term_leave;
    end
  end

  always @(posedge clk) begin
    if (mbt_fit_trig_valid) begin
      mbt_fit_add_c  <= mbt_fit_trig_cos;
      mbt_fit_add_s  <= mbt_fit_trig_sin;
      mbt_fit_add_cc <= mbt_fit_trig_cos * mbt_fit_trig_cos;
      mbt_fit_add_ss <= mbt_fit_trig_sin * mbt_fit_trig_sin;
      mbt_fit_add_cs <= mbt_fit_trig_cos * mbt_fit_trig_sin;
      mbt_fit_add_p  <= mbt_fit_term_p;
      mbt_fit_add_pc <= mbt_fit_term_p * mbt_fit_trig_cos;
      mbt_fit_add_ps <= mbt_fit_term_p * mbt_fit_trig_sin;
    end
  end

  // ==========================================================================
  // Accumulate
  // ==========================================================================
  // The new entry is added one cycle before the leaving entry is subtracted,
  // so a sum holds W + 1 terms for one cycle. The widths allow it.
  wire        [  MBT_FIT_N_W-1:0] mbt_fit_acc_n;
  wire                            mbt_fit_carry;
  wire signed [ MBT_FIT_S1_W-1:0] mbt_fit_acc_c;
  wire signed [ MBT_FIT_S1_W-1:0] mbt_fit_acc_s;
  wire signed [ MBT_FIT_S2_W-1:0] mbt_fit_acc_cc;
  wire signed [ MBT_FIT_S2_W-1:0] mbt_fit_acc_ss;
  wire signed [ MBT_FIT_S2_W-1:0] mbt_fit_acc_cs;
  wire signed [ MBT_FIT_SP_W-1:0] mbt_fit_acc_p;
  wire signed [MBT_FIT_SPT_W-1:0] mbt_fit_acc_pc;
  wire signed [MBT_FIT_SPT_W-1:0] mbt_fit_acc_ps;

  wire signed [ MBT_FIT_S1_W-1:0] mbt_fit_ext_c;
  wire signed [ MBT_FIT_S1_W-1:0] mbt_fit_ext_s;
  wire signed [ MBT_FIT_S2_W-1:0] mbt_fit_ext_cc;
  wire signed [ MBT_FIT_S2_W-1:0] mbt_fit_ext_ss;
  wire signed [ MBT_FIT_S2_W-1:0] mbt_fit_ext_cs;
  wire signed [ MBT_FIT_SP_W-1:0] mbt_fit_ext_p;
  wire signed [MBT_FIT_SPT_W-1:0] mbt_fit_ext_pc;
  wire signed [MBT_FIT_SPT_W-1:0] mbt_fit_ext_ps;

  assign mbt_fit_ext_c = {
    {(MBT_FIT_S1_W - MBT_TRIG_W) {mbt_fit_add_c[MBT_TRIG_W-1]}}, mbt_fit_add_c
  };
  assign mbt_fit_ext_s = {
    {(MBT_FIT_S1_W - MBT_TRIG_W) {mbt_fit_add_s[MBT_TRIG_W-1]}}, mbt_fit_add_s
  };
  assign mbt_fit_ext_cc = {
    {(MBT_FIT_S2_W - 2 * MBT_TRIG_W) {mbt_fit_add_cc[2*MBT_TRIG_W-1]}}, mbt_fit_add_cc
  };
  assign mbt_fit_ext_ss = {
    {(MBT_FIT_S2_W - 2 * MBT_TRIG_W) {mbt_fit_add_ss[2*MBT_TRIG_W-1]}}, mbt_fit_add_ss
  };
  assign mbt_fit_ext_cs = {
    {(MBT_FIT_S2_W - 2 * MBT_TRIG_W) {mbt_fit_add_cs[2*MBT_TRIG_W-1]}}, mbt_fit_add_cs
  };
  assign mbt_fit_ext_p = {{(MBT_FIT_SP_W - MBT_P_W - 1) {mbt_fit_add_p[MBT_P_W]}}, mbt_fit_add_p};
  assign mbt_fit_ext_pc = {
    {(MBT_FIT_SPT_W - MBT_P_W - MBT_TRIG_W - 1) {mbt_fit_add_pc[MBT_P_W+MBT_TRIG_W]}},
    mbt_fit_add_pc
  };
  assign mbt_fit_ext_ps = {
    {(MBT_FIT_SPT_W - MBT_P_W - MBT_TRIG_W - 1) {mbt_fit_add_ps[MBT_P_W+MBT_TRIG_W]}},
    mbt_fit_add_ps
  };

  // A leaving term is added inverted with a carry in, so each sum is one adder.
  assign mbt_fit_carry = mbt_fit_add_sub;
  assign mbt_fit_acc_n = mbt_fit_add_sub ? {MBT_FIT_N_W{1'b1}} : {{(MBT_FIT_N_W - 1) {1'b0}}, 1'b1};
  assign mbt_fit_acc_c = mbt_fit_ext_c ^ {MBT_FIT_S1_W{mbt_fit_add_sub}};
  assign mbt_fit_acc_s = mbt_fit_ext_s ^ {MBT_FIT_S1_W{mbt_fit_add_sub}};
  assign mbt_fit_acc_cc = mbt_fit_ext_cc ^ {MBT_FIT_S2_W{mbt_fit_add_sub}};
  assign mbt_fit_acc_ss = mbt_fit_ext_ss ^ {MBT_FIT_S2_W{mbt_fit_add_sub}};
  assign mbt_fit_acc_cs = mbt_fit_ext_cs ^ {MBT_FIT_S2_W{mbt_fit_add_sub}};
  assign mbt_fit_acc_p = mbt_fit_ext_p ^ {MBT_FIT_SP_W{mbt_fit_add_sub}};
  assign mbt_fit_acc_pc = mbt_fit_ext_pc ^ {MBT_FIT_SPT_W{mbt_fit_add_sub}};
  assign mbt_fit_acc_ps = mbt_fit_ext_ps ^ {MBT_FIT_SPT_W{mbt_fit_add_sub}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_sum_n  <= {MBT_FIT_N_W{1'b0}};
      mbt_fit_sum_c  <= {MBT_FIT_S1_W{1'b0}};
      mbt_fit_sum_s  <= {MBT_FIT_S1_W{1'b0}};
      mbt_fit_sum_cc <= {MBT_FIT_S2_W{1'b0}};
      mbt_fit_sum_ss <= {MBT_FIT_S2_W{1'b0}};
      mbt_fit_sum_cs <= {MBT_FIT_S2_W{1'b0}};
      mbt_fit_sum_p  <= {MBT_FIT_SP_W{1'b0}};
      mbt_fit_sum_pc <= {MBT_FIT_SPT_W{1'b0}};
      mbt_fit_sum_ps <= {MBT_FIT_SPT_W{1'b0}};
    end else if (mbt_reg_cfg_load) begin
      mbt_fit_sum_n  <= {MBT_FIT_N_W{1'b0}};
      mbt_fit_sum_c  <= {MBT_FIT_S1_W{1'b0}};
      mbt_fit_sum_s  <= {MBT_FIT_S1_W{1'b0}};
      mbt_fit_sum_cc <= {MBT_FIT_S2_W{1'b0}};
      mbt_fit_sum_ss <= {MBT_FIT_S2_W{1'b0}};
      mbt_fit_sum_cs <= {MBT_FIT_S2_W{1'b0}};
      mbt_fit_sum_p  <= {MBT_FIT_SP_W{1'b0}};
      mbt_fit_sum_pc <= {MBT_FIT_SPT_W{1'b0}};
      mbt_fit_sum_ps <= {MBT_FIT_SPT_W{1'b0}};
    end else if (mbt_fit_add_valid) begin
      mbt_fit_sum_n <= mbt_fit_sum_n + mbt_fit_acc_n;
      mbt_fit_sum_c <= mbt_fit_sum_c + mbt_fit_acc_c + {{(MBT_FIT_S1_W - 1) {1'b0}}, mbt_fit_carry};
      mbt_fit_sum_s <= mbt_fit_sum_s + mbt_fit_acc_s + {{(MBT_FIT_S1_W - 1) {1'b0}}, mbt_fit_carry};
      mbt_fit_sum_cc <= mbt_fit_sum_cc + mbt_fit_acc_cc + {{(MBT_FIT_S2_W - 1) {1'b0}}, mbt_fit_carry};
      mbt_fit_sum_ss <= mbt_fit_sum_ss + mbt_fit_acc_ss + {{(MBT_FIT_S2_W - 1) {1'b0}}, mbt_fit_carry};
      mbt_fit_sum_cs <= mbt_fit_sum_cs + mbt_fit_acc_cs + {{(MBT_FIT_S2_W - 1) {1'b0}}, mbt_fit_carry};
      mbt_fit_sum_p <= mbt_fit_sum_p + mbt_fit_acc_p + {{(MBT_FIT_SP_W - 1) {1'b0}}, mbt_fit_carry};
      mbt_fit_sum_pc <= mbt_fit_sum_pc + mbt_fit_acc_pc + {{(MBT_FIT_SPT_W - 1) {1'b0}}, mbt_fit_carry};
      mbt_fit_sum_ps <= mbt_fit_sum_ps + mbt_fit_acc_ps + {{(MBT_FIT_SPT_W - 1) {1'b0}}, mbt_fit_carry};
    end
  end

  // ==========================================================================
  // Result valid
  // ==========================================================================
  reg [MBT_FIT_SUM_LAT-4:0] mbt_fit_done_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_fit_done_pipe <= {(MBT_FIT_SUM_LAT - 3) {1'b0}};
      mbt_fit_sum_full  <= 1'b0;
    end else begin
      mbt_fit_done_pipe <= {mbt_fit_done_pipe[MBT_FIT_SUM_LAT-5:0], mbt_fit_valid_s3};
      if (mbt_fit_valid_s3) begin
        mbt_fit_sum_full <= mbt_fit_full_s3;
      end
    end
  end

  assign mbt_fit_sum_valid = mbt_fit_done_pipe[MBT_FIT_SUM_LAT-4];

endmodule
