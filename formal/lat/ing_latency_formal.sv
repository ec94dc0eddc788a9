// ============================================================================
// ing_latency_formal.sv : proof harness, ingest token to sample stream
// ============================================================================

module ing_latency_formal (
    clk,
    das_tvalid,
    das_tdata,
    das_tlast,
    enable,
    nch,
    nrg,
    gtab_req,
    gtab_we,
    gtab_addr,
    gtab_wdata,
    view_timeout
);

  `include "mbt_defs.vh"
  `include "mbt_ing_defs.vh"

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle. Table read data is free
  // (ram_sp_free.sv), and the proof holds for every token stream that the
  // framing produces from any packet sequence.
  input wire clk;
  input wire das_tvalid;
  input wire [31:0] das_tdata;
  input wire das_tlast;
  input wire enable;
  input wire [MBT_NCH_W-1:0] nch;
  input wire [MBT_NRG_W-1:0] nrg;
  input wire gtab_req;
  input wire gtab_we;
  input wire [MBT_GTAB_AW-1:0] gtab_addr;
  input wire [MBT_GTAB_W-1:0] gtab_wdata;
  input wire view_timeout;

  reg  first_cycle = 1'b1;
  wire rst_n = !first_cycle;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ==========================================================================
  // Ingest
  // ==========================================================================
  wire                      das_tready;
  wire [    MBT_GTAB_W-1:0] gtab_rdata;
  wire                      smp_valid;
  wire [    MBT_KIND_W-1:0] smp_kind;
  wire [  MBT_SAMPLE_W-1:0] smp_data;
  wire [  MBT_ING_CH_W-1:0] smp_ch;
  wire [  MBT_ING_RG_W-1:0] smp_rg;
  wire                      rec_valid;
  wire [     MBT_REC_W-1:0] rec;
  wire                      busy;
  wire [     MBT_SEQ_W-1:0] seq_next;
  wire                      skip_end;
  wire                      evt_valid;
  wire [MBT_EVT_CODE_W-1:0] evt_code;
  wire [     MBT_SEQ_W-1:0] evt_seq;
  wire [MBT_EVT_DATA_W-1:0] evt_data;

  mbt_ing u_ing (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mbt_das_tvalid      (das_tvalid),
      .mbt_das_tready      (das_tready),
      .mbt_das_tdata       (das_tdata),
      .mbt_das_tlast       (das_tlast),
      .mbt_reg_enable      (enable),
      .mbt_reg_cfg_nch     (nch),
      .mbt_reg_cfg_nrg     (nrg),
      .mbt_reg_gtab_req    (gtab_req),
      .mbt_reg_gtab_we     (gtab_we),
      .mbt_reg_gtab_addr   (gtab_addr),
      .mbt_reg_gtab_wdata  (gtab_wdata),
      .mbt_ing_gtab_rdata  (gtab_rdata),
      .mbt_chk_view_timeout(view_timeout),
      .mbt_ing_smp_valid   (smp_valid),
      .mbt_ing_smp_kind    (smp_kind),
      .mbt_ing_smp_data    (smp_data),
      .mbt_ing_smp_ch      (smp_ch),
      .mbt_ing_smp_rg      (smp_rg),
      .mbt_ing_rec_valid   (rec_valid),
      .mbt_ing_rec         (rec),
      .mbt_ing_busy        (busy),
      .mbt_ing_seq_next    (seq_next),
      .mbt_ing_skip_end    (skip_end),
      .mbt_ing_evt_valid   (evt_valid),
      .mbt_ing_evt_code    (evt_code),
      .mbt_ing_evt_seq     (evt_seq),
      .mbt_ing_evt_data    (evt_data)
  );

  // ==========================================================================
  // Expected stream and record
  // ==========================================================================
  // The model (ing_model.sv) is the one the top proof takes as the ingest
  // contract. Its stream follows the unit's own tokens, and its CLOSE rules
  // count the unit's records.
  wire                  tok_valid = u_ing.mbt_ing_tok_valid;
  wire [MBT_KIND_W-1:0] tok_kind = u_ing.mbt_ing_tok_kind;
  wire                  out_expected;
  wire [MBT_KIND_W-1:0] out_kind;
  wire                  record_expected;
  wire [MBT_ING_CLS_W-1:0] packet_class;
  wire                  close_token;
  wire                  close_ahead;
  wire [           5:0] since_record;
  wire [           5:0] since_close;
  wire                  close_with_record;
  wire                  close_once;
  wire                  record_spaced;
  wire                  close_spaced;
  wire                  close_after_record;

  ing_model u_model (
      .clk               (clk),
      .rst_n             (rst_n),
      .tok_valid         (tok_valid),
      .tok_kind          (tok_kind),
      .das_tvalid        (das_tvalid),
      .das_tlast         (das_tlast),
      .enable            (enable),
      .view_timeout      (view_timeout),
      .rec_valid         (rec_valid),
      .out_valid         (out_expected),
      .out_kind          (out_kind),
      .record_valid      (record_expected),
      .packet_class      (packet_class),
      .close_token       (close_token),
      .close_ahead       (close_ahead),
      .since_record      (since_record),
      .since_close       (since_close),
      .close_with_record (close_with_record),
      .close_once        (close_once),
      .record_spaced     (record_spaced),
      .close_spaced      (close_spaced),
      .close_after_record(close_after_record)
  );

  wire                  held_valid = u_model.held_valid;
  wire [MBT_KIND_W-1:0] held_kind = u_model.held_kind;
  wire [           4:0] packet_beats = u_model.packet_beats;
  wire                  cut = u_model.cut;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (smp_valid == out_expected);
      if (out_expected) assert (smp_kind == out_kind);

      // I0, CLOSE and runt ends leave the holding stage in the cycle they
      // enter it, one cycle less than the stream latency after their token
      if (held_valid && held_kind != MBT_KIND_SAMPLE) assert (u_model.held_age == MBT_ING_TOK_LAT - 1);

      assert (rec_valid == record_expected);
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  // Samples and CLOSE reach the stream, and records leave after a TLAST end
  // and after a cut.
  reg cut_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_seen <= 1'b0;
    end else begin
      cut_seen <= cut;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (smp_valid && smp_kind == MBT_KIND_SAMPLE);
      cover (smp_valid && smp_kind == MBT_KIND_CLOSE);
      cover (rec_valid && !cut_seen);
      cover (rec_valid && cut_seen);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_ing.u_corr.mbt_ing_valid_s1 == u_model.token_valid[1]);
      assert (u_ing.u_corr.mbt_ing_valid_s2 == u_model.token_valid[2]);
      assert (u_ing.u_corr.mbt_ing_valid_s3 == u_model.token_valid[3]);
      assert (u_ing.mbt_ing_cor_valid_s4 == u_model.token_valid[4]);
      if (u_model.token_valid[1]) assert (u_ing.u_corr.mbt_ing_kind_s1 == u_model.token_kind[1]);
      if (u_model.token_valid[2]) assert (u_ing.u_corr.mbt_ing_kind_s2 == u_model.token_kind[2]);
      if (u_model.token_valid[3]) assert (u_ing.u_corr.mbt_ing_kind_s3 == u_model.token_kind[3]);
      if (u_model.token_valid[4]) assert (u_ing.mbt_ing_cor_kind_s4 == u_model.token_kind[4]);
      assert (u_ing.u_repl.mbt_ing_hold_valid_s5 == held_valid);
      assert (u_ing.u_frame.mbt_ing_cls_q == packet_class);
      if (packet_beats != 5'd31) assert (u_ing.u_frame.mbt_ing_len_q == packet_beats);
      else assert (u_ing.u_frame.mbt_ing_len_q >= 16'd31);
      assert (u_ing.mbt_ing_rec_valid == record_expected);
      if (held_valid) assert (u_ing.u_repl.mbt_ing_hold_kind_s5 == held_kind);
    end
  end

`ifdef ING_CLOSE
  // ==========================================================================
  // Record and CLOSE pairing
  // ==========================================================================
  // Each accepted view gives one CLOSE token and one record, the token no
  // later than the record, so CLOSE is on the stream at most
  // MBT_ING_TOK_LAT cycles after the record. The spacing rules of the model
  // need NCH of at least 16, the range of the register.
  wire in_excess = (u_ing.u_frame.mbt_ing_cls_q == MBT_ING_CLS_CAND) &&
                   (u_ing.u_frame.mbt_ing_ph_q == MBT_ING_PH_EXCESS);

  // NCH and NRG are static registers, so they hold while a packet is in
  // progress
  reg [MBT_NCH_W-1:0] nch_seen;
  reg [MBT_NRG_W-1:0] nrg_seen;

  always @(posedge clk) begin
    nch_seen <= nch;
    nrg_seen <= nrg;
  end

  always @(*) begin
    assume (nch >= 11'd16 && nch <= 11'd1024);
    assume (nrg >= 4'd1 && nrg <= 4'd8);
    if (rst_n && u_ing.u_frame.mbt_ing_cls_q == MBT_ING_CLS_CAND) begin
      assume (nch == nch_seen);
      assume (nrg == nrg_seen);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (close_with_record);
      assert (close_once);
      assert (record_spaced);
      assert (close_spaced);
      assert (close_after_record);

      // every spacing above is met with equality
      cover (rec_valid && close_ahead);
      cover (rec_valid && close_token);
      cover (rec_valid && since_record == u_model.RECORD_GAP);
      cover (close_token && since_record == u_model.CLOSE_GAP);
      cover (close_token && since_close == u_model.CLOSE_GAP);

      // induction invariants
      if (u_ing.u_frame.mbt_ing_cls_q != MBT_ING_CLS_CAND) begin
        assert (u_ing.u_frame.mbt_ing_ph_q == MBT_ING_PH_HDR);
        assert (u_ing.u_frame.mbt_ing_ch_q == 10'd0);
        assert (u_ing.u_frame.mbt_ing_rg_q == 3'd0);
        assert (packet_beats == 5'd0);
      end
      if (u_ing.u_frame.mbt_ing_cls_q == MBT_ING_CLS_CAND) begin
        case (u_ing.u_frame.mbt_ing_ph_q)
          MBT_ING_PH_HDR: begin
            assert (u_ing.u_frame.mbt_ing_len_q <= 16'd3);
            assert (u_ing.u_frame.mbt_ing_ch_q == 10'd0);
            assert (u_ing.u_frame.mbt_ing_rg_q == 3'd0);
          end
          MBT_ING_PH_SMP: begin
            assert ({1'b0, u_ing.u_frame.mbt_ing_ch_q} < nch);
            assert ({1'b0, u_ing.u_frame.mbt_ing_rg_q} < nrg);
            assert (u_ing.u_frame.mbt_ing_len_q ==
                    16'd4 + u_ing.u_frame.mbt_ing_rg_q * nch + u_ing.u_frame.mbt_ing_ch_q);
          end
          MBT_ING_PH_TRL: assert (u_ing.u_frame.mbt_ing_len_q == 16'd4 + nrg * nch);
          default: assert (u_ing.u_frame.mbt_ing_len_q >= 16'd21);
        endcase
      end
      assert ({1'b0, packet_beats} <= since_record);
      if (!in_excess) assert ({1'b0, packet_beats} <= since_close);
      assert (in_excess == (close_ahead && !record_expected));
      if (close_ahead) assert (in_excess || record_expected);
    end
  end
`endif

endmodule
