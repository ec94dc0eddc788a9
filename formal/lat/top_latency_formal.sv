// ============================================================================
// top_latency_formal.sv : proof harness, latency through mbt_top
// ============================================================================
//
// mbt_top is read as it is, with its own join, FIFOs and reset synchronizer.
// Every unit is replaced by a model of its proved latency contract
// (contract/*_contract.sv), which the following runs discharge. Models and
// runs take each figure from the unit's constants in rtl/include.
//
//   Unit        Contract                                       Run
//   ----------  ---------------------------------------------  ------------------------------
//   ingest      record MBT_ING_REC_LAT after TLAST or cut,     lat:ing_latency:stream
//               stream MBT_ING_TOK_LAT after the token, CLOSE  lat:ing_latency:close
//               rules and spacing, one model (ing_model.sv)
//   log         MBT_LOG_LAT, any input                         lat:unit_latency:log, log_min
//   reduce      metric MBT_RED_LAT after CLOSE, any input      lat:unit_latency:red
//   angle       MBT_ANG_LAT, attach one cycle before the       lat:unit_latency:ang
//               output (s9), MBT_ANG_II apart
//   z reference MBT_ZRF_LAT, MBT_ZRF_LAT_OFF without the z     lat:unit_latency:zrf, zrf_min
//               reference, MBT_ZRF_II apart
//   fit         MBT_FIT_LAT, MBT_FIT_II apart                  lat:unit_latency:fit, fit_min
//   modulation  MBT_MOD_LAT, MBT_MOD_II apart                  lat:unit_latency:mod, mod_min
//   limiter     MBT_LIM_LAT, MBT_LIM_II apart                  lat:unit_latency:lim
//   checker     MBT_CHK_LAT, MBT_CHK_II apart                  lat:unit_latency:chk
//   heat        both heat ports MBT_STAT_HEAT_TAP after the    lat:heat_latency:heat
//               final setpoint
//   link        first byte at most MBT_GLK_LAT_BUSY after the  glk:glk_frames:latency
//               record, ready high, records 20 apart
//   join        real RTL, each side at most its queue depth    lat:join_latency:pair
//               ahead
//   ECG gating  weight pushed MBT_ECG_LAT after angle's       ecg:ecg_weight:queue
//               record, queue of MBT_ECG_QUEUE_DEPTH popped by
//               fit's record, MBT_ECG_II apart
//   registers   free outputs, not proved
//
// Nets that a model leaves undriven are free in every cycle, because the
// setundef pass of the .sby script makes them so.

