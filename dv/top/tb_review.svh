  // first cycle start of a calendar at or after a time
  function automatic fixed_t next_cycle(fixed_t base, longint cycle_ns, fixed_t at);
    return first_boundary(base, cycle_ns, at);
  endfunction

  // port 0 overloaded with jumbo frames while port 1 at 64-byte rate must stay on time
  task automatic test_rev2_case1();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    stream_cfg_t s;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    s = stream_default(0, 0, 1, LEN_MAX);
    s.pay_mode = PAY_INCR;
    write_stream_desc(s);
    s = stream_default(1, 0, 0, LEN_MAX);
    write_stream_desc(s);
    offset = '{100, 2_100, 4_100, 6_100};
    stream = '{0, 1, 0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 8_000, offset, stream);
    for (int i = 0; i < 4; i++) write_stream_desc(stream_default(10 + i, 1, i % 2 == 0 ? 0 : 1, i % 2 == 0 ? 64 : 82));
    spread_offsets(80, 8_000, 50, offset);
    stream.delete();
    for (int j = 0; j < 80; j++) stream.push_back(10 + j % 4);
    write_calendar(1, to_fixed('{sec: 11, ns: 0}), 8_000, offset, stream);
    start_traffic(2, swap);
    run_until(swap + ns_fixed(80_000));
    void'(sb.check_missing(1, swap + ns_fixed(75_000)));
    $display("FIGURE rev2_case1 port 0 frames %0d late %0d port 1 frames %0d late %0d", sb.tt_frames[0], sb.late[0],
             sb.tt_frames[1], sb.late[1]);
    expect_true(sb.late[1] == 0, $sformatf("port 1 sent %0d frames late", sb.late[1]));
    expect_true(sb.tt_frames[1] >= 700, $sformatf("port 1 sent %0d frames", sb.tt_frames[1]));
    expect_true(sb.late[0] > 10, $sformatf("port 0 was not overloaded (%0d late)", sb.late[0]));
  endtask

  // oversize injection on a background stream with the background buffer nearly full
  task automatic test_rev2_case2();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    stream_cfg_t s;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    write_stream_desc(stream_default(0, 0, 0, 64));
    s = be_stream_cfg(1, 0, 1, 1518, 1518);
    s.pay_mode = PAY_PRBS23;
    s.inj = INJ_OVERSIZE;
    s.inj_n = 3;
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(2, 0, 0, 64, 1518));

    // dense time-triggered frames for 12 us hold the background buffer back, then 8 us free
    offset.delete();
    stream.delete();
    for (int j = 0; j < 40; j++) begin
      offset.push_back(100 + 300 * j);
      stream.push_back(0);
    end
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 20_000, offset, stream);
    start_traffic(1, swap);
    enable_slot(0, 0, 1, 0, 1024, 40_000, 0, 0, LEN_OVERSIZE);
    enable_slot(0, 1, 2, 0, 256, 8_000, 0, 0, 1518);
    run_until(swap + ns_fixed(200_000));
    disable_slot(0, 0);
    disable_slot(0, 1);
    void'(sb.check_missing(0, swap + ns_fixed(195_000)));
    $display("FIGURE rev2_case2 time-triggered %0d background %0d oversize %0d", sb.tt_frames[0], sb.be_frames[0],
             sb.seen_oversize[0]);
    expect_true(sb.seen_oversize[0] >= 3, $sformatf("%0d oversize frames", sb.seen_oversize[0]));
    expect_true(sb.be_frames[0] >= 20, $sformatf("%0d background frames", sb.be_frames[0]));
  endtask

  // a late port holds X before T and Y after T when a commit at T changes X, and later one that
  // disables X. The frame of X scheduled before T is built from the old copies and still leaves.
  task automatic test_rev2_case3();
    mod_cfg_t none[$];
    byte unsigned header[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t base;
    fixed_t change;
    stream_cfg_t a;
    stream_cfg_t x;
    stream_cfg_t y;
    logic [1:0] state;
    logic [2:0] reason;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    ethernet_header(header, 4, 16'h88B6);
    write_template(4, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), none);
    a = stream_default(0, 0, 1, LEN_MAX);
    write_stream_desc(a);
    write_stream_desc(stream_default(1, 0, 1, LEN_MAX));
    x = stream_default(2, 0, 4, 64);
    write_stream_desc(x);
    y = stream_default(3, 0, 0, 64);
    write_stream_desc(y);
    base = to_fixed('{sec: 11, ns: 0});
    offset = '{0, 100, 2_000, 3_000};
    stream = '{0, 1, 2, 3};
    write_calendar(0, base, 10_000, offset, stream);
    start_traffic(1, swap);
    run_until(swap + ns_fixed(20_000));

    // new descriptor and template for X, T between its entry and Y's
    x.len_min = 120;
    x.len_max = 120;
    x.pay_mode = PAY_INCR;
    write_stream_desc(x);
    header[6] = 8'hEE;
    write_template(4, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), none);
    cfg_flush();
    change = next_cycle(base, 10_000, word_time(now()) + ns_fixed(7_000)) + ns_fixed(2_100);
    commit_streams(longint'((change - word_time(now())) >> 32));

    // the retired copies are overwritten at once, so an early done would show in the old frame of X
    for (int i = 0; i < header.size(); i++) header[i] = 8'hA5;
    write_template(4, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), none, 0);
    run_until(now() + ns_fixed(25_000));

    // then X is deleted with a frame of it queued before T
    x.disabled = 1;
    write_stream_desc(x);
    cfg_flush();
    change = next_cycle(base, 10_000, word_time(now()) + ns_fixed(7_000)) + ns_fixed(2_100);
    commit_streams(longint'((change - word_time(now())) >> 32));
    read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
    run_until(now() + ns_fixed(30_000));
    void'(sb.check_missing(0, now() - ns_fixed(9_000)));
    expect_true(sb.late[0] > 4, $sformatf("port 0 was never late (%0d late frames)", sb.late[0]));
    expect_true(sb.stream_frames.exists(2) && sb.stream_frames[2] >= 4, "too few frames of X");
  endtask

  // back-to-back jumbo time-triggered frames with a jumbo background job arriving while the second
  // waits for space
  task automatic test_rev2_case4();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    stream_cfg_t s;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    write_stream_desc(stream_default(0, 0, 1, LEN_MAX));
    s = stream_default(1, 0, 0, LEN_MAX);
    s.pay_mode = PAY_PRBS7;
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(2, 0, 1, LEN_MAX, LEN_MAX));
    offset = '{100, 3_060};
    stream = '{0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 12_000, offset, stream);
    start_traffic(1, swap);
    enable_slot(0, 4, 2, 0, 4096, 20_000, 0, 0, LEN_MAX);
    run_until(swap + ns_fixed(120_000));
    disable_slot(0, 4);
    void'(sb.check_missing(0, swap + ns_fixed(115_000)));
    $display("FIGURE rev2_case4 time-triggered %0d late %0d background %0d", sb.tt_frames[0], sb.late[0],
             sb.be_frames[0]);
    expect_true(sb.late[0] == 0, $sformatf("%0d time-triggered frames late", sb.late[0]));
    expect_true(sb.tt_frames[0] >= 18, $sformatf("%0d time-triggered frames", sb.tt_frames[0]));
    expect_true(sb.be_frames[0] >= 5, $sformatf("%0d background frames", sb.be_frames[0]));
  endtask

  // a backward step of 1 ms just after the lookahead crossed S
  task automatic test_rev2_case5();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t s_new;
    logic [1:0] state;
    logic [2:0] reason;
    watchdog_words = 900_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    write_stream_desc(stream_default(0, 0, 0, 64));
    write_stream_desc(stream_default(1, 0, 1, 200));
    offset = '{1_000, 5_000};
    stream = '{0, 0};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    start_traffic(1, swap);
    run_until(swap + ns_fixed(12_000));

    offset = '{500, 3_500};
    stream = '{1, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 300}), 7_000, offset, stream);
    commit_calendar(0, 20_000, 0, CR_NONE, s_new);
    run_until(s_new - ns_fixed(3_000));
    step_under_traffic(-1_000_000, 1);
    read_status(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_STATUS, state, reason);
    expect_true(state == CS_PENDING, $sformatf("calendar commit state %0d after the step before S, pending expected",
                                               state));
    run_until(s_new - ns_fixed(2_000));
    read_status(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_STATUS, state, reason);
    expect_true(state == CS_PENDING, $sformatf("calendar commit state %0d 2 us before S in the new time line",
                                               state));
    run_until(s_new + ns_fixed(30_000));
    read_status(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_STATUS, state, reason);
    expect_true(state == CS_DONE, $sformatf("calendar commit state %0d after S, done expected", state));
    void'(sb.check_missing(0, s_new + ns_fixed(25_000)));
    expect_true(sb.stream_frames.exists(1) && sb.stream_frames[1] >= 6, "too few frames of the new calendar");
  endtask

  // a prbs generator from the all-ones seed compared over frame positions first to last
  function automatic bit prbs_seed_matches(stg_frame f, int order, int tap, int first, int last);
    logic [30:0] state;
    logic [30:0] mask;
    mask = (31'h1 << order) - 1;
    state = mask;
    for (int i = 0; i <= last; i++) begin
      byte unsigned value;
      for (int b = 0; b < 8; b++) begin
        logic bit_new;
        bit_new = state[order-1] ^ state[tap-1];
        state = ((state << 1) | 31'(bit_new)) & mask;
        value[b] = bit_new;
      end
      if (i >= first && f.data[i] != value) return 0;
    end
    return 1;
  endfunction

  // a commit from prbs-31 to prbs-7, and a list made shorter than the current index of a stream
  task automatic test_rev2_case6();
    mod_cfg_t none[$];
    mod_cfg_t list_mod[$];
    byte unsigned header[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t change;
    stream_cfg_t s;
    bit first_prbs;
    bit first_list;
    int earlier;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    ethernet_header(header, 5, 16'h88B5);
    list_mod = '{'{op: MOD_LIST, offset: 11, width: 1, step: 0, min: 0, max: 0, list_last: 15}};
    write_template(5, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), list_mod);
    s = stream_default(0, 0, 0, 100);
    s.pay_mode = PAY_PRBS31;
    write_stream_desc(s);
    write_stream_desc(stream_default(1, 0, 5, 64));
    offset = '{100, 1_000};
    stream = '{0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 2_000, offset, stream);
    sb.capture_stream[0] = 1;
    sb.capture_stream[1] = 1;
    start_traffic(1, swap);
    run_until(swap + ns_fixed(21_000));

    // stream 0 goes to prbs-7 and template 5 to four new list values, with stream 1 left unmarked
    s.pay_mode = PAY_PRBS7;
    write_stream_desc(s);
    list_mod[0].list_last = 3;
    write_template(5, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), list_mod);
    for (int i = 0; i < LIST_LEN; i++) cfg_write(WIN_LIST_BASE + 5 * LIST_STRIDE + 4 * i, 32'h80 + i);
    commit_streams(6_000, 0, 0);
    change = model.desc_hist[0][$].change;
    run_until(change + ns_fixed(20_000));
    void'(sb.check_missing(0, change + ns_fixed(16_000)));

    // start values, read from the received bytes
    first_prbs = 1;
    first_list = 1;
    earlier = 0;
    foreach (sb.captured[i]) if (sb.captured[i].stream == 1 && sb.captured[i].sched < change) earlier++;
    foreach (sb.captured[i]) begin
      stg_frame f;
      f = sb.captured[i];
      if (f.stream == 0 && f.seq == 0) begin
        expect_true(prbs_seed_matches(f, 31, 28, 34, f.len - 5), "first prbs-31 frame after reset is not the seed sequence");
      end
      if (f.stream == 0 && f.sched >= change && first_prbs) begin
        expect_true(prbs_seed_matches(f, 7, 6, 34, f.len - 5),
                    $sformatf("first prbs-7 frame (seq %0d) is not the seed sequence", f.seq));
        first_prbs = 0;
      end
      if (f.stream == 1 && f.sched < change && f.seq < 16) begin
        expect_true(f.data[11] == 8'h30 + 7 * f.seq, $sformatf("list value %02x in frame %0d", f.data[11], f.seq));
      end
      if (f.stream == 1 && f.sched >= change && first_list) begin
        // an index past the new last index restarts at 0
        expect_true(f.data[11] == ((earlier % 16 > 3) ? 8'h80 : 8'(8'h80 + earlier % 16)),
                    $sformatf("first list value after the commit %02x after %0d frames", f.data[11], earlier));
        first_list = 0;
      end
    end
    expect_true(!first_prbs && !first_list, "no frame after the commit");
  endtask

  // Port 0 sends a 9,216-byte time-triggered frame every 5,800 ns, which leaves gaps of about
  // 2,840 ns. A background slot of 9,216-byte frames (2,963 ns by the guard band) never fits
  // them, so the slot of 64-byte frames beside it must keep filling the gaps.
  task automatic test_bg_long_tt_hold();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    stream_cfg_t s;
    longint alone;
    longint beside;
    longint long_frames;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    s = stream_default(0, 0, 1, LEN_MAX);
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(100, 0, 0, 64, 64));
    write_stream_desc(be_stream_cfg(101, 0, 0, LEN_MAX, LEN_MAX));
    offset = '{100};
    stream = '{0};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 5_800, offset, stream);
    start_traffic(1, swap);
    run_until(swap + ns_fixed(10_000));
    enable_slot(0, 3, 100, 0, 64, 2000, 0, 0, 64);
    run_until(swap + ns_fixed(20_000));
    alone = sb.stream_frames.exists(100) ? sb.stream_frames[100] : 0;
    run_until(swap + ns_fixed(50_000));
    alone = sb.stream_frames[100] - alone;
    enable_slot(0, 5, 101, 0, 4000, 20_000, 0, 0, LEN_MAX);
    run_until(swap + ns_fixed(60_000));
    beside = sb.stream_frames[100];
    run_until(swap + ns_fixed(90_000));
    beside = sb.stream_frames[100] - beside;
    long_frames = sb.stream_frames.exists(101) ? sb.stream_frames[101] : 0;
    $display("FIGURE bg_long_tt_hold 64-byte frames in 30 us alone %0d beside the long slot %0d, long frames %0d, late %0d",
             alone, beside, long_frames, sb.late[0]);
    expect_true(sb.late[0] == 0, $sformatf("port 0 sent %0d frames late", sb.late[0]));
    expect_true(alone > 100, $sformatf("%0d frames of the 64-byte slot alone", alone));
    expect_true(beside >= alone / 2, $sformatf("%0d frames of the 64-byte slot beside the long one, %0d alone",
                                               beside, alone));
  endtask

