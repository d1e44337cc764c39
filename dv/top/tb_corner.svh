  // commit refusal limit for a request that reaches the core while the pins carry word w. The word
  // decided in that cycle is LAUNCH_LATENCY words ahead of the pins, and its word time plus the
  // lookahead is the limit.
  function automatic fixed_t commit_limit(longint w);
    return word_time(gm.timeline.time_of(w + LAUNCH_LATENCY)) + ns_fixed(CFG.lookahead_ns);
  endfunction

  // latest issue word whose limit, ahead words later, is still at or below a bound
  function automatic longint issue_word_before(fixed_t bound, longint ahead);
    longint w;
    w = gm.timeline.word_of(bound - ns_fixed(CFG.lookahead_ns)) - LAUNCH_LATENCY - ahead;
    while (commit_limit(w + ahead + 1) <= bound) w++;
    while (commit_limit(w + ahead) > bound) w--;
    return w;
  endfunction

  // longest round trip of a lone register write, in core words
  task automatic measure_round_trip(output longint words);
    words = 0;
    for (int i = 0; i < 8; i++) begin
      longint issued;
      issued = word;
      host.write_ok(22'(WIN_GLOBAL_BASE + G_SCRATCH), 32'(i));
      if (word - issued > words) words = word - issued;
    end
    $display("tb: register write round trip at most %0d words", words);
  endtask

  // change-time registers of a calendar commit, or of the stream commit for port -1; the commit
  // and status registers follow at the same offsets for both kinds
  localparam int unsigned COMMIT_REG = G_CAL_COMMIT - G_CAL_CHANGE_SEC_HI;
  localparam int unsigned STATUS_REG = G_CAL_STATUS - G_CAL_CHANGE_SEC_HI;

  function automatic int unsigned change_regs(int port);
    if (port < 0) return WIN_GLOBAL_BASE + G_STRM_CHANGE_SEC_HI;
    return WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + port * G_CAL_COMMIT_STRIDE + G_CAL_CHANGE_SEC_HI;
  endfunction

  typedef struct {
    fixed_t      change;
    longint      issued;
    longint      answered;
    logic [31:0] status;
    bit          missed;
  } timed_commit_t;

  // the change time and any pending writes go first, then the request alone in a chosen word
  task automatic timed_commit(int port, fixed_t change, longint issue_at, output timed_commit_t r);
    int unsigned base;
    logic [1:0] resp;
    base = change_regs(port);
    cfg_time(base, change);
    cfg_flush();
    r.change = change;
    r.status = '0;
    r.missed = (word >= issue_at);
    if (r.missed) begin
      expect_true(0, $sformatf("commit meant for word %0d could not be issued before word %0d", issue_at, word));
      return;
    end
    while (word < issue_at) @(posedge clk_core);
    r.issued = word;
    host.write(22'(base + COMMIT_REG), 32'd1, resp);
    r.answered = word;
    expect_true(resp == 2'b00, $sformatf("commit request answered %0d", resp));
    host.read(22'(base + STATUS_REG), r.status, resp);
  endtask

  // The request reaches the core after its write starts and before its response returns, so the
  // limit it meets lies between the limits of those two words. The write needs at least one host
  // cycle (four words) to be taken, which covers the one-word uncertainty in how the testbench
  // counts the word being decided. A change time between the two limits may go either way.
  function automatic bit judge_commit(string what, timed_commit_t r, int wanted);
    fixed_t early;
    fixed_t late;
    bit accepted;
    bit refused;
    early = commit_limit(r.issued);
    late = commit_limit(r.answered);
    accepted = (r.status[1:0] == CS_PENDING && r.status[6:4] == CR_NONE);
    refused = (r.status[1:0] == CS_REFUSED && r.status[6:4] == CR_TIME);
    $display("tb: %s: change %s, limit %s to %s (words %0d to %0d), status %03x", what, time_str(r.change),
             time_str(early), time_str(late), r.issued, r.answered, r.status);
    expect_true(accepted || refused, $sformatf("%s: status %03x is neither pending nor refused for time", what,
                                               r.status));
    if (r.change < early) expect_true(refused, $sformatf("%s: change below the limit at the write, not refused", what));
    if (r.change >= late) expect_true(accepted, $sformatf("%s: change at or above the limit at the response, not accepted",
                                                        what));
    if (wanted == 0) expect_true(r.change < early, $sformatf("%s: set-up left the change time at or above the limit", what));
    if (wanted == 1) expect_true(r.change >= late, $sformatf("%s: the response came later than the margin allowed", what));
    return accepted;
  endfunction

  task automatic read_time_regs(int unsigned addr, output fixed_t t);
    stg_time_t v;
    logic [31:0] data;
    logic [1:0] resp;
    host.read(22'(addr), data, resp);
    v.sec[47:32] = data[15:0];
    host.read(22'(addr + 4), data, resp);
    v.sec[31:0] = data;
    host.read(22'(addr + 8), data, resp);
    v.ns = data;
    t = to_fixed(v);
  endtask

  // registers a refused calendar commit must leave as they were
  task automatic calendar_view(int port, output logic [31:0] view[$]);
    int unsigned offsets[9] = '{C_OPER_BASE_SEC_HI, C_OPER_BASE_SEC_LO, C_OPER_BASE_NS, C_OPER_CYCLE_NS, C_OPER_COUNT,
                                C_STATE, C_SWAP_SEC_HI, C_SWAP_SEC_LO, C_SWAP_NS};
    view.delete();
    foreach (offsets[i]) begin
      logic [31:0] data;
      logic [1:0] resp;
      host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + offsets[i]), data, resp);
      view.push_back(data);
    end
  endtask

  task automatic expect_irq_bit(int bit_index, string what);
    logic [31:0] data;
    logic [1:0] resp;
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), data, resp);
    expect_true(data[bit_index], $sformatf("%s: interrupt status bit %0d not set (%03x)", what, bit_index, data));
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1) << bit_index);
  endtask

  task automatic wait_commit_done(int port, string what);
    logic [31:0] data;
    logic [1:0] resp;
    for (int i = 0; i < 400; i++) begin
      host.read(22'(change_regs(port) + STATUS_REG), data, resp);
      if (!data[8]) break;
      run_until(now() + ns_fixed(1_000));
    end
    expect_true(data[8:0] == 9'h002, $sformatf("%s: status %03x, done expected", what, data));
    expect_irq_bit(port < 0 ? IRQ_STRM_DONE : IRQ_CAL_DONE + port, what);
  endtask

  // next time at or after t of an entry at an offset of a calendar
  function automatic fixed_t entry_at_or_after(fixed_t base, longint cycle_ns, longint offset, fixed_t t);
    return first_boundary(base, cycle_ns, t - ns_fixed(offset)) + ns_fixed(offset);
  endfunction

  // port counters against the scoreboard once the port is at rest
  task automatic port_counters_at_rest(int port, longint flushed, string what);
    int unsigned base;
    base = WIN_STAT_PORT_BASE + port * STAT_PORT_STRIDE;
    expect_counter(base + S_FRAMES, sb.tt_frames[port] + sb.be_frames[port], $sformatf("%s port %0d S_FRAMES", what, port));
    expect_counter(base + S_BYTES, sb.bytes_sent[port], $sformatf("%s port %0d S_BYTES", what, port));
    expect_counter(base + S_LATE, sb.late[port], $sformatf("%s port %0d S_LATE", what, port));
    expect_counter(base + S_FLUSHED, flushed, $sformatf("%s port %0d S_FLUSHED", what, port));
    expect_counter(base + S_DROPPED, model.dropped[port], $sformatf("%s port %0d S_DROPPED", what, port));
  endtask

  task automatic stream_counters_at_rest(int stream, string what);
    int unsigned base;
    longint frames;
    longint bytes;
    longint late;
    base = WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE;
    frames = sb.stream_frames.exists(stream) ? sb.stream_frames[stream] : 0;
    bytes = sb.stream_bytes.exists(stream) ? sb.stream_bytes[stream] : 0;
    late = sb.stream_late.exists(stream) ? sb.stream_late[stream] : 0;
    expect_counter(base + SS_FRAMES, frames, $sformatf("%s stream %0d SS_FRAMES", what, stream));
    expect_counter(base + SS_BYTES, bytes, $sformatf("%s stream %0d SS_BYTES", what, stream));
    expect_counter(base + SS_LATE, late, $sformatf("%s stream %0d SS_LATE", what, stream));
    expect_counter(base + SS_FLUSHED, 0, $sformatf("%s stream %0d SS_FLUSHED", what, stream));
  endtask

  // stop the listed ports with idle calendars and check every frame up to the swap
  task automatic rest_ports(int ports);
    fixed_t latest;
    fixed_t stop_swap;
    latest = '0;
    for (int p = 0; p < ports; p++) begin
      stop_calendar(p, stop_swap);
      if (stop_swap > latest) latest = stop_swap;
    end
    run_until(latest + ns_fixed(12_000));
    for (int p = 0; p < ports; p++) void'(sb.check_missing(p, latest + ns_fixed(1_000_000)));
    check_received();
  endtask

  // A long frame at the end of each cycle runs past the boundary. The first entries of the next
  // cycle leave as soon as the wire frees, flagged late, and the entries after them are on time.
  task automatic test_cycle_overrun();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    int ts_total;

    watchdog_words = 500_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);

    // port 0: a 9,216-byte frame from 7.6 us holds the wire 2,954 ns, past the 10 us boundary
    s = stream_default(0, 0, 0, 64);
    s.ts = 1;
    write_stream_desc(s);
    write_stream_desc(stream_default(1, 0, 1, 100));
    write_stream_desc(stream_default(2, 0, 1, 200));
    s = stream_default(3, 0, 0, LEN_MAX);
    s.pay_mode = PAY_INCR;
    write_stream_desc(s);
    offset = '{0, 150, 3_000, 7_600};
    stream = '{0, 1, 2, 3};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);

    // port 1: a 1,518-byte frame from 4.9 us ends 391 ns into the next 5 us cycle
    write_stream_desc(stream_default(10, 1, 0, 64));
    write_stream_desc(stream_default(11, 1, 1, 300));
    s = stream_default(12, 1, 1, 1518);
    s.pay_mode = PAY_FIXED;
    write_stream_desc(s);
    offset = '{0, 2_000, 4_900};
    stream = '{10, 11, 12};
    write_calendar(1, to_fixed('{sec: 11, ns: 0}), 5_000, offset, stream);
    start_traffic(2, swap);
    run_until(swap + ns_fixed(100_000));
    rest_ports(2);

    $display("FIGURE cycle_overrun port 0 frames %0d late %0d port 1 frames %0d late %0d", sb.tt_frames[0], sb.late[0],
             sb.tt_frames[1], sb.late[1]);

    // only the first cycle starts on a free wire
    for (int i = 0; i < 7; i++) begin
      int id;
      longint frames;
      longint late;
      id = (i < 4) ? i : 10 + i - 4;
      frames = sb.stream_frames.exists(id) ? sb.stream_frames[id] : 0;
      late = sb.stream_late.exists(id) ? sb.stream_late[id] : 0;
      expect_true(frames >= 9, $sformatf("stream %0d sent %0d frames", id, frames));
      if (id == 0 || id == 1 || id == 10) begin
        expect_true(late == frames - 1, $sformatf("stream %0d: %0d of %0d frames late, all but the first expected", id,
                                                  late, frames));
      end else begin
        expect_true(late == 0, $sformatf("stream %0d: %0d frames late, none expected", id, late));
      end
    end
    for (int p = 0; p < 2; p++) begin
      expect_true(sb.late_flagged[p] == sb.late[p], $sformatf("port %0d: %0d late frames, %0d flagged", p, sb.late[p],
                                                              sb.late_flagged[p]));
      expect_true(sb.late_unforced[p] == 0, $sformatf("port %0d: %0d late frames left after the wire freed", p,
                                                      sb.late_unforced[p]));
      port_counters_at_rest(p, 0, "cycle_overrun");
    end
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    for (int id = 0; id < 4; id++) stream_counters_at_rest(id, "cycle_overrun");
    for (int id = 10; id < 13; id++) stream_counters_at_rest(id, "cycle_overrun");

    // the timestamp entries carry the late flag of each frame of stream 0
    ts_total = sb.ts_log[0].size();
    expect_true(ts_total >= 9 && ts_total < CFG.ts_depth, $sformatf("%0d timestamp entries", ts_total));
    host.expect_read(22'(WIN_TS_BASE + T_STATUS), 32'(ts_total), 32'h3FF);
    for (int i = 0; i < ts_total; i++) begin
      ts_entry_t e;
      e = sb.ts_log[0][i];
      expect_true(e.late == (i != 0), $sformatf("timestamp entry %0d late flag %0d", i, e.late));
      host.expect_read(22'(WIN_TS_BASE + T_ID), {e.late, 13'h0, 2'd0, 4'h0, 12'(e.stream)});
      host.expect_read(22'(WIN_TS_BASE + T_SEQ), e.seq);
      host.expect_read(22'(WIN_TS_BASE + T_SEC_HI), 32'(e.launch.sec[47:32]));
      host.expect_read(22'(WIN_TS_BASE + T_SEC_LO), e.launch.sec[31:0]);
      host.expect_read(22'(WIN_TS_BASE + T_NS), e.launch.ns);
      host.write_ok(22'(WIN_TS_BASE + T_POP), 32'd1);
    end
    host.expect_read(22'(WIN_TS_BASE + T_STATUS), 32'd0, 32'h3FF);
  endtask

  // Calendars of the commit cases: A has 10 us cycles, B 7 us cycles. In both, stream 1 follows
  // stream 0 by 1 ns, so the commit cases can put a change time exactly on or just after a frame.
  // Stream 1 always leaves late behind stream 0.
  localparam longint CHANGE_CYCLE_A = 10_000;
  localparam longint CHANGE_CYCLE_B = 7_000;
  localparam longint CHANGE_PAIR_A = 1_001;
  localparam longint CHANGE_PAIR_B = 3_000;

  function automatic void change_calendar(bit use_b, fixed_t base);
    longint offset[$];
    int stream[$];
    if (use_b) begin
      offset = '{0, CHANGE_PAIR_B - 1, CHANGE_PAIR_B};
      stream = '{2, 0, 1};
      write_calendar(0, base, CHANGE_CYCLE_B, offset, stream);
    end else begin
      offset = '{0, CHANGE_PAIR_A - 1, CHANGE_PAIR_A, 6_000};
      stream = '{2, 0, 1, 0};
      write_calendar(0, base, CHANGE_CYCLE_A, offset, stream);
    end
  endfunction

  // descriptors of streams 0 and 1 that differ from one commit case to the next
  function automatic void change_streams(int variant);
    stream_cfg_t s;
    s = stream_default(0, 0, 0, 64 + 8 * variant);
    s.pay_mode = (variant % 2 == 0) ? PAY_PRBS7 : PAY_INCR;
    write_stream_desc(s);
    s = stream_default(1, 0, 1, 200 + 16 * variant);
    s.pay_mode = (variant % 2 == 0) ? PAY_FIXED : PAY_PRBS15;
    s.pay_word = 32'h1000_0000 * variant + 32'h0012_3456;
    write_stream_desc(s);
  endfunction

  // Commits with change times past, inside the lookahead window, at its edge and just beyond it.
  // Which word's limit applies depends on the host-to-core latency, which the specification leaves
  // open. Change times below the limit at the word the write starts must be refused and those at or
  // above the limit at the word its response returns must be accepted, so the edge is tested on
  // both sides of that window, and the cases inside it only for consistency.
  task automatic test_change_in_lookahead();
    mod_cfg_t none[$];
    fixed_t swap;
    fixed_t base;
    fixed_t change;
    fixed_t s_read;
    longint cycle_ns;
    longint pair;
    longint trip;
    longint lead;
    longint margin;
    longint seen_trip;
    int saved_delay;
    bit use_b;
    int variant;
    timed_commit_t r;
    logic [31:0] view_before[$];
    logic [31:0] view_after[$];
    logic [31:0] marks;
    logic [31:0] marks_after;
    logic [31:0] data;
    logic [1:0] resp;
    string names[7] = '{"past", "inside", "1 ns inside the limit at the write", "at the limit at the write",
                        "1 ns beyond the limit at the write", "at the limit at the response",
                        "1 ns beyond the limit at the response"};

    watchdog_words = 700_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    change_streams(0);
    write_stream_desc(stream_default(2, 0, 0, 96));
    base = to_fixed('{sec: 11, ns: 0});
    change_calendar(0, base);
    start_traffic(1, swap);
    use_b = 0;
    cycle_ns = CHANGE_CYCLE_A;
    pair = CHANGE_PAIR_A;
    run_until(swap + ns_fixed(12_000));

    // without random host delays the round trip varies only with the phase of the two clocks, which
    // keeps the accepted cases within about 10 ns of the limit
    saved_delay = host.max_delay;
    host.max_delay = 0;
    measure_round_trip(trip);

    // the base and change registers take six writes before the request
    lead = 12 * trip + 64;
    margin = trip + 4;
    seen_trip = 0;

    for (int kind = 0; kind < 2; kind++) begin
      int port;
      string label;
      port = (kind == 0) ? -1 : 0;
      label = (kind == 0) ? "stream commit" : "calendar commit";
      for (int c = 0; c < 7; c++) begin
        longint issue_at;
        int wanted;
        bit accepted;
        string what;
        what = $sformatf("%s %s", label, names[c]);
        variant++;

        // new copies for the case, which take effect only if it is accepted
        if (kind == 0) change_streams(variant);
        else change_calendar(!use_b, '0);
        cfg_flush();
        if (kind == 0) host.read(22'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), marks, resp);
        else calendar_view(0, view_before);

        // change time and issue word of the case
        issue_at = word + lead;
        wanted = (c < 3) ? 0 : (c < 5) ? -1 : 1;
        case (c)
          0: change = word_time(now()) - ns_fixed(3_000);
          1: change = commit_limit(issue_at) - ns_fixed(2_000);
          2: change = commit_limit(issue_at) - ns_fixed(1);
          3: change = commit_limit(issue_at);
          4: change = commit_limit(issue_at) + ns_fixed(1);
          default: begin
            // on the second frame of the pair for a stream commit, 1 ns after it for a calendar commit
            fixed_t slack;
            slack = ns_fixed(c == 6 ? 1 : 0);
            change = entry_at_or_after(base, cycle_ns, pair, now());
            if (kind == 1) change += ns_fixed(1);
            while (issue_word_before(change - slack, margin) < word + lead) change += ns_fixed(cycle_ns);
            issue_at = issue_word_before(change - slack, margin);
          end
        endcase

        // a new calendar starts its cycle exactly at the change time
        if (kind == 1) cfg_time(WIN_CAL_CTRL_BASE + C_ADMIN_BASE_SEC_HI,
                                change - ns_fixed(2 * (use_b ? CHANGE_CYCLE_A : CHANGE_CYCLE_B)));
        timed_commit(port, change, issue_at, r);
        if (r.missed) continue;
        accepted = judge_commit(what, r, wanted);
        if (r.answered - r.issued > seen_trip) seen_trip = r.answered - r.issued;
        margin = seen_trip + 4;

        if (!accepted) begin
          // nothing changes, and the copies stay writable
          expect_true(r.status[8:0] == 9'h013, $sformatf("%s: status %03x, 013 expected", what, r.status));
          expect_irq_bit(port < 0 ? IRQ_STRM_REFUSED : IRQ_CAL_REFUSED, what);
          if (kind == 0) begin
            host.read(22'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), marks_after, resp);
            expect_true(marks_after == marks, $sformatf("%s: marks %08x, %08x before", what, marks_after, marks));
            host.write_ok(22'(WIN_DESC_BASE + 1 * DESC_STRIDE + D_PAY_WORD), model.desc_w(1).word[D_PAY_WORD >> 2]);
          end else begin
            calendar_view(0, view_after);
            foreach (view_before[i]) begin
              expect_true(view_after[i] == view_before[i], $sformatf("%s: calendar register %0d reads %08x, %08x before", what, i,
                                                           view_after[i], view_before[i]));
            end
            host.write_ok(22'(WIN_CAL_CTRL_BASE + C_ADMIN_CYCLE_NS), 32'(model.cal_admin[0].cycle_ns));
          end
          run_until(now() + ns_fixed(2_000));
          continue;
        end

        // an accepted case swaps at its change time
        if (kind == 0) begin
          model.strm_commit(change);
        end else begin
          swap = model.cal_commit(0, change);
          expect_true(swap == change, $sformatf("%s: model swap %s, %s expected", what, time_str(swap), time_str(change)));
          // the swap instant is shown once the commit phase is past computing it
          for (int i = 0; i < 50; i++) begin
            host.read(22'(WIN_CAL_CTRL_BASE + C_STATE), data, resp);
            if (data[5:4] != 2'd1) break;
          end
          expect_true(data[5:4] >= 2'd2, $sformatf("%s: C_STATE %08x, commit phase 2 or 3 expected", what, data));
          read_time_regs(WIN_CAL_CTRL_BASE + C_SWAP_SEC_HI, s_read);
          expect_true(s_read == swap, $sformatf("%s: C_SWAP %s, %s expected", what, time_str(s_read), time_str(swap)));
          use_b = !use_b;
          base = change - ns_fixed(2 * (use_b ? CHANGE_CYCLE_B : CHANGE_CYCLE_A));
          cycle_ns = use_b ? CHANGE_CYCLE_B : CHANGE_CYCLE_A;
          pair = use_b ? CHANGE_PAIR_B : CHANGE_PAIR_A;
        end
        run_until(change + ns_fixed(1_000));
        wait_commit_done(port, what);
        if (kind == 1) host.expect_read(22'(WIN_CAL_CTRL_BASE + C_OPER_CYCLE_NS), 32'(cycle_ns));
        run_until(now() + ns_fixed(3_000));
      end
    end

    host.max_delay = saved_delay;
    run_until(now() + ns_fixed(25_000));
    void'(sb.check_missing(0, now() - ns_fixed(6_000)));
    expect_true(sb.stream_frames.exists(2) && sb.stream_frames[2] >= 6, "too few frames of stream 2");
  endtask

  // signature offset of the udp template
  localparam int UDP_SIG_OFF = 42;

  // A stream commit clears the enable bit of a stream whose frames fill the lookahead window. Its
  // frames scheduled before T leave from the old copy, later requests are dropped and counted, and
  // when it is enabled again its sequence numbers run on.
  task automatic test_delete_staged();
    mod_cfg_t none[$];
    stream_cfg_t x;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t base;
    fixed_t change;
    fixed_t restart;
    longint trip;
    longint lead;
    longint issue_at;
    longint drops;
    timed_commit_t r;
    int staged;
    int after_change;
    int before_restart;
    logic [31:0] seq;
    logic [31:0] carried;
    bit first;

    watchdog_words = 500_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    x = stream_default(0, 0, 1, 128);
    x.pay_mode = PAY_PRBS23;
    write_stream_desc(x);
    write_stream_desc(stream_default(1, 0, 0, 64));
    for (int j = 0; j < 10; j++) begin
      offset.push_back(100 + 500 * j);
      stream.push_back(0);
    end
    offset.insert(1, 350);
    stream.insert(1, 1);
    base = to_fixed('{sec: 11, ns: 0});
    write_calendar(0, base, 5_000, offset, stream);
    sb.capture_stream[0] = 1;
    start_traffic(1, swap);
    run_until(swap + ns_fixed(11_000));
    measure_round_trip(trip);
    lead = 12 * trip + 64;

    // deleted with a new length as well, on one of its own entries right at the limit
    x.disabled = 1;
    x.len_min = 256;
    x.len_max = 256;
    write_stream_desc(x);
    cfg_flush();
    change = entry_at_or_after(base, 5_000, 100, now());
    while (issue_word_before(change, 2 * trip) < word + lead) change += ns_fixed(500);
    issue_at = issue_word_before(change, 2 * trip);
    timed_commit(-1, change, issue_at, r);
    if (r.missed) return;
    if (!judge_commit("delete", r, 1)) return;
    model.strm_commit(change);
    run_until(change + ns_fixed(1_000));
    wait_commit_done(-1, "delete");
    run_until(change + ns_fixed(12_000));

    // enabled again two cycles later
    x.disabled = 0;
    write_stream_desc(x);
    cfg_flush();
    restart = entry_at_or_after(base, 5_000, 0, word_time(now()) + ns_fixed(9_000)) + ns_fixed(40);
    commit_streams(longint'((restart - word_time(now())) >> 32));
    restart = model.desc_hist[0][$].change;
    run_until(restart + ns_fixed(15_000));
    rest_ports(1);

    // staged frames left, nothing of the stream between the two change times, numbers run on
    staged = 0;
    after_change = 0;
    before_restart = 0;
    first = 1;
    foreach (sb.captured[i]) begin
      stg_frame f;
      f = sb.captured[i];
      if (f.sched < change && f.sched >= commit_limit(r.issued) - ns_fixed(CFG.lookahead_ns)) staged++;
      if (f.sched >= change && f.sched < restart) after_change++;
      if (f.sched < change) before_restart++;
      carried = 32'(get_be(f.data, UDP_SIG_OFF + SIG_SEQ_OFF, 4));
      if (!first) expect_true(carried == seq + 1, $sformatf("stream 0 carried %0d after %0d", carried, seq));
      expect_true(f.len == ((f.sched < change) ? 128 : 256), $sformatf("stream 0 frame at %s is %0d bytes",
                                                                    time_str(f.sched), f.len));
      seq = carried;
      first = 0;
    end
    drops = 0;
    for (fixed_t t = change; t < restart; t += ns_fixed(500)) drops++;
    $display("FIGURE delete_staged staged %0d before %0d dropped %0d after %0d", staged, before_restart, drops,
             sb.captured.size() - before_restart);
    expect_true(staged >= 7, $sformatf("only %0d frames of the stream were in the lookahead window at the commit", staged));
    expect_true(after_change == 0, $sformatf("%0d frames of the deleted stream left between the change times",
                                             after_change));
    expect_true(sb.captured.size() > before_restart + 10, "too few frames after the stream was enabled again");
    expect_true(model.dropped[0] == drops, $sformatf("model dropped %0d requests, %0d entries passed", model.dropped[0],
                                                     drops));
    port_counters_at_rest(0, 0, "delete_staged");
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    stream_counters_at_rest(0, "delete_staged");
    stream_counters_at_rest(1, "delete_staged");
  endtask

  // Two 9,212-byte streams fill 10 slots of 2,955 ns, each frame taking 1,154 words with its
  // 12-byte gap. At +500 ppm a slot holds only 1,153.7 words, so the cycle is shorter than its
  // frames and the backlog grows by 0.28 words a frame. Back at zero it shrinks by 0.3 words a frame.
  localparam int     SHORT_LEN = 9_212;
  localparam longint SHORT_SLOT = 2_955;
  localparam int     SHORT_SLOTS = 10;

  task automatic test_adjust_short_cycle();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    longint cycle_ns;
    int late_nominal;
    int late_adjusted;
    int late_recovery;
    int late_final;
    logic [31:0] data;
    logic [1:0] resp;

    cycle_ns = SHORT_SLOT * SHORT_SLOTS;
    watchdog_words = 800_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    s = stream_default(0, 0, 0, SHORT_LEN);
    s.pay_mode = PAY_INCR;
    write_stream_desc(s);
    s = stream_default(1, 0, 1, SHORT_LEN);
    s.pay_mode = PAY_FIXED;
    write_stream_desc(s);
    for (int j = 0; j < SHORT_SLOTS; j++) begin
      offset.push_back(SHORT_SLOT * j);
      stream.push_back(j % 2);
    end
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
    start_traffic(1, swap);

    // the set at boot is a time step of its own, so its status bit is cleared first
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1) << IRQ_STEP_DONE);
    run_until(swap + ns_fixed(2 * cycle_ns));
    check_received();
    late_nominal = sb.late[0];
    gm.adjust(ADJ_PPB_MAX);
    run_until(now() + ns_fixed(3 * cycle_ns));
    check_received();
    late_adjusted = sb.late[0] - late_nominal;
    gm.adjust(0);
    run_until(now() + ns_fixed(5 * cycle_ns));
    check_received();
    late_recovery = sb.late[0] - late_nominal - late_adjusted;
    run_until(now() + ns_fixed(2 * cycle_ns));
    check_received();
    late_final = sb.late[0] - late_nominal - late_adjusted - late_recovery;
    rest_ports(1);

    $display("FIGURE adjust_short_cycle frames %0d late nominal %0d adjusted %0d recovery %0d final %0d", sb.tt_frames[0],
             late_nominal, late_adjusted, late_recovery, late_final);
    expect_true(late_nominal == 0, $sformatf("%0d frames late before the adjustment", late_nominal));
    expect_true(late_adjusted >= 10, $sformatf("only %0d frames late at +%0d ppb", late_adjusted, ADJ_PPB_MAX));
    expect_true(late_final == 0, $sformatf("%0d frames late two cycles after the recovery", late_final));
    expect_true(sb.late_unforced[0] == 0, $sformatf("%0d late frames left after the wire freed", sb.late_unforced[0]));
    expect_true(sb.late_flagged[0] == sb.late[0], $sformatf("%0d late frames, %0d flagged", sb.late[0],
                                                            sb.late_flagged[0]));
    port_counters_at_rest(0, 0, "adjust_short_cycle");
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    stream_counters_at_rest(0, "adjust_short_cycle");
    stream_counters_at_rest(1, "adjust_short_cycle");
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), data, resp);
    expect_true(!data[IRQ_STEP_DONE], $sformatf("a step sequence ended during the frequency adjustments (%03x)", data));
  endtask

  // ipv4 and udp headers for the templates below, addresses naming the template
  function automatic void ip_udp_bytes(ref byte unsigned header[$], input int tmpl);
    byte unsigned ip[$];
    ip = '{8'h45, 8'h00, 8'h00, 8'h00, 8'h56, 8'h78, 8'h40, 8'h00, 8'h40, 8'h11, 8'h00, 8'h00,
           8'd10, 8'd2, 8'd0, 8'(tmpl), 8'd10, 8'd3, 8'd0, 8'(tmpl),
           8'h27, 8'h10, 8'h27, 8'h11, 8'h00, 8'h00, 8'h00, 8'h00};
    foreach (ip[i]) header.push_back(ip[i]);
  endfunction

  function automatic void pad_header(ref byte unsigned header[$], input int length);
    while (header.size() < length) header.push_back(8'(8'h80 + header.size()));
  endfunction

  // Frames that end inside their header, a checksummed header or the signature, from short
  // descriptor lengths that sweep the cut across the fields and from runt injection. Templates 10
  // to 12 carry a local experimental type, so the capture check does not parse the cut headers.
  task automatic test_cut_fields();
    mod_cfg_t none[$];
    mod_cfg_t mods[$];
    byte unsigned header[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    int cut_header;
    int cut_sig;
    int cut_ipv4;
    int cut_udp;
    int unsent_sig;
    int runts;
    int sig_at[4] = '{56, 44, 20, 56};
    int ipv4_at[4] = '{-1, 14, 44, 14};
    int udp_at[4] = '{-1, 34, 64, 34};
    int hdr[4] = '{100, 64, 80, 42};

    watchdog_words = 300_000;
    sb.strict_on_time = 1;
    boot();

    // 10: a 100-byte header, the signature at 56 and a counter at 80
    ethernet_header(header, 10, 16'h88B6);
    pad_header(header, 100);
    mods = '{'{op: MOD_INC, offset: 80, width: 4, step: 32'h0101_0101, min: 32'h1020_3040, max: 32'hF0F0_F0F0,
               list_last: 0}};
    write_template(10, header, 0, 0, 56, 4'(1 << L_FLAG_SIG), mods);

    // 11: ipv4 and udp whole in frames of 64 bytes and more, the signature at 44
    ethernet_header(header, 11, 16'h88B6);
    ip_udp_bytes(header, 11);
    pad_header(header, 64);
    write_template(11, header, 14, 34, 44,
                   4'(1 << L_FLAG_IPV4 | 1 << L_FLAG_UDP_LEN | 1 << L_FLAG_UDP_CSUM | 1 << L_FLAG_SIG), none);

    // 12: the signature first, then ipv4 at 44 and udp at 64
    ethernet_header(header, 12, 16'h88B6);
    pad_header(header, 44);
    ip_udp_bytes(header, 12);
    pad_header(header, 80);
    write_template(12, header, 44, 64, 20,
                   4'(1 << L_FLAG_IPV4 | 1 << L_FLAG_UDP_LEN | 1 << L_FLAG_UDP_CSUM | 1 << L_FLAG_SIG), none);

    // 13: real ipv4 and udp with the signature at 56, either not sent or sent up to its stream
    // number, so the capture check can validate both checksums
    ethernet_header(header, 13, 16'h0800);
    ip_udp_bytes(header, 13);
    write_template(13, header, 14, 34, 56,
                   4'(1 << L_FLAG_IPV4 | 1 << L_FLAG_UDP_LEN | 1 << L_FLAG_UDP_CSUM | 1 << L_FLAG_SIG), none);

    s = stream_default(0, 0, 10, 64);
    s.len_mode = LEN_INCR;
    s.len_max = 90;
    s.pay_mode = PAY_PRBS7;
    s.inj = INJ_RUNT;
    s.inj_n = 3;
    write_stream_desc(s);
    s = stream_default(1, 0, 11, 64);
    s.len_mode = LEN_INCR;
    s.len_max = 70;
    s.pay_mode = PAY_INCR;
    s.inj = INJ_RUNT;
    s.inj_n = 2;
    write_stream_desc(s);
    s = stream_default(2, 0, 12, 64);
    s.len_mode = LEN_INCR;
    s.len_max = 84;
    s.pay_mode = PAY_FIXED;
    s.inj = INJ_RUNT;
    s.inj_n = 4;
    write_stream_desc(s);
    s = stream_default(3, 0, 13, 64);
    s.pay_mode = PAY_PRBS15;
    s.inj = INJ_RUNT;
    s.inj_n = 2;
    write_stream_desc(s);
    offset = '{200, 1_200, 2_200, 3_200};
    stream = '{0, 1, 2, 3};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 4_000, offset, stream);
    for (int i = 0; i < 4; i++) sb.capture_stream[i] = 1;
    start_traffic(1, swap);
    run_until(swap + ns_fixed(240_000));
    rest_ports(1);

    // what the sweep covered, from the lengths sent
    cut_header = 0;
    cut_sig = 0;
    cut_ipv4 = 0;
    cut_udp = 0;
    unsent_sig = 0;
    runts = 0;
    foreach (sb.captured[i]) begin
      stg_frame f;
      int sent;
      int k;
      f = sb.captured[i];
      k = f.stream;
      sent = f.len - 4;
      if (f.len == LEN_RUNT) runts++;
      if (hdr[k] > sent) cut_header++;
      if (sig_at[k] < sent && sig_at[k] + SIG_BYTES > sent) cut_sig++;
      if (sig_at[k] >= sent) unsent_sig++;
      if (ipv4_at[k] >= 0 && ipv4_at[k] < sent && ipv4_at[k] + 20 > sent) cut_ipv4++;
      if (udp_at[k] >= 0 && udp_at[k] < sent && udp_at[k] + 8 > sent) cut_udp++;
    end
    $display("FIGURE cut_fields frames %0d runts %0d header %0d signature %0d unsent %0d ipv4 %0d udp %0d",
             sb.captured.size(), runts, cut_header, cut_sig, unsent_sig, cut_ipv4, cut_udp);
    expect_true(runts >= 40, $sformatf("%0d runts", runts));
    expect_true(cut_sig >= 60, $sformatf("%0d frames with a cut signature", cut_sig));
    expect_true(unsent_sig >= 20, $sformatf("%0d frames without their signature", unsent_sig));
    expect_true(cut_ipv4 >= 10 && cut_udp >= 10, $sformatf("%0d cut ipv4 and %0d cut udp headers", cut_ipv4, cut_udp));
    port_counters_at_rest(0, 0, "cut_fields");
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    for (int id = 0; id < 4; id++) stream_counters_at_rest(id, "cut_fields");
  endtask