module top_latency_formal #(
    parameter OPTION_ON      = 1,
    parameter ECG_ON         = 1,
    parameter FIRST_BYTE_LAT = 104,
    parameter HEAT_LAT       = 80
) (
    clk,
    das_tvalid,
    das_tdata,
    das_tlast,
    rb_tvalid,
    rb_tdata,
    rb_tuser,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    ecg_trigger,
    pick
);

  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  `include "mbt_ing_defs.vh"
  `include "mbt_log_defs.vh"
  `include "mbt_red_defs.vh"
  `include "mbt_ang_defs.vh"
  `include "mbt_zrf_defs.vh"
  `include "mbt_fit_defs.vh"
  `include "mbt_mod_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"
  `include "mbt_glk_defs.vh"
  `include "mbt_ecg_defs.vh"

  localparam LAT_BOUND  = 192;
  localparam HEAT_BOUND = 83;
  localparam AGE_W      = 8;
  localparam AGE_MAX    = {AGE_W{1'b1}};

  // ==========================================================================
  // Path figures
  // ==========================================================================
  // Ages follow from the units' constants, as the models do. A link model
  // frame starts no earlier than LINK_MIN cycles after its record, which is
  // the model's own structure and part of no unit figure.

  // spacing of the ingest and link models
  localparam RECORD_GAP  = MBT_MIN_BEATS;
  localparam CLOSE_GAP   = 20;
  localparam LINK_GAP    = 20;
  localparam LINK_MIN    = 2;

  // last sample and CLOSE token to the join
  localparam REC_AGE     = MBT_ING_REC_LAT + 1;
  localparam STREAM_AT   = MBT_ING_TOK_LAT;
  localparam REDUCE_AT   = STREAM_AT + MBT_LOG_LAT;
  localparam MET_AT      = REDUCE_AT + MBT_RED_LAT + 1;

  // record to the join
  localparam ZRF_LAT     = (OPTION_ON != 0) ? MBT_ZRF_LAT : MBT_ZRF_LAT_OFF;
  localparam ATTACH_AT   = MBT_ANG_LAT - 1;
  localparam INF         = MBT_ANG_LAT + ZRF_LAT + 1;
  localparam JO_MIN      = INF + 1;
  localparam JO_MAX      = ((INF > MET_AT) ? INF : MET_AT) + 1;
  localparam JOIN_GAP    = (INF >= MET_AT) ? RECORD_GAP : CLOSE_GAP;

  // join to the link and the heat ports
  localparam FIT_AT      = 0;
  localparam MOD_AT      = FIT_AT + MBT_FIT_LAT;
  localparam LIM_AT      = MOD_AT + MBT_MOD_LAT;
  localparam CHK_AT      = LIM_AT + MBT_LIM_LAT;
  localparam GLK_AT      = CHK_AT + MBT_CHK_LAT;
  localparam HEAT_TAP    = MBT_STAT_HEAT_TAP;
  localparam FLIGHT      = MBT_LIM_LAT + MBT_CHK_LAT + HEAT_TAP - 1;
  localparam QUEUE_MAX   = MBT_GLK_LAT_BUSY - 1;

  // history lengths
  localparam NP          = 48;
  localparam NJ          = GLK_AT + LINK_GAP + 1;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle and the command ready is held high.
  // One view, chosen freely by pick, is followed through the block.
  input wire clk;
  input wire das_tvalid;
  input wire [31:0] das_tdata;
  input wire das_tlast;
  input wire rb_tvalid;
  input wire [15:0] rb_tdata;
  input wire [15:0] rb_tuser;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [15:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  input wire ecg_trigger;
  input wire pick;

  reg  first_cycle = 1'b1;
  wire rst_n = !first_cycle;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ==========================================================================
  // Block
  // ==========================================================================
  wire        das_tready;
  wire        rb_tready;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        cmd_tvalid;
  wire [ 7:0] cmd_tdata;
  wire        cmd_tlast;
  wire        irq;
  wire        safe_state;

  mbt_top #(
      .ORGAN_WINDOW_ON  (OPTION_ON),
      .ZREF_ON          (OPTION_ON),
      .OPPOSITE_ON      (OPTION_ON),
      .BEAM_HARDENING_ON(OPTION_ON),
      .READBACK_ON      (OPTION_ON),
      .ECG_ON           (ECG_ON)
  ) u_top (
      .mbt_clk        (clk),
      .mbt_rst_n      (rst_n),
      .mbt_das_tvalid (das_tvalid),
      .mbt_das_tready (das_tready),
      .mbt_das_tdata  (das_tdata),
      .mbt_das_tlast  (das_tlast),
      .mbt_rb_tvalid  (rb_tvalid),
      .mbt_rb_tready  (rb_tready),
      .mbt_rb_tdata   (rb_tdata),
      .mbt_rb_tuser   (rb_tuser),
      .mbt_psel       (psel),
      .mbt_penable    (penable),
      .mbt_pwrite     (pwrite),
      .mbt_paddr      (paddr),
      .mbt_pwdata     (pwdata),
      .mbt_pstrb      (pstrb),
      .mbt_pprot      (pprot),
      .mbt_prdata     (prdata),
      .mbt_pready     (pready),
      .mbt_pslverr    (pslverr),
      .mbt_cmd_tvalid (cmd_tvalid),
      .mbt_cmd_tready (1'b1),
      .mbt_cmd_tdata  (cmd_tdata),
      .mbt_cmd_tlast  (cmd_tlast),
      .mbt_irq        (irq),
      .mbt_safe_state (safe_state),
      .mbt_ecg_trigger(ecg_trigger)
  );

  // ==========================================================================
  // Watched view
  // ==========================================================================
  // Ingest's sequence field is part of no latency contract, so the harness
  // sets bit 0 for the watched record only and follows that bit. The record
  // leaves ingest MBT_ING_REC_LAT cycles after its TLAST beat, and at one
  // beat per cycle the last sample beat is 1 cycle before TLAST, so the
  // count from the last sample is REC_AGE in the record's cycle.
  wire sys_rst_n = u_top.mbt_rst_sync_n;
  wire ing_valid = u_top.mbt_ing_rec_valid;
  wire ing_tag = u_top.mbt_ing_rec[MBT_REC_SEQ_LSB];
  reg  picked;
  wire pick_now = ing_valid && pick && !picked;

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) picked <= 1'b0;
    else if (pick_now) picked <= 1'b1;
  end

  always @(*) begin
    assume (ing_tag == pick_now);
  end

  // ==========================================================================
  // Last sample to first byte
  // ==========================================================================
  // Frames are read at the port. Bytes 0 and 1 carry the sequence number and
  // byte 2 the RESEND flag, so a new frame of the watched view is known in
  // the cycle of its third byte.
  reg  [AGE_W-1:0] lat_age;
  reg              lat_wait;
  reg  [      3:0] byte_index;
  reg  [AGE_W-1:0] first_age;
  reg              first_tag;
  wire             watched_frame = cmd_tvalid && byte_index == 4'd2 && first_tag &&
                                   !cmd_tdata[MBT_FLG_RESEND];

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      lat_age    <= {AGE_W{1'b0}};
      lat_wait   <= 1'b0;
      byte_index <= 4'd0;
      first_age  <= {AGE_W{1'b0}};
      first_tag  <= 1'b0;
    end else begin
      if (pick_now) begin
        lat_wait <= 1'b1;
        lat_age  <= REC_AGE + 1;
      end else if (watched_frame) begin
        lat_wait <= 1'b0;
      end else if (lat_wait && lat_age != AGE_MAX) begin
        lat_age <= lat_age + 1'b1;
      end
      if (cmd_tvalid) byte_index <= cmd_tlast ? 4'd0 : byte_index + 1'b1;
      if (cmd_tvalid && byte_index == 4'd0) begin
        first_age <= lat_age;
        first_tag <= lat_wait && cmd_tdata[MBT_REC_SEQ_LSB];
      end
    end
  end

  always @(posedge clk) begin
    if (sys_rst_n) begin
      if (lat_wait) assert (lat_age <= FIRST_BYTE_LAT + 2);
      if (watched_frame) assert (first_age <= FIRST_BYTE_LAT);
      if (watched_frame) assert (first_age <= LAT_BOUND);
      cover (watched_frame && first_age == FIRST_BYTE_LAT);
    end
  end

  // ==========================================================================
  // Angle attach to heat update
  // ==========================================================================
  // The count starts in the cycle the watched record is in stage s9 of
  // angle, where a commit is attached. Both heat ports must carry its heat
  // within HEAT_LAT cycles. The limiter's port takes the heat that follows
  // the watched final setpoint, because records are further apart than the
  // heat tap.
  wire             s9_tag = u_top.u_ang.s9_valid && u_top.u_ang.s9_seq[0];
  wire             chk_heat_tag = u_top.u_chk.heat_valid && u_top.u_chk.heat_seq[0];
  wire             fin_tag = u_top.mbt_chk_fin_valid && u_top.mbt_chk_rec[MBT_REC_SEQ_LSB];
  wire             lim_heat = u_top.u_lim.heat_valid;
  reg  [AGE_W-1:0] heat_age;
  reg              chk_wait;
  reg              lim_wait;
  reg              fin_seen;

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      heat_age <= {AGE_W{1'b0}};
      chk_wait <= 1'b0;
      lim_wait <= 1'b0;
      fin_seen <= 1'b0;
    end else begin
      if (s9_tag) begin
        heat_age <= 1;
        chk_wait <= 1'b1;
        lim_wait <= 1'b1;
      end else begin
        if (heat_age != AGE_MAX && (chk_wait || lim_wait)) heat_age <= heat_age + 1'b1;
        if (chk_heat_tag) chk_wait <= 1'b0;
        if (lim_heat && fin_seen) lim_wait <= 1'b0;
      end
      if (fin_tag) fin_seen <= 1'b1;
      else if (lim_heat) fin_seen <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sys_rst_n) begin
      if (chk_wait || lim_wait) assert (heat_age <= HEAT_LAT);
      if (chk_wait || lim_wait) assert (heat_age <= HEAT_BOUND);
      cover (chk_heat_tag && lim_heat && fin_seen && heat_age == HEAT_LAT);

    end
  end

  // ==========================================================================
  // Join and heat pair conditions
  // ==========================================================================
  // The join proof assumes that neither side runs more than four ahead, and
  // the heat proof that limiter and checker are connected as there.
  wire join_fire = !u_top.u_join.mbt_join_rec_empty && !u_top.u_join.mbt_join_met_empty;

  always @(posedge clk) begin
    if (sys_rst_n) begin
      if (u_top.mbt_zrf_rec_valid) assert (u_top.u_join.u_rec_fifo.fill < u_top.u_join.DEPTH || join_fire);
      if (u_top.mbt_red_valid) assert (u_top.u_join.u_met_fifo.fill < u_top.u_join.DEPTH || join_fire);
      assert (u_top.u_chk.mbt_mod_rec_valid == u_top.u_lim.mbt_mod_rec_valid);
      assert (u_top.u_chk.mbt_lim_rec_valid == u_top.u_lim.mbt_lim_rec_valid);
      assert (u_top.u_chk.mbt_lim_rec == u_top.u_lim.mbt_lim_rec);
      assert (u_top.u_lim.mbt_chk_fin_valid == u_top.u_chk.mbt_chk_fin_valid);
    end
  end

  // ==========================================================================
  // Induction invariants, history
  // ==========================================================================
  // Two histories carry the invariants: records leaving ingest (age p, with
  // the age of their CLOSE token when they left) and views leaving the join
  // (age k). A record's metric is in the join queue from age MET_AT - lead,
  // so it is joined at age max(INF, MET_AT - lead) and leaves the join one
  // cycle later.
  function automatic [5:0] metric_age(input [4:0] lead);
    metric_age = (lead >= MET_AT - 1) ? 6'd1 : MET_AT - lead;
  endfunction

  function automatic [5:0] join_age(input [4:0] lead);
    join_age = (metric_age(lead) > INF) ? metric_age(lead) : INF[5:0];
  endfunction

  wire       close_token = u_top.u_ing.u_model.close_token;
  wire [5:0] since_close = u_top.u_ing.u_model.since_close;
  wire [5:0] since_record = u_top.u_ing.u_model.since_record;
  wire       close_ahead = u_top.u_ing.u_model.close_ahead;
  wire [4:0] lead_now = close_token ? 5'd0 : (since_close > 6'd31) ? 5'd31 : since_close[4:0];

  reg [NP:1] rec_valid_h;
  reg [NP:1] rec_tag_h;
  reg [ 4:0] rec_lead_h [1:NP];
  reg [NJ:0] join_valid_h;
  reg [NJ:0] join_tag_h;
  integer p;
  integer q;
  integer k;

  always @(*) begin
    join_valid_h[0] = u_top.mbt_join_rec_valid;
    join_tag_h[0]   = u_top.mbt_join_rec[MBT_REC_SEQ_LSB];
  end

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      rec_valid_h         <= {NP{1'b0}};
      rec_tag_h           <= {NP{1'b0}};
      join_valid_h[NJ:1]  <= {NJ{1'b0}};
      join_tag_h[NJ:1]    <= {NJ{1'b0}};
    end else begin
      rec_valid_h        <= {rec_valid_h[NP-1:1], ing_valid};
      rec_tag_h          <= {rec_tag_h[NP-1:1], pick_now};
      join_valid_h[NJ:1] <= join_valid_h[NJ-1:0];
      join_tag_h[NJ:1]   <= join_tag_h[NJ-1:0];
    end
  end

  always @(posedge clk) begin
    rec_lead_h[1] <= lead_now;
    for (p = 2; p <= NP; p = p + 1) rec_lead_h[p] <= rec_lead_h[p-1];
  end

  // join age of each record, and the newest view out of the join
  wire [5:0] join_at   [1:NP];
  wire [5:0] metric_at [1:NP];
  reg  [7:0] newest_join;

  genvar age;
  generate
    for (age = 1; age <= NP; age = age + 1) begin : g_join_at
      assign join_at[age]   = join_age(rec_lead_h[age]);
      assign metric_at[age] = metric_age(rec_lead_h[age]);
    end
  endgenerate

  always @(*) begin
    newest_join = 8'd255;
    for (k = NJ; k >= 0; k = k - 1) begin
      if (join_valid_h[k]) newest_join = k;
    end
  end

  // watched record before and after the join
  reg [NP:1] pre_join;
  reg [NJ:0] post_join;
  reg [ 7:0] located;

  always @(*) begin
    located = 8'd0;
    for (p = 1; p <= NP; p = p + 1) begin
      pre_join[p] = rec_valid_h[p] && rec_tag_h[p] && (p <= join_at[p]);
      located = located + pre_join[p];
    end
    for (k = 0; k <= NJ; k = k + 1) begin
      post_join[k] = join_valid_h[k] && join_tag_h[k];
      located = located + post_join[k];
    end
  end

  // ==========================================================================
  // Induction invariants, ingest and join
  // ==========================================================================
  reg [7:0] rec_count;
  reg [7:0] met_count;
  reg [7:0] out_count;
  reg [7:0] close_count;
  reg [7:0] join_count;
  reg       close_stage;
  reg [7:0] newest_rec;

  always @(*) begin
    rec_count = 8'd0;
    met_count = (close_ahead && since_close >= MET_AT) ? 8'd1 : 8'd0;
    out_count = 8'd0;
    newest_rec = 8'd255;
    for (p = NP; p >= 1; p = p - 1) begin
      if (rec_valid_h[p]) begin
        newest_rec = p;
        if (p >= INF && p <= join_at[p]) rec_count = rec_count + 1'b1;
        if (p >= metric_at[p] && p <= join_at[p])
          met_count = met_count + 1'b1;
        if (p == join_at[p] + 1) out_count = out_count + 1'b1;
      end
    end
  end

  // the CLOSE token q cycles old, by stage
  reg [MET_AT-1:1] close_at;

  always @(*) begin
    for (q = 1; q <= STREAM_AT - 2; q = q + 1)
      close_at[q] = u_top.u_ing.u_model.token_valid[q] &&
                    u_top.u_ing.u_model.token_kind[q] == MBT_KIND_CLOSE;
    close_at[STREAM_AT-1] = u_top.u_ing.u_model.held_valid &&
                            u_top.u_ing.u_model.held_kind == MBT_KIND_CLOSE;
    close_at[STREAM_AT] = u_top.u_ing.u_model.out_valid &&
                          u_top.u_ing.u_model.out_kind == MBT_KIND_CLOSE;
    for (q = STREAM_AT + 1; q <= REDUCE_AT; q = q + 1)
      close_at[q] = u_top.u_log.u_delay.valid[q-STREAM_AT] &&
                    u_top.u_log.u_delay.kind[q-STREAM_AT] == MBT_KIND_CLOSE;
    for (q = REDUCE_AT + 1; q <= MET_AT - 1; q = q + 1)
      close_at[q] = u_top.u_red.u_delay.valid[q-REDUCE_AT];
  end

  always @(posedge clk) begin
    if (sys_rst_n) begin
      // record spacing and CLOSE order
      if (newest_rec != 8'd255) assert (since_record == newest_rec);
      else assert (since_record > NP);
      if (close_ahead && since_record != 6'd63) assert (since_close < since_record);
      if (close_ahead && since_record != 6'd63)
        assert ({1'b0, since_record} >= {1'b0, since_close} + CLOSE_GAP);
      for (p = 1; p <= NP; p = p + 1) begin
        for (q = p + 1; q <= NP; q = q + 1) begin
          if (rec_valid_h[p] && rec_valid_h[q]) begin
            assert (q - p >= RECORD_GAP);
            assert (q >= p + rec_lead_h[p] + CLOSE_GAP);
          end
        end
      end

      // CLOSE tokens in flight belong to a record or are the one ahead
      for (q = 1; q <= MET_AT - 1; q = q + 1) begin
        close_count = (close_ahead && since_close == q) ? 8'd1 : 8'd0;
        for (p = 1; p <= NP; p = p + 1) begin
          if (rec_valid_h[p] && p + rec_lead_h[p] == q) close_count = close_count + 1'b1;
        end
        assert (close_at[q] == (close_count != 8'd0));
      end

      // join queues and output
      assert (u_top.u_join.u_rec_fifo.fill == rec_count);
      assert (u_top.u_join.u_met_fifo.fill == met_count);
      assert (u_top.mbt_join_rec_valid == (out_count != 8'd0));
      for (k = 1; k <= NP - JO_MAX; k = k + 1) begin
        join_count = 8'd0;
        for (p = 1; p <= NP; p = p + 1) begin
          if (rec_valid_h[p] && p == join_at[p] + 1 + k) join_count = join_count + 1'b1;
        end
        assert (join_valid_h[k] == (join_count != 8'd0));
      end
      assert (u_top.u_join.u_rec_fifo.wr_ptr ==
              u_top.u_join.u_rec_fifo.rd_ptr + u_top.u_join.u_rec_fifo.fill[1:0]);
      assert (u_top.u_join.u_met_fifo.wr_ptr ==
              u_top.u_join.u_met_fifo.rd_ptr + u_top.u_join.u_met_fifo.fill[1:0]);
      for (p = 1; p <= NP; p = p + 1) begin
        if (rec_valid_h[p] && p >= INF && p <= join_at[p])
          assert (u_top.u_join.u_rec_fifo.mem[u_top.u_join.u_rec_fifo.rd_ptr][MBT_REC_SEQ_LSB] ==
                  rec_tag_h[p]);
        if (rec_valid_h[p] && p == join_at[p] + 1)
          assert (u_top.mbt_join_rec[MBT_REC_SEQ_LSB] == rec_tag_h[p]);
      end

      // angle and z reference
      for (p = 1; p <= MBT_ANG_LAT; p = p + 1) begin
        assert (u_top.u_ang.u_delay.valid[p] == rec_valid_h[p]);
        if (rec_valid_h[p]) assert (u_top.u_ang.u_delay.seq[p][0] == rec_tag_h[p]);
      end
      for (p = 1; p <= ZRF_LAT; p = p + 1) begin
        assert (u_top.u_zrf.u_delay.valid[p] == rec_valid_h[MBT_ANG_LAT+p]);
        if (rec_valid_h[MBT_ANG_LAT+p])
          assert (u_top.u_zrf.u_delay.seq[p][0] == rec_tag_h[MBT_ANG_LAT+p]);
      end
    end
  end

  // input spacing counters, from a history of the unit's input
  function automatic [5:0] since_in(input integer first, input integer gap, input integer join_side);
    integer age;
    begin
      since_in = gap;
      for (age = gap; age >= 1; age = age - 1) begin
        if (join_side ? join_valid_h[first+age] : rec_valid_h[first+age]) since_in = age;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (sys_rst_n) begin
      assert (u_top.u_ang.u_delay.g_spacing.since_in == since_in(0, MBT_ANG_II, 0));
      assert (u_top.u_zrf.u_delay.g_spacing.since_in == since_in(MBT_ANG_LAT, MBT_ZRF_II, 0));
      assert (u_top.u_fit.u_delay.g_spacing.since_in == since_in(FIT_AT, MBT_FIT_II, 1));
      assert (u_top.u_mod.u_delay.g_spacing.since_in == since_in(MOD_AT, MBT_MOD_II, 1));
      assert (u_top.u_lim.u_delay.g_spacing.since_in == since_in(LIM_AT, MBT_LIM_II, 1));
      assert (u_top.u_chk.u_delay.g_spacing.since_in == since_in(CHK_AT, MBT_CHK_II, 1));
      assert (u_top.u_glk.since_rec == since_in(GLK_AT, LINK_GAP, 1));
    end
  end

  // ==========================================================================
  // Induction invariants, after the join
  // ==========================================================================
  always @(posedge clk) begin
    if (sys_rst_n) begin
      // view spacing, also towards records not yet joined
      for (k = 0; k <= NJ; k = k + 1) begin
        for (q = k + 1; q <= NJ && q < k + JOIN_GAP; q = q + 1) begin
          assert (!(join_valid_h[k] && join_valid_h[q]));
        end
      end
      for (p = 1; p <= NP; p = p + 1) begin
        if (newest_join != 8'd255 && rec_valid_h[p] && p <= join_at[p])
          assert (newest_join + join_at[p] + 1 - p >= JOIN_GAP);
      end

      // fixed pipelines
      for (k = 1; k <= MBT_FIT_LAT; k = k + 1) begin
        assert (u_top.u_fit.u_delay.valid[k] == join_valid_h[FIT_AT+k]);
        if (join_valid_h[FIT_AT+k]) assert (u_top.u_fit.u_delay.seq[k][0] == join_tag_h[FIT_AT+k]);
      end
      for (k = 1; k <= MBT_MOD_LAT; k = k + 1) begin
        assert (u_top.u_mod.u_delay.valid[k] == join_valid_h[MOD_AT+k]);
        if (join_valid_h[MOD_AT+k]) assert (u_top.u_mod.u_delay.seq[k][0] == join_tag_h[MOD_AT+k]);
      end
      for (k = 1; k <= FLIGHT; k = k + 1) begin
        assert (u_top.u_lim.flight[k] == join_valid_h[LIM_AT+k]);
      end
      for (k = 1; k <= MBT_LIM_LAT; k = k + 1) begin
        assert (u_top.u_lim.u_delay.valid[k] == join_valid_h[LIM_AT+k]);
        if (join_valid_h[LIM_AT+k]) assert (u_top.u_lim.u_delay.seq[k][0] == join_tag_h[LIM_AT+k]);
      end
      for (k = 1; k <= MBT_CHK_LAT; k = k + 1) begin
        assert (u_top.u_chk.u_delay.valid[k] == join_valid_h[CHK_AT+k]);
        if (join_valid_h[CHK_AT+k]) assert (u_top.u_chk.u_delay.seq[k][0] == join_tag_h[CHK_AT+k]);
      end
      for (k = 1; k <= HEAT_TAP; k = k + 1) begin
        assert (u_top.u_chk.u_heat.valid[k] == join_valid_h[GLK_AT+k]);
        if (join_valid_h[GLK_AT+k]) assert (u_top.u_chk.u_heat.seq[k][0] == join_tag_h[GLK_AT+k]);
        assert (u_top.u_lim.u_heat.valid[k] == join_valid_h[GLK_AT+k]);
      end

      // link queue and frame
      if (u_top.u_glk.queue_valid) begin
        assert (u_top.u_glk.queue_age == u_top.u_glk.since_rec);
        assert (u_top.u_glk.queue_age <= QUEUE_MAX);
        if (u_top.u_glk.busy) assert (u_top.u_glk.queue_age <= u_top.u_glk.byte_index + 1'b1);
        else assert (u_top.u_glk.queue_age == 5'd1);
      end
      for (k = 1; k <= QUEUE_MAX; k = k + 1) begin
        if (u_top.u_glk.queue_valid && u_top.u_glk.queue_age == k) begin
          assert (join_valid_h[GLK_AT+k]);
          assert (u_top.u_glk.queue_seq[0] == join_tag_h[GLK_AT+k]);
        end
      end
      assert (byte_index == (u_top.u_glk.busy ? u_top.u_glk.byte_index : 4'd0));
    end
  end

  // views reach the link at the closest spacing of the build
  always @(posedge clk) begin
    if (sys_rst_n) begin
      cover (join_valid_h[GLK_AT] && join_valid_h[GLK_AT+JOIN_GAP]);
    end
  end

  // ==========================================================================
  // ECG weight of each view
  // ==========================================================================
  // Angle's record is the sample cycle of the ECG unit, and fit's record
  // pops the weight queue. The weight of every view is in the queue when
  // fit's record pops it, so modulation takes it in the same cycle as the
  // record and it adds nothing to the latency. The view followed by pick
  // finds its own weight at the head.
  localparam SAMPLE_AT = MBT_ANG_LAT;
  localparam PUSH_AT   = SAMPLE_AT + MBT_ECG_LAT;
  localparam POP_AT    = MOD_AT;
  localparam POP_MIN   = 25;
  localparam READY_MIN = JO_MIN + POP_AT - SAMPLE_AT;

  generate
    if (ECG_ON != 0) begin : g_ecg_queue
      wire       pop = u_top.mbt_fit_rec_valid;
      wire [3:0] fill = u_top.g_ecg.u_ecg.fill;
      reg  [7:0] waiting;
      reg  [7:0] pending;
      reg  [7:0] older;
      reg  [7:0] place;
      reg        watched_pending;
      reg        watched_queued;
      integer    a;
      integer    b;

      // records sampled and not popped, and those still in the unit
      always @(*) begin
        waiting = 8'd0;
        pending = 8'd0;
        watched_pending = 1'b0;
        watched_queued = 1'b0;
        older = 8'd0;
        place = 8'd0;
        for (a = SAMPLE_AT + 1; a <= NP; a = a + 1) begin
          if (rec_valid_h[a] && a <= join_at[a]) waiting = waiting + 1'b1;
        end
        for (b = 0; b <= POP_AT; b = b + 1) waiting = waiting + join_valid_h[b];
        for (a = SAMPLE_AT + 1; a <= PUSH_AT; a = a + 1) begin
          pending = pending + rec_valid_h[a];
          if (rec_valid_h[a] && rec_tag_h[a]) watched_pending = 1'b1;
        end
        for (a = SAMPLE_AT + 1; a <= NP; a = a + 1) begin
          if (pre_join[a] && !watched_pending) begin
            watched_queued = 1'b1;
            older = 8'd0;
            for (b = a + 1; b <= NP; b = b + 1) begin
              if (rec_valid_h[b] && b <= join_at[b]) older = older + 1'b1;
            end
            for (b = 0; b <= POP_AT; b = b + 1) older = older + join_valid_h[b];
            place = older;
          end
        end
        for (b = 0; b <= POP_AT; b = b + 1) begin
          if (post_join[b] && !watched_pending) begin
            watched_queued = 1'b1;
            older = 8'd0;
            for (a = b + 1; a <= POP_AT; a = a + 1) older = older + join_valid_h[a];
            place = older;
          end
        end
      end

      always @(posedge clk) begin
        if (sys_rst_n) begin
          // the weight is queued before its view pops it
          if (pop) begin
            assert (fill != 4'd0);
            assert (u_top.g_ecg.u_ecg.head_seq[0] == u_top.mbt_fit_rec[MBT_REC_SEQ_LSB]);
          end

          // record pipeline, queue and its rules against the histories
          for (a = 1; a <= MBT_ECG_LAT; a = a + 1) begin
            assert (u_top.g_ecg.u_ecg.u_delay.valid[a] == rec_valid_h[SAMPLE_AT+a]);
            if (rec_valid_h[SAMPLE_AT+a])
              assert (u_top.g_ecg.u_ecg.u_delay.seq[a][0] == rec_tag_h[SAMPLE_AT+a]);
          end
          for (a = 1; a < POP_MIN; a = a + 1)
            assert (u_top.g_ecg.u_ecg.sampled[a] == rec_valid_h[SAMPLE_AT+a]);
          assert (u_top.g_ecg.u_ecg.u_delay.g_spacing.since_in == since_in(SAMPLE_AT, MBT_ECG_II, 0));
          assert (u_top.g_ecg.u_ecg.waiting == waiting);
          assert (fill == waiting - pending);
          for (a = 0; a < MBT_ECG_QUEUE_DEPTH; a = a + 1) begin
            if (a < fill)
              assert (u_top.g_ecg.u_ecg.queue_seq[a][0] == (watched_queued && place == a));
          end
          if (watched_queued) assert (place < fill);
        end
      end

      // The watched view pops its weight at least READY_MIN cycles after its
      // sample cycle, which is READY_MIN - MBT_ECG_LAT cycles after the push.
      wire watched_pop = pop && u_top.mbt_fit_rec[MBT_REC_SEQ_LSB];

      always @(posedge clk) begin
        if (sys_rst_n) begin
          for (a = 1; a <= NP; a = a + 1) begin
            if (rec_valid_h[a] && rec_tag_h[a]) assert (lat_wait && lat_age == a + REC_AGE);
          end
          for (b = 0; b <= POP_AT; b = b + 1) if (post_join[b]) assert (lat_wait);
        end
        if (sys_rst_n && watched_pop) begin
          assert (lat_wait && lat_age >= READY_MIN + REC_AGE + SAMPLE_AT);
          cover (lat_age == READY_MIN + REC_AGE + SAMPLE_AT);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Induction invariants, watched view
  // ==========================================================================
  wire       frame_new_tag = u_top.u_glk.busy && u_top.u_glk.frame_seq[0] && !u_top.u_glk.frame_resend;
  wire [3:0] frame_byte = u_top.u_glk.byte_index;
  reg        frame_found;
  reg        queue_found;

  always @(*) begin
    frame_found = 1'b0;
    queue_found = 1'b0;
    for (k = 0; k <= NJ; k = k + 1) begin
      if (post_join[k] && k >= GLK_AT + LINK_MIN + frame_byte &&
          k <= GLK_AT + MBT_GLK_LAT_BUSY + frame_byte)
        frame_found = 1'b1;
      if (post_join[k] && k == GLK_AT + u_top.u_glk.queue_age) queue_found = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sys_rst_n) begin
      assert (located <= 8'd1);
      if (lat_wait || chk_wait) assert (picked);
      if (!picked) begin
        assert (located == 8'd0);
        assert (!(u_top.u_glk.queue_valid && u_top.u_glk.queue_seq[0]));
        assert (!(u_top.u_glk.busy && u_top.u_glk.frame_seq[0]));
        assert (!(u_top.u_glk.sent_any && u_top.u_glk.sent_seq[0]));
      end

      // the count follows the record
      for (p = 1; p <= NP; p = p + 1) begin
        if (lat_wait && pre_join[p]) assert (lat_age == p + REC_AGE);
      end
      for (k = 0; k <= NJ; k = k + 1) begin
        if (lat_wait && post_join[k]) begin
          assert (lat_age >= JO_MIN + k + REC_AGE);
          assert (lat_age <= JO_MAX + k + REC_AGE);
        end
      end
      if (lat_wait) assert (located == 8'd1);

      // a joined record is in the link queue or on the link until known
      for (k = GLK_AT + 1; k <= NJ; k = k + 1) begin
        if (lat_wait && post_join[k])
          assert ((u_top.u_glk.queue_valid && u_top.u_glk.queue_seq[0] &&
                   k == GLK_AT + u_top.u_glk.queue_age) ||
                  (frame_new_tag && frame_byte <= 4'd2 &&
                   k >= GLK_AT + LINK_MIN + frame_byte &&
                   k <= GLK_AT + MBT_GLK_LAT_BUSY + frame_byte));
      end
      if (lat_wait && u_top.u_glk.queue_valid && u_top.u_glk.queue_seq[0]) assert (queue_found);
      if (lat_wait && frame_new_tag && frame_byte <= 4'd2) assert (frame_found);
      if (u_top.u_glk.busy && frame_byte >= 4'd1 && frame_byte <= 4'd2) begin
        assert (first_tag == (lat_wait && u_top.u_glk.frame_seq[0]));
        if (first_tag) assert (first_age == lat_age - frame_byte);
      end
      if (lat_wait && u_top.u_glk.busy && u_top.u_glk.frame_seq[0]) assert (!u_top.u_glk.frame_resend);
      if (lat_wait && u_top.u_glk.sent_any && u_top.u_glk.sent_seq[0])
        assert (frame_new_tag && frame_byte <= 4'd2);

      // heat count
      for (p = 1; p <= NP; p = p + 1) begin
        if ((chk_wait || lim_wait) && pre_join[p]) assert (p > ATTACH_AT && heat_age == p - ATTACH_AT);
      end
      for (k = 0; k <= NJ; k = k + 1) begin
        if ((chk_wait || lim_wait) && post_join[k]) begin
          assert (k <= GLK_AT + HEAT_TAP);
          assert (heat_age + ATTACH_AT >= JO_MIN + k);
          assert (heat_age + ATTACH_AT <= JO_MAX + k);
        end
        if (post_join[k] && k >= GLK_AT + 1 && k <= GLK_AT + HEAT_TAP) assert (fin_seen);
      end
      if (fin_seen) assert (|post_join[GLK_AT+HEAT_TAP:GLK_AT+1]);
      if (chk_wait || lim_wait) assert (located == 8'd1);
      if (chk_wait != lim_wait) assert (0);
    end
  end

endmodule
