// ============================================================================
// mbt_ing.v : ingest unit
// ============================================================================

module mbt_ing (
    clk,
    rst_n,
    mbt_das_tvalid,
    mbt_das_tready,
    mbt_das_tdata,
    mbt_das_tlast,
    mbt_reg_enable,
    mbt_reg_cfg_nch,
    mbt_reg_cfg_nrg,
    mbt_reg_gtab_req,
    mbt_reg_gtab_we,
    mbt_reg_gtab_addr,
    mbt_reg_gtab_wdata,
    mbt_ing_gtab_rdata,
    mbt_chk_view_timeout,
    mbt_ing_smp_valid,
    mbt_ing_smp_kind,
    mbt_ing_smp_data,
    mbt_ing_smp_ch,
    mbt_ing_smp_rg,
    mbt_ing_rec_valid,
    mbt_ing_rec,
    mbt_ing_busy,
    mbt_ing_seq_next,
    mbt_ing_skip_end,
    mbt_ing_evt_valid,
    mbt_ing_evt_code,
    mbt_ing_evt_seq,
    mbt_ing_evt_data
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ing_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_das_tvalid;
  output wire mbt_das_tready;
  input wire [31:0] mbt_das_tdata;
  input wire mbt_das_tlast;
  input wire mbt_reg_enable;
  input wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  input wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  input wire mbt_reg_gtab_req;
  input wire mbt_reg_gtab_we;
  input wire [MBT_GTAB_AW-1:0] mbt_reg_gtab_addr;
  input wire [MBT_GTAB_W-1:0] mbt_reg_gtab_wdata;
  output reg [MBT_GTAB_W-1:0] mbt_ing_gtab_rdata;
  input wire mbt_chk_view_timeout;
  output wire mbt_ing_smp_valid;
  output wire [MBT_KIND_W-1:0] mbt_ing_smp_kind;
  output wire [MBT_SAMPLE_W-1:0] mbt_ing_smp_data;
  output wire [MBT_ING_CH_W-1:0] mbt_ing_smp_ch;
  output wire [MBT_ING_RG_W-1:0] mbt_ing_smp_rg;
  output wire mbt_ing_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_ing_rec;
  output wire mbt_ing_busy;
  output wire [MBT_SEQ_W-1:0] mbt_ing_seq_next;
  output wire mbt_ing_skip_end;
  output wire mbt_ing_evt_valid;
  output wire [MBT_EVT_CODE_W-1:0] mbt_ing_evt_code;
  output wire [MBT_SEQ_W-1:0] mbt_ing_evt_seq;
  output wire [MBT_EVT_DATA_W-1:0] mbt_ing_evt_data;

  localparam GTAB_DEPTH = 8192;

  // Ready is the synchronized reset itself, so the first cycle after reset
  // already accepts a beat and no beat is accepted in reset.
  assign mbt_das_tready = rst_n;

  // ==========================================================================
  // Framing
  // ==========================================================================
  wire                    mbt_ing_tok_valid;
  wire [  MBT_KIND_W-1:0] mbt_ing_tok_kind;
  wire [MBT_SAMPLE_W-1:0] mbt_ing_tok_data;
  wire [MBT_ING_CH_W-1:0] mbt_ing_tok_ch;
  wire [MBT_ING_RG_W-1:0] mbt_ing_tok_rg;
  wire                    mbt_ing_tab_own;

  mbt_ing_frame u_frame (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mbt_das_tvalid      (mbt_das_tvalid),
      .mbt_das_tdata       (mbt_das_tdata),
      .mbt_das_tlast       (mbt_das_tlast),
      .mbt_reg_enable      (mbt_reg_enable),
      .mbt_reg_cfg_nch     (mbt_reg_cfg_nch),
      .mbt_reg_cfg_nrg     (mbt_reg_cfg_nrg),
      .mbt_chk_view_timeout(mbt_chk_view_timeout),
      .mbt_ing_tok_valid   (mbt_ing_tok_valid),
      .mbt_ing_tok_kind    (mbt_ing_tok_kind),
      .mbt_ing_tok_data    (mbt_ing_tok_data),
      .mbt_ing_tok_ch      (mbt_ing_tok_ch),
      .mbt_ing_tok_rg      (mbt_ing_tok_rg),
      .mbt_ing_tab_own     (mbt_ing_tab_own),
      .mbt_ing_rec_valid   (mbt_ing_rec_valid),
      .mbt_ing_rec         (mbt_ing_rec),
      .mbt_ing_busy        (mbt_ing_busy),
      .mbt_ing_seq_next    (mbt_ing_seq_next),
      .mbt_ing_skip_end    (mbt_ing_skip_end),
      .mbt_ing_evt_valid   (mbt_ing_evt_valid),
      .mbt_ing_evt_code    (mbt_ing_evt_code),
      .mbt_ing_evt_seq     (mbt_ing_evt_seq),
      .mbt_ing_evt_data    (mbt_ing_evt_data)
  );

  // ==========================================================================
  // Gain, offset and mask table
  // ==========================================================================
  // The sample path owns the table between a candidate's I0 beat and its
  // trailer, and a table request in that time is lost. The register unit
  // never issues one while a candidate is in progress, and the bound checker
  // flags it. The address select comes from flops only, to keep the stream
  // inputs off the RAM address path.
  wire                   mbt_ing_smp_read;
  wire                   mbt_ing_tab_req;
  wire                   mbt_ing_ram_en;
  wire                   mbt_ing_ram_we;
  wire [MBT_GTAB_AW-1:0] mbt_ing_ram_addr;
  wire [ MBT_GTAB_W-1:0] mbt_ing_ram_rdata;
  reg                    mbt_ing_tab_read_q;

  assign mbt_ing_smp_read = mbt_ing_tok_valid && (mbt_ing_tok_kind == MBT_KIND_SAMPLE);
  assign mbt_ing_tab_req  = mbt_reg_gtab_req && !mbt_ing_tab_own;
  assign mbt_ing_ram_en   = mbt_ing_smp_read || mbt_ing_tab_req;
  assign mbt_ing_ram_we   = mbt_ing_tab_req && mbt_reg_gtab_we;
  assign mbt_ing_ram_addr = mbt_ing_tab_own ? {mbt_ing_tok_rg, mbt_ing_tok_ch} : mbt_reg_gtab_addr;

  mbt_ram_sp #(
      .DEPTH (GTAB_DEPTH),
      .WIDTH (MBT_GTAB_W),
      .ADDR_W(MBT_GTAB_AW)
  ) u_gtab (
      .clk  (clk),
      .en   (mbt_ing_ram_en),
      .we   (mbt_ing_ram_we),
      .addr (mbt_ing_ram_addr),
      .wdata(mbt_reg_gtab_wdata),
      .rdata(mbt_ing_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_tab_read_q <= 1'b0;
      mbt_ing_gtab_rdata <= {MBT_GTAB_W{1'b0}};
    end else begin
      mbt_ing_tab_read_q <= mbt_ing_tab_req && !mbt_reg_gtab_we;
      if (mbt_ing_tab_read_q) begin
        mbt_ing_gtab_rdata <= mbt_ing_ram_rdata;
      end
    end
  end

  // ==========================================================================
  // Correction and replacement
  // ==========================================================================
  wire                    mbt_ing_cor_valid_s4;
  wire [  MBT_KIND_W-1:0] mbt_ing_cor_kind_s4;
  wire [MBT_SAMPLE_W-1:0] mbt_ing_cor_data_s4;
  wire                    mbt_ing_cor_bad_s4;
  wire [MBT_ING_CH_W-1:0] mbt_ing_cor_ch_s4;
  wire [MBT_ING_RG_W-1:0] mbt_ing_cor_rg_s4;

  mbt_ing_corr u_corr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mbt_ing_tok_valid   (mbt_ing_tok_valid),
      .mbt_ing_tok_kind    (mbt_ing_tok_kind),
      .mbt_ing_tok_data    (mbt_ing_tok_data),
      .mbt_ing_tok_ch      (mbt_ing_tok_ch),
      .mbt_ing_tok_rg      (mbt_ing_tok_rg),
      .mbt_ing_gtab_word   (mbt_ing_ram_rdata),
      .mbt_ing_cor_valid_s4(mbt_ing_cor_valid_s4),
      .mbt_ing_cor_kind_s4 (mbt_ing_cor_kind_s4),
      .mbt_ing_cor_data_s4 (mbt_ing_cor_data_s4),
      .mbt_ing_cor_bad_s4  (mbt_ing_cor_bad_s4),
      .mbt_ing_cor_ch_s4   (mbt_ing_cor_ch_s4),
      .mbt_ing_cor_rg_s4   (mbt_ing_cor_rg_s4)
  );

  mbt_ing_repl u_repl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mbt_ing_cor_valid_s4(mbt_ing_cor_valid_s4),
      .mbt_ing_cor_kind_s4 (mbt_ing_cor_kind_s4),
      .mbt_ing_cor_data_s4 (mbt_ing_cor_data_s4),
      .mbt_ing_cor_bad_s4  (mbt_ing_cor_bad_s4),
      .mbt_ing_cor_ch_s4   (mbt_ing_cor_ch_s4),
      .mbt_ing_cor_rg_s4   (mbt_ing_cor_rg_s4),
      .mbt_ing_smp_valid   (mbt_ing_smp_valid),
      .mbt_ing_smp_kind    (mbt_ing_smp_kind),
      .mbt_ing_smp_data    (mbt_ing_smp_data),
      .mbt_ing_smp_ch      (mbt_ing_smp_ch),
      .mbt_ing_smp_rg      (mbt_ing_smp_rg)
  );

endmodule
