// ============================================================================
// tb_limchk_tests.svh : directed and random limiter and checker tests
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
int unsigned fins[$];

always @(negedge clk) begin
  if (rst_n && chk_fin_valid) fins.push_back(chk_fin_ma);
end

// Cycles from the current negedge until chk_safe is seen high
task automatic expect_safe_within(string what, int unsigned bound, int unsigned exact);
  longint unsigned t0 = cycle;
  int unsigned     waited = 0;
  while (!chk_safe && waited <= bound + 2) begin
    @(negedge clk);
    clear_inputs();
    waited++;
  end
  if (!chk_safe) fail($sformatf("%s: no safe state within %0d cycles", what, bound));
  else if (cycle - t0 > bound) fail($sformatf("%s: safe after %0d cycles", what, cycle - t0));
  else if (exact != 0 && cycle - t0 != exact)
    fail($sformatf("%s: safe after %0d cycles, specified %0d", what, cycle - t0, exact));
  else $display("safe entry %-12s after %0d cycles", what, cycle - t0);
endtask

function automatic longint unsigned present_heat();
  return model.heat;
endfunction

task automatic commit(int unsigned req);
  send(req, 1 << FLG_COMMIT);
endtask

task automatic require_binding(string name);
  if (!model.n_bind.exists(name) || model.n_bind[name] == 0)
    fail({"constraint never binding: ", name});
endtask

// ==========================================================================
// Every cap in turn, views back to back
// ==========================================================================
task automatic test_caps();
  default_cfg();
  cfg.heat_limit = 4_000_000;
  cfg.budget     = 16 * 9000;
  start();
  clear_safe();
  spacing = 21;

  // slew up into the power cap, then max after a commit
  repeat (12) send(12000);
  cfg.power_cap = 120 * 9000;
  commit(12000);
  repeat (6) send(12000);

  // power cap equal to max, the tie goes to max
  cfg.power_cap = 120 * 8000;
  commit(12000);
  repeat (3) send(12000);
  cfg.power_cap = 120 * 9000;
  commit(12000);

  // down and up again, DR-8 turn at the shortest view spacing
  repeat (3) begin
    repeat (9) send(320);
    repeat (9) send(8000);
  end

  // floor at min
  repeat (12) send(0);

  // budget binding with cap cuts, after a clear for the lower budget
  disable_block();
  tick(30);
  cfg.budget = 16 * 3000;
  history_clear();
  enable_block(1'b0, 1'b0);
  repeat (40) send(8000);
  repeat (10) send(1000);
  repeat (20) send(8000);

  // heat binding after raising the heating rate while disabled
  disable_block();
  tick(30);
  cfg.kheat = 2000;
  cfg.heat_limit = (present_heat() > 1_500_000) ? present_heat() + 10_000 : 1_500_000;
  cfg.budget = 16 * 9000;
  history_clear();
  enable_block(1'b0, 1'b0);
  repeat (150) send(8000);
  repeat (10) send(320);
  repeat (40) send(8000);

  if (model.n_fail != 0) fail("checker failed a limited command");
  require_binding("slew_up");
  require_binding("slew_down");
  require_binding("power");
  require_binding("max");
  require_binding("min");
  require_binding("budget");
  require_binding("heat");
  require_binding("cut");
  for (int code = BOUND_NONE; code <= BOUND_FLOOR; code++)
    if (model.n_code[code] == 0) fail($sformatf("bound code %0d never produced", code));
endtask

// ==========================================================================
// Random stream against the model
// ==========================================================================
task automatic random_cfg(bit keep_heat_params);
  int tries = 0;
  do begin
    cfg.nviews      = 4 + 2 * $urandom_range(0, 30);
    cfg.view_period = $urandom_range(21, 200);
    cfg.kv          = $urandom_range(70, 140);
    cfg.ma_min      = $urandom_range(16, 800);
    cfg.ma_max      = cfg.ma_min + $urandom_range(0, 12000);
    if (!keep_heat_params) begin
      cfg.kcool = longint'($urandom_range(1, 255)) << 22;
      cfg.kheat = $urandom_range(1, 4000);
      cfg.shift = $urandom_range(8, 20);
    end
    cfg.slew_up    = $urandom_range(1, 2000);
    cfg.slew_down  = $urandom_range(1, 2000);
    cfg.power_cap  = longint'(cfg.kv) * $urandom_range(cfg.ma_min, cfg.ma_max + 2000);
    cfg.heat_limit = $urandom_range(100_000, 20_000_000);
    if (cfg.heat_limit < present_heat()) cfg.heat_limit = present_heat() + $urandom_range(0, 1000);
    cfg.budget   = longint'(cfg.nviews) * $urandom_range(cfg.ma_min, cfg.ma_max + 1000);
    cfg.fallback = $urandom_range(cfg.ma_min, cfg.ma_max);
    tries++;
  end while (!cfg_valid() && tries < 10000);
  if (!cfg_valid()) fail("no valid random configuration");
