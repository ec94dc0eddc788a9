// ============================================================================
// tb_limchk_safe_sweep_tests.svh : safe entry, clear and event order sweeps
// ============================================================================

// ==========================================================================
// Scheduled inputs
// ==========================================================================
typedef enum int {
  ACT_RECORD,
  ACT_PROBE,
  ACT_LINK,
  ACT_TAP_GOOD,
  ACT_TAP_BACK,
  ACT_FALLBACK,
  ACT_CLEAR
} sweep_action_e;

typedef struct {
  longint unsigned cycle;
  sweep_action_e   kind;
  int unsigned     value;
  int unsigned     flags;
} sweep_action_t;

sweep_action_t sweep_plan[$];
int unsigned probe_seq = 16'h8000;

task automatic plan(longint unsigned cycle, sweep_action_e kind, int unsigned value = 0,
                    int unsigned flags = 0);
  sweep_action_t a;
  a.cycle = cycle;
  a.kind  = kind;
  a.value = value;
  a.flags = flags;
  sweep_plan.push_back(a);
endtask

// Limiter record whose stage s5 falls with that of a checker record
// entering in cycle entry
task automatic plan_pair(longint unsigned entry, int unsigned malim, int unsigned request,
                         int unsigned flags = 0);
  plan(entry - limchk_safe_pkg::LIM_LAT, ACT_PROBE, request, flags);
  plan(entry, ACT_RECORD, malim, flags);
endtask

task automatic put_probe(int unsigned request, int unsigned flags);
  mod_valid = 1'b1;
  mod_rec = '0;
  mod_rec[SEQ_LSB+:16] = 16'(probe_seq);
  mod_rec[MAREQ_LSB+:16] = 16'(request);
  mod_rec[FLAGS_LSB+:16] = 16'(flags);
  probe_seq = (probe_seq + 1) | 16'h8000;
endtask

