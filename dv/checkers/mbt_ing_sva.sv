// ============================================================================
// mbt_ing_sva.sv : ingest assertions
// ============================================================================

module mbt_ing_sva (
    clk,
    rst_n,
    mbt_das_tready,
    mbt_reg_enable,
    mbt_reg_cfg_nch,
    mbt_reg_cfg_nrg,
    mbt_reg_gtab_req,
    mbt_ing_tab_own,
    mbt_ing_smp_valid,
    mbt_ing_smp_kind,
    mbt_ing_smp_data,
    mbt_ing_smp_ch,
    mbt_ing_smp_rg,
    mbt_ing_rec_valid,
    mbt_ing_rec_seq,
    mbt_ing_rec_flags,
    mbt_ing_busy,
    mbt_ing_seq_next,
    mbt_ing_evt_valid,
    mbt_ing_evt_code,
    mbt_ing_hold_valid_s5,
    mbt_ing_hold_smp,
    mbt_ing_cor_valid_s4,
    mbt_ing_tok_valid,
    mbt_ing_tok_kind,
    mbt_ing_accept
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ing_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_das_tready;
  input wire mbt_reg_enable;
  input wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  input wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  input wire mbt_reg_gtab_req;
  input wire mbt_ing_tab_own;
  input wire mbt_ing_smp_valid;
  input wire [MBT_KIND_W-1:0] mbt_ing_smp_kind;
  input wire [MBT_SAMPLE_W-1:0] mbt_ing_smp_data;
  input wire [MBT_ING_CH_W-1:0] mbt_ing_smp_ch;
  input wire [MBT_ING_RG_W-1:0] mbt_ing_smp_rg;
  input wire mbt_ing_rec_valid;
  input wire [MBT_SEQ_W-1:0] mbt_ing_rec_seq;
  input wire [MBT_FLAGS_W-1:0] mbt_ing_rec_flags;
  input wire mbt_ing_busy;
  input wire [MBT_SEQ_W-1:0] mbt_ing_seq_next;
  input wire mbt_ing_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_ing_evt_code;
  input wire mbt_ing_hold_valid_s5;
  input wire mbt_ing_hold_smp;
  input wire mbt_ing_cor_valid_s4;
  input wire mbt_ing_tok_valid;
  input wire [MBT_KIND_W-1:0] mbt_ing_tok_kind;
  input wire mbt_ing_accept;

  // --------------------------------------------------------------------------
  // Stream ready
  // --------------------------------------------------------------------------
  always @(*) begin
    if (!rst_n) begin
      a_tready_low_in_reset : assert (!mbt_das_tready);
    end
  end

  a_tready_high :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_das_tready);

  // --------------------------------------------------------------------------
  // Table port
  // --------------------------------------------------------------------------
  // The register unit issues requests only while disabled and drained, and
  // ingest owns the table only inside a candidate, so the two never meet.
  a_gtab_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(mbt_reg_gtab_req && mbt_ing_tab_own));

  a_gtab_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_reg_gtab_req |-> !mbt_ing_busy);

  // --------------------------------------------------------------------------
  // Sample stream
  // --------------------------------------------------------------------------
  a_smp_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_smp_valid |-> (mbt_ing_smp_kind == MBT_KIND_I0 || mbt_ing_smp_kind == MBT_KIND_SAMPLE ||
                           mbt_ing_smp_kind == MBT_KIND_CLOSE));

  a_smp_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mbt_ing_smp_valid && mbt_ing_smp_kind == MBT_KIND_SAMPLE) |->
      ({1'b0, mbt_ing_smp_ch} < mbt_reg_cfg_nch && {1'b0, mbt_ing_smp_rg} < mbt_reg_cfg_nrg &&
       mbt_ing_smp_data != '0));

  a_smp_no_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mbt_ing_smp_valid && mbt_ing_smp_kind != MBT_KIND_SAMPLE) |->
      (mbt_ing_smp_ch == '0 && mbt_ing_smp_rg == '0));

  a_close_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mbt_ing_smp_valid && mbt_ing_smp_kind == MBT_KIND_CLOSE) |-> mbt_ing_smp_data == '0);

  // Held I0, CLOSE and runt ends leave after one cycle
  a_hold_nonsample_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mbt_ing_hold_valid_s5 && !mbt_ing_hold_smp && !mbt_ing_cor_valid_s4) |=>
      !mbt_ing_hold_valid_s5);

  // --------------------------------------------------------------------------
  // Latency, token to stream and packet end to record
  // --------------------------------------------------------------------------
  // I0 and CLOSE leave a fixed time after their own token, a sample a fixed
  // time after the token that follows it
  bit sample_waits;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sample_waits <= 1'b0;
    else if (mbt_ing_tok_valid) sample_waits <= (mbt_ing_tok_kind == MBT_KIND_SAMPLE);
  end

  a_token_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_tok_valid && (mbt_ing_tok_kind == MBT_KIND_I0 || mbt_ing_tok_kind == MBT_KIND_CLOSE) |->
      ##MBT_ING_TOK_LAT mbt_ing_smp_valid &&
        mbt_ing_smp_kind == $past(mbt_ing_tok_kind, MBT_ING_TOK_LAT));

  a_sample_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_tok_valid && sample_waits |->
      ##MBT_ING_SMP_WAIT mbt_ing_smp_valid && mbt_ing_smp_kind == MBT_KIND_SAMPLE);

  a_record_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_ing_accept |=> mbt_ing_rec_valid);

  // --------------------------------------------------------------------------
  // Record, sequence number and events
  // --------------------------------------------------------------------------
  a_rec_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_ing_rec_valid |=> !mbt_ing_rec_valid);

  a_rec_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_rec_valid |-> mbt_ing_seq_next == mbt_ing_rec_seq + 1'b1);

  a_seq_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mbt_ing_rec_valid |=> (mbt_ing_rec_valid || $stable(
      mbt_ing_seq_next
  )));

  a_rec_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_rec_valid |->
      (!(mbt_ing_rec_flags[MBT_FLG_CRC_BAD] && mbt_ing_rec_flags[MBT_FLG_FRAME_ERR]) &&
       (mbt_ing_rec_flags[MBT_FLG_PRED_ONLY] ==
        (mbt_ing_rec_flags[MBT_FLG_CRC_BAD] || mbt_ing_rec_flags[MBT_FLG_FRAME_ERR]))));

  a_evt_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_evt_valid |->
      (mbt_ing_evt_code == MBT_EVT_RUNT || mbt_ing_evt_code == MBT_EVT_FRAME_ERR ||
       mbt_ing_evt_code == MBT_EVT_CRC_FAIL));

  a_evt_with_rec :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mbt_ing_evt_valid && mbt_ing_evt_code != MBT_EVT_RUNT) |-> mbt_ing_rec_valid);

  a_rec_flag_evt :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_rec_valid |-> (mbt_ing_evt_valid == mbt_ing_rec_flags[MBT_FLG_PRED_ONLY]));

  a_runt_no_rec :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mbt_ing_evt_valid && mbt_ing_evt_code == MBT_EVT_RUNT) |-> !mbt_ing_rec_valid);

  // --------------------------------------------------------------------------
  // One CLOSE per record
  // --------------------------------------------------------------------------
  // Records lead or trail their CLOSE by a few cycles, and views are at least
  // 21 cycles apart, so the two counts never differ by more than one.
  reg  [15:0] close_count;
  reg  [15:0] rec_count;
  wire [15:0] count_diff = close_count - rec_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_count <= 16'd0;
      rec_count   <= 16'd0;
    end else begin
      if (mbt_ing_smp_valid && mbt_ing_smp_kind == MBT_KIND_CLOSE) begin
        close_count <= close_count + 16'd1;
      end
      if (mbt_ing_rec_valid) begin
        rec_count <= rec_count + 16'd1;
      end
    end
  end

  a_close_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_diff == 16'd0 || count_diff == 16'd1 || count_diff == 16'hFFFF));

  // --------------------------------------------------------------------------
  // Record and CLOSE order and spacing
  // --------------------------------------------------------------------------
  // The CLOSE token of a view comes no later than its record. Records are at
  // least one shortest packet apart, and a CLOSE token follows the previous
  // token and the previous record by at least 20 cycles once NCH is in its
  // register range.
  wire      close_token = mbt_ing_tok_valid && (mbt_ing_tok_kind == MBT_KIND_CLOSE);
  bit       close_ahead;
  bit [5:0] since_record;
  bit [5:0] since_close;

  // A record comes in the cycle after the last beat, so the next CLOSE can
  // follow it by one cycle less than a shortest packet. So can a CLOSE cut
  // short by TLAST, which takes the slot after its beat, but only when
  // NCH x NRG changes between the two packets.
  localparam [5:0] CLOSE_GAP = 6'(MBT_MIN_BEATS - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_ahead  <= 1'b0;
      since_record <= 6'd63;
      since_close  <= 6'd63;
    end else begin
      close_ahead <= (close_ahead || close_token) && !mbt_ing_rec_valid;
      if (mbt_ing_rec_valid) since_record <= 6'd1;
      else if (since_record != 6'd63) since_record <= since_record + 6'd1;
      if (close_token) since_close <= 6'd1;
      else if (since_close != 6'd63) since_close <= since_close + 6'd1;
    end
  end

  a_close_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_rec_valid |-> close_ahead || close_token);

  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) close_token |-> !close_ahead);

  a_rec_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbt_ing_rec_valid |-> since_record >= 6'(MBT_MIN_BEATS));

  a_close_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_token && mbt_reg_cfg_nch >= MBT_NCH_W'(MBT_NCH_MIN) |->
      since_close >= CLOSE_GAP && since_record >= CLOSE_GAP);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_crc_fail :
  cover property (@(posedge clk) mbt_ing_evt_valid && mbt_ing_evt_code == MBT_EVT_CRC_FAIL);
  c_frame_err :
  cover property (@(posedge clk) mbt_ing_evt_valid && mbt_ing_evt_code == MBT_EVT_FRAME_ERR);
  c_runt :
  cover property (@(posedge clk) mbt_ing_evt_valid && mbt_ing_evt_code == MBT_EVT_RUNT);
  c_disabled_view :
  cover property (@(posedge clk) mbt_ing_busy && !mbt_reg_enable);
  c_close_after_record :
  cover property (@(posedge clk) close_token && since_record == CLOSE_GAP);

  // The register unit changes NCH and NRG only when the block has drained,
  // so two CLOSE tokens are then at least one shortest packet apart
  c_close_after_close :
  cover property (@(posedge clk) close_token && since_close == 6'(MBT_MIN_BEATS));

endmodule

bind mbt_ing mbt_ing_sva u_ing_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mbt_das_tready       (mbt_das_tready),
    .mbt_reg_enable       (mbt_reg_enable),
    .mbt_reg_cfg_nch      (mbt_reg_cfg_nch),
    .mbt_reg_cfg_nrg      (mbt_reg_cfg_nrg),
    .mbt_reg_gtab_req     (mbt_reg_gtab_req),
    .mbt_ing_tab_own      (mbt_ing_tab_own),
    .mbt_ing_smp_valid    (mbt_ing_smp_valid),
    .mbt_ing_smp_kind     (mbt_ing_smp_kind),
    .mbt_ing_smp_data     (mbt_ing_smp_data),
    .mbt_ing_smp_ch       (mbt_ing_smp_ch),
    .mbt_ing_smp_rg       (mbt_ing_smp_rg),
    .mbt_ing_rec_valid    (mbt_ing_rec_valid),
    .mbt_ing_rec_seq      (mbt_ing_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
    .mbt_ing_rec_flags    (mbt_ing_rec[MBT_REC_FLAGS_LSB+:MBT_FLAGS_W]),
    .mbt_ing_busy         (mbt_ing_busy),
    .mbt_ing_seq_next     (mbt_ing_seq_next),
    .mbt_ing_evt_valid    (mbt_ing_evt_valid),
    .mbt_ing_evt_code     (mbt_ing_evt_code),
    .mbt_ing_hold_valid_s5(u_repl.mbt_ing_hold_valid_s5),
    .mbt_ing_hold_smp     (u_repl.mbt_ing_hold_smp),
    .mbt_ing_cor_valid_s4 (mbt_ing_cor_valid_s4),
    .mbt_ing_tok_valid    (mbt_ing_tok_valid),
    .mbt_ing_tok_kind     (mbt_ing_tok_kind),
    .mbt_ing_accept       (u_frame.mbt_ing_accept)
);