endtask

function automatic int unsigned random_request();
  case ($urandom_range(
      0, 9
  ))
    0: return 0;
    1: return 16'hFFFF;
    2: return cfg.ma_min;
    3: return cfg.ma_max;
    4: return cfg.fallback;
    5, 6: return $urandom_range(0, cfg.ma_max + 3000) & 16'hFFFF;
    default: return $urandom_range(0, 65535);
  endcase
endfunction

task automatic random_commit();
  cfg_t keep = cfg;
  int   tries = 0;
  do begin
    cfg = keep;
    if ($urandom_range(0, 1)) cfg.slew_up = $urandom_range(1, 2000);
    if ($urandom_range(0, 1)) cfg.slew_down = $urandom_range(1, 2000);
    if ($urandom_range(0, 1)) cfg.fallback = $urandom_range(cfg.ma_min, cfg.ma_max);
    if ($urandom_range(0, 1))
      cfg.power_cap = longint'(cfg.kv) * $urandom_range(cfg.ma_min, cfg.ma_max + 2000);
    if ($urandom_range(0, 2) == 0) cfg.budget = keep.budget + $urandom_range(0, 20000);
    if ($urandom_range(0, 2) == 0) cfg.heat_limit = keep.heat_limit + $urandom_range(0, 500000);
    tries++;
  end while (!cfg_valid() && tries < 1000);
  if (!cfg_valid()) cfg = keep;
  send(random_request(), 1 << FLG_COMMIT, $urandom_range(16, 40));
endtask

