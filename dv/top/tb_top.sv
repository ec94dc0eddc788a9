// ============================================================================
// tb_top.sv : top-level testbench of mbt_top
// ============================================================================

module tb_top #(
    parameter ORGAN_WINDOW_ON   = 1,
    parameter ZREF_ON           = 1,
    parameter OPPOSITE_ON       = 1,
    parameter BEAM_HARDENING_ON = 1,
    parameter READBACK_ON       = 1,
    parameter ECG_ON            = 1
);
  timeunit 1ns; timeprecision 1ps;

  import mbt_tb_pkg::*;
  import mbt_tb_stats_pkg::*;

  // The reset synchronizer releases the logic on the second edge after rst_n
  // rises, so the ports are ready from the second cycle on.
  localparam int READY_GRACE = 2;

  localparam logic [15:0] REG_CMD        = 16'h0004;
  localparam logic [15:0] REG_STATUS     = 16'h0008;
  localparam logic [15:0] REG_INT_STATUS = 16'h0010;
  localparam logic [15:0] REG_EVT_STATUS = 16'h0040;
  localparam logic [15:0] REG_EVT_HEAD   = 16'h0044;
  localparam logic [15:0] REG_EVT_DATA   = 16'h0048;
  localparam logic [15:0] REG_EVT_DROPS  = 16'h004C;
  localparam logic [31:0] CMD_SAFE_CLEAR = 32'h0000_0020;
  localparam int          DRAIN_LIMIT    = 64;

  logic clk = 0;
  logic rst_n = 1;
  bit   reset_seen = 0;
  always #1.5 clk = ~clk;

  mbt_axis32_if das_bus (clk);
  mbt_rb_if     rb_bus (clk);
  mbt_cmd_if    cmd_bus (clk);
  mbt_apb_if    apb_bus (clk);
  mbt_ecg_if    ecg_bus (clk);

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  mbt_top #(
      .ORGAN_WINDOW_ON  (ORGAN_WINDOW_ON),
      .ZREF_ON          (ZREF_ON),
      .OPPOSITE_ON      (OPPOSITE_ON),
      .BEAM_HARDENING_ON(BEAM_HARDENING_ON),
      .READBACK_ON      (READBACK_ON),
      .ECG_ON           (ECG_ON)
  ) dut (
      .mbt_clk        (clk),
      .mbt_rst_n      (rst_n),
      .mbt_das_tvalid (das_bus.tvalid),
      .mbt_das_tready (das_bus.tready),
      .mbt_das_tdata  (das_bus.tdata),
      .mbt_das_tlast  (das_bus.tlast),
      .mbt_rb_tvalid  (rb_bus.tvalid),
      .mbt_rb_tready  (rb_bus.tready),
      .mbt_rb_tdata   (rb_bus.tdata),
      .mbt_rb_tuser   (rb_bus.tuser),
      .mbt_psel       (apb_bus.psel),
      .mbt_penable    (apb_bus.penable),
      .mbt_pwrite     (apb_bus.pwrite),
      .mbt_paddr      (apb_bus.paddr),
      .mbt_pwdata     (apb_bus.pwdata),
      .mbt_pstrb      (apb_bus.pstrb),
      .mbt_pprot      (apb_bus.pprot),
      .mbt_prdata     (apb_bus.prdata),
      .mbt_pready     (apb_bus.pready),
      .mbt_pslverr    (apb_bus.pslverr),
      .mbt_cmd_tvalid (cmd_bus.tvalid),
      .mbt_cmd_tready (cmd_bus.tready),
      .mbt_cmd_tdata  (cmd_bus.tdata),
      .mbt_cmd_tlast  (cmd_bus.tlast),
      .mbt_irq        (cmd_bus.irq),
      .mbt_safe_state (cmd_bus.safe),
      .mbt_ecg_trigger(ecg_bus.trigger)
  );

  tb_stats_monitor stats_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .das_tvalid(das_bus.tvalid),
      .das_tready(das_bus.tready),
      .das_tlast (das_bus.tlast),
      .rb_tvalid (rb_bus.tvalid),
      .rb_tready (rb_bus.tready),
      .rb_tdata  (rb_bus.tdata),
      .rb_tuser  (rb_bus.tuser),
      .cmd_tvalid(cmd_bus.tvalid),
      .cmd_tready(cmd_bus.tready),
      .cmd_tdata (cmd_bus.tdata),
      .safe      (cmd_bus.safe),
      .irq       (cmd_bus.irq),
      .psel      (apb_bus.psel),
      .penable   (apb_bus.penable),
      .pwrite    (apb_bus.pwrite),
      .paddr     (apb_bus.paddr),
      .pwdata    (apb_bus.pwdata),
      .prdata    (apb_bus.prdata),
      .pready    (apb_bus.pready),
      .pslverr   (apb_bus.pslverr)
  );

  // --------------------------------------------------------------------------
  // Cycle count, safe-state edges, port rules
  // --------------------------------------------------------------------------
  // The count moves on the falling edge, so every process woken by the rising
  // edge reads the same value.
  always @(negedge clk) tb_state::cycle <= tb_state::cycle + 1;

  logic safe_q = 1;
  longint cycles_out_of_reset = 0;

  always @(posedge clk) begin
    if (cmd_bus.safe === 1'b1 && safe_q !== 1'b1) tb_state::safe_rises.push_back(tb_state::cycle);
    if (cmd_bus.safe === 1'b0 && safe_q === 1'b1) tb_state::safe_falls.push_back(tb_state::cycle);
    safe_q <= cmd_bus.safe;
    if (!rst_n) cycles_out_of_reset <= 0;
    else cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  property ready_outside_reset;
    @(posedge clk) reset_seen && rst_n && cycles_out_of_reset >= READY_GRACE |->
        das_bus.tready && rb_bus.tready;
  endproperty
  a_streams_ready :
  assert property (ready_outside_reset)
  else
    tb_state::fail($sformatf("TREADY low outside reset, preview %b readback %b, %0d cycles after rst_n rose",
                             das_bus.tready, rb_bus.tready, cycles_out_of_reset));

  property quiet_in_reset;
    @(posedge clk) reset_seen && (!rst_n || cycles_out_of_reset < READY_GRACE) |->
        !das_bus.tready && !rb_bus.tready && !apb_bus.pready &&
        !cmd_bus.tvalid && cmd_bus.safe;
  endproperty
  a_reset_quiet :
  assert property (quiet_in_reset)
  else tb_state::fail("port active or safe_state low during reset");

  property no_x_outside_reset;
    @(posedge clk) reset_seen && rst_n && cycles_out_of_reset >= READY_GRACE |->
        !$isunknown({das_bus.tready, rb_bus.tready, apb_bus.pready, cmd_bus.tvalid,
                     cmd_bus.safe, cmd_bus.irq});
  endproperty
  a_known :
  assert property (no_x_outside_reset)
  else tb_state::fail("control output unknown");

  property cmd_stable;
    @(posedge clk) disable iff (!rst_n)
        cmd_bus.tvalid && !cmd_bus.tready |=> cmd_bus.tvalid && $stable(cmd_bus.tdata) &&
        $stable(cmd_bus.tlast);
  endproperty
  a_cmd_stable :
  assert property (cmd_stable)
  else tb_state::fail("command byte changed while stalled");

  // --------------------------------------------------------------------------
  // APB and safe-state trace
  // --------------------------------------------------------------------------
  // Every transfer with its decision cycle, every change of safe_state and
  // every reset, for the event-log check after the run. Lines are flushed
  // as written, so a run that stops on an error leaves its trace.
  int trace_fd = 0;
  logic trace_safe_q = 1'b1;

  function automatic void trace_put(string text);
    if (trace_fd == 0) return;
    $fdisplay(trace_fd, "%s", text);
    $fflush(trace_fd);
  endfunction

  always @(posedge clk) begin
    if (rst_n && apb_bus.psel && apb_bus.penable && apb_bus.pready)
      trace_put($sformatf("A %0d %0d %04h %08h %0d", tb_state::cycle - 1, apb_bus.pwrite,
                          apb_bus.paddr, apb_bus.pwrite ? apb_bus.pwdata : apb_bus.prdata,
                          apb_bus.pslverr));
    if (rst_n && cmd_bus.safe !== trace_safe_q)
      trace_put($sformatf("S %0d %0d", tb_state::cycle, cmd_bus.safe));
    trace_safe_q <= rst_n ? cmd_bus.safe : 1'b1;
  end

  always @(posedge rst_n) trace_put($sformatf("X %0d", tb_state::cycle));

  // --------------------------------------------------------------------------
  // ECG trace
  // --------------------------------------------------------------------------
  // Trigger pulses at the pin, the TLAST beat of every packet, marks and
  // reset releases, for the ECG check after the run.
  logic trigger_q = 1'b0;
  longint trigger_rise = 0;

  always @(posedge clk) begin
    if (ecg_bus.trigger === 1'b1 && trigger_q !== 1'b1) trigger_rise = tb_state::cycle;
    if (ecg_bus.trigger !== 1'b1 && trigger_q === 1'b1)
      tb_state::ecg_put($sformatf("P %0d %0d", trigger_rise, tb_state::cycle - 1));
    trigger_q <= ecg_bus.trigger;
    if (rst_n && das_bus.tvalid && das_bus.tready && das_bus.tlast)
      tb_state::ecg_put($sformatf("L %0d", tb_state::cycle));
  end

  always @(posedge rst_n) tb_state::ecg_put($sformatf("X %0d", tb_state::cycle));

  // --------------------------------------------------------------------------
  // Agents
  // --------------------------------------------------------------------------
  das_agent das;
  gen_agent gen;
  apb_agent apb;
  ecg_agent ecg;
  scoreboard board;
  stats_reader stats;
  string case_dir;
  longint limit = 2_000_000;

  always @(posedge clk) begin
    if (tb_state::cycle > limit) begin
      $display("FAIL watchdog: no end after %0d cycles", limit);
      $fatal(1, "hung test");
    end
  end

  // --------------------------------------------------------------------------
  // Case script
  // --------------------------------------------------------------------------
  task automatic apply_reset(int cycles, bit probe, logic [15:0] addr, logic [31:0] value,
                             logic [31:0] mask, int delay);
    logic [31:0] rdata;
    bit err;
    @(posedge clk);
    rst_n <= 0;
    repeat (cycles) @(posedge clk);
    board.count = 0;
    board.offered = 0;
    gen.count = 0;
    gen.pending.delete();
    board.sent.delete();
    board.sent_end.delete();
    board.sent_safe_cycles.delete();
    das.last_sample_at.delete();
    rst_n <= 1;
    if (probe) begin
      gen.inject(16'hFFFF);
      repeat (delay) @(posedge clk);
      apb.access(0, addr, 0, rdata, err);
      if (err || ((rdata ^ value) & mask) != 0)
        tb_state::fail($sformatf("first read after reset of %04h gave %08h err %0d, expected %08h",
                                 addr, rdata, err, value));
    end
  endtask

  // A read that runs beside the script, for an access that reset cuts
  task automatic fork_read(logic [15:0] addr, logic [31:0] value, logic [31:0] mask);
    fork
      begin
        logic [31:0] rdata;
        bit err;
        apb.access(0, addr, 0, rdata, err, 100000);
        if (err || ((rdata ^ value) & mask) != 0)
          tb_state::fail($sformatf("read of %04h across reset gave %08h err %0d, expected %08h",
                                   addr, rdata, err, value));
      end
    join_none
  endtask

  task automatic wait_until_frames(int count, int cycles);
    int waited = 0;
    while (board.frames < count && waited < cycles) begin
      @(posedge clk);
      waited++;
    end
    if (board.frames < count)
      tb_state::fail($sformatf("%0d frames after %0d cycles, waited for %0d", board.frames,
                               cycles, count));
  endtask

  // Rises from mark SINCE on count, or from MARK when SINCE is -1. A
  // negative offset places the detection before MARK.
  task automatic check_rise(int mark, int offset, int bound, int since = -1);
    longint from = tb_state::marks[mark] + offset;
    longint first = (since >= 0) ? tb_state::marks[since] : tb_state::marks[mark];
    bit found = 0;
    if (tb_state::marks[mark] < 0 || (since >= 0 && tb_state::marks[since] < 0)) begin
      tb_state::fail($sformatf("mark %0d or %0d never set", mark, since));
      return;
    end
    foreach (tb_state::safe_rises[i]) begin
      longint r = tb_state::safe_rises[i];
      if (r < first) continue;
      if (r < from)
        tb_state::fail($sformatf("safe_state rose at %0d, %0d cycles after mark %0d, detection at + %0d",
                                 r, r - tb_state::marks[mark], mark, offset));
      else if (r > from + bound)
        tb_state::fail($sformatf("safe_state rose at %0d, %0d cycles after mark %0d + %0d (bound %0d)",
                                 r, r - from, mark, offset, bound));
      else
        $display("safe_state rose %0d cycles after mark %0d + %0d", r - from, mark, offset);
      found = 1;
      break;
    end
    if (!found) tb_state::fail($sformatf("safe_state did not rise after mark %0d", mark));
  endtask

  // A rise (VALUE 1) or fall (VALUE 0) of safe_state must come in cycle
  // mark + offset.
  task automatic check_edge(int mark, int offset, int value);
    longint at = tb_state::marks[mark] + offset;
    longint nearest = -1;
    if (tb_state::marks[mark] < 0) begin
      tb_state::fail($sformatf("mark %0d never set", mark));
      return;
    end
    if (value != 0) begin
      foreach (tb_state::safe_rises[i]) begin
        if (tb_state::safe_rises[i] == at) return;
        if (nearest < 0 || (tb_state::safe_rises[i] - at) ** 2 < (nearest - at) ** 2)
          nearest = tb_state::safe_rises[i];
      end
    end else begin
      foreach (tb_state::safe_falls[i]) begin
        if (tb_state::safe_falls[i] == at) return;
        if (nearest < 0 || (tb_state::safe_falls[i] - at) ** 2 < (nearest - at) ** 2)
          nearest = tb_state::safe_falls[i];
      end
    end
    tb_state::fail($sformatf("safe_state %s expected at mark %0d + %0d, nearest at + %0d",
                             value != 0 ? "rise" : "fall", mark, offset,
                             nearest - tb_state::marks[mark]));
  endtask

  // Waits for the cycle mark + offset, which must still lie ahead.
  task automatic wait_mark_offset(int mark, int offset, string what);
    while (tb_state::marks[mark] < 0) @(posedge clk);
    if (tb_state::cycle > tb_state::marks[mark] + offset)
      tb_state::fail($sformatf("%s at mark %0d + %0d is %0d cycles late", what, mark, offset,
                               tb_state::cycle - tb_state::marks[mark] - offset));
    while (tb_state::cycle < tb_state::marks[mark] + offset) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Event log
  // --------------------------------------------------------------------------
  // One pop as software does it, EVT_DATA only after a valid EVT_HEAD
  task automatic pop_event(output bit popped);
    logic [31:0] head, data;
    bit err;
    apb.access(0, REG_EVT_HEAD, 0, head, err);
    popped = !err && head[31];
    if (popped) apb.access(0, REG_EVT_DATA, 0, data, err);
  endtask

  task automatic drain_events();
    bit popped;
    int count = 0;
    do begin
      pop_event(popped);
      if (popped) count++;
    end while (popped && count <= DRAIN_LIMIT);
    if (popped) tb_state::fail($sformatf("event FIFO not empty after %0d pops", count));
  endtask

  // Clears back to back, CLEARS of them between two looks at the FIFO
  // count, until mark + offset. Every look pops one event, and more while
  // the count is above BACKLOG, so the FIFO never fills and a drop can only
  // come from a source queue.
  task automatic clear_storm(int mark, int offset, int clears, int backlog);
    logic [31:0] rdata, count;
    bit err, popped;
    while (tb_state::marks[mark] < 0) @(posedge clk);
    while (tb_state::cycle < tb_state::marks[mark] + offset) begin
      repeat (clears) begin
        apb.access(1, REG_CMD, CMD_SAFE_CLEAR, rdata, err);
        if (err) tb_state::fail("SAFE_CLEAR refused");
      end
      apb.access(0, REG_EVT_STATUS, 0, count, err);
      for (int i = 0; i < int'(count[5:0]) && (i == 0 || int'(count[5:0]) - i > backlog); i++)
        pop_event(popped);
    end
  endtask

  // The log drained, then the registers it must agree with
  task automatic quiet_check();
    logic [15:0] reads[5] = '{REG_EVT_STATUS, REG_EVT_DROPS, REG_INT_STATUS, REG_STATUS,
                              REG_EVT_HEAD};
    logic [31:0] rdata;
    bit err;
    trace_put($sformatf("M %0d quiet", tb_state::cycle));
    drain_events();
    foreach (reads[i]) apb.access(0, reads[i], 0, rdata, err);

    // the trace line of the last read is written at the edge that ends it
    @(posedge clk);
    trace_put($sformatf("M %0d quiet_end", tb_state::cycle));
  endtask

  task automatic run_script(string path);
    int fd, n, a, b, c, d;
    string line, cmd, text;
    logic [31:0] rdata, value, mask, wdata;
    logic [15:0] addr;
    bit err, popped;
    int want_err;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_state::fail($sformatf("cannot open script %s", path));
      return;
    end
    while ($fgets(line, fd)) begin
      cmd = "";
      n = $sscanf(line, "%s", cmd);
      if (n < 1 || cmd.len() == 0 || cmd[0] == "#") continue;
      if (cmd == "timeout") begin
        n = $sscanf(line, "%s %d", cmd, a);
        limit = tb_state::cycle + a;
      end else if (cmd == "das_load") begin
        n = $sscanf(line, "%s %s", cmd, text);
        das.load({case_dir, "/", text});
      end else if (cmd == "das_resume") begin
        das.resume();
      end else if (cmd == "das_drop") begin
        das.drop_pending();
      end else if (cmd == "wait_das") begin
        do @(posedge clk); while (das.beats.size() != 0 && !das.halted);
        @(posedge clk);
      end else if (cmd == "wait_cycles") begin
        n = $sscanf(line, "%s %d", cmd, a);
        repeat (a) @(posedge clk);
      end else if (cmd == "wait_frames") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        wait_until_frames(a, n > 2 ? b : 200000);
      end else if (cmd == "wait_mark") begin
        n = $sscanf(line, "%s %d", cmd, a);
        while (tb_state::marks[a] < 0) @(posedge clk);
      end else if (cmd == "expect") begin
        n = $sscanf(line, "%s %s", cmd, text);
        board.load({case_dir, "/", text});
      end else if (cmd == "apb_write") begin
        want_err = 0;
        c = -1;
        n = $sscanf(line, "%s %h %h %d %d", cmd, addr, wdata, want_err, c);
        apb.access(1, addr, wdata, rdata, err);
        if (c >= 0) tb_state::set_mark(c, tb_state::cycle);
        if (want_err >= 0 && err != want_err[0])
          tb_state::fail($sformatf("write %04h <= %08h: PSLVERR %0d, expected %0d", addr, wdata, err,
                                   want_err));
      end else if (cmd == "apb_write_at") begin
        // the access starts in the cycle mark + offset, its setup phase
        // follows and it is decided in mark + offset + 2
        n = $sscanf(line, "%s %d %d %h %h %d %d", cmd, a, b, addr, wdata, c, want_err);
        if (n != 7) begin
          want_err = 0;
          n = $sscanf(line, "%s %d %d %h %h %d", cmd, a, b, addr, wdata, c);
        end
        wait_mark_offset(a, b, "write");
        if (n > 5 && c >= 0) tb_state::set_mark(c, tb_state::cycle);
        apb.access(1, addr, wdata, rdata, err);
        if (err != want_err[0])
          tb_state::fail($sformatf("write %04h <= %08h at mark %0d + %0d: PSLVERR %0d, expected %0d",
                                   addr, wdata, a, b, err, want_err));
      end else if (cmd == "gen_hold_at") begin
        n = $sscanf(line, "%s %d %d %d", cmd, a, b, c);
        gen.hold_mark.push_back(a);
        gen.hold_offset.push_back(b);
        gen.hold_length.push_back(c);
      end else if (cmd == "apb_read") begin
        want_err = 0;
        n = $sscanf(line, "%s %h %h %h %d", cmd, addr, value, mask, want_err);
        apb.access(0, addr, 0, rdata, err);
        if (want_err >= 0 && err != want_err[0])
          tb_state::fail($sformatf("read %04h: PSLVERR %0d, expected %0d", addr, err, want_err));
        if (((rdata ^ value) & mask) != 0)
          tb_state::fail($sformatf("read %04h gave %08h, expected %08h under mask %08h", addr, rdata,
                                   value, mask));
      end else if (cmd == "apb_fork_read") begin
        n = $sscanf(line, "%s %h %h %h", cmd, addr, value, mask);
        fork_read(addr, value, mask);
      end else if (cmd == "apb_poll") begin
        n = $sscanf(line, "%s %h %h %h %d", cmd, addr, value, mask, a);
        b = 0;
        do begin
          apb.access(0, addr, 0, rdata, err);
          b++;
        end while (((rdata ^ value) & mask) != 0 && b < a);
        if (((rdata ^ value) & mask) != 0)
          tb_state::fail($sformatf("poll %04h ended at %08h, expected %08h under mask %08h", addr,
                                   rdata, value, mask));
      end else if (cmd == "reset") begin
        a = 0;
        d = 0;
        n = $sscanf(line, "%s %d %h %h %h %d", cmd, a, addr, value, mask, d);
        apply_reset(a, n >= 5, addr, value, mask, d);
      end else if (cmd == "check_safe") begin
        n = $sscanf(line, "%s %d", cmd, a);
        if (cmd_bus.safe !== a[0]) tb_state::fail($sformatf("safe_state %b, expected %0d", cmd_bus.safe, a));
      end else if (cmd == "check_irq") begin
        n = $sscanf(line, "%s %d", cmd, a);
        if (cmd_bus.irq !== a[0]) tb_state::fail($sformatf("irq %b, expected %0d", cmd_bus.irq, a));
      end else if (cmd == "check_safe_rise") begin
        n = $sscanf(line, "%s %d %d %d %d", cmd, a, b, c, d);
        check_rise(a, b, c, n > 4 ? d : -1);
      end else if (cmd == "check_safe_rise_lat") begin
        n = $sscanf(line, "%s %d %d %d", cmd, a, b, c);
        check_rise(a, board.latency_min + b, c);
      end else if (cmd == "check_safe_at") begin
        n = $sscanf(line, "%s %d %d %d", cmd, a, b, c);
        check_edge(a, b, c);
      end else if (cmd == "sb_strict") begin
        board.strict = 1;
      end else if (cmd == "sb_mark_first") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        board.first_mark[a] = b;
      end else if (cmd == "gen_delay") begin
        n = $sscanf(line, "%s %d", cmd, gen.ack_delay);
      end else if (cmd == "gen_drop") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        repeat (b) gen.add_action(a, -1);
      end else if (cmd == "gen_copy") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        gen.add_action(a, b);
      end else if (cmd == "gen_also") begin
        n = $sscanf(line, "%s %d %d %d", cmd, a, b, c);
        gen.add_also(a, b, c);
      end else if (cmd == "gen_apply") begin
        n = $sscanf(line, "%s %d", cmd, gen.apply_after);
      end else if (cmd == "gen_mark_ack") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        gen.ack_mark[a] = b;
      end else if (cmd == "gen_zero") begin
        n = $sscanf(line, "%s %d", cmd, a);
        gen.ack_zero[a] = 1;
      end else if (cmd == "gen_hold") begin
        n = $sscanf(line, "%s %d", cmd, gen.hold_low);
      end else if (cmd == "gen_ready_pct") begin
        n = $sscanf(line, "%s %d", cmd, gen.ready_low_pct);
      end else if (cmd == "gen_lag") begin
        n = $sscanf(line, "%s %d", cmd, a);
        gen.lag_cycles = real'(a > 0 ? a : 1);
      end else if (cmd == "gen_scale") begin
        n = $sscanf(line, "%s %d", cmd, a);
        gen.scale = real'(a) / 100.0;
      end else if (cmd == "gen_acks") begin
        n = $sscanf(line, "%s %d", cmd, gen.acks_on);
      end else if (cmd == "gen_inject") begin
        n = $sscanf(line, "%s %d", cmd, a);
        gen.inject(16'(a));
      end else if (cmd == "sb_rules") begin
        board.rules_only = 1;
      end else if (cmd == "sb_exact") begin
        board.rules_only = 0;
      end else if (cmd == "sb_mark_resend") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        board.resend_mark[a] = b;
      end else if (cmd == "evt_pop_at") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        wait_mark_offset(a, b, "pop");
        pop_event(popped);
      end else if (cmd == "evt_storm") begin
        n = $sscanf(line, "%s %d %d %d %d", cmd, a, b, c, d);
        clear_storm(a, b, c, d);
      end else if (cmd == "evt_quiet") begin
        quiet_check();
      end else if (cmd == "ecg_pulse") begin
        n = $sscanf(line, "%s %d %d %d", cmd, a, b, c);
        while (tb_state::marks[a] < 0) @(posedge clk);
        ecg.add_pulse(tb_state::marks[a] + b, c);
      end else if (cmd == "ecg_event") begin
        d = 0;
        n = $sscanf(line, "%s %d %s %d %d", cmd, a, text, b, d);
        ecg.add_event(a, text, b, d);
      end else if (cmd == "ecg_rhythm") begin
        n = $sscanf(line, "%s %d %d %d %d %d", cmd, a, b, c, d, want_err);
        while (tb_state::marks[a] < 0) @(posedge clk);
        ecg.rhythm(tb_state::marks[a] + b, c, d, want_err);
      end else if (cmd == "wait_at") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        wait_mark_offset(a, b, "wait");
      end else if (cmd == "evt_drain") begin
        drain_events();
      end else if (cmd == "mark") begin
        n = $sscanf(line, "%s %d", cmd, a);
        tb_state::set_mark(a, tb_state::cycle);
      end else if (cmd == "note") begin
        $display("%s", line.substr(5, line.len() - 2));
      end else if (cmd.len() > 5 && cmd.substr(0, 4) == "stat_") begin
        stats.command(line);
      end else if (cmd == "end") begin
        break;
      end else begin
        tb_state::fail($sformatf("unknown script command %s", cmd));
      end
    end
    $fclose(fd);
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    trace_fd = $fopen({case_dir, "/apb_trace.txt"}, "w");
    tb_state::ecg_fd = $fopen({case_dir, "/ecg_trace.txt"}, "w");
    for (int i = 0; i < MAX_MARKS; i++) tb_state::marks[i] = -1;
    das = new(das_bus);
    gen = new(cmd_bus, rb_bus, {case_dir, "/generator.txt"});
    apb = new(apb_bus);
    ecg = new(ecg_bus);
    board = new(cmd_bus, das, gen, {case_dir, "/frames.txt"});
    stats = new(apb, gen);
    $display("build ORGAN_WINDOW_ON=%0d ZREF_ON=%0d OPPOSITE_ON=%0d BEAM_HARDENING_ON=%0d READBACK_ON=%0d ECG_ON=%0d",
             ORGAN_WINDOW_ON, ZREF_ON, OPPOSITE_ON, BEAM_HARDENING_ON, READBACK_ON, ECG_ON);
    apb.idle();

    // Reset is asserted from the start. Flops whose reset input starts low
    // see no edge and are cleared only by the first clock, so the port rules
    // and the bound checkers are checked from the second clock on. Silicon
    // holds those flops in reset at once, which simulation cannot show.
    $assertoff;
    rst_n = 0;
    @(posedge clk);
    @(negedge clk);
    $asserton;
    reset_seen = 1;
    fork
      das.run();
      gen.run();
      ecg.run();
      board.run();
      stats.poll();
    join_none
    run_script({case_dir, "/script.txt"});
    board.finish();
    foreach (tb_state::safe_rises[i]) $display("safe_state rose in cycle %0d", tb_state::safe_rises[i]);
    $fclose(gen.fd);
    $fclose(trace_fd);
    trace_fd = 0;
    tb_state::ecg_put($sformatf("E %0d", tb_state::cycle));
    $fclose(tb_state::ecg_fd);
    tb_state::ecg_fd = 0;
    if (tb_state::errors != 0) begin
      $display("FAIL %0d errors", tb_state::errors);
      $fatal(1, "test failed");
    end
    $display("SIM OK at cycle %0d", tb_state::cycle);
    $finish;
  end

endmodule