task automatic run_plan();
  sweep_plan.sort() with (item.cycle);
  while (sweep_plan.size() != 0) begin
    longint unsigned c = sweep_plan[0].cycle;
    if (c > safe_ref.now + 10_000) begin
      fail($sformatf("stimulus planned for cycle %0d, far beyond %0d", c, safe_ref.now));
      sweep_plan.delete();
      return;
    end
    safe_at(c);
    while (sweep_plan.size() != 0 && sweep_plan[0].cycle == c) begin
      sweep_action_t a = sweep_plan.pop_front();
      case (a.kind)
        ACT_RECORD:   put_record(a.value, a.flags);
        ACT_PROBE:    put_probe(a.value, a.flags);
        ACT_LINK:     glk_cause |= 8'(a.value);
        ACT_TAP_GOOD: put_tap(tap_angle + 20'd873);
        ACT_TAP_BACK: put_tap(tap_angle - 20'd100 - 20'(a.value));
        ACT_FALLBACK: cfg.fallback = a.value;
        default:      safe_clear = 1'b1;
      endcase
    end
  end
endtask

// ==========================================================================
// Setup
// ==========================================================================
// A view period of 400 puts the watchdog timeout 600 cycles after its last
// restart, which is long enough for a case to run between two clears.
localparam int SWEEP_PERIOD = 400;
localparam int SWEEP_TIMEOUT = SWEEP_PERIOD + SWEEP_PERIOD / 2;
localparam int SWEEP_FIRST = -2;
localparam int SWEEP_LAST = 11;
localparam int SWEEP_HIGH = 3600;
localparam int SWEEP_LOW = 800;

typedef enum int {
  SWEEP_CAP,
  SWEEP_WATCHDOG,
  SWEEP_BACKWARD,
  SWEEP_READBACK,
  SWEEP_ACK,
  SWEEP_OVERFLOW
} sweep_cause_e;

int unsigned sweep_cases = 0;
int unsigned sweep_failed = 0;
int unsigned sweep_errors_before = 0;

// One line for every case with differences
task automatic sweep_case_done(string what);
  sweep_cases++;
  if (safe_errors != sweep_errors_before) begin
    sweep_failed++;
    if (sweep_failed <= 60)
      $display("case %-52s %0d differences", what, safe_errors - sweep_errors_before);
  end
  sweep_errors_before = safe_errors;
endtask

function automatic string sweep_name(sweep_cause_e cause);
  case (cause)
    SWEEP_CAP:      return "CAP";
    SWEEP_WATCHDOG: return "WATCHDOG";
    SWEEP_BACKWARD: return "BACKWARD";
    SWEEP_READBACK: return "READBACK";
    SWEEP_ACK:      return "ACK";
    default:        return "OVERFLOW";
  endcase
endfunction

function automatic int unsigned sweep_link_bit(sweep_cause_e cause);
  case (cause)
    SWEEP_READBACK: return 1 << limchk_safe_pkg::CAUSE_READBACK;
    SWEEP_ACK:      return 1 << limchk_safe_pkg::CAUSE_ACK;
    default:        return 1 << limchk_safe_pkg::CAUSE_OVERFLOW;
  endcase
endfunction

task automatic sweep_reconfigure(int unsigned view_period);
  drive_begin();
  enable = 1'b0;
  tick(4);
  cfg.view_period = view_period;
  enable_block(1'b0, 1'b0);
  tick(10);
endtask

// Clear, then move the slew reference to level with passing records. The
// clear is the last watchdog restart before the case.
task automatic sweep_prepare(int unsigned level, output longint unsigned restart);
  int unsigned steps = 0;
  restart = safe_next(2);
  safe_at(restart);
  safe_clear = 1'b1;
  tick(30);
  while (safe_ref.slew_ref != level) begin
    int unsigned r = safe_ref.slew_ref;
    int unsigned m = level;
    if (m > r + cfg.slew_up) m = r + cfg.slew_up;
    if (m + cfg.slew_down < r) m = r - cfg.slew_down;
    if (++steps > 20) begin
      fail($sformatf("slew reference held at %0d, not %0d", r, level));
      return;
    end
    put_record(m);
    tick(30);
  end
endtask

// Safe state first high in cycle at, from the given cause
task automatic plan_cause(sweep_cause_e cause, longint unsigned at, int unsigned level);
  case (cause)
    SWEEP_CAP:      plan_pair(at - 6, cfg.ma_min - 1, cfg.ma_min);
    SWEEP_WATCHDOG: ;
    SWEEP_BACKWARD: begin
      plan(at - 22, ACT_TAP_GOOD);
      plan(at - 1, ACT_TAP_BACK, level % 64);
    end
    default:        plan(at - 1, ACT_LINK, sweep_link_bit(cause));
  endcase
endtask

// Records after the case show both slew references. The limiter request of
// 0xFFFF shows the limiter's reference as MALIM minus the up slew, and the
// checker record sits at one edge of the checker's own slew window.
task automatic plan_followup(longint unsigned entry, bit upper);
  longint unsigned r = safe_ref.slew_ref;
  int unsigned     m;
  if (upper) m = r + cfg.slew_up;
  else m = (r > cfg.ma_min + cfg.slew_down) ? r - cfg.slew_down : cfg.ma_min;
  plan_pair(entry, m, 16'hFFFF);
endtask

task automatic sweep_followup(longint unsigned after, bit upper);
  safe_at(after);
  safe_clear = 1'b1;
  tick(24);
  plan_followup(safe_next(12), upper);
  run_plan();
  tick(24);
endtask

// ==========================================================================
// Safe entry swept over one record
// ==========================================================================
// The record's limiter stage s5 is entry - 3 and it leaves in entry + 6. CAP
// can only come from the record itself, because a failing record closer
// than the minimum spacing is not a legal input, so it enters at stage
// s5 + 9 alone.
task automatic sweep_entry_case(sweep_cause_e cause, int unsigned level, bit up, int offset);
  longint unsigned restart;
  longint unsigned entry;
  longint unsigned at;
  int unsigned     command;

  sweep_prepare(level, restart);
  if (cause == SWEEP_WATCHDOG) at = restart + SWEEP_TIMEOUT;
  else at = safe_next(60);
  entry = at + limchk_safe_pkg::REF_LEAD - longint'(offset);

  if (up) command = level + cfg.slew_up - 40;
  else command = (level > cfg.ma_min + cfg.slew_down) ? level - cfg.slew_down + 60 : cfg.ma_min;
  if (cause == SWEEP_CAP) begin
    if (up) command = level + cfg.slew_up + 1;
    else command = level - cfg.slew_down - 1;
  end else plan_cause(cause, at, level);
  plan_pair(entry, command, command);
  run_plan();
  sweep_followup(entry + 10, offset[0]);
  sweep_case_done($sformatf("entry %s at s5 offset %0d, level %0d %s", sweep_name(cause), offset,
                            level, up ? "up" : "down"));
endtask

// ==========================================================================
// Clear swept over one record
// ==========================================================================
task automatic sweep_clear_case(sweep_cause_e cause, int unsigned level, bit up, int offset);
  longint unsigned restart;
  longint unsigned entry;
  longint unsigned at;
  longint unsigned r;
  int unsigned     command;

  sweep_prepare(level, restart);
  if (cause == SWEEP_WATCHDOG) at = restart + SWEEP_TIMEOUT;
  else at = safe_next(60);
  entry = at + 30;
  plan_cause(cause, at, level);
  run_plan();

  // command from the reference as lowered by the safe state
  safe_wait(entry - limchk_safe_pkg::LIM_LAT - 1);
  r = safe_ref.slew_ref;
  if (up) command = r + cfg.slew_up - 40;
  else command = (r > cfg.ma_min + cfg.slew_down) ? r - cfg.slew_down + 60 : cfg.ma_min;
  plan_pair(entry, command, command);
  plan(entry - limchk_safe_pkg::REF_LEAD + longint'(offset), ACT_CLEAR);
  run_plan();
  sweep_followup(entry + 10, offset[0]);
  sweep_case_done($sformatf("clear after %s at s5 offset %0d, level %0d %s", sweep_name(cause),
                            offset, level, up ? "up" : "down"));
endtask

task automatic test_safe_sweep();
  int unsigned levels[2] = '{SWEEP_HIGH, SWEEP_LOW};
  safe_start();
  sweep_reconfigure(SWEEP_PERIOD);
  for (int c = SWEEP_CAP; c <= SWEEP_OVERFLOW; c++)
  foreach (levels[l])
  for (int up = 0; up < 2; up++)
  for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) begin
    if (c != SWEEP_CAP || offset == SWEEP_LAST - 2)
      sweep_entry_case(sweep_cause_e'(c), levels[l], up[0], offset);
    sweep_clear_case(sweep_cause_e'(c), levels[l], up[0], offset);
  end
  $display("sweep: %0d cases, %0d with differences", sweep_cases, sweep_failed);
endtask

// ==========================================================================
// Fallback raised by a commit while a safe entry intervenes
// ==========================================================================
// Record P leaves at 4,000. Record C carries a commit that raises the
// fallback from 1,600 to 3,000 and reads its reference at stage s5 in
// cycle p + 12. Safe state rises at p + offset. C must not leave more than
// the up slew above P as lowered by the safe state.
task automatic dr17_case(int offset, bit second_up);
  longint unsigned restart;
  longint unsigned p;
  longint unsigned entry;
  int unsigned     high = 4000;
  int unsigned     commit = 1 << limchk_safe_pkg::FLG_COMMIT;

  safe_start();
  sweep_prepare(high, restart);
  p = safe_next(40);
  plan_pair(p - limchk_safe_pkg::CHK_LAT, high, high);
  entry = p + 12 + limchk_safe_pkg::REF_LEAD;
  plan_pair(entry, second_up ? high + cfg.slew_up : high, 16'hFFFF, commit);
  plan(p + offset - 1, ACT_LINK, 1 << limchk_safe_pkg::CAUSE_ACK);
  plan(p + 5, ACT_FALLBACK, 3000);
  run_plan();
  sweep_followup(entry + 10, 1'b0);
  sweep_case_done($sformatf("commit to 3000 with safe state at p + %0d%s", offset,
                            second_up ? ", up command" : ""));
  cfg.fallback = 1600;
endtask

task automatic test_safe_dr17();
  for (int offset = 8; offset <= 22; offset++) begin
    dr17_case(offset, 1'b0);
    dr17_case(offset, 1'b1);
  end
  $display("dr17: %0d cases, %0d with differences", sweep_cases, sweep_failed);
endtask

// ==========================================================================
// Shadow fallback written after a commit has left the limiter
// ==========================================================================
// Record C carries a commit and leaves the limiter in cycle c. The shadow
// fallback changes from 1,600 in c + delay, and safe state rises in
// c + rise. Limiter and checker keep the fallback that C loaded until the
// next commit, so both lower their slew references to 1,600.
task automatic fallback_commit_case(int unsigned shadow, int delay, int rise);
  longint unsigned restart;
  longint unsigned c;
  int unsigned     high = 4000;
  int unsigned     commit = 1 << limchk_safe_pkg::FLG_COMMIT;

  safe_start();
  sweep_prepare(high, restart);
  c = safe_next(40);
  plan_pair(c, high, high, commit);
  plan(c + delay, ACT_FALLBACK, shadow);
  plan(c + rise - 1, ACT_LINK, 1 << limchk_safe_pkg::CAUSE_ACK);
  run_plan();
  sweep_followup(c + 30, 1'b0);
  sweep_case_done($sformatf("shadow fallback %0d at c + %0d, safe state at c + %0d", shadow,
                            delay, rise));
  cfg.fallback = 1600;
endtask

task automatic test_safe_fallback_commit();
  int unsigned shadows[2] = '{800, 3000};
  int          delays[3] = '{1, 2, 6};
  int          rises[2] = '{1, 10};
  foreach (shadows[s])
  foreach (delays[d])
  foreach (rises[r]) fallback_commit_case(shadows[s], delays[d], rises[r]);
  $display("fallback commit: %0d cases, %0d with differences", sweep_cases, sweep_failed);
endtask

// ==========================================================================
// Causes and clears at every spacing, against the order rule
// ==========================================================================
// The events are checked by the order rule alone, because the cycle in
// which two events of one code may still merge depends on the event
// latency, which the specification leaves to the design. Safe state, causes
// and records are still compared in every cycle.
task automatic dr18_prefix(int clear_after, bit second);
  longint unsigned t = safe_next(40);
  // failure decided in t, clear and a new cause clear_after cycles later
  plan(t - 5, ACT_RECORD, cfg.ma_max + 16);
  plan(t + clear_after, ACT_CLEAR);
  plan(t + clear_after, ACT_LINK, 1 << limchk_safe_pkg::CAUSE_ACK);
  if (second) plan(t + clear_after + 1, ACT_LINK, 1 << limchk_safe_pkg::CAUSE_OVERFLOW);
  run_plan();
  tick(30);
  safe_at(safe_next(2));
  safe_clear = 1'b1;
  tick(30);
  sweep_case_done($sformatf("check failure, clear %0d cycles later with ACK%s", clear_after,
                            second ? " and OVERFLOW" : ""));
endtask

task automatic test_safe_event_order();
  int unsigned seed = 7121;
  longint unsigned next_record = 0;
  longint unsigned next_tap = 0;
  bit views_on = 1'b1;
  longint unsigned last_clear = 0;
  void'($value$plusargs("seed=%d", seed));
  process::self().srandom(seed);
  $display("seed %0d", seed);
  safe_start();
  safe_exact_events = 1'b0;
  safe_settle();

  // check failure, then a clear and a new cause in one cycle
  for (int gap = 0; gap <= 4; gap++) begin
    dr18_prefix(gap, 1'b0);
    dr18_prefix(gap, 1'b1);
  end

  // random causes and clears
  sweep_reconfigure(40);
  for (int step = 0; step < 60000; step++) begin
    int unsigned kind;
    drive_begin();
    kind = $urandom_range(0, 999);
    if (step % 1500 == 0) views_on = $urandom_range(0, 4) != 0;

    // clears at least three cycles apart, as the register unit sends them
    if (kind < 80) glk_cause = 8'($urandom_range(1, 7)) << 3;
    if (kind >= 80 && kind < 300 && safe_ref.now >= last_clear + 3) begin
      safe_clear = 1'b1;
      last_clear = safe_ref.now;
    end
    if (kind >= 300 && kind < 315 && safe_ref.now >= next_tap) begin
      put_tap(tap_angle - $urandom_range(1, 20'h7FFFF));
      next_tap = safe_ref.now + 21;
    end
    if (kind >= 315 && kind < 345 && safe_ref.now >= next_record) begin
      int unsigned m = safe_ref.slew_ref;
      if ($urandom_range(0, 2) == 0) m = failing_malim($urandom_range(0, 3));
      if (m < cfg.ma_min) m = cfg.ma_min;
      if (m > cfg.ma_max + 100) m = cfg.ma_max + 100;
      put_record(m);
      next_record = safe_ref.now + 16 + $urandom_range(0, 20);
    end

    // good views keep the watchdog quiet, except in spans without them
    if (views_on && safe_ref.now >= next_tap && kind >= 500 && kind < 560) begin
      put_tap(tap_angle + $urandom_range(0, 20'h7FFFF));
      next_tap = safe_ref.now + 21;
    end
  end
  drive_begin();
  tick(40);
  safe_at(safe_next(2));
  safe_clear = 1'b1;
  tick(40);
  sweep_case_done("random causes and clears");
endtask
