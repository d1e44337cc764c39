  // loopback transmitter: an independent sender built on the model, for the testbench's own checks
  stg_loop_wire loop_wire[PORTS];

  initial for (int p = 0; p < PORTS; p++) loop_wire[p] = new();

  always @(posedge clk_core) begin
    for (int p = 0; p < PORTS; p++) begin
      logic [63:0] d;
      logic [7:0] c;
      loop_wire[p].word_at(word + 1, d, c);
      loop_txd[p] <= d;
      loop_txc[p] <= c;
    end
  end

  // wire state of the loopback emitter, per port
  longint loop_free[PORTS];
  int     loop_deficit[PORTS];
  longint loop_term[PORTS];

  // patch, append the fcs and send a frame in a word; fault 2 hides the late flag, 3 spoils the
  // compensation word, 4 the fcs, 1 a payload byte
  function automatic void place_frame(int port, stg_frame f, longint start, bit late, int fault);
    logic [31:0] crc;
    logic [15:0] flags;
    logic [31:0] sum;
    fixed_t stamp;
    if (loop_term[port] >= 0) begin
      loop_deficit[port] = loop_deficit[port] + 12 - int'(start * 8 - loop_term[port]);
      if (loop_deficit[port] < 0) loop_deficit[port] = 0;
    end
    if (f.sig_off >= 0) begin
      stamp = word_time(gm.timeline.time_of(start));
      flags = 16'(get_be(f.data, f.sig_off, 2));
      flags[SIG_FLAG_LATE] = late && fault != 2;
      flags[7:4] = gm.timeline.epoch_of(start);
      put_be(f.data, f.sig_off, 64'(flags), 2);
      put_be(f.data, f.sig_off + SIG_TIME_OFF, 64'(from_fixed(stamp).sec), 6);
      put_be(f.data, f.sig_off + SIG_TIME_OFF + 6, 64'(from_fixed(stamp).ns), 4);
      sum = csum_add(0, f.data, f.sig_off + SIG_TIME_OFF, f.sig_off + SIG_TIME_OFF + 9);
      if (late && fault != 2) sum += 32'h8000;
      sum += 32'(flags[7:4]) << 4;
      put_be(f.data, f.sig_off + SIG_COMP_OFF, 64'(~csum_fold(sum) ^ (fault == 3 ? 16'h0100 : 16'h0)), 2);
    end
    if (fault == 1) f.data[f.len/2] ^= 8'h10;
    crc = stg_dv_pkg::crc32_bytes(f.data, f.data.size());
    if (fault == 4) crc = ~crc;
    for (int b = 0; b < 4; b++) f.data.push_back(crc[8*b+:8]);
    loop_wire[port].emit_frame(start, f.data);
    loop_term[port] = start * 8 + 8 + f.len;
    loop_free[port] = start + (8 + f.len + stg_scoreboard::min_gap(f.len, loop_deficit[port], f.be)) / 8;
  endfunction

  // time-triggered frames in their words, background frames between them under the guard band
  function automatic void build_loopback(fixed_t first, fixed_t horizon, bit faults, int be_stream[PORTS]);
    for (int p = 0; p < PORTS; p++) begin
      stg_frame be_next;
      int index;
      loop_free[p] = gm.timeline.word_of(first);
      loop_deficit[p] = 0;
      loop_term[p] = -1;
      be_next = null;
      index = 0;
      forever begin
        stg_frame f;
        longint sched_word;
        longint start;
        int fault;
        f = loop_model.next_tt(p);
        if (f == null || f.sched >= horizon) break;
        sched_word = gm.timeline.word_of(f.sched);

        while (be_stream[p] >= 0) begin
          longint w;
          int words;
          w = loop_free[p];
          if (be_next == null) begin
            stg_frame options[$];
            loop_model.be_options(be_stream[p], gm.timeline.time_of(w), options);
            if (options.size() == 0) break;
            be_next = options[0];
            loop_model.accept_be(be_next);
          end
          words = (be_next.len + 34) / 8;
          if (sched_word <= w) break;
          if (word_time(gm.timeline.time_of(w)) + ns_fixed((41 * words + 15) / 16) > f.sched) break;
          place_frame(p, be_next, w, 0, 0);
          be_next = null;
        end

        index++;
        fault = 0;
        if (faults && index == 3) fault = p + 1;
        if (faults && p == 0 && index == 6) continue;
        start = (sched_word > loop_free[p]) ? sched_word : loop_free[p];
        if (fault == 2) start++;
        place_frame(p, f, start, start > sched_word, fault);
      end
    end
  endfunction

  // mixed streams on every port: four templates, every payload and length mode, modifiers
  function automatic void setup_mixed(int ports, int per_port, ref fixed_t base, ref longint cycle_ns);
    mod_cfg_t none[$];
    mod_cfg_t udp_mods[$];
    mod_cfg_t l2_mods[$];
    stg_pay_mode_e pay[6] = '{PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31, PAY_INCR, PAY_FIXED};

    udp_mods = '{
      '{op: MOD_INC, offset: 34, width: 2, step: 1, min: 1000, max: 1003, list_last: 0},
      '{op: MOD_DEC, offset: 18, width: 2, step: 3, min: 10, max: 40, list_last: 0},
      '{op: MOD_RAND, offset: 33, width: 1, step: 0, min: 1, max: 200, list_last: 0},
      '{op: MOD_LIST, offset: 11, width: 1, step: 0, min: 0, max: 0, list_last: 2}
    };
    l2_mods = '{
      '{op: MOD_NONE, offset: 0, width: 1, step: 0, min: 0, max: 0, list_last: 0},
      '{op: MOD_INC, offset: 2, width: 4, step: 32'h0100_0000, min: 32'h5E00_0000, max: 32'hFFFF_FFFF,
        list_last: 0},
      '{op: MOD_RAND, offset: 8, width: 3, step: 0, min: 0, max: 32'hFF_FFFF, list_last: 0}
    };
    template_l2(0, none);
    template_udp(1, none);
    template_udp(2, udp_mods);
    template_l2(3, l2_mods);

    cycle_ns = 24_000;
    base = to_fixed('{sec: 11, ns: 0});
    for (int p = 0; p < ports; p++) begin
      longint offset[$];
      int stream[$];
      for (int i = 0; i < per_port; i++) begin
        stream_cfg_t s;
        s = stream_default(p * 16 + i, p, i % 4, 64);
        s.pay_mode = pay[(i + p) % 6];
        case (i % 4)
          0: s.len_min = 64;
          1: begin
            s.len_min = 1518;
            s.len_max = 1518;
          end
          2: begin
            s.len_mode = LEN_INCR;
            s.len_min = 100;
            s.len_max = 104;
          end
          default: begin
            s.len_mode = LEN_RAND;
            s.len_min = 64;
            s.len_max = 700;
          end
        endcase
        if (i >= 4) begin
          s.len_mode = LEN_RAND;
          s.len_min = 66;
          s.len_max = 1200;
        end
        write_stream_desc(s);
        stream.push_back(s.stream);
        offset.push_back(longint'(1000 + i * (cycle_ns - 2000) / per_port + $urandom_range(400)));
      end
      write_calendar(p, base, cycle_ns, offset, stream);
    end

    // one background stream per port, paced only where a test enables a slot
    for (int p = 0; p < ports; p++) begin
      stream_cfg_t s;
      s = stream_default(p * 16 + 15, p, 0, 64);
      s.be = 1;
      s.len_mode = LEN_RAND;
      s.len_max = 300;
      s.pay_mode = PAY_PRBS15;
      write_stream_desc(s);
    end
  endfunction

  // commit the streams, then every calendar, and return the latest swap instant
  task automatic start_traffic(int ports, output fixed_t swap);
    fixed_t s;
    commit_streams(8_000);
    swap = '0;
    for (int p = 0; p < ports; p++) begin
      commit_calendar(p, 12_000, 0, CR_NONE, s);
      if (s > swap) swap = s;
    end
  endtask

  task automatic test_self_crc();
    byte unsigned text[$];
    byte unsigned words[$];
    byte unsigned ip[$];
    logic [31:0] x;
    logic [31:0] s;
    int ones;
    int period;
    fixed_t inc;

    text = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    expect_true(stg_dv_pkg::crc32_bytes(text, 9) == 32'hCBF4_3926, "crc-32 of 123456789");
    for (int i = 0; i < 4; i++) text.push_back(stg_dv_pkg::crc32_bytes(text, 9) >> (8 * i));
    expect_true(stg_dv_pkg::crc32_bytes(text, 13) == 32'h2144_DF1C, "crc-32 residue over data and fcs");

    words = '{8'h00, 8'h01, 8'hF2, 8'h03, 8'hF4, 8'hF5, 8'hF6, 8'hF7};
    expect_true(csum_fold(csum_add(0, words, 0, 7)) == 16'hDDF2, "one's complement sum example");
    ip = '{8'h45, 8'h00, 8'h00, 8'h73, 8'h00, 8'h00, 8'h40, 8'h00, 8'h40, 8'h11, 8'h00, 8'h00,
           8'hC0, 8'hA8, 8'h00, 8'h01, 8'hC0, 8'hA8, 8'h00, 8'hC7};
    expect_true(~csum_fold(csum_add(0, ip, 0, 19)) == 16'hB861, "ipv4 header checksum example");

    // compensation words
    expect_true(signature_compensation('0, 0, 0) == 16'hFFFF, "compensation of time zero");
    expect_true(signature_compensation('{sec: 48'h0001_0002_0003, ns: 32'h0004_0005}, 1, 4'd3) ==
                16'h7FC0, "compensation of small words, late, epoch 3");
    expect_true(signature_compensation('{sec: 48'd1, ns: 32'd999_999_999}, 1, 4'd15) == 16'h7974,
                "compensation of a carry, epoch 15");
    expect_true(signature_compensation('{sec: 48'hFFFF_FFFF_0001, ns: 32'd0}, 0, 4'd0) == 16'hFFFE,
                "compensation of two carries");
    for (int i = 0; i < 200; i++) begin
      stg_time_t launch;
      bit late;
      logic [3:0] epoch;
      logic [15:0] comp;
      launch = '{sec: 48'({$urandom(), $urandom()}), ns: $urandom_range(999_999_999)};
      late = 1'($urandom());
      epoch = 4'($urandom());
      comp = signature_compensation(launch, late, epoch);
      words = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00,
                8'h00, 8'h00};
      put_be(words, 0, {late, 7'd0, epoch, 4'd0}, 2);
      put_be(words, 2, 64'(launch.sec), 6);
      put_be(words, 8, 64'(launch.ns), 4);
      put_be(words, 12, 64'(comp), 2);
      expect_true(csum_fold(csum_add(0, words, 0, 13)) == 16'hFFFF,
                  $sformatf("patched words of %0d.%09d sum to zero", launch.sec, launch.ns));
    end

    // time arithmetic on seconds and nanoseconds
    expect_true(time_plus('{sec: 48'd5, ns: 32'd999_999_999}, 1) == {48'd6, 32'd0},
                "add carries into the seconds");
    expect_true(time_plus('{sec: 48'h1_0002, ns: 32'd999_998_000}, 4_000) ==
                {48'h1_0003, 32'd2_000}, "add of the lookahead across a second");
    expect_true(time_plus('{sec: 48'd0, ns: 32'd999_999_999}, 64'd3_000_000_001) ==
                {48'd4, 32'd0}, "add of more than one second");
    expect_true(time_plus('{sec: 48'hFFFF_FFFF_FFFD, ns: 32'd999_999_999}, 64'd1_000_000_001) ==
                {48'hFFFF_FFFF_FFFF, 32'd0}, "add up to the last second");
    expect_true(time_minus('{sec: 48'd6, ns: 32'd0}, 1) == {48'd5, 32'd999_999_999},
                "subtract borrows from the seconds");
    expect_true(time_minus('{sec: 48'd2, ns: 32'd500_000_000}, 500_000_001) ==
                {48'd1, 32'd999_999_999}, "subtract of half a second and one");
    expect_true(time_minus('{sec: 48'h1_0000_0000, ns: 32'd0}, 1) ==
                {48'hFFFF_FFFF, 32'd999_999_999}, "subtract borrows across seconds bit 32");
    expect_true(time_minus('{sec: 48'd3, ns: 32'd7}, 64'd3_000_000_007) == '0,
                "subtract down to zero");
    expect_true(time_before('{sec: 48'd0, ns: 32'd999_999_999}, '{sec: 48'd1, ns: 32'd0}),
                "last nanosecond before the next second");
    expect_true(!time_before('{sec: 48'd1, ns: 32'd0}, '{sec: 48'd0, ns: 32'd999_999_999}),
                "next second not before the last nanosecond");
    expect_true(!time_before('{sec: 48'd9, ns: 32'd9}, '{sec: 48'd9, ns: 32'd9}),
                "equal times are not before");
    expect_true(time_at_or_after('{sec: 48'd9, ns: 32'd9}, '{sec: 48'd9, ns: 32'd9}),
                "equal times are at or after");
    expect_true(time_before('{sec: 48'hFFFF_FFFF, ns: 32'd999_999_999},
                            '{sec: 48'h1_0000_0000, ns: 32'd0}), "seconds bit 32 decides");
    expect_true(time_before('{sec: 48'd0, ns: 32'hFFFF_FFFF}, '{sec: 48'd1, ns: 32'd0}),
                "unchecked nanoseconds order below the next second");
    expect_true(!time_at_or_after('{sec: 48'd0, ns: 32'hFFFF_FFFF}, '{sec: 48'd1, ns: 32'd0}),
                "unchecked nanoseconds are not at or after the next second");
    for (int i = 0; i < 200; i++) begin
      stg_time_t t;
      stg_time_t later;
      longint unsigned delta;
      t = '{sec: 48'($urandom()), ns: $urandom_range(999_999_999)};
      delta = longint'($urandom()) * 3;
      later = time_plus(t, delta);
      expect_true(time_minus(later, delta) == t,
                  $sformatf("add and subtract of %0d ns at %0d.%09d", delta, t.sec, t.ns));
      expect_true(later.ns < NS_PER_SEC, "add keeps nanoseconds below one second");
      expect_true(time_before(t, time_plus(later, 1)), "a time is before a later one");
    end

    x = 1;
    x = xorshift32(x);
    expect_true(x == 32'd270369, "xorshift32 first value");
    x = xorshift32(x);
    expect_true(x == 32'd67634689, "xorshift32 second value");
    x = xorshift32(x);
    expect_true(x == 32'd2647435461, "xorshift32 third value");
    expect_true(draw_range(32'hFFFF_FFFF, 0, 32'hFFFF_FFFF) == 32'hFFFF_FFFF, "draw over the full range");
    expect_true(draw_range(32'h8000_0000, 64, 9216) == 64 + 4576, "draw at half range");
    expect_true(draw_range(32'h1234_5678, 5, 5) == 5, "draw of one value");

    // maximal-length sequences
    for (int n = 7; n <= 15; n += 8) begin
      s = (32'h1 << n) - 1;
      ones = 0;
      period = 0;
      do begin
        logic b;
        b = s[n-1] ^ s[prbs_tap(n)-1];
        s = ((s << 1) | 32'(b)) & ((32'h1 << n) - 1);
        ones += b;
        period++;
      end while (s != (32'h1 << n) - 1 && period < 70000);
      expect_true(period == (1 << n) - 1, $sformatf("prbs-%0d period %0d", n, period));
      expect_true(ones == (1 << (n - 1)), $sformatf("prbs-%0d ones %0d", n, ones));
    end

    inc = increment_for_ppb(0);
    expect_true(inc == 128'h2_8F5C_28F6, "nominal increment");
    expect_true(increment_for_ppb(500_000) == 128'h2_8FB0_0BCC, "increment at +500 ppm");
    expect_true(increment_for_ppb(-500_000) == 128'h2_8F5C_28F6 - 128'd5_497_559, "increment at -500 ppm");
    expect_true(word_time(ns_fixed(7) + 1) == ns_fixed(8), "word time rounds up");
    expect_true(word_time(ns_fixed(7)) == ns_fixed(7), "word time of a whole nanosecond");
    expect_true(swap_instant(ns_fixed(100), 30, ns_fixed(150)) == ns_fixed(160), "swap after the base");
    expect_true(swap_instant(ns_fixed(200), 30, ns_fixed(150)) == ns_fixed(200), "swap at a base after the change");
    expect_true(swap_instant(ns_fixed(120), 30, ns_fixed(150)) == ns_fixed(150), "swap on a boundary");
    expect_true(stg_scoreboard::min_gap(64, 0, 0) == 8, "gap after a 64-byte frame from zero");
    expect_true(stg_scoreboard::min_gap(64, 4, 0) == 16, "gap after a 64-byte frame from four");
    expect_true(stg_scoreboard::min_gap(64, 0, 1) == 16, "gap after a background frame");
  endtask

  task automatic test_self_loopback(bit faults);
    int be_stream[PORTS];
    fixed_t base;
    longint cycle_ns;
    fixed_t swap;
    loopback = 1;
    sb.strict_on_time = !faults;
    sb.expect_faults = faults;
    boot();
    setup_mixed(PORTS, 8, base, cycle_ns);
    start_traffic(PORTS, swap);
    for (int p = 0; p < PORTS; p++) be_stream[p] = faults ? -1 : p * 16 + 15;
    build_loopback(swap, swap + ns_fixed(2 * cycle_ns), faults, be_stream);
    run_until(swap + ns_fixed(2 * cycle_ns + 3_000));
    check_received();
    for (int p = 0; p < PORTS; p++) void'(sb.check_missing(p, swap + ns_fixed(2 * cycle_ns)));
    for (int p = 0; p < PORTS; p++) begin
      expect_true(sb.tt_frames[p] >= 10, $sformatf("port %0d received %0d frames", p, sb.tt_frames[p]));
      if (!faults) expect_true(sb.be_frames[p] >= 20, $sformatf("port %0d received %0d background frames", p,
                                                                 sb.be_frames[p]));
      if (faults) expect_true(sb.port_errors[p] > 0, $sformatf("planted fault on port %0d not caught", p));
    end
  endtask

  task automatic test_one_port_one_stream();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    s = stream_default(0, 0, 0, 64);
    write_stream_desc(s);
    s = stream_default(1, 0, 1, 1518);
    s.pay_mode = PAY_INCR;
    write_stream_desc(s);
    offset = '{1000, 3000};
    stream = '{0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    start_traffic(1, swap);
    run_until(swap + ns_fixed(50_000 + 3_000));
    check_counters(1, 1);
    void'(sb.check_missing(0, swap + ns_fixed(50_000)));
    expect_true(sb.tt_frames[0] >= 10, $sformatf("%0d frames on port 0, 10 expected", sb.tt_frames[0]));
  endtask

  task automatic test_four_port_many();
    fixed_t base;
    longint cycle_ns;
    fixed_t swap;
    sb.strict_on_time = 1;
    boot();
    setup_mixed(PORTS, 8, base, cycle_ns);
    start_traffic(PORTS, swap);
    run_until(swap + ns_fixed(2 * cycle_ns + 3_000));
    check_counters(PORTS, 1);
    for (int p = 0; p < PORTS; p++) begin
      void'(sb.check_missing(p, swap + ns_fixed(2 * cycle_ns)));
      expect_true(sb.tt_frames[p] >= 16, $sformatf("port %0d received %0d frames", p, sb.tt_frames[p]));
    end
  endtask

  // 64-byte frames back to back: 100 frames take 1,050 words, exactly 2,688 ns
  task automatic test_line_rate();
    mod_cfg_t none[$];
    fixed_t swap;
    longint cycle_ns;
    int frames_per_cycle;
    frames_per_cycle = 1100;
    cycle_ns = 2688 * frames_per_cycle / 100;
    watchdog_words = 3_000_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    for (int s = 0; s < CFG.streams; s++) begin
      stream_cfg_t d;
      d = stream_default(s, s / (CFG.streams / PORTS), 0, 64);
      d.pay_mode = PAY_FIXED;
      write_stream_desc(d);
    end
    cfg_flush();
    for (int p = 0; p < PORTS; p++) begin
      longint offset[$];
      int stream[$];
      for (int j = 0; j < frames_per_cycle; j++) begin
        longint w;
        w = (21 * j) / 2;
        offset.push_back((w * 256) / 100 + 1);
        stream.push_back(p * (CFG.streams / PORTS) + j % (CFG.streams / PORTS));
      end
      write_calendar(p, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
    end
    start_traffic(PORTS, swap);
    run_until(swap + ns_fixed(cycle_ns + 3_000));
    check_counters(PORTS, 1);
    for (int p = 0; p < PORTS; p++) begin
      longint span;
      real gap;
      void'(sb.check_missing(p, swap + ns_fixed(cycle_ns)));
      span = sb.last_word[p] - sb.first_word[p];
      gap = (sb.tt_frames[p] > 1) ? (8.0 * span - 72.0 * (sb.tt_frames[p] - 1)) / (sb.tt_frames[p] - 1) : 0.0;
      $display("FIGURE line_rate port %0d frames %0d late %0d words %0d average_gap %0.3f bytes rate %0.2f %%", p,
               sb.tt_frames[p], sb.late[p], span, gap, gap > 0.0 ? 100.0 * 84.0 / (72.0 + gap) : 0.0);
      expect_true(sb.tt_frames[p] >= frames_per_cycle, $sformatf("port %0d sent %0d frames", p, sb.tt_frames[p]));
      expect_true(sb.late[p] == 0, $sformatf("port %0d sent %0d frames late", p, sb.late[p]));
    end
  endtask

  task automatic test_be_fill();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    int unsigned slot;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    s = stream_default(0, 0, 1, 256);
    write_stream_desc(s);
    s = stream_default(1, 0, 1, 900);
    s.pay_mode = PAY_PRBS7;
    write_stream_desc(s);
    s = stream_default(100, 0, 0, 64);
    s.be = 1;
    s.len_mode = LEN_RAND;
    s.len_max = 1518;
    write_stream_desc(s);
    offset = '{2000, 6000};
    stream = '{0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    start_traffic(1, swap);

    // random-gap slot with no gap: fill every word the guard band allows
    slot = WIN_BG_BASE + 0 * BG_PORT_STRIDE + 0 * BG_SLOT_STRIDE;
    host.write_ok(22'(slot + B_GAP), 32'd0);
    host.write_ok(22'(slot + B_CTRL), 32'(1 << B_CTRL_EN | 1 << B_CTRL_GAP_MODE | 100 << B_CTRL_STREAM_LSB));
    run_until(swap + ns_fixed(40_000 + 3_000));
    void'(sb.check_missing(0, swap + ns_fixed(40_000)));
    expect_true(sb.tt_frames[0] >= 8, $sformatf("%0d time-triggered frames", sb.tt_frames[0]));
    expect_true(sb.be_frames[0] >= 20, $sformatf("%0d background frames", sb.be_frames[0]));
  endtask

  task automatic test_cal_commit();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t swap_b;
    fixed_t ignored;
    longint reach;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    for (int i = 0; i < 3; i++) begin
      s = stream_default(i, 0, i % 2, 200 + 100 * i);
      write_stream_desc(s);
    end
    offset = '{1000, 5000};
    stream = '{0, 1};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    start_traffic(1, swap);
    run_until(swap + ns_fixed(15_000));

    // calendar b with a base after the change time
    offset = '{500, 4000};
    stream = '{2, 0};
    write_calendar(0, to_fixed('{sec: 11, ns: 300}) + ns_fixed(100_000), 8_000, offset, stream);
    commit_calendar(0, 15_000, 0, CR_NONE, swap_b);
    $display("tb: calendar b swaps at %s", time_str(swap_b));

    // locked while pending, and a second request is busy
    host.write_ok(22'(WIN_CAL_BANK_BASE + E_OFFSET_NS), 32'd700, 1);
    host.write_ok(22'(WIN_CAL_CTRL_BASE + C_ADMIN_CYCLE_NS), 32'd9000, 1);
    commit_calendar(0, 30_000, 1, CR_BUSY, ignored);

    // the old calendar is shown until the lookahead reaches S, and the commit is done after S
    run_until(swap_b - ns_fixed(CFG.lookahead_ns + 1_500));
    host.expect_read(22'(WIN_CAL_CTRL_BASE + C_OPER_CYCLE_NS), 32'd10_000);

    // The busy refusal leaves the state at refused with the pending bit set until the word after S.
    // The crossing adds a delay of its own that has no stated bound, so the read starts two
    // register response times before W reaches S and its answer must come back before then.
    reach = decided_word(swap_b);
    while (word < reach - 2 * REG_RESPONSE_WORDS) @(posedge clk_core);
    host.expect_read(22'(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_STATUS), 32'h123, 32'h173);
    expect_true(word < reach, $sformatf("G_CAL_STATUS answered at word %0d, W reached S at word %0d", word,
                                        reach));

    // the new calendar is shown before S
    wait_until(swap_b - ns_fixed(500));
    host.expect_read(22'(WIN_CAL_CTRL_BASE + C_OPER_CYCLE_NS), 32'd8_000);
    run_until(swap_b + ns_fixed(2_000));
    host.expect_read(22'(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_STATUS), 32'h002, 32'h173);

    // change times inside the lookahead and in the past
    commit_calendar(0, 1_000, 1, CR_TIME, ignored);
    commit_calendar(0, -5_000, 1, CR_TIME, ignored);
    run_until(swap_b + ns_fixed(4 * 8_000 + 3_000));
    void'(sb.check_missing(0, swap_b + ns_fixed(4 * 8_000)));
    expect_true(sb.tt_frames[0] >= 10, $sformatf("%0d frames", sb.tt_frames[0]));
  endtask

  // traffic on two ports used by the reset tests
  task automatic setup_two_ports(output fixed_t swap);
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    template_l2(0, none);
    template_udp(1, none);
    for (int p = 0; p < 2; p++) begin
      s = stream_default(2 * p, p, 0, 64);
      write_stream_desc(s);
      s = stream_default(2 * p + 1, p, 1, 600);
      write_stream_desc(s);
      offset = '{1000, 3000};
      stream = '{2 * p, 2 * p + 1};
      write_calendar(p, to_fixed('{sec: 11, ns: 0}), 5_000, offset, stream);
    end
    start_traffic(2, swap);
  endtask

  // accesses with no idle cycle before the address, for the first cycle after a reset release
  task automatic first_cycle_write(logic [21:0] addr, logic [31:0] data);
    int saved;
    saved = host.max_delay;
    host.max_delay = 0;
    host.write_ok(addr, data);
    host.max_delay = saved;
  endtask

  task automatic first_cycle_read(logic [21:0] addr, logic [31:0] value);
    int saved;
    saved = host.max_delay;
    host.max_delay = 0;
    host.expect_read(addr, value);
    host.max_delay = saved;
  endtask

  task automatic test_reset_host_mid();
    fixed_t swap;
    int irq_during_reset;
    sb.strict_on_time = 1;
    boot();
    setup_two_ports(swap);
    run_until(swap + ns_fixed(12_000));

    // host domain alone: traffic goes on, the slave answers once resynchronized
    @(posedge clk_host);
    #1ps rst_host_n = 0;
    irq_during_reset = 0;
    repeat (25) begin
      @(posedge clk_host);
      if (irq !== 1'b0) irq_during_reset++;
      expect_true(s_axi_awready !== 1'b1 && s_axi_wready !== 1'b1 && s_axi_arready !== 1'b1,
                  "ready high during the host reset");
    end
    #1ps rst_host_n = 1;

    // a write presented in the first host cycle after the release is held until the slave is ready
    first_cycle_write(22'(WIN_GLOBAL_BASE + G_SCRATCH), 32'h1357_9BDF);
    host.expect_read(22'(WIN_GLOBAL_BASE + G_SCRATCH), 32'h1357_9BDF);
    host.expect_read(22'(WIN_GLOBAL_BASE + G_ID), ID_VALUE);
    expect_true(irq_during_reset == 0, "irq high during the host reset");
    run_until(swap + ns_fixed(40_000 + 3_000));
    check_counters(2, 1);
    for (int p = 0; p < 2; p++) begin
      void'(sb.check_missing(p, swap + ns_fixed(40_000)));
      expect_true(sb.tt_frames[p] >= 16, $sformatf("port %0d received %0d frames", p, sb.tt_frames[p]));
    end
  endtask

  task automatic test_reset_core_mid();
    fixed_t swap;
    logic [31:0] data;
    logic [1:0] resp;
    realtime core_reset_fell;
    int ready_checked = 0;
    sb.strict_on_time = 1;
    boot();
    host.write_ok(22'(WIN_GLOBAL_BASE + G_SCRATCH), 32'h2468_ACE0);
    setup_two_ports(swap);
    run_until(swap + ns_fixed(12_000));
    check_received();

    // core domain alone, with a read outstanding as it enters reset
    fork
      begin
        host.read(22'(WIN_DESC_BASE + D_LEN_MIN), data, resp);
        expect_true(resp == 2'b10 || (resp == 2'b00 && data == 32'd64),
                    $sformatf("read across the core reset: resp %0d data %0d", resp, data));
      end
      begin
        repeat (2) @(posedge clk_host);
        rx_quiet = 1;
        @(posedge clk_core);
        #1ps rst_core_n = 0;
        core_reset_fell = $realtime;
        #1ps;
        for (int p = 0; p < PORTS; p++) begin
          expect_true(gmii_txc[p] === 8'hFF && gmii_txd[p] === {8{GMII_IDLE}},
                      $sformatf("port %0d not idle as the core reset is asserted", p));
        end
        // the host side sees the core reset within three host cycles
        repeat (30) begin
          @(posedge clk_core);
          if ($realtime - core_reset_fell >= 6 * HOST_HALF_PS) begin
            expect_true(s_axi_awready !== 1'b1 && s_axi_wready !== 1'b1 && s_axi_arready !== 1'b1,
                        "ready high three host cycles into the core reset");
            ready_checked++;
          end
          for (int p = 0; p < PORTS; p++) begin
            expect_true(gmii_txc[p] === 8'hFF && gmii_txd[p] === {8{GMII_IDLE}},
                        $sformatf("port %0d not idle during the core reset", p));
          end
        end
        expect_true(ready_checked > 0, "ready never checked during the core reset");
        #1ps rst_core_n = 1;
      end
    join

    // a read presented in the first host cycle after the release completes once the crossing is back
    first_cycle_read(22'(WIN_GLOBAL_BASE + G_ID), ID_VALUE);
    host.expect_read(22'(WIN_GLOBAL_BASE + G_SCRATCH), 32'h0);
    host.expect_read(22'(WIN_CAL_CTRL_BASE + C_OPER_COUNT), 32'h0);
    host.expect_read(22'(WIN_GLOBAL_BASE + G_STRM_STATUS), 32'h0);
    host.expect_read(22'(WIN_STAT_PORT_BASE + S_FRAMES), 32'h0);
    repeat (20) @(posedge clk_core);
    rx_quiet = 0;
    for (int p = 0; p < PORTS; p++) rx_records[p].delete();

    // nothing may leave a reset core
    wait_ns(10_000);
    for (int p = 0; p < PORTS; p++) begin
      expect_true(rx_records[p].size() == 0, $sformatf("port %0d sent %0d frames after the core reset", p,
                                                       rx_records[p].size()));
      rx_records[p].delete();
    end

    // the clock restarted at zero: set it again and rebuild everything
    model.core_reset();
    sb.restart();
    gm.set_clock('{sec: 20, ns: 999_980_000});
    setup_two_ports(swap);
    run_until(swap + ns_fixed(20_000 + 3_000));
    for (int p = 0; p < 2; p++) void'(sb.check_missing(p, swap + ns_fixed(20_000)));
  endtask

  task automatic test_script();
    string path;
    sb.strict_on_time = 1;
    boot();
    if (!$value$plusargs("script=%s", path)) begin
      expect_true(0, "no +script given");
      return;
    end
    run_script(path);
    if (script_horizon != 0) begin
      run_until(script_horizon + ns_fixed(3_000));
      for (int p = 0; p < PORTS; p++) void'(sb.check_missing(p, script_horizon));
    end
  endtask

  // slew both ways under traffic, then capture a pps_in edge
  task automatic test_clock_slew();
    fixed_t swap;
    longint edge_word;
    logic [31:0] count;
    stg_time_t captured;
    logic [1:0] resp;
    fixed_t target;
    bit found;
    sb.strict_on_time = 1;
    boot();
    setup_two_ports(swap);
    run_until(swap + ns_fixed(8_000));
    gm.adjust(500_000);
    run_until(swap + ns_fixed(20_000));
    gm.adjust(-500_000);
    run_until(swap + ns_fixed(32_000));
    gm.adjust(0);

    target = word_time(now()) + ns_fixed(2_000);
    gm.pulse_pps_in(target, edge_word);
    repeat (20) @(posedge clk_core);
    host.read(22'(WIN_PTC_BASE + P_PPS_COUNT), count, resp);
    gm.read_time(P_PPS_SEC_HI, captured);
    expect_true(count == 1, $sformatf("pps capture count %0d", count));
    // the edge is first sampled one cycle after it is driven, and may be seen one word later
    found = 0;
    for (int k = 1; k <= 3; k++) begin
      if (to_fixed(captured) == (gm.timeline.time_of(edge_word + k) >> 32 << 32)) begin
        $display("tb: pps_in edge after word %0d captured with the time of word +%0d", edge_word, k);
        found = 1;
      end
    end
    expect_true(found, $sformatf("pps_in capture %s is no word 1 to 3 after the edge at %s",
                                 time_str(to_fixed(captured)), time_str(gm.timeline.time_of(edge_word))));

    run_until(swap + ns_fixed(45_000 + 3_000));
    for (int p = 0; p < 2; p++) void'(sb.check_missing(p, swap + ns_fixed(45_000)));
  endtask

  // a forward step under traffic: no time-triggered frame leaves between the step and the restart
  // a lookahead after the rewind, flushed frames are counted and their numbers reused
  task automatic test_time_step();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    for (int p = 0; p < 2; p++) begin
      s = stream_default(2 * p, p, 0, 64);
      s.pay_mode = PAY_PRBS15;
      write_stream_desc(s);
      s = stream_default(2 * p + 1, p, 1, 200);
      s.pay_mode = PAY_PRBS7;
      s.len_mode = LEN_INCR;
      s.len_max = 230;
      write_stream_desc(s);
      offset = '{300, 900, 1500, 2100, 2700, 3300, 3900, 4500};
      stream = '{2 * p, 2 * p + 1, 2 * p, 2 * p + 1, 2 * p, 2 * p + 1, 2 * p, 2 * p + 1};
      write_calendar(p, to_fixed('{sec: 11, ns: 0}), 5_000, offset, stream);
    end
    start_traffic(2, swap);
    run_until(swap + ns_fixed(10_000));
    step_under_traffic(300_000, 2);
    run_until(now() + ns_fixed(25_000));
    for (int p = 0; p < 2; p++) void'(sb.check_missing(p, now() - ns_fixed(5_000)));
    print_step_summary("time_step");
  endtask

  // Each test runs in a fork branch of its own, so that Verilator builds it as a function of its
  // own instead of inlining every test into one. The simulator seeds a fork branch from its parent,
  // so the chosen branch takes back the dispatcher's random state and the test draws the numbers it
  // drew before. Verilator draws from one generator for every process, which a fork leaves alone.
  // The coverage build defines STG_TB_SKIP_<test> for every test it does not run, and leaves those
  // tests out of the build, which it then compiles in a fraction of the time.
  bit    test_found;
  string test_randstate;

  function automatic bit chosen(string name, string test);
    if (name != test) return 0;
    test_found = 1;
`ifndef VERILATOR
    process::self().set_randstate(test_randstate);
`endif
    return 1;
  endfunction

  task automatic run_test(string name);
    test_found = 0;
`ifndef VERILATOR
    test_randstate = process::self().get_randstate();
`endif
    fork
`ifndef STG_TB_SKIP_self_crc
      if (chosen(name, "self_crc")) test_self_crc();
`endif
`ifndef STG_TB_SKIP_self_loopback
      if (chosen(name, "self_loopback")) test_self_loopback(0);
`endif
`ifndef STG_TB_SKIP_self_loopback_fault
      if (chosen(name, "self_loopback_fault")) test_self_loopback(1);
`endif
`ifndef STG_TB_SKIP_one_port_one_stream
      if (chosen(name, "one_port_one_stream")) test_one_port_one_stream();
`endif
`ifndef STG_TB_SKIP_four_port_many
      if (chosen(name, "four_port_many")) test_four_port_many();
`endif
`ifndef STG_TB_SKIP_line_rate
      if (chosen(name, "line_rate")) test_line_rate();
`endif
`ifndef STG_TB_SKIP_be_fill
      if (chosen(name, "be_fill")) test_be_fill();
`endif
`ifndef STG_TB_SKIP_cal_commit
      if (chosen(name, "cal_commit")) test_cal_commit();
`endif
`ifndef STG_TB_SKIP_reset_host_mid
      if (chosen(name, "reset_host_mid")) test_reset_host_mid();
`endif
`ifndef STG_TB_SKIP_reset_core_mid
      if (chosen(name, "reset_core_mid")) test_reset_core_mid();
`endif
`ifndef STG_TB_SKIP_script
      if (chosen(name, "script")) test_script();
`endif
`ifndef STG_TB_SKIP_clock_slew
      if (chosen(name, "clock_slew")) test_clock_slew();
`endif
`ifndef STG_TB_SKIP_time_step
      if (chosen(name, "time_step")) test_time_step();
`endif
`ifndef STG_TB_SKIP_tt_exact
      if (chosen(name, "tt_exact")) test_tt_exact();
`endif
`ifndef STG_TB_SKIP_reconfig
      if (chosen(name, "reconfig")) test_reconfig(1);
`endif
`ifndef STG_TB_SKIP_reconfig_nostep
      if (chosen(name, "reconfig_nostep")) test_reconfig(0);
`endif
`ifndef STG_TB_SKIP_inject
      if (chosen(name, "inject")) test_inject();
`endif
`ifndef STG_TB_SKIP_stats
      if (chosen(name, "stats")) test_stats();
`endif
`ifndef STG_TB_SKIP_bg_long_tt_hold
      if (chosen(name, "bg_long_tt_hold")) test_bg_long_tt_hold();
`endif
`ifndef STG_TB_SKIP_rev2_case1
      if (chosen(name, "rev2_case1")) test_rev2_case1();
`endif
`ifndef STG_TB_SKIP_rev2_case2
      if (chosen(name, "rev2_case2")) test_rev2_case2();
`endif
`ifndef STG_TB_SKIP_rev2_case3
      if (chosen(name, "rev2_case3")) test_rev2_case3();
`endif
`ifndef STG_TB_SKIP_rev2_case4
      if (chosen(name, "rev2_case4")) test_rev2_case4();
`endif
`ifndef STG_TB_SKIP_rev2_case5
      if (chosen(name, "rev2_case5")) test_rev2_case5();
`endif
`ifndef STG_TB_SKIP_rev2_case6
      if (chosen(name, "rev2_case6")) test_rev2_case6();
`endif
`ifndef STG_TB_SKIP_cycle_overrun
      if (chosen(name, "cycle_overrun")) test_cycle_overrun();
`endif
`ifndef STG_TB_SKIP_change_in_lookahead
      if (chosen(name, "change_in_lookahead")) test_change_in_lookahead();
`endif
`ifndef STG_TB_SKIP_delete_staged
      if (chosen(name, "delete_staged")) test_delete_staged();
`endif
`ifndef STG_TB_SKIP_adjust_short_cycle
      if (chosen(name, "adjust_short_cycle")) test_adjust_short_cycle();
`endif
`ifndef STG_TB_SKIP_cut_fields
      if (chosen(name, "cut_fields")) test_cut_fields();
`endif
`ifndef STG_TB_SKIP_step_back_multi_cycle
      if (chosen(name, "step_back_multi_cycle")) test_step_back_multi_cycle();
`endif
`ifndef STG_TB_SKIP_step_forward
      if (chosen(name, "step_forward")) test_step_forward();
`endif
`ifndef STG_TB_SKIP_step_restart
      if (chosen(name, "step_restart")) test_step_restart();
`endif
`ifndef STG_TB_SKIP_step_set
      if (chosen(name, "step_set")) test_step_set();
`endif
`ifndef STG_TB_SKIP_step_commits
      if (chosen(name, "step_commits")) test_step_commits();
`endif
`ifndef STG_TB_SKIP_overload_port_step
      if (chosen(name, "overload_port_step")) test_overload_port_step();
`endif
`ifndef STG_TB_SKIP_step_full_buffer
      if (chosen(name, "step_full_buffer")) test_step_full_buffer();
`endif
`ifndef STG_TB_SKIP_step_injected
      if (chosen(name, "step_injected")) test_step_injected();
`endif
`ifndef STG_TB_SKIP_class_change
      if (chosen(name, "class_change")) test_class_change();
`endif
`ifndef STG_TB_SKIP_class_change_step
      if (chosen(name, "class_change_step")) test_class_change_step();
`endif
`ifndef STG_TB_SKIP_port_move_prbs
      if (chosen(name, "port_move_prbs")) test_port_move_prbs();
`endif
`ifndef STG_TB_SKIP_random_mix
      if (chosen(name, "random_mix")) test_random_mix();
`endif
`ifndef STG_TB_SKIP_rp_step_jumbo
      if (chosen(name, "rp_step_jumbo")) test_rp_step_jumbo();
`endif
`ifndef STG_TB_SKIP_rp_step_stop
      if (chosen(name, "rp_step_stop")) test_rp_step_stop();
`endif
    join
    if (!test_found) run_fix_test(name);
    if (!test_found) run_regress_test(name);
    if (!test_found) run_background_test(name);
    if (!test_found) run_bg_hold_test(name);
    if (!test_found) run_bg_fill_test(name);
    if (!test_found) run_bg_numbers_test(name);
    if (!test_found) run_bg_windows_test(name);
    if (!test_found) run_rx_test(name);
    if (!test_found) run_replay_test(name);
    if (!test_found) begin
      failures++;
      $error("unknown test %s", name);
    end
  endtask
