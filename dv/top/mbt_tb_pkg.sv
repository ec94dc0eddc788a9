// ============================================================================
// mbt_tb_pkg.sv : top-level agents, scoreboard and shared state
// ============================================================================

package mbt_tb_pkg;

  localparam int FRAME_BYTES = 16;
  localparam int FLG_SAFE = 2;
  localparam int FLG_RESEND = 5;
  localparam int LATENCY_BOUND = 192;
  localparam int MAX_MARKS = 64;
  localparam int ECG_MIN_WIDTH = 3;

  // --------------------------------------------------------------------------
  // Shared state
  // --------------------------------------------------------------------------
  class tb_state;
    static longint cycle = 0;
    static int errors = 0;
    static longint marks[MAX_MARKS];
    static longint safe_rises[$];
    static longint safe_falls[$];
    static int ecg_fd = 0;

    static function void fail(string msg);
      errors++;
      if (errors <= 40) $display("FAIL cycle %0d: %s", cycle, msg);
    endfunction

    // Marks go to the ECG trace, where the ECG check finds its time origin
    static function void set_mark(int id, longint at);
      if (id >= 0 && id < MAX_MARKS) marks[id] = at;
      ecg_put($sformatf("K %0d %0d", id, at));
    endfunction

    static function void ecg_put(string text);
      if (ecg_fd == 0) return;
      $fdisplay(ecg_fd, "%s", text);
      $fflush(ecg_fd);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // CRC-32 (reflected, zlib conventions)
  // --------------------------------------------------------------------------
  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] c;
    c = crc ^ {24'h0, data};
    for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
    return c;
  endfunction

  function automatic logic [31:0] crc32_words(logic [31:0] words[$], int count);
    logic [31:0] c = 32'hFFFFFFFF;
    for (int i = 0; i < count; i++)
      for (int b = 0; b < 4; b++) c = crc32_byte(c, words[i][8*b+:8]);
    return ~c;
  endfunction

  function automatic logic [31:0] crc32_frame(logic [7:0] bytes[FRAME_BYTES]);
    logic [31:0] c = 32'hFFFFFFFF;
    for (int i = 0; i < 12; i++) c = crc32_byte(c, bytes[i]);
    return ~c;
  endfunction

  // --------------------------------------------------------------------------
  // Behavioral DAS
  // --------------------------------------------------------------------------
  typedef struct {
    logic [31:0] data;
    bit          last;
    int          bubbles;       // idle cycles before this beat
    int          cal_last;      // marks whose distance is added to bubbles, -1 none
    int          cal_first;
    int          mark;          // mark set when this beat transfers, -1 none
    int          seq;           // sequence whose last sample this is, -1 none
    bit          halt;          // stop playing after this beat
    int          at_mark;       // first beat placed in cycle mark + offset, -1 none
    int          at_offset;
  } das_beat_t;

  class das_agent;
    virtual mbt_axis32_if vif;
    das_beat_t beats[$];
    bit halted = 0;
    logic [31:0] lfsr = 32'h1D872B41;
    longint last_sample_at[int];

    function new(virtual mbt_axis32_if vif);
      this.vif = vif;
    endfunction

    function int random_pct();
      lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
      return int'(lfsr[15:0] % 100);
    endfunction

    // Packet line: V ctrl arg idle bubble_pct seq mark [cal_last cal_first
    // [at_mark at_offset]], then words, then E. ctrl N normal, C corrupt CRC,
    // T cut to arg beats, L lengthen by arg beats, H halt after arg beats
    // without TLAST, B step angle back by arg. With the two calibration marks
    // the idle cycles are idle + (cycle of cal_first - cycle of cal_last).
    // With at_mark the first beat is offered in cycle at_mark + at_offset.
    function void load(string path);
      int fd, n, words_done;
      string line, kind;
      string ctrl;
      int arg, idle, pct, seq, mark, cal_last, cal_first, at_mark, at_offset;
      logic [31:0] words[$];
      logic [31:0] w;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_state::fail($sformatf("cannot open view file %s", path));
        return;
      end
      while ($fgets(line, fd)) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if (line[0] == "V") begin
          // The simulator's $sscanf does not count the fields it matched when
          // the line ends early, so each length is tried on its own.
          n = $sscanf(line, "V %s %d %d %d %d %d %d %d %d %d", ctrl, arg, idle, pct, seq, mark,
                      cal_last, cal_first, at_mark, at_offset);
          if (n != 10) begin
            at_mark   = -1;
            at_offset = 0;
            n = $sscanf(line, "V %s %d %d %d %d %d %d %d", ctrl, arg, idle, pct, seq, mark,
                        cal_last, cal_first);
          end
          if (n != 8 && n != 10) begin
            cal_last  = -1;
            cal_first = -1;
          end
          words.delete();
        end else if (line[0] == "E") begin
          emit(ctrl, arg, idle, pct, seq, mark, cal_last, cal_first, at_mark, at_offset, words);
        end else begin
          n = $sscanf(line, "%h", w);
          words.push_back(w);
        end
      end
      $fclose(fd);
    endfunction

    function void emit(string ctrl, int arg, int idle, int pct, int seq, int mark, int cal_last,
                       int cal_first, int at_mark, int at_offset, logic [31:0] words[$]);
      int count = words.size();
      int last_sample = count - 2;
      das_beat_t beat;
      if (ctrl == "C") words[count-1] ^= 32'h1;
      if (ctrl == "B") begin
        words[1] = (words[1] - arg) & 32'h000FFFFF;
        words[count-1] = crc32_words(words, count - 1);
      end
      if (ctrl == "T" || ctrl == "H") count = arg;
      if (ctrl == "L") begin
        for (int i = 0; i < arg; i++) words.push_back(32'hA5A50000 | i);
        count = words.size();
      end
      for (int i = 0; i < count; i++) begin
        beat.data = words[i];
        beat.last = (i == count - 1) && ctrl != "H";
        beat.bubbles = (i == 0) ? idle : 0;
        beat.cal_last = (i == 0) ? cal_last : -1;
        beat.cal_first = (i == 0) ? cal_first : -1;
        beat.at_mark = (i == 0) ? at_mark : -1;
        beat.at_offset = at_offset;
        if (i > 0 && pct > 0 && random_pct() < pct) beat.bubbles = 1;
        beat.mark = (i == count - 1) ? mark : -1;
        beat.seq = (i == last_sample && (ctrl == "N" || ctrl == "C" || ctrl == "B")) ? seq : -1;
        beat.halt = (i == count - 1) && ctrl == "H";
        beats.push_back(beat);
      end
    endfunction

    task automatic run();
      das_beat_t beat;
      vif.tvalid <= 0;
      vif.tlast <= 0;
      vif.tdata <= 0;
      forever begin
        @(posedge vif.clk);
        if (vif.tvalid && vif.tready) begin
          beat = beats.pop_front();
          if (beat.mark >= 0) tb_state::set_mark(beat.mark, tb_state::cycle);
          if (beat.seq >= 0) last_sample_at[beat.seq] = tb_state::cycle;
          if (beat.halt) halted = 1;
          vif.tvalid <= 0;
        end else if (vif.tvalid) begin
          continue;
        end
        if (halted || beats.size() == 0) continue;

        // Calibrated idle, taken when the beat is next to go
        if (beats[0].cal_first >= 0) begin
          if (tb_state::marks[beats[0].cal_last] < 0 || tb_state::marks[beats[0].cal_first] < 0)
            tb_state::fail($sformatf("idle calibration marks %0d and %0d not set",
                                     beats[0].cal_last, beats[0].cal_first));
          else beats[0].bubbles += int'(tb_state::marks[beats[0].cal_first] -
                                        tb_state::marks[beats[0].cal_last]);
          if (beats[0].bubbles < 0)
            tb_state::fail($sformatf("calibrated idle of %0d cycles", beats[0].bubbles));
          beats[0].cal_first = -1;
        end

        if (beats[0].bubbles > 0) begin
          beats[0].bubbles--;
          continue;
        end

        // Placed packet, driven at the edge before its cycle
        if (beats[0].at_mark >= 0) begin
          longint at;
          if (tb_state::marks[beats[0].at_mark] < 0) continue;
          at = tb_state::marks[beats[0].at_mark] + beats[0].at_offset;
          if (tb_state::cycle < at - 1) continue;
          if (tb_state::cycle > at - 1)
            tb_state::fail($sformatf("packet placed at mark %0d + %0d is %0d cycles late",
                                     beats[0].at_mark, beats[0].at_offset,
                                     tb_state::cycle + 1 - at));
          beats[0].at_mark = -1;
        end
        vif.tvalid <= 1;
        vif.tdata <= beats[0].data;
        vif.tlast <= beats[0].last;
      end
    endtask

    function void resume();
      halted = 0;
    endfunction

    function void drop_pending();
      beats.delete();
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Generator with first-order current lag
  // --------------------------------------------------------------------------
  typedef struct {
    longint at;
    logic [15:0] seq;
    int mark;
    bit zero;
  } ack_t;

  class gen_agent;
    virtual mbt_cmd_if cmd;
    virtual mbt_rb_if rb;
    logic [7:0] bytes[FRAME_BYTES];
    int count = 0;
    real current = 0.0;
    real commanded = 0.0;
    real lag_cycles = 2000.0;
    real scale = 1.0;
    int ack_delay = 40;
    int hold_low = 0;
    int hold_mark[$];
    int hold_offset[$];
    int hold_length[$];
    int ready_low_pct = 0;
    int action_seq[$];
    int action_delay[$];
    int also_seq[$];
    int also_delay[$];
    int also_ack[$];
    int ack_mark[int];
    bit ack_zero[int];
    int apply_after = 0;
    real applied[$];
    int acks_on = 1;
    ack_t pending[$];
    ack_t extra[$];
    longint ready_low_last = -1;
    int fd;
    logic [31:0] lfsr = 32'h6A09E667;

    function new(virtual mbt_cmd_if cmd, virtual mbt_rb_if rb, string path);
      this.cmd = cmd;
      this.rb = rb;
      fd = $fopen(path, "w");
    endfunction

    function bit ready_draw();
      lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
      return int'(lfsr[15:0] % 100) >= ready_low_pct;
    endfunction

    function void received();
      logic [15:0] seq = {bytes[1], bytes[0]};
      logic [15:0] flags = {bytes[3], bytes[2]};
      logic [15:0] setpoint = {bytes[9], bytes[8]};
      ack_t ack;
      int delay = ack_delay;

      // The tube follows a setpoint some frames after it was commanded
      applied.push_back(real'(setpoint));
      if (applied.size() > apply_after) commanded = applied.pop_front();
      $fdisplay(fd, "%0d %0d %0d %0d", tb_state::cycle, seq, setpoint, flags[FLG_RESEND]);
      if (!acks_on) return;

      // readback words for other sequence numbers, timed from this frame
      if (!flags[FLG_RESEND])
        foreach (also_seq[i])
          if (also_seq[i] == int'(seq)) begin
            ack.at = tb_state::cycle + also_delay[i] - 1;
            ack.seq = 16'(also_ack[i]);
            ack.mark = -1;
            ack.zero = ack_zero.exists(also_ack[i]);
            pending.push_back(ack);
          end

      foreach (action_seq[i])
        if (action_seq[i] == int'(seq)) begin
          delay = action_delay[i];
          action_seq.delete(i);
          action_delay.delete(i);
          break;
        end
      if (delay < 0) return;

      // The ack is taken on the port exactly delay cycles after the last byte
      ack.at = tb_state::cycle + (delay > 0 ? delay - 1 : 0);
      ack.seq = seq;
      ack.mark = ack_mark.exists(seq) ? ack_mark[seq] : -1;
      ack.zero = ack_zero.exists(seq);
      pending.push_back(ack);
    endfunction

    task automatic run();
      ack_t ack;
      cmd.tready <= 1;
      rb.tvalid <= 0;
      rb.tdata <= 0;
      rb.tuser <= 0;
      forever begin
        @(posedge cmd.clk);
        current += (commanded - current) / lag_cycles;

        // command bytes
        if (cmd.tvalid && cmd.tready) begin
          bytes[count] = cmd.tdata;
          count++;
          if (cmd.tlast || count == FRAME_BYTES) begin
            if (count == FRAME_BYTES && cmd.tlast) received();
            count = 0;
          end
        end
        // ready holds placed against a mark, in the order given
        if (hold_mark.size() > 0 && tb_state::marks[hold_mark[0]] >= 0 &&
            tb_state::cycle >= tb_state::marks[hold_mark[0]] + hold_offset[0]) begin
          if (tb_state::cycle > tb_state::marks[hold_mark[0]] + hold_offset[0])
            tb_state::fail($sformatf("ready hold at mark %0d + %0d is late", hold_mark[0],
                                     hold_offset[0]));
          hold_low = hold_length[0];
          void'(hold_mark.pop_front());
          void'(hold_offset.pop_front());
          void'(hold_length.pop_front());
        end
        if (hold_low > 0) hold_low--;
        if (hold_low > 0 || (ready_low_pct > 0 && !ready_draw())) begin
          cmd.tready <= 0;
          ready_low_last = tb_state::cycle + 1;
        end else begin
          cmd.tready <= 1;
        end

        // readback words, acks in time order
        if (rb.tvalid && rb.tready) begin
          rb.tvalid <= 0;
        end else if (rb.tvalid) begin
          continue;
        end
        if (extra.size() > 0) begin
          ack = extra.pop_front();
        end else begin
          pending.sort(a) with (a.at);
          if (pending.size() == 0 || pending[0].at > tb_state::cycle) continue;
          ack = pending.pop_front();
        end
        if (ack.mark >= 0) tb_state::set_mark(ack.mark, tb_state::cycle + 1);
        rb.tvalid <= 1;
        rb.tuser <= ack.seq;
        rb.tdata <= ack.zero ? 16'h0 : 16'(int'(current * scale + 0.5));
      end
    endtask

    // Acks of the next copies of a frame: -1 drops, else cycles after the last byte
    function void add_action(int seq, int delay);
      action_seq.push_back(seq);
      action_delay.push_back(delay);
    endfunction

    function void add_also(int seq, int delay, int ack_seq);
      also_seq.push_back(seq);
      also_delay.push_back(delay);
      also_ack.push_back(ack_seq);
    endfunction

    function void inject(logic [15:0] seq);
      ack_t ack;
      ack.at = 0;
      ack.seq = seq;
      ack.mark = -1;
      ack.zero = 0;
      extra.push_back(ack);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // ECG trigger
  // --------------------------------------------------------------------------
  // Pulses are driven synchronously, high in cycles first to last, so the
  // pin is high in cycle c when it is sampled high at the edge ending c.
  // A rhythm puts COUNT beats PERIOD cycles apart and applies the events
  // given before it: premature and late move one beat by ARG cycles, missed
  // drops a beat, extra adds a pulse ARG cycles after a beat (width ARG2 when
  // given), and rate sets the interval ending at that beat and every later
  // one to ARG.
  class ecg_agent;
    virtual mbt_ecg_if vif;
    longint first_high[$];
    longint last_high[$];
    int event_beat[$];
    string event_kind[$];
    int event_arg[$];
    int event_width[$];

    function new(virtual mbt_ecg_if vif);
      this.vif = vif;
    endfunction

    function void add_pulse(longint first, int width);
      int i = 0;
      if (width < ECG_MIN_WIDTH)
        tb_state::fail($sformatf("trigger pulse at %0d of %0d cycles", first, width));
      if (first <= tb_state::cycle + 1)
        tb_state::fail($sformatf("trigger pulse for cycle %0d asked in cycle %0d", first,
                                 tb_state::cycle));
      while (i < first_high.size() && first_high[i] < first) i++;
      if (i > 0 && last_high[i-1] + ECG_MIN_WIDTH >= first)
        tb_state::fail($sformatf("trigger pulse at %0d low for less than %0d cycles", first,
                                 ECG_MIN_WIDTH));
      if (i < first_high.size() && first + width - 1 + ECG_MIN_WIDTH >= first_high[i])
        tb_state::fail($sformatf("trigger pulse at %0d low for less than %0d cycles",
                                 first_high[i], ECG_MIN_WIDTH));
      first_high.insert(i, first);
      last_high.insert(i, first + width - 1);
    endfunction

    function void add_event(int beat, string kind, int arg, int width);
      event_beat.push_back(beat);
      event_kind.push_back(kind);
      event_arg.push_back(arg);
      event_width.push_back(width);
    endfunction

    function void rhythm(longint start, int period, int width, int count);
      longint nominal[$];
      longint at;
      bit skip[int];
      int interval = period;
      longint t = start;
      for (int beat = 0; beat < count; beat++) begin
        foreach (event_beat[e])
          if (event_beat[e] == beat && event_kind[e] == "rate") interval = event_arg[e];
        if (beat > 0) t += interval;
        nominal.push_back(t);
      end
      foreach (nominal[beat]) begin
        at = nominal[beat];
        foreach (event_beat[e]) begin
          if (event_beat[e] != beat) continue;
          case (event_kind[e])
            "premature": at -= event_arg[e];
            "late": at += event_arg[e];
            "missed": skip[beat] = 1;
            "extra", "rate": ;
            default: tb_state::fail($sformatf("unknown rhythm event %s", event_kind[e]));
          endcase
        end
        if (!skip.exists(beat)) add_pulse(at, width);
        foreach (event_beat[e])
          if (event_beat[e] == beat && event_kind[e] == "extra")
            add_pulse(nominal[beat] + event_arg[e], event_width[e] > 0 ? event_width[e] : width);
      end
      event_beat.delete();
      event_kind.delete();
      event_arg.delete();
      event_width.delete();
    endfunction

    task automatic run();
      longint next;
      vif.trigger <= 0;
      forever begin
        @(posedge vif.clk);
        next = tb_state::cycle + 1;
        while (last_high.size() > 0 && last_high[0] < next) begin
          void'(first_high.pop_front());
          void'(last_high.pop_front());
        end
        vif.trigger <= first_high.size() > 0 && first_high[0] <= next;
      end
    endtask
  endclass

  // --------------------------------------------------------------------------
  // APB requester
  // --------------------------------------------------------------------------
  class apb_agent;
    virtual mbt_apb_if vif;
    bit busy = 0;

    function new(virtual mbt_apb_if vif);
      this.vif = vif;
    endfunction

    task automatic idle();
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.paddr <= 0;
      vif.pwdata <= 0;
      vif.pstrb <= 0;
      vif.pprot <= 0;
    endtask

    // Setup phase is driven at the next edge, so a call made in the cycle
    // that reset ends puts the access in the first cycle after it.
    task automatic access(bit write, logic [15:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output bit err, input int limit = 4000);
      int waited = 0;
      // one access at a time when a second process shares the requester
      while (busy) @(posedge vif.clk);
      busy = 1;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? 4'hF : 4'h0;
      vif.pprot <= 0;
      @(posedge vif.clk);
      vif.penable <= 1;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.pready && waited < limit);
      if (!vif.pready) tb_state::fail($sformatf("APB access to %04h never completed", addr));
      rdata = vif.prdata;
      err = vif.pslverr;
      vif.psel <= 0;
      vif.penable <= 0;
      busy = 0;
    endtask
  endclass

  // --------------------------------------------------------------------------
  // Frame scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    logic [7:0] bytes[FRAME_BYTES];
    byte mode;                        // X exact, S by safe-state rules
  } expect_t;

  class scoreboard;
    virtual mbt_cmd_if cmd;
    das_agent das;
    gen_agent gen;
    expect_t expected[$];
    logic [7:0] bytes[FRAME_BYTES];
    logic [7:0] sent[int][FRAME_BYTES];
    longint sent_end[int];
    longint sent_safe_cycles[int];
    longint safe_cycles = 0;
    longint start_safe_cycles;
    longint first_at;
    int count = 0;
    int frames = 0;
    int resends = 0;
    int checked_exact = 0;
    int checked_rule = 0;
    int fallback = 0;
    int deadline = 0;
    bit rules_only = 0;
    bit strict = 0;
    bit start_safe;
    int latency_max = -1;
    int latency_min = 1 << 30;
    int first_mark[int];
    int latency_views = 0;
    int resend_mark[int];
    int fd;

    function new(virtual mbt_cmd_if cmd, das_agent das, gen_agent gen, string path);
      this.cmd = cmd;
      this.das = das;
      this.gen = gen;
      fd = $fopen(path, "w");
    endfunction

    function void load(string path);
      int fd_in, n;
      string line, hex, mode;
      expect_t e;
      logic [127:0] value;
      fd_in = $fopen(path, "r");
      if (fd_in == 0) begin
        tb_state::fail($sformatf("cannot open expected frames %s", path));
        return;
      end
      while ($fgets(line, fd_in)) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if (line[0] == "P") begin
          n = $sscanf(line, "P %d %d", fallback, deadline);
          continue;
        end
        n = $sscanf(line, "F %h %s", value, mode);
        for (int i = 0; i < FRAME_BYTES; i++) e.bytes[i] = value[127-8*i-:8];
        e.mode = mode.len() > 0 ? mode[0] : "X";
        expected.push_back(e);
      end
      $fclose(fd_in);
    endfunction

    function string hex_of(logic [7:0] b[FRAME_BYTES]);
      string s = "";
      for (int i = 0; i < FRAME_BYTES; i++) s = {s, $sformatf("%02x", b[i])};
      return s;
    endfunction

    function void check_crc();
      logic [31:0] crc = crc32_frame(bytes);
      logic [31:0] seen = {bytes[15], bytes[14], bytes[13], bytes[12]};
      if (crc != seen) tb_state::fail($sformatf("frame CRC %08h, expected %08h: %s", seen, crc, hex_of(bytes)));
    endfunction

    function void check_resend();
      logic [15:0] seq = {bytes[1], bytes[0]};
      logic [7:0] want[FRAME_BYTES];
      logic [15:0] flags, setpoint;
      resends++;
      if (!sent.exists(seq)) begin
        tb_state::fail($sformatf("resend of seq %0d that was never sent", seq));
        return;
      end
      want = sent[seq];
      flags = {want[3], want[2]} | 16'(1 << FLG_RESEND);
      setpoint = {want[9], want[8]};

      // The ack table lowers a frame for good in every safe cycle after its
      // first copy started, so a resend after a clear still carries it.
      if (start_safe || start_safe_cycles > sent_safe_cycles[seq]) begin
        flags |= 16'(1 << FLG_SAFE);
        if (setpoint > 16'(fallback)) setpoint = 16'(fallback);
      end
      {want[3], want[2]} = flags;
      {want[9], want[8]} = setpoint;
      for (int i = 0; i < 12; i++)
        if (bytes[i] != want[i]) begin
          tb_state::fail($sformatf("resend %s differs from %s", hex_of(bytes), hex_of(want)));
          break;
        end
      // expiry at last byte + D + 1, start a cycle later, first byte after that
      if (deadline > 0 && sent_end.exists(seq) && first_at < sent_end[seq] + deadline + 3)
        tb_state::fail($sformatf("seq %0d resent %0d cycles after its frame, deadline %0d", seq,
                                 first_at - sent_end[seq], deadline));
      // with the link ready, a resend waits at most for one frame already started
      if (deadline > 0 && sent_end.exists(seq) && gen.ready_low_last < sent_end[seq] &&
          first_at > sent_end[seq] + deadline + 3 + FRAME_BYTES)
        tb_state::fail($sformatf("seq %0d resent %0d cycles after its frame, deadline %0d", seq,
                                 first_at - sent_end[seq], deadline));
      $display("cycle %0d: resend of seq %0d, %0d cycles after its frame", first_at, seq,
               first_at - sent_end[seq]);
      if (resend_mark.exists(seq)) tb_state::set_mark(resend_mark[seq], tb_state::cycle);
    endfunction

    function void check_new();
      logic [15:0] seq = {bytes[1], bytes[0]};
      logic [15:0] flags = {bytes[3], bytes[2]};
      logic [15:0] setpoint = {bytes[9], bytes[8]};
      expect_t e;
      bit exact;
      frames++;
      if (expected.size() == 0) begin
        tb_state::fail($sformatf("unexpected frame %s", hex_of(bytes)));
        return;
      end
      while (expected.size() > 0 && expected[0].mode == "D" && {expected[0].bytes[1], expected[0].bytes[0]} != seq)
        void'(expected.pop_front());
      if (expected.size() == 0) begin
        tb_state::fail($sformatf("unexpected frame %s", hex_of(bytes)));
        return;
      end
      e = expected.pop_front();
      if (first_mark.exists(seq)) tb_state::set_mark(first_mark[seq], first_at);
      if (start_safe && !strict) rules_only = 1;
      exact = e.mode == "X" && (strict || !rules_only);
      if (e.mode == "R" && (!flags[FLG_SAFE] || setpoint > 16'(fallback)))
        tb_state::fail($sformatf("frame %s not reduced to the fallback %0d", hex_of(bytes), fallback));
      if (exact) begin
        checked_exact++;
        for (int i = 0; i < FRAME_BYTES; i++)
          if (bytes[i] != e.bytes[i]) begin
            tb_state::fail($sformatf("frame %s, expected %s", hex_of(bytes), hex_of(e.bytes)));
            break;
          end
      end else begin
        checked_rule++;
        for (int i = 0; i < 8; i++)
          if (i != 2 && i != 3 && bytes[i] != e.bytes[i]) begin
            tb_state::fail($sformatf("frame %s, expected seq and target of %s", hex_of(bytes),
                                     hex_of(e.bytes)));
            break;
          end
        if (start_safe && (!flags[FLG_SAFE] || setpoint > 16'(fallback)))
          tb_state::fail($sformatf("frame %s started in safe state above fallback %0d or unflagged",
                                   hex_of(bytes), fallback));
      end
      if (das.last_sample_at.exists(seq)) begin
        longint since = das.last_sample_at[seq];
        int latency = int'(first_at - since);
        das.last_sample_at.delete(seq);
        if (gen.ready_low_last < since) begin
          latency_views++;
          if (latency > latency_max) latency_max = latency;
          if (latency < latency_min) latency_min = latency;
          if (latency > LATENCY_BOUND)
            tb_state::fail($sformatf("seq %0d latency %0d cycles, bound %0d", seq, latency, LATENCY_BOUND));
        end
      end
      sent[seq] = bytes;
      sent_safe_cycles[seq] = start_safe_cycles;
    endfunction

    // A frame is formed in the cycle before its first byte is offered, so the
    // safe state of that cycle decides its setpoint.
    bit offered = 0;
    bit safe_before = 1;

    task automatic run();
      forever begin
        @(posedge cmd.clk);
        if (count == 0 && cmd.tvalid && !offered) begin
          offered = 1;
          start_safe = safe_before;
          start_safe_cycles = safe_cycles;
        end
        safe_before = cmd.safe;
        if (cmd.safe === 1'b1) safe_cycles++;
        if (!(cmd.tvalid && cmd.tready)) continue;
        if (count == 0) first_at = tb_state::cycle;
        bytes[count] = cmd.tdata;
        count++;
        if (cmd.tlast != (count == FRAME_BYTES)) begin
          tb_state::fail($sformatf("TLAST on byte %0d of a frame", count));
          count = 0;
          continue;
        end
        if (count < FRAME_BYTES) continue;
        count = 0;
        offered = 0;
        check_crc();
        $fdisplay(fd, "%0d %s %0d", first_at, hex_of(bytes), start_safe);
        if (bytes[2][FLG_RESEND]) check_resend();
        else check_new();
        sent_end[{bytes[1], bytes[0]}] = tb_state::cycle;
      end
    endtask

    function void finish();
      while (expected.size() > 0 && expected[0].mode == "D") void'(expected.pop_front());
      if (expected.size() != 0)
        tb_state::fail($sformatf("%0d expected frames never came, next %s", expected.size(),
                                 hex_of(expected[0].bytes)));
      $display("frames %0d new, %0d resent, %0d exact, %0d by rule", frames, resends,
               checked_exact, checked_rule);
      if (latency_views > 0)
        $display("latency max %0d cycles over %0d views", latency_max, latency_views);
      else
        $display("latency max none measured");
      $fclose(fd);
    endfunction
  endclass

endpackage
