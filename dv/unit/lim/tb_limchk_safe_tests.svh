// ============================================================================
// tb_limchk_safe_tests.svh : safe-state cause, clear and event tests
// ============================================================================

// ==========================================================================
// Reference and comparison
// ==========================================================================
limchk_safe_pkg::limchk_safe safe_ref = new();
bit safe_ref_on = 1'b0;
int unsigned safe_errors = 0;
int unsigned safe_onsets = 0;
int unsigned safe_events_seen = 0;
limchk_safe_pkg::event_t safe_expected[$];

// The specification gives the earliest cycle of an event on the port, two
// after it is raised, but no latest. An event may leave up to this many
// cycles after the earliest.
localparam int SAFE_EVENT_LAG = 2;
localparam int SAFE_HEAT_BOUND = 150_016;
int unsigned safe_event_lag[SAFE_EVENT_LAG+1];
longint unsigned safe_last_fail = 0;

function automatic limchk_safe_pkg::safe_in_t safe_inputs();
  limchk_safe_pkg::safe_in_t in;
  in.enable      = enable;
  in.cfg_load    = cfg_load;
  in.hist_clear  = hist_clear;
  in.safe_clear  = safe_clear;
  in.skip_end    = skip_end;
  in.ing_busy    = ing_busy;
  in.glk_cause   = glk_cause;
  in.ing_valid   = ing_valid;
  in.ing_angle   = ing_rec[ANGLE_LSB+:20];
  in.ing_flags   = ing_rec[FLAGS_LSB+:16];
  in.rec_valid   = chk_in_valid;
  in.rec_malim   = chk_in_rec[MALIM_LSB+:16];
  in.rec_seq     = chk_in_rec[SEQ_LSB+:16];
  in.rec_flags   = chk_in_rec[FLAGS_LSB+:16];
  in.mod_valid   = mod_valid;
  in.mod_req     = mod_rec[MAREQ_LSB+:16];
  in.mod_seq     = mod_rec[SEQ_LSB+:16];
  in.mod_flags   = mod_rec[FLAGS_LSB+:16];
  in.view_period = cfg.view_period;
  in.kv          = cfg.kv;
  in.ma_min      = cfg.ma_min;
  in.ma_max      = cfg.ma_max;
  in.slew_up     = cfg.slew_up;
  in.slew_down   = cfg.slew_down;
  in.power_cap   = cfg.power_cap;
  in.fallback    = cfg.fallback;
  return in;
endfunction

bit safe_ref_stepped = 1'b0;

always @(posedge clk) begin
  safe_ref_stepped <= rst_n;
  if (!rst_n) safe_ref.reset();
  else safe_ref.step(safe_inputs());
end

// Reports the first cycles of every difference, each differing cycle counts
task automatic safe_mismatch(string what);
  safe_errors++;
  errors++;
  safe_onsets++;
  if (safe_onsets <= 40) $display("FAIL cycle %0d: %s", safe_ref.now, what);
endtask

// +safe_trace=FIRST:LAST prints the reference state of those cycles
longint unsigned safe_trace_first = 1;
longint unsigned safe_trace_last = 0;
initial begin
  string trace_arg;
  if ($value$plusargs("safe_trace=%s", trace_arg))
    void'($sscanf(trace_arg, "%d:%d", safe_trace_first, safe_trace_last));
end

always @(negedge clk) begin
  if (safe_ref.now >= safe_trace_first && safe_ref.now <= safe_trace_last)
    $display("safe trace %0d: en %0d clear %0d link %h tap %0d rec %0d/%0d fin %0d/%0d ref %0d safe %0d/%0d cause %h/%h",
             safe_ref.now, enable, safe_clear, glk_cause, ing_valid, chk_in_valid,
             chk_in_rec[MALIM_LSB+:16], chk_fin_valid, chk_fin_ma, safe_ref.slew_ref, chk_safe,
             safe_ref.safe, chk_cause, safe_ref.cause);
end

// ==========================================================================
// Event order rule
// ==========================================================================
// Each event that leaves must be one event raised by the reference, or
// several of the same code raised one after the other with no other event
// between them, all raised before it leaves. Latency and the cycles in which
// a merge may happen are left to the design, except that two events of the
// same code must merge when the older has waited SAFE_MERGE_MARGIN cycles
// beyond the raise of the newer. The causes that the log shows set must
// equal the cause set whenever no raised event waits.
localparam int SAFE_MERGE_MARGIN = 3;
localparam int SAFE_ORDER_WAIT = 24;
bit safe_exact_events = 1'b1;
int unsigned safe_order_errors = 0;
int unsigned safe_order_events = 0;
int unsigned safe_order_merged = 0;
int unsigned safe_order_quiet = 0;
int unsigned safe_order_agree = 0;
bit [7:0] safe_log_causes = 8'h1 << limchk_safe_pkg::CAUSE_RESET;
limchk_safe_pkg::event_t safe_order_pending[$];
bit safe_order_disagree = 1'b0;

task automatic safe_order_fail(string what);
  safe_order_errors++;
  safe_mismatch({"order: ", what});
endtask

