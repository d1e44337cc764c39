  task automatic run_background_test(string name);
    fork
`ifndef STG_TB_SKIP_bg_never_fits
      if (chosen(name, "bg_never_fits")) test_bg_never_fits();
`endif
`ifndef STG_TB_SKIP_bg_gap_beside_bucket
      if (chosen(name, "bg_gap_beside_bucket")) test_bg_gap_beside_bucket();
`endif
`ifndef STG_TB_SKIP_bg_disable_gap_mode
      if (chosen(name, "bg_disable_gap_mode")) test_bg_disable_gap_mode();
`endif
    join
  endtask

  function automatic longint ns_words(longint ns);
    return (ns * 100 + 255) / 256;
  endfunction

  // start words of the frames of one stream on a port in [from, to)
  function automatic void stream_starts(int port, int stream, longint from, longint to, ref longint starts[$]);
    starts.delete();
    for (int i = 0; i < frame_start[port].size(); i++) begin
      if (frame_stream[port][i] == stream && frame_start[port][i] >= from && frame_start[port][i] < to) begin
        starts.push_back(frame_start[port][i]);
      end
    end
  endfunction

  // bytes a core cycle from the first start to the last, for frames of one length
  function automatic real start_rate(const ref longint starts[$], input int len);
    if (starts.size() < 2) return 0.0;
    return real'(len) * real'(starts.size() - 1) / real'(starts[$] - starts[0]);
  endfunction

  task automatic write_slot_ctrl(int port, int k, bit enable, bit gap_mode, int stream, output longint issued);
    issued = word;
    host.write_ok(22'(WIN_BG_BASE + port * BG_PORT_STRIDE + k * BG_SLOT_STRIDE + B_CTRL),
                  32'(enable << B_CTRL_EN | gap_mode << B_CTRL_GAP_MODE | stream << B_CTRL_STREAM_LSB));
  endtask

  // One time-triggered frame every 2,500 ns leaves gaps of about 2.47 us. Slot 3 fills them with
  // 64-byte frames at one frame of credit every 64 cycles. Slot 5 then asks for 9,216-byte frames,
  // whose guard band of 2,963 ns fits no gap, so they wait for ever and must hold back nothing.
  localparam int     FITS_TT_STREAM = 0;
  localparam int     FITS_SMALL_STREAM = 30;
  localparam int     FITS_JUMBO_STREAM = 50;
  localparam longint FITS_CYCLE_NS = 2_500;
  localparam longint FITS_WINDOW_NS = 30_000;

  // Credit is lost only at the window's edges. At the end the slot can hold back what it gained in
  // one stretch in which admission fails before a time-triggered launch (the build time, taken below
  // 1 us, the 31 ns guard band and the launch itself, about 7 frames), plus its two outstanding jobs
  // and one frame for the edge itself.
  localparam int     FITS_MARGIN = 10;

  task automatic test_bg_never_fits();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t horizon;
    longint small_on;
    longint jumbo_on;
    longint window;
    longint starts[$];
    int alone;
    int beside;
    int jumbo;
    int credit;
    int tt_wanted;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    s = stream_default(FITS_TT_STREAM, 0, 0, 64);
    write_stream_desc(s);
    write_stream_desc(be_stream_cfg(FITS_SMALL_STREAM, 0, 0, 64, 64));
    write_stream_desc(be_stream_cfg(FITS_JUMBO_STREAM, 0, 1, LEN_MAX, LEN_MAX));
    offset = '{100};
    stream = '{FITS_TT_STREAM};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), FITS_CYCLE_NS, offset, stream);
    start_traffic(1, swap);

    run_until(swap - ns_fixed(5_000));
    small_on = word;
    enable_slot(0, 3, FITS_SMALL_STREAM, 0, 64, 2_000, 0, 0, 64);
    run_until(swap + ns_fixed(FITS_WINDOW_NS));
    jumbo_on = word;
    enable_slot(0, 5, FITS_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);
    horizon = now() + ns_fixed(FITS_WINDOW_NS);
    run_until(horizon + ns_fixed(2_000));
    check_received();
    void'(sb.check_missing(0, horizon));

    // one 64-byte frame of credit every 64 cycles
    window = ns_words(FITS_WINDOW_NS);
    credit = int'(window / BG_RATE_CYCLES);
    stream_starts(0, FITS_SMALL_STREAM, jumbo_on - window, jumbo_on, starts);
    alone = starts.size();
    stream_starts(0, FITS_SMALL_STREAM, jumbo_on, jumbo_on + window, starts);
    beside = starts.size();
    stream_starts(0, FITS_JUMBO_STREAM, small_on, word, starts);
    jumbo = starts.size();
    tt_wanted = int'((horizon - swap) / ns_fixed(FITS_CYCLE_NS));
    $display("FIGURE bg_never_fits slot 3 frames %0d alone and %0d after slot 5, credit %0d, slot 5 frames %0d",
             alone, beside, credit, jumbo);
    $display("FIGURE bg_never_fits time-triggered %0d late %0d exact %0d", sb.tt_frames[0], sb.late[0], sb.exact[0]);
    expect_true(alone >= credit - FITS_MARGIN,
                $sformatf("bg_never_fits: slot 3 sent %0d frames alone, %0d of credit", alone, credit));
    expect_true(beside >= credit - FITS_MARGIN,
                $sformatf("bg_never_fits: slot 3 sent %0d frames beside slot 5, %0d of credit", beside, credit));
    expect_true(beside >= alone - FITS_MARGIN,
                $sformatf("bg_never_fits: slot 3 sent %0d frames beside slot 5 and %0d alone", beside, alone));
    expect_true(jumbo == 0, $sformatf("bg_never_fits: slot 5 sent %0d frames that cannot fit", jumbo));
    expect_true(sb.tt_frames[0] >= tt_wanted, $sformatf("bg_never_fits: %0d time-triggered frames, %0d wanted",
                                                        sb.tt_frames[0], tt_wanted));
    expect_true(sb.late[0] == 0 && sb.exact[0] == sb.tt_frames[0],
                $sformatf("bg_never_fits: %0d of %0d time-triggered frames exact, %0d late", sb.exact[0],
                          sb.tt_frames[0], sb.late[0]));
  endtask

  // Slot A alone sends 256-byte frames at B_RATE / 64 = 2 bytes a cycle. Slot B then asks for a gap
  // of 16,000 bytes, which must pace slot B alone.
  localparam int     BESIDE_BUCKET_STREAM = 20;
  localparam int     BESIDE_GAP_STREAM = 21;
  localparam int     BESIDE_LEN = 256;
  localparam int     BESIDE_RATE = 128;
  localparam int     BESIDE_GAP = 16_000;
  localparam longint BESIDE_SETTLE_NS = 3_000;
  localparam longint BESIDE_SOLO_NS = 12_000;
  localparam longint BESIDE_WINDOW_NS = 60_000;

  // Slot B's frame is admitted once the rest of its gap is within the build time, so it is built
  // when the gap ends. It can then wait for the frames of slot A staged ahead of it (two jobs and
  // one on the wire, 35 words each) and for one 256-byte build at 16 bytes a cycle plus a few words
  // of registered bounds as the error of the build-time estimate.
  localparam int     BESIDE_ALLOWANCE = 3 * 35 + BESIDE_LEN / 16 + 8;

  task automatic test_bg_gap_beside_bucket();
    mod_cfg_t none[$];
    longint bucket_on;
    longint gap_on;
    longint gap_answered;
    longint spacing;
    longint window;
    longint starts[$];
    longint gaps[$];
    string spacing_text;
    real solo;
    real beside;
    real bucket;
    int wanted;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    write_stream_desc(be_stream_cfg(BESIDE_BUCKET_STREAM, 0, 1, BESIDE_LEN, BESIDE_LEN));
    write_stream_desc(be_stream_cfg(BESIDE_GAP_STREAM, 0, 0, BESIDE_LEN, BESIDE_LEN));
    commit_streams(8_000);

    bucket_on = word;
    enable_slot(0, 0, BESIDE_BUCKET_STREAM, 0, BESIDE_RATE, 2_128, 0, 0, BESIDE_LEN);
    run_until(now() + ns_fixed(BESIDE_SETTLE_NS + BESIDE_SOLO_NS));
    gap_on = word;
    enable_slot(0, 1, BESIDE_GAP_STREAM, 1, 0, 0, BESIDE_GAP, BESIDE_GAP, BESIDE_LEN);
    gap_answered = word;
    window = ns_words(BESIDE_WINDOW_NS);
    run_until(now() + ns_fixed(BESIDE_WINDOW_NS + 2_000));
    check_received();

    // rate alone after the full bucket has drained, and beside slot B
    bucket = real'(BESIDE_RATE) / real'(BG_RATE_CYCLES);
    stream_starts(0, BESIDE_BUCKET_STREAM, bucket_on + ns_words(BESIDE_SETTLE_NS), gap_on, starts);
    solo = start_rate(starts, BESIDE_LEN);
    stream_starts(0, BESIDE_BUCKET_STREAM, gap_on, gap_on + window, starts);
    beside = start_rate(starts, BESIDE_LEN);

    // slot B's starts, each a gap after the one before
    spacing = (BESIDE_LEN + 20 + BESIDE_GAP + 7) / 8;
    stream_starts(0, BESIDE_GAP_STREAM, gap_on, gap_on + window, starts);
    spacing_text = "";
    for (int i = 1; i < starts.size(); i++) begin
      gaps.push_back(starts[i] - starts[i-1]);
      spacing_text = {spacing_text, $sformatf(" %0d", gaps[$])};
    end
    wanted = 1 + int'((window - (BESIDE_GAP / 8 + BESIDE_ALLOWANCE) - (gap_answered - gap_on)) /
                      (spacing + BESIDE_ALLOWANCE));
    $display("FIGURE bg_gap_beside_bucket slot A %0.3f bytes a cycle alone, %0.3f beside slot B, bucket %0.3f",
             solo, beside, bucket);
    $display("FIGURE bg_gap_beside_bucket slot B frames %0d, spacing%s words, %0d to %0d allowed", starts.size(),
             spacing_text, spacing, spacing + BESIDE_ALLOWANCE);
    expect_true(solo >= 0.95 * bucket,
                $sformatf("bg_gap_beside_bucket: slot A alone sends %0.3f bytes a cycle, %0.3f by its bucket", solo,
                          bucket));
    expect_true(beside >= 0.9 * solo && beside >= 0.9 * bucket,
                $sformatf("bg_gap_beside_bucket: slot A sends %0.3f bytes a cycle beside slot B, %0.3f alone",
                          beside, solo));
    expect_true(starts.size() >= wanted, $sformatf("bg_gap_beside_bucket: slot B sent %0d frames, %0d wanted",
                                                   starts.size(), wanted));
    foreach (gaps[i]) begin
      expect_true(gaps[i] >= spacing && gaps[i] <= spacing + BESIDE_ALLOWANCE,
                  $sformatf("bg_gap_beside_bucket: slot B frame %0d in word %0d, %0d words after the one before",
                            i + 1, starts[i+1], gaps[i]));
    end
  endtask

  // A random-gap slot is disabled with GAP_MODE kept. Its frames already made must leave without a
  // gap, then the port must carry a token bucket at its rate, and a third slot must find the
  // disabled slot's stream free.
  localparam int     DISABLE_SLOT = 2;
  localparam int     DISABLE_STREAM = 40;
  localparam int     DISABLE_LEN_MAX = 264;
  localparam int     DISABLE_BUCKET_SLOT = 5;
  localparam int     DISABLE_BUCKET_STREAM = 41;
  localparam int     DISABLE_BUCKET_LEN = 256;
  localparam int     DISABLE_BUCKET_RATE = 256;
  localparam int     DISABLE_AGAIN_SLOT = 6;
  localparam longint DISABLE_GAP_NS = 20_000;
  localparam longint DISABLE_BUCKET_NS = 30_000;
  localparam longint DISABLE_AGAIN_NS = 4_000;

  // Once the write is answered, the slot holds at most two outstanding jobs and one admitted frame.
  // Each leaves without a gap in its 36 words of wire time plus 64 words for its admission and build.
  localparam int     DISABLE_DRAIN_WORDS = 3 * ((DISABLE_LEN_MAX + 20 + 7) / 8 + 64);

  task automatic test_bg_disable_gap_mode();
    mod_cfg_t none[$];
    int gap_min;
    int gap_max;
    longint gap_on;
    longint disable_issued;
    longint disable_answered;
    longint bucket_on;
    longint again_on;
    longint window;
    longint starts[$];
    longint drained_last;
    longint bytes;
    int sent_with_gap;
    int drained;
    int held;
    int late;
    int again;
    boot();
    template_l2(0, none);
    template_udp(1, none);
    write_stream_desc(be_stream_cfg(DISABLE_STREAM, 0, 0, 64, DISABLE_LEN_MAX));
    write_stream_desc(be_stream_cfg(DISABLE_BUCKET_STREAM, 0, 1, DISABLE_BUCKET_LEN, DISABLE_BUCKET_LEN));
    commit_streams(8_000);

    gap_min = $urandom_range(100, 300);
    gap_max = gap_min + $urandom_range(300);
    gap_on = word;
    enable_slot(0, DISABLE_SLOT, DISABLE_STREAM, 1, 0, 0, gap_min, gap_max, DISABLE_LEN_MAX);
    run_until(now() + ns_fixed(DISABLE_GAP_NS));

    // EN clear with GAP_MODE kept
    sb.slot[0][DISABLE_SLOT].en = 0;
    write_slot_ctrl(0, DISABLE_SLOT, 0, 1, DISABLE_STREAM, disable_issued);
    disable_answered = word;
    run_until(now() + ns_fixed(2_000));
    bucket_on = word;
    enable_slot(0, DISABLE_BUCKET_SLOT, DISABLE_BUCKET_STREAM, 0, DISABLE_BUCKET_RATE, 4_000, 0, 0,
                DISABLE_BUCKET_LEN);
    window = ns_words(DISABLE_BUCKET_NS);
    run_until(now() + ns_fixed(DISABLE_BUCKET_NS));

    // the disabled slot's stream through another slot
    again_on = word;
    enable_slot(0, DISABLE_AGAIN_SLOT, DISABLE_STREAM, 0, 64, 1_000, 0, 0, DISABLE_LEN_MAX);
    run_until(now() + ns_fixed(DISABLE_AGAIN_NS + 2_000));
    check_received();

    stream_starts(0, DISABLE_STREAM, gap_on, disable_issued, starts);
    sent_with_gap = starts.size();
    stream_starts(0, DISABLE_STREAM, disable_issued, disable_answered + DISABLE_DRAIN_WORDS, starts);
    drained = starts.size();
    drained_last = (drained != 0) ? starts[$] - disable_issued : 0;
    stream_starts(0, DISABLE_STREAM, disable_answered, disable_answered + DISABLE_DRAIN_WORDS, starts);
    held = starts.size();
    stream_starts(0, DISABLE_STREAM, disable_answered + DISABLE_DRAIN_WORDS, again_on, starts);
    late = starts.size();
    stream_starts(0, DISABLE_STREAM, again_on, word, starts);
    again = starts.size();
    stream_starts(0, DISABLE_BUCKET_STREAM, bucket_on, bucket_on + window, starts);
    bytes = longint'(DISABLE_BUCKET_LEN) * starts.size();
    $display("FIGURE bg_disable_gap_mode gap %0d to %0d bytes, %0d frames with gaps", gap_min, gap_max, sent_with_gap);
    $display("FIGURE bg_disable_gap_mode drained %0d, the last %0d words after the write, %0d after its answer (%0d words allowed), %0d later",
             drained, drained_last, held, DISABLE_DRAIN_WORDS, late);
    $display("FIGURE bg_disable_gap_mode bucket slot %0d bytes in %0d words, %0.3f bytes a cycle, stream %0d again %0d",
             bytes, window, real'(bytes) / real'(window), DISABLE_STREAM, again);
    expect_true(sent_with_gap > 0, "bg_disable_gap_mode: the random-gap slot sent nothing");
    expect_true(held <= 3, $sformatf("bg_disable_gap_mode: %0d frames left after the write was answered", held));
    expect_true(late == 0, $sformatf("bg_disable_gap_mode: %0d frames of the disabled slot left after %0d words",
                                     late, DISABLE_DRAIN_WORDS));
    expect_true(real'(bytes) >= 0.95 * real'(DISABLE_BUCKET_RATE) / real'(BG_RATE_CYCLES) * real'(window),
                $sformatf("bg_disable_gap_mode: the token bucket sent %0d bytes in %0d words", bytes, window));
    expect_true(again > 0, $sformatf("bg_disable_gap_mode: stream %0d sent nothing through slot %0d", DISABLE_STREAM,
                                     DISABLE_AGAIN_SLOT));
  endtask
