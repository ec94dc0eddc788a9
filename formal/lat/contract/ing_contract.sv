// ============================================================================
// ing_contract.sv : ingest latency contract for the top proof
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

  `include "mbt_defs.vh"
  `include "mbt_ing_defs.vh"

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
  output wire [MBT_GTAB_W-1:0] mbt_ing_gtab_rdata;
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

  // ==========================================================================
  // Stream and record
  // ==========================================================================
  // The model of the ingest proof (ing_model.sv) is the contract. Token
  // slots are free, bound only by the CLOSE rules below, and ingest takes a
  // beat in every cycle. The stream follows the tokens by MBT_ING_TOK_LAT
  // cycles and a record leaves MBT_ING_REC_LAT cycles after its packet ends
  // (lat:ing_latency:stream).
  wire                     tok_valid;
  wire [   MBT_KIND_W-1:0] tok_kind;
  wire                     record_valid;
  wire [MBT_ING_CLS_W-1:0] packet_class;
  wire                     close_with_record;
  wire                     close_once;
  wire                     record_spaced;
  wire                     close_spaced;
  wire                     close_after_record;

  ing_model u_model (
      .clk               (clk),
      .rst_n             (rst_n),
      .tok_valid         (tok_valid),
      .tok_kind          (tok_kind),
      .das_tvalid        (mbt_das_tvalid),
      .das_tlast         (mbt_das_tlast),
      .enable            (mbt_reg_enable),
      .view_timeout      (mbt_chk_view_timeout),
      .rec_valid         (record_valid),
      .out_valid         (mbt_ing_smp_valid),
      .out_kind          (mbt_ing_smp_kind),
      .record_valid      (record_valid),
      .packet_class      (packet_class),
      .close_token       (),
      .close_ahead       (),
      .since_record      (),
      .since_close       (),
      .close_with_record (close_with_record),
      .close_once        (close_once),
      .record_spaced     (record_spaced),
      .close_spaced      (close_spaced),
      .close_after_record(close_after_record)
  );

  assign mbt_ing_rec_valid = record_valid;
  assign mbt_das_tready    = 1'b1;

  // ==========================================================================
  // CLOSE rules
  // ==========================================================================
  // The rules that lat:ing_latency:close proves on the unit
  always @(*) begin
    if (rst_n) begin
      assume (close_with_record);
      assume (close_once);
      assume (record_spaced);
      assume (close_spaced);
      assume (close_after_record);
    end
  end

  // The close proof holds for NCH and NRG in range and held while a packet
  // is in progress
  reg [MBT_NCH_W-1:0] nch_seen;
  reg [MBT_NRG_W-1:0] nrg_seen;

  always @(posedge clk) begin
    nch_seen <= mbt_reg_cfg_nch;
    nrg_seen <= mbt_reg_cfg_nrg;
  end

  always @(*) begin
    assume (mbt_reg_cfg_nch >= 11'd16 && mbt_reg_cfg_nch <= 11'd1024);
    assume (mbt_reg_cfg_nrg >= 4'd1 && mbt_reg_cfg_nrg <= 4'd8);
    if (rst_n && packet_class == MBT_ING_CLS_CAND) begin
      assume (mbt_reg_cfg_nch == nch_seen);
      assume (mbt_reg_cfg_nrg == nrg_seen);
    end
  end

endmodule
