  // address and word of the first failed beat of each port, from the bursts requested for it
  longint unsigned rp_burst_addr[PORTS][$];
  int              rp_burst_beats[PORTS][$];
  longint          rp_error_word[PORTS];
  longint unsigned rp_error_addr[PORTS];

  initial begin
    for (int p = 0; p < PORTS; p++) rp_error_word[p] = -1;
  end

  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1) begin
      for (int p = 0; p < PORTS; p++) begin
        rp_burst_addr[p].delete();
        rp_burst_beats[p].delete();
      end
    end else begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 && int'(m_axi_arid) < PORTS) begin
        rp_burst_addr[m_axi_arid].push_back(longint'(m_axi_araddr));
        rp_burst_beats[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && int'(m_axi_rid) < PORTS &&
          rp_burst_addr[m_axi_rid].size() != 0) begin
        if (m_axi_rresp[1] === 1'b1 && rp_error_word[m_axi_rid] < 0) begin
          rp_error_word[m_axi_rid] = word;
          rp_error_addr[m_axi_rid] = rp_burst_addr[m_axi_rid][0];
        end
        rp_burst_addr[m_axi_rid][0] += 64;
        if (--rp_burst_beats[m_axi_rid][0] == 0) begin
          void'(rp_burst_addr[m_axi_rid].pop_front());
          void'(rp_burst_beats[m_axi_rid].pop_front());
        end
      end
    end
  end

  // first replay frame of each port that starts after a word, looked up before the frames are checked
  task automatic rp_run_watch(longint ns, longint after_word, ref longint first[PORTS]);
    fixed_t limit;
    limit = now() + ns_fixed(ns);
    while (now() < limit) begin
      repeat (64) @(posedge clk_core);
      for (int p = 0; p < PORTS; p++) begin
        for (int i = 0; i < rp_records[p].size(); i++) begin
          if (first[p] < 0 && rp_records[p][i].start_word > after_word) first[p] = rp_records[p][i].start_word;
        end
      end
      rp_collect();
    end
  endtask

  // every port's replay ended, and its last frame and counters settled
  task automatic rp_wait_all_ended(longint limit_ns);
    fixed_t limit;
    logic [2:0] state;
    bit ended;
    limit = now() + ns_fixed(limit_ns);
    do begin
      rp_run_ns(2_000);
      ended = 1;
      for (int p = 0; p < PORTS; p++) begin
        rp_state(p, state);
        if (state < RPS_DONE) ended = 0;
      end
    end while (!ended && now() < limit);
    expect_true(ended, $sformatf("a replay still runs after %0d ns", limit_ns));
    repeat ((LEN_OVERSIZE + 20) / 8 + STAT_DELAY_WORDS + 64) @(posedge clk_core);
    rp_collect();
  endtask

  // Stops and errors met by one step. Ports 0 and 1 loop until stopped. Port 1's stop is written
  // right behind the step command and may reach the core before, in or after the event word. Port 0's
  // stop is the eighth write after the step command. Writes are executed one at a time and in order,
  // and a step takes effect within 8 cycles of its write, so this stop reaches the core in the event
  // word or later. Port 2's last good record is emitted next to the event word, so the parser
  // reaches the bad header about when the step comes. Port 3 sends a record every 32 ns, so its
  // rewind is long, and the memory fails every beat of its capture from shortly after the step
  // command on, which fails the beats in flight at the event word.
  task automatic test_rp_step_stop();
    localparam int unsigned STOP_BIT = 1 << RP_CTRL_STOP;
    stg_capture_pkg::stg_capture dense;
    stg_capture_pkg::stg_capture bad_length;
    stg_capture_pkg::stg_capture fast;
    fixed_t fire;
    logic [31:0] previous;
    logic [21:0] addr[$];
    logic [31:0] data[$];
    logic [2:0] state;
    longint issued;
    longint reached;
    longint event_at;
    longint flushed;
    longint restart_word;
    longint first_after[PORTS];
    longint frames_before[2];
    watchdog_words = 200_000;
    boot();
    rp_models();
    mem.set_latency(400, 0);

    // 40 records 100 ns apart, so about 40 records are emitted and not sent at the event
    dense = rp_capture_spaced(40, 128, 100, 0, 41);
    rp_prepare(0, dense, rp_setup(64'h10_0000, dense, '0, 0, 4_000));
    rp_prepare(1, dense, rp_setup(64'h20_0000, dense, '0, 0, 4_000));

    // record 5 has a length of 59
    bad_length = rp_capture_spaced(8, 128, 1_000, 0, 42);
    bad_length.corrupt_len(5, 59);
    rp_prepare(2, bad_length, rp_setup(64'h30_0000, bad_length, '0, 1, 0));

    // the capture is longer than the records sent and read ahead at the event
    fast = rp_capture_spaced(900, 72, 32, 0, 43);
    rp_prepare(3, fast, rp_setup(64'h40_0000, fast, '0, 1, 0));

    // port 2's record 4 is due a lookahead after the step command
    fire = rp_start_after(13_000);
    rp_arm_at(0, fire - ns_fixed(6_000));
    rp_arm_at(1, fire - ns_fixed(6_000));
    rp_arm_at(2, fire + ns_fixed(80));
    rp_arm_at(3, fire - ns_fixed(5_000));

    // step, stops and six writes that change nothing, in one burst
    gm.step_magnitude(200);
    gm.event_count(previous);
    rp_run_until(fire - ns_fixed(1_000));
    while (now() < fire) @(posedge clk_core);
    addr = '{22'(WIN_PTC_BASE + P_CTRL), 22'(rp_reg(1, RP_CTRL))};
    data = '{32'(1 << P_CTRL_STEP | 1 << P_CTRL_PPS_EN), 32'(STOP_BIT)};
    repeat (6) begin
      addr.push_back(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS));
      data.push_back(32'd0);
    end
    addr.push_back(22'(rp_reg(0, RP_CTRL)));
    data.push_back(32'(STOP_BIT));
    issued = word;
    fork
      host.write_stream(addr, data);
      begin
        repeat (70) @(posedge clk_core);
        mem.add_error(64'h40_0000, 64'h40_0000 + fast.size() - 1, 2'b11);
      end
    join
    reached = word;
    for (int p = 0; p < 2; p++) begin
      rp_state(p, state);
      expect_true(state == RPS_DRAINING || state == RPS_STOPPED,
                  $sformatf("port %0d replay in state %0d right after its stop", p, state));
    end

    gm.locate_step(previous, 200, event_at);
    expect_true(event_at >= 0, "replay step: event not found on the time line");
    for (int p = 0; p < PORTS; p++) rp_ref[p].step(event_at);
    rp_ref[1].stop(issued, reached);
    rp_ref[0].stop(event_at, reached);
    $display("tb: step at word %0d, stops and failing beats written from word %0d to %0d", event_at, issued, reached);

    // the first failed beat of port 3 tells the record at which its error is taken
    for (int p = 0; p < PORTS; p++) first_after[p] = -1;
    rp_run_watch(6_000, event_at, first_after);
    expect_true(rp_error_word[3] >= 0, "port 3: no failed beat");
    rp_ref[3].add_bus_error(rp_error_addr[3], rp_error_addr[3]);
    rp_wait_all_ended(40_000);
    for (int p = 0; p < PORTS; p++) rp_end_check(p);

    // nothing more leaves once the stopped replays have ended
    for (int p = 0; p < 2; p++) frames_before[p] = rp_frames[p];
    rp_run_ns(3_000);
    for (int p = 0; p < 2; p++) begin
      expect_true(rp_frames[p] == frames_before[p], $sformatf("port %0d sent %0d replay frames after it ended stopped",
                                                              p, rp_frames[p] - frames_before[p]));
      port_counter(p, S_RP_FLUSHED, flushed);
      $display("FIGURE rp_step_stop port %0d frames %0d flushed %0d first frame after the event %0d words after it", p,
               rp_frames[p], flushed - rp_base_count[p][3], (first_after[p] < 0) ? -1 : first_after[p] - event_at);
    end

    // A stop that reaches the core after the port's rewind lets the restart send the records emitted
    // before it, which the reference accepts. This test is built for a stop inside the sequence.
    expect_true(first_after[0] < 0 && rp_last_start[0] < event_at,
                $sformatf("port 0 sent a replay frame %0d words after the event: %s", rp_last_start[0] - event_at,
                          "its stop came after the rewind, so the case was not reached, or did not act there"));

    // every record before the bad one sent or flushed, once
    for (int p = 2; p < PORTS; p++) begin
      stg_replay_ref_pkg::rp_state_e end_state;
      longint unsigned end_addr;
      longint last_good;
      last_good = rp_ref[p].end_position(end_state, end_addr);
      port_counter(p, S_RP_FLUSHED, flushed);
      flushed -= rp_base_count[p][3];
      $display("FIGURE rp_step_stop port %0d frames %0d flushed %0d of %0d records before the error", p, rp_frames[p],
               flushed, last_good);
      expect_true(rp_frames[p] + flushed == last_good, $sformatf("port %0d: %0d sent and %0d flushed of %0d records", p,
                                                                 rp_frames[p], flushed, last_good));
    end

    // The restart of port 3 moved its loop start, so its first frame after the event left at R and
    // shows the end of its rewind. The failed beat must have come between the event and that end.
    restart_word = (first_after[3] < 0) ? -1 :
        gm.timeline.word_of(gm.timeline.time_of(first_after[3]) - ns_fixed(stg_replay_ref_pkg::LOOKAHEAD_NS));
    $display("FIGURE rp_step_stop port 3 failed beat at %0h %0d words after the event, %s %0d words after it, %s %0d to %0d ns",
             rp_error_addr[3], rp_error_word[3] - event_at, "rewind end", restart_word - event_at,
             "loop start moved", rp_ref[3].shift_lo, rp_ref[3].shift_hi);
    expect_true(rp_ref[3].shift_lo > 0 && rp_late[3] == 0 && rp_error_word[3] >= event_at &&
                rp_error_word[3] < restart_word,
                "port 3: the failed beat did not arrive during the step sequence, the case was not reached");
    mem.clear_errors();
    rp_account();
  endtask

