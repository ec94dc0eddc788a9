// ============================================================================
// mbt_ing_frame.v : view framing, CRC check, record and events
// ============================================================================

module mbt_ing_frame (
    clk,
    rst_n,
    mbt_das_tvalid,
    mbt_das_tdata,
    mbt_das_tlast,
    mbt_reg_enable,
    mbt_reg_cfg_nch,
    mbt_reg_cfg_nrg,
    mbt_chk_view_timeout,
    mbt_ing_tok_valid,
    mbt_ing_tok_kind,
    mbt_ing_tok_data,
    mbt_ing_tok_ch,
    mbt_ing_tok_rg,
    mbt_ing_tab_own,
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
  input wire [31:0] mbt_das_tdata;
  input wire mbt_das_tlast;
  input wire mbt_reg_enable;
  input wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  input wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  input wire mbt_chk_view_timeout;
  output reg mbt_ing_tok_valid;
  output reg [MBT_KIND_W-1:0] mbt_ing_tok_kind;
  output wire [MBT_SAMPLE_W-1:0] mbt_ing_tok_data;
  output wire [MBT_ING_CH_W-1:0] mbt_ing_tok_ch;
  output wire [MBT_ING_RG_W-1:0] mbt_ing_tok_rg;
  output wire mbt_ing_tab_own;
  output reg mbt_ing_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_ing_rec;
  output reg mbt_ing_busy;
  output wire [MBT_SEQ_W-1:0] mbt_ing_seq_next;
  output reg mbt_ing_skip_end;
  output reg mbt_ing_evt_valid;
  output reg [MBT_EVT_CODE_W-1:0] mbt_ing_evt_code;
  output reg [MBT_SEQ_W-1:0] mbt_ing_evt_seq;
  output reg [MBT_EVT_DATA_W-1:0] mbt_ing_evt_data;

  localparam [MBT_ING_LEN_W-1:0] RUNT_LEN = MBT_MIN_BEATS;
  localparam [MBT_ING_LEN_W-1:0] LAST_RUNT_POS = MBT_MIN_BEATS - 1;
  localparam [MBT_ING_POS_W-1:0] VIEW_POS = MBT_HDR_VIEW;
  localparam [MBT_ING_POS_W-1:0] ANGLE_POS = MBT_HDR_ANGLE;
  localparam [MBT_ING_POS_W-1:0] COUCH_POS = MBT_HDR_COUCH;
  localparam [MBT_ING_POS_W-1:0] I0_POS = MBT_HDR_I0;

  // ==========================================================================
  // Packet state
  // ==========================================================================
  reg  [MBT_ING_CLS_W-1:0] mbt_ing_cls_q;
  reg  [MBT_ING_LEN_W-1:0] mbt_ing_len_q;
  reg  [ MBT_ING_PH_W-1:0] mbt_ing_ph_q;
  reg  [ MBT_ING_CH_W-1:0] mbt_ing_ch_q;
  reg  [ MBT_ING_RG_W-1:0] mbt_ing_rg_q;
  reg  [             31:0] mbt_ing_crc_q;
  reg                      mbt_ing_end_pend_q;
  reg  [   MBT_KIND_W-1:0] mbt_ing_end_kind_q;
  reg  [    MBT_SEQ_W-1:0] mbt_ing_seq_q;

  // header of the packet in progress
  reg  [   MBT_VIEW_W-1:0] mbt_ing_hdr_view_q;
  reg  [  MBT_ANGLE_W-1:0] mbt_ing_hdr_angle_q;
  reg  [  MBT_COUCH_W-1:0] mbt_ing_hdr_couch_q;

  // record fields
  reg  [    MBT_SEQ_W-1:0] mbt_ing_rec_seq_q;
  reg  [   MBT_VIEW_W-1:0] mbt_ing_rec_view_q;
  reg  [  MBT_ANGLE_W-1:0] mbt_ing_rec_angle_q;
  reg  [  MBT_COUCH_W-1:0] mbt_ing_rec_couch_q;
  reg  [  MBT_FLAGS_W-1:0] mbt_ing_rec_flags_q;

  // beat decode
  wire [             31:0] mbt_ing_crc_next;
  wire                     mbt_ing_first;
  wire                     mbt_ing_timeout;
  wire                     mbt_ing_beat;
  wire [MBT_ING_CLS_W-1:0] mbt_ing_cls_cur;
  wire                     mbt_ing_cand_beat;
  wire                     mbt_ing_last_ch;
  wire                     mbt_ing_last_rg;
  wire                     mbt_ing_crc_match;
  wire [MBT_ING_LEN_W-1:0] mbt_ing_len_inc;
  wire                     mbt_ing_tlast_end;
  wire                     mbt_ing_pkt_end;
  wire                     mbt_ing_runt;
  wire                     mbt_ing_accept;
  wire                     mbt_ing_frame_err;
  wire                     mbt_ing_crc_fail;
  wire [MBT_ING_LEN_W-1:0] mbt_ing_end_len;
  wire [  MBT_FLAGS_W-1:0] mbt_ing_flags;
  reg  [MBT_ING_CLS_W-1:0] mbt_ing_cls_next;

  assign mbt_ing_first = (mbt_ing_cls_q == MBT_ING_CLS_NONE);
  assign mbt_ing_timeout = mbt_chk_view_timeout && (mbt_ing_cls_q == MBT_ING_CLS_CAND);
  assign mbt_ing_beat = mbt_das_tvalid;
  assign mbt_ing_cls_cur = mbt_ing_first ?
      (mbt_reg_enable ? MBT_ING_CLS_CAND : MBT_ING_CLS_SKIP) : mbt_ing_cls_q;
  assign mbt_ing_cand_beat = mbt_ing_beat && !mbt_ing_timeout &&
      (mbt_ing_cls_cur == MBT_ING_CLS_CAND);

  assign mbt_ing_last_ch = ({1'b0, mbt_ing_ch_q} == mbt_reg_cfg_nch - 1'b1);
  assign mbt_ing_last_rg = ({1'b0, mbt_ing_rg_q} == mbt_reg_cfg_nrg - 1'b1);
  assign mbt_ing_crc_match = (mbt_das_tdata == ~mbt_ing_crc_q);
  assign mbt_ing_len_inc = (mbt_ing_len_q == MBT_ING_LEN_MAX) ?
      mbt_ing_len_q : mbt_ing_len_q + 1'b1;

  mbt_crc32_step u_crc (
      .crc_in (mbt_ing_crc_q),
      .data   (mbt_das_tdata),
      .crc_out(mbt_ing_crc_next)
  );

  // ==========================================================================
  // Packet end and verdict
  // ==========================================================================
  // A timeout judges the beats before its cycle. A TLAST judges the packet
  // including its own beat.
  assign mbt_ing_tlast_end = mbt_ing_cand_beat && mbt_das_tlast;
  assign mbt_ing_pkt_end = mbt_ing_tlast_end || mbt_ing_timeout;
  assign mbt_ing_end_len = mbt_ing_timeout ? mbt_ing_len_q : mbt_ing_len_inc;
  assign mbt_ing_runt = mbt_ing_timeout ? (mbt_ing_len_q < RUNT_LEN) :
      (mbt_ing_len_q < LAST_RUNT_POS);
  assign mbt_ing_accept = mbt_ing_pkt_end && !mbt_ing_runt;
  assign mbt_ing_frame_err = mbt_ing_timeout || (mbt_ing_ph_q != MBT_ING_PH_TRL);
  assign mbt_ing_crc_fail = !mbt_ing_frame_err && !mbt_ing_crc_match;

  assign mbt_ing_flags =
      ({{(MBT_FLAGS_W-1){1'b0}}, mbt_ing_frame_err} << MBT_FLG_FRAME_ERR) |
      ({{(MBT_FLAGS_W-1){1'b0}}, mbt_ing_crc_fail} << MBT_FLG_CRC_BAD) |
      ({{(MBT_FLAGS_W-1){1'b0}}, mbt_ing_frame_err || mbt_ing_crc_fail} << MBT_FLG_PRED_ONLY);

  always @(*) begin
    mbt_ing_cls_next = mbt_ing_cls_q;
    if (mbt_ing_timeout) begin
      mbt_ing_cls_next = (mbt_ing_beat && mbt_das_tlast) ? MBT_ING_CLS_NONE : MBT_ING_CLS_CUT;
    end else if (mbt_ing_beat) begin
      mbt_ing_cls_next = mbt_das_tlast ? MBT_ING_CLS_NONE : mbt_ing_cls_cur;
    end
  end

  // ==========================================================================
  // Packet position and CRC
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_cls_q <= MBT_ING_CLS_NONE;
      mbt_ing_len_q <= {MBT_ING_LEN_W{1'b0}};
      mbt_ing_ph_q  <= MBT_ING_PH_HDR;
      mbt_ing_ch_q  <= {MBT_ING_CH_W{1'b0}};
      mbt_ing_rg_q  <= {MBT_ING_RG_W{1'b0}};
      mbt_ing_crc_q <= 32'hFFFFFFFF;
      mbt_ing_busy  <= 1'b0;
    end else begin
      mbt_ing_cls_q <= mbt_ing_cls_next;
      mbt_ing_busy  <= (mbt_ing_cls_next == MBT_ING_CLS_CAND);

      if (mbt_ing_pkt_end) begin
        mbt_ing_len_q <= {MBT_ING_LEN_W{1'b0}};
        mbt_ing_ph_q  <= MBT_ING_PH_HDR;
        mbt_ing_ch_q  <= {MBT_ING_CH_W{1'b0}};
        mbt_ing_rg_q  <= {MBT_ING_RG_W{1'b0}};
        mbt_ing_crc_q <= 32'hFFFFFFFF;
      end else if (mbt_ing_cand_beat) begin
        mbt_ing_len_q <= mbt_ing_len_inc;

        case (mbt_ing_ph_q)
          MBT_ING_PH_HDR: begin
            mbt_ing_crc_q <= mbt_ing_crc_next;
            if (mbt_ing_len_q[MBT_ING_POS_W-1:0] == I0_POS) begin
              mbt_ing_ph_q <= MBT_ING_PH_SMP;
            end
          end
          MBT_ING_PH_SMP: begin
            mbt_ing_crc_q <= mbt_ing_crc_next;
            if (mbt_ing_last_ch) begin
              mbt_ing_ch_q <= {MBT_ING_CH_W{1'b0}};
              mbt_ing_rg_q <= mbt_ing_rg_q + 1'b1;
              if (mbt_ing_last_rg) begin
                mbt_ing_ph_q <= MBT_ING_PH_TRL;
              end
            end else begin
              mbt_ing_ch_q <= mbt_ing_ch_q + 1'b1;
            end
          end
          MBT_ING_PH_TRL: begin
            mbt_ing_ph_q <= MBT_ING_PH_EXCESS;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Header capture
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_hdr_view_q  <= {MBT_VIEW_W{1'b0}};
      mbt_ing_hdr_angle_q <= {MBT_ANGLE_W{1'b0}};
      mbt_ing_hdr_couch_q <= {MBT_COUCH_W{1'b0}};
    end else if (mbt_ing_cand_beat && (mbt_ing_ph_q == MBT_ING_PH_HDR)) begin
      case (mbt_ing_len_q[MBT_ING_POS_W-1:0])
        VIEW_POS: begin
          mbt_ing_hdr_view_q  <= mbt_das_tdata;
          mbt_ing_hdr_angle_q <= {MBT_ANGLE_W{1'b0}};
          mbt_ing_hdr_couch_q <= {MBT_COUCH_W{1'b0}};
        end
        ANGLE_POS: mbt_ing_hdr_angle_q <= mbt_das_tdata[MBT_ANGLE_W-1:0];
        COUCH_POS: mbt_ing_hdr_couch_q <= mbt_das_tdata;
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Token slot
  // ==========================================================================
  // The end of a packet cut short by TLAST takes the slot of the next cycle,
  // because its TLAST beat may already hold a sample. That slot is free: the
  // next beat is the first of a packet and carries no token.
  always @(*) begin
    mbt_ing_tok_valid = 1'b0;
    mbt_ing_tok_kind  = MBT_KIND_SAMPLE;
    if (mbt_ing_end_pend_q) begin
      mbt_ing_tok_valid = 1'b1;
      mbt_ing_tok_kind  = mbt_ing_end_kind_q;
    end else if (mbt_ing_timeout) begin
      mbt_ing_tok_valid = (mbt_ing_ph_q != MBT_ING_PH_EXCESS);
      mbt_ing_tok_kind  = mbt_ing_runt ? MBT_ING_KIND_END : MBT_KIND_CLOSE;
    end else if (mbt_ing_cand_beat) begin
      case (mbt_ing_ph_q)
        MBT_ING_PH_HDR: begin
          mbt_ing_tok_valid = (mbt_ing_len_q[MBT_ING_POS_W-1:0] == I0_POS);
          mbt_ing_tok_kind  = MBT_KIND_I0;
        end
        MBT_ING_PH_SMP: begin
          mbt_ing_tok_valid = 1'b1;
          mbt_ing_tok_kind  = MBT_KIND_SAMPLE;
        end
        MBT_ING_PH_TRL: begin
          mbt_ing_tok_valid = 1'b1;
          mbt_ing_tok_kind  = MBT_KIND_CLOSE;
        end
        default: begin
        end
      endcase
    end
  end

  assign mbt_ing_tok_data = mbt_das_tdata[MBT_SAMPLE_W-1:0];
  assign mbt_ing_tok_ch   = mbt_ing_ch_q;
  assign mbt_ing_tok_rg   = mbt_ing_rg_q;

  // The table belongs to the sample path from the I0 beat to the trailer
  assign mbt_ing_tab_own  = (mbt_ing_cls_q == MBT_ING_CLS_CAND) && (mbt_ing_ph_q == MBT_ING_PH_SMP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_end_pend_q <= 1'b0;
      mbt_ing_end_kind_q <= MBT_ING_KIND_END;
    end else begin
      mbt_ing_end_pend_q <= mbt_ing_tlast_end &&
          ((mbt_ing_ph_q == MBT_ING_PH_HDR) || (mbt_ing_ph_q == MBT_ING_PH_SMP));
      mbt_ing_end_kind_q <= mbt_ing_runt ? MBT_ING_KIND_END : MBT_KIND_CLOSE;
    end
  end

  // ==========================================================================
  // Record, events and sequence number
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ing_seq_q       <= {MBT_SEQ_W{1'b0}};
      mbt_ing_rec_valid   <= 1'b0;
      mbt_ing_rec_seq_q   <= {MBT_SEQ_W{1'b0}};
      mbt_ing_rec_view_q  <= {MBT_VIEW_W{1'b0}};
      mbt_ing_rec_angle_q <= {MBT_ANGLE_W{1'b0}};
      mbt_ing_rec_couch_q <= {MBT_COUCH_W{1'b0}};
      mbt_ing_rec_flags_q <= {MBT_FLAGS_W{1'b0}};
      mbt_ing_evt_valid   <= 1'b0;
      mbt_ing_evt_code    <= MBT_EVT_NONE;
      mbt_ing_evt_seq     <= {MBT_SEQ_W{1'b0}};
      mbt_ing_evt_data    <= {MBT_EVT_DATA_W{1'b0}};
      mbt_ing_skip_end    <= 1'b0;
    end else begin
      mbt_ing_rec_valid <= mbt_ing_accept;
      if (mbt_ing_accept) begin
        mbt_ing_seq_q       <= mbt_ing_seq_q + 1'b1;
        mbt_ing_rec_seq_q   <= mbt_ing_seq_q;
        mbt_ing_rec_view_q  <= mbt_ing_hdr_view_q;
        mbt_ing_rec_angle_q <= mbt_ing_hdr_angle_q;
        mbt_ing_rec_couch_q <= mbt_ing_hdr_couch_q;
        mbt_ing_rec_flags_q <= mbt_ing_flags;
      end

      mbt_ing_evt_valid <= mbt_ing_pkt_end &&
          (mbt_ing_runt || mbt_ing_frame_err || mbt_ing_crc_fail);
      if (mbt_ing_pkt_end) begin
        mbt_ing_evt_seq <= mbt_ing_seq_q;
        if (mbt_ing_runt) begin
          mbt_ing_evt_code <= MBT_EVT_RUNT;
          mbt_ing_evt_data <= {{(MBT_EVT_DATA_W - MBT_ING_LEN_W) {1'b0}}, mbt_ing_end_len};
        end else if (mbt_ing_frame_err) begin
          mbt_ing_evt_code <= MBT_EVT_FRAME_ERR;
          mbt_ing_evt_data <= {{(MBT_EVT_DATA_W - MBT_ING_LEN_W) {1'b0}}, mbt_ing_end_len};
        end else begin
          mbt_ing_evt_code <= MBT_EVT_CRC_FAIL;
          mbt_ing_evt_data <= mbt_das_tdata;
        end
      end

      mbt_ing_skip_end <= mbt_ing_beat && mbt_das_tlast && mbt_reg_enable &&
          (mbt_ing_cls_cur == MBT_ING_CLS_SKIP);
    end
  end

  assign mbt_ing_seq_next = mbt_ing_seq_q;

  // FLAGS is the top field of the record
  assign mbt_ing_rec = {
    mbt_ing_rec_flags_q,
    {(MBT_REC_FLAGS_LSB - MBT_REC_ZFAC_LSB) {1'b0}},
    mbt_ing_rec_couch_q,
    {(MBT_REC_COUCH_LSB - MBT_REC_PANGLE_LSB) {1'b0}},
    mbt_ing_rec_angle_q,
    {(MBT_REC_ANGLE_LSB - MBT_REC_TARGET_LSB) {1'b0}},
    mbt_ing_rec_view_q,
    mbt_ing_rec_seq_q
  };

endmodule
