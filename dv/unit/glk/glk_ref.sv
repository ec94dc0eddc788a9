// ============================================================================
// glk_ref.sv : cycle reference of the command link
// ============================================================================

module glk_ref #(
    parameter int READBACK_ON = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        cfg_load,
    input  logic [15:0] cfg_deadline,
    input  logic [ 8:0] cfg_latency,
    input  logic [15:0] chk_fallback,
    input  logic [15:0] shd_tol,
    input  logic [ 7:0] shd_count,
    input  logic        safe,
    input  logic        rec_valid,
    input  logic [15:0] rec_seq,
    input  logic [31:0] rec_target,
    input  logic [15:0] rec_flags,
    input  logic [15:0] rec_sp,
    input  logic        tready,
    input  logic        rb_valid,
    input  logic [15:0] rb_meas,
    input  logic [15:0] rb_seq,
    output logic        exp_tvalid,
    output logic [ 7:0] exp_tdata,
    output logic        exp_tlast,
    output logic        exp_rb_tready,
    output logic        exp_cause_ack,
    output logic        exp_cause_ovf,
    output logic        exp_commit_done,
    output logic [15:0] exp_seq_next
);

  localparam int FLG_SAFE = 2;
  localparam int FLG_RESEND = 5;
  localparam int FLG_COMMIT = 9;
  localparam logic [15:0] BOUND_BITS = 16'h7000;

  typedef enum int {
    FREE,
    WAIT1,
    PEND,
    WAIT2,
    ACKRS,
    GONE
  } state_t;

  typedef struct {
    logic [15:0] seq;
    logic [31:0] target;
    logic [15:0] flags;
    logic [15:0] sp;
    bit          ref_ok;
  } rec_t;

  typedef struct {
    state_t st;
    rec_t   frame;
    bit     armed;
    longint t_last;
  } entry_t;

  typedef struct {
    byte unsigned code;
    logic [15:0]  seq;
  } event_t;

  // events and readback trips, read by the testbench
  event_t        evq        [   $];
  longint        tripq      [   $];
  int            n_resend;
  int            n_first;
  int            n_compared;

  // ==========================================================================
  // State
  // ==========================================================================
  rec_t          queue      [   $];
  entry_t        tab        [  16];
  logic   [15:0] hist       [1024];
  bit            busy;
  logic   [ 7:0] bytes      [  16];
  int            byte_idx;
  int            tx_slot;
  bit            tx_resend;
  int            next_slot;
  bit            pick_valid;
  int            pick_slot;
  logic [15:0] fallback, tol;
  logic [ 7:0] count;
  int          rx_count;
  logic [15:0] newest;
  int          bad_run;
  bit          ack_v;
  bit          rs_pending;
  logic [15:0] rs_seq;
  logic [15:0] ack_seq, ack_meas;
  longint cycle;

  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [31:0] data);
    logic [31:0] r = crc ^ data;
    for (int i = 0; i < 32; i++) r = r[0] ? ((r >> 1) ^ 32'hEDB88320) : (r >> 1);
    return r;
  endfunction

  function automatic logic [15:0] lower(logic [15:0] a, logic [15:0] b);
    return (a > b) ? b : a;
  endfunction

  function automatic bit outstanding(state_t s);
    return s == WAIT1 || s == PEND || s == WAIT2;
  endfunction

  task automatic reset_state();
    queue.delete();
    foreach (tab[i]) begin
      tab[i].st = FREE;
      tab[i].armed = 0;
    end
    busy = 0;
    byte_idx = 0;
    tx_slot = 0;
    tx_resend = 0;
    next_slot = 0;
    pick_valid = 0;
    pick_slot = 0;
    fallback = 0;
    tol = 0;
    count = 0;
    rx_count = 0;
    newest = 0;
    bad_run = 0;
    ack_v = 0;
    rs_pending = 0;
    exp_tvalid = 0;
    exp_tdata = 0;
    exp_tlast = 0;
    exp_cause_ack = 0;
    exp_cause_ovf = 0;
    exp_commit_done = 0;
    exp_seq_next = 0;
    evq.delete();
    tripq.delete();
  endtask

  initial begin
    n_resend = 0;
    n_first = 0;
    n_compared = 0;
    cycle = 0;
  end

  // ready in every cycle outside reset
  assign exp_rb_tready = rst_n;

  // ==========================================================================
  // One cycle
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
    end else begin : step
      entry_t pre[16];
      bit done, free, start_new, start_rs, drop, table_ovf, give_up;
      bit hit, expire[16], commit_in, ack_evt;
      byte unsigned ack_code;
      rec_t src, sent;
      int slot;
      logic [15:0] fb_in;
      logic [31:0] w0, w1, w2, crc;
      int new_pick;
      bit tready_vis;

      cycle++;
      fallback = chk_fallback;
      tready_vis = exp_rb_tready;
      pre = tab;
      give_up = 0;
      ack_evt = 0;
      table_ovf = 0;

      // ---- link free and frame start -----------------------------------
      done = exp_tvalid && tready && exp_tlast;
      free = !exp_tvalid || done;
      start_new = free && queue.size() > 0;

      // ---- ack first, then expiry, then resend start -----------------------
      if (ack_v) begin
        slot = ack_seq[3:0];
        hit  = tab[slot].st != FREE && tab[slot].frame.seq == ack_seq;
        if (!hit) begin
          ack_evt  = 1;
          ack_code = 8'h06;
        end else begin
          case (tab[slot].st)
            WAIT1, PEND, WAIT2: begin
              n_first++;
              if (READBACK_ON != 0) check_readback(tab[slot].frame);
              tab[slot].st = (tab[slot].st == WAIT2) ? ACKRS : FREE;
              tab[slot].armed = 0;
            end
            ACKRS:   tab[slot].st = FREE;
            GONE: begin
              ack_evt  = 1;
              ack_code = 8'h07;
            end
            default: ;
          endcase
        end
      end

      foreach (tab[i]) begin
        expire[i] = tab[i].armed &&
            (cycle == tab[i].t_last + longint'(cfg_deadline) + 1) &&
            (tab[i].st == WAIT1 || tab[i].st == WAIT2);
        if (expire[i]) begin
          tab[i].armed = 0;
          if (tab[i].st == WAIT1) tab[i].st = PEND;
          else begin
            tab[i].st = GONE;
            give_up   = 1;
          end
        end
      end

      // the oldest frame pending at the start of the cycle, unless its ack
      // came in this cycle
      start_rs = free && queue.size() == 0 && pick_valid && tab[pick_slot].st == PEND;
      if (start_rs) begin
        tab[pick_slot].st = WAIT2;
        tab[pick_slot].armed = 0;
      end

      // ---- the copy that ended arms its deadline --------------------------
      if (done) begin
        if ((!tx_resend && tab[tx_slot].st == WAIT1) || (tx_resend && tab[tx_slot].st == WAIT2)) begin
          tab[tx_slot].armed  = 1;
          tab[tx_slot].t_last = cycle;
        end
      end

      // ---- start ---------------------------------------------------------
      if (start_new || start_rs) begin
        src  = start_new ? queue[0] : pre[pick_slot].frame;
        sent = src;
        if (safe) begin
          sent.sp = lower(src.sp, fallback);
          sent.flags[FLG_SAFE] = 1;
        end
        if (start_rs) begin
          sent.flags[FLG_RESEND] = 1;
          n_resend++;
        end
        w0  = {sent.flags, sent.seq};
        w1  = sent.target;
        w2  = {16'h0, sent.sp};
        crc = ~crc_step(crc_step(crc_step(32'hFFFFFFFF, w0), w1), w2);
        for (int b = 0; b < 4; b++) begin
          bytes[b] = w0[8*b+:8];
          bytes[4+b] = w1[8*b+:8];
          bytes[8+b] = w2[8*b+:8];
          bytes[12+b] = crc[8*b+:8];
        end
        tx_slot   = src.seq[3:0];
        tx_resend = start_rs;
        if (start_new) begin
          void'(queue.pop_front());
          slot = src.seq[3:0];
          if (outstanding(tab[slot].st)) table_ovf = 1;
          tab[slot].st = WAIT1;
          tab[slot].armed = 0;
          tab[slot].frame = sent;
          next_slot = (slot + 1) % 16;
          hist[src.seq[9:0]] = sent.sp;
        end
      end

      // ---- link output ---------------------------------------------------
      if (start_new || start_rs) begin
        exp_tvalid = 1;
        byte_idx   = 0;
      end else if (exp_tvalid && tready) begin
        if (exp_tlast) exp_tvalid = 0;
        else byte_idx++;
      end
      exp_tdata = exp_tvalid ? bytes[byte_idx] : exp_tdata;
      exp_tlast = exp_tvalid && byte_idx == 15;

      // ---- safe lowering of held frames ----------------------------------
      if (safe) begin
        foreach (tab[i]) begin
          tab[i].frame.sp = lower(tab[i].frame.sp, fallback);
          tab[i].frame.flags[FLG_SAFE] = 1;
        end
        foreach (queue[i]) begin
          queue[i].sp = lower(queue[i].sp, fallback);
          queue[i].flags[FLG_SAFE] = 1;
        end
      end
      if (cfg_load) begin
        foreach (tab[i]) tab[i].frame.ref_ok = 0;
        foreach (queue[i]) queue[i].ref_ok = 0;
      end

      // ---- record arrival ------------------------------------------------
      commit_in = rec_valid && rec_flags[FLG_COMMIT];
      fb_in = fallback;
      drop = 0;
      if (rec_valid) begin
        rec_t r;
        r.seq = rec_seq;
        r.target = rec_target;
        r.flags = rec_flags & ~BOUND_BITS;
        r.flags[FLG_RESEND] = 0;
        r.sp = rec_sp;
        if (safe) begin
          r.sp = lower(rec_sp, fb_in);
          r.flags[FLG_SAFE] = 1;
        end
        r.ref_ok = (rx_count >= cfg_latency) && !cfg_load;
        if (queue.size() < 4) queue.push_back(r);
        else begin
          drop = 1;
          hist[rec_seq[9:0]] = r.sp;
        end
        newest = rec_seq;
        exp_seq_next = rec_seq + 16'd1;
      end
      if (cfg_load) rx_count = 0;
      else if (rec_valid && rx_count < 512) rx_count++;
      exp_commit_done = commit_in;
      if (cfg_load || commit_in) begin
        tol = shd_tol;
        count = shd_count;
        if (cfg_load) bad_run = 0;
      end

      // ---- events, an ack event first, a resend event waits for a free cycle
      if (ack_evt) evq.push_back('{ack_code, ack_seq});
      else if (rs_pending) begin
        evq.push_back('{8'h08, rs_seq});
        rs_pending = 0;
      end
      if (start_rs) begin
        rs_pending = 1;
        rs_seq = src.seq;
      end

      // ---- causes --------------------------------------------------------
      exp_cause_ack = give_up;
      exp_cause_ovf = drop || table_ovf;

      // ---- oldest pending frame for the next cycle ---------------------------
      new_pick = -1;
      for (int k = 0; k < 16; k++) begin
        if (new_pick < 0 && tab[(next_slot+k)%16].st == PEND) new_pick = (next_slot + k) % 16;
      end
      pick_valid = new_pick >= 0;
      pick_slot = (new_pick >= 0) ? new_pick : 0;

      // ---- readback input register ------------------------------------------
      ack_v = rb_valid && tready_vis;
      ack_seq = rb_seq;
      ack_meas = rb_meas;
    end
  end

  // ==========================================================================
  // Readback comparison at the ack's effect cycle
  // ==========================================================================
  task automatic check_readback(rec_t f);
    logic [15:0] ahead, ref_sp;
    int diff;
    if (count == 0 || !f.ref_ok) return;
    ahead = newest - f.seq;
    if (int'(ahead) + int'(cfg_latency) >= 1024) return;
    ref_sp = hist[(f.seq-cfg_latency)%1024];
    n_compared++;
    diff = int'(ack_meas) - int'(ref_sp);
    if (diff < 0) diff = -diff;
    if (diff > int'(tol)) begin
      bad_run++;
      if (bad_run >= count) begin
        tripq.push_back(cycle);
        bad_run = 0;
      end
    end else bad_run = 0;
  endtask

endmodule
