// ============================================================================
// tb_limchk_rule_tests.svh : watchdog bound and cooling hold tests
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================

// Waits so that the next drive_begin() drives cycle target of the reference
task automatic wait_drive(longint unsigned target);
  if (rules.now + 1 > target) begin
    fail($sformatf("cycle %0d already passed, next is %0d", target, rules.now + 1));
    return;
  end
  while (rules.now + 1 < target) tick(1);
endtask

// A record of the drain, with no ingest tap because its view ended earlier
task automatic drive_record(int unsigned req);
  drive_begin();
  mod_valid = 1'b1;
  mod_rec = '0;
  mod_rec[SEQ_LSB+:16] = 16'(seq);
  mod_rec[MAREQ_LSB+:16] = 16'(req);
  mod_rec[MAFIN_LSB+:16] = 16'hDEAD;
  seq++;
endtask

task automatic expect_step_at(string what, longint unsigned due, longint unsigned at);
  if (rules.last_due != due)
    fail($sformatf("%s: step due in cycle %0d, stimulus aimed at %0d", what, rules.last_due, due));
  else if (rules.last_step != at)
    fail($sformatf("%s: reference steps in cycle %0d, expected %0d", what, rules.last_step, at));
  else $display("%-34s due %0d, step %0d (+%0d)", what, due, at, at - due);
endtask

// First due cycle at least margin cycles ahead of the next drivable one
function automatic longint unsigned due_after(int unsigned margin);
  longint unsigned due = rules.next_due(cfg.view_period);
  while (due < rules.now + 1 + margin) due += cfg.view_period;
  return due;
endfunction

// Heat far above the cooling resolution, then disabled and drained
task automatic heat_up_and_disable();
  start();
  clear_safe();
  repeat (20) send(4000);
  tick(40);
  disable_block();
  tick(2);
endtask

// ==========================================================================
// Watchdog at its bound and one cycle before
// ==========================================================================
typedef enum int {
  RESTART_VIEW,
  RESTART_SKIP_END,
  RESTART_LOAD,
  RESTART_CLEAR
} restart_kind_e;

task automatic drive_restart(restart_kind_e kind);
  drive_begin();
  case (kind)
    RESTART_VIEW: begin
      ing_valid = 1'b1;
      ing_rec = '0;
      ing_rec[ANGLE_LSB+:20] = 20'(tap_angle);
      tap_angle += 20'd873;
    end
    RESTART_SKIP_END: skip_end = 1'b1;
    RESTART_LOAD: cfg_load = 1'b1;
    default: safe_clear = 1'b1;
  endcase
endtask

int unsigned watch_periods[$] = '{400, 401, 5, 6, 7};

