  // stream commit at an absolute change time
  task automatic commit_streams_at(fixed_t change, bit wait_done, string what);
    logic [1:0] state;
    logic [2:0] reason;
    cfg_flush();
    write_time_host(WIN_GLOBAL_BASE + G_STRM_CHANGE_SEC_HI, change);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_STRM_COMMIT), 32'd1);
    read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
    if (state != CS_PENDING && state != CS_DONE) begin
      expect_true(0, $sformatf("%s: stream commit at %s has state %0d reason %0d", what, time_str(change), state,
                               reason));
      return;
    end
    model.strm_commit(change);
    $display("tb: %s: stream commit at %s", what, time_str(change));
    if (!wait_done) return;
    run_until(change);
    wait_commit_done(-1, what);
  endtask

  // Each port of the class tests runs a filler, stream 1 that starts time-triggered and stream 2
  // that starts in the background, each named by a background slot as well. The filler of port 1
  // is a jumbo frame, so the entries behind it leave about 3 us late.
  localparam longint CLASS_CYCLE = 5_000;

  function automatic int class_stream(int port, int k);
    return port * 16 + k;
  endfunction

  function automatic stream_cfg_t class_cfg(int port, int k, bit be);
    stream_cfg_t s;
    case (k)
      0: begin
        s = stream_default(class_stream(port, 0), port, 0, (port % 2 == 0) ? 1518 : LEN_MAX);
        s.pay_mode = PAY_PRBS31;
      end
      1: begin
        s = stream_default(class_stream(port, 1), port, 2, 100);
        s.len_mode = LEN_INCR;
        s.len_max = 140;
        s.pay_mode = PAY_PRBS15;
      end
      default: begin
        s = stream_default(class_stream(port, 2), port, 1, 80);
        s.len_mode = LEN_RAND;
        s.len_max = 200;
        s.pay_mode = PAY_PRBS23;
      end
    endcase
    s.be = be;
    return s;
  endfunction

  // stream 1 in the background and stream 2 time-triggered when flipped
  function automatic void class_write(int ports, bit flipped);
    for (int p = 0; p < ports; p++) begin
      write_stream_desc(class_cfg(p, 1, flipped));
      write_stream_desc(class_cfg(p, 2, !flipped));
    end
  endfunction

  function automatic void class_calendar(int port);
    longint offset[$];
    int kind[$];
    int stream[$];
    if (port % 2 == 0) begin
      offset = '{100, 160, 260, 1_700, 1_800, 2_600, 2_660, 3_400, 4_200, 4_300};
      kind = '{0, 1, 2, 1, 2, 0, 1, 2, 1, 2};
    end else begin
      offset = '{100, 160, 260, 1_700, 1_800, 3_400, 3_500, 4_200, 4_300};
      kind = '{0, 1, 2, 1, 2, 1, 2, 1, 2};
    end
    foreach (kind[i]) stream.push_back(class_stream(port, kind[i]));
    write_calendar(port, to_fixed('{sec: 11, ns: 0}), CLASS_CYCLE, offset, stream);
  endfunction

  task automatic class_start(int ports, output fixed_t swap);
    step_templates();
    for (int p = 0; p < ports; p++) begin
      write_stream_desc(class_cfg(p, 0, 0));
      class_calendar(p);
    end
    class_write(ports, 0);
    start_traffic(ports, swap);
    for (int p = 0; p < ports; p++) begin
      enable_slot(p, 0, class_stream(p, 1), 0, 96, 2048, 0, 0, 400);
      enable_slot(p, 1, class_stream(p, 2), 0, 96, 2048, 0, 0, 400);
    end
  endtask

  // frames of a stream sent so far in either class
  function automatic void class_counts(int stream, output longint tt, output longint be);
    be = sb.stream_be_frames.exists(stream) ? sb.stream_be_frames[stream] : 0;
    tt = (sb.stream_frames.exists(stream) ? sb.stream_frames[stream] : 0) - be;
  endfunction

  longint class_tt_before[int];
  longint class_be_before[int];

  function automatic void class_mark(int ports);
    for (int p = 0; p < ports; p++) begin
      for (int k = 1; k < 3; k++) begin
        int stream;
        stream = class_stream(p, k);
        class_counts(stream, class_tt_before[stream], class_be_before[stream]);
      end
    end
  endfunction

  // every changed stream has sent frames of its new class since the mark
  function automatic void class_expect(string what, int ports, bit flipped);
    for (int p = 0; p < ports; p++) begin
      for (int k = 1; k < 3; k++) begin
        int stream;
        bit be;
        longint tt;
        longint be_frames;
        stream = class_stream(p, k);
        be = (k == 1) ? flipped : !flipped;
        class_counts(stream, tt, be_frames);
        $display("tb: %s: stream %0d sent %0d time-triggered and %0d background frames since the change", what, stream,
                 tt - class_tt_before[stream], be_frames - class_be_before[stream]);
        if (be) begin
          expect_true(be_frames - class_be_before[stream] >= 2,
                      $sformatf("%s: stream %0d sent %0d background frames after it became background", what, stream,
                                be_frames - class_be_before[stream]));
        end else begin
          expect_true(tt - class_tt_before[stream] >= 2,
                      $sformatf("%s: stream %0d sent %0d time-triggered frames after it became time-triggered", what,
                                stream, tt - class_tt_before[stream]));
        end
      end
    end
  endfunction

  task automatic class_finish(string name, int ports);
    for (int p = 0; p < ports; p++) begin
      disable_slot(p, 0);
      disable_slot(p, 1);
    end
    run_until(now() + ns_fixed(15_000));
    for (int p = 0; p < ports; p++) begin
      void'(sb.check_missing(p, now() - ns_fixed(5_000)));
      expect_true(sb.late[p] > 0, $sformatf("%s: port %0d sent no frame late", name, p));
      expect_true(sb.late_unforced[p] == 0, $sformatf("%s: port %0d sent %0d frames late on a free wire", name, p,
                                                      sb.late_unforced[p]));
    end
    $display("FIGURE %s sequence_checks %0d late %0d %0d background %0d %0d", name, sb.seq_checked, sb.late[0],
             sb.late[1], sb.be_frames[0], sb.be_frames[1]);
    expect_true(sb.seq_checked >= 200, $sformatf("%s: only %0d sequence numbers checked", name, sb.seq_checked));
    sb.check_sequence_end();
  endtask

  // class changes with the change time at several points of the cycle: on a boundary, on an
  // entry of stream 1, just after it, just before an entry of stream 2, on the filler and at the
  // last nanosecond of the cycle
  task automatic test_class_change();
    longint offsets[6] = '{0, 160, 161, 259, 2_600, 4_999};
    fixed_t swap;
    fixed_t change;
    bit flipped;
    watchdog_words = 2_000_000;
    sb.strict_on_time = 1;
    boot();
    class_start(2, swap);
    run_until(swap + ns_fixed(15_000));
    flipped = 0;
    foreach (offsets[i]) begin
      string what;
      what = $sformatf("class_change_%0d", i);
      flipped = !flipped;
      class_write(2, flipped);
      class_mark(2);
      change = first_boundary(to_fixed('{sec: 11, ns: 0}), CLASS_CYCLE, word_time(now()) + ns_fixed(14_000)) +
               ns_fixed(offsets[i]);
      commit_streams_at(change, 1, what);
      run_until(change + ns_fixed(12_000));
      class_expect(what, 2, flipped);
    end
    class_finish("class_change", 2);
  endtask

  // a forward step from 2 us before the change time over it, then a backward step from 1.5 us
  // after the next change time to before it, while old-copy frames behind the jumbo filler of
  // port 1 are still staged and new background frames have been built
  task automatic test_class_change_step();
    fixed_t swap;
    fixed_t change;
    fixed_t fire_at;
    fixed_t event_old;
    logic [1:0] state;
    logic [2:0] reason;
    watchdog_words = 2_000_000;
    sb.strict_on_time = 1;
    boot();
    class_start(2, swap);
    run_until(swap + ns_fixed(15_000));

    class_write(2, 1);
    class_mark(2);
    change = first_boundary(to_fixed('{sec: 11, ns: 0}), CLASS_CYCLE, word_time(now()) + ns_fixed(30_000)) +
             ns_fixed(1_000);
    commit_streams_at(change, 0, "class_change_step_forward");
    step_checked_at("class_change_step_forward", 5_000, change - ns_fixed(2_000), 0, 0, 0, fire_at, event_old);
    expect_true(event_old < change, $sformatf("class_change_step: forward step at %s, after the change time %s",
                                              time_str(event_old), time_str(change)));
    run_until(now() + ns_fixed(2_000));
    wait_commit_done(-1, "class_change_step_forward");
    run_until(now() + ns_fixed(15_000));
    class_expect("class_change_step_forward", 2, 1);

    class_write(2, 0);
    class_mark(2);
    change = first_boundary(to_fixed('{sec: 11, ns: 0}), CLASS_CYCLE, word_time(now()) + ns_fixed(30_000)) +
             ns_fixed(1_000);
    commit_streams_at(change, 0, "class_change_step_back");
    step_checked_at("class_change_step_back", -5_000, change + ns_fixed(1_500), 0, 0, 0, fire_at, event_old);
    expect_true(event_old > change, $sformatf("class_change_step: backward step at %s, before the change time %s",
                                              time_str(event_old), time_str(change)));

    // the commit was done before the event, so the new copies hold in the new time line too
    read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
    expect_true(state == CS_DONE, $sformatf("class_change_step: stream commit state %0d after the backward step", state));
    run_until(now() + ns_fixed(15_000));
    class_expect("class_change_step_back", 2, 0);
    class_finish("class_change_step", 2);
    print_step_summary("class_change_step");
  endtask

  // Streams 4 and 5 move from port 0 to port 1 and change their PRBS order. Each cycle of port 0
  // opens with 4,000 entries of a disabled stream, 1 ns apart. The engine emits one entry a core
  // cycle, so it reaches the old-copy entries behind them about 6.2 us into the cycle. The new-copy
  // entries of port 1 lie 4.6 to 4.9 us into the cycle and are emitted 4 us earlier. With the
  // change time 4.5 us into a cycle the first new-copy frames are built before the last old-copy
  // ones, and no frame of either stream is built for several microseconds after those.
  localparam longint MOVE_CYCLE = 24_000;
  localparam longint MOVE_CHANGE_AT = 4_500;
  localparam int     MOVE_BURST = 4_000;

  function automatic stream_cfg_t move_cfg(int stream, bit moved);
    stream_cfg_t s;
    if (stream == 4) begin
      s = stream_default(4, moved ? 1 : 0, 0, 128);
      s.pay_mode = moved ? PAY_PRBS7 : PAY_PRBS31;
    end else begin
      s = stream_default(5, moved ? 1 : 0, 1, 200);
      s.len_mode = LEN_INCR;
      s.len_max = 260;
      s.pay_mode = moved ? PAY_PRBS15 : PAY_PRBS23;
    end
    return s;
  endfunction

  task automatic test_port_move_prbs();
    longint offset[$];
    int stream[$];
    stream_cfg_t s;
    fixed_t swap;
    fixed_t base;
    fixed_t change;
    logic [31:0] first_new_seq[int];
    int old_after[int];
    int new_frames[int];
    bit seed_checked[int];
    watchdog_words = 1_500_000;
    sb.strict_on_time = 1;

    // old-copy frames of port 0 leave late behind its calendar, not behind the wire
    sb.lenient_port[0] = 1;
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    s = stream_default(0, 0, 1, 1518);
    s.pay_mode = PAY_INCR;
    write_stream_desc(s);
    write_stream_desc(move_cfg(4, 0));
    write_stream_desc(move_cfg(5, 0));
    s = stream_default(8, 1, 0, 64);
    s.pay_mode = PAY_PRBS15;
    write_stream_desc(s);
    s = stream_default(9, 0, 0, 64);
    s.disabled = 1;
    write_stream_desc(s);
    for (int j = 0; j < MOVE_BURST; j++) begin
      offset.push_back(j);
      stream.push_back(9);
    end
    offset = {offset, 4_010, 4_020, 4_030, 4_040, 12_000};
    stream = {stream, 4, 5, 4, 5, 0};
    write_calendar(0, base, MOVE_CYCLE, offset, stream);
    offset = '{500, 4_600, 4_700, 4_800, 4_900, 16_000};
    stream = '{8, 4, 5, 4, 5, 8};
    write_calendar(1, base, MOVE_CYCLE, offset, stream);
    sb.capture_stream[4] = 1;
    sb.capture_stream[5] = 1;
    start_traffic(2, swap);
    run_until(swap + ns_fixed(3 * MOVE_CYCLE));

    write_stream_desc(move_cfg(4, 1));
    write_stream_desc(move_cfg(5, 1));
    change = first_boundary(base, MOVE_CYCLE, word_time(now()) + ns_fixed(12_000)) + ns_fixed(MOVE_CHANGE_AT);
    commit_streams_at(change, 1, "port_move_prbs");
    run_until(change + ns_fixed(3 * MOVE_CYCLE));
    rest_ports(2);

    // old-copy frames of the cycle of the change left after the first new-copy frames and carry
    // later numbers, so they were built after them, and the first new-copy frame of each stream
    // carries the new generator from its seed
    foreach (sb.captured[i]) begin
      stg_frame f;
      f = sb.captured[i];
      if (f.sched >= change) begin
        expect_true(f.port == 1, $sformatf("port_move_prbs: %s after the change", f.describe()));
        if (!first_new_seq.exists(f.stream)) first_new_seq[f.stream] = f.seq;
        new_frames[f.stream] = (new_frames.exists(f.stream) ? new_frames[f.stream] : 0) + 1;
        if (!seed_checked.exists(f.stream)) begin
          int order;
          order = (f.stream == 4) ? 7 : 15;
          seed_checked[f.stream] = 1;
          expect_true(prbs_seed_matches(f, order, prbs_tap(order), (f.stream == 4) ? 34 : 62, f.len - 5),
                      $sformatf("port_move_prbs: first new-copy frame of stream %0d is not PRBS-%0d from its seed",
                                f.stream, order));
        end
      end else begin
        expect_true(f.port == 0, $sformatf("port_move_prbs: %s before the change", f.describe()));
        if (first_new_seq.exists(f.stream)) begin
          old_after[f.stream] = (old_after.exists(f.stream) ? old_after[f.stream] : 0) + 1;
          expect_true(f.seq > first_new_seq[f.stream],
                      $sformatf("port_move_prbs: %s was built before the first new-copy frame, sequence %0d", f.describe(),
                                first_new_seq[f.stream]));
        end
      end
    end
    for (int id = 4; id < 6; id++) begin
      $display("FIGURE port_move_prbs stream %0d old-copy frames after the first new one %0d new-copy frames %0d", id,
               old_after.exists(id) ? old_after[id] : 0, new_frames.exists(id) ? new_frames[id] : 0);
      expect_true(old_after.exists(id) && old_after[id] == 2,
                  $sformatf("port_move_prbs: stream %0d sent %0d old-copy frames after its first new-copy frame, 2 expected",
                            id, old_after.exists(id) ? old_after[id] : 0));
      expect_true(new_frames.exists(id) && new_frames[id] >= 6,
                  $sformatf("port_move_prbs: stream %0d sent %0d new-copy frames", id,
                            new_frames.exists(id) ? new_frames[id] : 0));
    end
    expect_true(sb.late[0] > 0, "port_move_prbs: port 0 sent no frame late");
    sb.check_sequence_end();
  endtask
