  task automatic run_bg_windows_test(string name);
    fork
`ifndef STG_TB_SKIP_bg_oversize_windows
      if (chosen(name, "bg_oversize_windows")) test_bg_sparse_windows(0);
`endif
`ifndef STG_TB_SKIP_bg_random_tt_windows
      if (chosen(name, "bg_random_tt_windows")) test_bg_sparse_windows(1);
`endif
`ifndef STG_TB_SKIP_bg_rare_window
      if (chosen(name, "bg_rare_window")) test_bg_rare_window();
`endif
    join
  endtask

  // port 0 frames as their own signatures give them, for checks that do not lean on the model
  typedef struct {
    longint start;
    int     len;
    int     stream;
    longint number;
  } signature_frame_t;

  signature_frame_t signature_frames[$];
  int       unread_signatures;

  function automatic void signature_record(stg_rx_record r);
    signature_frame_t c;
    c.start = r.start_word;
    c.len = r.data.size();
    c.stream = -1;
    c.number = -1;
    if (r.data.size() >= 22 && r.data[15][3:0] == 4'h5) begin
      c.stream = int'({r.data[16], r.data[17]});
      c.number = longint'({r.data[18], r.data[19], r.data[20], r.data[21]});
    end else begin
      unread_signatures++;
    end
    signature_frames.push_back(c);
  endfunction

  function automatic void windows_check_received();
    for (int p = 0; p < PORTS; p++) begin
      while (rx_records[p].size() != 0) begin
        stg_rx_record r;
        r = rx_records[p].pop_front();
        sb.check_frame(p, r.data, r.start_word, r.term_byte);
        frame_start[p].push_back(r.start_word);
        frame_end[p].push_back(r.term_byte / 8);
        frame_stream[p].push_back(sb.last_stream);
        if (p == 0) signature_record(r);
      end
    end
  endfunction

  task automatic windows_run_until(fixed_t t);
    while (now() < t) begin
      repeat (256) @(posedge clk_core);
      windows_check_received();
    end
  endtask

  // start words of one stream by its signature in [from, to)
  function automatic void signature_starts(int stream, longint from, longint to, ref longint starts[$]);
    starts.delete();
    foreach (signature_frames[i]) begin
      signature_frame_t f;
      f = signature_frames[i];
      if (f.stream == stream && f.start >= from && f.start < to) starts.push_back(f.start);
    end
  endfunction

  // Numbers of one stream must run 0, 1, 2 and so on, because the core reset zeroes them and no
  // step runs. Returns the frames seen and the breaks, the first few of them in text.
  function automatic int number_breaks(int stream, output int frames, output string text);
    longint expected;
    int breaks;
    expected = 0;
    breaks = 0;
    frames = 0;
    text = "";
    foreach (signature_frames[i]) begin
      if (signature_frames[i].stream != stream) continue;
      frames++;
      if (signature_frames[i].number != expected) begin
        breaks++;
        if (breaks <= 4) text = {text, $sformatf(" %0d after %0d in word %0d", signature_frames[i].number, expected - 1,
                                                 signature_frames[i].start)};
      end
      expected = (signature_frames[i].number + 1) % (longint'(1) << 32);
    end
    return breaks;
  endfunction

  task automatic expect_numbers(string test, int stream);
    int frames;
    int breaks;
    string text;
    breaks = number_breaks(stream, frames, text);
    $display("FIGURE %s stream %0d frames %0d, number breaks %0d", test, stream, frames, breaks);
    expect_true(breaks == 0, $sformatf("%s: stream %0d numbers do not rise by one in %0d of %0d frames:%s", test,
                                       stream, breaks, frames, text));
  endtask

  // largest distance between starts over [from, to), its ends included
  function automatic longint longest_gap(const ref longint starts[$], input longint from, input longint to,
                                         output longint at);
    longint last;
    longint gap;
    gap = 0;
    last = from;
    at = from;
    foreach (starts[i]) begin
      if (starts[i] - last > gap) begin
        gap = starts[i] - last;
        at = last;
      end
      last = starts[i];
    end
    if (to - last > gap) begin
      gap = to - last;
      at = last;
    end
    return gap;
  endfunction

  function automatic longint words_ns(longint words);
    return words * 256 / 100;
  endfunction

  // Two time-triggered entries a cycle give the window maximum only two samples a cycle. With A
  // every second frame 9,600 bytes long (3,078 ns on the wire), the entry B at 500 ns leaves late
  // behind it, so the samples alternate about 470 and 4,470 ns with about 0 and 1,900 ns. A
  // 64-byte background frame takes 31 ns by the guard band and fits every cycle, so over 150 us
  // none may be flushed and its numbers must rise by one. The random variant draws A from 64 to
  // 9,216 bytes instead.
  localparam int     SPARSE_A_STREAM = 80;
  localparam int     SPARSE_B_STREAM = 81;
  localparam int     SPARSE_BE_STREAM = 82;
  localparam int     SPARSE_SLOT = 2;
  localparam int     SPARSE_RATE = 64;
  localparam int     SPARSE_DEPTH = 2_000;
  localparam int     SPARSE_LEN = 64;
  localparam longint SPARSE_CYCLE_NS = 5_000;
  localparam longint SPARSE_B_OFFSET_NS = 500;
  localparam longint SPARSE_RUN_NS = 150_000;
  localparam longint SPARSE_SETTLE_NS = 5_000;

  // The bucket holds 31 frames, more than the longest stretch without a window (about 3.4 us, 21
  // frames) earns, so the slot keeps its rate. At the end it can lag by no more than a full bucket
  // and five frames made and not started.
  localparam int     SPARSE_MARGIN = 36;

  task automatic test_bg_sparse_windows(bit random_lengths);
    mod_cfg_t none[$];
    stream_cfg_t a;
    longint offset[$];
    int stream[$];
    string test;
    fixed_t swap;
    fixed_t horizon;
    longint slot_on;
    longint from;
    longint to;
    longint starts[$];
    longint port_flushed;
    longint stream_flushed;
    longint gap_at;
    int credit;
    int sent;
    int oversize;
    int tt_wanted;
    test = random_lengths ? "bg_random_tt_windows" : "bg_oversize_windows";
    sb.strict_on_time = 1;
    signature_frames.delete();
    unread_signatures = 0;
    boot();
    template_l2(0, none);
    a = stream_default(SPARSE_A_STREAM, 0, 0, 64);
    if (random_lengths) begin
      a.len_mode = LEN_RAND;
      a.len_max = LEN_MAX;
    end else begin
      a.inj = INJ_OVERSIZE;
      a.inj_n = 2;
      a.inj_count = 0;
    end
    write_stream_desc(a);
    write_stream_desc(stream_default(SPARSE_B_STREAM, 0, 0, 64));
    write_stream_desc(be_stream_cfg(SPARSE_BE_STREAM, 0, 0, SPARSE_LEN, SPARSE_LEN));
    offset = '{0, SPARSE_B_OFFSET_NS};
    stream = '{SPARSE_A_STREAM, SPARSE_B_STREAM};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), SPARSE_CYCLE_NS, offset, stream);
    start_traffic(1, swap);

    windows_run_until(swap);
    slot_on = word;
    enable_slot(0, SPARSE_SLOT, SPARSE_BE_STREAM, 0, SPARSE_RATE, SPARSE_DEPTH, 0, 0, SPARSE_LEN);
    horizon = gm.timeline.time_of(slot_on) + ns_fixed(SPARSE_RUN_NS);
    windows_run_until(horizon + ns_fixed(2_000));
    windows_check_received();
    void'(sb.check_missing(0, horizon));
    hold_flushed(SPARSE_BE_STREAM, port_flushed, stream_flushed);

    // slot rate after its first full bucket has gone
    from = slot_on + ns_words(SPARSE_SETTLE_NS);
    to = gm.timeline.word_of(horizon);
    signature_starts(SPARSE_BE_STREAM, from, to, starts);
    sent = starts.size();
    credit = int'((to - from) * SPARSE_RATE / (BG_RATE_CYCLES * SPARSE_LEN));
    oversize = 0;
    foreach (signature_frames[i]) begin
      if (signature_frames[i].stream == SPARSE_A_STREAM && signature_frames[i].len > 1_518) oversize++;
    end
    tt_wanted = 2 * int'(SPARSE_RUN_NS / SPARSE_CYCLE_NS);

    $display("FIGURE %s S_FLUSHED %0d, SS_FLUSHED %0d of stream %0d", test, port_flushed, stream_flushed,
             SPARSE_BE_STREAM);
    $display("FIGURE %s slot %0d frames %0d in %0d words, credit %0d, longest gap %0d ns after word %0d", test,
             SPARSE_SLOT, sent, to - from, credit, words_ns(longest_gap(starts, from, to, gap_at)), gap_at);
    $display("FIGURE %s stream %0d frames over 1,518 bytes %0d", test, SPARSE_A_STREAM, oversize);
    $display("FIGURE %s time-triggered %0d late %0d flagged %0d exact %0d", test, sb.tt_frames[0], sb.late[0],
             sb.late_flagged[0], sb.exact[0]);
    expect_true(port_flushed == 0 && stream_flushed == 0,
                $sformatf("%s: S_FLUSHED %0d and SS_FLUSHED %0d of stream %0d, 0 expected", test, port_flushed,
                          stream_flushed, SPARSE_BE_STREAM));
    expect_numbers(test, SPARSE_BE_STREAM);
    expect_numbers(test, SPARSE_A_STREAM);
    expect_numbers(test, SPARSE_B_STREAM);
    expect_true(unread_signatures == 0,
                $sformatf("%s: %0d frames without a readable signature", test, unread_signatures));
    expect_true(sent >= credit - SPARSE_MARGIN,
                $sformatf("%s: slot %0d sent %0d frames, %0d of credit", test, SPARSE_SLOT, sent, credit));
    expect_true(oversize >= tt_wanted / 5, $sformatf("%s: %0d frames of stream %0d over 1,518 bytes", test, oversize,
                                                     SPARSE_A_STREAM));
    expect_true(sb.tt_frames[0] >= tt_wanted,
                $sformatf("%s: %0d time-triggered frames, %0d wanted", test, sb.tt_frames[0], tt_wanted));
    expect_true(sb.exact[0] == sb.tt_frames[0] - sb.late_flagged[0],
                $sformatf("%s: %0d of %0d unflagged time-triggered frames left exactly", test, sb.exact[0],
                          sb.tt_frames[0] - sb.late_flagged[0]));
  endtask

  // 148 time-triggered 64-byte frames 250 ns apart in a cycle of 40,000 ns leave 148 windows of
  // about 220 ns and one of about 3,220 ns. A 9,216-byte frame (2,963 ns by the guard band) fits
  // only the long one, so an admitted one holds the head for up to 37 us. Over two cycles beside
  // slot 5, slot 2 must keep 0.95 of its rate of one 64-byte frame every 64 cycles, with no 5 us
  // stretch without a frame, whatever slot 5 sends.
  localparam int     RARE_TT_STREAM = 90;
  localparam int     RARE_SMALL_STREAM = 91;
  localparam int     RARE_JUMBO_STREAM = 92;
  localparam int     RARE_SMALL_SLOT = 2;
  localparam int     RARE_JUMBO_SLOT = 5;
  localparam int     RARE_SMALL_RATE = 64;
  localparam int     RARE_SMALL_LEN = 64;
  localparam int     RARE_ENTRIES = 148;
  localparam longint RARE_SPACING_NS = 250;
  localparam longint RARE_CYCLE_NS = 40_000;
  localparam longint RARE_SETTLE_NS = 4_000;
  localparam int     RARE_ALONE_CYCLES = 1;
  localparam int     RARE_BESIDE_CYCLES = 2;
  localparam real    RARE_RATE_MIN = 0.95;
  localparam longint RARE_GAP_NS = 5_000;

  task automatic test_bg_rare_window();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t horizon;
    longint small_on;
    longint jumbo_on;
    longint from;
    longint window;
    longint starts[$];
    longint gap;
    longint gap_at;
    longint alone_gap;
    longint alone_gap_at;
    longint port_flushed;
    longint small_flushed;
    longint jumbo_flushed;
    real credit_alone;
    real credit_beside;
    real alone;
    real beside;
    int jumbo;
    int tt_wanted;
    sb.strict_on_time = 1;
    signature_frames.delete();
    unread_signatures = 0;
    boot();
    template_l2(0, none);
    write_stream_desc(stream_default(RARE_TT_STREAM, 0, 0, 64));
    write_stream_desc(be_stream_cfg(RARE_SMALL_STREAM, 0, 0, RARE_SMALL_LEN, RARE_SMALL_LEN));
    write_stream_desc(be_stream_cfg(RARE_JUMBO_STREAM, 0, 0, LEN_MAX, LEN_MAX));
    for (int i = 0; i < RARE_ENTRIES; i++) begin
      offset.push_back(i * RARE_SPACING_NS);
      stream.push_back(RARE_TT_STREAM);
    end
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), RARE_CYCLE_NS, offset, stream);
    start_traffic(1, swap);

    // slot 2 alone beside the calendar
    windows_run_until(swap);
    small_on = word;
    enable_slot(0, RARE_SMALL_SLOT, RARE_SMALL_STREAM, 0, RARE_SMALL_RATE, 2_000, 0, 0, RARE_SMALL_LEN);
    windows_run_until(gm.timeline.time_of(small_on) + ns_fixed(RARE_SETTLE_NS + RARE_ALONE_CYCLES * RARE_CYCLE_NS));

    // then slot 5 beside it
    jumbo_on = word;
    enable_slot(0, RARE_JUMBO_SLOT, RARE_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);
    horizon = gm.timeline.time_of(jumbo_on) + ns_fixed(RARE_BESIDE_CYCLES * RARE_CYCLE_NS);
    windows_run_until(horizon + ns_fixed(2_000));
    windows_check_received();
    void'(sb.check_missing(0, horizon));
    hold_flushed(RARE_SMALL_STREAM, port_flushed, small_flushed);
    read_counter(WIN_STAT_STRM_BASE + RARE_JUMBO_STREAM * STAT_STRM_STRIDE + SS_FLUSHED, jumbo_flushed);

    // frames against the bucket's credit, alone and beside slot 5
    from = small_on + ns_words(RARE_SETTLE_NS);
    signature_starts(RARE_SMALL_STREAM, from, jumbo_on, starts);
    credit_alone = real'(jumbo_on - from) * RARE_SMALL_RATE / (BG_RATE_CYCLES * RARE_SMALL_LEN);
    alone = real'(starts.size()) / credit_alone;
    alone_gap = words_ns(longest_gap(starts, from, jumbo_on, alone_gap_at));
    window = gm.timeline.word_of(horizon) - jumbo_on;
    signature_starts(RARE_SMALL_STREAM, jumbo_on, jumbo_on + window, starts);
    credit_beside = real'(window) * RARE_SMALL_RATE / (BG_RATE_CYCLES * RARE_SMALL_LEN);
    beside = real'(starts.size()) / credit_beside;
    gap = words_ns(longest_gap(starts, jumbo_on, jumbo_on + window, gap_at));
    signature_starts(RARE_JUMBO_STREAM, jumbo_on, word, starts);
    jumbo = starts.size();
    tt_wanted = RARE_ENTRIES * int'((horizon - swap) / ns_fixed(RARE_CYCLE_NS));

    $display("FIGURE bg_rare_window slot 2 alone %0.3f of its rate (%0.1f frames of credit), longest gap %0d ns after word %0d",
             alone, credit_alone, alone_gap, alone_gap_at);
    $display("FIGURE bg_rare_window slot 2 beside slot 5 %0.3f of its rate (%0.1f frames of credit), longest gap %0d ns after word %0d",
             beside, credit_beside, gap, gap_at);
    $display("FIGURE bg_rare_window slot 5 frames %0d, SS_FLUSHED %0d, slot 2 SS_FLUSHED %0d, S_FLUSHED %0d", jumbo,
             jumbo_flushed, small_flushed, port_flushed);
    $display("FIGURE bg_rare_window time-triggered %0d late %0d exact %0d", sb.tt_frames[0], sb.late[0], sb.exact[0]);
    expect_true(alone >= RARE_RATE_MIN, $sformatf("bg_rare_window: slot 2 alone sends %0.3f of its rate, %0.2f wanted",
                                                  alone, RARE_RATE_MIN));
    expect_true(beside >= RARE_RATE_MIN,
                $sformatf("bg_rare_window: slot 2 beside slot 5 sends %0.3f of its rate, %0.2f wanted", beside,
                          RARE_RATE_MIN));
    expect_true(gap <= RARE_GAP_NS,
                $sformatf("bg_rare_window: no slot 2 frame for %0d ns after word %0d beside slot 5, %0d allowed", gap,
                          gap_at, RARE_GAP_NS));
    expect_numbers("bg_rare_window", RARE_SMALL_STREAM);
    expect_numbers("bg_rare_window", RARE_JUMBO_STREAM);
    expect_numbers("bg_rare_window", RARE_TT_STREAM);
    expect_true(unread_signatures == 0, $sformatf("bg_rare_window: %0d frames without a readable signature",
                                               unread_signatures));
    expect_true(sb.tt_frames[0] >= tt_wanted,
                $sformatf("bg_rare_window: %0d time-triggered frames, %0d wanted", sb.tt_frames[0], tt_wanted));
    expect_true(sb.late[0] == 0 && sb.exact[0] == sb.tt_frames[0],
                $sformatf("bg_rare_window: %0d of %0d time-triggered frames exact, %0d late", sb.exact[0],
                          sb.tt_frames[0], sb.late[0]));
  endtask
