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

  localparam ING_KIND_END = 2'd3;

  // ==========================================================================
  // Sample stream
  // ==========================================================================
  // Token slots are free, bound only by the CLOSE rules below. Each token
  // passes four correction stages. I0, CLOSE and runt ends leave the holding
  // stage at once, a sample waits there for the next token, and a runt end
  // is not sent (lat:ing_latency:stream).
  wire                  tok_valid;
  wire [MBT_KIND_W-1:0] tok_kind;
  reg  [           4:1] token_valid;
  reg  [MBT_KIND_W-1:0] token_kind   [1:4];
  reg                   held_valid;
  reg  [MBT_KIND_W-1:0] held_kind;
  wire                  held_release = held_valid && (held_kind != MBT_KIND_SAMPLE || token_valid[4]);
  reg                   out_valid;
  reg  [MBT_KIND_W-1:0] out_kind;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid <= 4'd0;
      held_valid  <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      token_valid[1] <= tok_valid;
      token_kind[1]  <= tok_kind;
      for (i = 2; i <= 4; i = i + 1) begin
        token_valid[i] <= token_valid[i-1];
        token_kind[i]  <= token_kind[i-1];
      end
      if (token_valid[4]) begin
        held_valid <= 1'b1;
        held_kind  <= token_kind[4];
      end else if (held_release) begin
        held_valid <= 1'b0;
      end
      out_valid <= held_release && (held_kind != ING_KIND_END);
      out_kind  <= held_kind;
    end
  end

  assign mbt_ing_smp_valid = out_valid;
  assign mbt_ing_smp_kind  = out_kind;

  // ==========================================================================
  // Record
  // ==========================================================================
  // A packet that starts while enabled is a candidate. It ends with its
  // TLAST beat or with a view timeout that cuts it, and is accepted with at
  // least 21 beats. Its record leaves in the cycle after the end
  // (lat:ing_latency:stream). Ingest takes a beat in every cycle.
  localparam CLS_NONE = 2'd0;
  localparam CLS_CAND = 2'd1;
  localparam CLS_SKIP = 2'd2;
  localparam CLS_CUT = 2'd3;

  reg  [1:0] packet_class;
  reg  [4:0] packet_beats;
  reg        record_valid;
  wire       cut = mbt_chk_view_timeout && (packet_class == CLS_CAND);
  wire [1:0] class_now = (packet_class == CLS_NONE) ?
      (mbt_reg_enable ? CLS_CAND : CLS_SKIP) : packet_class;
  wire       counted_beat = mbt_das_tvalid && !cut && (class_now == CLS_CAND);
  wire       packet_end = (counted_beat && mbt_das_tlast) || cut;
  wire [5:0] end_beats = {1'b0, packet_beats} + (cut ? 6'd0 : 6'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_class <= CLS_NONE;
      packet_beats <= 5'd0;
      record_valid <= 1'b0;
    end else begin
      record_valid <= packet_end && (end_beats >= MBT_MIN_BEATS);
      if (cut) packet_class <= (mbt_das_tvalid && mbt_das_tlast) ? CLS_NONE : CLS_CUT;
      else if (mbt_das_tvalid) packet_class <= mbt_das_tlast ? CLS_NONE : class_now;
      if (packet_end) packet_beats <= 5'd0;
      else if (counted_beat && packet_beats != 5'd31) packet_beats <= packet_beats + 1'b1;
    end
  end

  assign mbt_ing_rec_valid = record_valid;
  assign mbt_das_tready    = 1'b1;

  // ==========================================================================
  // CLOSE rules
  // ==========================================================================
  // Each record has one CLOSE token, in its own cycle or after the previous
  // record. Records come at least 21 cycles apart, and a CLOSE token at
  // least 20 cycles after the previous one and after the previous record
  // (lat:ing_latency:close).
  localparam SINCE_MAX = 6'd63;

  wire       close_token = tok_valid && (tok_kind == MBT_KIND_CLOSE);
  reg        close_ahead;
  reg  [5:0] since_record;
  reg  [5:0] since_close;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_ahead  <= 1'b0;
      since_record <= SINCE_MAX;
      since_close  <= SINCE_MAX;
    end else begin
      close_ahead  <= (close_ahead || close_token) && !record_valid;
      since_record <= record_valid ? 6'd1 :
          (since_record == SINCE_MAX) ? SINCE_MAX : since_record + 1'b1;
      since_close  <= close_token ? 6'd1 :
          (since_close == SINCE_MAX) ? SINCE_MAX : since_close + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (record_valid) assume (close_ahead || close_token);
      if (close_token) assume (!close_ahead);
      if (record_valid) assume (since_record >= 6'd21);
      if (close_token) assume (since_close >= 6'd20);
      if (close_token) assume (since_record >= 6'd20);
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
    if (rst_n && packet_class == CLS_CAND) begin
      assume (mbt_reg_cfg_nch == nch_seen);
      assume (mbt_reg_cfg_nrg == nrg_seen);
    end
  end

endmodule
