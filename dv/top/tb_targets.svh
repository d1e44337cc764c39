  // background slots are live registers, so they go straight to the host
  task automatic enable_slot(int port, int k, int stream, bit gap_mode, int rate, int depth, int gap_min,
                             int gap_max, int max_len);
    int unsigned base;
    slot_cfg_t cfg;
    longint issued;
    base = WIN_BG_BASE + port * BG_PORT_STRIDE + k * BG_SLOT_STRIDE;
    cfg.en = 1;
    cfg.gap_mode = gap_mode;
    cfg.stream = stream;
    cfg.rate = rate;
    cfg.depth = depth;
    cfg.gap_min = gap_min;
    cfg.gap_max = gap_max;
    cfg.max_len = max_len;
    cfg.enable_word = word;
    sb.set_slot(port, k, cfg);
    host.write_ok(22'(base + B_RATE), 32'(rate));
    host.write_ok(22'(base + B_DEPTH), 32'(depth));
    host.write_ok(22'(base + B_GAP), {16'(gap_max), 16'(gap_min)});
    issued = word;
    host.write_ok(22'(base + B_CTRL), 32'(1 << B_CTRL_EN | gap_mode << B_CTRL_GAP_MODE | stream << B_CTRL_STREAM_LSB));
    sb.slot_written(port, k, issued, word);
  endtask

  task automatic disable_slot(int port, int k);
    host.write_ok(22'(WIN_BG_BASE + port * BG_PORT_STRIDE + k * BG_SLOT_STRIDE + B_CTRL), 32'd0);
    sb.slot[port][k].en = 0;
  endtask

  function automatic stream_cfg_t be_stream_cfg(int stream, int port, int tmpl, int len_min, int len_max);
    stream_cfg_t s;
    s = stream_default(stream, port, tmpl, len_min);
    s.be = 1;
    s.len_mode = (len_max > len_min) ? LEN_RAND : LEN_FIXED;
    s.len_max = len_max;
    s.pay_mode = PAY_PRBS15;
    return s;
  endfunction

  task automatic wait_calendar_idle(int port);
    logic [31:0] data;
    logic [1:0] resp;
    for (int i = 0; i < 400; i++) begin
      host.read(22'(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + port * G_CAL_COMMIT_STRIDE + G_CAL_STATUS), data, resp);
      if (!data[8]) return;
      run_until(now() + ns_fixed(1_000));
    end
    expect_true(0, $sformatf("calendar commit of port %0d still pending", port));
  endtask

  // sorted offsets about evenly spread over a cycle, with a jitter below a quarter of the spacing
  function automatic void spread_offsets(int count, longint cycle_ns, longint first_ns, ref longint offset[$]);
    longint spacing;
    offset.delete();
    spacing = (cycle_ns - first_ns) / count;
    for (int j = 0; j < count; j++) offset.push_back(first_ns + j * spacing + $urandom_range(int'(spacing / 4)));
  endfunction

  // time-triggered frames in their words under full background load
  task automatic test_tt_exact();
    mod_cfg_t none[$];
    stg_pay_mode_e pay[6] = '{PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31, PAY_INCR, PAY_FIXED};
    int target;
    int entries;
    int cycles;
    longint cycle_ns;
    fixed_t swap;
    fixed_t horizon;

    target = $test$plusargs("long") ? 20_000 : 2_000;
    entries = 64;
    cycle_ns = 12_800;
    cycles = (target + entries - 1) / entries + 1;
    watchdog_words = 200_000 + longint'(cycles) * cycle_ns * 100 / 256;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);

    for (int p = 0; p < PORTS; p++) begin
      longint offset[$];
      int stream[$];
      for (int i = 0; i < 16; i++) begin
        stream_cfg_t s;
        s = stream_default(p * 64 + i, p, i % 2, 64);
        s.pay_mode = pay[(i + p) % 6];
        s.len_mode = (i % 3 == 0) ? LEN_FIXED : (i % 3 == 1) ? LEN_INCR : LEN_RAND;
        s.len_min = (i % 2 == 0) ? 64 : 82;
        s.len_max = s.len_min + 150;
        write_stream_desc(s);
      end
      write_stream_desc(be_stream_cfg(p * 64 + 40, p, 0, 64, 400));
      write_stream_desc(be_stream_cfg(p * 64 + 41, p, 1, 90, 300));
      write_stream_desc(be_stream_cfg(p * 64 + 42, p, 0, 64, 64));
      spread_offsets(entries, cycle_ns, 100, offset);
      for (int j = 0; j < entries; j++) stream.push_back(p * 64 + j % 16);
      write_calendar(p, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
    end
    start_traffic(PORTS, swap);

    // token bucket at half the line rate, random gap, and a second bucket of minimum frames
    for (int p = 0; p < PORTS; p++) begin
      enable_slot(p, 0, p * 64 + 40, 0, 256, 4096, 0, 0, 400);
      enable_slot(p, 3, p * 64 + 41, 1, 0, 0, 16, 200, 300);
      enable_slot(p, 5, p * 64 + 42, 0, 64, 1024, 0, 0, 64);
    end

    horizon = swap + ns_fixed(longint'(cycles) * cycle_ns);
    run_until(horizon + ns_fixed(3_000));
    for (int p = 0; p < PORTS; p++) begin
      real load;
      void'(sb.check_missing(p, horizon));
      load = 100.0 * real'(sb.wire_words[p]) / real'(sb.last_word[p] - sb.first_word[p] + 1);
      $display("FIGURE tt_exact port %0d frames %0d late %0d exact %0d", p, sb.tt_frames[p], sb.late_flagged[p],
               sb.exact[p]);
      $display("FIGURE tt_exact_load port %0d background %0d wire %0.1f %% bucket_checks %0d gap_checks %0d", p,
               sb.be_frames[p], load, sb.bucket_checked[p], sb.gap_checked[p]);
      expect_true(sb.tt_frames[p] >= target, $sformatf("port %0d sent %0d time-triggered frames, %0d wanted", p,
                                                       sb.tt_frames[p], target));
      expect_true(sb.exact[p] == sb.tt_frames[p] - sb.late_flagged[p],
                  $sformatf("port %0d: %0d of %0d unflagged frames left exactly", p, sb.exact[p],
                            sb.tt_frames[p] - sb.late_flagged[p]));
      expect_true(sb.be_frames[p] >= sb.tt_frames[p] / 2, $sformatf("port %0d: only %0d background frames", p,
                                                                    sb.be_frames[p]));
      expect_true(sb.gap_checked[p] > 0, $sformatf("port %0d: no random-gap frame followed a background frame", p));
    end
  endtask

  // reconfiguration under traffic, every frame checked against the copies in force at its
  // scheduled time
  stream_cfg_t reconfig_stream[int];
  int          reconfig_tt[PORTS][$];
  int          reconfig_be[PORTS];

  function automatic void reconfig_calendar(int port, fixed_t base, longint cycle_ns);
    longint offset[$];
    int stream[$];
    int count;
    count = $urandom_range(6, 14);
    spread_offsets(count, cycle_ns, 200, offset);
    for (int j = 0; j < count; j++) stream.push_back(reconfig_tt[port][$urandom_range(reconfig_tt[port].size() - 1)]);
    write_calendar(port, base, cycle_ns, offset, stream);
  endfunction

  function automatic void reconfig_templates(int variant);
    mod_cfg_t none[$];
    mod_cfg_t mods[$];
    mods = '{
      '{op: MOD_INC, offset: 34, width: 2, step: 1 + variant, min: 1000, max: 1000 + 7 * (variant + 1), list_last: 0},
      '{op: MOD_LIST, offset: 11, width: 1, step: 0, min: 0, max: 0, list_last: 2 + variant % 10},
      '{op: MOD_RAND, offset: 5, width: 1, step: 0, min: 0, max: 15 + variant, list_last: 0}
    };
    template_l2(2, mods);
    mods[0].offset = 8;
    mods[1].op = MOD_DEC;
    mods[1].offset = 2;
    mods[1].width = 2;
    mods[1].step = 3 + variant;
    mods[1].min = 100;
    mods[1].max = 400;
    template_udp(3, mods);
  endfunction

  task automatic test_reconfig(bit steps);
    mod_cfg_t none[$];
    stg_pay_mode_e pay[6] = '{PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31, PAY_INCR, PAY_FIXED};
    fixed_t swap;
    fixed_t ignored;
    int changes;
    int cal_commits;
    int strm_commits;

    watchdog_words = 1_500_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    reconfig_templates(0);
    for (int p = 0; p < PORTS; p++) begin
      reconfig_tt[p].delete();
      for (int i = 0; i < 6; i++) begin
        stream_cfg_t s;
        s = stream_default(p * 32 + i, p, i % 4, 64);
        if (i % 4 == 1 || i % 4 == 3) s.len_min = 100;
        s.len_max = s.len_min + 40 * (i % 3);
        s.len_mode = (i % 3 == 0) ? LEN_FIXED : (i % 3 == 1) ? LEN_INCR : LEN_RAND;
        s.pay_mode = pay[(i + p) % 6];
        if (i == 5) begin
          s.inj = INJ_SKIP_SEQ;
          s.inj_n = 7;
        end
        reconfig_stream[s.stream] = s;
        reconfig_tt[p].push_back(s.stream);
        write_stream_desc(s);
      end
      reconfig_be[p] = p * 32 + 20;
      reconfig_stream[reconfig_be[p]] = be_stream_cfg(reconfig_be[p], p, 0, 64, 300);
      write_stream_desc(reconfig_stream[reconfig_be[p]]);
      reconfig_calendar(p, to_fixed('{sec: 11, ns: 0}), 10_000);
    end
    start_traffic(PORTS, swap);
    for (int p = 0; p < PORTS; p++) enable_slot(p, 1, reconfig_be[p], 0, 96, 2048, 0, 0, 400);
    run_until(swap + ns_fixed(10_000));

    changes = 0;
    cal_commits = 0;
    strm_commits = 0;
    for (int i = 0; i < 50; i++) begin
      int kind;
      kind = i % 5;
      if (steps && (i == 17 || i == 34)) begin
        step_under_traffic(i == 17 ? 150_000 : -120_000, PORTS);
        run_until(now() + ns_fixed(6_000));
      end
      case (kind)
        // new calendar with its base before or after the change time
        0, 3: begin
          int p;
          longint cycle_ns;
          fixed_t change;
          p = (i / 2) % PORTS;
          wait_calendar_idle(p);
          cycle_ns = 8_000 + 2_000 * $urandom_range(6);
          change = word_time(now()) + ns_fixed(6_000 + $urandom_range(6_000));
          if ($urandom_range(1)) reconfig_calendar(p, change + ns_fixed($urandom_range(3) * 1_500 + 17), cycle_ns);
          else reconfig_calendar(p, change - ns_fixed(cycle_ns * $urandom_range(1, 40) + $urandom_range(999)), cycle_ns);
          commit_calendar(p, longint'((change - word_time(now())) >> 32), 0, CR_NONE, ignored);
          cal_commits++;
        end
        // length, payload and enable of two streams
        1: begin
          for (int j = 0; j < 2; j++) begin
            int p;
            stream_cfg_t s;
            p = $urandom_range(PORTS - 1);
            s = reconfig_stream[reconfig_tt[p][$urandom_range(reconfig_tt[p].size() - 1)]];
            s.pay_mode = pay[$urandom_range(5)];
            s.len_mode = stg_len_mode_e'($urandom_range(2));
            s.len_max = s.len_min + $urandom_range(200);
            s.disabled = ($urandom_range(5) == 0);
            reconfig_stream[s.stream] = s;
            write_stream_desc(s);
          end
          commit_streams(4_500 + $urandom_range(3_000));
          strm_commits++;
        end
        // templates, marked alone so that unmarked streams keep their own state
        2: begin
          reconfig_templates(i / 5);
          commit_streams(4_500 + $urandom_range(3_000));
          strm_commits++;
        end
        // background stream and a start time ahead
        4: begin
          int p;
          stream_cfg_t s;
          p = $urandom_range(PORTS - 1);
          s = reconfig_stream[reconfig_be[p]];
          s.len_max = 64 + $urandom_range(400);
          s.pay_mode = pay[$urandom_range(5)];
          reconfig_stream[s.stream] = s;
          write_stream_desc(s);
          s = reconfig_stream[reconfig_tt[p][0]];
          s.disabled = 0;
          s.start = word_time(now()) + ns_fixed(20_000);
          reconfig_stream[s.stream] = s;
          write_stream_desc(s);
          commit_streams(4_500 + $urandom_range(3_000));
          strm_commits++;
        end
      endcase
      changes++;
      run_until(now() + ns_fixed(1_000 + $urandom_range(3_000)));
    end
    run_until(now() + ns_fixed(20_000));
    for (int p = 0; p < PORTS; p++) begin
      disable_slot(p, 1);
      void'(sb.check_missing(p, now() - ns_fixed(5_000)));
    end
    $display("FIGURE reconfig changes %0d calendar %0d stream %0d steps %0d frames %0d %0d %0d %0d skips %0d errors %0d",
             changes, cal_commits, strm_commits, steps ? 2 : 0, sb.tt_frames[0] + sb.be_frames[0],
             sb.tt_frames[1] + sb.be_frames[1], sb.tt_frames[2] + sb.be_frames[2], sb.tt_frames[3] + sb.be_frames[3],
             sb.seen_skip[0] + sb.seen_skip[1] + sb.seen_skip[2] + sb.seen_skip[3], sb.errors);
    expect_true(sb.seen_skip[0] + sb.seen_skip[1] + sb.seen_skip[2] + sb.seen_skip[3] > 0,
                "no injected sequence gap was seen");
  endtask

  // error injection on marked streams, checked at the receiver
  task automatic test_inject();
    mod_cfg_t none[$];
    stream_cfg_t s[7];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    int frames[int];
    int expected_bad;
    int expected_runt;
    int expected_oversize;

    watchdog_words = 600_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    s[0] = stream_default(0, 0, 0, 64);
    s[0].inj = INJ_BAD_FCS;
    s[0].inj_n = 3;
    s[1] = stream_default(1, 0, 0, 100);
    s[1].inj = INJ_RUNT;
    s[1].inj_n = 4;
    s[1].inj_count = 3;
    s[2] = stream_default(2, 0, 1, 200);
    s[2].inj = INJ_OVERSIZE;
    s[2].inj_n = 5;
    s[2].inj_count = 2;
    s[3] = stream_default(3, 0, 1, 128);
    s[3].inj = INJ_SKIP_SEQ;
    s[3].inj_n = 2;
    s[3].inj_count = 5;
    s[4] = stream_default(4, 0, 0, 80);
    s[4].len_mode = LEN_INCR;
    s[4].len_max = 90;
    s[4].inj = INJ_BAD_FCS;
    s[4].inj_n = 1;
    s[4].inj_count = 4;
    s[5] = stream_default(5, 1, 0, 64);
    s[5].inj = INJ_RUNT;
    s[5].inj_n = 1;
    s[6] = be_stream_cfg(6, 1, 0, 64, 200);
    s[6].inj = INJ_BAD_FCS;
    s[6].inj_n = 2;
    foreach (s[i]) write_stream_desc(s[i]);
    offset = '{1_000, 3_000, 5_000, 12_000, 14_000};
    stream = '{0, 1, 2, 3, 4};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 20_000, offset, stream);
    offset = '{700, 2_700};
    stream = '{5, 5};
    write_calendar(1, to_fixed('{sec: 11, ns: 0}), 4_000, offset, stream);
    start_traffic(2, swap);
    enable_slot(1, 2, 6, 0, 32, 600, 0, 0, 200);
    run_until(swap + ns_fixed(120_000));

    // a commit that marks stream 3 restarts its injection counters
    write_stream_desc(s[3]);
    commit_streams(6_000);
    run_until(now() + ns_fixed(120_000));
    disable_slot(1, 2);
    run_until(now() + ns_fixed(5_000));
    for (int p = 0; p < 2; p++) void'(sb.check_missing(p, now() - ns_fixed(4_000)));

    foreach (s[i]) frames[i] = sb.stream_frames.exists(i) ? int'(sb.stream_frames[i]) : 0;
    expected_bad = frames[0] / 3 + (frames[4] < 4 ? frames[4] : 4);
    expected_runt = (frames[1] / 4 < 3 ? frames[1] / 4 : 3);
    expected_oversize = (frames[2] / 5 < 2 ? frames[2] / 5 : 2);
    $display("FIGURE inject bad_fcs %0d runt %0d oversize %0d skip %0d background_bad_fcs %0d port1_runt %0d",
             sb.seen_bad_fcs[0], sb.seen_runt[0], sb.seen_oversize[0], sb.seen_skip[0], sb.seen_bad_fcs[1],
             sb.seen_runt[1]);
    expect_true(sb.seen_bad_fcs[0] == expected_bad, $sformatf("port 0: %0d bad fcs frames, %0d expected",
                                                              sb.seen_bad_fcs[0], expected_bad));
    expect_true(sb.seen_runt[0] == expected_runt, $sformatf("port 0: %0d runts, %0d expected", sb.seen_runt[0],
                                                            expected_runt));
    expect_true(sb.seen_oversize[0] == expected_oversize, $sformatf("port 0: %0d oversize frames, %0d expected",
                                                                    sb.seen_oversize[0], expected_oversize));
    expect_true(sb.seen_skip[0] >= 5 && sb.seen_skip[0] <= 10, $sformatf("port 0: %0d skipped numbers",
                                                                         sb.seen_skip[0]));
    expect_true(sb.seen_runt[1] == frames[5], $sformatf("port 1: %0d runts of %0d frames", sb.seen_runt[1],
                                                        frames[5]));
    // a background flush rewinds the injection counters, so only the frames sent take turns
    expect_true(sb.seen_bad_fcs[1] == frames[6] / 2,
                $sformatf("port 1: %0d background bad fcs of %0d frames sent", sb.seen_bad_fcs[1], frames[6]));
    expect_true(frames[0] >= 10 && frames[2] >= 10 && frames[6] >= 10, "too few frames to judge the injection");
  endtask
