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
  output reg [31:0] mbt_reg_evt_drops;
  output wire mbt_reg_evt_dropped;

  localparam UNITS = MBT_EVT_UNIT_SOURCES;
  localparam SEL_W = 2;
  localparam DROP_W = 3;

  // ==========================================================================
  // Unit source queues
  // ==========================================================================
  wire [          UNITS-1:0] src_valid;
  wire [MBT_EVT_W*UNITS-1:0] src_event;
  wire [          UNITS-1:0] src_empty;
  wire [          UNITS-1:0] src_full;
  wire [          UNITS-1:0] src_pop;
  wire [MBT_EVT_W*UNITS-1:0] src_head;
  wire [          UNITS-1:0] src_drop;

  assign src_valid = {mbt_glk_evt_valid, mbt_chk_evt_valid, mbt_lim_evt_valid, mbt_ing_evt_valid};
  assign src_event = {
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
  wire [MBT_EVT_SRC_CNT_W*UNITS-1:0] src_count;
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
          .push     (src_valid[g]),
          .push_data(src_event[g*MBT_EVT_W+:MBT_EVT_W]),
          .pop      (src_pop[g]),
          .pop_data (src_head[g*MBT_EVT_W+:MBT_EVT_W]),
          .empty    (src_empty[g]),
          .full     (src_full[g]),
          .count    (src_count[g*MBT_EVT_SRC_CNT_W+:MBT_EVT_SRC_CNT_W])
      );

      assign src_drop[g] = src_valid[g] && src_full[g] && !src_pop[g];
    end
  endgenerate

  // ==========================================================================
  // Own event slots
  // ==========================================================================
  reg                  apb_slot_valid;
  reg  [MBT_EVT_W-1:0] apb_slot;
  reg                  val_slot_valid;
  reg  [MBT_EVT_W-1:0] val_slot;
  reg                  done_slot_valid;
  reg  [MBT_EVT_W-1:0] done_slot;
  wire                 rot_slot_valid;
  wire [MBT_EVT_W-1:0] rot_slot;
  wire                 rot_slot_full;
  wire                 apb_slot_take;
  wire                 val_slot_take;
  wire                 done_slot_take;
  wire                 done_slot_drop;
  wire                 rot_slot_take;
  wire                 rot_slot_drop;

  assign done_slot_drop = mbt_reg_done_evt_push && done_slot_valid && !done_slot_take;
  assign rot_slot_drop  = mbt_reg_rot_evt_push && rot_slot_full && !rot_slot_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_slot_valid  <= 1'b0;
      val_slot_valid  <= 1'b0;
      done_slot_valid <= 1'b0;
    end else begin
      if (mbt_reg_apb_evt_push && !apb_slot_valid) begin
        apb_slot_valid <= 1'b1;
      end else if (apb_slot_take) begin
        apb_slot_valid <= 1'b0;
      end

      if (mbt_reg_val_evt_push && !val_slot_valid) begin
        val_slot_valid <= 1'b1;
      end else if (val_slot_take) begin
        val_slot_valid <= 1'b0;
      end

      if (mbt_reg_done_evt_push && (!done_slot_valid || done_slot_take)) begin
        done_slot_valid <= 1'b1;
      end else if (done_slot_take) begin
        done_slot_valid <= 1'b0;
      end
    end
  end

  // Slot contents are data only.
  always @(posedge clk) begin
    if (mbt_reg_apb_evt_push && !apb_slot_valid) begin
      apb_slot <= {mbt_reg_apb_evt_data, mbt_reg_own_seq, MBT_EVT_APB_REF};
    end
    if (mbt_reg_val_evt_push && !val_slot_valid) begin
      val_slot <= {mbt_reg_val_evt_data, mbt_reg_own_seq, mbt_reg_val_evt_code};
    end
    if (mbt_reg_done_evt_push && (!done_slot_valid || done_slot_take)) begin
      done_slot <= {mbt_reg_done_evt_data, mbt_reg_own_seq, MBT_EVT_COMMIT_DONE};
    end
  end

  // A rotation close can follow the previous one by 15 cycles at the end of a
  // scan, while the unit queues may hold the FIFO for as long, so closes wait
  // in a queue of two.
  wire rot_empty;
  // Fill level is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_EVT_ROT_CNT_W-1:0] rot_count;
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
      .pop      (rot_slot_take),
      .pop_data (rot_slot),
      .empty    (rot_empty),
      .full     (rot_slot_full),
      .count    (rot_count)
  );

  assign rot_slot_valid = !rot_empty;

  assign mbt_reg_apb_evt_free = !apb_slot_valid;
  assign mbt_reg_val_evt_free = !val_slot_valid;

  // ==========================================================================
  // Arbiter, unit queues round robin ahead of the slots
  // ==========================================================================
  reg     [    SEL_W-1:0] rr_next;
  reg                     unit_grant;
  reg     [    SEL_W-1:0] unit_sel;
  reg     [    UNITS-1:0] unit_onehot;
  reg                     move_valid;
  reg     [MBT_EVT_W-1:0] move_event;
  integer                 k;
  reg     [    SEL_W-1:0] idx;

  always @(*) begin
    unit_grant  = 1'b0;
    unit_sel    = {SEL_W{1'b0}};
    unit_onehot = {UNITS{1'b0}};
    for (k = 0; k < UNITS; k = k + 1) begin
      idx = rr_next + k[SEL_W-1:0];
      if (!unit_grant && !src_empty[idx]) begin
        unit_grant = 1'b1;
        unit_sel   = idx;
      end
    end
    if (unit_grant) begin
      unit_onehot[unit_sel] = 1'b1;
    end
  end

  assign src_pop = unit_onehot;
  assign done_slot_take = !unit_grant && done_slot_valid;
  assign rot_slot_take = !unit_grant && !done_slot_valid && rot_slot_valid;
  assign val_slot_take = !unit_grant && !done_slot_valid && !rot_slot_valid && val_slot_valid;
  assign apb_slot_take  = !unit_grant && !done_slot_valid && !rot_slot_valid && !val_slot_valid &&
      apb_slot_valid;

  always @(*) begin
    move_valid = 1'b1;
    if (unit_grant) begin
      case (unit_sel)
        2'd0:    move_event = src_head[0*MBT_EVT_W+:MBT_EVT_W];
        2'd1:    move_event = src_head[1*MBT_EVT_W+:MBT_EVT_W];
        2'd2:    move_event = src_head[2*MBT_EVT_W+:MBT_EVT_W];
        default: move_event = src_head[3*MBT_EVT_W+:MBT_EVT_W];
      endcase
    end else if (done_slot_valid) begin
      move_event = done_slot;
    end else if (rot_slot_valid) begin
      move_event = rot_slot;
    end else if (val_slot_valid) begin
      move_event = val_slot;
    end else begin
      move_event = apb_slot;
      move_valid = apb_slot_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next <= {SEL_W{1'b0}};
    end else if (unit_grant) begin
      rr_next <= unit_sel + 1'b1;
    end
  end

  // ==========================================================================
  // Event FIFO
  // ==========================================================================
  wire                          fifo_full;
  wire                          fifo_empty;
  wire [         MBT_EVT_W-1:0] fifo_head;
  wire                          fifo_drop;
  wire [MBT_EVT_FIFO_CNT_W-1:0] fifo_count;

  mbt_fifo #(
      .WIDTH  (MBT_EVT_W),
      .DEPTH  (MBT_EVT_FIFO_DEPTH),
      .COUNT_W(MBT_EVT_FIFO_CNT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (move_valid),
      .push_data(move_event),
      .pop      (mbt_reg_evt_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign fifo_drop = move_valid && fifo_full && !mbt_reg_evt_pop;

  // ==========================================================================
  // Drop count
  // ==========================================================================
  wire [DROP_W-1:0] drops_now;
  wire [      32:0] drops_sum;

  assign drops_now = {2'b00, fifo_drop} + {2'b00, done_slot_drop} + {2'b00, rot_slot_drop} +
      {2'b00, src_drop[0]} + {2'b00, src_drop[1]} + {2'b00, src_drop[2]} + {2'b00, src_drop[3]};
  assign drops_sum = {1'b0, mbt_reg_evt_drops} + {30'd0, drops_now};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_evt_drops <= 32'd0;
    end else if (mbt_reg_evt_drops_clear) begin
      mbt_reg_evt_drops <= {{(32 - DROP_W) {1'b0}}, drops_now};
    end else if (drops_now != {DROP_W{1'b0}}) begin
      mbt_reg_evt_drops <= drops_sum[32] ? 32'hFFFF_FFFF : drops_sum[31:0];
    end
  end

  assign mbt_reg_evt_dropped = (drops_now != {DROP_W{1'b0}});
  assign mbt_reg_evt_empty = fifo_empty;
  assign mbt_reg_evt_count = fifo_count;
  assign mbt_reg_evt_head_code = fifo_empty ? {MBT_EVT_CODE_W{1'b0}} : fifo_head[MBT_EVT_CODE_W-1:0];
  assign mbt_reg_evt_head_seq  = fifo_empty ? {MBT_SEQ_W{1'b0}} : fifo_head[MBT_EVT_CODE_W+:MBT_SEQ_W];
  assign mbt_reg_evt_head_data = fifo_empty ? {MBT_EVT_DATA_W{1'b0}} :
      fifo_head[MBT_EVT_CODE_W+MBT_SEQ_W+:MBT_EVT_DATA_W];

endmodule
