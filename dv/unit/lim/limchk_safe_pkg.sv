// ============================================================================
// limchk_safe_pkg.sv : safe-state, event and final setpoint reference
// ============================================================================

package limchk_safe_pkg;

  // Cause bits of mbt_chk_cause
  localparam int CAUSE_CAP = 0;
  localparam int CAUSE_WATCHDOG = 1;
  localparam int CAUSE_BACKWARD = 2;
  localparam int CAUSE_READBACK = 3;
  localparam int CAUSE_ACK = 4;
  localparam int CAUSE_OVERFLOW = 5;
  localparam int CAUSE_RESET = 6;
  localparam bit [7:0] LINK_CAUSES = 8'h38;

  // Event codes
  localparam bit [7:0] EVT_SAFE_ENTRY = 8'h05;
  localparam bit [7:0] EVT_SAFE_CLEAR = 8'h0D;
  localparam bit [7:0] EVT_CHK_FAIL = 8'h0F;

  // Record flags
  localparam int FLG_PRED_ONLY = 0;
  localparam int FLG_SAFE = 2;
  localparam int FLG_CAP_CUT = 3;
  localparam int FLG_SAFE_REDUCED = 4;
  localparam int FLG_CRC_BAD = 6;
  localparam int FLG_FRAME_ERR = 7;
  localparam int FLG_COMMIT = 9;

  // Failed-check bits
  localparam int CHECK_MIN = 0;
  localparam int CHECK_MAX = 1;
  localparam int CHECK_POWER = 2;
  localparam int CHECK_SLEW_UP = 3;
  localparam int CHECK_SLEW_DOWN = 4;

  // Pipeline timing
  localparam int DECIDE_STAGE = 5;
  localparam int REF_LEAD = 3;
  localparam int LIM_LAT = 8;
  localparam int CHK_LAT = 6;
  localparam int ANGLE_W = 20;

  // --------------------------------------------------------------------------
  // Inputs of one cycle
  // --------------------------------------------------------------------------
  typedef struct {
    bit              enable;
    bit              cfg_load;
    bit              hist_clear;
    bit              safe_clear;
    bit              skip_end;
    bit              ing_busy;
    bit [7:0]        glk_cause;
    bit              ing_valid;
    bit [19:0]       ing_angle;
    bit [15:0]       ing_flags;
    bit              rec_valid;
    bit [15:0]       rec_malim;
    bit [15:0]       rec_seq;
    bit [15:0]       rec_flags;
    bit              mod_valid;
    bit [15:0]       mod_req;
    bit [15:0]       mod_seq;
    bit [15:0]       mod_flags;
    int unsigned     view_period;
    int unsigned     kv;
    int unsigned     ma_min;
    int unsigned     ma_max;
    int unsigned     slew_up;
    int unsigned     slew_down;
    longint unsigned power_cap;
    int unsigned     fallback;
  } safe_in_t;

  typedef struct {
    longint unsigned entry;
    bit [15:0]       malim;
    bit [15:0]       seq;
    bit [15:0]       flags;
    int unsigned     slew_ref;
    bit [15:0]       failed;
    bit              at_entry;
    bit              touched;
  } record_t;

  typedef struct {
    longint unsigned entry;
    bit [15:0]       req;
    bit [15:0]       seq;
    bit [15:0]       flags;
    bit [15:0]       malim;
    int unsigned     slew_ref;
  } lim_record_t;

  typedef struct {
    bit [7:0]        code;
    bit [15:0]       seq;
    bit [15:0]       seq_late;
    bit              seq_known;
    bit [31:0]       data;
    longint unsigned raised;
    longint unsigned leaves;
  } event_t;

  // Active copies of the shadow fields
  typedef struct {
    int unsigned     up;
    int unsigned     down;
    longint unsigned power_cap;
    int unsigned     fallback;
  } active_t;

  typedef struct {
    int unsigned     up;
    int unsigned     down;
    int unsigned     power_ma;
    int unsigned     fallback;
  } lim_active_t;

  // ==========================================================================
  // Cycle model
  // ==========================================================================
  // Values named by output ports hold the state of the cycle after the last
  // call to step(). The tests keep the heat and budget terms out of reach,
  // so the safe setpoint reduces to the fallback and the slew window, and
  // the limiter's setpoint to the slew window, max and the power cap.
  class limchk_safe;

    longint unsigned now = 0;

    // Safe state and causes
    bit              safe;
    bit [7:0]        cause;

    // View watchdog
    longint unsigned watch_count;
    bit              timeout;
    bit              timeout_counts;

    // Backward angle
    bit              angle_known;
    bit [19:0]       angle_last;

    // Slew reference and its last values, newest first
    int unsigned     slew_ref;
    int unsigned     ref_past[REF_LEAD];
    bit              safe_past[REF_LEAD+1];
    active_t         act;

    // Limiter slew reference, active copies and records
    int unsigned     lim_ref;
    lim_active_t     lim_act;
    lim_record_t     lim_flight[$];
    bit              lim_out_valid;
    lim_record_t     lim_out;

    // Records between checker input and output
    record_t         in_flight[$];
    bit              out_valid;
    bit [15:0]       out_mafin;
    bit [15:0]       out_flags;
    bit [15:0]       out_seq;

    // Events raised and not yet left, and the event of the next cycle. Every
    // event raised is also kept in raised_log, unmerged, for the order check.
    event_t          waiting[$];
    event_t          raised_log[$];
    bit              evt_valid;
    event_t          evt;
    bit [15:0]       seq_left;
    bit              seq_left_known;

    // Counts for the test summary
    int unsigned     n_entries;
    int unsigned     n_clears;
    int unsigned     n_fails;
    int unsigned     n_merged;
    int unsigned     n_safe_records;
    int unsigned     n_reduced;
    bit [7:0]        cause_history;
    int unsigned     n_at_entry;
    int unsigned     n_kept_safe;
    string           notes[$];

    function new();
      reset();
      now = 0;
    endfunction

    function void reset();
      safe           = 1'b1;
      cause          = 8'h1 << CAUSE_RESET;
      watch_count    = 0;
      timeout        = 1'b0;
      timeout_counts = 1'b0;
      angle_known    = 1'b0;
      angle_last     = '0;
      slew_ref       = 0;
      lim_ref        = 0;
      lim_act        = '{default: 0};
      lim_flight.delete();
      lim_out_valid  = 1'b0;
      lim_out        = '{default: 0};
      foreach (ref_past[k]) ref_past[k] = 0;
      foreach (safe_past[k]) safe_past[k] = 1'b1;
      act            = '{default: 0};
      in_flight.delete();
      out_valid      = 1'b0;
      out_mafin      = '0;
      out_flags      = '0;
      out_seq        = '0;
      waiting.delete();
      raised_log.delete();
      evt_valid      = 1'b0;
      evt            = '{default: 0};
      seq_left       = '0;
      seq_left_known = 1'b0;
      now++;
    endfunction

    function bit [15:0] failed_checks(record_t rec, safe_in_t in);
      bit [15:0] failed = '0;
      longint    m = longint'(rec.malim);
      longint    r = longint'(rec.slew_ref);
      failed[CHECK_MIN]       = m < longint'(in.ma_min);
      failed[CHECK_MAX]       = m > longint'(in.ma_max);
      failed[CHECK_POWER]     = longint'(in.kv) * m > longint'(act.power_cap);
      failed[CHECK_SLEW_UP]   = m - r > longint'(act.up);
      failed[CHECK_SLEW_DOWN] = (r - m > longint'(act.down)) && !rec.flags[FLG_CAP_CUT];
      return failed;
    endfunction

    // The slew term is the checker's reference in the cycle in which the
    // setpoint is formed, not the one the record was checked against.
    function int unsigned safe_setpoint(int unsigned reference, safe_in_t in);
      int unsigned window = reference + act.up;
      int unsigned sp = act.fallback;
      if (window > 32'hFFFF) window = 32'hFFFF;
      if (window < sp) sp = window;
      if (sp < in.ma_min) sp = in.ma_min;
      return sp;
    endfunction

    // Limited setpoint of a request against the limiter's reference
    function bit [15:0] limited(int unsigned req, int unsigned reference, safe_in_t in);
      int unsigned hi = reference + lim_act.up;
      int unsigned lo = (reference > lim_act.down) ? reference - lim_act.down : 0;
      int unsigned v = req;
      int unsigned u = in.ma_max;
      if (hi > 32'hFFFF) hi = 32'hFFFF;
      if (v < lo) v = lo;
      if (v > hi) v = hi;
      if (lim_act.power_ma < u) u = lim_act.power_ma;
      if (u < v) v = u;
      if (v < in.ma_min) v = in.ma_min;
      return 16'(v);
    endfunction

    // Adds an event raised in this cycle. It merges only into the newest
    // waiting event, and only when that has the same code.
    function void raise(bit [7:0] code, bit [31:0] data, bit [15:0] seq, bit seq_known);
      event_t e;
      e.code      = code;
      e.data      = data;
      e.seq       = seq;
      e.seq_late  = seq;
      e.seq_known = seq_known;
      e.raised    = now;
      e.leaves    = 0;
      raised_log.push_back(e);
      if (waiting.size() != 0 && waiting[$].code == code && code != EVT_CHK_FAIL) begin
        waiting[$].data |= data;
        n_merged++;
        return;
      end
      waiting.push_back(e);
    endfunction

    function void step(safe_in_t in);
      longint unsigned cycle = now;
      bit              restart;
      bit              running;
      bit              backward = 1'b0;
      bit              cap = 1'b0;
      bit [7:0]        detected;
      bit [7:0]        kept;
      bit [7:0]        fresh;
      longint unsigned period;
      record_t         decided;
      bit              has_decided = 1'b0;
      bit              safe_before = safe;
      int unsigned     fallback_before = act.fallback;
      int unsigned     lim_fallback_before = lim_act.fallback;
      int unsigned     sp_ref;

      // active copies
      if (in.cfg_load || (in.rec_valid && in.rec_flags[FLG_COMMIT])) begin
        act.up        = in.slew_up;
        act.down      = in.slew_down;
        act.power_cap = in.power_cap;
        act.fallback  = in.fallback;
      end

      // limiter copies, slew and caps at its input, fallback at its output
      if (in.cfg_load || (in.mod_valid && in.mod_flags[FLG_COMMIT])) begin
        longint unsigned power_ma = (in.kv == 0) ? 0 : in.power_cap / in.kv;
        lim_act.up       = in.slew_up;
        lim_act.down     = in.slew_down;
        lim_act.power_ma = (power_ma > 32'hFFFF) ? 32'hFFFF : int'(power_ma);
      end
      if (in.cfg_load || (lim_out_valid && lim_out.flags[FLG_COMMIT])) lim_act.fallback = in.fallback;

      // limiter input and loop stage s5
      if (in.mod_valid) begin
        lim_record_t lim_rec;
        lim_rec.entry = cycle;
        lim_rec.req   = in.mod_req;
        lim_rec.seq   = in.mod_seq;
        lim_rec.flags = in.mod_flags;
        lim_rec.malim = '0;
        lim_rec.slew_ref = 0;
        lim_flight.push_back(lim_rec);
      end
      foreach (lim_flight[k]) begin
        if (lim_flight[k].entry + DECIDE_STAGE == cycle) begin
          lim_flight[k].slew_ref = lim_ref;
          lim_flight[k].malim = limited(lim_flight[k].req, lim_ref, in);
        end
      end

      // safe state in any cycle from stage s5 on makes a safe record
      foreach (in_flight[k]) in_flight[k].touched |= safe_before;

      // record entry, with the reference of its limiter loop stage
      if (in.rec_valid) begin
        record_t rec;
        rec.entry    = cycle;
        rec.malim    = in.rec_malim;
        rec.seq      = in.rec_seq;
        rec.flags    = in.rec_flags;
        rec.slew_ref = ref_past[REF_LEAD-1];
        rec.failed   = '0;
        rec.at_entry = safe_past[REF_LEAD-1] && !safe_past[REF_LEAD];
        rec.touched  = safe_before;
        for (int k = 0; k < REF_LEAD; k++) rec.touched |= safe_past[k];
        in_flight.push_back(rec);
      end

      // check decision in stage c5
      if (in_flight.size() != 0 && in_flight[0].entry + DECIDE_STAGE == cycle) begin
        decided = in_flight.pop_front();
        decided.failed = failed_checks(decided, in);
        has_decided = 1'b1;
        cap = decided.failed != 0;
        if (decided.at_entry) begin
          n_at_entry++;
          notes.push_back($sformatf("record %0d had stage s5 in the first safe cycle", decided.seq));
        end
      end

      // backward angle
      if (in.cfg_load) angle_known = 1'b0;
      if (in.ing_valid && !in.ing_flags[FLG_PRED_ONLY] && !in.ing_flags[FLG_CRC_BAD] &&
          !in.ing_flags[FLG_FRAME_ERR]) begin
        bit [19:0] step_angle = in.ing_angle - angle_last;
        backward    = angle_known && step_angle[ANGLE_W-1];
        angle_known = 1'b1;
        angle_last  = in.ing_angle;
      end

      // causes detected in this cycle
      detected = in.glk_cause & LINK_CAUSES;
      detected[CAUSE_BACKWARD] = backward;
      detected[CAUSE_CAP] = cap;
      if (in.safe_clear && timeout_counts) detected[CAUSE_WATCHDOG] = 1'b1;

      // view watchdog, whose timeout sets safe state in its own cycle
      running = in.enable || in.ing_busy;
      restart = in.ing_valid || in.cfg_load || in.skip_end || in.safe_clear || timeout;
      if (!running || restart) watch_count = 0;
      else watch_count++;
      period = longint'(in.view_period) + longint'(in.view_period / 2);
      timeout = running && (watch_count + 1 >= period);
      timeout_counts = timeout && in.enable;
      if (timeout_counts) detected[CAUSE_WATCHDOG] = 1'b1;

      // safe state and cause set
      kept = in.safe_clear ? 8'h0 : cause;
      fresh = detected & ~kept;
      if (in.safe_clear && cause != 0) begin
        raise(EVT_SAFE_CLEAR, 32'(cause), seq_left, seq_left_known);
        n_clears++;
      end
      if (has_decided && cap) begin
        raise(EVT_CHK_FAIL, {decided.failed, decided.malim}, decided.seq, 1'b1);
        n_fails++;
      end
      if (fresh != 0) begin
        raise(EVT_SAFE_ENTRY, 32'(fresh), seq_left, seq_left_known);
        n_entries++;
      end
      cause = kept | detected;
      cause_history |= detected;
      safe = cause != 0;

      // slew reference, at or below the fallback in every safe cycle
      sp_ref = slew_ref;
      for (int k = REF_LEAD - 1; k > 0; k--) ref_past[k] = ref_past[k-1];
      ref_past[0] = slew_ref;
      for (int k = REF_LEAD; k > 0; k--) safe_past[k] = safe_past[k-1];
      safe_past[0] = safe_before;
      if (in.hist_clear) slew_ref = in.ma_min;
      else if (out_valid) slew_ref = out_mafin;
      if (!in.hist_clear && out_valid && safe_before && slew_ref > fallback_before)
        slew_ref = fallback_before;
      if (safe && slew_ref > act.fallback) slew_ref = act.fallback;

      if (in.hist_clear) lim_ref = in.ma_min;
      else if (out_valid) lim_ref = out_mafin;
      if (!in.hist_clear && out_valid && safe_before && lim_ref > lim_fallback_before)
        lim_ref = lim_fallback_before;
      if (safe && lim_ref > lim_act.fallback) lim_ref = lim_act.fallback;

      // record leaving in the next cycle, safe when safe state was high in
      // any cycle from its stage s5 to that one
      out_valid = has_decided;
      if (has_decided) begin
        int unsigned sp = safe_setpoint(sp_ref, in);
        bit          safe_record = decided.touched || safe;
        out_seq = decided.seq;
        out_flags = decided.flags;
        out_flags[FLG_SAFE] = safe_record;
        out_flags[FLG_SAFE_REDUCED] = safe_record && sp < act.fallback;
        out_mafin = safe_record ? 16'(sp) : decided.malim;
        if (safe_record) n_safe_records++;
        if (safe_record && sp < act.fallback) n_reduced++;
        if (safe_record && !safe) n_kept_safe++;
      end

      // limiter record leaving in the next cycle
      lim_out_valid = 1'b0;
      if (lim_flight.size() != 0 && lim_flight[0].entry + LIM_LAT - 1 == cycle) begin
        lim_out = lim_flight.pop_front();
        lim_out_valid = 1'b1;
      end

      // the oldest waiting event leaves the queue, on the port one cycle later
      evt_valid = 1'b0;
      if (waiting.size() != 0) begin
        evt = waiting.pop_front();
        evt.leaves = cycle + 2;
        evt_valid = 1'b1;
      end
      if (out_valid) begin
        seq_left = out_seq;
        seq_left_known = 1'b1;
      end
      if (evt_valid && evt.code != EVT_CHK_FAIL) begin
        evt.seq_late  = seq_left;
        evt.seq_known = evt.seq_known || seq_left_known;
      end

      now++;
    endfunction

  endclass

endpackage
