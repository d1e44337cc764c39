  task automatic run_bg_fill_test(string name);
    fork
`ifndef STG_TB_SKIP_bg_fill_windows
      if (chosen(name, "bg_fill_windows")) test_bg_fill_windows();
`endif
`ifndef STG_TB_SKIP_bg_fill_tt_exact
      if (chosen(name, "bg_fill_tt_exact")) test_bg_fill_tt_exact();
`endif
    join
  endtask

  // guard band duration of a background frame, in ns
  function automatic longint guard_band_ns(int len);
    return (41 * ((len + 34) / 8) + 15) / 16;
  endfunction

  // Time-triggered 64-byte frames every 250 ns hold the wire for 10 words each and leave windows of
  // about 220 ns. A 400-byte frame takes 139 ns by the guard band and 53 words with its gap, so the
  // guard band lets exactly one start in each window. The slot's bucket refills at line rate. The
  // windows at both ends of the measurement are let off, so the count does not hang on where it
  // was cut.
  localparam int     WINDOWS_TT_STREAM = 0;
  localparam int     WINDOWS_BE_STREAM = 60;
  localparam int     WINDOWS_SLOT = 2;
  localparam int     WINDOWS_LEN = 400;
  localparam int     WINDOWS_RATE = 512;
  localparam int     WINDOWS_DEPTH = 4_000;
  localparam longint WINDOWS_CYCLE_NS = 2_000;
  localparam longint WINDOWS_SPACING_NS = 250;
  localparam longint WINDOWS_SETTLE_NS = 10_000;
  localparam int     WINDOWS_COUNT = 160;

  task automatic test_bg_fill_windows();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t base;
    fixed_t swap;
    fixed_t horizon;
    longint first_word;
    longint tt_starts[$];
    longint starts[$];
    string empty_text;
    int tt_wanted;
    int filled;
    int doubled;
    int empty_inside;
    int sent;
    int outside_guard;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    s = stream_default(WINDOWS_TT_STREAM, 0, 0, 64);
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(WINDOWS_BE_STREAM, 0, 1, WINDOWS_LEN, WINDOWS_LEN));
    for (int i = 0; i < WINDOWS_CYCLE_NS / WINDOWS_SPACING_NS; i++) begin
      offset.push_back(i * WINDOWS_SPACING_NS);
      stream.push_back(WINDOWS_TT_STREAM);
    end
    base = to_fixed('{sec: 11, ns: 0});
    write_calendar(0, base, WINDOWS_CYCLE_NS, offset, stream);
    start_traffic(1, swap);
    enable_slot(0, WINDOWS_SLOT, WINDOWS_BE_STREAM, 0, WINDOWS_RATE, WINDOWS_DEPTH, 0, 0, WINDOWS_LEN);

    // the last window ends at the time-triggered frame after it
    horizon = swap + ns_fixed(WINDOWS_SETTLE_NS + (WINDOWS_COUNT + 1) * WINDOWS_SPACING_NS);
    run_until(horizon + ns_fixed(2_000));
    check_received();
    void'(sb.check_missing(0, horizon));

    // background starts per window between consecutive time-triggered starts
    first_word = gm.timeline.word_of(swap + ns_fixed(WINDOWS_SETTLE_NS));
    stream_starts(0, WINDOWS_TT_STREAM, first_word, word, tt_starts);
    filled = 0;
    doubled = 0;
    empty_inside = 0;
    empty_text = "";
    for (int i = 0; i < WINDOWS_COUNT && i + 1 < tt_starts.size(); i++) begin
      stream_starts(0, WINDOWS_BE_STREAM, tt_starts[i], tt_starts[i+1], starts);
      if (starts.size() != 0) filled++;
      if (starts.size() > 1) doubled++;
      if (starts.size() == 0 && i != 0 && i != WINDOWS_COUNT - 1) begin
        empty_inside++;
        if (empty_inside <= 8) empty_text = {empty_text, $sformatf(" %0d", tt_starts[i])};
      end
    end

    // every start against the next time-triggered launch of the calendar
    stream_starts(0, WINDOWS_BE_STREAM, 0, word, starts);
    sent = starts.size();
    outside_guard = 0;
    foreach (starts[i]) begin
      fixed_t start_time;
      fixed_t next_tt;
      start_time = gm.timeline.time_of(starts[i]);
      next_tt = swap;
      if (start_time > swap) begin
        next_tt = base + (start_time - base + ns_fixed(WINDOWS_SPACING_NS) - 1) / ns_fixed(WINDOWS_SPACING_NS) *
                  ns_fixed(WINDOWS_SPACING_NS);
      end
      if (word_time(start_time) + ns_fixed(guard_band_ns(WINDOWS_LEN)) > next_tt) begin
        outside_guard++;
        if (outside_guard <= 4) begin
          expect_true(0, $sformatf("bg_fill_windows: %0d-byte frame in word %0d at %s ends after the launch at %s",
                                   WINDOWS_LEN, starts[i], time_str(start_time), time_str(next_tt)));
        end
      end
    end

    tt_wanted = int'((horizon - swap) / ns_fixed(WINDOWS_SPACING_NS));
    $display("FIGURE bg_fill_windows windows %0d with a frame %0d with two %0d, %0d-byte frames %0d, guard band %0d ns",
             WINDOWS_COUNT, filled, doubled, WINDOWS_LEN, sent, guard_band_ns(WINDOWS_LEN));
    $display("FIGURE bg_fill_windows time-triggered %0d late %0d exact %0d", sb.tt_frames[0], sb.late[0],
             sb.exact[0]);
    expect_true(tt_starts.size() >= WINDOWS_COUNT + 1,
                $sformatf("bg_fill_windows: %0d time-triggered starts after the first %0d ns, %0d wanted",
                          tt_starts.size(), WINDOWS_SETTLE_NS, WINDOWS_COUNT + 1));
    expect_true(empty_inside == 0, $sformatf("bg_fill_windows: %0d windows inside the measurement without a %0d-byte frame, those after the words%s",
                                             empty_inside, WINDOWS_LEN, empty_text));
    expect_true(filled >= WINDOWS_COUNT - 2, $sformatf("bg_fill_windows: %0d of %0d windows hold a %0d-byte frame",
                                                       filled, WINDOWS_COUNT, WINDOWS_LEN));
    expect_true(doubled == 0, $sformatf("bg_fill_windows: %0d windows hold two frames", doubled));
    expect_true(outside_guard == 0, $sformatf("bg_fill_windows: %0d frames start outside the guard band",
                                              outside_guard));
    expect_true(sb.tt_frames[0] >= tt_wanted, $sformatf("bg_fill_windows: %0d time-triggered frames, %0d wanted",
                                                        sb.tt_frames[0], tt_wanted));
    expect_true(sb.late[0] == 0 && sb.exact[0] == sb.tt_frames[0],
                $sformatf("bg_fill_windows: %0d of %0d time-triggered frames exact, %0d late", sb.exact[0],
                          sb.tt_frames[0], sb.late[0]));
  endtask

  // One port of the tt_exact configuration, measured over eight cycles once the calendar and the
  // slots have run for two. Built ahead for the windows they fit, its frames keep the wire busy
  // about 65 % of the time and slot 0 sends about 270 frames. The limits sit a little below both.
  localparam longint TT_FILL_CYCLE_NS = 12_800;
  localparam int     TT_FILL_ENTRIES = 64;
  localparam int     TT_FILL_SETTLE_CYCLES = 2;
  localparam int     TT_FILL_CYCLES = 8;
  localparam int     TT_FILL_BUCKET_STREAM = 40;
  localparam int     TT_FILL_GAP_STREAM = 41;
  localparam int     TT_FILL_SMALL_STREAM = 42;
  localparam real    TT_FILL_PERCENT_MIN = 64.0;
  localparam int     TT_FILL_BUCKET_FRAMES_MIN = 250;

  // lengths of the frames of port 0, in the order of frame_start
  int fill_len[$];

  function automatic void fill_check_received();
    while (rx_records[0].size() != 0) begin
      stg_rx_record r;
      r = rx_records[0].pop_front();
      fill_len.push_back(r.data.size());
      sb.check_frame(0, r.data, r.start_word, r.term_byte);
      frame_start[0].push_back(r.start_word);
      frame_end[0].push_back(r.term_byte / 8);
      frame_stream[0].push_back(sb.last_stream);
    end
  endfunction

  task automatic fill_run_until(fixed_t t);
    while (now() < t) begin
      repeat (256) @(posedge clk_core);
      fill_check_received();
    end
  endtask

  task automatic test_bg_fill_tt_exact();
    mod_cfg_t none[$];
    stg_pay_mode_e pay[6] = '{PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31, PAY_INCR, PAY_FIXED};
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t slots_on;
    fixed_t from;
    fixed_t horizon;
    longint from_word;
    longint to_word;
    longint busy;
    int bucket_frames;
    int gap_frames;
    int small_frames;
    int tt_wanted;
    real fill;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    for (int i = 0; i < 16; i++) begin
      stream_cfg_t s;
      s = stream_default(i, 0, i % 2, 64);
      s.pay_mode = pay[i % 6];
      s.len_mode = (i % 3 == 0) ? LEN_FIXED : (i % 3 == 1) ? LEN_INCR : LEN_RAND;
      s.len_min = (i % 2 == 0) ? 64 : 82;
      s.len_max = s.len_min + 150;
      write_stream_desc(s);
    end
    write_stream_desc(be_stream_cfg(TT_FILL_BUCKET_STREAM, 0, 0, 64, 400));
    write_stream_desc(be_stream_cfg(TT_FILL_GAP_STREAM, 0, 1, 90, 300));
    write_stream_desc(be_stream_cfg(TT_FILL_SMALL_STREAM, 0, 0, 64, 64));
    spread_offsets(TT_FILL_ENTRIES, TT_FILL_CYCLE_NS, 100, offset);
    for (int j = 0; j < TT_FILL_ENTRIES; j++) stream.push_back(j % 16);
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), TT_FILL_CYCLE_NS, offset, stream);
    start_traffic(1, swap);

    enable_slot(0, 0, TT_FILL_BUCKET_STREAM, 0, 256, 4096, 0, 0, 400);
    enable_slot(0, 3, TT_FILL_GAP_STREAM, 1, 0, 0, 16, 200, 300);
    enable_slot(0, 5, TT_FILL_SMALL_STREAM, 0, 64, 1024, 0, 0, 64);
    slots_on = now();

    from = ((slots_on > swap) ? slots_on : swap) + ns_fixed(TT_FILL_SETTLE_CYCLES * TT_FILL_CYCLE_NS);
    horizon = from + ns_fixed(TT_FILL_CYCLES * TT_FILL_CYCLE_NS);
    fill_run_until(horizon + ns_fixed(3_000));
    fill_check_received();
    void'(sb.check_missing(0, horizon));

    // wire words of each frame with the average gap
    from_word = gm.timeline.word_of(from);
    to_word = gm.timeline.word_of(horizon);
    busy = 0;
    bucket_frames = 0;
    gap_frames = 0;
    small_frames = 0;
    expect_true(fill_len.size() == frame_start[0].size(),
                $sformatf("bg_fill_tt_exact: %0d lengths kept for %0d frames", fill_len.size(), frame_start[0].size()));
    for (int i = 0; i < frame_start[0].size() && i < fill_len.size(); i++) begin
      if (frame_start[0][i] < from_word || frame_start[0][i] >= to_word) continue;
      busy += (8 + fill_len[i] + 12) / 8;
      if (frame_stream[0][i] == TT_FILL_BUCKET_STREAM) bucket_frames++;
      if (frame_stream[0][i] == TT_FILL_GAP_STREAM) gap_frames++;
      if (frame_stream[0][i] == TT_FILL_SMALL_STREAM) small_frames++;
    end
    fill = 100.0 * real'(busy) / real'(to_word - from_word);

    tt_wanted = TT_FILL_ENTRIES * (TT_FILL_SETTLE_CYCLES + TT_FILL_CYCLES);
    $display("FIGURE bg_fill_tt_exact wire %0.1f %% (%0d of %0d words) over %0d cycles", fill, busy,
             to_word - from_word, TT_FILL_CYCLES);
    $display("FIGURE bg_fill_tt_exact slot 0 frames %0d, slot 3 frames %0d, slot 5 frames %0d", bucket_frames,
             gap_frames, small_frames);
    $display("FIGURE bg_fill_tt_exact time-triggered %0d late %0d exact %0d", sb.tt_frames[0], sb.late_flagged[0],
             sb.exact[0]);
    expect_true(fill >= TT_FILL_PERCENT_MIN, $sformatf("bg_fill_tt_exact: wire busy %0.1f %% of the time, %0.1f %% wanted",
                                                       fill, TT_FILL_PERCENT_MIN));
    expect_true(bucket_frames >= TT_FILL_BUCKET_FRAMES_MIN,
                $sformatf("bg_fill_tt_exact: slot 0 sent %0d frames, %0d wanted", bucket_frames,
                          TT_FILL_BUCKET_FRAMES_MIN));
    expect_true(sb.tt_frames[0] >= tt_wanted, $sformatf("bg_fill_tt_exact: %0d time-triggered frames, %0d wanted",
                                                        sb.tt_frames[0], tt_wanted));
    expect_true(sb.exact[0] == sb.tt_frames[0] - sb.late_flagged[0],
                $sformatf("bg_fill_tt_exact: %0d of %0d unflagged frames left exactly", sb.exact[0],
                          sb.tt_frames[0] - sb.late_flagged[0]));
  endtask