task automatic safe_order_check();
  while (safe_ref.raised_log.size() != 0) safe_order_pending.push_back(safe_ref.raised_log.pop_front());

  if (chk_evt_valid && (chk_evt_code == limchk_safe_pkg::EVT_SAFE_ENTRY ||
                        chk_evt_code == limchk_safe_pkg::EVT_SAFE_CLEAR ||
                        chk_evt_code == limchk_safe_pkg::EVT_CHK_FAIL)) begin
    bit [31:0] data = '0;
    int        parts = 0;
    safe_order_events++;

    // consume the raised events this one carries
    while (safe_order_pending.size() != 0 && safe_order_pending[0].code == chk_evt_code &&
           safe_order_pending[0].raised < safe_ref.now && (data | safe_order_pending[0].data) ==
           ((data | safe_order_pending[0].data) & chk_evt_data) &&
           !(parts == 1 && chk_evt_code == limchk_safe_pkg::EVT_CHK_FAIL)) begin
      data |= safe_order_pending[0].data;
      void'(safe_order_pending.pop_front());
      parts++;
    end
    if (parts == 0 || data !== chk_evt_data) begin
      safe_order_fail($sformatf("event %h data %h is not the next raised event%s", chk_evt_code,
                                chk_evt_data, (safe_order_pending.size() == 0) ? "" :
                                $sformatf(" (%h data %h raised in cycle %0d)",
                                          safe_order_pending[0].code, safe_order_pending[0].data,
                                          safe_order_pending[0].raised)));
      if (safe_order_pending.size() != 0 && parts == 0) void'(safe_order_pending.pop_front());
    end
    if (parts > 1) safe_order_merged++;

    // a same-code event raised long before this one left had to merge
    if (safe_order_pending.size() != 0 && safe_order_pending[0].code == chk_evt_code &&
        chk_evt_code != limchk_safe_pkg::EVT_CHK_FAIL &&
        safe_order_pending[0].raised + SAFE_MERGE_MARGIN < safe_ref.now)
      safe_order_fail($sformatf("event %h raised in cycle %0d not merged into the waiting one",
                                chk_evt_code, safe_order_pending[0].raised));

    // an entry only sets causes the log shows clear, and a clear only
    // clears causes the log shows set, the reset cause from reset on
    if (chk_evt_code == limchk_safe_pkg::EVT_SAFE_ENTRY) begin
      if ((chk_evt_data[7:0] & safe_log_causes) != 0)
        safe_order_fail($sformatf("entry of causes %h already entered",
                                  chk_evt_data[7:0] & safe_log_causes));
      safe_log_causes |= chk_evt_data[7:0];
    end
    if (chk_evt_code == limchk_safe_pkg::EVT_SAFE_CLEAR) begin
      if ((chk_evt_data[7:0] & ~safe_log_causes) != 0)
        safe_order_fail($sformatf("clear of causes %h logged before their entry",
                                  chk_evt_data[7:0] & ~safe_log_causes));
      safe_log_causes &= ~chk_evt_data[7:0];
    end
  end

  // events raised and not logged
  if (safe_order_pending.size() != 0 && safe_order_pending[0].raised + SAFE_ORDER_WAIT < safe_ref.now) begin
    safe_order_fail($sformatf("event %h data %h raised in cycle %0d never left",
                              safe_order_pending[0].code, safe_order_pending[0].data,
                              safe_order_pending[0].raised));
    void'(safe_order_pending.pop_front());
  end

  // with nothing waiting the causes the log shows set are the cause set, so
  // the last safe event agrees with the safe state
  if (safe_order_pending.size() == 0) begin
    safe_order_quiet++;
    if (safe_log_causes !== chk_cause) begin
      safe_order_errors++;
      errors++;
      safe_errors++;
      if (!safe_order_disagree) begin
        safe_onsets++;
        if (safe_onsets <= 40)
          $display("FAIL cycle %0d: order: log quiet with causes %h set, cause set %h",
                   safe_ref.now, safe_log_causes, chk_cause);
      end
      safe_order_disagree = 1'b1;
    end else begin
      safe_order_agree++;
      safe_order_disagree = 1'b0;
    end
  end
endtask

bit              safe_state_bad [2];
longint unsigned safe_state_from[2];

task automatic safe_state_compare(int item, bit same, string what);
  if (!same) begin
    safe_errors++;
    errors++;
    if (!safe_state_bad[item]) begin
      safe_state_bad[item]  = 1'b1;
      safe_state_from[item] = safe_ref.now;
      safe_onsets++;
      if (safe_onsets <= 40) $display("FAIL cycle %0d: %s", safe_ref.now, what);
    end
  end else if (safe_state_bad[item]) begin
    safe_state_bad[item] = 1'b0;
    if (safe_onsets <= 40)
      $display("FAIL cycle %0d: difference ends after %0d cycles", safe_ref.now,
               safe_ref.now - safe_state_from[item]);
  end
endtask

