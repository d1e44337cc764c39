  task automatic expect_counter(int unsigned addr, longint expected, string what);
    longint value;
    read_counter(addr, value);
    expect_true(value == expected, $sformatf("%s is %0d, expected %0d", what, value, expected));
  endtask

  // a stream whose every committed copy is background, and one with copies of both classes
  function automatic bit only_background(int stream);
    bit ports[int];
    sb.be_ports(stream, ports);
    if (ports.size() == 0) return 0;
    for (int i = 0; i < model.desc_hist[stream].size(); i++) if (!model.desc_hist[stream][i].desc.be()) return 0;
    return 1;
  endfunction

  function automatic bit both_classes(int stream);
    bit ports[int];
    sb.be_ports(stream, ports);
    return ports.size() != 0 && !only_background(stream);
  endfunction

  // Flushed counters at rest, after a snapshot. A stream counts the frames that time steps flushed,
  // as the model took them, and its background frames flushed at the head of their buffer: at least
  // those its numbers skipped, and at most as many more as can have left its pool after its last
  // frame sent. A port counts the frames its steps flushed and the background frames of its
  // streams, and a stream with background copies on several ports can have counted on any of them.
  task automatic check_flushed_at_rest(string what);
    longint low[PORTS];
    longint high[PORTS];
    longint port_total;
    longint stream_total;
    port_total = 0;
    stream_total = 0;
    for (int p = 0; p < PORTS; p++) begin
      low[p] = 0;
      high[p] = 0;
    end
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    foreach (model.desc_hist[stream]) begin
      longint value;
      longint steps;
      longint least;
      longint most;
      bit ports[int];
      read_counter(WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE + SS_FLUSHED, value);
      steps = model.flushed_count.exists(stream) ? model.flushed_count[stream] : 0;
      sb.be_ports(stream, ports);
      if (ports.size() == 0) begin
        expect_true(value == steps, $sformatf("%s stream %0d SS_FLUSHED is %0d, the steps flushed %0d", what, stream,
                                              value, steps));
        continue;
      end
      sb.be_flush_range(stream, word, least, most);
      expect_true(value - steps >= least && value - steps <= most,
                  $sformatf("%s stream %0d SS_FLUSHED is %0d, the steps flushed %0d and the head %0d to %0d", what,
                            stream, value, steps, least, most));
      stream_total += value - steps;
      foreach (ports[p]) begin
        if (ports.size() == 1) low[p] += value - steps;
        high[p] += value - steps;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      longint value;
      port_counter(p, S_FLUSHED, value);
      $display("FIGURE %s port %0d flushed %0d by steps %0d background %0d to %0d", what, p, value,
               sb.step_flushed[p], low[p], high[p]);
      expect_true(value - sb.step_flushed[p] >= low[p] && value - sb.step_flushed[p] <= high[p],
                  $sformatf("%s port %0d S_FLUSHED is %0d, the steps flushed %0d and its background streams %0d to %0d",
                            what, p, value, sb.step_flushed[p], low[p], high[p]));
      port_total += value - sb.step_flushed[p];
    end
    expect_true(port_total == stream_total,
                $sformatf("%s: ports counted %0d background frames flushed, streams %0d", what, port_total,
                          stream_total));
  endtask

  // At the end of a test with background streams, their flushed counters against the frames their
  // numbers skipped, whether or not the traffic rests. Time steps never flush background frames,
  // so a stream that only ever ran in the background counts these alone. A stream that changed
  // class adds the frames steps flushed, which the model knows when it took every step, as the
  // time-triggered streams show.
  task automatic check_background_flushed_at_end();
    int background[$];
    int mixed[$];
    longint value[int];
    bit steps_known;
    if (loopback || sb.expect_faults || rst_core_n !== 1'b1 || rst_host_n !== 1'b1) return;
    foreach (model.desc_hist[stream]) begin
      if (only_background(stream)) background.push_back(stream);
      else if (both_classes(stream)) mixed.push_back(stream);
    end
    if (background.size() == 0 && mixed.size() == 0) return;
    repeat (2 * STAT_DELAY_WORDS) @(posedge clk_core);
    check_received();
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    steps_known = 1;
    foreach (model.desc_hist[stream]) begin
      bit ports[int];
      sb.be_ports(stream, ports);
      if (ports.size() != 0 || mixed.size() != 0) begin
        read_counter(WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE + SS_FLUSHED, value[stream]);
      end
      if (ports.size() == 0 && mixed.size() != 0) begin
        if (value[stream] != (model.flushed_count.exists(stream) ? model.flushed_count[stream] : 0)) steps_known = 0;
      end
    end
    if (!steps_known) begin
      $display("tb: flushed counters of %0d streams in both classes not checked, %s", mixed.size(),
               "steps flushed frames that the model did not take");
      mixed.delete();
    end
    foreach (mixed[i]) background.push_back(mixed[i]);
    foreach (background[i]) begin
      longint steps;
      longint least;
      longint most;
      int stream;
      stream = background[i];
      steps = model.flushed_count.exists(stream) ? model.flushed_count[stream] : 0;
      sb.be_flush_range(stream, word, least, most);
      if (least != 0 || value[stream] != steps) begin
        $display("FIGURE background_flushed stream %0d counted %0d steps %0d numbers skipped %0d bound %0d", stream,
                 value[stream], steps, least, most);
      end
      expect_true(value[stream] - steps >= least && value[stream] - steps <= most,
                  $sformatf("stream %0d SS_FLUSHED is %0d at the end, the steps flushed %0d and the head %0d to %0d",
                            stream, value[stream], steps, least, most));
    end
  endtask

  // stop a port's calendar with an idle one, so the counters come to rest
  task automatic stop_calendar(int port, output fixed_t swap);
    longint none_offset[$];
    int none_stream[$];
    wait_calendar_idle(port);
    write_calendar(port, to_fixed('{sec: 11, ns: 0}), 1_000, none_offset, none_stream);
    commit_calendar(port, 5_000, 0, CR_NONE, swap);
  endtask

  task automatic wait_irq(bit level, int host_cycles, string what);
    for (int i = 0; i < host_cycles && irq !== level; i++) @(posedge clk_host);
    expect_true(irq === level, $sformatf("irq is %b, expected %b %s", irq, level, what));
  endtask

  // counters against the scoreboard, a snapshot under traffic, the timestamp fifo and irq
  task automatic test_stats();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t stop_swap;
    fixed_t latest;
    longint issued;
    longint answered;
    longint counted;
    int lower;
    int upper;
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] snapshots;
    int ts_total;
    int kept;

    watchdog_words = 700_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);

    // timestamped streams on port 0, enough to overflow the fifo
    for (int i = 0; i < 3; i++) begin
      s = stream_default(i, 0, i % 2, 64 + 40 * i);
      s.ts = (i != 2);
      write_stream_desc(s);
    end
    offset = '{100, 350, 600, 850, 1_100, 1_350, 1_600, 1_850};
    stream = '{0, 1, 2, 0, 1, 2, 0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 2_000, offset, stream);

    // one stream on port 1 for every drop reason
    s = stream_default(10, 1, 0, 64);
    s.disabled = 1;
    write_stream_desc(s);
    s = stream_default(11, 2, 0, 64);
    write_stream_desc(s);
    s = stream_default(12, 1, 0, 64);
    s.start = to_fixed('{sec: 12, ns: 0});
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(13, 1, 0, 64, 64));
    s = stream_default(14, 1, 1, 300);
    write_stream_desc(s);
    s = stream_default(15, 1, 0, 64);
    s.stop = to_fixed('{sec: 11, ns: 40_000});
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(16, 1, 0, 64, 500));
    offset = '{200, 1_200, 2_200, 3_200, 4_200, 5_200};
    stream = '{10, 11, 12, 13, 14, 15};
    write_calendar(1, to_fixed('{sec: 11, ns: 0}), 8_000, offset, stream);

    // an entry of port 2 past the cycle time is skipped once per cycle
    write_stream_desc(stream_default(20, 2, 1, 128));
    write_stream_desc(be_stream_cfg(21, 2, 0, 64, 300));
    offset = '{500, 3_000, 5_005};
    stream = '{20, 20, 20};
    write_calendar(2, to_fixed('{sec: 11, ns: 0}), 5_000, offset, stream);

    // two long frames of port 3 300 ns apart, so the second leaves late every cycle
    write_stream_desc(stream_default(30, 3, 1, 1518));
    write_stream_desc(stream_default(31, 3, 0, 1518));
    offset = '{1_000, 1_300};
    stream = '{30, 31};
    write_calendar(3, to_fixed('{sec: 11, ns: 0}), 6_000, offset, stream);
    start_traffic(PORTS, swap);
    enable_slot(1, 0, 16, 0, 128, 2048, 0, 0, 500);
    enable_slot(2, 7, 21, 1, 0, 0, 8, 64, 300);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), 32'(1 << IRQ_TS));
    run_until(swap + ns_fixed(60_000));

    // a snapshot under traffic holds, per stream, between the frames surely and possibly counted
    check_received();
    host.read(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT_STATUS), snapshots, resp);
    issued = word;
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    answered = word;
    host.expect_read(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT_STATUS), 32'(16'(snapshots + 1)), 32'hFFFF);
    run_until(now() + ns_fixed(3_000));
    for (int i = 0; i < 5; i++) begin
      int stream_id;
      int port;
      stream_id = (i == 0) ? 0 : (i == 1) ? 14 : (i == 2) ? 20 : (i == 3) ? 31 : 16;
      port = (i == 0) ? 0 : (i == 2) ? 2 : (i == 3) ? 3 : 1;
      read_counter(WIN_STAT_STRM_BASE + stream_id * STAT_STRM_STRIDE + SS_FRAMES, counted);
      counted_bounds(port, stream_id, issued, answered, lower, upper);
      expect_true(counted >= lower && counted <= upper,
                  $sformatf("stream %0d snapshot frames %0d, %0d to %0d expected", stream_id, counted, lower, upper));
      expect_true(upper > 0, $sformatf("stream %0d sent nothing before the snapshot", stream_id));
    end
    run_until(swap + ns_fixed(200_000));

    // bring every port to rest
    disable_slot(1, 0);
    disable_slot(2, 7);
    latest = '0;
    for (int p = 0; p < PORTS; p++) begin
      stop_calendar(p, stop_swap);
      if (stop_swap > latest) latest = stop_swap;
    end
    run_until(latest + ns_fixed(10_000));
    for (int p = 0; p < PORTS; p++) void'(sb.check_missing(p, latest + ns_fixed(1_000_000)));
    check_received();

    // per-port counters at rest
    for (int p = 0; p < PORTS; p++) begin
      int unsigned base;
      base = WIN_STAT_PORT_BASE + p * STAT_PORT_STRIDE;
      expect_counter(base + S_FRAMES, sb.tt_frames[p] + sb.be_frames[p], $sformatf("port %0d S_FRAMES", p));
      expect_counter(base + S_BYTES, sb.bytes_sent[p], $sformatf("port %0d S_BYTES", p));
      expect_counter(base + S_LATE, sb.late[p], $sformatf("port %0d S_LATE", p));
      expect_counter(base + S_BE_FRAMES, sb.be_frames[p], $sformatf("port %0d S_BE_FRAMES", p));
      expect_counter(base + S_SKIPPED, model.engine[p].skipped, $sformatf("port %0d S_SKIPPED", p));
      expect_counter(base + S_DROPPED, model.dropped[p], $sformatf("port %0d S_DROPPED", p));
    end
    expect_true(sb.late[3] > 10, $sformatf("port 3 sent %0d late frames", sb.late[3]));
    expect_true(model.dropped[1] > 20, $sformatf("port 1 dropped %0d requests", model.dropped[1]));
    expect_true(model.engine[2].skipped > 10, $sformatf("port 2 skipped %0d entries", model.engine[2].skipped));

    // per-stream counters through a snapshot at rest
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    foreach (sb.stream_frames[stream_id]) begin
      int unsigned base;
      base = WIN_STAT_STRM_BASE + stream_id * STAT_STRM_STRIDE;
      expect_counter(base + SS_FRAMES, sb.stream_frames[stream_id], $sformatf("stream %0d SS_FRAMES", stream_id));
      expect_counter(base + SS_BYTES, sb.stream_bytes[stream_id], $sformatf("stream %0d SS_BYTES", stream_id));
      expect_counter(base + SS_LATE, sb.stream_late[stream_id], $sformatf("stream %0d SS_LATE", stream_id));
    end
    check_flushed_at_rest("stats");

    // the fifo keeps the first 512 entries and counts the rest as overflow of port 0
    ts_total = sb.ts_log[0].size();
    kept = ts_total < CFG.ts_depth ? ts_total : CFG.ts_depth;
    $display("FIGURE stats timestamps %0d kept %0d overflow %0d", ts_total, kept, ts_total - kept);
    expect_true(ts_total > CFG.ts_depth, $sformatf("only %0d timestamped frames", ts_total));
    for (int p = 1; p < PORTS; p++) expect_true(sb.ts_log[p].size() == 0, "timestamps on a port without TS streams");
    expect_counter(WIN_STAT_PORT_BASE + S_TS_OVERFLOW, ts_total - kept, "port 0 S_TS_OVERFLOW");
    host.expect_read(22'(WIN_TS_BASE + T_STATUS), 32'(kept), 32'h3FF);
    wait_irq(1, 20, "with IRQ_TS enabled and the fifo not empty");
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1 << IRQ_TS));
    host.expect_read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1 << IRQ_TS), 32'(1 << IRQ_TS));
    for (int i = 0; i < kept; i++) begin
      ts_entry_t e;
      e = sb.ts_log[0][i];
      host.expect_read(22'(WIN_TS_BASE + T_ID), {e.late, 13'h0, 2'd0, 4'h0, 12'(e.stream)});
      host.expect_read(22'(WIN_TS_BASE + T_SEQ), e.seq);
      host.expect_read(22'(WIN_TS_BASE + T_SEC_HI), 32'(e.launch.sec[47:32]));
      host.expect_read(22'(WIN_TS_BASE + T_SEC_LO), e.launch.sec[31:0]);
      host.expect_read(22'(WIN_TS_BASE + T_NS), e.launch.ns);
      host.write_ok(22'(WIN_TS_BASE + T_POP), 32'd1);
      if (host.errors > 20) break;
    end
    host.expect_read(22'(WIN_TS_BASE + T_STATUS), 32'd0, 32'h3FF);
    host.expect_read(22'(WIN_TS_BASE + T_ID), 32'd0);
    host.expect_read(22'(WIN_TS_BASE + T_SEQ), 32'd0);
    host.write_ok(22'(WIN_TS_BASE + T_POP), 32'd1, 1);
    wait_irq(0, 20, "with the timestamp fifo empty");

    // commit events set their status bits, irq follows the enable, and a write of one clears
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), data, resp);
    expect_true(data[3:0] == 4'hF && data[IRQ_STRM_DONE], $sformatf("G_IRQ_STATUS %03x after the commits", data));
    expect_true(irq === 1'b0, "irq with no enabled status bit");
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), 32'(1 << IRQ_CAL_DONE + 2));
    wait_irq(1, 20, "with IRQ_CAL_DONE of port 2 enabled");
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1 << IRQ_CAL_DONE + 2));
    wait_irq(0, 20, "after clearing IRQ_CAL_DONE of port 2");
    host.expect_read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'h0, 32'(1 << IRQ_CAL_DONE + 2));
    commit_streams(-1_000, 1);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), 32'(1 << IRQ_STRM_REFUSED));
    wait_irq(1, 20, "after a refused stream commit");
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'hFFF);
    wait_irq(0, 20, "after clearing every status bit");
  endtask
