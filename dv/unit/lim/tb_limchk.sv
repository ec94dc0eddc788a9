// ============================================================================
// tb_limchk.sv : limiter and checker testbench
// ============================================================================

module tb_limchk;

  import limchk_model_pkg::*;

  localparam REC_W = 296;
  localparam MAREQ_LSB = 232;
  localparam MALIM_LSB = 248;
  localparam MAFIN_LSB = 264;
  localparam FLAGS_LSB = 280;
  localparam ANGLE_LSB = 80;
  localparam SEQ_LSB = 0;
  localparam WATCHDOG_CYCLES = 4_000_000;

  // ==========================================================================
  // Clock, reset and stimulus registers
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t             cfg;
  reg               enable;
  reg               cfg_load;
  reg               hist_clear;
  reg               heat_init;
  reg               safe_clear;
  reg               skip_end;
  reg               ing_busy;
  reg   [      7:0] glk_cause;
  reg               ing_valid;
  reg   [REC_W-1:0] ing_rec;
  reg               mod_valid;
  reg   [REC_W-1:0] mod_rec;
  reg               inject;
  reg               inj_valid;
  reg   [REC_W-1:0] inj_rec;

  wire  [     15:0] pcap_ma = sat16(cfg.power_cap / cfg.kv);
  wire  [     47:0] recip = 48'((64'd1 << 40) / (longint'(cfg.kv) * longint'(cfg.kheat)));

  // ==========================================================================
  // Devices
  // ==========================================================================
  wire              lim_rec_valid;
  wire  [REC_W-1:0] lim_rec;
  wire  [     31:0] lim_heat;
  wire              lim_evt_valid;
  wire  [      7:0] lim_evt_code;
  wire  [     15:0] lim_evt_seq;
  wire  [     31:0] lim_evt_data;
  wire              chk_rec_valid;
  wire  [REC_W-1:0] chk_rec;
  wire              chk_fin_valid;
  wire  [     15:0] chk_fin_ma;
  wire              chk_safe;
  wire  [      7:0] chk_cause;
  wire              chk_view_timeout;
  wire  [     31:0] chk_heat;
  wire              chk_evt_valid;
  wire  [      7:0] chk_evt_code;
  wire  [     15:0] chk_evt_seq;
  wire  [     31:0] chk_evt_data;

  wire              chk_in_valid = inject ? inj_valid : lim_rec_valid;
  wire  [REC_W-1:0] chk_in_rec = inject ? inj_rec : lim_rec;

  mbt_lim u_lim (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (enable),
      .mbt_reg_cfg_load       (cfg_load),
      .mbt_reg_hist_clear     (hist_clear),
      .mbt_reg_heat_init      (heat_init),
      .mbt_reg_cfg_nviews     (13'(cfg.nviews)),
      .mbt_reg_cfg_view_period(24'(cfg.view_period)),
      .mbt_reg_cfg_kv         (8'(cfg.kv)),
      .mbt_reg_cfg_ma_min     (16'(cfg.ma_min)),
      .mbt_reg_cfg_ma_max     (16'(cfg.ma_max)),
      .mbt_reg_cfg_heat_kcool (32'(cfg.kcool)),
      .mbt_reg_cfg_heat_kheat (16'(cfg.kheat)),
      .mbt_reg_cfg_heat_shift (6'(cfg.shift)),
      .mbt_reg_cfg_heat_init  (32'(cfg.heat_init)),
      .mbt_reg_shd_slew_up    (16'(cfg.slew_up)),
      .mbt_reg_shd_slew_down  (16'(cfg.slew_down)),
      .mbt_reg_shd_heat_limit (32'(cfg.heat_limit)),
      .mbt_reg_shd_budget     (32'(cfg.budget)),
      .mbt_reg_shd_fallback   (16'(cfg.fallback)),
      .mbt_reg_drv_pcap_ma    (pcap_ma),
      .mbt_reg_drv_heat_recip (recip),
      .mbt_chk_safe           (chk_safe),
      .mbt_chk_fin_valid      (chk_fin_valid),
      .mbt_chk_fin_ma         (chk_fin_ma),
      .mbt_mod_rec_valid      (mod_valid),
      .mbt_mod_rec            (mod_rec),
      .mbt_lim_rec_valid      (lim_rec_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_lim_heat           (lim_heat),
      .mbt_lim_evt_valid      (lim_evt_valid),
      .mbt_lim_evt_code       (lim_evt_code),
      .mbt_lim_evt_seq        (lim_evt_seq),
      .mbt_lim_evt_data       (lim_evt_data)
  );

  mbt_chk u_chk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (enable),
      .mbt_reg_cfg_load       (cfg_load),
      .mbt_reg_hist_clear     (hist_clear),
      .mbt_reg_heat_init      (heat_init),
      .mbt_reg_safe_clear     (safe_clear),
      .mbt_reg_cfg_nviews     (13'(cfg.nviews)),
      .mbt_reg_cfg_view_period(24'(cfg.view_period)),
      .mbt_reg_cfg_kv         (8'(cfg.kv)),
      .mbt_reg_cfg_ma_min     (16'(cfg.ma_min)),
      .mbt_reg_cfg_ma_max     (16'(cfg.ma_max)),
      .mbt_reg_cfg_heat_kcool (32'(cfg.kcool)),
      .mbt_reg_cfg_heat_kheat (16'(cfg.kheat)),
      .mbt_reg_cfg_heat_shift (6'(cfg.shift)),
      .mbt_reg_cfg_heat_init  (32'(cfg.heat_init)),
      .mbt_reg_shd_slew_up    (16'(cfg.slew_up)),
      .mbt_reg_shd_slew_down  (16'(cfg.slew_down)),
      .mbt_reg_shd_power_cap  (32'(cfg.power_cap)),
      .mbt_reg_shd_heat_limit (32'(cfg.heat_limit)),
      .mbt_reg_shd_budget     (32'(cfg.budget)),
      .mbt_reg_shd_fallback   (16'(cfg.fallback)),
      .mbt_reg_drv_heat_recip (recip),
      .mbt_ing_rec_valid      (ing_valid),
      .mbt_ing_rec            (ing_rec),
      .mbt_ing_skip_end       (skip_end),
      .mbt_ing_busy           (ing_busy),
      .mbt_glk_cause          (glk_cause),
      .mbt_mod_rec_valid      (mod_valid),
      .mbt_lim_rec_valid      (chk_in_valid),
      .mbt_lim_rec            (chk_in_rec),
      .mbt_chk_rec_valid      (chk_rec_valid),
      .mbt_chk_rec            (chk_rec),
      .mbt_chk_fin_valid      (chk_fin_valid),
      .mbt_chk_fin_ma         (chk_fin_ma),
      .mbt_chk_safe           (chk_safe),
      .mbt_chk_fallback       (),
      .mbt_chk_cause          (chk_cause),
      .mbt_chk_view_timeout   (chk_view_timeout),
      .mbt_chk_heat           (chk_heat),
      .mbt_chk_evt_valid      (chk_evt_valid),
      .mbt_chk_evt_code       (chk_evt_code),
      .mbt_chk_evt_seq        (chk_evt_seq),
      .mbt_chk_evt_data       (chk_evt_data)
  );

  // ==========================================================================
  // Reference model and comparison
  // ==========================================================================
  limchk_model model = new();
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  bit compare_heat = 1'b1;
  // The model's checker takes the limiter's records from the device instead
  // of its own, and limiter outputs are not compared.
  bit follow_lim = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  function automatic in_t sample_inputs();
    in_t in;
    in.enable     = enable;
    in.cfg_load   = cfg_load;
    in.hist_clear = hist_clear;
    in.heat_init  = heat_init;
    in.safe_clear = safe_clear;
    in.skip_end   = skip_end;
    in.ing_busy   = ing_busy;
    in.glk_cause  = glk_cause;
    in.ing_valid  = ing_valid;
    in.ing_angle  = ing_rec[ANGLE_LSB+:20];
    in.ing_flags  = ing_rec[FLAGS_LSB+:16];
    in.mod_valid  = mod_valid;
    in.mod_req    = mod_rec[MAREQ_LSB+:16];
    in.mod_seq    = mod_rec[SEQ_LSB+:16];
    in.mod_flags  = mod_rec[FLAGS_LSB+:16];
    in.inject     = inject || follow_lim;
    in.inj_valid  = chk_in_valid;
    in.inj_malim  = chk_in_rec[MALIM_LSB+:16];
    in.inj_seq    = chk_in_rec[SEQ_LSB+:16];
    in.inj_flags  = chk_in_rec[FLAGS_LSB+:16];
    return in;
  endfunction

  // ==========================================================================
  // Watchdog and cooling hold reference
  // ==========================================================================
  limchk_rules_pkg::limchk_rules rules = new();

  // The tests of these rules take their expectations from this reference
  // alone. They switch the old model off and only report its differences.
  bit old_model_on = 1'b1;

  // +rules=note reports the differences from this reference without failing,
  // for a test whose stimulus also runs under another name with them failing.
  bit rules_fail = 1'b1;
  initial begin
    string rules_arg;
    if ($value$plusargs("rules=%s", rules_arg) && rules_arg == "note") rules_fail = 1'b0;
  end

  int unsigned n_rule_design = 0;
  int unsigned n_rule_model = 0;
  int unsigned entries_seen = 0;
  int unsigned entry_wait = 0;

  function automatic limchk_rules_pkg::rules_in_t rules_inputs();
    limchk_rules_pkg::rules_in_t in;
    in.enable      = enable;
    in.cfg_load    = cfg_load;
    in.heat_load   = heat_init;
    in.safe_clear  = safe_clear;
    in.skip_end    = skip_end;
    in.ing_busy    = ing_busy;
    in.ing_valid   = ing_valid;
    in.mod_valid   = mod_valid;
    in.inject      = inject;
    in.inj_valid   = inj_valid;
    in.fin_valid   = chk_fin_valid;
    in.fin_ma      = chk_fin_ma;
    in.view_period = cfg.view_period;
    in.kcool       = cfg.kcool;
    in.kv          = cfg.kv;
    in.kheat       = cfg.kheat;
    in.shift       = cfg.shift;
    in.heat_init   = cfg.heat_init;
    return in;
  endfunction

  task automatic rule_design(string what);
    string tag = "NOTE";
    n_rule_design++;
    if (rules_fail) begin
      tag = "FAIL";
      errors++;
    end
    if (n_rule_design <= 10) $display("%s cycle %0d: design against the rules: %s", tag, cycle, what);
  endtask

  // Each compared item reports the cycle in which a difference starts and
  // the cycle in which it ends, and every differing cycle counts as an error.
  typedef enum int {
    CMP_TIMEOUT,
    CMP_CAUSE,
    CMP_SAFE,
    CMP_LIM_HEAT,
    CMP_CHK_HEAT,
    CMP_OLD_TIMEOUT,
    CMP_OLD_CAUSE,
    CMP_OLD_HEAT,
    CMP_COUNT
  } compare_e;

  bit              compare_bad [CMP_COUNT];
  longint unsigned compare_from[CMP_COUNT];
  int unsigned     n_onsets = 0;

  task automatic rule_compare(compare_e item, bit same, string what);
    bit    old_side = (item >= CMP_OLD_TIMEOUT);
    bit    counts = rules_fail && (!old_side || old_model_on);
    string side = "design";
    string tag = "NOTE";
    if (old_side) side = "old model";
    if (counts) tag = "FAIL";
    if (!same) begin
      if (old_side) n_rule_model++;
      else n_rule_design++;
      if (counts) errors++;
      if (!compare_bad[item]) begin
        compare_bad[item]  = 1'b1;
        compare_from[item] = cycle;
        n_onsets++;
        if (n_onsets <= 40) $display("%s cycle %0d: %s against the rules: %s", tag, cycle, side, what);
      end
    end else if (compare_bad[item]) begin
      compare_bad[item] = 1'b0;
      if (n_onsets <= 40)
        $display("%s cycle %0d: %s difference ends after %0d cycles", tag, cycle, side,
                 cycle - compare_from[item]);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    model.cfg = cfg;
    if (!rst_n) model.reset();
    else model.step(sample_inputs());
    if (!rst_n) rules.reset();
    else rules.step(rules_inputs());
  end

  // +trace=FIRST:LAST prints the reference state of those cycles
  longint unsigned trace_first = 1;
  longint unsigned trace_last = 0;
  initial begin
    string trace_arg;
    if ($value$plusargs("trace=%s", trace_arg))
      void'($sscanf(trace_arg, "%d:%d", trace_first, trace_last));
  end

  always @(negedge clk) begin
    if (cycle >= trace_first && cycle <= trace_last) begin
      $write("trace %0d: en %0d clear %0d mod %0d fin %0d heat %0d/%0d ref %0d ", cycle, enable,
             safe_clear, mod_valid, chk_fin_valid, lim_heat, chk_heat, rules.heat);
      $display("due %0d wait %0d ready %0d timeout %0d/%0d safe %0d cause %h/%0d tv %0d kc %0d",
               rules.due_base, rules.step_waiting, rules.decay_ready, chk_view_timeout,
               rules.timeout, chk_safe, chk_cause, rules.watchdog_cause, cfg.view_period,
               cfg.kcool);
    end
    if (rst_n) begin
      // record timing seen by the reference
      while (rules.errors.size() != 0) rule_design(rules.errors.pop_front());

      // design
      rule_compare(CMP_TIMEOUT, chk_view_timeout === rules.timeout,
                   $sformatf("view timeout %0d, expected %0d", chk_view_timeout, rules.timeout));
      rule_compare(CMP_CAUSE, chk_cause[limchk_rules_pkg::CAUSE_WATCHDOG] === rules.watchdog_cause,
                   $sformatf("watchdog cause %0d, expected %0d",
                             chk_cause[limchk_rules_pkg::CAUSE_WATCHDOG], rules.watchdog_cause));
      rule_compare(CMP_SAFE, !rules.watchdog_cause || chk_safe === 1'b1,
                   "watchdog cause without safe state");
      rule_compare(CMP_LIM_HEAT, lim_heat === 32'(rules.heat),
                   $sformatf("limiter heat %0d, expected %0d", lim_heat, rules.heat));
      rule_compare(CMP_CHK_HEAT, chk_heat === 32'(rules.heat),
                   $sformatf("checker heat %0d, expected %0d", chk_heat, rules.heat));

      // old model
      rule_compare(CMP_OLD_TIMEOUT, model.view_timeout == rules.timeout,
                   $sformatf("view timeout %0d, expected %0d", model.view_timeout, rules.timeout));
      rule_compare(CMP_OLD_CAUSE,
                   model.cause[limchk_rules_pkg::CAUSE_WATCHDOG] == rules.watchdog_cause,
                   $sformatf("watchdog cause %0d, expected %0d",
                             model.cause[limchk_rules_pkg::CAUSE_WATCHDOG], rules.watchdog_cause));
      rule_compare(CMP_OLD_HEAT, model.heat == rules.heat,
                   $sformatf("heat %0d, expected %0d", model.heat, rules.heat));

      // safe entry event of every new watchdog cause, within eight cycles
      if (chk_evt_valid && chk_evt_code == 8'(limchk_rules_pkg::EVT_SAFE_ENTRY) &&
          chk_evt_data[limchk_rules_pkg::CAUSE_WATCHDOG] && entries_seen < rules.watchdog_entries) begin
        entries_seen++;
        entry_wait = 0;
      end
      if (entries_seen < rules.watchdog_entries) begin
        entry_wait++;
        if (entry_wait > 8) begin
          rule_design("no safe entry event for the watchdog cause");
          entries_seen++;
          entry_wait = 0;
        end
      end
    end else begin
      entries_seen = rules.watchdog_entries;
      entry_wait   = 0;
    end
  end

  // Invariants of every final setpoint, from the model history before it
  task automatic check_invariants(int unsigned f, int unsigned r);
    longint unsigned hn;
    if (f < cfg.ma_min) fail($sformatf("final %0d below min", f));
    if (f > cfg.ma_max) fail($sformatf("final %0d above max", f));
    if (longint'(cfg.kv) * f > model.act_chk.power_cap) fail($sformatf("final %0d above power", f));
    if (f > r + model.act_chk.up) fail($sformatf("final %0d above slew from %0d", f, r));
    if (model.sum + f > model.act_chk.budget)
      fail($sformatf("window %0d above budget", model.sum + f));
    hn = decay(model.heat, cfg.kcool) + heat_of(cfg.kv, cfg.kheat, cfg.shift, f);
    if (hn > model.act_chk.limit) fail($sformatf("heat %0d above limit", hn));
  endtask

  int unsigned n_lim_out = 0;
  int unsigned n_chk_out = 0;
  int unsigned n_safe_out = 0;
  int unsigned n_evt = 0;
  int unsigned n_fail_evt = 0;
  bit [15:0] fail_bits_seen = '0;
  bit check_inv = 1'b1;

  always @(negedge clk) begin
    if (rst_n && old_model_on) begin
      // limiter output
      if (follow_lim) begin
        model.lim_evt_q.delete();
      end else if (lim_rec_valid !== model.out_lim_valid) fail("limiter valid");
      else if (lim_rec_valid) begin
        n_lim_out++;
        if (lim_rec[MALIM_LSB+:16] !== 16'(model.out_lim.malim))
          fail($sformatf(
               "MALIM %0d, expected %0d (request %0d)",
               lim_rec[MALIM_LSB+:16],
               model.out_lim.malim,
               model.out_lim.req
               ));
        if (lim_rec[FLAGS_LSB+:16] !== 16'(model.out_lim.flags))
          fail($sformatf(
               "limiter flags %h, expected %h", lim_rec[FLAGS_LSB+:16], model.out_lim.flags));
        if (lim_rec[SEQ_LSB+:16] !== 16'(model.out_lim.seq)) fail("limiter sequence");
      end
      if (lim_evt_valid && !follow_lim) begin
        evt_t e;
        if (model.lim_evt_q.size() == 0) fail("unexpected limiter event");
        else begin
          e = model.lim_evt_q.pop_front();
          if (lim_evt_code != 8'(e.code) || lim_evt_data != e.data || lim_evt_seq != 16'(e.seq))
            fail("limiter event");
        end
      end

      // checker output
      if (chk_rec_valid !== model.out_chk_valid) fail("checker valid");
      else if (chk_rec_valid) begin
        n_chk_out++;
        if (chk_rec[FLAGS_LSB+2]) n_safe_out++;
        if (chk_rec[MAFIN_LSB+:16] !== 16'(model.out_fin))
          fail($sformatf(
               "MAFIN %0d, expected %0d (MALIM %0d, safe %0d)",
               chk_rec[MAFIN_LSB+:16],
               model.out_fin,
               model.out_chk.malim,
               chk_safe
               ));
        if (chk_fin_ma !== chk_rec[MAFIN_LSB+:16]) fail("final setpoint port");
        if (!chk_fin_valid) fail("final setpoint valid");
        if (chk_rec[FLAGS_LSB+:16] !== 16'(model.out_chk.flags))
          fail($sformatf(
               "checker flags %h, expected %h", chk_rec[FLAGS_LSB+:16], model.out_chk.flags));
        if (check_inv) check_invariants(model.out_fin, model.out_chk.ref_used);
      end
      if (chk_evt_valid) begin
        evt_t e;
        n_evt++;
        if (chk_evt_code == 8'(EVT_CHK_FAIL)) begin
          n_fail_evt++;
          fail_bits_seen |= chk_evt_data[31:16];
        end
        if (model.evt_q.size() == 0)
          fail(
              $sformatf(
              "unexpected checker event %h data %h seq %0d", chk_evt_code, chk_evt_data, chk_evt_seq
              ));
        else begin
          e = model.evt_q.pop_front();
          if (chk_evt_code != 8'(e.code) || chk_evt_data != e.data)
            fail($sformatf(
                 "checker event %h/%h, expected %h/%h", chk_evt_code, chk_evt_data, e.code, e.data
                 ));
          if (e.code == EVT_CHK_FAIL && chk_evt_seq != 16'(e.seq)) fail("check failure sequence");
        end
      end

      // state
      if (chk_safe !== model.safe) fail($sformatf("safe %0d, expected %0d", chk_safe, model.safe));
      if (chk_cause !== model.cause)
        fail($sformatf("cause %h, expected %h", chk_cause, model.cause));
      if (chk_view_timeout !== model.view_timeout) fail("view timeout");
      if (compare_heat && lim_heat !== 32'(model.heat))
        fail($sformatf("limiter heat %0d, expected %0d", lim_heat, model.heat));
      if (compare_heat && chk_heat !== 32'(model.heat))
        fail($sformatf("checker heat %0d, expected %0d", chk_heat, model.heat));
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  int unsigned seq = 0;
  int unsigned spacing = 21;
  bit [19:0] tap_angle = 20'd0;

  task automatic clear_inputs();
    cfg_load   = 1'b0;
    hist_clear = 1'b0;
    heat_init  = 1'b0;
    safe_clear = 1'b0;
    skip_end   = 1'b0;
    glk_cause  = 8'h0;
    ing_valid  = 1'b0;
    mod_valid  = 1'b0;
    inj_valid  = 1'b0;
  endtask

  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      clear_inputs();
    end
  endtask

  // Drives one cycle of inputs set by the caller
  task automatic drive_begin();
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic send(int unsigned req, int unsigned flags = 0, int unsigned gap = 0);
    drive_begin();
    mod_valid = 1'b1;
    mod_rec = '0;
    mod_rec[SEQ_LSB+:16] = 16'(seq);
    mod_rec[MAREQ_LSB+:16] = 16'(req);
    mod_rec[FLAGS_LSB+:16] = 16'(flags);
    mod_rec[MAFIN_LSB+:16] = 16'hDEAD;
    // the ingest tap of the same view keeps the watchdog quiet
    ing_valid = 1'b1;
    ing_rec = '0;
    ing_rec[ANGLE_LSB+:20] = 20'(tap_angle);
    tap_angle += 20'd873;
    seq++;
    tick(((gap == 0) ? spacing : gap) - 1);
  endtask

  task automatic send_inject(int unsigned malim, int unsigned flags = 0);
    drive_begin();
    inj_valid = 1'b1;
    inj_rec = '0;
    inj_rec[SEQ_LSB+:16] = 16'(seq);
    inj_rec[MALIM_LSB+:16] = 16'(malim);
    inj_rec[FLAGS_LSB+:16] = 16'(flags);
    seq++;
    tick(spacing - 1);
  endtask

  task automatic ingest_tap(int unsigned angle, int unsigned flags = 0);
    drive_begin();
    ing_valid = 1'b1;
    ing_rec = '0;
    ing_rec[ANGLE_LSB+:20] = 20'(angle);
    ing_rec[FLAGS_LSB+:16] = 16'(flags);
  endtask

  task automatic enable_block(bit clear_history, bit load_heat);
    drive_begin();
    enable = 1'b1;
    cfg_load = 1'b1;
    hist_clear = clear_history;
    heat_init = load_heat;
    tick(2);
  endtask

  task automatic disable_block();
    drive_begin();
    enable = 1'b0;
  endtask

  task automatic clear_safe();
    drive_begin();
    safe_clear = 1'b1;
    tick(1);
  endtask

  task automatic history_clear();
    drive_begin();
    hist_clear = 1'b1;
    tick(1);
  endtask

  task automatic apply_reset(int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    repeat (cycles_low) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Typical scan settings in Q12.4 codes
  task automatic default_cfg();
    cfg.nviews      = 16;
    cfg.view_period = 400;
    cfg.kv          = 120;
    cfg.ma_min      = 320;  // 20 mA
    cfg.ma_max      = 8000;  // 500 mA
    cfg.kcool       = 64'd1 << 26;  // 1/64 per view
    cfg.kheat       = 100;
    cfg.shift       = 12;
    cfg.heat_init   = 1000;
    cfg.slew_up     = 640;  // 40 mA
    cfg.slew_down   = 960;  // 60 mA
    cfg.power_cap   = 120 * 6000;  // 375 mA at 120 kV
    cfg.heat_limit  = 200_000;
    cfg.budget      = 16 * 5000;
    cfg.fallback    = 1600;  // 100 mA
  endtask

  function automatic bit cfg_valid();
    longint unsigned cool_at_limit = (cfg.heat_limit * cfg.kcool) >> 32;
    if (cfg.ma_min > cfg.ma_max) return 0;
    if (longint'(cfg.kv) * cfg.ma_min > cfg.power_cap) return 0;
    if (heat_of(cfg.kv, cfg.kheat, cfg.shift, cfg.ma_min) > cool_at_limit) return 0;
    if (longint'(cfg.nviews) * cfg.ma_min > cfg.budget) return 0;
    if (cfg.fallback < cfg.ma_min || cfg.fallback > cfg.ma_max) return 0;
    if (longint'(cfg.kv) * cfg.fallback > cfg.power_cap) return 0;
    if (heat_of(cfg.kv, cfg.kheat, cfg.shift, cfg.fallback) > cool_at_limit) return 0;
    if (longint'(cfg.nviews) * cfg.fallback > cfg.budget) return 0;
    return 1;
  endfunction

  // Reset, then enable in the first cycle after reset
  task automatic start(bit first_enable = 1'b1);
    enable = 1'b0;
    inject = 1'b0;
    clear_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (first_enable) begin
      enable = 1'b1;
      cfg_load = 1'b1;
      hist_clear = 1'b1;
      heat_init = 1'b1;
      tick(2);
    end
  endtask

  `include "tb_limchk_tests.svh"
  `include "tb_limchk_rule_tests.svh"
  `include "tb_limchk_safe_tests.svh"
  `include "tb_limchk_safe_sweep_tests.svh"

  // ==========================================================================
  // Run
  // ==========================================================================
  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "caps";
    default_cfg();
    clear_inputs();
    enable  = 1'b0;
    ing_busy = 1'b0;
    inject  = 1'b0;
    mod_rec = '0;
    inj_rec = '0;
    ing_rec = '0;
    case (test_name)
      "caps":     test_caps();
      "random":   test_random();
      "history":  test_history();
      "safe":     test_safe();
      "watchdog": test_watchdog();
      "watchdog_busy": test_watchdog_busy();
      "bound_fault": test_bound_fault();
      "cool_coeff": test_cool_coeff();
      "cool_short_period": test_cool_short_period();
      "cool_in_flight": test_cool_in_flight();
      "watchdog_bound": test_watchdog_bound();
      "watchdog_clear_bound": test_watchdog_clear_bound();
      "cool_hold_edge": test_cool_hold_edge();
      "cool_static_writes": test_cool_static_writes();
      "cool_period_equal": test_cool_period_equal();
      "cool_period_below": test_cool_period_below();
      "cool_kcool_every5": test_cool_kcool_every5();
      "cool_period_one": test_cool_period_one();
      "cool_period_zero": test_cool_period_zero();
      "cool_random": test_cool_random();
      "cool_period_due_cycle": test_cool_period_due_cycle();
      "watchdog_random": test_watchdog_random();
      "cool_drain_b2b": test_cool_drain_b2b();
      default:
      if (is_safe_test(test_name)) run_safe_test(test_name);
      else fail({"unknown test ", test_name});
    endcase
    tick(40);
    if (old_model_on && model.evt_q.size() != 0)
      fail($sformatf("%0d checker events missing", model.evt_q.size()));
    if (old_model_on && model.lim_evt_q.size() != 0) fail("limiter events missing");
    begin
      string note = "";
      if (!old_model_on) note = {note, " (old model not compared)"};
      if (!rules_fail) note = {note, " (reported only)"};
      $display("rules: %0d design differences, %0d old model differences%s", n_rule_design,
               n_rule_model, note);
    end
    $display("rules: %0d cooling steps due, %0d taken, %0d merged, %0d watchdog entries",
             rules.n_due, rules.n_step, rules.n_merged, rules.watchdog_entries);
    $display("records: %0d limited, %0d checked, %0d in safe state, %0d checker events", n_lim_out,
             n_chk_out, n_safe_out, n_evt);
    foreach (model.n_bind[k]) $display("binding %-10s %0d", k, model.n_bind[k]);
    foreach (model.n_code[k]) $display("bound code %0d     %0d", k, model.n_code[k]);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
