  // the specification gives no figure for the interrupt's synchronizer, so four host cycles are
  // allowed on top of the 2,000-cycle bound
  localparam longint STEP_CYCLES_MAX = 2_000;
  localparam longint IRQ_CROSSING_CYCLES = 16;

  // first core word with irq high while a step is watched
  bit     step_irq_armed = 0;
  longint step_irq_word = -1;

  always @(posedge clk_core) begin
    if (step_irq_armed && step_irq_word < 0 && irq === 1'b1) step_irq_word = word;
  end

  // state carried from the start of a step to its check
  longint      step_flushed_before[PORTS];
  longint      step_stream_flushed_before[int];
  logic [31:0] step_irq_enable;
  logic [3:0]  step_epoch_before;
  longint      step_sequence_cycles[$];

  function automatic void check_record(int p, stg_rx_record r);
    sb.check_frame(p, r.data, r.start_word, r.term_byte);
    frame_start[p].push_back(r.start_word);
    frame_end[p].push_back(r.term_byte / 8);
    frame_stream[p].push_back(sb.last_stream);
  endfunction

  function automatic bit is_background(int p, stg_rx_record r);
    byte unsigned body[$];
    int sig_off;
    int stream;
    body = r.data[0:r.data.size()-5];
    return sb.find_be_signature(p, body, body.size(), sig_off, stream);
  endfunction

  // the signature of a received frame names this stream, or the stream's frames carry none
  function automatic bit names_stream(stg_rx_record r, int stream, fixed_t sched);
    int offset;
    logic [15:0] flags;
    offset = model.sig_offset(stream, sched);
    if (offset < 0 || offset + SIG_BYTES > r.data.size() - 4) return 1;
    flags = 16'(get_be(r.data, offset + SIG_FLAGS_OFF, 2));
    return flags[3:0] == SIG_MAGIC && int'(get_be(r.data, offset + SIG_STREAM_OFF, 2)) == stream;
  endfunction

  // Flushed counters of every port and of every stream the model knows, at the instant of one
  // snapshot. A background frame flushed at the head of its buffer counts at any time, so the port
  // counters are read on both sides of the snapshot until the two reads agree.
  task automatic read_flushed_together(ref longint ports[PORTS], ref longint streams[int]);
    bit same;
    bit background;
    same = 0;
    background = 0;
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < 8; k++) background |= sb.slot[p][k].en;
    end
    for (int attempt = 0; attempt < 8 && !same; attempt++) begin
      for (int p = 0; p < PORTS; p++) port_counter(p, S_FLUSHED, ports[p]);
      host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
      same = 1;
      // with no slot enabled nothing is flushed outside a step, and the second read would only
      // delay a step that a test times against a change time
      if (!background) break;
      for (int p = 0; p < PORTS; p++) begin
        longint again;
        port_counter(p, S_FLUSHED, again);
        if (again != ports[p]) same = 0;
      end
    end
    expect_true(same, "flushed counters of the ports moved around each of 8 snapshots");
    streams.delete();
    foreach (model.desc_hist[stream]) begin
      longint value;
      read_counter(WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE + SS_FLUSHED, value);
      streams[stream] = value;
    end
  endtask

  // Background frames flushed at the head of their buffers between the reads before and after a
  // step, per port, and the frames the step flushed. A stream that only ever ran in the background
  // counts these alone, on the port of its latest copy. A stream that changed class counts on its
  // port what its rise exceeds among the frames the model flushes for the step.
  function automatic void step_split_flushed(const ref longint ports[PORTS], const ref longint streams[int],
                                             output longint steps[PORTS], output longint background[PORTS]);
    for (int p = 0; p < PORTS; p++) background[p] = 0;
    foreach (streams[stream]) begin
      longint rise;
      rise = streams[stream] - (step_stream_flushed_before.exists(stream) ? step_stream_flushed_before[stream] : 0);
      if (only_background(stream)) background[model.desc_hist[stream][$].desc.port()] += rise;
    end
    for (int p = 0; p < PORTS; p++) steps[p] = ports[p] - step_flushed_before[p] - background[p];
    foreach (streams[stream]) begin
      bit be_ports[int];
      int port;
      int ahead[int];
      longint rise;
      longint excess;
      if (!both_classes(stream)) continue;
      sb.be_ports(stream, be_ports);
      port = model.desc_hist[stream][$].desc.port();
      if (be_ports.size() != 1 || !be_ports.exists(port) || steps[port] <= 0) continue;
      rise = streams[stream] - (step_stream_flushed_before.exists(stream) ? step_stream_flushed_before[stream] : 0);
      model.tt_streams_ahead(port, sb.held[port], int'(steps[port]), ahead);
      excess = rise - (ahead.exists(stream) ? ahead[stream] : 0);
      if (excess > 0) begin
        background[port] += excess;
        steps[port] -= excess;
      end
    end
  endfunction

  task automatic read_epoch(output logic [3:0] epoch, output bit busy);
    logic [31:0] data;
    logic [1:0] resp;
    host.read(22'(WIN_PTC_BASE + P_STATUS), data, resp);
    epoch = data[7:4];
    busy = data[0];
  endtask

  // counters, epoch and interrupt before the event; only IRQ_STEP_DONE drives irq while a step is watched
  task automatic step_prepare();
    logic [1:0] resp;
    bit busy;
    longint started;
    started = word;
    read_flushed_together(step_flushed_before, step_stream_flushed_before);
    read_epoch(step_epoch_before, busy);
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), step_irq_enable, resp);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), 32'(1 << IRQ_STEP_DONE));
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1 << IRQ_STEP_DONE));
    wait_irq(0, 20, "before the step with only IRQ_STEP_DONE enabled");
    check_received();
    checking = 0;
    step_irq_word = -1;
    step_irq_armed = 1;
    $display("tb: step prepared in %0d core cycles", word - started);
  endtask

  // past the last change time, start, stop and swap instant the entries of a port pass or drop alike in
  // every cycle, so two more cycles decide whether a restart gives any frame at all
  function automatic fixed_t restart_search_limit(int p, fixed_t from, longint cycle_max);
    fixed_t settled;
    settled = from;
    foreach (model.desc_hist[stream]) begin
      for (int i = 0; i < model.desc_hist[stream].size(); i++) begin
        stg_desc d;
        d = model.desc_hist[stream][i].desc;
        if (model.desc_hist[stream][i].change > settled) settled = model.desc_hist[stream][i].change;
        if (d.start() > settled) settled = d.start();
        if (d.has_stop() && d.stop() > settled) settled = d.stop();
      end
    end
    foreach (model.engine[p].history[i]) begin
      if (model.engine[p].history[i].swap > settled) settled = model.engine[p].history[i].swap;
    end
    return settled + ns_fixed(2 * cycle_max) + NS_ONE;
  endfunction

  // first time-triggered frame after the event names the restart point A: the first candidate in
  // [earliest, latest] whose first frame leaves in this frame's word, late ports allowing a later word
  task automatic step_restart_port(int p, stg_rx_record r, longint event_first, fixed_t old_time, fixed_t earliest,
                                   fixed_t latest, fixed_t horizon);
    fixed_t at;
    fixed_t chosen;
    fixed_t late_choice;
    bit found;
    bit late_found;
    int candidates;
    chosen = earliest;
    found = 0;
    late_found = 0;
    candidates = 0;
    at = earliest;
    while (at <= latest && !found && candidates < 64) begin
      int stream;
      fixed_t sched;
      fixed_t anchor;
      fixed_t next_at;
      longint sched_word;
      candidates++;
      if (model.restart_probe(p, at, old_time, horizon, stream, sched, anchor) && names_stream(r, stream, sched)) begin
        sched_word = sb.sched_word_of(p, sched, r.start_word);
        if (sched_word == r.start_word) begin
          chosen = at;
          found = 1;
        end else if (sb.lenient_port[p] && sched_word < r.start_word) begin
          late_choice = at;
          late_found = 1;
        end
      end
      next_at = (anchor >= at) ? anchor + NS_ONE : latest + NS_ONE;
      foreach (model.engine[p].history[i]) begin
        if (model.engine[p].history[i].swap > at && model.engine[p].history[i].swap < next_at) next_at = model.engine[p].history[i].swap;
      end
      at = next_at;
    end
    if (!found && late_found) begin
      chosen = late_choice;
      found = 1;
    end
    expect_true(r.start_word >= sb.timeline[p].word_of(earliest),
                $sformatf("port %0d: a time-triggered frame left in word %0d at %s, %0d words after the event word and before %s",
                          p, r.start_word, time_str(gm.timeline.time_of(r.start_word)), r.start_word - event_first,
                          time_str(earliest)));
    expect_true(found, $sformatf("port %0d: the first time-triggered frame after the step, in word %0d at %s, is no restart of the calendar at a point from %s to %s",
                                 p, r.start_word, time_str(gm.timeline.time_of(r.start_word)), time_str(earliest),
                                 time_str(latest)));
    model.restart_engine(p, chosen, old_time);
    sb.restart_port(p);
    $display("tb: port %0d restarts at a point from %s, first frame in word %0d", p, time_str(chosen), r.start_word);
  endtask

  // one step with its checks
  task automatic step_checked(string name, longint offset_ns);
    longint event_at;
    step_prepare();
    gm.step(offset_ns, event_at);
    if (event_at < 0) begin
      expect_true(0, $sformatf("%s: step event not found on the time line", name));
      checking = 1;
      step_irq_armed = 0;
      return;
    end
    $display("tb: %s step of %0d ns at word %0d", name, offset_ns, event_at);
    step_finish(name, event_at, event_at, 1);
  endtask

  // commit phase of one port read just before a timed step fires
  int          phase_port = -1;
  logic [1:0]  phase_before_step;

  // one step fired at a point, or a time into the first cycle of a calendar that starts a lead after
  // the preparation; returns that point and the old time of the event word
  task automatic step_checked_at(string name, longint offset_ns, fixed_t base, longint cycle_ns, longint lead_ns,
                                 longint into_ns, output fixed_t fire_at, output fixed_t event_old_time);
    longint event_at;
    logic [31:0] previous;
    step_prepare();
    gm.step_magnitude(offset_ns);
    gm.event_count(previous);
    fire_at = (cycle_ns == 0) ? base : first_boundary(base, cycle_ns, word_time(now()) + ns_fixed(lead_ns)) +
                                       ns_fixed(into_ns);
    expect_true(now() < fire_at, $sformatf("%s: ready to fire only at %s, after %s", name, time_str(now()),
                                           time_str(fire_at)));
    wait_until(fire_at);
    if (phase_port >= 0) commit_phase(phase_port, phase_before_step);
    gm.step_command(offset_ns < 0);
    gm.locate_step(previous, offset_ns, event_at);
    if (event_at < 0) begin
      expect_true(0, $sformatf("%s: step event not found on the time line", name));
      checking = 1;
      step_irq_armed = 0;
      event_old_time = '0;
      return;
    end
    event_old_time = word_time(gm.timeline.time_of(event_at - 1) + gm.timeline.inc_at(event_at - 1));
    $display("tb: %s step of %0d ns at word %0d, old time %s", name, offset_ns, event_at, time_str(event_old_time));
    step_finish(name, event_at, event_at, 1);
  endtask

  function automatic void print_step_summary(string name);
    string text;
    text = "";
    foreach (step_sequence_cycles[i]) text = {text, $sformatf(" %0d", step_sequence_cycles[i])};
    $display("FIGURE step_lengths %s cycles%s sequence_checks %0d", name, text, sb.seq_checked);
  endfunction

  // time-triggered streams whose build state moves every frame, so a flushed frame shows in the next
  function automatic void visible_streams(int port, int first, int count, int tmpl_l2, int tmpl_udp, int len_min,
                                          bit fixed_len, ref int streams[$]);
    stg_pay_mode_e pay[4] = '{PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31};
    for (int i = 0; i < count; i++) begin
      stream_cfg_t s;
      s = stream_default(first + i, port, (i % 2 == 0) ? tmpl_l2 : tmpl_udp, len_min);
      s.pay_mode = pay[(i + port) % 4];
      s.len_mode = fixed_len ? LEN_FIXED : (i % 3 == 2) ? LEN_RAND : LEN_INCR;
      s.len_max = fixed_len ? len_min : len_min + 37 + 11 * i;
      if (i == 1) begin
        s.inj = INJ_SKIP_SEQ;
        s.inj_n = 5;
      end
      write_stream_desc(s);
      streams.push_back(s.stream);
    end
  endfunction

  function automatic void step_templates();
    mod_cfg_t none[$];
    mod_cfg_t mods[$];
    template_l2(0, none);
    template_udp(1, none);
    mods = '{
      '{op: MOD_INC, offset: 34, width: 2, step: 3, min: 2000, max: 2100, list_last: 0},
      '{op: MOD_RAND, offset: 5, width: 1, step: 0, min: 0, max: 255, list_last: 0},
      '{op: MOD_LIST, offset: 11, width: 1, step: 0, min: 0, max: 0, list_last: 6}
    };
    template_udp(2, mods);
  endfunction

  // a port with visible streams spread over a calendar and one background stream
  function automatic void step_port(int port, longint cycle_ns, int entries, longint first_ns, int be_stream);
    longint offset[$];
    int stream[$];
    int streams[$];
    visible_streams(port, port * 32, 6, 0, (port % 2 == 0) ? 2 : 1, 80 + 20 * port, 0, streams);
    spread_offsets(entries, cycle_ns, first_ns, offset);
    for (int j = 0; j < entries; j++) stream.push_back(streams[j % streams.size()]);
    write_calendar(port, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
    if (be_stream >= 0) write_stream_desc(be_stream_cfg(be_stream, port, 0, 64, 500));
  endfunction

  task automatic finish_ports(string name, int ports, longint tail_ns);
    run_until(now() + ns_fixed(tail_ns));
    for (int p = 0; p < ports; p++) void'(sb.check_missing(p, now() - ns_fixed(5_000)));
    for (int p = 0; p < ports; p++) begin
      if (!sb.lenient_port[p]) expect_true(sb.late[p] == 0, $sformatf("%s: port %0d sent %0d frames late", name, p, sb.late[p]));
      expect_true(sb.tt_frames[p] >= 10, $sformatf("%s: port %0d sent %0d time-triggered frames", name, p, sb.tt_frames[p]));
    end
    print_step_summary(name);
  endtask

  // a large forward step on four ports with background load, then one inside the lookahead
  task automatic test_step_forward();
    fixed_t swap;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    for (int p = 0; p < PORTS; p++) step_port(p, 10_000, 12, 150, p * 32 + 20);
    start_traffic(PORTS, swap);
    for (int p = 0; p < PORTS; p++) enable_slot(p, 1, p * 32 + 20, 0, 96, 2048, 0, 0, 500);
    run_until(swap + ns_fixed(25_000));
    step_checked("step_forward", 1_234_567);
    run_until(now() + ns_fixed(20_000));
    step_checked("step_forward_short", 2_503);
    run_until(now() + ns_fixed(5_000));
    for (int p = 0; p < PORTS; p++) disable_slot(p, 1);
    finish_ports("step_forward", PORTS, 20_000);
  endtask

  // jumbo pairs that overfill the time-triggered buffer and a jumbo background stream on every port;
  // the step goes back more than two cycles while the first jumbo frame is on the wire
  task automatic test_step_back_multi_cycle();
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t base;
    fixed_t first;
    fixed_t event_old;
    stream_cfg_t s;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    for (int p = 0; p < PORTS; p++) begin
      s = stream_default(p * 8, p, 1, LEN_MAX);
      s.pay_mode = PAY_PRBS31;
      write_stream_desc(s);
      s = stream_default(p * 8 + 1, p, 0, LEN_MAX);
      s.pay_mode = PAY_PRBS7;
      write_stream_desc(s);
      s = stream_default(p * 8 + 2, p, 2, 200);
      s.len_mode = LEN_INCR;
      s.len_max = 260;
      s.pay_mode = PAY_PRBS23;
      write_stream_desc(s);
      write_stream_desc(be_stream_cfg(p * 8 + 3, p, 1, LEN_MAX, LEN_MAX));
      offset = '{100, 3_060, 7_000, 7_400};
      stream = '{p * 8, p * 8 + 1, p * 8 + 2, p * 8 + 2};
      write_calendar(p, base, 12_000, offset, stream);
    end
    start_traffic(PORTS, swap);
    for (int p = 0; p < PORTS; p++) enable_slot(p, 4, p * 8 + 3, 0, 4096, 20_000, 0, 0, LEN_MAX);
    run_until(swap + ns_fixed(30_000));

    // fire 800 ns into the first jumbo frame of a cycle, while the second waits for space
    step_checked_at("step_back_multi_cycle", -(2 * 12_000 + 5_017), base, 12_000, 6_000, 900, first, event_old);
    first -= ns_fixed(800);
    expect_true(event_old >= first + ns_fixed(200) && event_old <= first + ns_fixed(2_900),
                $sformatf("step landed at %s, outside the first jumbo frame of the cycle at %s", time_str(event_old),
                          time_str(first)));
    run_until(now() + ns_fixed(40_000));
    for (int p = 0; p < PORTS; p++) disable_slot(p, 4);
    finish_ports("step_back_multi_cycle", PORTS, 15_000);
  endtask

  // a second step while the first sequence runs: both event words show on pps_out, whose level
  // changes with each, and no entry lies within 3 us of a cycle start, so nothing is emitted between
  task automatic test_step_restart();
    longint offset[$];
    int stream[$];
    int streams[$];
    fixed_t swap;
    logic [31:0] previous;
    longint event_first;
    longint event_last;
    longint issued;
    longint jump;
    logic [21:0] addresses[$];
    logic [31:0] values[$];
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();

    // port 0 at 64 bytes every 33 ns from 3 us, so the rewind has many staged frames to undo
    visible_streams(0, 0, 8, 0, 0, 64, 1, streams);
    for (int j = 0; j < 200; j++) begin
      offset.push_back(3_000 + 33 * j);
      stream.push_back(streams[j % 8]);
    end
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    for (int p = 1; p < PORTS; p++) step_port(p, 10_000, 8, 3_000, -1);
    start_traffic(PORTS, swap);
    run_until(swap + ns_fixed(22_000));

    jump = 950_000_000;
    step_prepare();
    gm.step_magnitude(jump);
    gm.event_count(previous);
    gm.pps_fall_word.delete();
    gm.pps_word.delete();
    issued = word;

    // the second command trails the first by three writes, so it reaches the clock after the 8 cycles
    // in which it would be refused and within the first sequence
    addresses = '{22'(WIN_PTC_BASE + P_CTRL), 22'(WIN_GLOBAL_BASE + G_SCRATCH), 22'(WIN_GLOBAL_BASE + G_SCRATCH),
                  22'(WIN_GLOBAL_BASE + G_SCRATCH), 22'(WIN_PTC_BASE + P_CTRL)};
    values = '{32'(1 << P_CTRL_STEP | 1 << P_CTRL_PPS_EN), 32'd1, 32'd2, 32'd3,
               32'(1 << P_CTRL_STEP | 1 << P_CTRL_STEP_NEG | 1 << P_CTRL_PPS_EN)};
    host.write_stream(addresses, values);
    repeat (8) @(posedge clk_core);
    if (gm.pps_fall_word.size() == 0 || gm.pps_word.size() == 0) begin
      expect_true(0, "step_restart: pps_out did not fall and rise at the two steps");
      checking = 1;
      step_irq_armed = 0;
      return;
    end
    event_first = gm.pps_fall_word[0];
    gm.publish_step_at(event_first, jump);
    gm.locate_step(previous, -jump, event_last);
    expect_true(event_last == gm.pps_word[0], $sformatf("step_restart: second event at word %0d, pps_out rose at %0d",
                                                       event_last, gm.pps_word[0]));
    $display("tb: step_restart events at words %0d and %0d, %0d cycles apart, first irq at %0d", event_first,
             event_last, event_last - event_first, step_irq_word);
    expect_true(event_last - event_first < 1_000, $sformatf("step_restart: steps %0d cycles apart", event_last - event_first));
    if (step_irq_word >= 0 && step_irq_word < event_last) begin
      expect_true(0, $sformatf("step_restart: the first sequence had ended at word %0d, before the second event at %0d",
                               step_irq_word, event_last));
      host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1 << IRQ_STEP_DONE));
      step_irq_word = -1;
    end
    step_finish("step_restart", event_first, event_last, 2);
    finish_ports("step_restart", PORTS, 30_000);
  endtask

  // a set under traffic is a step: the set time keeps pps_out low, so its first low word is the event
  task automatic test_step_set();
    fixed_t swap;
    longint event_at;
    stg_time_t target;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    for (int p = 0; p < 2; p++) step_port(p, 10_000, 10, 200, p * 32 + 20);
    start_traffic(2, swap);
    enable_slot(0, 2, 20, 0, 128, 4096, 0, 0, 500);
    run_until(swap + ns_fixed(25_000));

    target.sec = 12;
    target.ns = 300_000_123;
    step_prepare();
    gm.set_time(target, event_at);
    if (event_at < 0) begin
      expect_true(0, "step_set: set event not found");
      checking = 1;
      step_irq_armed = 0;
      return;
    end
    $display("tb: step_set to %0d.%09d at word %0d", target.sec, target.ns, event_at);
    step_finish("step_set", event_at, event_at, 1);
    run_until(now() + ns_fixed(20_000));
    disable_slot(0, 2);
    finish_ports("step_set", 2, 20_000);
  endtask

  task automatic read_swap(int port, output fixed_t swap);
    stg_time_t t;
    logic [31:0] data;
    logic [1:0] resp;
    host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + C_SWAP_SEC_HI), data, resp);
    t.sec[47:32] = data[15:0];
    host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + C_SWAP_SEC_LO), data, resp);
    t.sec[31:0] = data;
    host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + C_SWAP_NS), data, resp);
    t.ns = data;
    swap = to_fixed(t);
  endtask

  task automatic commit_phase(int port, output logic [1:0] phase);
    logic [31:0] data;
    logic [1:0] resp;
    host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + C_STATE), data, resp);
    phase = data[5:4];
  endtask

  task automatic expect_pending(string name, int port, fixed_t swap);
    logic [1:0] state;
    logic [2:0] reason;
    fixed_t swap_read;
    read_status(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + port * G_CAL_COMMIT_STRIDE + G_CAL_STATUS, state, reason);
    expect_true(state == CS_PENDING, $sformatf("%s: port %0d calendar commit state %0d, pending expected", name, port,
                                               state));
    read_swap(port, swap_read);
    expect_true(swap_read == swap, $sformatf("%s: port %0d swap instant %s, %s expected", name, port,
                                             time_str(swap_read), time_str(swap)));
  endtask

  // a backward step with a calendar commit pending, one whose engine had switched, and a stream commit
  // pending; then a forward step past all three change times
  task automatic test_step_commits();
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t swap_far;
    fixed_t swap_near;
    fixed_t change;
    fixed_t latest_change;
    stream_cfg_t s;
    logic [1:0] phase;
    logic [1:0] state;
    logic [2:0] reason;
    logic [31:0] data;
    logic [1:0] resp;
    mod_cfg_t mods[$];
    fixed_t event_old;
    fixed_t fire_at;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    for (int p = 0; p < 3; p++) step_port(p, 10_000, 8, 300, -1);
    start_traffic(3, swap);
    run_until(swap + ns_fixed(21_000));
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'hFFF);

    // stream commit for a port 2 stream and template 2
    s = stream_default(64, 2, 2, 300);
    s.pay_mode = PAY_PRBS15;
    s.len_mode = LEN_INCR;
    s.len_max = 333;
    write_stream_desc(s);
    mods = '{'{op: MOD_DEC, offset: 34, width: 2, step: 5, min: 100, max: 900, list_last: 0}};
    template_udp(2, mods);
    commit_streams(40_000, 0, 0);
    change = model.desc_hist[64][$].change;

    // port 0 far ahead, port 1 close enough that its engine switches before the step
    offset = '{700, 4_700};
    stream = '{0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}) + ns_fixed(450), 9_000, offset, stream);
    commit_calendar(0, 50_000, 0, CR_NONE, swap_far);
    offset = '{1_100, 2_900, 6_100};
    stream = '{32, 33, 34};
    write_calendar(1, to_fixed('{sec: 11, ns: 0}) + ns_fixed(1_250), 7_000, offset, stream);
    commit_calendar(1, 16_000, 0, CR_NONE, swap_near);
    $display("tb: step_commits swaps at %s and %s, stream change at %s", time_str(swap_far), time_str(swap_near),
             time_str(change));

    // port 1 has crossed its swap instant with the lookahead and not reached it
    phase_port = 1;
    step_checked_at("step_commits_back", -40_013, swap_near - ns_fixed(CFG.lookahead_ns - 1_200), 0, 0, 0, fire_at,
                    event_old);
    phase_port = -1;
    expect_true(phase_before_step == 2'd3, $sformatf("step_commits: port 1 commit phase %0d before the step, 3 expected",
                                                     phase_before_step));
    expect_true(event_old < swap_near, $sformatf("step_commits: step at %s, after the swap instant %s of port 1",
                                                 time_str(event_old), time_str(swap_near)));
    expect_pending("step_commits_back", 0, swap_far);
    expect_pending("step_commits_back", 1, swap_near);
    commit_phase(1, phase);
    expect_true(phase == 2'd2, $sformatf("step_commits: port 1 commit phase %0d after the step, 2 expected", phase));
    read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
    expect_true(state == CS_PENDING, $sformatf("step_commits: stream commit state %0d after the step", state));
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), data, resp);
    expect_true(data[1:0] == 2'b00 && !data[IRQ_STRM_DONE],
                $sformatf("step_commits: interrupt status %03x with every commit pending", data));

    // old calendars until S in the new time line, then forward past every change time
    run_until(now() + ns_fixed(12_000));
    expect_pending("step_commits_run", 1, swap_near);
    latest_change = swap_far > change ? swap_far : change;
    if (swap_near > latest_change) latest_change = swap_near;
    step_checked("step_commits_forward", longint'((latest_change - word_time(now())) >> 32) + 9_007);
    run_until(now() + ns_fixed(2_000));
    for (int p = 0; p < 2; p++) begin
      read_status(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + p * G_CAL_COMMIT_STRIDE + G_CAL_STATUS, state, reason);
      expect_true(state == CS_DONE, $sformatf("step_commits: port %0d calendar commit state %0d after the forward step",
                                              p, state));
    end
    read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
    expect_true(state == CS_DONE, $sformatf("step_commits: stream commit state %0d after the forward step", state));
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), data, resp);
    expect_true(data[1:0] == 2'b11 && data[IRQ_STRM_DONE],
                $sformatf("step_commits: interrupt status %03x after the forward step", data));
    finish_ports("step_commits", 3, 30_000);
    expect_true(sb.stream_frames.exists(64) && sb.stream_frames[64] >= 3, "step_commits: too few frames of stream 64");
  endtask

  // port 0 overloaded with jumbo frames, port 1 at 64-byte line rate, then a step
  task automatic test_overload_port_step();
    longint offset[$];
    int stream[$];
    int streams[$];
    fixed_t swap;
    stream_cfg_t s;
    int before_late;
    fixed_t stop_swap;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    sb.lenient_port[0] = 1;
    boot();
    step_templates();
    s = stream_default(0, 0, 1, LEN_MAX);
    s.pay_mode = PAY_PRBS31;
    write_stream_desc(s);
    s = stream_default(1, 0, 0, LEN_MAX);
    s.pay_mode = PAY_PRBS15;
    write_stream_desc(s);
    offset = '{100, 2_100, 4_100, 6_100};
    stream = '{0, 1, 0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 8_000, offset, stream);

    // 300 frames of 64 bytes back to back fill 8,064 ns exactly
    visible_streams(1, 10, 16, 0, 0, 64, 1, streams);
    offset.delete();
    stream.delete();
    for (int j = 0; j < 300; j++) begin
      longint w;
      w = (21 * j) / 2;
      offset.push_back((w * 256) / 100 + 1);
      stream.push_back(streams[j % 16]);
    end
    write_calendar(1, to_fixed('{sec: 11, ns: 0}), 8_064, offset, stream);
    start_traffic(2, swap);
    run_until(swap + ns_fixed(30_000));
    check_received();
    before_late = sb.late[0];
    expect_true(sb.late[1] == 0, $sformatf("overload_port_step: port 1 sent %0d frames late before the step", sb.late[1]));
    // the step is a whole number of 64 ns, 25 words, so the words keep their phase to the cycle and
    // the back-to-back schedule of port 1 stays feasible
    step_checked("overload_port_step", 50_048);
    run_until(now() + ns_fixed(25_000));

    // an idle calendar ends the overload, and the late backlog drains before the missing check
    stop_calendar(0, stop_swap);
    run_until(stop_swap + ns_fixed(40_000));
    void'(sb.check_missing(0, stop_swap));
    finish_ports("overload_port_step", 2, 5_000);
    $display("FIGURE overload_port_step port 0 frames %0d late %0d port 1 frames %0d late %0d", sb.tt_frames[0],
             sb.late[0], sb.tt_frames[1], sb.late[1]);
    expect_true(before_late > 3, $sformatf("overload_port_step: port 0 was not overloaded (%0d late)", before_late));
    expect_true(sb.tt_frames[1] >= 1_500, $sformatf("overload_port_step: port 1 sent %0d frames", sb.tt_frames[1]));
  endtask

  // 64-byte frames every 22 ns against 26.88 ns on the wire keep the time-triggered buffer of every
  // port full. Each block of 64 entries takes 32 streams twice, so a flushed buffer holds two frames
  // of most of its streams.
  localparam int     FULL_STREAMS = 128;
  localparam int     FULL_ENTRIES = 1024;
  localparam longint FULL_SPACING_NS = 22;

  // 16,384 bytes of staging hold 256 frames of 64 bytes, so a flush below this floor means the
  // buffer was not full at the event word
  localparam longint FULL_FLUSHED_MIN = 200;

  task automatic expect_full_flush(string name);
    for (int p = 0; p < PORTS; p++) begin
      longint after_count;
      port_counter(p, S_FLUSHED, after_count);
      $display("FIGURE step_full_buffer %s port %0d flushed %0d floor %0d", name, p,
               after_count - step_flushed_before[p], FULL_FLUSHED_MIN);
      expect_true(after_count - step_flushed_before[p] >= FULL_FLUSHED_MIN,
                  $sformatf("step_full_buffer %s: port %0d flushed %0d frames, a full buffer holds at least %0d", name,
                            p, after_count - step_flushed_before[p], FULL_FLUSHED_MIN));
    end
  endtask

  task automatic test_step_full_buffer();
    longint offset[$];
    int stream[$];
    int streams[$];
    longint cycle_ns;
    fixed_t base;
    fixed_t swap;
    fixed_t fire_at;
    fixed_t event_old;
    fixed_t stop_swap[PORTS];
    fixed_t stop_last;
    watchdog_words = 3_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    cycle_ns = FULL_ENTRIES * FULL_SPACING_NS;
    base = to_fixed('{sec: 11, ns: 0});
    for (int p = 0; p < PORTS; p++) begin
      streams.delete();
      offset.delete();
      stream.delete();
      visible_streams(p, p * FULL_STREAMS, FULL_STREAMS, 0, 0, 64, 1, streams);
      for (int j = 0; j < FULL_ENTRIES; j++) begin
        offset.push_back(1 + j * FULL_SPACING_NS);
        stream.push_back(streams[((j / 64) * 32 + j % 32) % FULL_STREAMS]);
      end
      write_calendar(p, base, cycle_ns, offset, stream);
    end
    start_traffic(PORTS, swap);
    run_until(swap + ns_fixed(15_000));
    check_received();
    for (int p = 0; p < PORTS; p++) begin
      expect_true(sb.late[p] >= 100, $sformatf("step_full_buffer: port %0d sent %0d frames late before the first step",
                                               p, sb.late[p]));
    end

    // up to here late frames left as soon as the wire freed; after a restart the rewinds of all
    // ports hold back new requests, so the first frames may leave late on a free wire
    for (int p = 0; p < PORTS; p++) sb.lenient_port[p] = 1;

    // both steps land 11 us before a cycle start, so the restart takes that cycle start however long
    // the rewinds run within the bound
    step_checked_at("step_full_buffer_forward", 5 * cycle_ns - 472, base, cycle_ns, 2_000, 12_000, fire_at, event_old);
    expect_full_flush("forward");
    step_checked_at("step_full_buffer_back", -(2 * cycle_ns + 472), base, cycle_ns, 2_000, 12_000, fire_at,
                    event_old);
    expect_full_flush("back");

    // idle calendars end the overbooking, and the late backlog drains before the missing check
    stop_last = '0;
    for (int p = 0; p < PORTS; p++) begin
      stop_calendar(p, stop_swap[p]);
      if (stop_swap[p] > stop_last) stop_last = stop_swap[p];
    end
    run_until(stop_last + ns_fixed(30_000));
    check_received();
    for (int p = 0; p < PORTS; p++) begin
      void'(sb.check_missing(p, stop_swap[p]));
      expect_true(sb.tt_frames[p] >= 1_000, $sformatf("step_full_buffer: port %0d sent %0d time-triggered frames", p,
                                                      sb.tt_frames[p]));
    end
    print_step_summary("step_full_buffer");
  endtask

  // every other entry is a stream that injects a bad FCS into each frame, so the frames staged at a
  // step carry injected errors; the other streams inject every few frames and up to a count, so a
  // flush that fails to rewind the injection state shows in the frames sent after the restart
  localparam int INJECT_ALWAYS = 0;

  function automatic void injecting_port(int port, longint cycle_ns, int entries, longint first_ns);
    stg_inj_e kind[4] = '{INJ_BAD_FCS, INJ_BAD_FCS, INJ_SKIP_SEQ, INJ_BAD_FCS};
    int every[4] = '{1, 3, 2, 4};
    int count[4] = '{0, 0, 0, 3};
    stg_pay_mode_e pay[4] = '{PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31};
    longint offset[$];
    int stream[$];
    int streams[$];
    for (int i = 0; i < 4; i++) begin
      stream_cfg_t s;
      s = stream_default(port * 32 + i, port, (i % 2 == 0) ? 0 : 1, 90 + 24 * i + 8 * port);
      s.pay_mode = pay[(i + port) % 4];
      s.len_mode = LEN_INCR;
      s.len_max = s.len_min + 41;
      s.inj = kind[i];
      s.inj_n = every[i];
      s.inj_count = count[i];
      write_stream_desc(s);
      streams.push_back(s.stream);
    end
    spread_offsets(entries, cycle_ns, first_ns, offset);
    for (int j = 0; j < entries; j++) stream.push_back(streams[(j % 2 == 0) ? INJECT_ALWAYS : 1 + (j / 2) % 3]);
    write_calendar(port, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
  endfunction

  // a forward and a backward step with injected frames staged on two ports
  task automatic test_step_injected();
    fixed_t swap;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    for (int p = 0; p < 2; p++) injecting_port(p, 10_000, 16, 200);
    start_traffic(2, swap);
    run_until(swap + ns_fixed(25_000));
    step_checked("step_injected_forward", 3_456_789);
    run_until(now() + ns_fixed(20_000));
    step_checked("step_injected_back", -23_456);
    finish_ports("step_injected", 2, 20_000);

    // the steps must have flushed frames of the stream that injects into every frame
    for (int p = 0; p < 2; p++) begin
      int stream;
      stream = p * 32 + INJECT_ALWAYS;
      $display("FIGURE step_injected port %0d stream %0d flushed %0d bad_fcs %0d skip %0d", p, stream,
               model.flushed_count.exists(stream) ? model.flushed_count[stream] : 0, sb.seen_bad_fcs[p],
               sb.seen_skip[p]);
      expect_true(model.flushed_count.exists(stream) && model.flushed_count[stream] > 0,
                  $sformatf("step_injected: no frame of stream %0d was flushed by the steps", stream));
      expect_true(sb.seen_bad_fcs[p] > 0 && sb.seen_skip[p] > 0,
                  $sformatf("step_injected: port %0d showed %0d bad FCS and %0d skipped numbers", p,
                            sb.seen_bad_fcs[p], sb.seen_skip[p]));
    end
  endtask

  // step checks compiled once, as the configuration steps
  class step_checks;

    // everything after the event words: sequence length, flushed counts against the model's range,
    // per-stream counters, interrupt and epoch, then the restart of every port
    task automatic step_finish(string name, longint event_first, longint event_last, int events);
      fixed_t old_time;
      fixed_t emit_limit;
      fixed_t due_limit;
      fixed_t earliest;
      fixed_t latest;
      fixed_t horizon;
      longint latest_word;
      longint length;
      longint flushed[PORTS];
      longint background[PORTS];
      longint port_after[PORTS];
      int lower[PORTS];
      int upper[PORTS];
      longint model_before[int];
      longint stream_after[int];
      longint cycle_max;
      logic [31:0] data;
      logic [1:0] resp;
      logic [3:0] epoch;
      bit busy;

      // frames that started before the first event word were sent, and the longest ends 1,210 words later
      while (word < event_first + (LEN_OVERSIZE + 8 + 12) / 8 + 8) @(posedge clk_core);
      for (int p = 0; p < PORTS; p++) begin
        while (rx_records[p].size() != 0 && rx_records[p][0].start_word < event_first) check_record(p, rx_records[p].pop_front());
      end

      // range of the flushed count: frames due by the event word on a port that keeps time, up to every
      // frame emitted before it and not sent
      old_time = word_time(gm.timeline.time_of(event_first - 1) + gm.timeline.inc_at(event_first - 1));
      emit_limit = word_time(gm.timeline.time_of(event_first - 1)) + ns_fixed(CFG.lookahead_ns);
      due_limit = word_time(gm.timeline.time_of(event_first - 1) + 2 * gm.timeline.inc_at(event_first - 1));
      for (int p = 0; p < PORTS; p++) begin
        upper[p] = model.tt_frames_before(p, sb.held[p], emit_limit);
        lower[p] = (sb.strict_on_time && !sb.lenient_port[p]) ? model.tt_frames_before(p, sb.held[p], due_limit) : 0;
      end

      // sequence length from the decision of the last event word to irq at the pin
      while (step_irq_word < 0 && word < event_last + 20 * STEP_CYCLES_MAX) @(posedge clk_core);
      length = (step_irq_word < 0) ? -1 : step_irq_word - (event_last - LAUNCH_LATENCY);
      step_sequence_cycles.push_back(length);
      $display("FIGURE step_sequence %s events %0d cycles %0d bound %0d", name, events, length,
               STEP_CYCLES_MAX + IRQ_CROSSING_CYCLES);
      expect_true(length >= 0 && length <= STEP_CYCLES_MAX + IRQ_CROSSING_CYCLES,
                  $sformatf("%s: irq for IRQ_STEP_DONE %s", name, length < 0 ? "never rose" :
                            $sformatf("rose %0d core cycles after the event word, bound %0d", length,
                                      STEP_CYCLES_MAX + IRQ_CROSSING_CYCLES)));

      // every rewind ended before irq rose and within the bound
      latest_word = event_last + STEP_CYCLES_MAX;
      if (step_irq_word >= event_last && step_irq_word + LAUNCH_LATENCY < latest_word) latest_word = step_irq_word + LAUNCH_LATENCY;
      earliest = word_time(gm.timeline.time_of(event_last)) + ns_fixed(CFG.lookahead_ns);
      latest = word_time(gm.timeline.time_of(latest_word)) + ns_fixed(CFG.lookahead_ns);
      $display("tb: %s restart allowed from %s to %s", name, time_str(earliest), time_str(latest));

      // counters are final 1 us after the last rewind; background frames flushed at the head of
      // their buffers meanwhile are taken out by their streams' counters
      while (word < latest_word + STAT_DELAY_WORDS + 16) @(posedge clk_core);
      model_before = model.flushed_count;
      read_flushed_together(port_after, stream_after);
      step_split_flushed(port_after, stream_after, flushed, background);
      for (int p = 0; p < PORTS; p++) begin
        $display("FIGURE step_flushed %s port %0d flushed %0d range %0d to %0d background %0d", name, p, flushed[p],
                 lower[p], upper[p], background[p]);
        expect_true(flushed[p] >= lower[p] && flushed[p] <= upper[p],
                    $sformatf("%s: port %0d counted %0d frames flushed by the step, %0d to %0d allowed", name, p,
                              flushed[p], lower[p], upper[p]));
        sb.flushed(p, int'(flushed[p] < 0 ? 0 : flushed[p] > upper[p] ? upper[p] : flushed[p]));
      end
      model.settle(old_time, word_time(gm.timeline.time_of(event_last)));

      // per-stream counters follow the frames the model flushed, and a background stream may add
      // frames flushed at the head of its buffer
      foreach (stream_after[stream]) begin
        longint expected;
        longint earlier;
        bit ports[int];
        expected = (model.flushed_count.exists(stream) ? model.flushed_count[stream] : 0) -
                   (model_before.exists(stream) ? model_before[stream] : 0);
        earlier = step_stream_flushed_before.exists(stream) ? step_stream_flushed_before[stream] : 0;
        sb.be_ports(stream, ports);
        if (ports.size() == 0) begin
          expect_true(stream_after[stream] - earlier == expected,
                      $sformatf("%s: stream %0d counted %0d frames flushed, the model flushed %0d", name, stream,
                                stream_after[stream] - earlier, expected));
        end else begin
          expect_true(stream_after[stream] - earlier >= expected,
                      $sformatf("%s: stream %0d counted %0d frames flushed, the model flushed %0d by the step", name,
                                stream, stream_after[stream] - earlier, expected));
        end
      end

      // interrupt status, then the previous enables
      host.read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), data, resp);
      expect_true(data[IRQ_STEP_DONE], $sformatf("%s: IRQ_STEP_DONE clear after the step, status %03x", name, data));
      host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1 << IRQ_STEP_DONE));
      host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), step_irq_enable);
      step_irq_armed = 0;
      read_epoch(epoch, busy);
      expect_true(epoch == 4'(step_epoch_before + events) && !busy,
                  $sformatf("%s: P_STATUS epoch %0d busy %0d, epoch %0d expected", name, epoch, busy,
                            4'(step_epoch_before + events)));
      expect_true(epoch == gm.epoch, $sformatf("%s: P_STATUS epoch %0d, the grandmaster's time line is in epoch %0d",
                                               name, epoch, gm.epoch));

      // the first time-triggered frame after the events shows where each port restarted
      cycle_max = 0;
      for (int p = 0; p < PORTS; p++) begin
        foreach (model.engine[p].history[i]) begin
          if (model.engine[p].history[i].cal != null && model.engine[p].history[i].cal.cycle_ns > cycle_max) cycle_max = model.engine[p].history[i].cal.cycle_ns;
        end
      end
      horizon = latest + ns_fixed(cycle_max + 3_000);

      // a calendar whose base lies past A, or dropped requests, can put the first frame more than a cycle
      // after A. A later restart point only removes entries from the front, so the latest one bounds the wait.
      for (int p = 0; p < PORTS; p++) begin
        int stream;
        fixed_t sched;
        fixed_t anchor;
        fixed_t limit;
        limit = restart_search_limit(p, latest, cycle_max);
        if (model.restart_probe(p, latest, old_time, limit, stream, sched, anchor) && sched >= horizon) horizon = sched + NS_ONE;
      end
      while (now() < horizon + ns_fixed(3_000)) @(posedge clk_core);
      for (int p = 0; p < PORTS; p++) begin
        bit restarted;
        restarted = 0;
        while (rx_records[p].size() != 0) begin
          stg_rx_record r;
          r = rx_records[p].pop_front();
          if (!restarted && !is_background(p, r)) begin
            step_restart_port(p, r, event_first, old_time, earliest, latest, horizon);
            restarted = 1;
          end
          check_record(p, r);
        end
        if (!restarted) begin
          int stream;
          fixed_t sched;
          fixed_t anchor;
          expect_true(!model.restart_probe(p, latest, old_time, horizon, stream, sched, anchor),
                      $sformatf("%s: port %0d sent no time-triggered frame by %s, stream %0d was due at %s", name, p,
                                time_str(now()), stream, time_str(sched)));
          model.restart_engine(p, earliest, old_time);
          sb.restart_port(p);
        end
      end
      checking = 1;
    endtask

  endclass

  step_checks step_check = new;

  task automatic step_finish(string name, longint event_first, longint event_last, int events);
    step_check.step_finish(name, event_first, event_last, events);
  endtask
