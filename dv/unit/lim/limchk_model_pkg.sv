// ============================================================================
// limchk_model_pkg.sv : cycle model of limiter and checker
// ============================================================================

package limchk_model_pkg;

  // --------------------------------------------------------------------------
  // Configuration as the register unit presents it
  // --------------------------------------------------------------------------
  typedef struct {
    // static
    int unsigned     nviews;
    int unsigned     view_period;
    int unsigned     kv;
    int unsigned     ma_min;
    int unsigned     ma_max;
    longint unsigned kcool;
    int unsigned     kheat;
    int unsigned     shift;
    longint unsigned heat_init;
    // shadow
    int unsigned     slew_up;
    int unsigned     slew_down;
    longint unsigned power_cap;
    longint unsigned heat_limit;
    longint unsigned budget;
    int unsigned     fallback;
  } cfg_t;

  typedef struct {
    int unsigned     up;
    int unsigned     down;
    longint unsigned power_cap;
    int unsigned     pcap_ma;
    longint unsigned limit;
    longint unsigned budget;
    int unsigned     fallback;
    longint unsigned recip;
  } active_t;

  // Inputs of one cycle
  typedef struct {
    bit          enable;
    bit          cfg_load;
    bit          hist_clear;
    bit          heat_init;
    bit          safe_clear;
    bit          skip_end;
    bit          ing_busy;
    bit [7:0]    glk_cause;
    bit          ing_valid;
    int unsigned ing_angle;
    int unsigned ing_flags;
    bit          mod_valid;
    int unsigned mod_req;
    int unsigned mod_seq;
    int unsigned mod_flags;
    bit          inject;      // checker fed by the testbench
    bit          inj_valid;
    int unsigned inj_malim;
    int unsigned inj_seq;
    int unsigned inj_flags;
  } in_t;

  typedef struct {
    int unsigned seq;
    int unsigned req;
    int unsigned flags;
    int unsigned malim;
    bit          cut;
    int unsigned code;
    int          age;
  } lim_rec_t;

  typedef struct {
    int unsigned seq;
    int unsigned flags;
    int unsigned malim;
    int unsigned ref_used;
    int unsigned ref_formed;
    bit          seen;
    int unsigned fails;
    int unsigned sp;
    int          age;
  } chk_rec_t;

  typedef struct {
    int unsigned code;
    int unsigned seq;
    int unsigned data;
  } evt_t;

  localparam int FLG_SAFE = 2;
  localparam int FLG_CAP_CUT = 3;
  localparam int FLG_SAFE_REDUCED = 4;
  localparam int FLG_COMMIT = 9;
  localparam int FLG_PRED_ONLY = 0;
  localparam int FLG_CRC_BAD = 6;
  localparam int FLG_FRAME_ERR = 7;

  localparam int FLG_BOUND_LSB = 12;
  localparam int BOUND_NONE = 0;
  localparam int BOUND_MAX = 1;
  localparam int BOUND_POWER = 2;
  localparam int BOUND_HEAT = 3;
  localparam int BOUND_BUDGET = 4;
  localparam int BOUND_FLOOR = 5;

  localparam int CHK_FAIL_HEAT = 5;

  localparam int CAUSE_CAP = 0;
  localparam int CAUSE_WATCHDOG = 1;
  localparam int CAUSE_BACKWARD = 2;
  localparam int CAUSE_RESET = 6;

  localparam int EVT_CAP_CUT = 8'h04;
  localparam int EVT_SAFE_ENTRY = 8'h05;
  localparam int EVT_SAFE_CLEAR = 8'h0D;
  localparam int EVT_CHK_FAIL = 8'h0F;

  // --------------------------------------------------------------------------
  // Arithmetic of the specification
  // --------------------------------------------------------------------------
  function automatic longint unsigned decay(longint unsigned h, longint unsigned kc);
    return h - ((h * kc) >> 32);
  endfunction

  function automatic longint unsigned heat_of(int unsigned kv, int unsigned kh, int unsigned s,
                                              int unsigned m);
    longint unsigned k = longint'(kv) * longint'(kh);
    if (s >= 64) return 0;
    return (k * longint'(m)) >> s;
  endfunction

  function automatic int unsigned bound(longint unsigned limit, longint unsigned p,
                                        longint unsigned recip, int unsigned s);
    bit [127:0] room;
    bit [127:0] prod;
    bit [127:0] scaled;
    room = (limit > p) ? limit - p : 0;
    prod = room * recip;
    if (s >= 40) scaled = prod << (s - 40);
    else scaled = prod >> (40 - s);
    return (scaled > 128'h1FFFF) ? 32'h1FFFF : int'(scaled);
  endfunction

  function automatic int unsigned min_u(longint unsigned a, longint unsigned b);
    return (a < b) ? int'(a) : int'(b);
  endfunction

  function automatic int unsigned sat16(longint unsigned a);
    return (a > 64'hFFFF) ? 32'hFFFF : int'(a);
  endfunction

  function automatic int unsigned sub0(longint unsigned a, longint unsigned b);
    return (a > b) ? int'(a - b) : 0;
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  class limchk_model;
    cfg_t                  cfg;
    active_t               act_lim;
    active_t               act_chk;

    // history
    int unsigned           ref_lim;
    int unsigned           ref_chk;
    longint unsigned       sum;
    int unsigned           ring                                                [8192];
    int unsigned           slot;
    int unsigned           fill;
    longint unsigned       heat;
    longint unsigned       snap;
    int unsigned           fsnap;
    int                    heat_pending;  // cycles to the heat update, -1 idle
    int unsigned           heat_fin;
    int unsigned           ref_d                                               [   3];
    bit                    seen_d                                              [   3];

    // cooling steps
    int unsigned           period_count;
    bit                    tick_due;
    bit                    in_flight;
    int unsigned           quiet;
    int unsigned           heat_age;   // cycles since the first cycle with the present H
    int unsigned           kcool_age;  // cycles since the first cycle with the present k_cool
    longint unsigned       kcool_seen;

    // safe state
    bit                    safe;
    bit              [7:0] cause;
    int unsigned           wd_count;
    bit                    view_timeout;
    bit                    timeout_enabled;
    bit                    have_angle;
    int unsigned           last_angle;

    // pipelines
    lim_rec_t              lim_q                                               [   $];
    chk_rec_t              chk_q                                               [   $];

    // expected outputs of the next cycle
    bit                    out_lim_valid;
    lim_rec_t              out_lim;
    bit                    out_chk_valid;
    chk_rec_t              out_chk;
    int unsigned           out_fin;
    int unsigned           out_flags_set;
    evt_t                  evt_q                                               [   $];
    evt_t                  evt_wait                                            [   $];
    evt_t                  lim_evt_q                                           [   $];

    // statistics
    int unsigned           n_fin;
    int unsigned           n_cut;
    int unsigned           n_reduced;
    int unsigned           n_fail;
    int unsigned           n_bind[string];
    int unsigned           n_code[6];

    function new();
      reset();
    endfunction

    function void reset();
      act_lim      = '{default: 0};
      act_chk      = '{default: 0};
      ref_lim      = 0;
      ref_chk      = 0;
      sum          = 0;
      slot         = 0;
      fill         = 0;
      heat         = 0;
      snap         = 0;
      fsnap        = 0;
      heat_pending = -1;
      heat_fin     = 0;
      ref_d        = '{0, 0, 0};
      seen_d       = '{1, 1, 1};
      period_count = 0;
      tick_due     = 0;
      in_flight    = 0;
      quiet        = 0;
      heat_age     = 100;
      kcool_age    = 0;
      kcool_seen   = 0;
      safe         = 1;
      cause        = 8'h1 << CAUSE_RESET;
      wd_count     = 0;
      view_timeout = 0;
      timeout_enabled = 0;
      have_angle   = 0;
      last_angle   = 0;
      lim_q.delete();
      chk_q.delete();
      out_lim_valid = 0;
      out_chk_valid = 0;
      evt_q.delete();
      evt_wait.delete();
      lim_evt_q.delete();
    endfunction

    // Checker events wait in take-effect order and leave one per cycle. A new
    // clear or entry merges only into the newest waiting event of its code.
    function void raise(evt_t e);
      if (e.code != EVT_CHK_FAIL && evt_wait.size() != 0 && evt_wait[$].code == e.code)
        evt_wait[$].data |= e.data;
      else evt_wait.push_back(e);
    endfunction

    function active_t load_active();
      active_t a;
      a.up        = cfg.slew_up;
      a.down      = cfg.slew_down;
      a.power_cap = cfg.power_cap;
      a.pcap_ma   = sat16(cfg.power_cap / cfg.kv);
      a.limit     = cfg.heat_limit;
      a.budget    = cfg.budget;
      a.fallback  = cfg.fallback;
      a.recip     = (64'd1 << 40) / (longint'(cfg.kv) * longint'(cfg.kheat));
      return a;
    endfunction

    // Limiter result for a record in its loop stage
    function void limit(ref lim_rec_t r, input int unsigned ref_read);
      int unsigned c, hcap, bcap, hi, lo, v, u, w, m;
      c    = bound(act_lim.limit, snap, act_lim.recip, cfg.shift);
      hcap = sat16(sub0(c, fsnap));
      bcap = sat16(sub0(act_lim.budget, sum));
      hi   = sat16(longint'(ref_read) + act_lim.up);
      lo   = sub0(ref_read, act_lim.down);
      v    = (r.req < lo) ? lo : r.req;
      v    = (v > hi) ? hi : v;
      u    = min_u(min_u(cfg.ma_max, act_lim.pcap_ma), min_u(hcap, bcap));
      w    = min_u(v, u);
      m    = (w < cfg.ma_min) ? cfg.ma_min : w;
      r.malim = m;
      r.cut   = (m < lo);
      // limit that decided the result, first in priority order on a tie
      if (w < cfg.ma_min) r.code = BOUND_FLOOR;
      else if (u < v) begin
        if (u == cfg.ma_max) r.code = BOUND_MAX;
        else if (u == act_lim.pcap_ma) r.code = BOUND_POWER;
        else if (u == hcap) r.code = BOUND_HEAT;
        else r.code = BOUND_BUDGET;
      end else r.code = BOUND_NONE;
      n_code[r.code]++;
      if (m == cfg.ma_min && w < cfg.ma_min) n_bind["min"]++;
      else if (m == u && u < v) begin
        if (u == cfg.ma_max) n_bind["max"]++;
        else if (u == act_lim.pcap_ma) n_bind["power"]++;
        else if (u == hcap) n_bind["heat"]++;
        else n_bind["budget"]++;
      end else if (m == hi && r.req > hi) n_bind["slew_up"]++;
      else if (m == lo && r.req < lo) n_bind["slew_down"]++;
      if (r.cut) n_bind["cut"]++;
    endfunction

    // Checker tests and safe setpoint for a record in its verdict stage
    function void check(ref chk_rec_t r);
      int unsigned     f;
      int unsigned     m;
      longint unsigned hn;
      int unsigned c, hcap, part;
      m = r.malim;
      f = 0;
      if (m < cfg.ma_min) f |= 1 << 0;
      if (m > cfg.ma_max) f |= 1 << 1;
      if (longint'(cfg.kv) * m > act_chk.power_cap) f |= 1 << 2;
      if (m > r.ref_used && (m - r.ref_used) > act_chk.up) f |= 1 << 3;
      if (!r.flags[FLG_CAP_CUT] && r.ref_used > m && (r.ref_used - m) > act_chk.down) f |= 1 << 4;
      hn = decay(heat, cfg.kcool) + heat_of(cfg.kv, cfg.kheat, cfg.shift, m);
      if (hn > act_chk.limit) f |= 1 << 5;
      if (sum + m > act_chk.budget) f |= 1 << 6;
      r.fails = f;
      c    = bound(act_chk.limit, snap, act_chk.recip, cfg.shift);
      hcap = sat16(sub0(c, fsnap));
      part = min_u(act_chk.fallback, sat16(longint'(r.ref_formed) + act_chk.up));
      part = min_u(part, sat16(sub0(act_chk.budget, sum)));
      part = min_u(part, hcap);
      r.sp = (part < cfg.ma_min) ? cfg.ma_min : part;
    endfunction

    // One clock edge. Returns after the model registers hold the values of
    // the next cycle.
    function void step(in_t in);
      bit hold, due, tick, expire, restart, backward, safe_next, cap_fail, fin_valid, heat_updated;
      bit [7:0] detected, kept, entry;
      int unsigned fin;
      lim_rec_t    lr;
      chk_rec_t    cr;
      int unsigned chk_in_flags;
      bit          chk_in_valid;
      int unsigned limit_m1;
      int unsigned ref_now;
      int unsigned fb_now;

      fb_now        = act_chk.fallback;
      ref_now       = safe ? min_u(ref_lim, fb_now) : ref_lim;

      out_lim_valid = 0;
      out_chk_valid = 0;
      fin_valid     = (out_chk_valid_prev == 1);
      fin           = out_fin_prev;

      // ---------------- limiter pipeline
      foreach (lim_q[i]) lim_q[i].age++;
      if (lim_q.size() > 0 && lim_q[0].age == 5) limit(lim_q[0], ref_now);
      if (lim_q.size() > 0 && lim_q[0].age == 7) begin
        out_lim_valid = 1;
        out_lim = lim_q.pop_front();
        out_lim.flags = (out_lim.flags & ~(32'h7 << FLG_BOUND_LSB)) | (out_lim.code << FLG_BOUND_LSB);
        if (out_lim.cut) begin
          out_lim.flags[FLG_CAP_CUT] = 1;
          lim_evt_q.push_back('{EVT_CAP_CUT, out_lim.seq, (out_lim.req << 16) | out_lim.malim});
        end
      end

      // ---------------- checker input
      chk_in_valid = in.inject ? in.inj_valid : lim_valid_now;
      if (chk_in_valid) begin
        cr.seq      = in.inject ? in.inj_seq : lim_now.seq;
        cr.flags    = in.inject ? in.inj_flags : lim_now.flags;
        cr.malim    = in.inject ? in.inj_malim : lim_now.malim;
        cr.ref_used = ref_d[2];
        cr.ref_formed = 0;
        cr.seen     = seen_d[2];
        cr.age      = -1;
        if (cr.flags[FLG_COMMIT]) act_chk = load_active();
        chk_q.push_back(cr);
      end
      foreach (chk_q[i]) begin
        chk_q[i].age++;
        chk_q[i].seen |= safe;
        // the safe setpoint takes the reference of stage c3
        if (chk_q[i].age == 3) chk_q[i].ref_formed = ref_chk;
      end

      // ---------------- checker verdict
      cap_fail = 0;
      if (chk_q.size() > 0 && chk_q[0].age == 5) begin
        check(chk_q[0]);
        cap_fail = (chk_q[0].fails != 0);
      end

      // ---------------- watchdog and backward angle
      restart  = in.ing_valid || in.cfg_load || in.skip_end || in.safe_clear || view_timeout;
      limit_m1 = cfg.view_period + cfg.view_period / 2 - 2;
      expire   = (in.enable || in.ing_busy) && !restart && (wd_count == limit_m1);
      backward = 0;
      if (in.ing_valid && ((in.ing_flags & ((1 << FLG_PRED_ONLY) | (1 << FLG_CRC_BAD) |
                                             (1 << FLG_FRAME_ERR))) == 0)) begin
        backward = have_angle && (((in.ing_angle - last_angle) & 32'hFFFFF) >= 32'h80000);
      end

      // ---------------- safe state
      detected = 0;
      if (cap_fail) detected[CAUSE_CAP] = 1;
      // a timeout of an enabled block is detected in the cycle before it and
      // in its own cycle, where it survives a clear
      if (expire && in.enable) detected[CAUSE_WATCHDOG] = 1;
      if (timeout_enabled) detected[CAUSE_WATCHDOG] = 1;
      if (backward) detected[CAUSE_BACKWARD] = 1;
      detected |= in.glk_cause;
      kept      = in.safe_clear ? 8'h0 : cause;
      entry     = detected & ~kept;
      safe_next = in.safe_clear ? (detected != 0) : (safe || (detected != 0));
      if (evt_wait.size() != 0) evt_q.push_back(evt_wait.pop_front());
      if (in.safe_clear && cause != 0) raise('{EVT_SAFE_CLEAR, 0, cause});
      if (cap_fail) begin
        raise('{EVT_CHK_FAIL, chk_q[0].seq, (chk_q[0].fails << 16) | chk_q[0].malim});
        n_fail++;
      end
      if (entry != 0) raise('{EVT_SAFE_ENTRY, 0, entry});

      // ---------------- checker output
      if (chk_q.size() > 0 && chk_q[0].age == 5) begin
        cr = chk_q.pop_front();
        out_chk_valid = 1;
        out_chk = cr;
        // safe state seen at any time from the loop stage on
        if (safe_next || cr.seen) begin
          out_fin = cr.sp;
          out_chk.flags[FLG_SAFE] = 1;
          if (cr.sp < act_chk.fallback) begin
            out_chk.flags[FLG_SAFE_REDUCED] = 1;
            n_reduced++;
          end
        end else begin
          out_fin = cr.malim;
        end
      end

      // ---------------- cooling steps
      // decay(H) is ready four cycles after H and five after k_cool change
      if (cfg.kcool != kcool_seen) begin
        kcool_seen = cfg.kcool;
        kcool_age  = 0;
      end
      hold = in_flight || in.mod_valid || (quiet != 0) || (heat_age < 4) || (kcool_age < 5);
      // a step is due in every disabled cycle in which the cycles since the
      // last due step (or the first disabled cycle) reach the present T_v
      due  = !in.enable && period_count >= cfg.view_period;
      tick = (tick_due || due) && !hold && !in.enable;
      if (in.enable) begin
        period_count = 0;
        tick_due = 0;
      end else begin
        period_count = due ? 1 : period_count + 1;
        tick_due = (tick_due || due) && !tick;
      end
      if (in.mod_valid) in_flight = 1;
      else if (fin_valid) in_flight = 0;
      if (fin_valid) quiet = 8;
      else if (quiet != 0) quiet--;

      // ---------------- history
      seen_d[2] = seen_d[1] || safe;
      seen_d[1] = seen_d[0] || safe;
      seen_d[0] = safe;
      ref_d[2] = ref_d[1];
      ref_d[1] = ref_d[0];
      ref_d[0] = ref_now;

      heat_updated = 0;
      if (heat_pending == 0) begin
        heat = decay(heat, cfg.kcool) + heat_of(cfg.kv, cfg.kheat, cfg.shift, heat_fin);
        if (heat > 64'hFFFFFFFF) heat = 64'hFFFFFFFF;
        heat_updated = 1;
      end
      if (heat_pending >= 0) heat_pending--;
      if (in.heat_init) begin
        heat = cfg.heat_init;
        heat_pending = -1;
        heat_updated = 1;
      end else if (tick && heat_pending < 0) begin
        heat = decay(heat, cfg.kcool);
        heat_updated = 1;
      end
      if (heat_updated) heat_age = 0;
      else if (heat_age < 100) heat_age++;
      if (kcool_age < 100) kcool_age++;

      if (in.heat_init) begin
        snap  = cfg.heat_init;
        fsnap = 0;
      end else if (in.cfg_load) begin
        snap  = heat;
        fsnap = 0;
      end else if (fin_valid) begin
        snap = decay(decay(heat, cfg.kcool), cfg.kcool);
        fsnap = fin;
        heat_pending = 2;
        heat_fin = fin;
      end

      if (in.hist_clear) begin
        sum     = longint'(cfg.nviews - 1) * cfg.ma_min;
        slot    = 0;
        fill    = 0;
        ref_lim = cfg.ma_min;
        ref_chk = cfg.ma_min;
      end else if (fin_valid) begin
        int unsigned leaving;
        leaving = (fill == cfg.nviews - 1) ? ring[slot] : cfg.ma_min;
        sum = sum - leaving + fin;
        ring[slot] = fin;
        slot = (slot == cfg.nviews - 2) ? 0 : slot + 1;
        if (fill != cfg.nviews - 1) fill++;
        n_fin++;
        ref_lim = safe ? min_u(fin, fb_now) : fin;
        ref_chk = ref_lim;
      end else if (safe) begin
        ref_lim = min_u(ref_lim, fb_now);
        ref_chk = ref_lim;
      end

      // ---------------- registers of the safe unit
      view_timeout = expire;
      timeout_enabled = expire && in.enable;
      if (!(in.enable || in.ing_busy) || restart) wd_count = 0;
      else wd_count++;
      if (in.cfg_load) have_angle = 0;
      else if (in.ing_valid && ((in.ing_flags & ((1 << FLG_PRED_ONLY) | (1 << FLG_CRC_BAD) |
                                                  (1 << FLG_FRAME_ERR))) == 0)) begin
        have_angle = 1;
        last_angle = in.ing_angle & 32'hFFFFF;
      end
      safe  = safe_next;
      cause = kept | detected;

      // ---------------- limiter input and active copies
      if (in.cfg_load) begin
        act_lim = load_active();
        act_chk = load_active();
      end
      if (in.mod_valid) begin
        lr.seq   = in.mod_seq;
        lr.req   = in.mod_req;
        lr.flags = in.mod_flags;
        lr.age   = 0;
        lr.malim = 0;
        lr.cut   = 0;
        lr.code  = 0;
        if (lr.flags[FLG_COMMIT]) act_lim = load_active();
        lim_q.push_back(lr);
      end

      lim_valid_now = out_lim_valid;
      lim_now = out_lim;
      out_chk_valid_prev = out_chk_valid;
      out_fin_prev = out_fin;
    endfunction

    bit          lim_valid_now;
    lim_rec_t    lim_now;
    bit          out_chk_valid_prev;
    int unsigned out_fin_prev;

    // Sum of the last N final setpoints with the command m, for invariants
    function longint unsigned window_with(int unsigned m);
      return sum + m;
    endfunction
  endclass

endpackage