always @(negedge clk) begin
  if (safe_ref_on && !rst_n) begin
    safe_expected.delete();
    safe_order_pending.delete();
    safe_log_causes = 8'h1 << limchk_safe_pkg::CAUSE_RESET;
    if (!safe_ref_stepped && chk_safe !== 1'b1) safe_mismatch("safe state low during reset");
  end else if (safe_ref_on) begin
    while (safe_ref.notes.size() != 0) $display("NOTE cycle %0d: %s", safe_ref.now, safe_ref.notes.pop_front());

    // premise of the configuration
    if (chk_heat > SAFE_HEAT_BOUND)
      safe_mismatch($sformatf("checker heat %0d above the bound the tests rely on", chk_heat));

    // state, printed where a difference starts and ends
    safe_state_compare(0, chk_safe === safe_ref.safe,
                       $sformatf("safe %0d, expected %0d", chk_safe, safe_ref.safe));
    safe_state_compare(1, chk_cause === safe_ref.cause,
                       $sformatf("cause %h, expected %h", chk_cause, safe_ref.cause));

    // record and final setpoint
    if (chk_rec_valid !== safe_ref.out_valid) safe_mismatch("record valid");
    else if (chk_rec_valid) begin
      if (chk_rec[MAFIN_LSB+:16] !== safe_ref.out_mafin)
        safe_mismatch($sformatf("MAFIN %0d of record %0d, expected %0d", chk_rec[MAFIN_LSB+:16],
                                safe_ref.out_seq, safe_ref.out_mafin));
      if (chk_rec[FLAGS_LSB+:16] !== safe_ref.out_flags)
        safe_mismatch($sformatf("flags %h of record %0d, expected %h", chk_rec[FLAGS_LSB+:16],
                                safe_ref.out_seq, safe_ref.out_flags));
      if (chk_fin_valid !== 1'b1 || chk_fin_ma !== safe_ref.out_mafin)
        safe_mismatch("final setpoint port");
      if (32'(chk_rec[MAFIN_LSB+:16]) > safe_ref.slew_ref + safe_ref.act.up)
        safe_mismatch($sformatf("MAFIN %0d of record %0d more than the up slew above the reference %0d",
                                chk_rec[MAFIN_LSB+:16], safe_ref.out_seq, safe_ref.slew_ref));
    end

    // limiter records, which show the limiter's slew reference
    if (lim_rec_valid !== safe_ref.lim_out_valid) safe_mismatch("limiter record valid");
    else if (lim_rec_valid && lim_rec[MALIM_LSB+:16] !== safe_ref.lim_out.malim)
      safe_mismatch($sformatf("MALIM %0d of limiter record %0d, expected %0d (reference %0d)",
                              lim_rec[MALIM_LSB+:16], safe_ref.lim_out.seq, safe_ref.lim_out.malim,
                              safe_ref.lim_out.slew_ref));

    // event order rule, on every test
    safe_order_check();

    // events, in order, data and cycle
    if (safe_ref.evt_valid && safe_exact_events) safe_expected.push_back(safe_ref.evt);
    if (chk_evt_valid && safe_exact_events) begin
      limchk_safe_pkg::event_t e;
      safe_events_seen++;
      if (safe_expected.size() == 0)
        safe_mismatch($sformatf("event %h data %h not expected", chk_evt_code, chk_evt_data));
      else begin
        e = safe_expected.pop_front();
        if (chk_evt_code !== e.code || chk_evt_data !== e.data)
          safe_mismatch($sformatf("event %h data %h, expected %h data %h (raised in cycle %0d)",
                                  chk_evt_code, chk_evt_data, e.code, e.data, e.raised));
        else if (safe_ref.now < e.leaves || safe_ref.now > e.leaves + SAFE_EVENT_LAG)
          safe_mismatch($sformatf("event %h left in cycle %0d, expected in %0d to %0d", e.code,
                                  safe_ref.now, e.leaves, e.leaves + SAFE_EVENT_LAG));
        else safe_event_lag[safe_ref.now-e.leaves]++;
        if (e.code == limchk_safe_pkg::EVT_CHK_FAIL) safe_last_fail = safe_ref.now;
        if (e.code == limchk_safe_pkg::EVT_SAFE_ENTRY && e.data[limchk_safe_pkg::CAUSE_CAP] &&
            safe_ref.now > safe_last_fail + 2)
          safe_mismatch("check failure entry more than two cycles after its failure event");
        if (e.code == limchk_safe_pkg::EVT_CHK_FAIL && chk_evt_seq !== e.seq)
          safe_mismatch($sformatf("check failure SEQ %0d, expected %0d", chk_evt_seq, e.seq));
        if (e.code != limchk_safe_pkg::EVT_CHK_FAIL && e.seq_known && chk_evt_seq !== e.seq &&
            chk_evt_seq !== e.seq_late)
          safe_mismatch($sformatf("event %h SEQ %0d, expected %0d or %0d", e.code, chk_evt_seq,
                                  e.seq, e.seq_late));
      end
    end
    while (safe_expected.size() != 0 && safe_expected[0].leaves + SAFE_EVENT_LAG < safe_ref.now) begin
      limchk_safe_pkg::event_t e;
      e = safe_expected.pop_front();
      safe_mismatch($sformatf("event %h data %h missing (raised in cycle %0d)", e.code, e.data,
                              e.raised));
    end
  end else begin
    safe_expected.delete();
    safe_order_pending.delete();
  end
end

// ==========================================================================
// Stimulus
// ==========================================================================
// Heat and budget stay far from their caps, so every check but min, max,
// power and slew passes and the safe setpoint is set by the fallback and the
// slew window. kV times k_heat of 1,200 with cooling of 1/64 keeps the heat
// below 150,016, which leaves the heat bound saturated.
task automatic safe_cfg();
  default_cfg();
  cfg.kheat       = 10;
  cfg.budget      = 32'h8000_0000;
  cfg.view_period = 1_000_000;
endtask

task automatic safe_start();
  old_model_on = 1'b0;
  rules_fail   = 1'b0;
  safe_ref_on  = 1'b1;
  safe_cfg();
  start();
  inject = 1'b1;
  tick(10);
endtask

// The next drive_begin() drives cycle target
task automatic safe_wait(longint unsigned target);
  if (safe_ref.now + 1 > target) begin
    fail($sformatf("stimulus cycle %0d already passed, next is %0d", target, safe_ref.now + 1));
    return;
  end
  while (safe_ref.now + 1 < target) tick(1);
endtask

// Starts the inputs of cycle target, which the caller adds to
task automatic safe_at(longint unsigned target);
  safe_wait(target);
  drive_begin();
endtask

function automatic longint unsigned safe_next(int unsigned lead = 1);
  return safe_ref.now + lead;
endfunction

task automatic put_record(int unsigned malim, int unsigned flags = 0);
  inj_valid = 1'b1;
  inj_rec = '0;
  inj_rec[SEQ_LSB+:16] = 16'(seq);
  inj_rec[MALIM_LSB+:16] = 16'(malim);
  inj_rec[FLAGS_LSB+:16] = 16'(flags);
  seq++;
endtask

task automatic put_tap(int unsigned angle, int unsigned flags = 0);
  ing_valid = 1'b1;
  ing_rec = '0;
  ing_rec[ANGLE_LSB+:20] = 20'(angle);
  ing_rec[FLAGS_LSB+:16] = 16'(flags);
  tap_angle = 20'(angle);
endtask

task automatic put_link(int unsigned cause_bit);
  glk_cause[cause_bit] = 1'b1;
endtask

// Command at the slew reference, which every check passes
task automatic put_quiet_record();
  int unsigned m = safe_ref.slew_ref;
  if (m < cfg.ma_min) m = cfg.ma_min;
  put_record(m);
endtask

// A clear and 30 quiet cycles
task automatic safe_settle();
  safe_at(safe_next(2));
  safe_clear = 1'b1;
  tick(30);
endtask

// Command that fails a check, chosen by index
function automatic int unsigned failing_malim(int unsigned kind);
  case (kind % 4)
    0: return cfg.ma_min - 1;
    1: return cfg.ma_max + 16;
    2: return (cfg.power_cap / cfg.kv) + 1;
    default: return safe_ref.slew_ref + cfg.slew_up + 1;
  endcase
endfunction

typedef enum int {
  SRC_CAP,
  SRC_BACKWARD,
  SRC_READBACK,
  SRC_ACK,
  SRC_OVERFLOW
} safe_source_e;

// A backward view needs a good view before it, driven here at t - 21
task automatic prepare_source(safe_source_e source, longint unsigned t);
  if (source == SRC_BACKWARD) begin
    safe_at(t - 21);
    put_tap(tap_angle + 20'd873);
  end
endtask

// Adds the cause to the inputs of the present cycle. For CAP this is the
// entry of a failing record, for every other source the detection cycle.
task automatic fire_source(safe_source_e source, int unsigned kind = 0);
  case (source)
    SRC_CAP: put_record(failing_malim(kind), kind[2] ? (1 << limchk_safe_pkg::FLG_CAP_CUT) : 0);
    SRC_BACKWARD: put_tap(tap_angle - 20'd100 - 20'(kind));
    SRC_READBACK: put_link(limchk_safe_pkg::CAUSE_READBACK);
    SRC_ACK: put_link(limchk_safe_pkg::CAUSE_ACK);
    default: put_link(limchk_safe_pkg::CAUSE_OVERFLOW);
  endcase
endtask

task automatic drive_source(safe_source_e source, longint unsigned t, int unsigned kind = 0);
  prepare_source(source, t);
  safe_at(t);
  fire_source(source, kind);
endtask

function automatic string source_name(safe_source_e source);
  case (source)
    SRC_CAP: return "CAP";
    SRC_BACKWARD: return "BACKWARD";
    SRC_READBACK: return "READBACK";
    SRC_ACK: return "ACK";
    default: return "OVERFLOW";
  endcase
endfunction

task automatic safe_report(string what);
  $display("%-44s safe %0d cause %h, expected %0d %h", what, chk_safe, chk_cause, safe_ref.safe,
           safe_ref.cause);
endtask

// ==========================================================================
// Clear in the cycle before, of and after the detection of every cause
// ==========================================================================
// CAP is decided in stage c5, five cycles after the record entered, so its
// clears are also driven around that cycle.
string prior_name[3] = '{"empty", "other cause", "same cause"};

task automatic clear_race_case(safe_source_e source, int prior, int offset, int unsigned kind);
  longint unsigned t;
  safe_settle();
  t = safe_next(80);

  // cause set before, or none
  if (prior == 1) begin
    safe_at(t - 30);
    put_link((source == SRC_OVERFLOW) ? limchk_safe_pkg::CAUSE_READBACK :
                 limchk_safe_pkg::CAUSE_OVERFLOW);
  end else if (prior == 2) begin
    drive_source(source, t - 50, kind);
  end

  // cause in t, clear at the offset
  prepare_source(source, t);
  if (offset < 0) begin
    safe_at(t + longint'(offset));
    safe_clear = 1'b1;
  end
  safe_at(t);
  fire_source(source, kind);
  if (offset == 0) safe_clear = 1'b1;
  if (offset > 0) begin
    safe_at(t + longint'(offset));
    safe_clear = 1'b1;
  end
  tick(24);
  safe_report($sformatf("%s, %s, clear at t offset %0d", source_name(source), prior_name[prior],
                        offset));
  safe_settle();
  put_quiet_record();
  tick(24);
endtask

task automatic test_safe_clear_race();
  int offsets_link[$] = '{-1, 0, 1};
  int offsets_cap[$] = '{-1, 0, 1, 4, 5};
  int offsets[$];
  safe_start();
  safe_settle();
  for (int source = SRC_CAP; source <= SRC_OVERFLOW; source++) begin
    offsets = (source == SRC_CAP) ? offsets_cap : offsets_link;
    for (int prior = 0; prior < 3; prior++)
    foreach (offsets[k]) clear_race_case(safe_source_e'(source), prior, offsets[k], k);
  end
endtask

// A clear in the cycle after the check failure is decided, while the safe
// entry of that failure still waits behind the failure event
task automatic test_safe_clear_after_fail();
  safe_start();
  safe_settle();
  for (int prior = 0; prior < 3; prior++)
  for (int kind = 0; kind < 4; kind++) clear_race_case(SRC_CAP, prior, 6, kind);
endtask

// ==========================================================================
// Two causes in one cycle, alone and with a clear
// ==========================================================================
task automatic test_safe_two_causes();
  safe_source_e first[$] = '{SRC_BACKWARD, SRC_BACKWARD, SRC_READBACK, SRC_CAP, SRC_CAP, SRC_CAP};
  safe_source_e second[$] = '{SRC_READBACK, SRC_ACK, SRC_OVERFLOW, SRC_BACKWARD, SRC_ACK,
                              SRC_OVERFLOW};
  longint unsigned t;
  safe_start();
  safe_settle();
  foreach (first[k]) begin
    for (int with_clear = 0; with_clear < 2; with_clear++) begin
      safe_settle();
      t = safe_next(60);
      if (with_clear) begin
        safe_at(t - 30);
        put_link(limchk_safe_pkg::CAUSE_READBACK);
      end
      // CAP is decided five cycles after its entry
      if (first[k] == SRC_BACKWARD) prepare_source(first[k], t);
      prepare_source(second[k], t);
      if (first[k] == SRC_CAP) begin
        safe_at(t - 5);
        fire_source(SRC_CAP, k);
        safe_at(t);
        fire_source(second[k], k);
      end else begin
        safe_at(t);
        fire_source(first[k], k);
        fire_source(second[k], k);
      end
      if (with_clear) safe_clear = 1'b1;
      tick(24);
      safe_report($sformatf("%s and %s%s", source_name(first[k]), source_name(second[k]),
                            with_clear ? " with a clear" : ""));
    end
  end

  // every link cause in one pulse, with a backward view and a clear
  safe_settle();
  t = safe_next(50);
  drive_source(SRC_BACKWARD, t);
  glk_cause = limchk_safe_pkg::LINK_CAUSES;
  tick(24);
  safe_report("three link causes and BACKWARD");
  t = safe_next(50);
  drive_source(SRC_BACKWARD, t, 3);
  glk_cause  = limchk_safe_pkg::LINK_CAUSES;
  safe_clear = 1'b1;
  tick(24);
  safe_report("the same again with a clear");

  // watchdog timeout together with a link cause
  safe_settle();
  drive_begin();
  enable = 1'b0;
  tick(4);
  cfg.view_period = 40;
  enable_block(1'b0, 1'b0);
  t = safe_next(10);
  safe_at(t);
  safe_clear = 1'b1;
  t = t + 60;
  drive_source(SRC_READBACK, t - 1);
  safe_wait(t + 3);
  safe_report("watchdog and READBACK in the cycle before");
  t = t + 5;
  safe_at(t);
  safe_clear = 1'b1;
  t = t + 60;
  drive_source(SRC_ACK, t);
  safe_wait(t + 3);
  safe_report("watchdog and ACK in the timeout cycle");
  drive_begin();
  enable = 1'b0;
  tick(4);
  cfg.view_period = 1_000_000;
  enable_block(1'b0, 1'b0);
  safe_settle();
endtask

// ==========================================================================
// Causes while the block is already in safe state
// ==========================================================================
task automatic test_safe_in_safe();
  longint unsigned t;
  safe_start();

  // reset cause alone, then every other cause on top of it
  safe_report("after reset");
  t = safe_next(30);
  drive_source(SRC_OVERFLOW, t);
  tick(10);
  drive_source(SRC_OVERFLOW, safe_next(5));
  tick(10);
  drive_source(SRC_BACKWARD, safe_next(30));
  tick(10);
  drive_source(SRC_BACKWARD, safe_next(30), 7);
  tick(10);
  for (int kind = 0; kind < 4; kind++) begin
    drive_source(SRC_CAP, safe_next(5), kind);
    tick(30);
    put_quiet_record();
    tick(30);
  end
  drive_source(SRC_READBACK, safe_next(5));
  drive_source(SRC_ACK, safe_next(5));
  tick(10);
  safe_report("every cause on top of reset");

  // records through safe state, then the clear and one of an empty set
  repeat (3) begin
    put_record(cfg.ma_min + 100);
    tick(30);
    put_record(cfg.fallback + 500);
    tick(30);
  end
  safe_settle();
  safe_settle();
  safe_report("after two clears");

  // one cause per cycle on consecutive cycles
  t = safe_next(30);
  prepare_source(SRC_BACKWARD, t + 3);
  drive_source(SRC_READBACK, t);
  drive_source(SRC_ACK, t + 1);
  drive_source(SRC_OVERFLOW, t + 2);
  safe_at(t + 3);
  fire_source(SRC_BACKWARD);
  tick(24);
  safe_report("four causes in four cycles");
  safe_settle();
endtask

// ==========================================================================
// Causes while disabled
// ==========================================================================
// The checker section qualifies only the watchdog with an enabled block, so
// the other causes count while disabled too.
task automatic test_safe_disabled();
  longint unsigned t;
  safe_start();
  safe_settle();
  drive_source(SRC_BACKWARD, safe_next(30));
  safe_settle();
  drive_begin();
  enable = 1'b0;
  tick(30);

  // drain record, ingest tap and link causes after the disable
  drive_source(SRC_CAP, safe_next(5), 1);
  tick(30);
  safe_report("failing drain record while disabled");
  safe_settle();
  t = safe_next(30);
  safe_at(t);
  put_tap(tap_angle - 20'd5);
  tick(10);
  safe_report("backward view while disabled");
  safe_settle();
  for (int b = limchk_safe_pkg::CAUSE_READBACK; b <= limchk_safe_pkg::CAUSE_OVERFLOW; b++) begin
    safe_at(safe_next(5));
    put_link(b);
    tick(10);
    safe_report($sformatf("link cause bit %0d while disabled", b));
    safe_settle();
  end

  // the watchdog with ingest busy counts only after an enabled cycle
  cfg.view_period = 40;
  drive_begin();
  ing_busy = 1'b1;
  tick(200);
  safe_report("timeouts while disabled and busy");
  while (!safe_ref.timeout) tick(1);
  t = safe_ref.now;
  safe_at(t + 59);
  enable = 1'b1;
  safe_at(t + 60);
  enable = 1'b0;
  tick(5);
  safe_report("enable high in the cycle before a timeout");
  safe_settle();
  while (!safe_ref.timeout) tick(1);
  t = safe_ref.now;
  safe_at(t + 60);
  enable = 1'b1;
  safe_at(t + 61);
  enable = 1'b0;
  tick(5);
  safe_report("enable high in the timeout cycle only");
  drive_begin();
  ing_busy = 1'b0;
  tick(5);
  cfg.view_period = 1_000_000;
  enable_block(1'b0, 1'b0);
  safe_settle();
  put_quiet_record();
  tick(30);
endtask

// ==========================================================================
// Backward angle at the sign bit and on views that are not good
// ==========================================================================
task automatic tap_step(int unsigned delta, int unsigned flags = 0);
  safe_at(safe_next(21));
  put_tap(tap_angle + delta, flags);
  tick(4);
  safe_report($sformatf("angle step %h flags %h", 20'(delta), 16'(flags)));
  if (safe_ref.cause != 0) safe_settle();
endtask

task automatic test_safe_backward_edges();
  int unsigned bad[3] = '{1 << limchk_safe_pkg::FLG_PRED_ONLY, 1 << limchk_safe_pkg::FLG_CRC_BAD,
                          1 << limchk_safe_pkg::FLG_FRAME_ERR};
  safe_start();
  safe_settle();

  // first good view after enable has nothing to compare with
  tap_step(20'h80000);
  tap_step(20'h7FFFF);
  tap_step(20'h80000);
  tap_step(20'h00000);
  tap_step(20'hFFFFF);
  tap_step(20'h00001);
  tap_step(20'h80001);

  // a view that is not good neither trips nor becomes the previous angle
  foreach (bad[k]) begin
    tap_step(20'h70000, bad[k]);
    tap_step(20'h90010);
    tap_step(20'h40000, bad[k]);
    tap_step(20'h7FFF0);
  end

  // a safe-state clear and a history clear keep the previous angle
  safe_at(safe_next(5));
  safe_clear = 1'b1;
  tap_step(20'hFFF00);
  history_clear();
  tap_step(20'hFFF00);

  // enable forgets it, also with the block in safe state
  drive_begin();
  enable = 1'b0;
  tick(20);
  enable_block(1'b0, 1'b0);
  tap_step(20'hFFF00);
  tap_step(20'hFFF00);
  drive_source(SRC_ACK, safe_next(5));
  drive_begin();
  enable = 1'b0;
  tick(20);
  enable_block(1'b0, 1'b0);
  tap_step(20'h80000);
  safe_settle();
endtask

// ==========================================================================
// Final setpoint and slew reference around safe state
// ==========================================================================
task automatic climb_to(int unsigned level);
  int unsigned steps = 0;
  while (safe_ref.slew_ref + cfg.slew_up < level) begin
    if (++steps > 40) begin
      fail($sformatf("slew reference held at %0d below %0d", safe_ref.slew_ref, level));
      return;
    end
    put_record(safe_ref.slew_ref + cfg.slew_up);
    tick(30);
  end
  put_record(level);
  tick(30);
endtask

// A record whose stage s5 falls lead cycles after the first safe cycle. The
// reference there is at or below the fallback, so a command above it by more
// than the up slew fails even when a clear comes before the record leaves.
int entry_leads[$] = '{-2, -1, 1, 2, 3};

task automatic stage_at_entry(int lead, int unsigned high, bit clear_before_exit,
                              int unsigned command = 0);
  longint unsigned p;
  longint unsigned entry;
  if (command == 0) command = high;
  climb_to(high);
  p = safe_next(30);
  entry = p + 1 + longint'(lead) + limchk_safe_pkg::REF_LEAD;
  drive_source(SRC_OVERFLOW, p);
  safe_at(entry);
  put_record(command);
  if (clear_before_exit) begin
    safe_at(entry + 4);
    safe_clear = 1'b1;
  end
  tick(30);
  safe_report($sformatf("stage s5 at safe entry offset %0d%s", lead,
                        clear_before_exit ? ", clear" : ""));
  safe_settle();
endtask

// Each case starts from reset, so that one difference does not carry over.
// The last command is 1,000 below a reference of 2,400 but within the down
// slew of the fallback.
task automatic test_safe_setpoint_entry();
  int unsigned levels[4] = '{4000, 4000, 2300, 2400};
  int unsigned commands[4] = '{4000, 4000, 2300, 1400};
  foreach (levels[k]) begin
    safe_start();
    safe_settle();
    stage_at_entry(0, levels[k], k != 1 && k != 3, commands[k]);
  end
endtask

task automatic test_safe_setpoint();
  longint unsigned p;
  int unsigned high = 4000;
  safe_start();
  safe_settle();

  // safe state entered with the reference above the fallback
  climb_to(high);
  safe_report("climbed");
  p = safe_next(5);
  drive_source(SRC_ACK, p);
  tick(10);
  put_record(high);
  tick(30);
  put_record(cfg.ma_min + 10);
  tick(30);

  // after the clear the first command may rise by the up slew alone
  safe_settle();
  put_record(safe_ref.slew_ref + cfg.slew_up + 1);
  tick(30);
  safe_settle();
  put_record(safe_ref.slew_ref + cfg.slew_up);
  tick(30);
  climb_to(high);

  // records whose limiter loop stage falls around the first safe cycle, each
  // with a clear before it leaves
  foreach (entry_leads[k]) stage_at_entry(entry_leads[k], high, 1'b1);

  // a record in flight over a cause and over a clear
  climb_to(high);
  p = safe_next(30);
  safe_at(p);
  put_record(high);
  drive_source(SRC_READBACK, p + 2);
  tick(30);
  safe_settle();
  climb_to(high);
  drive_source(SRC_READBACK, safe_next(5));
  tick(10);
  p = safe_next(30);
  safe_at(p);
  put_record(cfg.fallback);
  safe_at(p + 3);
  safe_clear = 1'b1;
  tick(30);

  // safe setpoint reduced by the slew window after a history clear
  drive_begin();
  enable = 1'b0;
  tick(20);
  history_clear();
  enable_block(1'b0, 1'b0);
  tick(10);
  drive_source(SRC_OVERFLOW, safe_next(5));
  tick(10);
  repeat (3) begin
    put_record(cfg.ma_min);
    tick(30);
  end
  safe_report("after a history clear");
  safe_settle();
endtask

// ==========================================================================
// Event order, merging and SEQ
// ==========================================================================
task automatic test_safe_events();
  longint unsigned t;
  safe_start();

  // clear of the reset cause, then a clear of an empty set
  safe_settle();
  safe_settle();

  // clear with a new cause, and a second new cause in the next cycle
  drive_source(SRC_READBACK, safe_next(30));
  tick(10);
  t = safe_next(30);
  safe_at(t);
  safe_clear = 1'b1;
  put_link(limchk_safe_pkg::CAUSE_ACK);
  safe_at(t + 1);
  put_link(limchk_safe_pkg::CAUSE_OVERFLOW);
  tick(10);
  safe_report("clear with ACK, OVERFLOW next cycle");

  // check failure with a new link cause in the next cycle and the one after
  safe_settle();
  put_quiet_record();
  tick(30);
  t = safe_next(30);
  drive_source(SRC_CAP, t, 1);
  drive_source(SRC_ACK, t + 6);
  drive_source(SRC_OVERFLOW, t + 7);
  tick(20);
  safe_report("check failure, two link causes after it");

  // check failure with a clear in its decision cycle
  t = safe_next(30);
  drive_source(SRC_CAP, t, 2);
  safe_at(t + 5);
  safe_clear = 1'b1;
  tick(20);
  safe_report("check failure and clear, same cycle");

  // the same cause again while waiting behind a clear
  safe_settle();
  drive_source(SRC_ACK, safe_next(30));
  tick(10);
  t = safe_next(30);
  safe_at(t);
  safe_clear = 1'b1;
  put_link(limchk_safe_pkg::CAUSE_ACK);
  safe_at(t + 1);
  put_link(limchk_safe_pkg::CAUSE_ACK);
  tick(20);
  safe_report("ACK with a clear, ACK again next cycle");
  safe_settle();
  put_quiet_record();
  tick(30);
endtask

// ==========================================================================
// Reset in safe state and the first cycle after reset
// ==========================================================================
task automatic reset_and(int unsigned what);
  drive_begin();
  enable = 1'b0;
  apply_reset(3);
  // inputs of the first cycle after reset
  case (what)
    1: safe_clear = 1'b1;
    2: glk_cause[limchk_safe_pkg::CAUSE_ACK] = 1'b1;
    3: begin
      safe_clear = 1'b1;
      glk_cause[limchk_safe_pkg::CAUSE_READBACK] = 1'b1;
    end
    default: ;
  endcase
  tick(10);
  safe_report($sformatf("reset, then case %0d", what));
  drive_begin();
  enable = 1'b1;
  cfg_load = 1'b1;
  hist_clear = 1'b1;
  heat_init = 1'b1;
  tick(20);
  inject = 1'b1;
endtask

task automatic test_safe_reset();
  safe_start();
  safe_settle();
  drive_source(SRC_OVERFLOW, safe_next(10));
  tick(10);
  for (int what = 0; what < 4; what++) begin
    reset_and(what);
    drive_source(SRC_BACKWARD, safe_next(30));
    tick(10);
    put_quiet_record();
    tick(30);
    safe_settle();
  end

  // reset with a record in flight
  climb_to(2000);
  put_record(2000);
  tick(3);
  reset_and(0);
  safe_settle();
endtask

// ==========================================================================
// Random causes, clears and records
// ==========================================================================
// A clear is not driven in a view timeout cycle, which
// chk_watchdog_clear_bound covers, nor while an event waits, whose order
// against an older waiting event the specification leaves open. Records are
// injected only while enabled, because an injected record bypasses the
// limiter input that holds a cooling step while disabled.
task automatic test_safe_random();
  int unsigned seed = 52817;
  int unsigned kind;
  longint unsigned next_record = 0;
  longint unsigned next_tap = 0;
  bit views_on = 1'b1;
  void'($value$plusargs("seed=%d", seed));
  process::self().srandom(seed);
  $display("seed %0d", seed);
  safe_start();
  cfg.view_period = 300;
  drive_begin();
  enable = 1'b0;
  tick(4);
  enable_block(1'b0, 1'b0);
  tick(10);
  for (int step = 0; step < 40000; step++) begin
    drive_begin();
    kind = $urandom_range(0, 999);
    if (safe_ref.now >= next_record && kind < 60 && enable) begin
      int unsigned m = safe_ref.slew_ref + $urandom_range(0, cfg.slew_up + 40);
      if ($urandom_range(0, 9) == 0) m = failing_malim($urandom_range(0, 3));
      else if ($urandom_range(0, 3) == 0) m = $urandom_range(cfg.ma_min, cfg.ma_max);
      if (m > cfg.ma_max + 100) m = cfg.ma_max + 100;
      put_record(m, $urandom_range(0, 5) == 0 ? (1 << limchk_safe_pkg::FLG_CAP_CUT) : 0);
      next_record = safe_ref.now + 1 + $urandom_range(21, 60);
    end
    // views and most clears stop now and then, so that the watchdog expires
    if (step % 2000 == 0) views_on = $urandom_range(0, 3) != 0;
    if (views_on && safe_ref.now >= next_tap && kind >= 100 && kind < 130) begin
      int unsigned flags = 0;
      if ($urandom_range(0, 5) == 0) flags = 1 << limchk_safe_pkg::FLG_CRC_BAD;
      if ($urandom_range(0, 9) == 0) flags = 1 << limchk_safe_pkg::FLG_FRAME_ERR;
      if ($urandom_range(0, 9) == 0) flags = 1 << limchk_safe_pkg::FLG_PRED_ONLY;
      put_tap(($urandom_range(0, 7) == 0) ? tap_angle - $urandom_range(1, 20'h80000) :
                  tap_angle + $urandom_range(0, 20'h7FFFF), flags);
      next_tap = safe_ref.now + 1 + 21;
    end
    if (kind >= 200 && kind < 215) glk_cause = 8'($urandom_range(1, 7)) << 3;
    if (kind >= 300 && kind < 330 && (views_on || kind == 300) && !safe_ref.timeout &&
        safe_ref.waiting.size() == 0)
      safe_clear = 1'b1;
    if (kind == 400 && safe_ref.in_flight.size() == 0 && safe_ref.now >= next_record &&
        rules.now >= rules.decay_ready + 2 && !rules.step_waiting) begin
      enable = !enable;
      if (enable) cfg_load = 1'b1;
      next_record = safe_ref.now + 10;
    end
    if (kind == 401) ing_busy = !ing_busy;
  end
  drive_begin();
  ing_busy = 1'b0;
  enable = 1'b1;
  tick(40);
endtask

// ==========================================================================
// Dispatch and summary
// ==========================================================================
task automatic safe_summary();
  tick(30);
  if (safe_expected.size() != 0) safe_mismatch($sformatf("%0d events missing", safe_expected.size()));
  $display("safe reference: %0d differences, %0d entries, %0d clears, %0d check failures",
           safe_errors, safe_ref.n_entries, safe_ref.n_clears, safe_ref.n_fails);
  $display("safe reference: %0d events seen, %0d merged, %0d safe records, %0d reduced, causes %h",
           safe_events_seen, safe_ref.n_merged, safe_ref.n_safe_records, safe_ref.n_reduced,
           safe_ref.cause_history);
  $display("safe reference: %0d records with stage s5 in the first safe cycle", safe_ref.n_at_entry);
  foreach (safe_event_lag[k]) $display("safe reference: %0d events %0d cycles after the earliest", safe_event_lag[k], k);
  $display("safe reference: %0d records safe after a clear before they left", safe_ref.n_kept_safe);
  $display("event order: %0d events, %0d merged, %0d differences, %0d quiet cycles agreeing",
           safe_order_events, safe_order_merged, safe_order_errors, safe_order_agree);
endtask

function automatic bit is_safe_test(string name);
  case (name)
    "safe_clear_race", "safe_clear_after_fail", "safe_two_causes", "safe_in_safe",
        "safe_backward_edges",
        "safe_disabled", "safe_setpoint", "safe_setpoint_entry", "safe_events", "safe_reset",
        "safe_random", "safe_sweep", "safe_event_order", "safe_dr17", "safe_fallback_commit":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_safe_test(string name);
  case (name)
    "safe_clear_race": test_safe_clear_race();
    "safe_clear_after_fail": test_safe_clear_after_fail();
    "safe_backward_edges": test_safe_backward_edges();
    "safe_setpoint_entry": test_safe_setpoint_entry();
    "safe_two_causes": test_safe_two_causes();
    "safe_in_safe":    test_safe_in_safe();
    "safe_disabled":   test_safe_disabled();
    "safe_setpoint":   test_safe_setpoint();
    "safe_events":     test_safe_events();
    "safe_reset":      test_safe_reset();
    "safe_sweep":      test_safe_sweep();
    "safe_event_order": test_safe_event_order();
    "safe_dr17":       test_safe_dr17();
    "safe_fallback_commit": test_safe_fallback_commit();
    default:           test_safe_random();
  endcase
  safe_summary();
endtask
