// ============================================================================
// mbt_zrf_core.v : z reference pipeline and profile RAM
// ============================================================================

module mbt_zrf_core (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_lookahead,
    mbt_reg_shd_z_origin,
    mbt_reg_shd_z_scale,
    mbt_reg_ztab_req,
    mbt_reg_ztab_we,
    mbt_reg_ztab_addr,
    mbt_reg_ztab_wdata,
    mbt_zrf_ztab_rdata,
    mbt_ang_rec_valid,
    mbt_ang_rec,
    mbt_zrf_rec_valid,
    mbt_zrf_rec
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_zrf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_COUCH_W-1:0] mbt_reg_shd_z_origin;
  input wire [MBT_ZRF_SCALE_W-1:0] mbt_reg_shd_z_scale;
  input wire mbt_reg_ztab_req;
  input wire mbt_reg_ztab_we;
  input wire [MBT_ZTAB_AW-1:0] mbt_reg_ztab_addr;
  input wire [MBT_ZTAB_W-1:0] mbt_reg_ztab_wdata;
  output reg [MBT_ZTAB_W-1:0] mbt_zrf_ztab_rdata;
  input wire mbt_ang_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_ang_rec;
  output reg mbt_zrf_rec_valid;
  output reg [MBT_REC_W-1:0] mbt_zrf_rec;

  localparam HALF_W = 16;
  localparam REL_W = MBT_COUCH_W + 1;
  localparam MID_W = 2 * HALF_W + 1;
  localparam PROD_W = MBT_ZTAB_W + 1 + MBT_ZRF_ZFRAC_W;
  localparam [MBT_ZTAB_AW-1:0] INDEX_LAST = {MBT_ZTAB_AW{1'b1}};
  localparam INDEX_HIGH_W = MBT_ZTAB_AW - (2 * HALF_W - MBT_ZRF_SCALE_FRAC);  // 4
  localparam [PROD_W-1:0] PROD_HALF = {
    {(PROD_W - MBT_ZRF_ZFRAC_W) {1'b0}}, 1'b1, {(MBT_ZRF_ZFRAC_W - 1) {1'b0}}
  };

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg [MBT_ZRF_LAT-1:1] mbt_zrf_valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_valid_pipe <= {(MBT_ZRF_LAT - 1) {1'b0}};
    end else begin
      mbt_zrf_valid_pipe <= {mbt_zrf_valid_pipe[MBT_ZRF_LAT-2:1], mbt_ang_rec_valid};
    end
  end

  // ==========================================================================
  // Records in flight
  // ==========================================================================
  wire [         MBT_REC_W-1:0] mbt_zrf_fifo_head;
  // FIFO status is observed only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          mbt_zrf_fifo_empty;
  wire                          mbt_zrf_fifo_full;
  wire [MBT_ZRF_FIFO_CNT_W-1:0] mbt_zrf_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          mbt_zrf_out_fire;

  assign mbt_zrf_out_fire = mbt_zrf_valid_pipe[MBT_ZRF_LAT-1];

  mbt_fifo #(
      .WIDTH  (MBT_REC_W),
      .DEPTH  (MBT_ZRF_FIFO_DEPTH),
      .COUNT_W(MBT_ZRF_FIFO_CNT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_ang_rec_valid),
      .push_data(mbt_ang_rec),
      .pop      (mbt_zrf_out_fire),
      .pop_data (mbt_zrf_fifo_head),
      .empty    (mbt_zrf_fifo_empty),
      .full     (mbt_zrf_fifo_full),
      .count    (mbt_zrf_fifo_count)
  );

  // ==========================================================================
  // Active configuration
  // ==========================================================================
  reg  [    MBT_COUCH_W-1:0] mbt_zrf_origin;
  reg  [MBT_ZRF_SCALE_W-1:0] mbt_zrf_scale;
  wire                       mbt_zrf_commit_in;

  assign mbt_zrf_commit_in = mbt_ang_rec_valid && mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_origin <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_scale  <= {MBT_ZRF_SCALE_W{1'b0}};
    end else if (mbt_reg_cfg_load || mbt_zrf_commit_in) begin
      mbt_zrf_origin <= mbt_reg_shd_z_origin;
      mbt_zrf_scale  <= mbt_reg_shd_z_scale;
    end
  end

  // ==========================================================================
  // Stage 1: view class and couch difference
  // ==========================================================================
  reg  [MBT_COUCH_W-1:0] mbt_zrf_z_good;
  reg  [ MBT_VIEW_W-1:0] mbt_zrf_bad_count;
  reg                    mbt_zrf_last_good;
  reg  [MBT_COUCH_W-1:0] mbt_zrf_dz;

  wire                   mbt_zrf_good_in;
  wire [MBT_COUCH_W-1:0] mbt_zrf_couch_in;
  reg                    mbt_zrf_good_s1;
  reg  [MBT_COUCH_W-1:0] mbt_zrf_couch_s1;
  reg  [MBT_COUCH_W-1:0] mbt_zrf_step_s1;
  reg  [ MBT_VIEW_W-1:0] mbt_zrf_n_s1;

  assign mbt_zrf_good_in  = !mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_PRED_ONLY];
  assign mbt_zrf_couch_in = mbt_ang_rec[MBT_REC_COUCH_LSB+:MBT_COUCH_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_good_s1  <= 1'b0;
      mbt_zrf_couch_s1 <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_step_s1  <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_n_s1     <= {MBT_VIEW_W{1'b0}};
    end else if (mbt_ang_rec_valid) begin
      mbt_zrf_good_s1  <= mbt_zrf_good_in;
      mbt_zrf_couch_s1 <= mbt_zrf_couch_in;
      mbt_zrf_step_s1  <= mbt_zrf_couch_in - mbt_zrf_z_good;
      mbt_zrf_n_s1     <= mbt_zrf_good_in ? {MBT_VIEW_W{1'b0}} : mbt_zrf_bad_count + 1'b1;
    end
  end

  // ==========================================================================
  // Stage 2: couch step and state update
  // ==========================================================================
  // The step is taken only between consecutive good views, because a gap of
  // bad views would multiply it by the number of views between.
  reg                   mbt_zrf_good_s2;
  reg [MBT_COUCH_W-1:0] mbt_zrf_couch_s2;
  reg [ MBT_VIEW_W-1:0] mbt_zrf_n_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_z_good    <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_bad_count <= {MBT_VIEW_W{1'b0}};
      mbt_zrf_last_good <= 1'b0;
      mbt_zrf_dz        <= {MBT_COUCH_W{1'b0}};
    end else if (mbt_reg_cfg_load) begin
      mbt_zrf_z_good    <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_bad_count <= {MBT_VIEW_W{1'b0}};
      mbt_zrf_last_good <= 1'b0;
      mbt_zrf_dz        <= {MBT_COUCH_W{1'b0}};
    end else if (mbt_zrf_valid_pipe[1]) begin
      mbt_zrf_last_good <= mbt_zrf_good_s1;
      mbt_zrf_bad_count <= mbt_zrf_n_s1;
      if (mbt_zrf_good_s1) begin
        mbt_zrf_z_good <= mbt_zrf_couch_s1;
        if (mbt_zrf_last_good) begin
          mbt_zrf_dz <= mbt_zrf_step_s1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_good_s2  <= 1'b0;
      mbt_zrf_couch_s2 <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_n_s2     <= {MBT_VIEW_W{1'b0}};
    end else begin
      mbt_zrf_good_s2  <= mbt_zrf_good_s1;
      mbt_zrf_couch_s2 <= mbt_zrf_couch_s1;
      mbt_zrf_n_s2     <= mbt_zrf_n_s1;
    end
  end

  // ==========================================================================
  // Stages 3 and 4: partial products and partial sums of n * DZ and d * DZ
  // ==========================================================================
  wire [MBT_COUCH_W-1:0] mbt_zrf_n_low_s4;
  wire [     HALF_W-1:0] mbt_zrf_n_high_s4;
  wire [MBT_COUCH_W-1:0] mbt_zrf_d_low_s4;
  wire [     HALF_W-1:0] mbt_zrf_d_high_s4;
  reg                    mbt_zrf_good_s3;
  reg  [MBT_COUCH_W-1:0] mbt_zrf_couch_s3;

  mbt_step_mul u_step_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (mbt_zrf_n_s2),
      .lookahead (mbt_reg_cfg_lookahead),
      .step      (mbt_zrf_dz),
      .count_low (mbt_zrf_n_low_s4),
      .count_high(mbt_zrf_n_high_s4),
      .ahead_low (mbt_zrf_d_low_s4),
      .ahead_high(mbt_zrf_d_high_s4)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_good_s3  <= 1'b0;
      mbt_zrf_couch_s3 <= {MBT_COUCH_W{1'b0}};
    end else begin
      mbt_zrf_good_s3  <= mbt_zrf_good_s2;
      mbt_zrf_couch_s3 <= mbt_zrf_couch_s2;
    end
  end

  // ==========================================================================
  // Stages 4 and 5: products
  // ==========================================================================
  reg                   mbt_zrf_good_s4;
  reg [MBT_COUCH_W-1:0] mbt_zrf_couch_s4;
  reg [MBT_COUCH_W-1:0] mbt_zrf_n_dz_s5;
  reg [MBT_COUCH_W-1:0] mbt_zrf_d_dz_s5;
  reg                   mbt_zrf_good_s5;
  reg [MBT_COUCH_W-1:0] mbt_zrf_couch_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_good_s4  <= 1'b0;
      mbt_zrf_couch_s4 <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_n_dz_s5  <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_d_dz_s5  <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_good_s5  <= 1'b0;
      mbt_zrf_couch_s5 <= {MBT_COUCH_W{1'b0}};
    end else begin
      mbt_zrf_good_s4  <= mbt_zrf_good_s3;
      mbt_zrf_couch_s4 <= mbt_zrf_couch_s3;
      mbt_zrf_n_dz_s5  <= mbt_zrf_n_low_s4 + {mbt_zrf_n_high_s4, {HALF_W{1'b0}}};
      mbt_zrf_d_dz_s5  <= mbt_zrf_d_low_s4 + {mbt_zrf_d_high_s4, {HALF_W{1'b0}}};
      mbt_zrf_good_s5  <= mbt_zrf_good_s4;
      mbt_zrf_couch_s5 <= mbt_zrf_couch_s4;
    end
  end

  // ==========================================================================
  // Stages 6 to 8: couch, predicted position, offset from the origin
  // ==========================================================================
  reg [MBT_COUCH_W-1:0] mbt_zrf_couch_s6;
  reg [MBT_COUCH_W-1:0] mbt_zrf_d_dz_s6;
  reg [MBT_COUCH_W-1:0] mbt_zrf_z_s7;
  reg [      REL_W-1:0] mbt_zrf_rel_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_couch_s6 <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_d_dz_s6  <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_z_s7     <= {MBT_COUCH_W{1'b0}};
      mbt_zrf_rel_s8   <= {REL_W{1'b0}};
    end else begin
      mbt_zrf_couch_s6 <= mbt_zrf_good_s5 ? mbt_zrf_couch_s5 : mbt_zrf_z_good + mbt_zrf_n_dz_s5;
      mbt_zrf_d_dz_s6 <= mbt_zrf_d_dz_s5;
      mbt_zrf_z_s7 <= mbt_zrf_couch_s6 + mbt_zrf_d_dz_s6;
      mbt_zrf_rel_s8 <= {mbt_zrf_z_s7[MBT_COUCH_W-1], mbt_zrf_z_s7} -
          {mbt_zrf_origin[MBT_COUCH_W-1], mbt_zrf_origin};
    end
  end

  // ==========================================================================
  // Stages 9 to 12: table position
  // ==========================================================================
  wire                   mbt_zrf_below;
  wire [MBT_COUCH_W-1:0] mbt_zrf_mag;
  reg  [   2*HALF_W-1:0] mbt_zrf_pp_ll_s9;
  reg  [   2*HALF_W-1:0] mbt_zrf_pp_lh_s9;
  reg  [   2*HALF_W-1:0] mbt_zrf_pp_hl_s9;
  reg  [   2*HALF_W-1:0] mbt_zrf_pp_hh_s9;
  reg                    mbt_zrf_below_s9;

  assign mbt_zrf_below = mbt_zrf_rel_s8[REL_W-1];
  assign mbt_zrf_mag   = mbt_zrf_below ? {MBT_COUCH_W{1'b0}} : mbt_zrf_rel_s8[MBT_COUCH_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_pp_ll_s9 <= {(2 * HALF_W) {1'b0}};
      mbt_zrf_pp_lh_s9 <= {(2 * HALF_W) {1'b0}};
      mbt_zrf_pp_hl_s9 <= {(2 * HALF_W) {1'b0}};
      mbt_zrf_pp_hh_s9 <= {(2 * HALF_W) {1'b0}};
      mbt_zrf_below_s9 <= 1'b0;
    end else begin
      mbt_zrf_pp_ll_s9 <= mbt_zrf_mag[HALF_W-1:0] * mbt_zrf_scale[HALF_W-1:0];
      mbt_zrf_pp_lh_s9 <= mbt_zrf_mag[HALF_W-1:0] * mbt_zrf_scale[2*HALF_W-1:HALF_W];
      mbt_zrf_pp_hl_s9 <= mbt_zrf_mag[2*HALF_W-1:HALF_W] * mbt_zrf_scale[HALF_W-1:0];
      mbt_zrf_pp_hh_s9 <= mbt_zrf_mag[2*HALF_W-1:HALF_W] * mbt_zrf_scale[2*HALF_W-1:HALF_W];
      mbt_zrf_below_s9 <= mbt_zrf_below;
    end
  end

  reg [   MID_W-1:0] mbt_zrf_mid_s10;
  reg [2*HALF_W-1:0] mbt_zrf_pp_ll_s10;
  reg [2*HALF_W-1:0] mbt_zrf_pp_hh_s10;
  reg                mbt_zrf_below_s10;
  reg [  2*HALF_W:0] mbt_zrf_low_s11;
  reg [2*HALF_W-1:0] mbt_zrf_high_s11;
  reg                mbt_zrf_below_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_mid_s10   <= {MID_W{1'b0}};
      mbt_zrf_pp_ll_s10 <= {(2 * HALF_W) {1'b0}};
      mbt_zrf_pp_hh_s10 <= {(2 * HALF_W) {1'b0}};
      mbt_zrf_below_s10 <= 1'b0;
      mbt_zrf_low_s11   <= {(2 * HALF_W + 1) {1'b0}};
      mbt_zrf_high_s11  <= {(2 * HALF_W) {1'b0}};
      mbt_zrf_below_s11 <= 1'b0;
    end else begin
      mbt_zrf_mid_s10 <= {1'b0, mbt_zrf_pp_lh_s9} + {1'b0, mbt_zrf_pp_hl_s9};
      mbt_zrf_pp_ll_s10 <= mbt_zrf_pp_ll_s9;
      mbt_zrf_pp_hh_s10 <= mbt_zrf_pp_hh_s9;
      mbt_zrf_below_s10 <= mbt_zrf_below_s9;
      mbt_zrf_low_s11 <= {1'b0, mbt_zrf_pp_ll_s10} +
          {1'b0, mbt_zrf_mid_s10[HALF_W-1:0], {HALF_W{1'b0}}};
      mbt_zrf_high_s11 <= mbt_zrf_pp_hh_s10 +
          {{(2 * HALF_W - MID_W + HALF_W) {1'b0}}, mbt_zrf_mid_s10[MID_W-1:HALF_W]};
      mbt_zrf_below_s11 <= mbt_zrf_below_s10;
    end
  end

  // P[63:32] = high + carry of the low half, P[31:0] = low
  wire [       2*HALF_W-1:0] mbt_zrf_pos_high;
  wire [    MBT_ZTAB_AW-1:0] mbt_zrf_index_raw;
  wire                       mbt_zrf_above;
  reg  [    MBT_ZTAB_AW-1:0] mbt_zrf_index_s12;
  reg  [    MBT_ZTAB_AW-1:0] mbt_zrf_index_next_s12;
  reg  [MBT_ZRF_ZFRAC_W-1:0] mbt_zrf_frac_s12;

  assign mbt_zrf_pos_high = mbt_zrf_high_s11 + {{(2 * HALF_W - 1) {1'b0}}, mbt_zrf_low_s11[2*HALF_W]};
  assign mbt_zrf_index_raw = {
    mbt_zrf_pos_high[INDEX_HIGH_W-1:0], mbt_zrf_low_s11[2*HALF_W-1:MBT_ZRF_SCALE_FRAC]
  };
  assign mbt_zrf_above = (mbt_zrf_pos_high[2*HALF_W-1:INDEX_HIGH_W] != {(2 * HALF_W - INDEX_HIGH_W) {1'b0}}) ||
      (mbt_zrf_index_raw == INDEX_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_index_s12      <= {MBT_ZTAB_AW{1'b0}};
      mbt_zrf_index_next_s12 <= {MBT_ZTAB_AW{1'b0}};
      mbt_zrf_frac_s12       <= {MBT_ZRF_ZFRAC_W{1'b0}};
    end else if (mbt_zrf_below_s11) begin
      mbt_zrf_index_s12      <= {MBT_ZTAB_AW{1'b0}};
      mbt_zrf_index_next_s12 <= {{(MBT_ZTAB_AW - 1) {1'b0}}, 1'b1};
      mbt_zrf_frac_s12       <= {MBT_ZRF_ZFRAC_W{1'b0}};
    end else if (mbt_zrf_above) begin
      mbt_zrf_index_s12      <= INDEX_LAST;
      mbt_zrf_index_next_s12 <= INDEX_LAST;
      mbt_zrf_frac_s12       <= {MBT_ZRF_ZFRAC_W{1'b0}};
    end else begin
      mbt_zrf_index_s12 <= mbt_zrf_index_raw;
      mbt_zrf_index_next_s12 <= mbt_zrf_index_raw + 1'b1;
      mbt_zrf_frac_s12 <= mbt_zrf_low_s11[MBT_ZRF_SCALE_FRAC-1:MBT_ZRF_SCALE_FRAC-MBT_ZRF_ZFRAC_W];
    end
  end

  // ==========================================================================
  // Stages 12 to 14: table reads
  // ==========================================================================
  wire                       mbt_zrf_read_a;
  wire                       mbt_zrf_read_b;
  wire                       mbt_zrf_view_read;
  wire                       mbt_zrf_apb_go;
  wire                       mbt_zrf_ram_en;
  wire                       mbt_zrf_ram_we;
  wire [    MBT_ZTAB_AW-1:0] mbt_zrf_ram_addr;
  wire [     MBT_ZTAB_W-1:0] mbt_zrf_ram_rdata;
  reg  [    MBT_ZTAB_AW-1:0] mbt_zrf_index_next_s13;
  reg  [MBT_ZRF_ZFRAC_W-1:0] mbt_zrf_frac_s13;
  reg  [MBT_ZRF_ZFRAC_W-1:0] mbt_zrf_frac_s14;
  reg  [MBT_ZRF_ZFRAC_W-1:0] mbt_zrf_frac_s15;
  reg  [     MBT_ZTAB_W-1:0] mbt_zrf_entry_a_s14;
  reg  [     MBT_ZTAB_W-1:0] mbt_zrf_entry_a_s15;
  reg                        mbt_zrf_apb_read_s1;

  assign mbt_zrf_read_a = mbt_zrf_valid_pipe[12];
  assign mbt_zrf_read_b = mbt_zrf_valid_pipe[13];
  assign mbt_zrf_view_read = mbt_zrf_read_a || mbt_zrf_read_b;
  assign mbt_zrf_apb_go = mbt_reg_ztab_req && !mbt_zrf_view_read;
  assign mbt_zrf_ram_en = mbt_zrf_view_read || mbt_zrf_apb_go;
  assign mbt_zrf_ram_we = mbt_zrf_apb_go && mbt_reg_ztab_we;
  assign mbt_zrf_ram_addr  = mbt_zrf_read_a ? mbt_zrf_index_s12 :
      mbt_zrf_read_b ? mbt_zrf_index_next_s13 : mbt_reg_ztab_addr;

  mbt_ram_sp #(
      .DEPTH (MBT_ZRF_DEPTH),
      .WIDTH (MBT_ZTAB_W),
      .ADDR_W(MBT_ZTAB_AW)
  ) u_ram (
      .clk  (clk),
      .en   (mbt_zrf_ram_en),
      .we   (mbt_zrf_ram_we),
      .addr (mbt_zrf_ram_addr),
      .wdata(mbt_reg_ztab_wdata),
      .rdata(mbt_zrf_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_index_next_s13 <= {MBT_ZTAB_AW{1'b0}};
      mbt_zrf_frac_s13       <= {MBT_ZRF_ZFRAC_W{1'b0}};
      mbt_zrf_frac_s14       <= {MBT_ZRF_ZFRAC_W{1'b0}};
      mbt_zrf_frac_s15       <= {MBT_ZRF_ZFRAC_W{1'b0}};
      mbt_zrf_entry_a_s14    <= {MBT_ZTAB_W{1'b0}};
      mbt_zrf_entry_a_s15    <= {MBT_ZTAB_W{1'b0}};
      mbt_zrf_apb_read_s1    <= 1'b0;
      mbt_zrf_ztab_rdata     <= {MBT_ZTAB_W{1'b0}};
    end else begin
      mbt_zrf_index_next_s13 <= mbt_zrf_index_next_s12;
      mbt_zrf_frac_s13       <= mbt_zrf_frac_s12;
      mbt_zrf_frac_s14       <= mbt_zrf_frac_s13;
      mbt_zrf_frac_s15       <= mbt_zrf_frac_s14;
      mbt_zrf_entry_a_s14    <= mbt_zrf_ram_rdata;
      mbt_zrf_entry_a_s15    <= mbt_zrf_entry_a_s14;
      mbt_zrf_apb_read_s1    <= mbt_zrf_apb_go && !mbt_reg_ztab_we;
      if (mbt_zrf_apb_read_s1) begin
        mbt_zrf_ztab_rdata <= mbt_zrf_ram_rdata;
      end
    end
  end

  // ==========================================================================
  // Stages 15 to 17: interpolation
  // ==========================================================================
  reg signed  [  MBT_ZTAB_W:0] mbt_zrf_diff_s15;
  reg         [MBT_ZTAB_W-1:0] mbt_zrf_step_s16;
  reg         [MBT_ZTAB_W-1:0] mbt_zrf_entry_a_s16;
  // The rounded product keeps bits 29:14 only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [    PROD_W-1:0] mbt_zrf_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [MBT_ZTAB_W-1:0] mbt_zrf_zfac;

  assign mbt_zrf_prod = mbt_zrf_diff_s15 * $signed({1'b0, mbt_zrf_frac_s15}) + $signed(PROD_HALF);
  assign mbt_zrf_zfac = mbt_zrf_entry_a_s16 + mbt_zrf_step_s16;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_diff_s15    <= {(MBT_ZTAB_W + 1) {1'b0}};
      mbt_zrf_step_s16    <= {MBT_ZTAB_W{1'b0}};
      mbt_zrf_entry_a_s16 <= {MBT_ZTAB_W{1'b0}};
    end else begin
      mbt_zrf_diff_s15 <= $signed({1'b0, mbt_zrf_ram_rdata}) - $signed({1'b0, mbt_zrf_entry_a_s14});
      mbt_zrf_step_s16 <= mbt_zrf_prod[MBT_ZRF_ZFRAC_W+MBT_ZTAB_W-1:MBT_ZRF_ZFRAC_W];
      mbt_zrf_entry_a_s16 <= mbt_zrf_entry_a_s15;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  reg [MBT_COUCH_W-1:0] mbt_zrf_couch_pipe[7:MBT_ZRF_LAT-1];
  integer stage;

  always @(posedge clk) begin
    mbt_zrf_couch_pipe[7] <= mbt_zrf_couch_s6;
    for (stage = 8; stage < MBT_ZRF_LAT; stage = stage + 1) begin
      mbt_zrf_couch_pipe[stage] <= mbt_zrf_couch_pipe[stage-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_zrf_rec_valid <= 1'b0;
      mbt_zrf_rec       <= {MBT_REC_W{1'b0}};
    end else begin
      mbt_zrf_rec_valid <= mbt_zrf_out_fire;
      if (mbt_zrf_out_fire) begin
        mbt_zrf_rec <= mbt_zrf_fifo_head;
        mbt_zrf_rec[MBT_REC_COUCH_LSB+:MBT_COUCH_W] <= mbt_zrf_couch_pipe[MBT_ZRF_LAT-1];
        mbt_zrf_rec[MBT_REC_ZFAC_LSB+:MBT_ZFAC_W] <= mbt_zrf_zfac;
      end
    end
  end

endmodule
