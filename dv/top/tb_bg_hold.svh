  task automatic run_bg_hold_test(string name);
    fork
`ifndef STG_TB_SKIP_bg_calendar_after_jumbo
      if (chosen(name, "bg_calendar_after_jumbo")) test_bg_calendar_after_jumbo();
`endif
`ifndef STG_TB_SKIP_bg_reenable_other_stream
      if (chosen(name, "bg_reenable_other_stream")) test_bg_reenable_other_stream();
`endif
    join
  endtask

  // A 64-byte token-bucket slot at one frame of credit every 64 cycles can fall behind its credit,
  // at the end of a window, only by what it holds in flight. That is under one frame in the bucket,
  // its two outstanding requests, one admitted frame held by the guard band and the launch of a
  // time-triggered frame (about 30 words), one frame being built (23 words), and one frame for the
  // refill phase at the window's edge.
  localparam int HOLD_MARGIN = 6;

  function automatic int hold_credit(longint words);
    return int'(words / BG_RATE_CYCLES);
  endfunction

  // flushed frames of the port, and of one stream through a snapshot
  task automatic hold_flushed(int stream, output longint port_flushed, output longint stream_flushed);
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    read_counter(WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE + SS_FLUSHED, stream_flushed);
    port_counter(0, S_FLUSHED, port_flushed);
  endtask

  // Slot 3 sends 64-byte frames and slot 5 9,216-byte frames with no calendar, so a jumbo frame
  // leaves the pool with no time-triggered frame in sight. A calendar of one 64-byte frame every
  // 2,500 ns is then committed with base and change time S, a stated time after the start s of a
  // jumbo frame that the slot's steady period predicts. Its change-time registers are written
  // 4,400 ns before S, so the commit reaches the core after the frame due at s has left the pool.
  // That frame's guard band (2,963 ns) fits before neither S nor any later gap.
  localparam int     AFTER_TT_STREAM = 60;
  localparam int     AFTER_SMALL_STREAM = 61;
  localparam int     AFTER_JUMBO_STREAM = 62;
  localparam int     AFTER_SMALL_SLOT = 3;
  localparam int     AFTER_JUMBO_SLOT = 5;
  localparam longint AFTER_PERIOD_WORDS = 1_668;
  localparam int     AFTER_PERIODS_SEEN = 4;
  localparam longint AFTER_CYCLE_NS = 2_500;
  localparam longint AFTER_LEAD_NS = 4_400;
  localparam longint AFTER_SETUP_NS = 2_000;
  localparam longint AFTER_SETTLE_NS = 3_000;
  localparam longint AFTER_WINDOW_NS = 25_000;

  task automatic test_bg_calendar_after_jumbo();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    longint after_ns;
    longint jumbo_on;
    longint starts[$];
    string spacing_text;
    longint last;
    longint due_word;
    longint before_due;
    longint commit_issued;
    longint commit_answered;
    longint from;
    longint window;
    longint port_flushed;
    longint stream_flushed;
    fixed_t change;
    fixed_t swap;
    fixed_t horizon;
    logic [1:0] state;
    logic [2:0] reason;
    int periodic;
    int credit;
    int small_before;
    int small_after;
    int jumbo_after;
    int tt_wanted;
    int k;
    if (!$value$plusargs("after_start_ns=%d", after_ns)) after_ns = 2_800;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    write_stream_desc(stream_default(AFTER_TT_STREAM, 0, 0, 64));
    write_stream_desc(be_stream_cfg(AFTER_SMALL_STREAM, 0, 0, 64, 64));
    write_stream_desc(be_stream_cfg(AFTER_JUMBO_STREAM, 0, 1, LEN_MAX, LEN_MAX));
    commit_streams(8_000);

    enable_slot(0, AFTER_SMALL_SLOT, AFTER_SMALL_STREAM, 0, 64, 2_000, 0, 0, 64);
    jumbo_on = word;
    enable_slot(0, AFTER_JUMBO_SLOT, AFTER_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);

    // jumbo starts on their steady period
    do begin
      run_until(now() + ns_fixed(1_000));
      stream_starts(0, AFTER_JUMBO_STREAM, jumbo_on, word, starts);
      periodic = 0;
      for (int i = starts.size() - 1; i > 0 && starts[i] - starts[i-1] == AFTER_PERIOD_WORDS; i--) periodic++;
    end while (periodic < AFTER_PERIODS_SEEN && word < jumbo_on + ns_words(60_000));
    spacing_text = "";
    for (int i = 1; i < starts.size(); i++) spacing_text = {spacing_text, $sformatf(" %0d", starts[i] - starts[i-1])};
    $display("FIGURE bg_calendar_after_jumbo jumbo spacing%s words before the commit", spacing_text);
    if (periodic < AFTER_PERIODS_SEEN) begin
      expect_true(0, $sformatf("bg_calendar_after_jumbo: the last %0d jumbo spacings are not all %0d words (%s)",
                               AFTER_PERIODS_SEEN, AFTER_PERIOD_WORDS, spacing_text));
      return;
    end

    // the first predicted start whose change time leaves room for the calendar writes
    last = starts[$];
    k = 1;
    forever begin
      due_word = last + k * AFTER_PERIOD_WORDS;
      change = word_time(gm.timeline.time_of(due_word)) + ns_fixed(after_ns);
      if (change - ns_fixed(AFTER_LEAD_NS) >= now() + ns_fixed(AFTER_SETUP_NS)) break;
      k++;
    end
    offset = '{0};
    stream = '{AFTER_TT_STREAM};
    write_calendar(0, change, AFTER_CYCLE_NS, offset, stream);
    cfg_flush();
    expect_true(now() < change - ns_fixed(AFTER_LEAD_NS),
                $sformatf("bg_calendar_after_jumbo: calendar written at %s, after the change-time writes were due",
                          time_str(now())));

    // change time S, then the commit at once
    wait_until(change - ns_fixed(AFTER_LEAD_NS));
    commit_issued = word;
    write_time_host(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_CHANGE_SEC_HI, change);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_COMMIT), 32'd1);
    commit_answered = word;
    read_status(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_STATUS, state, reason);
    expect_true(state == CS_PENDING && reason == CR_NONE,
                $sformatf("bg_calendar_after_jumbo: calendar commit at %s has state %0d reason %0d",
                          time_str(change), state, reason));
    swap = model.cal_commit(0, change);
    expect_true(swap == change, $sformatf("bg_calendar_after_jumbo: swap at %s, expected %s", time_str(swap),
                                          time_str(change)));

    horizon = change + ns_fixed(AFTER_SETTLE_NS + AFTER_WINDOW_NS);
    run_until(horizon + ns_fixed(2_000));
    check_received();
    void'(sb.check_missing(0, horizon));

    // the predicted period held up to the frame before s
    stream_starts(0, AFTER_JUMBO_STREAM, jumbo_on, due_word, starts);
    before_due = (starts.size() != 0) ? starts[$] : -1;
    expect_true(before_due == due_word - AFTER_PERIOD_WORDS,
                $sformatf("bg_calendar_after_jumbo: the jumbo frame before word %0d started in word %0d, %0d predicted",
                          due_word, before_due, due_word - AFTER_PERIOD_WORDS));
    stream_starts(0, AFTER_JUMBO_STREAM, gm.timeline.word_of(change), word, starts);
    jumbo_after = starts.size();

    // slot 3 against its credit once the calendar runs
    window = ns_words(AFTER_WINDOW_NS);
    credit = hold_credit(window);
    from = gm.timeline.word_of(change + ns_fixed(AFTER_SETTLE_NS));
    stream_starts(0, AFTER_SMALL_STREAM, from, from + window, starts);
    small_after = starts.size();
    stream_starts(0, AFTER_SMALL_STREAM, commit_issued - window, commit_issued, starts);
    small_before = starts.size();
    tt_wanted = int'((horizon - change - 1) / ns_fixed(AFTER_CYCLE_NS)) + 1;
    hold_flushed(AFTER_JUMBO_STREAM, port_flushed, stream_flushed);

    $display("FIGURE bg_calendar_after_jumbo S %0d ns after s in word %0d, the jumbo frame before it in word %0d",
             after_ns, due_word, before_due);
    $display("FIGURE bg_calendar_after_jumbo commit written in words %0d to %0d", commit_issued, commit_answered);
    $display("FIGURE bg_calendar_after_jumbo slot 3 frames %0d before the commit and %0d from S + %0d ns, credit %0d",
             small_before, small_after, AFTER_SETTLE_NS, credit);
    $display("FIGURE bg_calendar_after_jumbo jumbo frames after S %0d, flushed %0d on the port and %0d of the stream",
             jumbo_after, port_flushed, stream_flushed);
    $display("FIGURE bg_calendar_after_jumbo time-triggered %0d late %0d exact %0d", sb.tt_frames[0], sb.late[0],
             sb.exact[0]);
    expect_true(small_after >= credit - HOLD_MARGIN,
                $sformatf("bg_calendar_after_jumbo: slot 3 sent %0d frames from S + %0d ns, %0d of credit",
                          small_after, AFTER_SETTLE_NS, credit));
    expect_true(jumbo_after == 0,
                $sformatf("bg_calendar_after_jumbo: %0d jumbo frames started after S", jumbo_after));

    // Only the frame due at s can leave the pool and not start. Another jumbo job is admitted
    // neither while that frame waits (two guard bands exceed 4,000 ns) nor after the flush (no
    // window of this calendar holds a jumbo frame). The flush takes that frame and at most the
    // slot's two pooled jobs, and the port also counts the slot 3 frames and jobs it takes.
    expect_true(stream_flushed >= 1 && stream_flushed <= 3 && port_flushed >= stream_flushed,
                $sformatf("bg_calendar_after_jumbo: S_FLUSHED %0d and SS_FLUSHED %0d, 1 to 3 of the stream expected",
                          port_flushed, stream_flushed));
    expect_true(sb.tt_frames[0] >= tt_wanted,
                $sformatf("bg_calendar_after_jumbo: %0d time-triggered frames, %0d wanted", sb.tt_frames[0], tt_wanted));
    expect_true(sb.late[0] == 0 && sb.exact[0] == sb.tt_frames[0],
                $sformatf("bg_calendar_after_jumbo: %0d of %0d time-triggered frames exact, %0d late", sb.exact[0],
                          sb.tt_frames[0], sb.late[0]));
  endtask

  // One 64-byte time-triggered frame every 2,500 ns. Slot 2 sends 64-byte frames throughout. Slot 5
  // holds two jobs of 9,216-byte frames that fit no gap, and a stream commit retires the template
  // they were made from. Slot 5 is then disabled and, 3 us later, enabled with another 64-byte
  // stream.
  localparam int     AGAIN_TT_STREAM = 70;
  localparam int     AGAIN_SMALL_STREAM = 71;
  localparam int     AGAIN_JUMBO_STREAM = 72;
  localparam int     AGAIN_NEW_STREAM = 73;
  localparam int     AGAIN_JUMBO_TMPL = 2;
  localparam int     AGAIN_SMALL_SLOT = 2;
  localparam int     AGAIN_JUMBO_SLOT = 5;
  localparam longint AGAIN_CYCLE_NS = 2_500;
  localparam longint AGAIN_SOLO_NS = 5_000;
  localparam longint AGAIN_HELD_NS = 15_000;
  localparam longint AGAIN_OFF_NS = 3_000;
  localparam longint AGAIN_WINDOW_NS = 30_000;

  // The disable starts a background flush, which discards the slot's two old jobs without building
  // them. The bound allows two builds of B = ceil(41 x (19 + 9,216 / 16) / 16) = 1,525 ns and
  // another 500 ns each, far more than the flush takes.
  localparam longint AGAIN_BUILD_NS = (41 * (19 + LEN_MAX / 16) + 15) / 16;
  localparam longint AGAIN_FREE_NS = 2 * (AGAIN_BUILD_NS + 500);

  task automatic test_bg_reenable_other_stream();
    mod_cfg_t none[$];
    byte unsigned header[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t horizon;
    longint small_on;
    longint jumbo_on;
    longint off_issued;
    longint off_answered;
    longint again_on;
    longint clear_word;
    longint poll_word;
    longint window;
    longint starts[$];
    longint port_flushed;
    longint stream_flushed;
    logic [31:0] tmpl_word;
    bit dense;
    longint cycle_ns;
    logic [1:0] resp;
    bit busy_at_done;
    bit busy;
    bit any;
    int polls;
    int small_before;
    int small_after;
    int credit_before;
    int credit_after;
    int jumbo;
    int again;
    int credit;
    int tt_wanted;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    template_l2(AGAIN_JUMBO_TMPL, none);
    write_stream_desc(stream_default(AGAIN_TT_STREAM, 0, 0, 64));
    write_stream_desc(be_stream_cfg(AGAIN_SMALL_STREAM, 0, 0, 64, 64));
    write_stream_desc(be_stream_cfg(AGAIN_JUMBO_STREAM, 0, AGAIN_JUMBO_TMPL, LEN_MAX, LEN_MAX));
    // a 64-byte frame holds the whole signature only behind the plain Ethernet header
    write_stream_desc(be_stream_cfg(AGAIN_NEW_STREAM, 0, 0, 64, 64));
    // +dense_calendar: eight frames 250 ns apart in a cycle of 2,000 ns, whose windows of about
    // 220 ns are shorter than the guard band of a 1,518-byte frame
    dense = $test$plusargs("dense_calendar");
    cycle_ns = dense ? 2_000 : AGAIN_CYCLE_NS;
    offset = '{100};
    stream = '{AGAIN_TT_STREAM};
    if (dense) begin
      offset.delete();
      stream.delete();
      for (int i = 0; i < 8; i++) begin
        offset.push_back(100 + 250 * i);
        stream.push_back(AGAIN_TT_STREAM);
      end
    end
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
    start_traffic(1, swap);

    run_until(swap);
    small_on = word;
    enable_slot(0, AGAIN_SMALL_SLOT, AGAIN_SMALL_STREAM, 0, 64, 2_000, 0, 0, 64);
    run_until(now() + ns_fixed(AGAIN_SOLO_NS));
    jumbo_on = word;
    enable_slot(0, AGAIN_JUMBO_SLOT, AGAIN_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);
    run_until(now() + ns_fixed(2_000));

    // retire the template copy of the pooled jobs
    ethernet_header(header, AGAIN_JUMBO_TMPL, 16'h88B5);
    header[11] = 8'h5A;
    write_template(AGAIN_JUMBO_TMPL, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), none);
    commit_streams(8_000);
    template_busy(AGAIN_JUMBO_TMPL, busy_at_done, any);
    expect_true(busy_at_done, "bg_reenable_other_stream: template free at done, while its jobs are pooled");
    run_until(gm.timeline.time_of(jumbo_on) + ns_fixed(AGAIN_HELD_NS));

    sb.slot[0][AGAIN_JUMBO_SLOT].en = 0;
    write_slot_ctrl(0, AGAIN_JUMBO_SLOT, 0, 0, 0, off_issued);
    off_answered = word;

    // the retired copy becomes writable while the slot is taken up again
    busy = 1;
    polls = 0;
    clear_word = -1;
    poll_word = off_answered;
    tmpl_word = 32'h5A5A_0000;
    resp = 2'b11;
    fork
      begin
        while (busy && word < off_answered + ns_words(AGAIN_FREE_NS)) begin
          template_busy(AGAIN_JUMBO_TMPL, busy, any);
          poll_word = word;
          polls++;
        end
        if (!busy) clear_word = poll_word;
        host.write(22'(WIN_TMPL_BASE + AGAIN_JUMBO_TMPL * TMPL_STRIDE), tmpl_word, resp);
        if (resp == 2'b00) model.write(22'(WIN_TMPL_BASE + AGAIN_JUMBO_TMPL * TMPL_STRIDE), tmpl_word);
      end
      begin
        run_until(gm.timeline.time_of(off_issued) + ns_fixed(AGAIN_OFF_NS));
        again_on = word;
        enable_slot(0, AGAIN_JUMBO_SLOT, AGAIN_NEW_STREAM, 0, 64, 2_000, 0, 0, 64);
      end
    join
    horizon = gm.timeline.time_of(again_on) + ns_fixed(AGAIN_WINDOW_NS);
    run_until(horizon + ns_fixed(2_000));
    check_received();
    void'(sb.check_missing(0, horizon));

    // Slot 2 before the disable, and from the disable on. The old jobs hold its frames behind them
    // for at most the bound above, which its bucket depth of 31 frames outlasts.
    stream_starts(0, AGAIN_SMALL_STREAM, small_on + ns_words(2_000), off_issued, starts);
    small_before = starts.size();
    credit_before = hold_credit(off_issued - small_on - ns_words(2_000));
    stream_starts(0, AGAIN_SMALL_STREAM, off_issued, gm.timeline.word_of(horizon), starts);
    small_after = starts.size();
    credit_after = hold_credit(gm.timeline.word_of(horizon) - off_issued);

    // the new stream of slot 5 starts with a full bucket, which covers its wait behind the old jobs
    window = ns_words(AGAIN_WINDOW_NS);
    credit = hold_credit(window);
    stream_starts(0, AGAIN_NEW_STREAM, again_on, again_on + window, starts);
    again = starts.size();
    stream_starts(0, AGAIN_JUMBO_STREAM, 0, word, starts);
    jumbo = starts.size();
    tt_wanted = int'((horizon - swap - ns_fixed(offset[0]) - 1) / ns_fixed(cycle_ns)) * offset.size() + 1;
    hold_flushed(AGAIN_JUMBO_STREAM, port_flushed, stream_flushed);

    $display("FIGURE bg_reenable_other_stream slot 2 frames %0d of %0d credit before the disable, %0d of %0d from it",
             small_before, credit_before, small_after, credit_after);
    $display("FIGURE bg_reenable_other_stream slot 5 new stream %0d frames in %0d words, credit %0d, jumbo frames %0d",
             again, window, credit, jumbo);
    $display("FIGURE bg_reenable_other_stream template busy at done %0d, clear %0d words after the disable (%0d allowed)",
             busy_at_done, clear_word < 0 ? -1 : clear_word - off_answered, ns_words(AGAIN_FREE_NS));
    $display("FIGURE bg_reenable_other_stream template busy read %0d times, write answered %0d", polls, resp);
    $display("FIGURE bg_reenable_other_stream flushed %0d on the port and %0d of the jumbo stream", port_flushed,
             stream_flushed);
    $display("FIGURE bg_reenable_other_stream time-triggered %0d late %0d exact %0d", sb.tt_frames[0], sb.late[0],
             sb.exact[0]);
    expect_true(small_before >= credit_before - HOLD_MARGIN,
                $sformatf("bg_reenable_other_stream: slot 2 sent %0d frames before the disable, %0d of credit",
                          small_before, credit_before));
    expect_true(small_after >= credit_after - HOLD_MARGIN,
                $sformatf("bg_reenable_other_stream: slot 2 sent %0d frames from the disable, %0d of credit",
                          small_after, credit_after));
    expect_true(again >= credit - HOLD_MARGIN,
                $sformatf("bg_reenable_other_stream: slot 5 sent %0d frames of its new stream, %0d of credit", again,
                          credit));
    expect_true(jumbo == 0, $sformatf("bg_reenable_other_stream: %0d jumbo frames on the wire", jumbo));
    expect_true(clear_word >= 0 && clear_word <= off_answered + ns_words(AGAIN_FREE_NS),
                $sformatf("bg_reenable_other_stream: template %0d read %s %0d words after the disable, %0d allowed",
                          AGAIN_JUMBO_TMPL, busy ? "busy" : "clear", poll_word - off_answered,
                          ns_words(AGAIN_FREE_NS)));
    expect_true(resp == 2'b00, $sformatf("bg_reenable_other_stream: write to the retired template answered %0d", resp));

    // both old jobs are discarded, and the slot makes no jumbo job once disabled; the port also
    // counts the slot 2 frames and jobs that the flush takes
    expect_true(stream_flushed == 2 && port_flushed >= stream_flushed,
                $sformatf("bg_reenable_other_stream: S_FLUSHED %0d and SS_FLUSHED %0d, 2 of the stream expected",
                          port_flushed, stream_flushed));
    expect_true(sb.tt_frames[0] >= tt_wanted,
                $sformatf("bg_reenable_other_stream: %0d time-triggered frames, %0d wanted", sb.tt_frames[0], tt_wanted));
    expect_true(sb.late[0] == 0 && sb.exact[0] == sb.tt_frames[0],
                $sformatf("bg_reenable_other_stream: %0d of %0d time-triggered frames exact, %0d late", sb.exact[0],
                          sb.tt_frames[0], sb.late[0]));
  endtask
