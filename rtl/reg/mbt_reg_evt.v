// ============================================================================
// mbt_reg_evt.v : event source queues, arbiter and event FIFO
// ============================================================================

module mbt_reg_evt (
    clk,
    rst_n,
    mbt_ing_evt_valid,
    mbt_ing_evt_code,
    mbt_ing_evt_seq,
    mbt_ing_evt_data,
    mbt_lim_evt_valid,
    mbt_lim_evt_code,
    mbt_lim_evt_seq,
    mbt_lim_evt_data,
    mbt_chk_evt_valid,
    mbt_chk_evt_code,
    mbt_chk_evt_seq,
    mbt_chk_evt_data,
    mbt_glk_evt_valid,
    mbt_glk_evt_code,
    mbt_glk_evt_seq,
    mbt_glk_evt_data,
    mbt_ecg_evt_valid,
    mbt_ecg_evt_code,
    mbt_ecg_evt_data,
    mbt_reg_own_seq,
    mbt_reg_apb_evt_push,
    mbt_reg_apb_evt_data,
    mbt_reg_apb_evt_free,
    mbt_reg_val_evt_push,
    mbt_reg_val_evt_code,
    mbt_reg_val_evt_data,
    mbt_reg_val_evt_free,
    mbt_reg_done_evt_push,
    mbt_reg_done_evt_data,
    mbt_reg_rot_evt_push,
    mbt_reg_rot_evt_data,
    mbt_reg_evt_pop,
    mbt_reg_evt_drops_clear,
    mbt_reg_evt_empty,
    mbt_reg_evt_count,
    mbt_reg_evt_head_code,
    mbt_reg_evt_head_seq,
    mbt_reg_evt_head_data,
    mbt_reg_evt_drops,
    mbt_reg_evt_dropped
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter ECG_ON = 1;

  localparam DROPS_W = 32;

  input wire clk;
  input wire rst_n;

  // unit sources
  input wire mbt_ing_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_ing_evt_code;
  input wire [MBT_SEQ_W-1:0] mbt_ing_evt_seq;
  input wire [MBT_EVT_DATA_W-1:0] mbt_ing_evt_data;
  input wire mbt_lim_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_lim_evt_code;
  input wire [MBT_SEQ_W-1:0] mbt_lim_evt_seq;
  input wire [MBT_EVT_DATA_W-1:0] mbt_lim_evt_data;
  input wire mbt_chk_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_chk_evt_code;
  input wire [MBT_SEQ_W-1:0] mbt_chk_evt_seq;
  input wire [MBT_EVT_DATA_W-1:0] mbt_chk_evt_data;
  input wire mbt_glk_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_glk_evt_code;
  input wire [MBT_SEQ_W-1:0] mbt_glk_evt_seq;
  input wire [MBT_EVT_DATA_W-1:0] mbt_glk_evt_data;
  input wire mbt_ecg_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  input wire [MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;

  // own events
  input wire [MBT_SEQ_W-1:0] mbt_reg_own_seq;
  input wire mbt_reg_apb_evt_push;
  input wire [MBT_EVT_DATA_W-1:0] mbt_reg_apb_evt_data;
  output wire mbt_reg_apb_evt_free;
  input wire mbt_reg_val_evt_push;
  input wire [MBT_EVT_CODE_W-1:0] mbt_reg_val_evt_code;
  input wire [MBT_EVT_DATA_W-1:0] mbt_reg_val_evt_data;
  output wire mbt_reg_val_evt_free;
  input wire mbt_reg_done_evt_push;
  input wire [MBT_EVT_DATA_W-1:0] mbt_reg_done_evt_data;
  input wire mbt_reg_rot_evt_push;
  input wire [MBT_EVT_DATA_W-1:0] mbt_reg_rot_evt_data;

  // software side
  input wire mbt_reg_evt_pop;
  input wire mbt_reg_evt_drops_clear;
  output wire mbt_reg_evt_empty;
  output wire [MBT_EVT_FIFO_CNT_W-1:0] mbt_reg_evt_count;
  output wire [MBT_EVT_CODE_W-1:0] mbt_reg_evt_head_code;
  output wire [MBT_SEQ_W-1:0] mbt_reg_evt_head_seq;
  output wire [MBT_EVT_DATA_W-1:0] mbt_reg_evt_head_data;
  output reg [DROPS_W-1:0] mbt_reg_evt_drops;
  output wire mbt_reg_evt_dropped;

  localparam UNITS = MBT_EVT_UNIT_SOURCES;
  localparam SEL_W = 2;
  localparam DROP_W = 4;
  localparam CHK = MBT_EVT_CHK_SOURCE;
  localparam FIFO_AW = MBT_EVT_FIFO_CNT_W - 1;

  // ==========================================================================
  // Unit source queues
  // ==========================================================================
  wire [UNITS-1:0] mbt_reg_src_valid;
  wire [MBT_EVT_W*UNITS-1:0] mbt_reg_src_event;
  wire [UNITS-1:0] mbt_reg_src_empty;
  wire [UNITS-1:0] mbt_reg_src_full;
  wire [UNITS-1:0] mbt_reg_src_pop;
  wire [MBT_EVT_W*UNITS-1:0] mbt_reg_src_head;
  wire [UNITS-1:0] mbt_reg_src_drop;

  assign mbt_reg_src_valid = {
    mbt_glk_evt_valid, mbt_chk_evt_valid, mbt_lim_evt_valid, mbt_ing_evt_valid
  };
  assign mbt_reg_src_event = {
    mbt_glk_evt_data,
    mbt_glk_evt_seq,
    mbt_glk_evt_code,
    mbt_chk_evt_data,
    mbt_chk_evt_seq,
    mbt_chk_evt_code,
    mbt_lim_evt_data,
    mbt_lim_evt_seq,
    mbt_lim_evt_code,
    mbt_ing_evt_data,
    mbt_ing_evt_seq,
    mbt_ing_evt_code
  };

  // Fill levels are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_EVT_SRC_CNT_W*UNITS-1:0] mbt_reg_src_count;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < UNITS; g = g + 1) begin : g_src
      mbt_fifo #(
          .WIDTH  (MBT_EVT_W),
          .DEPTH  (MBT_EVT_SRC_DEPTH),
          .COUNT_W(MBT_EVT_SRC_CNT_W)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (mbt_reg_src_valid[g]),
          .push_data(mbt_reg_src_event[g*MBT_EVT_W+:MBT_EVT_W]),
          .pop      (mbt_reg_src_pop[g]),
          .pop_data (mbt_reg_src_head[g*MBT_EVT_W+:MBT_EVT_W]),
          .empty    (mbt_reg_src_empty[g]),
          .full     (mbt_reg_src_full[g]),
          .count    (mbt_reg_src_count[g*MBT_EVT_SRC_CNT_W+:MBT_EVT_SRC_CNT_W])
      );

      assign mbt_reg_src_drop[g] = mbt_reg_src_valid[g] && mbt_reg_src_full[g] &&
          !mbt_reg_src_pop[g];
    end
  endgenerate

  // ==========================================================================
  // Own event slots
  // ==========================================================================
  reg mbt_reg_apb_slot_valid;
  reg [MBT_EVT_W-1:0] mbt_reg_apb_slot;
  reg mbt_reg_val_slot_valid;
  reg [MBT_EVT_W-1:0] mbt_reg_val_slot;
  reg mbt_reg_done_slot_valid;
  reg [MBT_EVT_W-1:0] mbt_reg_done_slot;
  wire mbt_reg_rot_slot_valid;
  wire [MBT_EVT_W-1:0] mbt_reg_rot_slot;
  wire mbt_reg_rot_slot_full;
  wire mbt_reg_apb_slot_take;
  wire mbt_reg_val_slot_take;
  wire mbt_reg_done_slot_take;
  wire mbt_reg_done_slot_drop;
  wire mbt_reg_rot_slot_take;
  wire mbt_reg_rot_slot_drop;

  assign mbt_reg_done_slot_drop = mbt_reg_done_evt_push && mbt_reg_done_slot_valid &&
      !mbt_reg_done_slot_take;
  assign mbt_reg_rot_slot_drop  = mbt_reg_rot_evt_push && mbt_reg_rot_slot_full &&
      !mbt_reg_rot_slot_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_apb_slot_valid  <= 1'b0;
      mbt_reg_val_slot_valid  <= 1'b0;
      mbt_reg_done_slot_valid <= 1'b0;
    end else begin
      if (mbt_reg_apb_evt_push && !mbt_reg_apb_slot_valid) begin
        mbt_reg_apb_slot_valid <= 1'b1;
      end else if (mbt_reg_apb_slot_take) begin
        mbt_reg_apb_slot_valid <= 1'b0;
      end

      if (mbt_reg_val_evt_push && !mbt_reg_val_slot_valid) begin
        mbt_reg_val_slot_valid <= 1'b1;
      end else if (mbt_reg_val_slot_take) begin
        mbt_reg_val_slot_valid <= 1'b0;
      end

      if (mbt_reg_done_evt_push && (!mbt_reg_done_slot_valid || mbt_reg_done_slot_take)) begin
        mbt_reg_done_slot_valid <= 1'b1;
      end else if (mbt_reg_done_slot_take) begin
        mbt_reg_done_slot_valid <= 1'b0;
      end
    end
  end

  // Slot contents are data only.
  always @(posedge clk) begin
    if (mbt_reg_apb_evt_push && !mbt_reg_apb_slot_valid) begin
      mbt_reg_apb_slot <= {mbt_reg_apb_evt_data, mbt_reg_own_seq, MBT_EVT_APB_REF};
    end
    if (mbt_reg_val_evt_push && !mbt_reg_val_slot_valid) begin
      mbt_reg_val_slot <= {mbt_reg_val_evt_data, mbt_reg_own_seq, mbt_reg_val_evt_code};
    end
    if (mbt_reg_done_evt_push && (!mbt_reg_done_slot_valid || mbt_reg_done_slot_take)) begin
      mbt_reg_done_slot <= {mbt_reg_done_evt_data, mbt_reg_own_seq, MBT_EVT_COMMIT_DONE};
    end
  end

  // A rotation close can follow the previous one by 15 cycles at the end of a
  // scan, sooner than the own place may come round, so closes wait in a
  // queue of two.
  wire mbt_reg_rot_empty;
  // Fill level is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_EVT_ROT_CNT_W-1:0] mbt_reg_rot_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mbt_fifo #(
      .WIDTH  (MBT_EVT_W),
      .DEPTH  (MBT_EVT_ROT_DEPTH),
      .COUNT_W(MBT_EVT_ROT_CNT_W)
  ) u_rot_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_reg_rot_evt_push),
      .push_data({mbt_reg_rot_evt_data, mbt_reg_own_seq, MBT_EVT_ROT_CLOSE}),
      .pop      (mbt_reg_rot_slot_take),
      .pop_data (mbt_reg_rot_slot),
      .empty    (mbt_reg_rot_empty),
      .full     (mbt_reg_rot_slot_full),
      .count    (mbt_reg_rot_count)
  );

  assign mbt_reg_rot_slot_valid = !mbt_reg_rot_empty;

  // ECG events take the sequence number of the cycle they arrive in, like
  // the own events, and wait in a queue of two. The ECG unit raises at most
  // two in 64 cycles, and the own place moves the head within 25.
  wire mbt_reg_ecg_slot_valid;
  wire [MBT_EVT_W-1:0] mbt_reg_ecg_slot;
  wire mbt_reg_ecg_slot_take;
  wire mbt_reg_ecg_slot_drop;

  generate
    if (ECG_ON != 0) begin : g_ecg_queue
      wire mbt_reg_ecg_empty;
      wire mbt_reg_ecg_full;
      // Fill level is watched by the bound checker only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MBT_EVT_ECG_CNT_W-1:0] mbt_reg_ecg_count;
      /* verilator lint_on UNUSEDSIGNAL */

      mbt_fifo #(
          .WIDTH  (MBT_EVT_W),
          .DEPTH  (MBT_EVT_ECG_DEPTH),
          .COUNT_W(MBT_EVT_ECG_CNT_W)
      ) u_ecg_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (mbt_ecg_evt_valid),
          .push_data({mbt_ecg_evt_data, mbt_reg_own_seq, mbt_ecg_evt_code}),
          .pop      (mbt_reg_ecg_slot_take),
          .pop_data (mbt_reg_ecg_slot),
          .empty    (mbt_reg_ecg_empty),
          .full     (mbt_reg_ecg_full),
          .count    (mbt_reg_ecg_count)
      );

      assign mbt_reg_ecg_slot_valid = !mbt_reg_ecg_empty;
      assign mbt_reg_ecg_slot_drop  = mbt_ecg_evt_valid && mbt_reg_ecg_full && !mbt_reg_ecg_slot_take;
    end else begin : g_no_ecg_queue
      // Read only by the ECG queue
      /* verilator lint_off UNUSEDSIGNAL */
      wire mbt_reg_unused_ecg = |{mbt_ecg_evt_valid, mbt_ecg_evt_code, mbt_ecg_evt_data,
          mbt_reg_ecg_slot_take};
      /* verilator lint_on UNUSEDSIGNAL */
      assign mbt_reg_ecg_slot_valid = 1'b0;
      assign mbt_reg_ecg_slot       = {MBT_EVT_W{1'b0}};
      assign mbt_reg_ecg_slot_drop  = 1'b0;
    end
  endgenerate

  assign mbt_reg_apb_evt_free = !mbt_reg_apb_slot_valid;
  assign mbt_reg_val_evt_free = !mbt_reg_val_slot_valid;

  // ==========================================================================
  // Arbiter, five places round robin
  // ==========================================================================
  // Places 0 to 3 are the unit queues and place 4 the own events, taken only
  // when an own event waits, so a flood of unit events delays an own event
  // but cannot hold it. Within the own place the order is commit done,
  // rotation close, validation refusal, APB refusal, ECG. The order rotates
  // past a served slot while others wait, because a fixed order would let a
  // refilled slot hold the ones behind it, and starts again at commit done
  // once no other waits.
  localparam PLACES = UNITS + 1;
  localparam PLACE_W = 3;
  localparam OWN_PLACE = UNITS;
  localparam OWNS = 5;
  localparam OWN_W = 3;
  localparam OWN_DONE = 0;
  localparam OWN_ROT = 1;
  localparam OWN_VAL = 2;
  localparam OWN_APB = 3;
  localparam OWN_ECG = 4;

  wire    [     OWNS-1:0] mbt_reg_own_wait;
  wire    [   PLACES-1:0] mbt_reg_place_wait;
  reg     [  PLACE_W-1:0] mbt_reg_rr_next;
  reg                     mbt_reg_grant;
  reg     [  PLACE_W-1:0] mbt_reg_place_sel;
  reg     [    OWN_W-1:0] mbt_reg_own_next;
  reg     [    OWN_W-1:0] mbt_reg_own_sel;
  reg     [     OWNS-1:0] mbt_reg_own_onehot;
  wire                    mbt_reg_unit_grant;
  wire                    mbt_reg_own_grant;
  wire    [    SEL_W-1:0] mbt_reg_unit_sel;
  wire    [    UNITS-1:0] mbt_reg_unit_onehot;
  reg                     mbt_reg_move_valid;
  reg     [MBT_EVT_W-1:0] mbt_reg_move_event;
  integer                 k;
  integer                 n;
  reg     [    PLACE_W:0] mbt_reg_place;
  reg     [      OWN_W:0] mbt_reg_idx;

  assign mbt_reg_own_wait = {
    mbt_reg_ecg_slot_valid,
    mbt_reg_apb_slot_valid,
    mbt_reg_val_slot_valid,
    mbt_reg_rot_slot_valid,
    mbt_reg_done_slot_valid
  };
  assign mbt_reg_place_wait = {(mbt_reg_own_wait != {OWNS{1'b0}}), ~mbt_reg_src_empty};

  // place grant
  always @(*) begin
    mbt_reg_grant     = 1'b0;
    mbt_reg_place_sel = {PLACE_W{1'b0}};
    for (k = 0; k < PLACES; k = k + 1) begin
      mbt_reg_place = {1'b0, mbt_reg_rr_next} + k[PLACE_W:0];
      if (mbt_reg_place >= PLACES[PLACE_W:0]) begin
        mbt_reg_place = mbt_reg_place - PLACES[PLACE_W:0];
      end
      if (!mbt_reg_grant && mbt_reg_place_wait[mbt_reg_place[PLACE_W-1:0]]) begin
        mbt_reg_grant     = 1'b1;
        mbt_reg_place_sel = mbt_reg_place[PLACE_W-1:0];
      end
    end
  end

  // own slot within the own place
  always @(*) begin
    mbt_reg_own_sel    = {OWN_W{1'b0}};
    mbt_reg_own_onehot = {OWNS{1'b0}};
    for (n = OWNS - 1; n >= 0; n = n - 1) begin
      mbt_reg_idx = {1'b0, mbt_reg_own_next} + n[OWN_W:0];
      if (mbt_reg_idx >= OWNS[OWN_W:0]) begin
        mbt_reg_idx = mbt_reg_idx - OWNS[OWN_W:0];
      end
      if (mbt_reg_own_wait[mbt_reg_idx[OWN_W-1:0]]) begin
        mbt_reg_own_sel = mbt_reg_idx[OWN_W-1:0];
      end
    end
    if (mbt_reg_own_grant) begin
      mbt_reg_own_onehot[mbt_reg_own_sel] = 1'b1;
    end
  end

  wire mbt_reg_own_others = ((mbt_reg_own_wait & ~mbt_reg_own_onehot) != {OWNS{1'b0}});

  assign mbt_reg_own_grant = mbt_reg_grant && (mbt_reg_place_sel == OWN_PLACE[PLACE_W-1:0]);
  assign mbt_reg_unit_grant = mbt_reg_grant && !mbt_reg_own_grant;
  assign mbt_reg_unit_sel = mbt_reg_place_sel[SEL_W-1:0];
  assign mbt_reg_unit_onehot = mbt_reg_unit_grant ? ({{(UNITS - 1) {1'b0}}, 1'b1} << mbt_reg_unit_sel) :
      {UNITS{1'b0}};

  // The checker can raise an event in every cycle while clears and causes
  // follow each other, faster than its round-robin turn drains. A full
  // checker queue therefore also moves its head in a cycle granted to
  // another place, as a second event into the FIFO, so it never drops.
  wire mbt_reg_chk_extra = mbt_reg_src_full[CHK] && !mbt_reg_unit_onehot[CHK];

  assign mbt_reg_src_pop = mbt_reg_unit_onehot | ({{(UNITS - 1) {1'b0}}, mbt_reg_chk_extra} << CHK);
  assign mbt_reg_done_slot_take = mbt_reg_own_onehot[OWN_DONE];
  assign mbt_reg_rot_slot_take = mbt_reg_own_onehot[OWN_ROT];
  assign mbt_reg_val_slot_take = mbt_reg_own_onehot[OWN_VAL];
  assign mbt_reg_apb_slot_take = mbt_reg_own_onehot[OWN_APB];
  assign mbt_reg_ecg_slot_take = mbt_reg_own_onehot[OWN_ECG];

  always @(*) begin
    mbt_reg_move_valid = mbt_reg_grant;
    if (mbt_reg_unit_grant) begin
      case (mbt_reg_unit_sel)
        2'd0:    mbt_reg_move_event = mbt_reg_src_head[0*MBT_EVT_W+:MBT_EVT_W];
        2'd1:    mbt_reg_move_event = mbt_reg_src_head[1*MBT_EVT_W+:MBT_EVT_W];
        2'd2:    mbt_reg_move_event = mbt_reg_src_head[2*MBT_EVT_W+:MBT_EVT_W];
        default: mbt_reg_move_event = mbt_reg_src_head[3*MBT_EVT_W+:MBT_EVT_W];
      endcase
    end else begin
      case (mbt_reg_own_sel)
        3'd0:    mbt_reg_move_event = mbt_reg_done_slot;
        3'd1:    mbt_reg_move_event = mbt_reg_rot_slot;
        3'd2:    mbt_reg_move_event = mbt_reg_val_slot;
        3'd3:    mbt_reg_move_event = mbt_reg_apb_slot;
        default: mbt_reg_move_event = mbt_reg_ecg_slot;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_rr_next  <= {PLACE_W{1'b0}};
      mbt_reg_own_next <= {OWN_W{1'b0}};
    end else begin
      if (mbt_reg_grant) begin
        mbt_reg_rr_next <= mbt_reg_own_grant ? {PLACE_W{1'b0}} : mbt_reg_place_sel + 1'b1;
      end
      if (mbt_reg_own_grant) begin
        if (mbt_reg_own_others && (mbt_reg_own_sel != OWN_ECG[OWN_W-1:0])) begin
          mbt_reg_own_next <= mbt_reg_own_sel + 1'b1;
        end else begin
          mbt_reg_own_next <= {OWN_W{1'b0}};
        end
      end
    end
  end

  // ==========================================================================
  // Event FIFO, two writes per cycle
  // ==========================================================================
  reg  [         MBT_EVT_W-1:0] mbt_reg_fifo_mem       [0:MBT_EVT_FIFO_DEPTH-1];
  reg  [           FIFO_AW-1:0] mbt_reg_fifo_wr;
  reg  [           FIFO_AW-1:0] mbt_reg_fifo_rd;
  reg  [MBT_EVT_FIFO_CNT_W-1:0] mbt_reg_fifo_count;
  wire [MBT_EVT_FIFO_CNT_W-1:0] mbt_reg_fifo_room;
  wire                          mbt_reg_fifo_empty;
  wire                          mbt_reg_fifo_pop;
  wire                          mbt_reg_fifo_store;
  wire                          mbt_reg_fifo_store_chk;
  wire [         MBT_EVT_W-1:0] mbt_reg_fifo_head;
  wire [           FIFO_AW-1:0] mbt_reg_fifo_wr_chk;
  wire [           FIFO_AW-1:0] mbt_reg_fifo_wr_next;
  wire [                   1:0] mbt_reg_fifo_drop;

  assign mbt_reg_fifo_empty = (mbt_reg_fifo_count == {MBT_EVT_FIFO_CNT_W{1'b0}});
  assign mbt_reg_fifo_pop = mbt_reg_evt_pop && !mbt_reg_fifo_empty;

  // A pop frees its entry for a write at the same edge. The round-robin
  // event takes a free entry first, and a checker event that moves beside it
  // always has one in front.
  assign mbt_reg_fifo_room = MBT_EVT_FIFO_DEPTH[MBT_EVT_FIFO_CNT_W-1:0] - mbt_reg_fifo_count +
      {{(MBT_EVT_FIFO_CNT_W - 1) {1'b0}}, mbt_reg_fifo_pop};
  assign mbt_reg_fifo_store = mbt_reg_move_valid && (mbt_reg_fifo_room != {MBT_EVT_FIFO_CNT_W{1'b0}});
  assign mbt_reg_fifo_store_chk = mbt_reg_chk_extra &&
      (mbt_reg_fifo_room >= {{(MBT_EVT_FIFO_CNT_W - 2) {1'b0}}, 2'd2});
  assign mbt_reg_fifo_drop = {
    mbt_reg_chk_extra && !mbt_reg_fifo_store_chk, mbt_reg_move_valid && !mbt_reg_fifo_store
  };

  assign mbt_reg_fifo_wr_chk = mbt_reg_fifo_wr + 1'b1;
  assign mbt_reg_fifo_wr_next = mbt_reg_fifo_wr + {{(FIFO_AW - 1) {1'b0}}, mbt_reg_fifo_store} +
      {{(FIFO_AW - 1) {1'b0}}, mbt_reg_fifo_store_chk};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_fifo_wr    <= {FIFO_AW{1'b0}};
      mbt_reg_fifo_rd    <= {FIFO_AW{1'b0}};
      mbt_reg_fifo_count <= {MBT_EVT_FIFO_CNT_W{1'b0}};
    end else begin
      mbt_reg_fifo_wr <= mbt_reg_fifo_wr_next;
      if (mbt_reg_fifo_pop) begin
        mbt_reg_fifo_rd <= mbt_reg_fifo_rd + 1'b1;
      end
      mbt_reg_fifo_count <= mbt_reg_fifo_count +
          {{(MBT_EVT_FIFO_CNT_W - 1) {1'b0}}, mbt_reg_fifo_store} +
          {{(MBT_EVT_FIFO_CNT_W - 1) {1'b0}}, mbt_reg_fifo_store_chk} -
          {{(MBT_EVT_FIFO_CNT_W - 1) {1'b0}}, mbt_reg_fifo_pop};
    end
  end

  // Storage holds data only, so it is not reset.
  always @(posedge clk) begin
    if (mbt_reg_fifo_store) begin
      mbt_reg_fifo_mem[mbt_reg_fifo_wr] <= mbt_reg_move_event;
    end
    if (mbt_reg_fifo_store_chk) begin
      mbt_reg_fifo_mem[mbt_reg_fifo_wr_chk] <= mbt_reg_src_head[CHK*MBT_EVT_W+:MBT_EVT_W];
    end
  end

  assign mbt_reg_fifo_head = mbt_reg_fifo_mem[mbt_reg_fifo_rd];

  // ==========================================================================
  // Drop count
  // ==========================================================================
  wire [DROP_W-1:0] mbt_reg_drops_now;
  wire [ DROPS_W:0] mbt_reg_drops_sum;

  assign mbt_reg_drops_now = {{(DROP_W - 1) {1'b0}}, mbt_reg_fifo_drop[0]} +
      {{(DROP_W - 1) {1'b0}}, mbt_reg_fifo_drop[1]} +
      {{(DROP_W - 1) {1'b0}}, mbt_reg_done_slot_drop} +
      {{(DROP_W - 1) {1'b0}}, mbt_reg_rot_slot_drop} +
      {{(DROP_W - 1) {1'b0}}, mbt_reg_ecg_slot_drop} +
      {{(DROP_W - 1) {1'b0}}, mbt_reg_src_drop[0]} +
          {{(DROP_W - 1) {1'b0}}, mbt_reg_src_drop[1]} +
          {{(DROP_W - 1) {1'b0}}, mbt_reg_src_drop[2]} +
          {{(DROP_W - 1) {1'b0}}, mbt_reg_src_drop[3]};
  assign mbt_reg_drops_sum = {1'b0, mbt_reg_evt_drops} +
      {{(DROPS_W + 1 - DROP_W) {1'b0}}, mbt_reg_drops_now};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_evt_drops <= {DROPS_W{1'b0}};
    end else if (mbt_reg_evt_drops_clear) begin
      mbt_reg_evt_drops <= {{(DROPS_W - DROP_W) {1'b0}}, mbt_reg_drops_now};
    end else if (mbt_reg_drops_now != {DROP_W{1'b0}}) begin
      mbt_reg_evt_drops <= mbt_reg_drops_sum[DROPS_W] ? {DROPS_W{1'b1}} :
          mbt_reg_drops_sum[DROPS_W-1:0];
    end
  end

  assign mbt_reg_evt_dropped = (mbt_reg_drops_now != {DROP_W{1'b0}});
  assign mbt_reg_evt_empty = mbt_reg_fifo_empty;
  assign mbt_reg_evt_count = mbt_reg_fifo_count;
  assign mbt_reg_evt_head_code = mbt_reg_fifo_empty ? {MBT_EVT_CODE_W{1'b0}} :
      mbt_reg_fifo_head[MBT_EVT_CODE_W-1:0];
  assign mbt_reg_evt_head_seq  = mbt_reg_fifo_empty ? {MBT_SEQ_W{1'b0}} :
      mbt_reg_fifo_head[MBT_EVT_CODE_W+:MBT_SEQ_W];
  assign mbt_reg_evt_head_data = mbt_reg_fifo_empty ? {MBT_EVT_DATA_W{1'b0}} :
      mbt_reg_fifo_head[MBT_EVT_CODE_W+MBT_SEQ_W+:MBT_EVT_DATA_W];

endmodule
