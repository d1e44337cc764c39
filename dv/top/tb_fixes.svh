  // tests of the fixes made after the release review
  task automatic run_fix_test(string name);
    fork
`ifndef STG_TB_SKIP_move_late_order
      if (chosen(name, "move_late_order")) test_move_late(0);
`endif
`ifndef STG_TB_SKIP_move_late_step
      if (chosen(name, "move_late_step")) test_move_late(1);
`endif
`ifndef STG_TB_SKIP_move_be_order
      if (chosen(name, "move_be_order")) test_move_be_order();
`endif
`ifndef STG_TB_SKIP_inject_restart_step
      if (chosen(name, "inject_restart_step")) test_inject_restart_step();
`endif
`ifndef STG_TB_SKIP_template_busy
      if (chosen(name, "template_busy")) test_template_busy();
`endif
`ifndef STG_TB_SKIP_commit_pending_writes
      if (chosen(name, "commit_pending_writes")) test_commit_pending_writes();
`endif
    join
  endtask

  // frames of one stream captured on the wire, in the order they started
  function automatic void captured_in_order(int stream, ref stg_frame frames[$]);
    frames.delete();
    foreach (sb.captured[i]) if (sb.captured[i].stream == stream) frames.push_back(sb.captured[i]);
    frames.sort() with (item.start_word);
  endfunction

  function automatic logic [31:0] carried_seq(stg_frame f, int sig_off);
    return 32'(get_be(f.data, sig_off + SIG_SEQ_OFF, 4));
  endfunction

  // one expected frame of a directed order check
  typedef struct {
    int          port;
    fixed_t      sched;
    logic [31:0] seq;
  } order_entry_t;

  function automatic void check_order(string name, const ref stg_frame frames[$], const ref order_entry_t expected[$],
                                      input int sig_off, input int first);
    for (int i = 0; i < expected.size(); i++) begin
      stg_frame f;
      if (first + i >= frames.size()) begin
        expect_true(0, $sformatf("%s: frame %0d of the order check never arrived (port %0d at %s)", name, i,
                                 expected[i].port, time_str(expected[i].sched)));
        return;
      end
      f = frames[first+i];
      expect_true(f.port == expected[i].port && f.sched == expected[i].sched && carried_seq(f, sig_off) == expected[i].seq,
                  $sformatf("%s: frame %0d is port %0d at %s carrying %0d, expected port %0d at %s carrying %0d",
                            name, i, f.port, time_str(f.sched), carried_seq(f, sig_off), expected[i].port,
                            time_str(expected[i].sched), expected[i].seq));
    end
  endfunction

  // Stream 4 moves from port 0 to port 1. On port 0 a jumbo frame at 1,000 ns holds the stream's
  // entry at 2,000 ns about 2 us late, and the change time lies just after that entry, so port 1
  // sends the new copy's frames at 2,500 and 3,000 ns while the old-copy frame still waits.
  localparam longint MOVE_LATE_CYCLE = 20_000;
  localparam longint MOVE_LATE_CHANGE_AT = 2_100;
  localparam int     MOVE_LATE_STREAM = 4;
  localparam int     MOVE_LATE_SIG = 42;

  function automatic stream_cfg_t move_late_cfg(bit moved);
    stream_cfg_t s;
    s = stream_default(MOVE_LATE_STREAM, moved ? 1 : 0, 1, 128);
    s.pay_mode = moved ? PAY_PRBS7 : PAY_PRBS31;
    return s;
  endfunction

  task automatic move_late_start(output fixed_t base);
    longint offset[$];
    int stream[$];
    stream_cfg_t s;
    fixed_t swap;
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    s = stream_default(0, 0, 1, LEN_MAX);
    s.pay_mode = PAY_INCR;
    write_stream_desc(s);
    s = stream_default(8, 1, 0, 64);
    s.pay_mode = PAY_PRBS15;
    write_stream_desc(s);
    write_stream_desc(move_late_cfg(0));
    offset = '{1_000, 2_000, 10_000};
    stream = '{0, MOVE_LATE_STREAM, MOVE_LATE_STREAM};
    write_calendar(0, base, MOVE_LATE_CYCLE, offset, stream);
    offset = '{500, 2_500, 3_000, 12_000};
    stream = '{8, MOVE_LATE_STREAM, MOVE_LATE_STREAM, MOVE_LATE_STREAM};
    write_calendar(1, base, MOVE_LATE_CYCLE, offset, stream);
    sb.capture_stream[MOVE_LATE_STREAM] = 1;
    start_traffic(2, swap);
    run_until(swap + ns_fixed(3 * MOVE_LATE_CYCLE));
  endtask

  // with_step fires a forward step of 5 us at 3,300 ns into the cycle of the change, while the
  // old-copy frame waits behind the jumbo frame and after both new-copy frames have left
  task automatic test_move_late(bit with_step);
    string name;
    fixed_t base;
    fixed_t cycle;
    fixed_t change;
    fixed_t fire_at;
    fixed_t event_old;
    stg_frame frames[$];
    order_entry_t expected[$];
    int old_at;
    logic [31:0] n;
    logic [31:0] seen[logic [31:0]];
    name = with_step ? "move_late_step" : "move_late_order";
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    move_late_start(base);

    write_stream_desc(move_late_cfg(1));
    cycle = first_boundary(base, MOVE_LATE_CYCLE, word_time(now()) + ns_fixed(12_000));
    change = cycle + ns_fixed(MOVE_LATE_CHANGE_AT);
    commit_streams_at(change, 0, name);
    if (with_step) step_checked_at(name, 5_000, cycle + ns_fixed(3_300), 0, 0, 0, fire_at, event_old);
    run_until(change + ns_fixed(2_000));
    wait_commit_done(-1, name);
    run_until(now() + ns_fixed(3 * MOVE_LATE_CYCLE));
    rest_ports(2);

    // the old-copy frame of the cycle of the change, and the stream's frames around it
    captured_in_order(MOVE_LATE_STREAM, frames);
    old_at = -1;
    foreach (frames[i]) if (frames[i].sched == cycle + ns_fixed(2_000) && frames[i].port == 0) old_at = i;

    // every number comes once
    foreach (frames[i]) begin
      logic [31:0] carried;
      carried = carried_seq(frames[i], MOVE_LATE_SIG);
      expect_true(!seen.exists(carried), $sformatf("%s: stream %0d sent sequence %0d twice", name, MOVE_LATE_STREAM,
                                                   carried));
      seen[carried] = 1;
    end

    if (!with_step) begin
      if (old_at < 1) begin
        expect_true(0, $sformatf("%s: the old-copy frame at %s was not received", name,
                                 time_str(cycle + ns_fixed(2_000))));
        return;
      end

      // built in schedule order, sent with the late old-copy frame after both new-copy frames
      n = carried_seq(frames[old_at], MOVE_LATE_SIG);
      expected = '{
        '{port: 0, sched: cycle - ns_fixed(MOVE_LATE_CYCLE - 10_000), seq: n - 1},
        '{port: 1, sched: cycle + ns_fixed(2_500), seq: n + 1},
        '{port: 1, sched: cycle + ns_fixed(3_000), seq: n + 2},
        '{port: 0, sched: cycle + ns_fixed(2_000), seq: n},
        '{port: 1, sched: cycle + ns_fixed(12_000), seq: n + 3},
        '{port: 1, sched: cycle + ns_fixed(MOVE_LATE_CYCLE + 2_500), seq: n + 4}
      };
      check_order(name, frames, expected, MOVE_LATE_SIG, old_at - 3);
    end else begin
      move_late_step_check(name, frames, cycle);
    end
    expect_true(sb.late[0] > 0, $sformatf("%s: port 0 sent no frame late", name));
    sb.check_sequence_end();
    print_step_summary(name);
  endtask

  // The step flushes the old-copy frame n while n + 1 and n + 2 are already on the wire. The
  // stream is not rewound below a number it has sent, so n is never sent, and the new copy goes on
  // from n + 3 after the restart.
  function automatic void move_late_step_check(string name, const ref stg_frame frames[$], input fixed_t cycle);
    int first_new;
    logic [31:0] n;
    first_new = -1;
    foreach (frames[i]) if (first_new < 0 && frames[i].sched == cycle + ns_fixed(2_500)) first_new = i;
    if (first_new < 1) begin
      expect_true(0, $sformatf("%s: the first new-copy frame at %s was not received after an old one", name,
                               time_str(cycle + ns_fixed(2_500))));
      return;
    end
    n = carried_seq(frames[first_new], MOVE_LATE_SIG) - 1;
    expect_true(carried_seq(frames[first_new-1], MOVE_LATE_SIG) == n - 1 && frames[first_new-1].port == 0,
                $sformatf("%s: the frame before the first new-copy frame carries %0d on port %0d, %0d on port 0 expected",
                          name, carried_seq(frames[first_new-1], MOVE_LATE_SIG), frames[first_new-1].port, n - 1));
    foreach (frames[i]) begin
      expect_true(!(frames[i].port == 0 && frames[i].sched == cycle + ns_fixed(2_000)),
                  $sformatf("%s: the old-copy frame at %s was sent, it should have been flushed", name,
                            time_str(frames[i].sched)));
    end
    for (int i = first_new; i < frames.size(); i++) begin
      logic [31:0] expected;
      expected = n + 1 + 32'(i - first_new);
      expect_true(frames[i].port == 1 && carried_seq(frames[i], MOVE_LATE_SIG) == expected,
                  $sformatf("%s: new-copy frame %0d carries %0d on port %0d, %0d on port 1 expected", name,
                            i - first_new, carried_seq(frames[i], MOVE_LATE_SIG), frames[i].port, expected));
    end
    expect_true(frames.size() - first_new >= 6, $sformatf("%s: only %0d new-copy frames", name, frames.size() - first_new));
  endfunction

  // Stream 4 is background on port 0 and moves to time-triggered on port 1. Port 0 sends a 64-byte
  // time-triggered frame every 400 ns for the first 14 us of each 30 us cycle, so no 1,518-byte
  // background frame fits there, and the stream's old-copy jobs of that length wait in the pool
  // until the quiet part. The change time lies 8 us into a cycle, and port 1 sends the new copy at
  // 8.1, 8.6 and 9.1 us, before the old-copy frames that wait.
  localparam longint MOVE_BE_CYCLE = 30_000;
  localparam longint MOVE_BE_DENSE = 14_000;
  localparam int     MOVE_BE_STREAM = 4;

  task automatic test_move_be_order();
    longint offset[$];
    int stream[$];
    stream_cfg_t s;
    fixed_t swap;
    fixed_t base;
    fixed_t cycle;
    fixed_t change;
    stg_frame frames[$];
    int first_new;
    int old_after;
    int new_count;
    logic [31:0] next_old;
    logic [31:0] next_new;
    watchdog_words = 1_500_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    s = stream_default(0, 0, 0, 64);
    s.pay_mode = PAY_PRBS7;
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(1, 0, 0, 1518, 1518));
    s = be_stream_cfg(MOVE_BE_STREAM, 0, 1, 1518, 1518);
    write_stream_desc(s);
    s = stream_default(8, 1, 0, 64);
    write_stream_desc(s);
    for (longint t = 0; t < MOVE_BE_DENSE; t += 400) begin
      offset.push_back(t);
      stream.push_back(0);
    end
    write_calendar(0, base, MOVE_BE_CYCLE, offset, stream);
    offset = '{500, 8_100, 8_600, 9_100, 20_000};
    stream = '{8, MOVE_BE_STREAM, MOVE_BE_STREAM, MOVE_BE_STREAM, MOVE_BE_STREAM};
    write_calendar(1, base, MOVE_BE_CYCLE, offset, stream);
    sb.capture_stream[MOVE_BE_STREAM] = 1;
    start_traffic(2, swap);
    enable_slot(0, 0, 1, 0, 256, 4096, 0, 0, 1518);
    enable_slot(0, 1, MOVE_BE_STREAM, 0, 256, 4096, 0, 0, 1518);
    run_until(swap + ns_fixed(2 * MOVE_BE_CYCLE));

    s = stream_default(MOVE_BE_STREAM, 1, 1, 100);
    s.pay_mode = PAY_PRBS23;
    write_stream_desc(s);
    cycle = first_boundary(base, MOVE_BE_CYCLE, word_time(now()) + ns_fixed(12_000));
    change = cycle + ns_fixed(8_000);
    commit_streams_at(change, 0, "move_be_order");
    run_until(change + ns_fixed(2_000));
    wait_commit_done(-1, "move_be_order");
    run_until(cycle + ns_fixed(2 * MOVE_BE_CYCLE));
    disable_slot(0, 0);
    disable_slot(0, 1);
    rest_ports(2);

    // old-copy frames carry one run of numbers and the new copy the run after it; some old ones
    // leave after the first new one
    captured_in_order(MOVE_BE_STREAM, frames);
    first_new = -1;
    foreach (frames[i]) if (first_new < 0 && frames[i].port == 1) first_new = i;
    if (first_new < 1) begin
      expect_true(0, $sformatf("move_be_order: no new-copy frame after an old one (%0d frames)", frames.size()));
      return;
    end
    old_after = 0;
    new_count = 0;
    next_old = carried_seq(frames[0], 42);
    next_new = '0;
    foreach (frames[i]) begin
      logic [31:0] carried;
      carried = carried_seq(frames[i], 42);
      if (frames[i].port == 0) begin
        expect_true(frames[i].be && carried == next_old,
                    $sformatf("move_be_order: old-copy frame %0d carries %0d, %0d expected", i, carried, next_old));
        next_old = carried + 1;
        if (i > first_new) old_after++;
      end else begin
        if (new_count == 0) next_new = carried;
        expect_true(!frames[i].be && carried == next_new,
                    $sformatf("move_be_order: new-copy frame %0d carries %0d, %0d expected", i, carried, next_new));
        next_new = carried + 1;
        new_count++;
      end
    end
    expect_true(next_old == carried_seq(frames[first_new], 42),
                $sformatf("move_be_order: the old copy ends at %0d, the new copy starts at %0d", next_old - 1,
                          carried_seq(frames[first_new], 42)));
    $display("FIGURE move_be_order old-copy frames after the first new one %0d new-copy frames %0d", old_after,
             new_count);
    expect_true(old_after >= 1, "move_be_order: no old-copy frame left after the first new-copy frame");
    expect_true(new_count >= 6, $sformatf("move_be_order: only %0d new-copy frames", new_count));
    expect_true(model.held_count != 0, "move_be_order: the model never set numbers aside for old background frames");
    sb.check_sequence_end();
  endtask

  // Stream 4 on port 0 injects a bad FCS into every second frame, and its new copy into every
  // third. A forward step of 500 ns fired 3,500 ns into the cycle of the change, 1.5 us before the
  // change time, flushes the old-copy frame at 4,600 ns together with the new copy's first frame at
  // 5,200 ns and those after it. The step jumps over no entry, so the frame at 4,600 ns is not due
  // before the event.
  localparam longint INJECT_CYCLE = 10_000;
  localparam int     INJECT_STREAM = 4;

  function automatic stream_cfg_t inject_cfg(bit moved);
    stream_cfg_t s;
    s = stream_default(INJECT_STREAM, 0, 1, 100);
    s.inj = INJ_BAD_FCS;
    s.inj_n = moved ? 3 : 2;
    s.pay_mode = moved ? PAY_PRBS15 : PAY_PRBS31;
    return s;
  endfunction

  task automatic test_inject_restart_step();
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t base;
    fixed_t cycle;
    fixed_t change;
    fixed_t fire_at;
    fixed_t event_old;
    stg_frame frames[$];
    int old_sent;
    int new_sent;
    string pattern;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    write_stream_desc(inject_cfg(0));
    offset = '{1_000, 2_000, 3_000, 4_600, 5_200, 6_000, 7_000, 8_000};
    stream = '{INJECT_STREAM, INJECT_STREAM, INJECT_STREAM, INJECT_STREAM, INJECT_STREAM, INJECT_STREAM,
               INJECT_STREAM, INJECT_STREAM};
    write_calendar(0, base, INJECT_CYCLE, offset, stream);
    sb.capture_stream[INJECT_STREAM] = 1;
    start_traffic(1, swap);
    run_until(swap + ns_fixed(3 * INJECT_CYCLE));

    write_stream_desc(inject_cfg(1));
    cycle = first_boundary(base, INJECT_CYCLE, word_time(now()) + ns_fixed(12_000));
    change = cycle + ns_fixed(5_000);
    commit_streams_at(change, 0, "inject_restart_step");
    step_checked_at("inject_restart_step", 500, cycle + ns_fixed(3_500), 0, 0, 0, fire_at, event_old);
    run_until(now() + ns_fixed(2_000));
    wait_commit_done(-1, "inject_restart_step");
    run_until(now() + ns_fixed(4 * INJECT_CYCLE));
    rest_ports(1);

    // the old copy injects into frames 2, 4 and so on from its first frame, and the new copy into
    // frames 3, 6 and so on from its first frame sent
    captured_in_order(INJECT_STREAM, frames);
    old_sent = 0;
    new_sent = 0;
    pattern = "";
    foreach (frames[i]) begin
      if (frames[i].sched < change) begin
        old_sent++;
        expect_true(frames[i].fcs_inverted == (old_sent % 2 == 0),
                    $sformatf("inject_restart_step: old-copy frame %0d has fcs %s", old_sent,
                              frames[i].fcs_inverted ? "inverted" : "good"));
      end else begin
        new_sent++;
        if (new_sent <= 12) pattern = {pattern, frames[i].fcs_inverted ? "x" : "."};
        expect_true(frames[i].fcs_inverted == (new_sent % 3 == 0),
                    $sformatf("inject_restart_step: new-copy frame %0d sent has fcs %s", new_sent,
                              frames[i].fcs_inverted ? "inverted" : "good"));
      end
    end
    $display("FIGURE inject_restart_step old-copy frames %0d new-copy frames %0d injection %s", old_sent, new_sent,
             pattern);

    // an odd count of old-copy frames leaves the rewound phase at one, which a restart must clear
    expect_true(old_sent % 2 == 1, $sformatf("inject_restart_step: %0d old-copy frames sent, the rewound phase is zero",
                                             old_sent));
    expect_true(new_sent >= 9, $sformatf("inject_restart_step: only %0d new-copy frames", new_sent));
    print_step_summary("inject_restart_step");
  endtask

  // busy bit of one template as the host reads it
  task automatic template_busy(int tmpl, output bit busy, output bit any);
    logic [31:0] data;
    logic [1:0] resp;
    host.read(22'(WIN_STRM_CTRL_BASE + M_TMPL_BUSY + 4 * (tmpl / 32)), data, resp);
    busy = data[tmpl%32];
    expect_true(resp == 2'b00, $sformatf("M_TMPL_BUSY[%0d] read answered %0d", tmpl / 32, resp));
    host.read(22'(WIN_STRM_CTRL_BASE + M_TMPL_BUSY_ANY), data, resp);
    any = data[tmpl/32];
  endtask

  // Template 3 carries background stream 1 of port 0. Port 0 sends a 64-byte time-triggered frame
  // every 400 ns for the first 14 us of each 30 us cycle, so the guard band holds the 1,518-byte
  // background frames, the background buffer fills, and jobs of the slot wait in the lane. A
  // stream commit that marks only template 3 completes in that part of the cycle.
  task automatic test_template_busy();
    longint offset[$];
    int stream[$];
    stream_cfg_t s;
    mod_cfg_t none[$];
    byte unsigned header[$];
    fixed_t swap;
    fixed_t base;
    fixed_t cycle;
    fixed_t change;
    logic [1:0] state;
    logic [2:0] reason;
    logic [1:0] resp;
    bit busy;
    bit any;
    int polls;
    watchdog_words = 1_500_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    ethernet_header(header, 3, 16'h88B5);
    write_template(3, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), none);
    base = to_fixed('{sec: 11, ns: 0});
    s = stream_default(0, 0, 0, 64);
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(1, 0, 3, 1518, 1518));
    for (longint t = 0; t < MOVE_BE_DENSE; t += 400) begin
      offset.push_back(t);
      stream.push_back(0);
    end
    write_calendar(0, base, MOVE_BE_CYCLE, offset, stream);
    start_traffic(1, swap);
    enable_slot(0, 0, 1, 0, 2048, 20_000, 0, 0, 1518);
    run_until(swap + ns_fixed(2 * MOVE_BE_CYCLE));

    // idle outside a commit
    template_busy(3, busy, any);
    expect_true(!busy, "template_busy: template 3 busy before any commit marked it");

    // new bytes for template 3, committed 1 us into a cycle with the change time 6 us later
    header[12] = 8'h88;
    header[13] = 8'hB6;
    header[7] = 8'h33;
    cycle = first_boundary(base, MOVE_BE_CYCLE, word_time(now()) + ns_fixed(1_000));
    write_template(3, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), none);
    cfg_flush();
    wait_until(cycle + ns_fixed(1_000));
    change = word_time(now()) + ns_fixed(6_000);
    commit_streams_at(change, 0, "template_busy");

    // set while marked and pending, and a write is refused
    template_busy(3, busy, any);
    expect_true(busy && any, $sformatf("template_busy: busy %0d any %0d while the commit that marks it is pending", busy,
                                       any));
    host.write_ok(22'(WIN_TMPL_BASE + 3 * TMPL_STRIDE), 32'h0, 1);
    template_busy(2, busy, any);
    expect_true(!busy, "template_busy: template 2 busy, it is not marked");

    // done while the lane still holds a job of the retired copy
    run_until(change);
    for (int i = 0; i < 100; i++) begin
      read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
      if (state == CS_DONE) break;
      wait_ns(100);
    end
    expect_true(state == CS_DONE, $sformatf("template_busy: stream commit state %0d", state));
    template_busy(3, busy, any);
    expect_true(busy && any && now() < cycle + ns_fixed(MOVE_BE_DENSE),
                $sformatf("template_busy: busy %0d any %0d at %s, while the retired copy's jobs wait", busy, any,
                          time_str(now())));
    host.write_ok(22'(WIN_TMPL_BASE + 3 * TMPL_STRIDE + 4), 32'h0, 1);

    // the first write after a read of clear is accepted
    polls = 0;
    do begin
      template_busy(3, busy, any);
      polls++;
      if (busy) run_until(now() + ns_fixed(500));
    end while (busy && polls < 200);
    expect_true(!busy && !any, $sformatf("template_busy: still busy %0d any %0d at %s", busy, any, time_str(now())));
    $display("FIGURE template_busy cleared %0d ns into the cycle after %0d reads",
             longint'((now() - cycle) >> 32), polls);
    header[7] = 8'h34;
    write_template(3, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), none);
    cfg_flush();
    template_busy(3, busy, any);
    expect_true(!busy, "template_busy: busy again without a commit");

    // the rewritten copy goes into force with the next commit
    commit_streams(12_000);
    run_until(now() + ns_fixed(2 * MOVE_BE_CYCLE));
    disable_slot(0, 0);
    rest_ports(1);
    expect_true(sb.be_frames[0] >= 20, $sformatf("template_busy: only %0d background frames", sb.be_frames[0]));
    sb.check_sequence_end();
  endtask

  // Stream 2 (template 1) and stream 3 (template 2) run on port 0. A commit marks stream 2 and
  // template 1. While it is pending, the unmarked stream and template take new contents, and
  // writes to the marked ones are refused. A second commit then marks stream 3 and template 2.
  localparam longint PENDING_CYCLE = 10_000;

  task automatic test_commit_pending_writes();
    longint offset[$];
    int stream[$];
    stream_cfg_t s;
    stream_cfg_t unmarked;
    mod_cfg_t mods[$];
    mod_cfg_t none[$];
    fixed_t swap;
    fixed_t base;
    fixed_t change;
    logic [1:0] state;
    logic [2:0] reason;
    int versions_seen[string];
    int unsigned layout;
    int unsigned moddef;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    s = stream_default(2, 0, 1, 120);
    write_stream_desc(s);
    unmarked = stream_default(3, 0, 2, 90);
    unmarked.len_mode = LEN_INCR;
    unmarked.len_max = 130;
    write_stream_desc(unmarked);
    offset = '{1_000, 3_000, 5_000, 7_000};
    stream = '{2, 3, 2, 3};
    write_calendar(0, base, PENDING_CYCLE, offset, stream);
    sb.capture_stream[2] = 1;
    sb.capture_stream[3] = 1;
    start_traffic(1, swap);
    run_until(swap + ns_fixed(2 * PENDING_CYCLE));

    // first commit: stream 2 and template 1, far enough ahead to write while it is pending
    s.len_min = 150;
    s.len_max = 150;
    s.pay_mode = PAY_PRBS7;
    write_stream_desc(s);
    template_udp(1, none);
    cfg_write(WIN_TMPL_BASE + 1 * TMPL_STRIDE, 32'h0A00_5E02);
    commit_streams(30_000, 0, 0);
    change = model.desc_hist[2][$].change;

    // unmarked stream, template bytes, layout, modifier definition and list land
    unmarked.len_min = 70;
    unmarked.len_max = 75;
    unmarked.pay_mode = PAY_INCR;
    write_stream_desc(unmarked, 0);
    mods = '{
      '{op: MOD_INC, offset: 34, width: 2, step: 5, min: 3000, max: 3100, list_last: 0},
      '{op: MOD_LIST, offset: 11, width: 1, step: 0, min: 0, max: 0, list_last: 3}
    };
    template_udp(2, mods, 1, 0);
    cfg_write(WIN_LIST_BASE + 2 * LIST_STRIDE + 1 * LIST_SLOT_STRIDE + 4, 32'h0000_0077);
    cfg_flush();

    // marked stream, marked template in every window, and the mark registers are refused
    layout = WIN_LAYOUT_BASE + 1 * LAYOUT_STRIDE;
    moddef = WIN_MODDEF_BASE + 1 * MODDEF_STRIDE;
    host.write_ok(22'(WIN_DESC_BASE + 2 * DESC_STRIDE + D_LEN_MIN), 32'd200, 1);
    host.write_ok(22'(WIN_TMPL_BASE + 1 * TMPL_STRIDE + 8), 32'h1234_5678, 1);
    host.write_ok(22'(layout + L_FLAGS), 32'h0, 1);
    host.write_ok(22'(moddef + F_STEP), 32'd9, 1);
    host.write_ok(22'(WIN_LIST_BASE + 1 * LIST_STRIDE), 32'h55, 1);
    host.write_ok(22'(WIN_STRM_CTRL_BASE + M_MARK_STREAM), 32'd3, 1);
    host.write_ok(22'(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE), 32'd2, 1);
    host.write_ok(22'(WIN_STRM_CTRL_BASE + M_MARK_CLEAR), 32'd1, 1);
    read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
    expect_true(state == CS_PENDING, $sformatf("commit_pending_writes: stream commit state %0d after the writes", state));
    host.expect_read(22'(WIN_STRM_CTRL_BASE + M_MARK_COUNT), 32'h0001_0001);

    run_until(change);
    wait_commit_done(-1, "commit_pending_writes");
    run_until(now() + ns_fixed(2 * PENDING_CYCLE));

    // second commit: the contents written while the first was pending go into force
    cfg_write(WIN_STRM_CTRL_BASE + M_MARK_STREAM, 32'd3);
    cfg_write(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE, 32'd2);
    commit_streams(12_000);
    run_until(now() + ns_fixed(3 * PENDING_CYCLE));
    rest_ports(1);

    // every frame came from the copy in force at its time, as the model chose it; count the copies
    foreach (sb.captured[i]) begin
      string key;
      key = $sformatf("stream %0d len %0d", sb.captured[i].stream, sb.captured[i].len);
      versions_seen[key] = versions_seen.exists(key) ? versions_seen[key] + 1 : 1;
    end
    foreach (versions_seen[key]) $display("FIGURE commit_pending_writes %s frames %0d", key, versions_seen[key]);
    expect_true(versions_seen.exists("stream 2 len 120") && versions_seen.exists("stream 2 len 150"),
                "commit_pending_writes: stream 2 did not send both copies");
    expect_true(versions_seen.exists("stream 3 len 70") && versions_seen.exists("stream 3 len 90"),
                "commit_pending_writes: stream 3 did not send both copies");
    foreach (versions_seen[key]) begin
      expect_true(key != "stream 2 len 200", "commit_pending_writes: a refused descriptor write took effect");
    end
    sb.check_sequence_end();
  endtask
