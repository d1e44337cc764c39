  // time steps while 9,600-byte replay frames fill the staging buffer
  localparam int JUMBO_RECORDS = 16;
  localparam int JUMBO_LEN = 9_600;

  // the control capture ends 49.2 us after its start, before the forward step
  localparam longint JUMBO_FORWARD_DELAY_NS = 24_000;

  // capture records seen on the wire in each phase, by index, and their start words
  int     jumbo_index[PORTS][$];
  longint jumbo_word[PORTS][$];

  // the capture record a received frame carries, or -1
  function automatic int jumbo_record_of(int p, byte unsigned raw[$]);
    stg_replay_ref_pkg::rp_expect_t x;
    byte unsigned body[$];
    if (raw.size() < 5) return -1;
    body = raw[0:raw.size()-5];
    for (int g = 0; g < JUMBO_RECORDS; g++) begin
      if (rp_ref[p].expect_at(g, x) && rp_ref[p].same_record(x, body)) return g;
    end
    return -1;
  endfunction

  // every replay frame is named by its record before the reference checks it
  function automatic void jumbo_collect();
    for (int p = 0; p < PORTS; p++) begin
      while (rp_records[p].size() != 0) begin
        stg_rx_record r;
        int index;
        r = rp_records[p].pop_front();
        index = jumbo_record_of(p, r.data);
        expect_true(index >= 0, $sformatf("port %0d: frame of %0d bytes at word %0d is no record of the capture", p,
                                          r.data.size(), r.start_word));
        jumbo_index[p].push_back(index);
        jumbo_word[p].push_back(r.start_word);
        rp_check_frame(p, r, rp_free_word[p].pop_front());
      end
    end
    if (checking) check_received();
  endfunction

  task automatic jumbo_run_until(fixed_t t);
    while (now() < t) begin
      repeat (256) @(posedge clk_core);
      jumbo_collect();
    end
  endtask

  task automatic jumbo_step_at(longint offset_ns, fixed_t fire_at, output longint event_at);
    logic [31:0] previous;
    gm.step_magnitude(offset_ns);
    gm.event_count(previous);
    jumbo_run_until(fire_at - ns_fixed(1_000));
    while (now() < fire_at) @(posedge clk_core);
    gm.step_command(offset_ns < 0);
    gm.locate_step(previous, offset_ns, event_at);
    expect_true(event_at >= 0, "jumbo step: event not found on the time line");
    $display("tb: jumbo step of %0d ns at word %0d", offset_ns, event_at);
    for (int p = 0; p < PORTS; p++) if (rp_divert[p] && event_at >= 0) rp_ref[p].step(event_at);
  endtask

  // A replay that never ends would hang the test, so the wait has a limit and the state is checked
  // by the reference afterwards.
  task automatic jumbo_wait_end(int p, longint limit_ns);
    logic [2:0] state;
    fixed_t limit;
    limit = now() + ns_fixed(limit_ns);
    rp_state(p, state);
    while (state < RPS_DONE && now() < limit) begin
      jumbo_run_until(now() + ns_fixed(2_000));
      rp_state(p, state);
    end
    expect_true(state >= RPS_DONE, $sformatf("port %0d replay still in state %0d after %0d ns", p, state, limit_ns));
    repeat ((LEN_OVERSIZE + 20) / 8 + STAT_DELAY_WORDS + 64) @(posedge clk_core);
    jumbo_collect();
  endtask

  // Records seen in one phase: each at most once and in capture order, and those missing form one
  // run right after the last record that started before the event. A step flushes the frame built
  // behind the one on the wire, and at most one more fits in the 16 KB buffer.
  task automatic jumbo_check_phase(string name, int p, longint event_at, int flush_limit);
    longint flushed;
    int last;
    int sent_before;
    int after_first;
    int missing;
    string list;
    port_counter(p, S_RP_FLUSHED, flushed);
    flushed -= rp_base_count[p][3];
    last = -1;
    sent_before = 0;
    after_first = -1;
    list = "";
    for (int i = 0; i < jumbo_index[p].size(); i++) begin
      int index;
      index = jumbo_index[p][i];
      list = {list, $sformatf(" %0d", index)};
      if (index < 0) continue;
      expect_true(index > last, $sformatf("%s: record %0d after record %0d", name, index, last));
      last = index;
      if (event_at < 0 || jumbo_word[p][i] < event_at) sent_before++;
      else if (after_first < 0) after_first = i;
    end
    missing = JUMBO_RECORDS - jumbo_index[p].size();
    $display("FIGURE rp_step_jumbo %s port %0d records sent%s, flushed %0d, late %0d", name, p, list, flushed,
             rp_late[p]);
    expect_true(flushed == missing, $sformatf("%s: %0d records not sent, S_RP_FLUSHED rose by %0d", name, missing,
                                              flushed));
    expect_true(rp_late[p] == 0, $sformatf("%s: %0d replay frames late", name, rp_late[p]));
    if (event_at < 0) begin
      expect_true(missing == 0, $sformatf("%s: %0d records missing without a step", name, missing));
      return;
    end

    expect_true(missing >= 1 && missing <= flush_limit,
                $sformatf("%s: %0d records flushed, 1 to %0d expected", name, missing, flush_limit));
    expect_true(sent_before > 0 && after_first >= 0,
                $sformatf("%s: %0d records before the step, restart %0s", name, sent_before,
                          (after_first < 0) ? "not seen" : "seen"));
    if (sent_before > 0 && after_first >= 0) begin
      int gap_first;
      fixed_t restart_time;
      gap_first = jumbo_index[p][sent_before - 1] + 1;
      expect_true(jumbo_index[p][after_first] == gap_first + missing,
                  $sformatf("%s: records %0d to %0d skipped, the restart sent record %0d", name, gap_first,
                            gap_first + missing - 1, jumbo_index[p][after_first]));

      // no time-triggered frame leaves before the restart point, a lookahead past the event at least
      restart_time = gm.timeline.time_of(jumbo_word[p][after_first] + 1);
      expect_true(restart_time > gm.timeline.time_of(event_at) + ns_fixed(stg_replay_ref_pkg::LOOKAHEAD_NS),
                  $sformatf("%s: restarted record %0d left at word %0d, %0d words after the event", name,
                            jumbo_index[p][after_first], jumbo_word[p][after_first],
                            jumbo_word[p][after_first] - event_at));
    end
  endtask

  // records of a replay that has ended against the reference and the rules of its step
  task automatic jumbo_finish(string name, int p, longint event_at, int flush_limit);
    jumbo_wait_end(p, 80_000);
    rp_end_check(p);
    jumbo_check_phase(name, p, event_at, flush_limit);
  endtask

  task automatic jumbo_load(int p, stg_capture_pkg::stg_capture cap, longint unsigned base);
    jumbo_index[p].delete();
    jumbo_word[p].delete();
    rp_prepare(p, cap, rp_setup(base, cap, '0, 1, 0));
  endtask

  // The control replay runs without a step and ends before the forward step, which comes while
  // the forward port is 30 us into its capture. The backward port is armed after the forward step
  // and stepped 31.5 us into its capture, after the forward port has ended.
  task automatic test_rp_step_jumbo();
    mod_cfg_t none[$];
    stg_capture_pkg::stg_capture cap;
    int control;
    int forward;
    int backward;
    int background;
    fixed_t start;
    longint forward_event;
    longint backward_event;
    longint value;
    watchdog_words = 400_000;
    boot();
    rp_models();
    template_l2(0, none);
    mem.set_latency(90, 20);
    cap = new();
    cap.line_rate(JUMBO_RECORDS, JUMBO_LEN, 0, 17, 0, stg_capture_pkg::UDP_PAYLOAD_OFF);
    control = 2;
    forward = 0;
    backward = 3;
    background = 1;

    // background frames on a port without replay, checked by the scoreboard across both steps
    rp_background(background, 41, 64, 600, 160, 4_096);

    jumbo_load(control, cap, 64'h100_0000);
    jumbo_load(forward, cap, 64'h200_0000);
    start = rp_grid_start(7_000);
    rp_arm_at(control, start);
    rp_arm_at(forward, start + ns_fixed(JUMBO_FORWARD_DELAY_NS));
    jumbo_step_at(200, start + ns_fixed(JUMBO_FORWARD_DELAY_NS + 30_000), forward_event);

    jumbo_load(backward, cap, 64'h300_0000);
    start = rp_grid_start(7_000);
    rp_arm_at(backward, start);
    jumbo_step_at(-200, start + ns_fixed(31_500), backward_event);

    // the control replay is checked last, so that both steps have passed it
    jumbo_finish("backward", backward, backward_event, 2);
    jumbo_finish("forward", forward, forward_event, 2);
    jumbo_finish("no_step", control, -1, 0);

    // background traffic ran on and its port saw no replay and no flush
    disable_slot(background, 0);
    jumbo_run_until(now() + ns_fixed(4_000));
    check_received();
    expect_true(sb.be_frames[background] > 20, $sformatf("port %0d sent %0d background frames", background,
                                                           sb.be_frames[background]));
    port_counter(background, S_FRAMES, value);
    expect_true(value == frame_start[background].size(),
                $sformatf("port %0d S_FRAMES %0d, %0d frames seen", background, value, frame_start[background].size()));
    begin
      longint least;
      longint most;
      sb.be_port_flush_range(background, word, least, most);
      port_counter(background, S_FLUSHED, value);
      expect_true(value >= least && value <= most,
                  $sformatf("port %0d S_FLUSHED %0d, its background frames flushed %0d to %0d", background, value,
                            least, most));
    end
    port_counter(background, S_LATE, value);
    expect_true(value == 0, $sformatf("port %0d S_LATE %0d", background, value));
    port_counter(background, S_RP_FRAMES, value);
    expect_true(value == 0, $sformatf("port %0d S_RP_FRAMES %0d", background, value));
    rp_account();
  endtask
