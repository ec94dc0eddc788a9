// ============================================================================
// evt_queue_formal.sv : proof harness, event queues of the register unit
// ============================================================================

module evt_queue_formal (
    clk,
    unit_valid,
    unit_code,
    unit_seq,
    unit_data,
    ecg_valid,
    ecg_code,
    ecg_data,
    own_seq,
    apb_push,
    val_push,
    val_code,
    done_push,
    rot_push,
    own_data,
    evt_pop,
    drops_clear
);

  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"

  // The minimum build has no ECG queue, and its own events keep the bound
  // of four slots.
`ifdef NO_ECG
  localparam ECG_ON = 0;
  localparam OWN_WAIT_MAX = 19;
`else
  localparam ECG_ON = 1;
  localparam OWN_WAIT_MAX = 24;
`endif

  localparam UNITS = MBT_EVT_UNIT_SOURCES;
  localparam CNT_W = MBT_EVT_SRC_CNT_W;
  localparam CHK = MBT_EVT_CHK_SOURCE;
  localparam WAIT_W = 3;
  localparam OWNS = 5;
  localparam OWN_ECG = 4;
  localparam OWN_WAIT_W = 5;
  localparam ECG_WINDOW = 64;
  localparam ECG_EVENTS = 2;
  localparam AGE_W = 6;
  localparam ECG_AGE_SECOND = 26;
  localparam LIM = 1;
  localparam LIM_WINDOW = 21;
  localparam LIM_EVENTS = 4;
  localparam DROPS_W = 32;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle. The checker's port may carry an
  // event in every cycle, which covers every pattern of causes and clears.
  // Ingest, link and the own events are not held to any rate. The limiter
  // keeps its four events in any 21 cycles, and the ECG unit its two in any
  // 64 cycles.
  input wire clk;
  input wire [UNITS-1:0] unit_valid;
  input wire [MBT_EVT_CODE_W*UNITS-1:0] unit_code;
  input wire [MBT_SEQ_W*UNITS-1:0] unit_seq;
  input wire [MBT_EVT_DATA_W*UNITS-1:0] unit_data;
  input wire ecg_valid;
  input wire [MBT_EVT_CODE_W-1:0] ecg_code;
  input wire [MBT_EVT_DATA_W-1:0] ecg_data;
  input wire [MBT_SEQ_W-1:0] own_seq;
  input wire apb_push;
  input wire val_push;
  input wire [MBT_EVT_CODE_W-1:0] val_code;
  input wire done_push;
  input wire rot_push;
  input wire [MBT_EVT_DATA_W-1:0] own_data;
  input wire evt_pop;
  input wire drops_clear;

  reg  first_cycle = 1'b1;
  wire rst_n = !first_cycle;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // limiter rate over the last LIM_WINDOW cycles
  reg [LIM_WINDOW-2:0] lim_history;
  integer h;
  reg [4:0] lim_recent;

  always @(posedge clk) begin
    lim_history <= {lim_history[LIM_WINDOW-3:0], unit_valid[LIM]};
  end

  always @(*) begin
    lim_recent = {4'd0, unit_valid[LIM]};
    for (h = 0; h < LIM_WINDOW - 1; h = h + 1) begin
      lim_recent = lim_recent + {4'd0, lim_history[h]};
    end
  end

  always @(*) begin
    if (rst_n) assume (lim_recent <= LIM_EVENTS);
  end

  // ECG rate over the last ECG_WINDOW cycles
  reg [ECG_WINDOW-2:0] ecg_history;
  reg [2:0] ecg_recent;
  integer j;

  always @(posedge clk) begin
    ecg_history <= {ecg_history[ECG_WINDOW-3:0], ecg_valid};
  end

  always @(*) begin
    ecg_recent = {2'd0, ecg_valid};
    for (j = 0; j < ECG_WINDOW - 1; j = j + 1) begin
      if (ecg_history[j] && ecg_recent != 3'd7) ecg_recent = ecg_recent + 3'd1;
    end
  end

  always @(*) begin
    if (rst_n) assume (ecg_recent <= ECG_EVENTS);
  end

  // ==========================================================================
  // Event buffering
  // ==========================================================================
  wire evt_empty;
  wire [DROPS_W-1:0] evt_drops;
  wire evt_dropped;

  mbt_reg_evt #(
      .ECG_ON(ECG_ON)
  ) u_evt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_ing_evt_valid      (unit_valid[0]),
      .mbt_ing_evt_code       (unit_code[0*MBT_EVT_CODE_W+:MBT_EVT_CODE_W]),
      .mbt_ing_evt_seq        (unit_seq[0*MBT_SEQ_W+:MBT_SEQ_W]),
      .mbt_ing_evt_data       (unit_data[0*MBT_EVT_DATA_W+:MBT_EVT_DATA_W]),
      .mbt_lim_evt_valid      (unit_valid[1]),
      .mbt_lim_evt_code       (unit_code[1*MBT_EVT_CODE_W+:MBT_EVT_CODE_W]),
      .mbt_lim_evt_seq        (unit_seq[1*MBT_SEQ_W+:MBT_SEQ_W]),
      .mbt_lim_evt_data       (unit_data[1*MBT_EVT_DATA_W+:MBT_EVT_DATA_W]),
      .mbt_chk_evt_valid      (unit_valid[2]),
      .mbt_chk_evt_code       (unit_code[2*MBT_EVT_CODE_W+:MBT_EVT_CODE_W]),
      .mbt_chk_evt_seq        (unit_seq[2*MBT_SEQ_W+:MBT_SEQ_W]),
      .mbt_chk_evt_data       (unit_data[2*MBT_EVT_DATA_W+:MBT_EVT_DATA_W]),
      .mbt_glk_evt_valid      (unit_valid[3]),
      .mbt_glk_evt_code       (unit_code[3*MBT_EVT_CODE_W+:MBT_EVT_CODE_W]),
      .mbt_glk_evt_seq        (unit_seq[3*MBT_SEQ_W+:MBT_SEQ_W]),
      .mbt_glk_evt_data       (unit_data[3*MBT_EVT_DATA_W+:MBT_EVT_DATA_W]),
      .mbt_ecg_evt_valid      (ecg_valid),
      .mbt_ecg_evt_code       (ecg_code),
      .mbt_ecg_evt_data       (ecg_data),
      .mbt_reg_own_seq        (own_seq),
      .mbt_reg_apb_evt_push   (apb_push),
      .mbt_reg_apb_evt_data   (own_data),
      .mbt_reg_apb_evt_free   (),
      .mbt_reg_val_evt_push   (val_push),
      .mbt_reg_val_evt_code   (val_code),
      .mbt_reg_val_evt_data   (own_data),
      .mbt_reg_val_evt_free   (),
      .mbt_reg_done_evt_push  (done_push),
      .mbt_reg_done_evt_data  (own_data),
      .mbt_reg_rot_evt_push   (rot_push),
      .mbt_reg_rot_evt_data   (own_data),
      .mbt_reg_evt_pop        (evt_pop),
      .mbt_reg_evt_drops_clear(drops_clear),
      .mbt_reg_evt_empty      (evt_empty),
      .mbt_reg_evt_count      (),
      .mbt_reg_evt_head_code  (),
      .mbt_reg_evt_head_seq   (),
      .mbt_reg_evt_head_data  (),
      .mbt_reg_evt_drops      (evt_drops),
      .mbt_reg_evt_dropped    (evt_dropped)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  // cycles each unit queue has held an event without moving one
  reg [WAIT_W*UNITS-1:0] waited;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= {(WAIT_W * UNITS) {1'b0}};
    end else begin
      for (i = 0; i < UNITS; i = i + 1) begin
        if (u_evt.mbt_reg_src_empty[i] || u_evt.mbt_reg_src_pop[i]) begin
          waited[i*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        end else begin
          waited[i*WAIT_W+:WAIT_W] <= waited[i*WAIT_W+:WAIT_W] + 1'b1;
        end
      end
    end
  end

  // cycles each own slot has held an event without moving it
  wire [OWNS-1:0] own_valid = {
    u_evt.mbt_reg_ecg_slot_valid,
    u_evt.mbt_reg_apb_slot_valid,
    u_evt.mbt_reg_val_slot_valid,
    u_evt.mbt_reg_rot_slot_valid,
    u_evt.mbt_reg_done_slot_valid
  };
  wire [OWNS-1:0] own_take = {
    u_evt.mbt_reg_ecg_slot_take,
    u_evt.mbt_reg_apb_slot_take,
    u_evt.mbt_reg_val_slot_take,
    u_evt.mbt_reg_rot_slot_take,
    u_evt.mbt_reg_done_slot_take
  };
  reg [OWN_WAIT_W*OWNS-1:0] own_waited;
  reg [WAIT_W-1:0] own_place_waited;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_waited       <= {(OWN_WAIT_W * OWNS) {1'b0}};
      own_place_waited <= {WAIT_W{1'b0}};
    end else begin
      for (i = 0; i < OWNS; i = i + 1) begin
        if (!own_valid[i] || own_take[i]) begin
          own_waited[i*OWN_WAIT_W+:OWN_WAIT_W] <= {OWN_WAIT_W{1'b0}};
        end else begin
          own_waited[i*OWN_WAIT_W+:OWN_WAIT_W] <= own_waited[i*OWN_WAIT_W+:OWN_WAIT_W] + 1'b1;
        end
      end
      if (own_valid == {OWNS{1'b0}} || u_evt.mbt_reg_own_grant) begin
        own_place_waited <= {WAIT_W{1'b0}};
      end else begin
        own_place_waited <= own_place_waited + 1'b1;
      end
    end
  end

  // unit queue drops seen from the queues' fill levels, and the count they
  // must leave in EVT_DROPS one cycle later
  reg  [       2:0] unit_drops;
  reg  [DROPS_W:0] drops_floor;
  reg  [DROPS_W-1:0] drops_floor_q;
  reg                unit_dropped_q;
  integer u;

  always @(*) begin
    unit_drops = 3'd0;
    for (u = 0; u < UNITS; u = u + 1) begin
      if (unit_valid[u] && u_evt.mbt_reg_src_count[u*CNT_W+:CNT_W] == MBT_EVT_SRC_DEPTH &&
          !u_evt.mbt_reg_src_pop[u]) begin
        unit_drops = unit_drops + 1'b1;
      end
    end
    drops_floor = (drops_clear ? {(DROPS_W + 1) {1'b0}} : {1'b0, evt_drops}) +
        {{(DROPS_W - 2) {1'b0}}, unit_drops};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_floor_q  <= {DROPS_W{1'b0}};
      unit_dropped_q <= 1'b0;
    end else begin
      drops_floor_q  <= drops_floor[DROPS_W] ? {DROPS_W{1'b1}} : drops_floor[DROPS_W-1:0];
      unit_dropped_q <= (unit_drops != 3'd0);
    end
  end

  // Age of each queued ECG event, cycles since it arrived, head first. An
  // event that arrived in cycle c has age 1 in cycle c + 1, when it shows in
  // ecg_history[0].
  reg  [     1:0] ecg_count;
  reg  [AGE_W-1:0] ecg_age_head;
  reg  [AGE_W-1:0] ecg_age_second;
  wire            ecg_push = ecg_valid && !u_evt.mbt_reg_ecg_slot_drop && (ECG_ON != 0);
  wire            ecg_pop = u_evt.mbt_reg_ecg_slot_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecg_count      <= 2'd0;
      ecg_age_head   <= {AGE_W{1'b0}};
      ecg_age_second <= {AGE_W{1'b0}};
    end else begin
      ecg_count <= ecg_count + {1'b0, ecg_push} - {1'b0, ecg_pop};
      if (ecg_pop) begin
        ecg_age_head   <= (ecg_count == 2'd2) ? ecg_age_second + 1'b1 : {{(AGE_W - 1) {1'b0}}, 1'b1};
        ecg_age_second <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end else begin
        ecg_age_head   <= (ecg_count == 2'd0) ? {{(AGE_W - 1) {1'b0}}, 1'b1} : ecg_age_head + 1'b1;
        ecg_age_second <= (ecg_count == 2'd2) ? ecg_age_second + 1'b1 : {{(AGE_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  wire [OWN_WAIT_W-1:0] ecg_waited = own_waited[OWN_ECG*OWN_WAIT_W+:OWN_WAIT_W];

  integer g;

  always @(posedge clk) begin
    if (rst_n) begin
      // every checker event finds room, whatever the checker raises
      assert (!u_evt.mbt_reg_src_drop[CHK]);
      if (u_evt.mbt_reg_src_full[CHK]) assert (u_evt.mbt_reg_src_pop[CHK]);

      // a drop of any unit queue raises the overflow flag and is counted
      if (unit_drops != 3'd0) assert (evt_dropped);
      if (unit_dropped_q) assert (evt_drops >= drops_floor_q);

      // the limiter's queue never overflows at its rate
      assert (!u_evt.mbt_reg_src_drop[LIM]);

      // the second move takes no turn from another place: each queue that
      // holds an event still moves one within five cycles
      for (g = 0; g < UNITS; g = g + 1) begin
        assert (waited[g*WAIT_W+:WAIT_W] <= 3'd4);
      end

      // the own place comes round within five cycles and each own slot
      // moves its event within 25, or within 20 without the ECG queue,
      // whatever the unit queues hold
      assert (own_place_waited <= 3'd4);
      if (own_valid == {OWNS{1'b0}}) assert (u_evt.mbt_reg_own_next == 3'd0);
      assert (u_evt.mbt_reg_own_next < OWNS);
      for (g = 0; g < OWNS; g = g + 1) begin
        assert (own_waited[g*OWN_WAIT_W+:OWN_WAIT_W] <= OWN_WAIT_MAX);
      end

      // the ECG queue never drops at its rate: both events it can hold
      // arrived within the last 63 cycles, so a third would break the rate
      assert (!u_evt.mbt_reg_ecg_slot_drop);
      if (ECG_ON == 0) assert (!own_valid[OWN_ECG]);
      assert (ecg_count <= MBT_EVT_ECG_DEPTH);
      assert ((ecg_count != 2'd0) == own_valid[OWN_ECG]);
`ifndef NO_ECG
      assert (ecg_count == u_evt.g_ecg_queue.mbt_reg_ecg_count);