task automatic watchdog_bound_at(int unsigned view_period);
  longint unsigned t0;
  longint unsigned period = view_period + view_period / 2;

  // new period written as the block is disabled, then enable restarts the count
  drive_begin();
  enable = 1'b1;
  drive_begin();
  enable = 1'b0;
  cfg.view_period = view_period;
  tick(6);
  drive_begin();
  enable = 1'b1;
  cfg_load = 1'b1;
  tick(1);
  clear_safe();
  t0 = rules.now - 1;

  // every restart one cycle before the bound
  for (int kind = RESTART_VIEW; kind <= RESTART_CLEAR; kind++) begin
    wait_drive(t0 + period - 1);
    drive_restart(restart_kind_e'(kind));
    t0 = t0 + period - 1;
    tick(1);
    if (rules.restart_count != period - 1)
      fail($sformatf("restart %0d fell %0d cycles after the last, aimed at %0d", kind,
                     rules.restart_count, period - 1));
  end
  if (chk_safe) fail($sformatf("period %0d: safe state before the bound", period));

  // a view in the cycle of the bound, timeout and cause in that cycle
  wait_drive(t0 + period);
  drive_restart(RESTART_VIEW);
  tick(1);
  if (rules.last_timeout != t0 + period || !rules.watchdog_cause)
    fail($sformatf("period %0d: reference timeout at %0d, aimed at %0d", period,
                   rules.last_timeout, t0 + period));
  t0 = t0 + period;

  // two more timeouts with no stimulus at all
  wait_drive(t0 + period + 2);
  if (rules.last_timeout != t0 + period)
    fail($sformatf("period %0d: repeat at %0d, aimed at %0d", period, rules.last_timeout,
                   t0 + period));
  t0 = t0 + period;
  wait_drive(t0 + period + 2);
  if (rules.last_timeout != t0 + period)
    fail($sformatf("period %0d: repeat at %0d, aimed at %0d", period, rules.last_timeout,
                   t0 + period));
  clear_safe();
  t0 = rules.now - 1;

  // enable low from the cycle before the bound, the count runs on busy
  ing_busy = 1'b1;
  wait_drive(t0 + period - 1);
  drive_begin();
  enable = 1'b0;
  wait_drive(t0 + period + 2);
  if (rules.last_timeout != t0 + period || chk_safe)
    fail($sformatf("period %0d: disabled timeout at %0d, safe %0d", period, rules.last_timeout,
                   chk_safe));
  t0 = t0 + period;
  wait_drive(t0 + period - 2);
  drive_begin();
  enable = 1'b1;
  wait_drive(t0 + period);
  drive_begin();
  enable = 1'b0;
  tick(2);
  if (!chk_safe || !rules.watchdog_cause)
    fail($sformatf("period %0d: enable high before the bound, no watchdog cause", period));
  t0 = t0 + period;

  // busy falls one cycle before the bound while disabled
  wait_drive(t0 + period - 1);
  drive_begin();
  ing_busy = 1'b0;
  wait_drive(t0 + 3 * period);
  if (rules.last_timeout != t0) fail($sformatf("period %0d: timeout while held", period));
endtask

task automatic test_watchdog_bound();
  int unsigned entries;
  old_model_on = 1'b0;
  default_cfg();
  start();
  clear_safe();
  foreach (watch_periods[i]) watchdog_bound_at(watch_periods[i]);

  // reset in mid-count, then the enable of the first cycle after it
  clear_safe();
  tick(5);
  entries = rules.watchdog_entries;
  start();
  clear_safe();
  wait_drive(rules.now + cfg.view_period + cfg.view_period / 2 + 2);
  if (rules.watchdog_entries != entries + 1) fail("no timeout after reset and enable");
endtask

// ==========================================================================
// Safe-state clear around the timeout cycle
// ==========================================================================
task automatic test_watchdog_clear_bound();
  longint unsigned t0;
  longint unsigned period;
  old_model_on = 1'b0;
  default_cfg();
  period = cfg.view_period + cfg.view_period / 2;
  start();
  clear_safe();
  t0 = rules.now - 1;

  // a clear one cycle before the timeout restarts the count
  wait_drive(t0 + period - 1);
  drive_restart(RESTART_CLEAR);
  t0 = t0 + period - 1;
  tick(1);

  // a clear one cycle after the timeout leaves safe state
  wait_drive(t0 + period + 1);
  drive_restart(RESTART_CLEAR);
  tick(2);
  if (chk_safe || chk_cause != 8'h0)
    fail($sformatf("clear after the timeout cycle left safe %0d cause %h", chk_safe, chk_cause));
  t0 = t0 + period + 1;

  // a clear in the timeout cycle loses against the timeout
  wait_drive(t0 + period);
  drive_restart(RESTART_CLEAR);
  tick(2);
  if (!chk_safe || chk_cause != (8'h1 << limchk_rules_pkg::CAUSE_WATCHDOG))
    fail($sformatf("clear in the timeout cycle left safe %0d cause %h", chk_safe, chk_cause));
  t0 = t0 + period;

  // the same with the cause already set by the timeout before
  wait_drive(t0 + period + 2);
  t0 = t0 + period;
  wait_drive(t0 + period);
  drive_restart(RESTART_CLEAR);
  tick(2);
  if (!chk_safe || chk_cause != (8'h1 << limchk_rules_pkg::CAUSE_WATCHDOG))
    fail($sformatf("clear in the timeout cycle with the cause set left safe %0d cause %h", chk_safe,
                   chk_cause));
  wait_drive(rules.now + period);
endtask

// ==========================================================================
// Cooling step due at the edges of the hold of a drain record
// ==========================================================================
task automatic test_cool_hold_edge();
  int              offsets[$] = '{-2, -1, 0, 1, 2, 20, 21, 22, 23, 24};
  longint unsigned due;
  longint unsigned entry;
  longint unsigned hold_end;
  int              offset;

  old_model_on = 1'b0;
  default_cfg();
  cfg.kcool = 64'd1 << 29;  // 1/8 per step
  heat_up_and_disable();

  // offset is the due cycle counted from the record's entry
  foreach (offsets[k]) begin
    offset = offsets[k];
    due = due_after(30);
    entry = due - longint'(offset);
    hold_end = entry + limchk_rules_pkg::LIM_LATENCY + limchk_rules_pkg::CHK_LATENCY +
        limchk_rules_pkg::HOLD_AFTER_FINAL;
    wait_drive(entry);
    drive_record(4000 + 100 * k);
    wait_drive(due + 40);
    expect_step_at($sformatf("due at entry %0d", offset), due,
                   (offset >= 0 && due <= hold_end) ? hold_end + 1 : due);
  end

  // two records whose holds meet, the due step in the first cycle of the second
  due = due_after(30);
  entry = due - 23;
  wait_drive(entry);
  drive_record(3000);
  wait_drive(entry + 23);
  drive_record(3000);
  wait_drive(due + 60);
  expect_step_at("due as the next record enters", due, due + 23);
endtask

// ==========================================================================
// VIEW_PERIOD and HEAT_KCOOL written while disabled and drained
// ==========================================================================
task automatic kcool_write_at(longint unsigned cycle_at);
  wait_drive(cycle_at);
  drive_begin();
  cfg.kcool = (cfg.kcool == (64'd1 << 29)) ? (64'd1 << 28) : (64'd1 << 29);
endtask

task automatic test_cool_static_writes();
  longint unsigned base;
  longint unsigned due;
  int unsigned     entries;
  int              lead[$] = '{-6, -5, -4, -1, 0, 1};

  old_model_on = 1'b0;
  default_cfg();
  cfg.kcool = 64'd1 << 29;
  heat_up_and_disable();

  // longer period written 200 cycles into the interval
  base = rules.due_base;
  wait_drive(base + 200);
  drive_begin();
  cfg.view_period = 700;
  wait_drive(base + 720);
  expect_step_at("VIEW_PERIOD raised", base + 700, base + 700);

  // shorter period, still above the running count
  base = rules.due_base;
  wait_drive(base + 100);
  drive_begin();
  cfg.view_period = 300;
  wait_drive(base + 320);
  expect_step_at("VIEW_PERIOD lowered above count", base + 300, base + 300);

  // the same value written again
  base = rules.due_base;
  wait_drive(base + 150);
  drive_begin();
  cfg.view_period = 300;
  wait_drive(base + 320);
  expect_step_at("VIEW_PERIOD rewritten", base + 300, base + 300);

  // k_cool written a few cycles around a due step
  foreach (lead[k]) begin
    due = due_after(10);
    kcool_write_at(due + longint'(lead[k]));
    wait_drive(due + 20);
    expect_step_at($sformatf("HEAT_KCOOL at due %0d", lead[k]), due,
                   (lead[k] <= 0 && lead[k] + limchk_rules_pkg::DECAY_AFTER_KCOOL > 0) ?
                       due + longint'(lead[k] + limchk_rules_pkg::DECAY_AFTER_KCOOL) : due);
  end

  // k_cool written every six cycles, steps still pass between the writes
  due = due_after(30);
  for (longint unsigned at = due - 20; at < due + 40; at += 6) kcool_write_at(at);
  wait_drive(due + 60);
  if (rules.last_due != due || rules.last_step < due || rules.last_step > due + 5)
    fail($sformatf("k_cool every six cycles: due %0d, step %0d", rules.last_due, rules.last_step));

  // k_cool written every three cycles holds the step, two dues merge
  due = due_after(10);
  wait_drive(due + 1);
  drive_begin();
  cfg.view_period = 30;
  due = due_after(20);
  for (longint unsigned at = due - 10; at < due + 45; at += 3) kcool_write_at(at);
  wait_drive(due + 70);
  if (rules.n_merged == 0) fail("no merged step while k_cool kept changing");
  $display("k_cool every three cycles: last due %0d, step %0d, %0d merged", rules.last_due,
           rules.last_step, rules.n_merged);

  // both written in one cycle, then the enable takes the new period
  cfg.view_period = 200;
  tick(250);
  due = due_after(10);
  wait_drive(due - 3);
  drive_begin();
  cfg.view_period = 260;
  cfg.kcool = 64'd1 << 27;
  wait_drive(due + 80);
  expect_step_at("both written together", due + 60, due + 60);
  entries = rules.watchdog_entries;
  drive_begin();
  enable = 1'b1;
  cfg_load = 1'b1;
  wait_drive(rules.now + 390 + 3);
  if (rules.watchdog_entries != entries + 1) fail("no timeout on the new view period");
endtask

// ==========================================================================
// Writes whose due cycle follows from the present period alone
// ==========================================================================
task automatic test_cool_period_equal();
  longint unsigned base;
  old_model_on = 1'b0;
  default_cfg();
  cfg.kcool = 64'd1 << 29;
  heat_up_and_disable();

  // VIEW_PERIOD written equal to the cycles since the last due step
  base = rules.due_base;
  wait_drive(base + 200);
  drive_begin();
  cfg.view_period = 200;
  wait_drive(base + 220);
  expect_step_at("VIEW_PERIOD equal to count", base + 200, base + 200);
  wait_drive(base + 420);
  expect_step_at("next step", base + 400, base + 400);
  wait_drive(base + 1000);
endtask

task automatic test_cool_period_below();
  longint unsigned base;
  old_model_on = 1'b0;
  default_cfg();
  cfg.kcool = 64'd1 << 29;
  heat_up_and_disable();

  // VIEW_PERIOD written below the cycles since the last due step
  base = rules.due_base;
  wait_drive(base + 200);
  drive_begin();
  cfg.view_period = 50;
  wait_drive(base + 220);
  expect_step_at("VIEW_PERIOD below count", base + 200, base + 200);
  wait_drive(base + 270);
  expect_step_at("next step", base + 250, base + 250);
  wait_drive(base + 1000);
endtask

// A period below 5 written with the disable, steps five cycles apart
task automatic cool_small_period(int unsigned view_period);
  longint unsigned first;
  old_model_on = 1'b0;
  default_cfg();
  cfg.kcool = 64'd1 << 29;
  start();
  clear_safe();
  repeat (20) send(4000);
  tick(40);
  drive_begin();
  enable = 1'b0;
  cfg.view_period = view_period;
  first = rules.now;
  wait_drive(first + 62);
  $display("VIEW_PERIOD %0d: %0d steps in 60 cycles, last in cycle %0d of the scan end", view_period,
           rules.n_step, rules.last_step - first);
  if (rules.n_step != ((view_period == 0) ? 13 : 12))
    fail($sformatf("reference took %0d steps in 60 cycles", rules.n_step));
endtask

task automatic test_cool_period_one();
  cool_small_period(1);
endtask

task automatic test_cool_period_zero();
  cool_small_period(0);
endtask

// VIEW_PERIOD raised in the cycle in which the old value makes a step due
task automatic test_cool_period_due_cycle();
  longint unsigned base;
  old_model_on = 1'b0;
  default_cfg();
  cfg.kcool = 64'd1 << 29;
  heat_up_and_disable();
  base = rules.due_base;
  wait_drive(base + 400);
  drive_begin();
  cfg.view_period = 500;
  wait_drive(base + 520);
  expect_step_at("VIEW_PERIOD raised in the due cycle", base + 500, base + 500);
  wait_drive(base + 1100);
endtask

task automatic test_cool_kcool_every5();
  longint unsigned due;
  old_model_on = 1'b0;
  default_cfg();
  cfg.kcool = 64'd1 << 29;
  heat_up_and_disable();

  // HEAT_KCOOL written every five cycles across a due step
  due = due_after(30);
  for (longint unsigned at = due - 20; at < due + 40; at += 5) kcool_write_at(at);
  wait_drive(due + 60);
  expect_step_at("HEAT_KCOOL every five cycles", due, due + 40);
endtask

// ==========================================================================
// Drain records back to back after a disable
// ==========================================================================
task automatic test_cool_drain_b2b();
  longint unsigned first;
  longint unsigned last;
  longint unsigned due;
  int              gaps[$] = '{22, 23, 24};

  old_model_on = 1'b0;
  default_cfg();
  cfg.view_period = 24;
  cfg.kcool = 64'd1 << 29;
  start();
  clear_safe();
  repeat (20) send(4000);

  // the disable lands between records that keep coming at the initiation interval
  spacing = 16;
  drive_record(5000);
  first = rules.now;
  tick(7);
  disable_block();
  for (int k = 1; k < 6; k++) begin
    wait_drive(first + 16 * k);
    drive_record(5000 - 300 * k);
  end
  last = first + 16 * 5;
  wait_drive(last + 25);
  if (rules.n_merged < 2) fail("drain: dues not merged while records were held");
  expect_step_at("drain of six records", first + 80, last + 23);
  wait_drive(last + 30);
  expect_step_at("due after the held step", last + 24, last + 28);

  // a second record at 22, 23 and 24 cycles, a step due in the gap cycle
  cfg.view_period = 200;
  tick(300);
  foreach (gaps[k]) begin
    due = due_after(30);
    wait_drive(due - 23);
    drive_record(3000);
    wait_drive(due - 23 + gaps[k]);
    drive_record(3000);
    wait_drive(due + 60);
    expect_step_at($sformatf("second record after %0d", gaps[k]), due,
                   (gaps[k] <= 23) ? due - 23 + gaps[k] + 23 : due);
  end
endtask

// ==========================================================================
// Random scans with drains and static writes, expectations from the rules
// ==========================================================================
// VIEW_PERIOD is written only at least two cycles above the count since the
// last due step and never in a cycle in which the old value makes a step
// due, and k_cool and VIEW_PERIOD only once the block has drained. The other
// writes have tests of their own.
task automatic random_static_writes(int unsigned cycles);
  longint unsigned stop = rules.now + cycles;
  while (rules.now + 8 < stop) begin
    int unsigned gap = $urandom_range(1, 60);
    case ($urandom_range(0, 5))
      0, 1: begin
        tick(gap);
        drive_begin();
        cfg.kcool = longint'($urandom_range(1, 255)) << $urandom_range(20, 24);
      end
      2: begin
        int unsigned every = $urandom_range(1, 7);
        repeat ($urandom_range(2, 8)) begin
          tick(every);
          drive_begin();
          cfg.kcool = longint'($urandom_range(1, 255)) << 22;
        end
      end
      3: begin
        longint unsigned count;
        tick(gap);
        drive_begin();
        count = rules.now - rules.due_base;
        if (count != cfg.view_period) cfg.view_period = count + 2 + $urandom_range(0, 200);
      end
      default: tick(gap);
    endcase
  end
  if (rules.now + 1 < stop) wait_drive(stop);
endtask

// +seed=N replaces the fixed seed of the two random tests
function automatic int unsigned rule_seed(int unsigned fixed);
  int unsigned seed = fixed;
  void'($value$plusargs("seed=%d", seed));
  return seed;
endfunction

task automatic test_cool_random();
  int unsigned in_flight;
  process::self().srandom(rule_seed(71023));
  old_model_on = 1'b0;
  default_cfg();
  cfg.heat_limit = 2_000_000;
  cfg.budget     = 16 * 9000;
  start();
  clear_safe();
  for (int scan = 0; scan < 60; scan++) begin
    spacing = $urandom_range(21, 40);
    repeat ($urandom_range(5, 40)) send($urandom_range(320, 8000), 0, $urandom_range(16, 40));

    // disable with records in flight, then drain records 16 to 30 cycles apart
    tick($urandom_range(0, 24));
    disable_block();
    in_flight = $urandom_range(0, 4);
    repeat (in_flight) begin
      tick($urandom_range(15, 29));
      drive_record($urandom_range(320, 8000));
    end
    tick(31);

    // a period of 21 to 120 for the next scan, written just after a due
    // step, and no step waiting at the enable
    random_static_writes($urandom_range(50, 1500));
    wait_drive(rules.due_base + cfg.view_period + 1);
    drive_begin();
    cfg.view_period = $urandom_range(21, 120);
    tick(10);
    while (rules.step_waiting) tick(1);
    if ($urandom_range(0, 7) == 0) history_clear();
    if ($urandom_range(0, 11) == 0) begin
      start();
      clear_safe();
    end else begin
      enable_block(1'b0, 1'b0);
      clear_safe();
    end
  end
  $display("random scans: %0d steps taken, %0d merged, %0d watchdog entries", rules.n_step,
           rules.n_merged, rules.watchdog_entries);
endtask

// ==========================================================================
// Random watchdog restarts, clears, enables and busy periods
// ==========================================================================
// No clear is driven in a timeout cycle, which chk_watchdog_clear_bound
// covers. k_cool is 0, so heat does not move while disabled.
task automatic test_watchdog_random();
  int unsigned kind;
  process::self().srandom(rule_seed(90411));
  old_model_on = 1'b0;
  default_cfg();
  cfg.kcool = 0;
  cfg.view_period = 40;
  start();
  clear_safe();
  for (int step = 0; step < 60000; step++) begin
    drive_begin();
    kind = $urandom_range(0, 999);
    if (kind < 8) begin
      ing_valid = 1'b1;
      ing_rec = '0;
    end else if (kind < 10 && enable) skip_end = 1'b1;
    else if (kind < 13 && !rules.timeout) safe_clear = 1'b1;
    else if (kind < 15 && enable) ing_busy = 1'b1;
    else if (kind < 17) ing_busy = 1'b0;
    else if (kind < 18) begin
      enable = !enable;
      if (enable) begin
        cfg_load = 1'b1;
        if ($urandom_range(0, 1)) cfg.view_period = $urandom_range(5, 60);
      end
    end
  end
  ing_busy = 1'b0;
  $display("random watchdog: %0d entries, last timeout in cycle %0d", rules.watchdog_entries,
           rules.last_timeout);
endtask
