// ============================================================================
// tb_glk.sv : unit testbench of the command link
// ============================================================================

module tb_glk;

  parameter int READBACK_ON = 1;

  localparam int FLG_SAFE = 2;
  localparam int FLG_RESEND = 5;
  localparam int FLG_COMMIT = 9;
  localparam int REC_SEQ = 0;
  localparam int REC_TARGET = 48;
  localparam int REC_MAFIN = 264;
  localparam int REC_FLAGS = 280;
  localparam int CAUSE_READBACK = 3;
  localparam int CAUSE_ACK = 4;
  localparam int CAUSE_OVERFLOW = 5;
  localparam int EVT_UNKNOWN = 8'h06;
  localparam int EVT_LATE = 8'h07;
  localparam int EVT_RESEND = 8'h08;
  localparam longint WATCHDOG = 400000;

  // ==========================================================================
  // Clock, reset, DUT and reference
  // ==========================================================================
  logic         clk = 0;
  logic         rst_n = 0;
  logic         cfg_load = 0;
  logic [ 15:0] cfg_deadline = 40;
  logic [  8:0] cfg_latency = 0;
  logic [ 15:0] shd_fallback = 16'd1600;
  logic [ 15:0] shd_tol = 16'd128;
  logic [  7:0] shd_count = 8'd3;
  logic         safe = 0;
  logic         rec_valid = 0;
  logic [295:0] rec = '0;
  logic         tready = 1;
  logic         rb_valid = 0;
  logic [ 15:0] rb_data = 0;
  logic [ 15:0] rb_user = 0;

  // Active fallback of the checker. The checker loads it when the commit
  // record enters the checker, so it holds the new value by the time the
  // record reaches the link.
  logic [ 15:0] chk_fallback_q = 16'd0;
  wire          rec_commit = rec_valid && rec[REC_FLAGS+FLG_COMMIT];
  wire  [ 15:0] chk_fallback = rec_commit ? shd_fallback : chk_fallback_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_fallback_q <= 16'd0;
    else if (cfg_load || rec_commit) chk_fallback_q <= shd_fallback;
  end

  wire          tvalid;
  wire  [  7:0] tdata;
  wire          tlast;
  wire          rb_tready;
  wire  [  7:0] cause;
  wire          commit_done;
  wire  [ 15:0] seq_next;
  wire          evt_valid;
  wire  [  7:0] evt_code;
  wire  [ 15:0] evt_seq;
  wire  [ 31:0] evt_data;

  always #5 clk = ~clk;

  mbt_glk #(
      .READBACK_ON(READBACK_ON)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_reg_cfg_load        (cfg_load),
      .mbt_reg_cfg_ack_deadline(cfg_deadline),
      .mbt_reg_cfg_loop_latency(cfg_latency),
      .mbt_reg_shd_rb_tol      (shd_tol),
      .mbt_reg_shd_rb_count    (shd_count),
      .mbt_chk_safe            (safe),
      .mbt_chk_fallback        (chk_fallback),
      .mbt_chk_rec_valid       (rec_valid),
      .mbt_chk_rec             (rec),
      .mbt_cmd_tvalid          (tvalid),
      .mbt_cmd_tready          (tready),
      .mbt_cmd_tdata           (tdata),
      .mbt_cmd_tlast           (tlast),
      .mbt_rb_tvalid           (rb_valid),
      .mbt_rb_tready           (rb_tready),
      .mbt_rb_tdata            (rb_data),
      .mbt_rb_tuser            (rb_user),
      .mbt_glk_cause           (cause),
      .mbt_glk_commit_done     (commit_done),
      .mbt_glk_seq_next        (seq_next),
      .mbt_glk_evt_valid       (evt_valid),
      .mbt_glk_evt_code        (evt_code),
      .mbt_glk_evt_seq         (evt_seq),
      .mbt_glk_evt_data        (evt_data)
  );

  logic exp_tvalid, exp_tlast, exp_rb_tready, exp_cause_ack, exp_cause_ovf, exp_commit;
  logic [ 7:0] exp_tdata;
  logic [15:0] exp_seq_next;

  glk_ref #(
      .READBACK_ON(READBACK_ON)
  ) ref_model (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_load       (cfg_load),
      .cfg_deadline   (cfg_deadline),
      .cfg_latency    (cfg_latency),
      .chk_fallback   (chk_fallback),
      .shd_tol        (shd_tol),
      .shd_count      (shd_count),
      .safe           (safe),
      .rec_valid      (rec_valid),
      .rec_seq        (rec[REC_SEQ+:16]),
      .rec_target     (rec[REC_TARGET+:32]),
      .rec_flags      (rec[REC_FLAGS+:16]),
      .rec_sp         (rec[REC_MAFIN+:16]),
      .tready         (tready),
      .rb_valid       (rb_valid),
      .rb_meas        (rb_data),
      .rb_seq         (rb_user),
      .exp_tvalid     (exp_tvalid),
      .exp_tdata      (exp_tdata),
      .exp_tlast      (exp_tlast),
      .exp_rb_tready  (exp_rb_tready),
      .exp_cause_ack  (exp_cause_ack),
      .exp_cause_ovf  (exp_cause_ovf),
      .exp_commit_done(exp_commit),
      .exp_seq_next   (exp_seq_next)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  longint cyc = 0;
  int     errors = 0;
  int     n_frames = 0;
  int     n_checked = 0;
  int     n_trips = 0;
  int     max_latency = 0;
  int     frame_fd;
  string  test_name;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cyc, msg);
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL watchdog: test %s still running after %0d cycles", test_name, cyc);
      $finish;
    end
  end

  // ==========================================================================
  // Cycle comparison against the reference
  // ==========================================================================
  typedef struct {
    byte unsigned code;
    logic [15:0]  seq;
  } evt_t;
  evt_t   dut_events        [$];
  longint dut_trips         [$];
  int     n_evt_checked = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      n_checked++;
      if (tvalid !== exp_tvalid) fail($sformatf("tvalid %b, expected %b", tvalid, exp_tvalid));
      else if (tvalid && (tdata !== exp_tdata || tlast !== exp_tlast))
        fail($sformatf(
             "byte %02x last %b, expected %02x last %b", tdata, tlast, exp_tdata, exp_tlast));
      if (rb_tready !== exp_rb_tready) fail("rb_tready differs");
      if (cause[CAUSE_ACK] !== exp_cause_ack)
        fail($sformatf("ack cause %b, expected %b", cause[CAUSE_ACK], exp_cause_ack));
      if (cause[CAUSE_OVERFLOW] !== exp_cause_ovf)
        fail($sformatf("overflow cause %b, expected %b", cause[CAUSE_OVERFLOW], exp_cause_ovf));
      if ((cause & ~8'h38) !== 8'h00) fail("cause bit outside the link's set");
      if (commit_done !== exp_commit) fail("commit_done differs");
      if (seq_next !== exp_seq_next)
        fail($sformatf("seq_next %0d, expected %0d", seq_next, exp_seq_next));
      if (cause[CAUSE_READBACK]) begin
        n_trips++;
        dut_trips.push_back(ref_model.cycle);
      end

      // readback trips, 2 to 4 cycles after the effect cycle
      while (ref_model.tripq.size() > 0 && dut_trips.size() > 0) begin
        longint e, d;
        e = ref_model.tripq.pop_front();
        d = dut_trips.pop_front();
        if (d - e < 2 || d - e > 4) fail($sformatf("readback trip at %0d, reference %0d", d, e));
      end
      if (ref_model.tripq.size() > 0 && ref_model.cycle - ref_model.tripq[0] > 4)
        fail("readback trip missing");
      if (dut_trips.size() > 0) fail("readback trip not expected");
      dut_trips.delete();

      // events in order
      if (evt_valid) begin
        if (evt_data !== {16'h0, evt_seq}) fail("event data is not the sequence");
        if (ref_model.evq.size() == 0)
          fail($sformatf("event %02x seq %0d not expected", evt_code, evt_seq));
        else begin
          if (ref_model.evq[0].code != evt_code || ref_model.evq[0].seq != evt_seq)
            fail($sformatf(
                 "event %02x seq %0d, expected %02x seq %0d",
                 evt_code,
                 evt_seq,
                 ref_model.evq[0].code,
                 ref_model.evq[0].seq
                 ));
          void'(ref_model.evq.pop_front());
          n_evt_checked++;
        end
        dut_events.push_back('{evt_code, evt_seq});
      end
    end else begin
      dut_trips.delete();
    end
  end

  // ==========================================================================
  // Generator model
  // ==========================================================================
  typedef struct {
    longint      due;
    logic [15:0] seq;
    logic [15:0] meas;
  } ack_t;

  ack_t          acks                  [ $];
  bit            gen_auto = 1;
  int            gen_delay = 10;
  int            delay_first           [int];
  int            delay_resend          [int];
  bit            lag_on = 0;
  int            lag_views = 0;
  int            lookahead = 1;
  logic   [15:0] cmd_by_view           [int];
  real           lag_current = 0;
  logic   [15:0] meas_of               [int];
  logic   [ 7:0] rx_bytes              [16];
  int            rx_count = 0;
  longint        frame_start_cycle = 0;
  bit            in_frame = 0;
  longint        rec_cycle             [int];
  int            first_seen            [int];
  int            resend_seen           [int];
  logic   [15:0] sp_sent               [int];
  logic   [15:0] flags_sent            [int];
  int            safe_high_sends = 0;

  int            meas_offset           [int];

  // echo mode: the generator reports the setpoint of frame S - echo_latency
  bit            echo_on = 0;
  int            echo_latency = 0;
  int            echo_offset = 0;

  function automatic logic [15:0] measured(logic [15:0] seq, logic [15:0] sp);
    if (meas_offset.exists(int'(seq))) return 16'(int'(sp) + meas_offset[int'(seq)]);
    if (echo_on) begin
      int source = int'(seq) - echo_latency;
      if (source < 0 || !sp_sent.exists(source)) return sp;
      return 16'(int'(sp_sent[source]) + echo_offset);
    end
    if (!lag_on) return sp;
    begin
      int view = int'(seq) + 1 - lag_views;
      logic [15:0] applied = cmd_by_view.exists(view) ? cmd_by_view[view] : sp;
      lag_current = lag_current + 0.5 * (real'(applied) - lag_current);
      return 16'($rtoi(lag_current + 0.5));
    end
  endfunction

  bit safe_q, frame_safe;
  always @(posedge clk) safe_q <= safe;

  // cycle of the last byte, and of the first byte offered for a resend
  longint last_byte   [int];
  longint resend_offer[int];
  longint resend_last [int];
  longint ack_cause_at[$];

  always @(negedge clk) if (rst_n && cause[CAUSE_ACK]) ack_cause_at.push_back(cyc);

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_count <= 0;
      in_frame <= 0;
    end else if (tvalid) begin
      if (!in_frame) begin
        in_frame = 1;
        frame_start_cycle = cyc + 1;
        frame_safe = safe_q;
      end
      if (tready) begin
        rx_bytes[rx_count] = tdata;
        rx_count = rx_count + 1;
        if (tlast) begin
          frame_done();
          rx_count = 0;
          in_frame = 0;
        end
      end
    end
  end

  task automatic frame_done();
    logic [15:0] seq, flags, sp;
    logic [31:0] target;
    string line;
    int delay;
    seq = {rx_bytes[1], rx_bytes[0]};
    flags = {rx_bytes[3], rx_bytes[2]};
    target = {rx_bytes[7], rx_bytes[6], rx_bytes[5], rx_bytes[4]};
    sp = {rx_bytes[9], rx_bytes[8]};
    n_frames++;
    if (rx_count != 16) fail($sformatf("frame of %0d bytes", rx_count + 1));
    line = "";
    for (int i = 0; i < 16; i++) line = {line, $sformatf("%02x", rx_bytes[i])};
    $fdisplay(frame_fd, "%s", line);
    if (frame_safe && (sp > shd_fallback || !flags[FLG_SAFE])) safe_high_sends++;
    if (flags[FLG_RESEND]) begin
      resend_offer[seq] = frame_start_cycle - 1;
      resend_last[seq] = cyc;
      resend_seen[seq] = resend_seen.exists(seq) ? resend_seen[seq] + 1 : 1;
      delay = delay_resend.exists(seq) ? delay_resend[seq] : gen_delay;
    end else begin
      last_byte[seq] = cyc;
      first_seen[seq] = first_seen.exists(seq) ? first_seen[seq] + 1 : 1;
      delay = delay_first.exists(seq) ? delay_first[seq] : gen_delay;
      if (rec_cycle.exists(seq)) begin
        int lat = int'(frame_start_cycle - rec_cycle[seq]);
        if (lat > max_latency) max_latency = lat;
        rec_cycle.delete(seq);
      end
      cmd_by_view[int'(target)] = sp;
      meas_of[seq] = measured(seq, sp);
    end
    sp_sent[seq] = sp;
    flags_sent[seq] = flags;
    if (gen_auto && delay >= 0)
      acks.push_back('{cyc + 1 + delay, seq, meas_of.exists(seq) ? meas_of[seq] : sp});
  endtask

  // one ack per cycle, held until taken
  always @(negedge clk) begin
    if (!rst_n) begin
      rb_valid <= 0;
      acks.delete();
    end else begin
      if (rb_valid && rb_tready_seen) rb_valid = 0;
      if (!rb_valid) begin
        int pick;
        pick = -1;
        foreach (acks[i])
        if (acks[i].due <= cyc + 1 && (pick < 0 || acks[i].due < acks[pick].due)) pick = i;
        if (pick >= 0) begin
          rb_valid = 1;
          rb_user  = acks[pick].seq;
          rb_data  = acks[pick].meas;
          acks.delete(pick);
        end
      end
    end
  end

  bit rb_tready_seen;
  always @(posedge clk) rb_tready_seen <= rb_tready;

  // cycles in which each sequence number was taken on the readback port
  longint ack_taken[int][$];
  always @(posedge clk) if (rst_n && rb_valid && rb_tready) ack_taken[int'(rb_user)].push_back(cyc);

  function automatic bit taken_at(int seq, longint at);
    if (!ack_taken.exists(seq)) return 0;
    foreach (ack_taken[seq][i]) if (ack_taken[seq][i] == at) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  logic [15:0] next_seq = 0;

  task automatic send_rec(logic [15:0] sp, logic [15:0] flags = 0, int target_ahead = -1);
    @(negedge clk);
    rec = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    rec[REC_SEQ+:16] = next_seq;
    rec[REC_TARGET+:32] = 32'(next_seq) + 32'(target_ahead < 0 ? lookahead : target_ahead);
    rec[REC_FLAGS+:16] = flags;
    rec[REC_MAFIN+:16] = sp;
    rec_valid = 1;
    rec_cycle[next_seq] = cyc + 1;
    next_seq++;
    @(negedge clk);
    rec_valid = 0;
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic load();
    @(negedge clk);
    cfg_load = 1;
    @(negedge clk);
    cfg_load = 0;
  endtask

  task automatic do_reset(int n = 3);
    @(negedge clk);
    rst_n = 0;
    rec_valid = 0;
    repeat (n) @(negedge clk);
    rst_n = 1;
    next_seq = 0;
    rec_cycle.delete();
  endtask

  // reset in mid-traffic, then a record and an ack in the first cycle after it
  task automatic reset_epilogue();
    fork
      for (int i = 0; i < 6; i++) begin
        send_rec(16'd3200 + 16'(i));
        idle(20);
      end
    join_none
    idle(75);
    @(negedge clk);
    rst_n = 0;
    disable fork;
    rec_valid = 0;
    idle(2);
    @(posedge clk);
    #1;
    rst_n = 1;
    rec_cycle.delete();
    rec[REC_SEQ+:16] = 16'd0;
    rec[REC_TARGET+:32] = 32'd1;
    rec[REC_FLAGS+:16] = 16'h0;
    rec[REC_MAFIN+:16] = 16'd2000;
    rec_valid = 1;
    inject_ack(16'd0, 16'd2000);
    next_seq = 1;
    // the word offered in the first cycle is taken there, and its unknown-ack
    // event leaves two cycles later
    @(posedge clk);
    if (rb_valid !== 1'b1 || rb_tready !== 1'b1)
      fail("readback word in the first cycle after reset not taken");
    @(negedge clk);
    rec_valid = 0;
    @(negedge clk);
    if (evt_valid !== 1'b1 || evt_code !== 8'(EVT_UNKNOWN) || evt_seq !== 16'd0)
      fail("ack taken in the first cycle after reset gave no event two cycles later");
    load();
    for (int i = 0; i < 4; i++) begin
      send_rec(16'd2400);
      idle(25);
    end
    idle(200);
  endtask

  task automatic traffic(int n, int gap_min, int gap_max, int sp_lo, int sp_hi);
    for (int i = 0; i < n; i++) begin
      send_rec(16'($urandom_range(sp_hi, sp_lo)));
      idle($urandom_range(gap_max, gap_min) - 2);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_deadline();
    int d;
    int acked_first[] = '{0, 2, 6, 7, 10, 11};
    int resent[] = '{1, 3, 4, 5, 8, 9};
    int given_up[] = '{3, 4, 9};
    d = 40;
    cfg_deadline = 16'(d);
    // seq 0: first ack in the exact deadline cycle, no resend
    delay_first[0] = d;
    // seq 1: first ack lost, resend acked in its exact deadline cycle
    delay_first[1] = -1;
    delay_resend[1] = d;
    // seq 2: first ack one cycle late, cancels the resend in its start cycle
    delay_first[2] = d + 1;
    // seq 3: first ack lost, resend ack one cycle late
    delay_first[3] = -1;
    delay_resend[3] = d + 1;
    // seq 4: both acks lost, the ack missing exactly at the resend deadline
    delay_first[4] = -1;
    delay_resend[4] = -1;
    // seq 5: first ack arrives after the resend started, then the resend's
    delay_first[5] = d + 8;
    delay_resend[5] = 3;
    // seq 6: first ack while the resend waits behind frame 7 on the link
    delay_first[6] = d + 8;
    // seq 8: first ack taken in the cycle the resend starts
    delay_first[8] = d + 2;
    // seq 9: both acks lost
    delay_first[9] = -1;
    delay_resend[9] = -1;
    // seq 10: first ack takes effect as frame 11 leaves the link, which is
    // the cycle the pending resend would start
    delay_first[10] = d + 12;
    for (int i = 0; i < 12; i++) begin
      send_rec(16'd3000 + 16'(i));
      // records 7 and 11 arrive 53 cycles after the one before, so their
      // frames are on the link from before the deadline of frames 6 and 10
      idle((i == 6 || i == 10) ? 51 : 150);
    end
    idle(400);

    // acks taken in the intended cycles
    if (!taken_at(0, last_byte[0] + d)) fail("ack of seq 0 not taken in its deadline cycle");
    if (!resend_last.exists(1) || !taken_at(1, resend_last[1] + d))
      fail("ack of the resend of seq 1 not taken in its deadline cycle");
    if (!taken_at(2, last_byte[2] + d + 1)) fail("ack of seq 2 not taken a cycle after its deadline");
    if (!resend_last.exists(3) || !taken_at(3, resend_last[3] + d + 1))
      fail("ack of the resend of seq 3 not taken a cycle after its deadline");
    if (!resend_offer.exists(8) || !taken_at(8, resend_offer[8] - 1))
      fail("ack of seq 8 not taken in the start cycle of its resend");
    if (!last_byte.exists(11) || !taken_at(10, last_byte[11] - 1))
      fail("ack of seq 10 does not take effect in the last byte cycle of frame 11");
    foreach (acked_first[i])
      if (resend_seen.exists(acked_first[i]))
        fail($sformatf("seq %0d resent after its ack", acked_first[i]));
    foreach (resent[i]) begin
      int s = resent[i];
      if (!resend_seen.exists(s) || resend_seen[s] != 1)
        fail($sformatf("seq %0d not resent once", s));
      else if (resend_offer[s] != last_byte[s] + d + 3)
        fail($sformatf(
             "resend of seq %0d offered %0d cycles after the last byte, expected D + 3",
             s,
             resend_offer[s] - last_byte[s]
             ));
    end
    // the ack cause follows the resend deadline of seq 3, 4 and 9
    foreach (given_up[i]) begin
      int s = given_up[i];
      bit found = 0;
      foreach (ack_cause_at[j])
      if (resend_last.exists(s) && ack_cause_at[j] == resend_last[s] + d + 2) found = 1;
      if (!found) fail($sformatf("ack cause of seq %0d not in the cycle last byte + D + 2", s));
    end
    if (ack_cause_at.size() != 3)
      fail($sformatf("%0d ack causes, expected 3", ack_cause_at.size()));
    check_events(
        '{EVT_RESEND, EVT_RESEND, EVT_LATE, EVT_RESEND, EVT_RESEND, EVT_RESEND, EVT_RESEND},
        '{1, 3, 3, 4, 5, 8, 9});
  endtask

  task automatic test_late();
    cfg_deadline = 30;
    delay_first[0] = -1;
    delay_resend[0] = -1;
    for (int i = 0; i < 3; i++) begin
      send_rec(16'd2000);
      idle(30);
    end
    idle(200);
    // given up by now, both copies acked late
    inject_ack(0, 2000);
    idle(5);
    inject_ack(0, 2000);
    idle(50);
    check_events('{EVT_RESEND, EVT_LATE, EVT_LATE}, '{0, 0, 0});
  endtask

  task automatic test_unknown();
    traffic(4, 30, 30, 1000, 3000);
    idle(100);
    inject_ack(16'h1234, 100);
    idle(3);
    inject_ack(1, 100);  // already acked
    idle(3);
    inject_ack(16'h0011, 100);  // entry 1 is free
    idle(50);
    check_events('{EVT_UNKNOWN, EVT_UNKNOWN, EVT_UNKNOWN}, '{16'h1234, 1, 16'h0011});
  endtask

  task automatic test_overflow();
    // queue: one frame stalled on the link, four waiting, the sixth dropped
    tready = 0;
    for (int i = 0; i < 6; i++) begin
      send_rec(16'd2000 + 16'(i));
      idle(20);
    end
    if (seq_next != 6) fail("seq_next does not count the dropped record");
    tready = 1;
    idle(200);
    if (first_seen.exists(5)) fail("dropped record was sent");
    for (int s = 0; s < 5; s++)
      if (!first_seen.exists(s)) fail($sformatf("queued record %0d lost", s));
    // table: no acks, the seventeenth frame evicts the first
    do_reset();
    load();
    cfg_deadline = 3000;
    gen_auto = 0;
    for (int i = 0; i < 17; i++) begin
      send_rec(16'd1000);
      idle(20);
    end
    idle(20);
    // the evicted frame's ack must not be taken for frame 16
    inject_ack(0, 1000);
    idle(3100);
    if (!resend_seen.exists(16)) fail("frame 16 was taken as acknowledged");
    gen_auto = 1;
    idle(3200);
  endtask

  task automatic test_backpressure();
    fork
      begin
        traffic(150, 21, 70, 100, 12000);
      end
      begin
        repeat (150 * 45) begin
          @(negedge clk);
          tready = ($urandom_range(99) < 55);
        end
      end
      begin
        repeat (150) begin
          gen_delay = $urandom_range(60, 2);
          if ($urandom_range(9) == 0) delay_first[int'(next_seq)] = -1;
          if ($urandom_range(19) == 0) delay_resend[int'(next_seq)] = -1;
          idle(30);
        end
      end
    join
    tready = 1;
    gen_delay = 10;
    idle(600);
  endtask

  task automatic test_safe();
    // queued records must not regain their setpoint after a clear
    shd_fallback = 16'd1600;
    load();
    tready = 0;
    for (int i = 0; i < 4; i++) begin
      send_rec(16'd12800);  // 800 mA
      idle(21);
    end
    safe = 1;
    idle(5);
    tready = 1;
    // the stalled frame leaves as started, the clear falls on the next one
    idle(22);
    if (!in_frame) fail("no frame on the link at the clear");
    safe = 0;
    idle(120);
    if (!sp_sent.exists(0) || sp_sent[0] != 16'd12800)
      fail("frame on the link at the safe entry was altered");
    for (int s = 1; s < 4; s++)
      if (!sp_sent.exists(s) || sp_sent[s] > 16'd1600 || !flags_sent[s][FLG_SAFE])
        fail($sformatf("queued record %0d left above the fallback after the clear", s));

    // a frame outstanding at the safe entry is resent after the clear
    cfg_deadline   = 60;
    delay_first[4] = -1;
    send_rec(16'd12800);
    idle(30);
    safe = 1;
    idle(10);
    safe = 0;
    idle(150);
    if (!resend_seen.exists(4)) fail("frame 4 not resent");
    else if (sp_sent[4] > 16'd1600) fail("resend after the clear above the fallback");

    // records entering and starting in safe state
    safe = 1;
    traffic(6, 21, 30, 3000, 12000);
    idle(50);
    safe = 0;
    if (safe_high_sends != 0) fail("frame above the fallback in safe state");
    traffic(4, 21, 30, 3000, 12000);
    idle(200);
  endtask

  task automatic test_readback_phase(int d, int lag, bit good);
    int  trips_before;
    real phase;
    trips_before = n_trips;
    lookahead = d;
    lag_on = 1;
    lag_views = lag;
    cfg_latency = good ? 9'(d - 1 + lag) : 9'd31;
    shd_tol = 16'd320;  // 20 mA
    shd_count = 8'd4;
    load();
    cmd_by_view.delete();
    meas_of.delete();
    lag_current = 6400;
    for (int i = 0; i < d + 360; i++) begin
      // a 2:1 ellipse seen over 240 views per rotation
      phase = 2.0 * 3.14159265 * real'(i) / 120.0;
      send_rec(16'($rtoi(6400.0 + 1600.0 * $cos(phase))));
      idle(19);
    end
    idle(100);
    if (good && n_trips != trips_before)
      fail($sformatf("readback tripped with L = d - 1 + lag at d = %0d", d));
    if (!good && n_trips == trips_before)
      fail($sformatf("readback never tripped with L = 31 at d = %0d", d));
    $display("readback d = %0d L = %0d: %0d trips", d, cfg_latency, n_trips - trips_before);
  endtask

  // Tolerance edges and the words before frame S - L exists
  task automatic test_readback_edges();
    int trips_before;
    int offsets[] = '{100, 101, -100, -101, 101, 500, 0, 0};
    trips_before = n_trips;
    cfg_latency = 0;
    shd_tol = 16'd100;
    shd_count = 8'd2;
    load();
    foreach (offsets[i]) meas_offset[int'(next_seq)+i] = offsets[i];
    foreach (offsets[i]) begin
      send_rec(16'd4000);
      idle(30);
    end
    idle(50);
    if (n_trips - trips_before != 1)
      fail($sformatf("%0d trips at the tolerance edges, expected 1", n_trips - trips_before));

    // with L = 5 the first five words have no reference
    do_reset();
    trips_before = n_trips;
    cfg_latency  = 5;
    load();
    for (int i = 0; i < 7; i++) meas_offset[i] = 3000;
    for (int i = 0; i < 7; i++) begin
      send_rec(16'd4000);
      idle(30);
    end
    idle(50);
    if (n_trips - trips_before != 1)
      fail($sformatf("%0d trips before L frames exist, expected 1", n_trips - trips_before));
    meas_offset.delete();
  endtask

  // History reads that wait for a frame write, and words compared
  int n_wait = 0;
  int n_compared = 0;
  if (READBACK_ON != 0) begin : g_wait_count
    always @(posedge clk) begin
      if (rst_n && dut.g_rbmon.u_rbmon.mbt_glk_wait_push) n_wait <= n_wait + 1;
      if (rst_n && dut.g_rbmon.u_rbmon.mbt_glk_valid_s3) n_compared <= n_compared + 1;
    end
  end

  // Every word from frame L on is compared, up to L = 511
  task automatic test_readback_deep(int latency, bit good);
    int trips_before, compared_before, ref_before, n;
    trips_before = n_trips;
    compared_before = n_compared;
    ref_before = ref_model.n_compared;
    cfg_latency = 9'(latency);
    shd_tol = 16'd100;
    shd_count = 8'd4;
    load();
    echo_on = 1;
    echo_latency = latency;
    echo_offset = good ? 60 : 200;
    n = latency + 40;
    for (int i = 0; i < n; i++) begin
      send_rec(16'(4000 + (i * 37) % 3000));
      idle(19);
    end
    idle(100);
    echo_on = 0;
    if (n_compared - compared_before != n - latency || ref_model.n_compared - ref_before != n - latency)
      fail($sformatf(
           "L = %0d: %0d words compared, reference %0d, expected %0d",
           latency,
           n_compared - compared_before,
           ref_model.n_compared - ref_before,
           n - latency
           ));
    if (n_trips - trips_before != (good ? 0 : (n - latency) / 4))
      fail($sformatf(
           "L = %0d: %0d trips, expected %0d",
           latency,
           n_trips - trips_before,
           good ? 0 : (n - latency) / 4
           ));
    $display("readback L = %0d: %0d words compared, %0d trips", latency,
             n_compared - compared_before, n_trips - trips_before);
  endtask

  task automatic test_readback();
    // With records 21 cycles apart an ack 4 cycles after the last byte takes
    // effect in the cycle the next frame starts, so its read waits
    gen_delay = 4;
    test_readback_edges();
    do_reset();
    test_readback_phase(64, 2, 1);
    do_reset();
    test_readback_phase(256, 2, 1);
    do_reset();
    test_readback_phase(64, 2, 0);
    do_reset();
    test_readback_phase(256, 2, 0);
    lag_on = 0;
    lookahead = 1;
    do_reset();
    test_readback_deep(511, 1);
    do_reset();
    test_readback_deep(511, 0);
    do_reset();
    test_readback_deep(300, 0);
    lookahead = 1;
    if (n_wait == 0) fail("no history read waited for a write");
    $display("history reads that waited: %0d", n_wait);
  endtask

  task automatic test_crc();
    gen_delay = 4;
    for (int i = 0; i < 300; i++) begin
      send_rec(16'($urandom), 16'($urandom) & ~16'h0224, $urandom_range(256, 1));
      idle($urandom_range(30, 19));
    end
    idle(100);
  endtask

  task automatic test_latency();
    int idle_lat;
    cfg_deadline = 25;
    // idle link
    send_rec(16'd1000);
    idle(60);
    idle_lat = max_latency;
    if (idle_lat != 2) fail($sformatf("idle latency %0d, expected 2", idle_lat));
    // resends in the way, ready held high
    fork
      begin
        repeat (200) begin
          if ($urandom_range(2) == 0) delay_first[int'(next_seq)] = -1;
          send_rec(16'($urandom_range(4000, 500)));
          idle($urandom_range(24, 19));
        end
      end
    join
    idle(300);
    if (max_latency > 17) fail($sformatf("latency %0d above 17", max_latency));
    $display("latency: idle %0d, maximum %0d cycles", idle_lat, max_latency);
  endtask

  task automatic test_commit();
    shd_fallback = 16'd1600;
    load();
    send_rec(16'd3000);
    idle(30);
    // a commit record loads a new fallback and is reduced with it in safe state
    shd_fallback = 16'd800;
    safe = 1;
    send_rec(16'd3000, 16'h1 << FLG_COMMIT);
    idle(30);
    safe = 0;
    if (sp_sent[1] != 16'd800) fail("commit record not reduced with the new fallback");
    // a commit record dropped on overflow still completes
    tready = 0;
    for (int i = 0; i < 5; i++) begin
      send_rec(16'd2000);
      idle(20);
    end
    shd_fallback = 16'd1200;
    send_rec(16'd2000, 16'h1 << FLG_COMMIT);
    idle(5);
    tready = 1;
    idle(200);
  endtask

  task automatic inject_ack(logic [15:0] seq, logic [15:0] meas);
    acks.push_back('{cyc, seq, meas});
  endtask

  task automatic check_events(int codes[], int seqs[]);
    if (dut_events.size() != codes.size()) begin
      fail($sformatf("%0d events, expected %0d", dut_events.size(), codes.size()));
      foreach (dut_events[i])
      $display("  event %02x seq %0d", dut_events[i].code, dut_events[i].seq);
      return;
    end
    foreach (codes[i])
      if (dut_events[i].code != codes[i] || dut_events[i].seq != seqs[i])
        fail($sformatf(
             "event %0d is %02x seq %0d, expected %02x seq %0d",
             i,
             dut_events[i].code,
             dut_events[i].seq,
             codes[i],
             seqs[i]
             ));
    dut_events.delete();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string frames_file;
    if (!$value$plusargs("test=%s", test_name)) test_name = "crc";
    if (!$value$plusargs("frames=%s", frames_file)) frames_file = "glk_frames.txt";
    frame_fd = $fopen(frames_file, "w");
    void'($urandom(32'h61_6c_6b_00 ^ test_name.len()));

    // access right after the first reset
    idle(3);
    rst_n = 1;
    load();
    idle(2);

    case (test_name)
      "deadline": test_deadline();
      "late": test_late();
      "unknown": test_unknown();
      "overflow": test_overflow();
      "backpressure": test_backpressure();
      "safe": test_safe();
      "readback": test_readback();
      "crc": test_crc();
      "latency": test_latency();
      "commit": test_commit();
      default: fail({"unknown test ", test_name});
    endcase

    delay_first.delete();
    delay_resend.delete();
    safe = 0;
    tready = 1;
    gen_auto = 1;
    reset_epilogue();

    if (ref_model.evq.size() != 0)
      fail($sformatf("%0d expected events never seen", ref_model.evq.size()));
    if (n_frames == 0) fail("no frame seen");
    $fclose(frame_fd);
    $display(
        "glk %s: %0d frames, %0d resends, %0d first acks, %0d events, %0d trips, max latency %0d, %0d cycles",
        test_name, n_frames, ref_model.n_resend, ref_model.n_first, n_evt_checked, n_trips,
        max_latency, cyc);
    if (errors == 0) $display("PASS glk_%s", test_name);
    else $display("FAIL glk_%s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