`endif
      if (ecg_count != 2'd0) begin
        assert (ecg_age_head >= 1 && ecg_age_head <= ecg_waited + ECG_AGE_SECOND);
        assert (ecg_history[ecg_age_head-1]);
      end
      if (ecg_count == 2'd2) begin
        assert (ecg_age_second >= 1 && ecg_age_second < ecg_age_head);
        assert (ecg_age_second <= ecg_waited + 1);
        assert (ecg_history[ecg_age_second-1]);
      end

      // a second event is written only behind a first one
      if (u_evt.mbt_reg_fifo_store_chk) assert (u_evt.mbt_reg_fifo_store);

      // induction invariants: fill levels within their depths, pointers
      // agreeing with the fill level of the event FIFO
      for (g = 0; g < UNITS; g = g + 1) begin
        assert (u_evt.mbt_reg_src_count[g*CNT_W+:CNT_W] <= MBT_EVT_SRC_DEPTH);
      end
      assert (u_evt.mbt_reg_rot_count <= MBT_EVT_ROT_DEPTH);
      assert (u_evt.mbt_reg_rr_next <= UNITS);
      assert (u_evt.mbt_reg_fifo_count <= MBT_EVT_FIFO_DEPTH);
      assert (u_evt.mbt_reg_fifo_count[MBT_EVT_FIFO_CNT_W-2:0] ==
              u_evt.mbt_reg_fifo_wr - u_evt.mbt_reg_fifo_rd);
    end
  end

endmodule
