// ============================================================================
// limchk_rules_pkg.sv : view watchdog and cooling hold reference
// ============================================================================

package limchk_rules_pkg;

  localparam int LIM_LATENCY = 8;
  localparam int CHK_LATENCY = 6;
  localparam int HOLD_AFTER_FINAL = 8;
  localparam int HEAT_WRITE_DELAY = 3;
  localparam int DECAY_AFTER_HEAT = 4;
  localparam int DECAY_AFTER_KCOOL = 5;
  localparam int CAUSE_WATCHDOG = 1;
  localparam int EVT_SAFE_ENTRY = 8'h05;
  localparam longint unsigned HEAT_MAX = 64'hFFFF_FFFF;

  // --------------------------------------------------------------------------
  // Inputs of one cycle
  // --------------------------------------------------------------------------
  typedef struct {
    bit              enable;
    bit              cfg_load;
    bit              heat_load;
    bit              safe_clear;
    bit              skip_end;
    bit              ing_busy;
    bit              ing_valid;
    bit              mod_valid;
    bit              inject;
    bit              inj_valid;
    bit              fin_valid;
    int unsigned     fin_ma;
    int unsigned     view_period;
    longint unsigned kcool;
    int unsigned     kv;
    int unsigned     kheat;
    int unsigned     shift;
    longint unsigned heat_init;
  } rules_in_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     setpoint;
  } heat_add_t;

  // --------------------------------------------------------------------------
  // Heat arithmetic
  // --------------------------------------------------------------------------
  function automatic longint unsigned cooled(longint unsigned heat, longint unsigned kcool);
    longint unsigned product = heat * kcool;
    return heat - (product >> 32);
  endfunction

  function automatic longint unsigned setpoint_heat(int unsigned kv, int unsigned kheat,
                                                   int unsigned shift, int unsigned setpoint);
    longint unsigned product = longint'(kv) * longint'(kheat) * longint'(setpoint);
    return product >> shift;
  endfunction

  function automatic longint unsigned later(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Cycle model
  // ==========================================================================
  class limchk_rules;

    // Cycle index of the next call to step() or reset()
    longint unsigned now = 0;

    // View watchdog, values of the cycle after the last step
    longint unsigned watch_count;
    bit              timeout;
    bit              timeout_cause;
    bit              watchdog_cause;
    int unsigned     watchdog_entries;
    longint unsigned last_timeout;
    longint unsigned restart_count;

    // Heat, cooling grid and hold
    longint unsigned heat;
    longint unsigned kcool_seen;
    bit              kcool_known;
    longint unsigned decay_ready;
    bit              disabled_run;
    longint unsigned due_base;
    bit              step_waiting;
    bit              hold_on;
    longint unsigned hold_last;
    longint unsigned lim_entries[$];
    longint unsigned chk_entries[$];
    heat_add_t       heat_adds[$];

    // Trace for the tests
    longint unsigned last_due;
    longint unsigned last_step;
    int unsigned     n_due;
    int unsigned     n_step;
    int unsigned     n_merged;
    string           errors[$];

    function new();
      reset();
      now = 0;
    endfunction

    function void reset();
      watch_count      = 0;
      timeout          = 1'b0;
      timeout_cause    = 1'b0;
      watchdog_cause   = 1'b0;
      last_timeout     = 0;
      restart_count    = 0;
      heat             = 0;
      kcool_known      = 1'b0;
      decay_ready      = 0;
      disabled_run     = 1'b0;
      due_base         = 0;
      step_waiting     = 1'b0;
      hold_on          = 1'b0;
      hold_last        = 0;
      lim_entries.delete();
      chk_entries.delete();
      heat_adds.delete();
      now++;
    endfunction

    // First cycle from which the next step is due, while disabled
    function longint unsigned next_due(int unsigned view_period);
      return due_base + view_period;
    endfunction

    function bit holding(longint unsigned cycle);
      return hold_on && cycle <= hold_last;
    endfunction

    function void step(rules_in_t in);
      longint unsigned cycle = now;
      bit              restart;
      bit              running;
      bit              heat_written = 1'b0;
      longint unsigned period;

      // records through limiter and checker
      if (in.mod_valid) begin
        lim_entries.push_back(cycle);
        hold_on   = 1'b1;
        hold_last = later(hold_last, cycle + LIM_LATENCY + CHK_LATENCY + HOLD_AFTER_FINAL);
      end
      if (lim_entries.size() != 0 && lim_entries[0] + LIM_LATENCY == cycle) begin
        void'(lim_entries.pop_front());
        if (!in.inject) chk_entries.push_back(cycle);
      end
      if (in.inject && in.inj_valid) begin
        chk_entries.push_back(cycle);
        hold_on   = 1'b1;
        hold_last = later(hold_last, cycle + CHK_LATENCY + HOLD_AFTER_FINAL);
      end

      // final setpoint and its heat
      if (chk_entries.size() != 0 && chk_entries[0] + CHK_LATENCY == cycle) begin
        heat_add_t add;
        void'(chk_entries.pop_front());
        if (!in.fin_valid) errors.push_back($sformatf("no final setpoint in cycle %0d", cycle));
        add.cycle    = cycle + HEAT_WRITE_DELAY;
        add.setpoint = in.fin_ma;
        heat_adds.push_back(add);
      end else if (in.fin_valid) begin
        errors.push_back($sformatf("final setpoint in cycle %0d without a record", cycle));
      end

      // k_cool change
      if (!kcool_known || in.kcool != kcool_seen) begin
        if (kcool_known) decay_ready = later(decay_ready, cycle + DECAY_AFTER_KCOOL);
        kcool_seen  = in.kcool;
        kcool_known = 1'b1;
      end

      // heat load and heat of a final setpoint
      if (in.heat_load) begin
        heat         = in.heat_init;
        heat_written = 1'b1;
      end else if (heat_adds.size() != 0 && heat_adds[0].cycle == cycle) begin
        longint unsigned next;
        next = cooled(heat, in.kcool) +
            setpoint_heat(in.kv, in.kheat, in.shift, heat_adds[0].setpoint);
        heat = (next > HEAT_MAX) ? HEAT_MAX : next;
        heat_written = 1'b1;
      end
      if (heat_adds.size() != 0 && heat_adds[0].cycle == cycle) void'(heat_adds.pop_front());

      // cooling grid while disabled
      if (!in.enable) begin
        bit first_low = !disabled_run;
        if (first_low) begin
          disabled_run = 1'b1;
          due_base     = cycle;
        end
        if ((!first_low || in.view_period == 0) && cycle - due_base >= in.view_period) begin
          if (step_waiting) n_merged++;
          step_waiting = 1'b1;
          due_base     = cycle;
          last_due     = cycle;
          n_due++;
        end
      end else begin
        disabled_run = 1'b0;
      end

      // cooling step
      if (step_waiting && !in.enable && !heat_written && !holding(cycle) &&
          cycle >= decay_ready) begin
        heat         = cooled(heat, in.kcool);
        heat_written = 1'b1;
        step_waiting = 1'b0;
        last_step    = cycle;
        n_step++;
      end
      if (heat_written) decay_ready = later(decay_ready, cycle + 1 + DECAY_AFTER_HEAT);

      // view watchdog
      running = in.enable || in.ing_busy;
      restart = in.ing_valid || in.cfg_load || in.skip_end || in.safe_clear || timeout || !running;
      if (restart) begin
        restart_count = watch_count + 1;
        watch_count   = 0;
      end else begin
        watch_count++;
      end
      period = longint'(in.view_period) + longint'(in.view_period / 2);
      watchdog_cause = watchdog_cause && (!in.safe_clear || timeout_cause);
      timeout = running && watch_count + 1 >= period;
      timeout_cause = timeout && in.enable;
      if (timeout) last_timeout = cycle + 1;
      if (timeout_cause && !watchdog_cause) watchdog_entries++;
      watchdog_cause = watchdog_cause || timeout_cause;

      now++;
    endfunction

  endclass

endpackage