task automatic test_random();
  int unsigned records;
  process::self().srandom(20261);
  default_cfg();
  random_cfg(1'b0);
  start();
  clear_safe();
  for (int epoch = 0; epoch < 24; epoch++) begin
    records = $urandom_range(40, 200);
    for (int unsigned i = 0; i < records; i++) begin
      case ($urandom_range(
          0, 60
      ))
        0: random_commit();
        1: begin
          drive_begin();
          glk_cause = 8'h1 << $urandom_range(3, 5);
        end
        2: clear_safe();
        3:
        if (epoch == 7 || epoch == 15) begin
          // reset in mid-traffic, then enable in the first cycle after it
          tick($urandom_range(0, 30));
          start();
          clear_safe();
        end
        default: ;
      endcase
      send(random_request(), 0, $urandom_range(16, 40));
    end

    // scan boundary
    tick(30);
    disable_block();
    tick($urandom_range(20, 600));
    if ($urandom_range(0, 2) == 0) begin
      random_cfg($urandom_range(0, 1));
      history_clear();
    end else if ($urandom_range(0, 1)) begin
      history_clear();
    end
    tick($urandom_range(1, 50));
    enable_block(1'b0, 1'b0);
    if ($urandom_range(0, 1)) clear_safe();
  end
  if (model.n_fail != 0) fail($sformatf("checker failed %0d limited commands", model.n_fail));
endtask

// ==========================================================================
// History: DR-1, DR-2, history clear and heat carry-over
// ==========================================================================
task automatic check_windows(int unsigned first, int unsigned n, longint unsigned b,
                             int unsigned min_value);
  longint unsigned previous = longint'(n - 1) * min_value;
  longint unsigned window;
  longint unsigned worst = 0;
  int unsigned     oldest;
  // each window of n final setpoints, slots before the clear counted as min
  for (int unsigned i = first; i < fins.size(); i++) begin
    window = previous + fins[i];
    if (window > worst) worst = window;
    if (window > b) begin
      fail($sformatf("window ending at final setpoint %0d sums to %0d", i - first, window));
      break;
    end
    oldest   = (i - first >= n - 1) ? fins[i-(n-1)] : min_value;
    previous = window - oldest;
  end
  $display("largest window %0d of budget %0d over %0d final setpoints", worst, b,
           fins.size() - first);
endtask

task automatic test_history();
  longint unsigned heat_before;
  longint unsigned heat_expect;
  int unsigned     first;
  int unsigned     last;

  // DR-1: budget binding in the first rotation
  default_cfg();
  cfg.nviews      = 1200;
  cfg.ma_min      = 320;  // 20 mA
  cfg.ma_max      = 8000;
  cfg.power_cap   = 120 * 8000;
  cfg.budget      = 1_920_000;  // 120,000 mA-views
  cfg.kheat       = 1;
  cfg.heat_limit  = 4_000_000;
  cfg.fallback    = 1600;
  cfg.view_period = 400;
  start();
  clear_safe();
  first = fins.size();
  repeat (1300) send(3200);  // reference at 200 mA
  if (model.n_fail != 0) fail("DR-1: checker tripped in the first rotation");
  if (chk_safe) fail("DR-1: safe state in the first rotation");
  require_binding("budget");

  // DR-2: disable and enable with the budget binding
  repeat (300) send(800);  // 50 mA
  tick(30);
  last = fins[fins.size()-1];
  disable_block();
  tick(1000);
  enable_block(1'b0, 1'b0);
  send(12800);  // 800 mA requested after the gap
  tick(20);
  if (fins[fins.size()-1] > last + cfg.slew_up)
    fail($sformatf("DR-2: first command %0d not slew limited from %0d", fins[fins.size()-1], last));
  repeat (1300) send(12800);
  check_windows(first, cfg.nviews, cfg.budget, cfg.ma_min);
  if (model.n_fail != 0) fail("DR-2: checker tripped after enable");

  // heat carries over a history clear, cools while disabled
  disable_block();
  tick(30);
  heat_before = lim_heat;
  history_clear();
  tick(5);
  if (lim_heat != heat_before || chk_heat != heat_before) fail("history clear changed the heat");
  heat_expect = heat_before;
  repeat (5) begin
    tick(cfg.view_period);
    heat_expect = decay(heat_expect, cfg.kcool);
  end
  tick(5);
  if (lim_heat != heat_expect)
    fail($sformatf("cooled heat %0d, expected %0d", lim_heat, heat_expect));

  // another kV with a clear, no heat load
  cfg.kv = 100;
  cfg.power_cap = 100 * 8000;
  heat_before = lim_heat;
  history_clear();
  enable_block(1'b0, 1'b0);
  if (lim_heat != heat_before) fail("enable reloaded the heat");

  // after a clear the slew reference is min
  send(12800);
  tick(20);
  if (fins[fins.size()-1] != cfg.ma_min + cfg.slew_up)
    fail($sformatf(
         "first command after a clear %0d, expected %0d",
         fins[fins.size()-1],
         cfg.ma_min + cfg.slew_up
         ));
  repeat (40) send(12800);
endtask

// ==========================================================================
// Safe state: causes, bounds, outputs and clears
// ==========================================================================
task automatic inject_fail(string what, int unsigned malim, int unsigned flags);
  inject = 1'b1;
  drive_begin();
  inj_valid = 1'b1;
  inj_rec = '0;
  inj_rec[SEQ_LSB+:16] = 16'(seq);
  inj_rec[MALIM_LSB+:16] = 16'(malim);
  inj_rec[FLAGS_LSB+:16] = 16'(flags);
  seq++;
  expect_safe_within(what, 8, 6);
  tick(spacing);
  inject = 1'b0;
  clear_safe();
endtask

task automatic ramp_to(int unsigned level);
  repeat (12) send(level);
endtask

task automatic test_safe();
  default_cfg();
  cfg.heat_limit = 4_000_000;
  cfg.budget     = 16 * 9000;
  start();
  if (!chk_safe) fail("safe state low after reset");
  if (chk_cause != (8'h1 << CAUSE_RESET)) fail("reset cause");

  // what is sent in safe state after reset
  repeat (4) send(8000);
  clear_safe();
  if (chk_safe) fail("clear did not leave safe state");
  ramp_to(5000);

  // every check bit of the cap test
  inject_fail("min", cfg.ma_min - 1, 1 << FLG_CAP_CUT);
  ramp_to(5000);
  inject_fail("max", cfg.ma_max + 1, 0);
  ramp_to(5000);
  inject_fail("power", 6001, 0);
  ramp_to(5000);
  inject_fail("slew up", 5000 + cfg.slew_up + 1, 0);
  ramp_to(5000);
  inject_fail("slew down", 5000 - cfg.slew_down - 1, 0);
  ramp_to(5000);

  // a flagged cut is not a slew failure
  inject = 1'b1;
  send_inject(5000 - cfg.slew_down - 1, 1 << FLG_CAP_CUT);
  inject = 1'b0;
  if (chk_safe) fail("flagged cap cut tripped the checker");
  ramp_to(5000);

  // bound codes pass the checker unchanged
  inject = 1'b1;
  for (int code = 0; code < 8; code++) send_inject(5000, code << FLG_BOUND_LSB);
  inject = 1'b0;
  if (chk_safe) fail("bound code tripped the checker");
  ramp_to(5000);

  // budget over the window
  disable_block();
  tick(30);
  cfg.budget = 16 * 3000;
  history_clear();
  enable_block(1'b0, 1'b0);
  repeat (20) send(3000);
  inject_fail("budget", 3000 + cfg.slew_up, 0);

  // exact heat test, the limit just above the heat at equilibrium
  disable_block();
  tick(30);
  cfg.budget = 16 * 9000;
  history_clear();
  enable_block(1'b0, 1'b0);
  repeat (300) send(2000);
  disable_block();
  tick(30);
  cfg.heat_limit = present_heat() + 1;
  if (!cfg_valid()) fail("heat test configuration refused by validation rules");
  enable_block(1'b0, 1'b0);
  send(2000);
  inject_fail("heat", 2000 + cfg.slew_up, 0);

  // causes of the link
  for (int c = 3; c <= 5; c++) begin
    drive_begin();
    glk_cause = 8'h1 << c;
    expect_safe_within($sformatf("link cause %0d", c), 8, 1);
    repeat (3) send(6000);
    clear_safe();
  end

  // backward angle, bad views are skipped, wrap is forward
  begin
    bit [19:0] base = tap_angle;
    ingest_tap(base + 20'h00100);
    ingest_tap(base + 20'h00050, 1 << FLG_CRC_BAD);
    ingest_tap(base + 20'h00200);
    ingest_tap(base + 20'h60000);
    ingest_tap(base + 20'hC0000);
    ingest_tap(base + 20'h10000);
    tick(3);
    if (chk_safe) fail("forward angles tripped the checker");
    ingest_tap(base + 20'h0FFF0);
    expect_safe_within("backward", 8, 1);
    tap_angle = base + 20'h20000;
  end
  clear_safe();

  // DR-3: entry with the reference above the fallback, reduced safe setpoint
  ramp_to(6000);
  drive_begin();
  glk_cause = 8'h1 << 4;
  tick(2);
  disable_block();
  tick(30);
  history_clear();
  cfg.slew_up = 200;
  enable_block(1'b0, 1'b0);
  repeat (12) send(6000);
  if (model.n_reduced == 0) fail("no reduced safe setpoint");
  clear_safe();
  repeat (3) send(6000);

  // entry and clear with no view between: the next command still rises
  // from the fallback at most by the slew limit
  ramp_to(6000);
  drive_begin();
  glk_cause = 8'h1 << 4;
  tick(3);
  clear_safe();
  begin
    int unsigned n_before = fins.size();
    send(8000);
    tick(20);
    if (fins.size() != n_before + 1) fail("no final setpoint after the clear");
    else if (fins[n_before] > cfg.fallback + cfg.slew_up)
      fail($sformatf("first command %0d after entry and clear above fallback %0d + slew",
                     fins[n_before], cfg.fallback));
  end

  // clear in the same cycle as a new cause: the cause wins
  drive_begin();
  glk_cause = 8'h1 << 3;
  tick(3);
  drive_begin();
  safe_clear = 1'b1;
  glk_cause  = 8'h1 << 5;
  tick(2);
  if (!chk_safe) fail("cause in the clear cycle was lost");
  if (chk_cause != (8'h1 << 5)) fail($sformatf("cause %h after clear with new cause", chk_cause));
  repeat (3) send(6000);
  clear_safe();
  repeat (3) send(6000);

  // DR-18: a failure decided in cycle t, a clear and an ACK cause in t + 1
  ramp_to(5000);
  inject = 1'b1;
  drive_begin();
  inj_valid = 1'b1;
  inj_rec = '0;
  inj_rec[SEQ_LSB+:16] = 16'(seq);
  inj_rec[MALIM_LSB+:16] = 16'(cfg.ma_max + 1);
  seq++;
  tick(5);
  drive_begin();
  safe_clear = 1'b1;
  glk_cause  = 8'h1 << 4;
  tick(spacing);
  inject = 1'b0;
  if (!chk_safe || chk_cause != (8'h1 << 4))
    fail($sformatf("safe %0d cause %h after a clear next to a failure", chk_safe, chk_cause));
  clear_safe();
  repeat (3) send(6000);
endtask

// ==========================================================================
// View watchdog
// ==========================================================================
task automatic expect_timeout_at(string what, longint unsigned at);
  @(negedge clk);
  clear_inputs();
  while (cycle < at + 2 && !chk_view_timeout) begin
    @(negedge clk);
    clear_inputs();
  end
  if (!chk_view_timeout) fail({what, ": no timeout"});
  else if (cycle != at) fail($sformatf("%s: timeout at %0d, expected %0d", what, cycle, at));
  else if (!chk_safe) fail({what, ": no safe state with the timeout"});
  else $display("timeout %-20s in the expected cycle", what);
endtask

task automatic test_watchdog();
  longint unsigned t0;
  int unsigned     period;
  default_cfg();
  cfg.view_period = 400;
  period = 600;
  start();
  clear_safe();
  t0 = cycle - 1;
  expect_timeout_at("after clear", t0 + period);
  expect_timeout_at("again", t0 + 2 * period);

  // a clear restarts it, and it fires again on a dead stream
  drive_begin();
  safe_clear = 1'b1;
  t0 = cycle;
  tick(1);
  if (chk_safe) fail("clear refused");
  expect_timeout_at("after second clear", t0 + period);

  // views keep it quiet, the end of a skipped packet restarts it
  clear_safe();
  repeat (100) begin
    ingest_tap(20'h100);
    tick(20);
  end
  drive_begin();
  skip_end = 1'b1;
  t0 = cycle;
  tick(1);
  if (chk_safe) fail("watchdog fired with views arriving");
  expect_timeout_at("after skip end", t0 + period);

  // disabled, it never fires
  disable_block();
  clear_safe();
  tick(3 * period);
  if (chk_safe) fail("watchdog fired while disabled");

  // enable restarts it
  drive_begin();
  enable = 1'b1;
  cfg_load = 1'b1;
  t0 = cycle;
  expect_timeout_at("after enable", t0 + period);
endtask

// ==========================================================================
// Watchdog while disabled with a candidate still in ingest
// ==========================================================================
task automatic test_watchdog_busy();
  longint unsigned t0;
  int unsigned     period;
  default_cfg();
  cfg.view_period = 400;
  period = 600;
  start();
  clear_safe();

  // the last view ends, the next packet halts and the block is disabled
  ingest_tap(20'h100);
  t0 = cycle;
  ing_busy = 1'b1;
  tick(100);
  disable_block();
  tick(1);
  while (cycle < t0 + period + 2 && !chk_view_timeout) tick(1);
  if (!chk_view_timeout) fail("no timeout for the halted candidate while disabled");
  else if (cycle != t0 + period)
    fail($sformatf("timeout while disabled at %0d, expected %0d", cycle, t0 + period));
  if (chk_safe || chk_cause != 8'h0) fail("timeout while disabled entered safe state");

  // ingest ends the candidate, then the count stays at zero
  tick(1);
  ing_busy = 1'b0;
  tick(3 * period);
  if (chk_safe || chk_cause != 8'h0) fail("watchdog fired while disabled and idle");

  // enabled again, a dead stream still enters safe state
  drive_begin();
  enable = 1'b1;
  cfg_load = 1'b1;
  t0 = cycle;
  expect_timeout_at("after enable", t0 + period);
endtask

// ==========================================================================
// Planted fault in the limiter's heat bound
// ==========================================================================
// Runs only in the build of dv/unit/chk/tests.mk whose copy of mbt_lim_bound
// carries a deliberate fault (the bound doubled). The checker has its own
// bound arithmetic, so it must trip on the first command above the heat
// limit and then send safe setpoints that still meet it.
task automatic test_bound_fault();
  int unsigned n_sent = 0;
  default_cfg();
  cfg.kheat      = 2000;
  cfg.heat_limit = 1_500_000;
  cfg.budget     = 16 * 9000;
  start();
  clear_safe();
  follow_lim = 1'b1;

  while (!chk_safe && n_sent < 400) begin
    send(8000);
    n_sent++;
  end
  repeat (40) send(8000);

  if (model.n_fail == 0) fail("the faulty limiter never sent a command above a cap");
  if (n_fail_evt == 0) fail("no check failure event");
  if (!fail_bits_seen[CHK_FAIL_HEAT]) fail("the heat check did not fail");
  if (!chk_safe || !chk_cause[CAUSE_CAP]) fail("no safe state with the cap cause");
  if (model.n_reduced == 0) fail("the heat bound never reduced the safe setpoint");
  $display("checker tripped after %0d records, failed checks %b", n_sent, fail_bits_seen[6:0]);
endtask

// ==========================================================================
// Cooling step right after a change of k_cool while disabled
// ==========================================================================
task automatic test_cool_coeff();
  longint unsigned heat_seen;
  longint unsigned heat_expect;
  int unsigned     waited;

  default_cfg();
  cfg.kcool = 64'd1 << 29;  // 1/8 per step
  start();
  clear_safe();
  repeat (20) send(4000);
  tick(40);
  disable_block();

  // find the first cooling step, the next one is a view period later
  heat_seen = lim_heat;
  waited = 0;
  while (lim_heat == heat_seen && waited < 2 * cfg.view_period) begin
    tick(1);
    waited++;
  end
  if (lim_heat == heat_seen) fail("no cooling step while disabled");

  // k_cool drops to 1/64 two cycles before the next step, which must use it
  tick(cfg.view_period - 3);
  heat_seen = lim_heat;
  cfg.kcool = 64'd1 << 26;
  heat_expect = decay(heat_seen, cfg.kcool);
  tick(6);
  if (lim_heat != heat_expect || chk_heat != heat_expect)
    fail($sformatf(
         "step after the k_cool change: limiter %0d, checker %0d, expected %0d from %0d",
         lim_heat,
         chk_heat,
         heat_expect,
         heat_seen
         ));
endtask

// ==========================================================================
// Cooling step just before a record of the drain enters the checker
// ==========================================================================
task automatic wait_heat_change(output bit changed);
  longint unsigned heat_seen = lim_heat;
  int unsigned     waited = 0;
  while (lim_heat == heat_seen && waited < 2 * cfg.view_period) begin
    tick(1);
    waited++;
  end
  changed = (lim_heat != heat_seen);
endtask

task automatic test_cool_in_flight();
  bit changed;

  default_cfg();
  start();
  clear_safe();
  repeat (60) send(8000);
  require_binding("heat");
  tick(40);
  disable_block();

  // Records still in the pipeline at a disable may meet a cooling step. Each
  // pass takes two steps in a row, so the second is on the view period, and
  // then starts a record that leaves the limiter near the next step.
  for (int offset = 11; offset >= 7; offset--) begin
    wait_heat_change(changed);
    wait_heat_change(changed);
    if (!changed) begin
      fail("no cooling step while disabled");
      return;
    end
    tick(cfg.view_period - offset);
    send(8000);
    send(8000);
    tick(40);
  end
endtask

// ==========================================================================
// View period below the decay latency, written while disabled
// ==========================================================================
task automatic test_cool_short_period();
  longint unsigned heat_start;
  longint unsigned heat_bound;

  default_cfg();
  cfg.kcool = 64'd1 << 29;  // 1/8 per step
  start();
  clear_safe();
  repeat (20) send(4000);
  tick(40);
  disable_block();
  tick(1);

  // steps wait for the decay, so they come every five cycles
  cfg.view_period = 2;
  heat_start = lim_heat;
  tick(200);
  heat_bound = heat_start;
  repeat (30) heat_bound = decay(heat_bound, cfg.kcool);
  if (lim_heat > heat_bound || chk_heat != lim_heat)
    fail($sformatf(
         "view period 2: limiter %0d, checker %0d after 200 cycles, at most %0d from %0d",
         lim_heat,
         chk_heat,
         heat_bound,
         heat_start
         ));
endtask
