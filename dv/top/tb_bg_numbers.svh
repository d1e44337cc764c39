  task automatic run_bg_numbers_test(string name);
    fork
`ifndef STG_TB_SKIP_bg_flush_disable
      if (chosen(name, "bg_flush_disable")) test_bg_flush_disable();
`endif
`ifndef STG_TB_SKIP_bg_flush_renumber
      if (chosen(name, "bg_flush_renumber")) test_bg_flush_renumber();
`endif
`ifndef STG_TB_SKIP_bg_flush_steady
      if (chosen(name, "bg_flush_steady")) test_bg_flush_steady();
`endif
`ifndef STG_TB_SKIP_bg_retire_shared_stream
      if (chosen(name, "bg_retire_shared_stream")) test_bg_retire_shared_stream();
`endif
`ifndef STG_TB_SKIP_bg_flush_step
      if (chosen(name, "bg_flush_step")) test_bg_flush_step();
`endif
    join
  endtask

  // Every stream of these tests uses the layer 2 template, so the numbers are read from the
  // signature behind the type field, independently of the reference model. The tests turn off the
  // checking in run_until, which would take the records away unread.
  localparam int NUMBERS_SIG_OFF = 14;

  typedef struct {
    int          stream;
    logic [31:0] number;
    bit          be;
    longint      start_word;
  } carried_t;

  carried_t carried[PORTS][$];
  int       unreadable[PORTS];

  function automatic void numbers_take();
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < rx_records[p].size(); i++) begin
        byte unsigned data[$];
        logic [15:0] flags;
        carried_t c;
        data = rx_records[p][i].data;
        flags = 16'(get_be(data, NUMBERS_SIG_OFF, 2));
        if (data.size() < NUMBERS_SIG_OFF + SIG_BYTES || flags[3:0] != 4'h5) begin
          unreadable[p]++;
          continue;
        end
        c.stream = int'(get_be(data, NUMBERS_SIG_OFF + SIG_STREAM_OFF, 2));
        c.number = 32'(get_be(data, NUMBERS_SIG_OFF + SIG_SEQ_OFF, 4));
        c.be = flags[14];
        c.start_word = rx_records[p][i].start_word;
        carried[p].push_back(c);
      end
    end
    check_received();
  endfunction

  task automatic numbers_run_until(fixed_t t);
    while (now() < t) begin
      repeat (256) @(posedge clk_core);
      numbers_take();
    end
    numbers_take();
  endtask

  // frames of one stream that started in [from, to)
  function automatic void carried_of(int port, int stream, longint from, longint to, ref carried_t list[$]);
    list.delete();
    for (int i = 0; i < carried[port].size(); i++) begin
      if (carried[port][i].stream == stream && carried[port][i].start_word >= from &&
          carried[port][i].start_word < to) begin
        list.push_back(carried[port][i]);
      end
    end
  endfunction

  // every stream of a port carries 0, 1, 2 and on in the order of its starts
  function automatic int numbers_check(string name, int port);
    logic [31:0] next[int];
    int gaps;
    gaps = 0;
    for (int i = 0; i < carried[port].size(); i++) begin
      carried_t c;
      logic [31:0] wanted;
      c = carried[port][i];
      wanted = next.exists(c.stream) ? next[c.stream] : 32'd0;
      if (c.number != wanted) begin
        gaps++;
        expect_true(0, $sformatf("%s: port %0d %s stream %0d frame in word %0d carries %0d, %0d expected", name,
                                 port, c.be ? "background" : "time-triggered", c.stream, c.start_word, c.number,
                                 wanted));
      end
      next[c.stream] = c.number + 1;
    end
    expect_true(unreadable[port] == 0,
                $sformatf("%s: port %0d received %0d frames without a readable signature", name, port,
                          unreadable[port]));
    return gaps;
  endfunction

  task automatic stream_flushed(int stream, output longint value);
    read_counter(WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE + SS_FLUSHED, value);
  endtask

  function automatic void numbers_tt_exact(string name, int port, int wanted);
    expect_true(sb.tt_frames[port] >= wanted,
                $sformatf("%s: port %0d sent %0d time-triggered frames, %0d wanted", name, port, sb.tt_frames[port],
                          wanted));
    expect_true(sb.late[port] == 0 && sb.exact[port] == sb.tt_frames[port],
                $sformatf("%s: port %0d sent %0d of %0d time-triggered frames exactly, %0d late", name, port,
                          sb.exact[port], sb.tt_frames[port], sb.late[port]));
  endfunction

  // One 64-byte time-triggered frame every 2,500 ns. Slot 3 sends 64-byte frames and slot 5 asks
  // for 9,216-byte frames, which fit no window. Both slots are then written off together, an empty
  // calendar replaces the running one, and slot 5 is enabled again.
  localparam int     OFF_TT_STREAM = 80;
  localparam int     OFF_SMALL_STREAM = 81;
  localparam int     OFF_JUMBO_STREAM = 82;
  localparam int     OFF_SMALL_SLOT = 3;
  localparam int     OFF_JUMBO_SLOT = 5;
  localparam longint OFF_CYCLE_NS = 2_500;
  localparam longint OFF_SOLO_NS = 5_000;
  localparam longint OFF_HELD_NS = 40_000;
  localparam longint OFF_SETTLE_NS = 3_000;
  localparam longint OFF_AGAIN_NS = 12_000;

  task automatic test_bg_flush_disable();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    carried_t list[$];
    fixed_t swap;
    fixed_t empty_swap;
    fixed_t horizon;
    longint jumbo_on;
    longint small_off;
    longint jumbo_off;
    longint again_on;
    longint port_flushed;
    longint tt_flushed;
    longint small_flushed;
    longint jumbo_flushed;
    logic [31:0] next_number;
    int jumbo_running;
    int jumbo_before;
    int small_sent;
    int tt_wanted;
    int gaps;
    sb.strict_on_time = 1;
    checking = 0;
    boot();
    template_l2(0, none);
    write_stream_desc(stream_default(OFF_TT_STREAM, 0, 0, 64));
    write_stream_desc(be_stream_cfg(OFF_SMALL_STREAM, 0, 0, 64, 64));
    write_stream_desc(be_stream_cfg(OFF_JUMBO_STREAM, 0, 0, LEN_MAX, LEN_MAX));
    offset = '{100};
    stream = '{OFF_TT_STREAM};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), OFF_CYCLE_NS, offset, stream);
    start_traffic(1, swap);

    numbers_run_until(swap);
    enable_slot(0, OFF_SMALL_SLOT, OFF_SMALL_STREAM, 0, 64, 2_000, 0, 0, 64);
    numbers_run_until(now() + ns_fixed(OFF_SOLO_NS));
    jumbo_on = word;
    enable_slot(0, OFF_JUMBO_SLOT, OFF_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);
    numbers_run_until(gm.timeline.time_of(jumbo_on) + ns_fixed(OFF_HELD_NS));

    // both slots off, then an empty calendar
    sb.slot[0][OFF_SMALL_SLOT].en = 0;
    write_slot_ctrl(0, OFF_SMALL_SLOT, 0, 0, 0, small_off);
    sb.slot[0][OFF_JUMBO_SLOT].en = 0;
    write_slot_ctrl(0, OFF_JUMBO_SLOT, 0, 0, 0, jumbo_off);
    stop_calendar(0, empty_swap);
    numbers_run_until(empty_swap + ns_fixed(OFF_SETTLE_NS));

    // flushed work before slot 5 comes back
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    stream_flushed(OFF_TT_STREAM, tt_flushed);
    stream_flushed(OFF_SMALL_STREAM, small_flushed);
    stream_flushed(OFF_JUMBO_STREAM, jumbo_flushed);
    port_counter(0, S_FLUSHED, port_flushed);

    // slot 5 again, with no time-triggered frame in sight
    again_on = word;
    enable_slot(0, OFF_JUMBO_SLOT, OFF_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);
    horizon = now() + ns_fixed(OFF_AGAIN_NS);
    numbers_run_until(horizon + ns_fixed(2_000));
    void'(sb.check_missing(0, horizon));

    // a jumbo frame is received only a few microseconds after its start
    carried_of(0, OFF_JUMBO_STREAM, 0, gm.timeline.word_of(empty_swap), list);
    jumbo_running = list.size();
    carried_of(0, OFF_JUMBO_STREAM, 0, again_on, list);
    jumbo_before = list.size();
    next_number = (list.size() != 0) ? list[$].number + 1 : 32'd0;
    carried_of(0, OFF_SMALL_STREAM, 0, again_on, list);
    small_sent = list.size();
    carried_of(0, OFF_JUMBO_STREAM, again_on, word, list);
    tt_wanted = int'((empty_swap - swap - ns_fixed(offset[0]) - 1) / ns_fixed(OFF_CYCLE_NS)) + 1;
    gaps = numbers_check("bg_flush_disable", 0);

    $display("FIGURE bg_flush_disable slots off in words %0d and %0d, empty calendar from %s", small_off, jumbo_off,
             time_str(empty_swap));
    $display("FIGURE bg_flush_disable slot 3 frames %0d, slot 5 frames %0d while the calendar ran and %0d before its return",
             small_sent, jumbo_running, jumbo_before);
    $display("FIGURE bg_flush_disable flushed %0d on the port, %0d of slot 3, %0d of slot 5, %0d time-triggered",
             port_flushed, small_flushed, jumbo_flushed, tt_flushed);
    $display("FIGURE bg_flush_disable slot 5 back in word %0d, %0d frames, first carrying %0d, %0d expected", again_on,
             list.size(), list.size() != 0 ? list[0].number : -1, next_number);
    $display("FIGURE bg_flush_disable numbers out of order %0d, time-triggered %0d late %0d exact %0d", gaps,
             sb.tt_frames[0], sb.late[0], sb.exact[0]);
    expect_true(jumbo_running == 0,
                $sformatf("bg_flush_disable: slot 5 sent %0d frames while the calendar ran", jumbo_running));
    expect_true(small_sent > 0, "bg_flush_disable: slot 3 sent nothing");
    expect_true(jumbo_flushed >= 1, $sformatf("bg_flush_disable: SS_FLUSHED of slot 5's stream is %0d", jumbo_flushed));
    expect_true(port_flushed >= 1 && port_flushed >= small_flushed + jumbo_flushed + tt_flushed,
                $sformatf("bg_flush_disable: S_FLUSHED %0d below SS_FLUSHED %0d, %0d and %0d of the port's streams",
                          port_flushed, small_flushed, jumbo_flushed, tt_flushed));
    if (list.size() == 0) begin
      expect_true(0, $sformatf("bg_flush_disable: slot 5 sent nothing in %0d ns after its return", OFF_AGAIN_NS));
    end else begin
      expect_true(list[0].number == next_number,
                  $sformatf("bg_flush_disable: slot 5's first frame after its return carries %0d, %0d expected",
                            list[0].number, next_number));
    end
    numbers_tt_exact("bg_flush_disable", 0, tt_wanted);
  endtask

  // Slot 3 sends 64-byte frames and slot 5 9,216-byte frames with no calendar, as in
  // bg_calendar_after_jumbo. A calendar of one 64-byte frame every 2,500 ns then starts 2,800 ns
  // after the predicted start of a jumbo frame that has left the pool, which is flushed at the head.
  // An empty calendar then replaces it and the jumbo frames leave again.
  localparam int     RENUMBER_TT_STREAM = 84;
  localparam int     RENUMBER_SMALL_STREAM = 85;
  localparam int     RENUMBER_JUMBO_STREAM = 86;
  localparam int     RENUMBER_SMALL_SLOT = 3;
  localparam int     RENUMBER_JUMBO_SLOT = 5;
  localparam int     RENUMBER_PERIODS_SEEN = 4;
  localparam longint RENUMBER_AFTER_NS = 2_800;
  localparam longint RENUMBER_CYCLE_NS = 2_500;
  localparam longint RENUMBER_LEAD_NS = 4_400;
  localparam longint RENUMBER_SETUP_NS = 2_000;
  localparam longint RENUMBER_FLUSH_NS = 20_000;
  localparam longint RENUMBER_AGAIN_NS = 15_000;

  task automatic test_bg_flush_renumber();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    carried_t list[$];
    longint starts[$];
    string spacing_text;
    fixed_t change;
    fixed_t swap;
    fixed_t empty_swap;
    fixed_t horizon;
    logic [1:0] state;
    logic [2:0] reason;
    longint jumbo_on;
    longint period;
    longint due_word;
    longint port_flushed;
    longint jumbo_flushed;
    longint flushed_word;
    int periodic;
    int jumbo_running;
    int jumbo_again;
    int tt_wanted;
    int gaps;
    int k;
    sb.strict_on_time = 1;
    checking = 0;
    boot();
    template_l2(0, none);
    write_stream_desc(stream_default(RENUMBER_TT_STREAM, 0, 0, 64));
    write_stream_desc(be_stream_cfg(RENUMBER_SMALL_STREAM, 0, 0, 64, 64));
    write_stream_desc(be_stream_cfg(RENUMBER_JUMBO_STREAM, 0, 0, LEN_MAX, LEN_MAX));
    commit_streams(8_000);

    enable_slot(0, RENUMBER_SMALL_SLOT, RENUMBER_SMALL_STREAM, 0, 64, 2_000, 0, 0, 64);
    jumbo_on = word;
    enable_slot(0, RENUMBER_JUMBO_SLOT, RENUMBER_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);

    // jumbo starts on a steady period
    period = 0;
    do begin
      numbers_run_until(now() + ns_fixed(1_000));
      carried_of(0, RENUMBER_JUMBO_STREAM, jumbo_on, word, list);
      starts.delete();
      foreach (list[i]) starts.push_back(list[i].start_word);
      periodic = 0;
      if (starts.size() >= 2) period = starts[$] - starts[$-1];
      for (int i = starts.size() - 1; i > 0 && starts[i] - starts[i-1] == period; i--) periodic++;
    end while (periodic < RENUMBER_PERIODS_SEEN && word < jumbo_on + ns_words(60_000));
    spacing_text = "";
    for (int i = 1; i < starts.size(); i++) spacing_text = {spacing_text, $sformatf(" %0d", starts[i] - starts[i-1])};
    $display("FIGURE bg_flush_renumber jumbo spacing%s words before the commit", spacing_text);
    if (periodic < RENUMBER_PERIODS_SEEN) begin
      expect_true(0, $sformatf("bg_flush_renumber: the jumbo starts found no steady period (%s)", spacing_text));
      return;
    end

    // change time 2,800 ns after a predicted start, written 4,400 ns ahead
    k = 1;
    forever begin
      due_word = starts[$] + k * period;
      change = word_time(gm.timeline.time_of(due_word)) + ns_fixed(RENUMBER_AFTER_NS);
      if (change - ns_fixed(RENUMBER_LEAD_NS) >= now() + ns_fixed(RENUMBER_SETUP_NS)) break;
      k++;
    end
    offset = '{0};
    stream = '{RENUMBER_TT_STREAM};
    write_calendar(0, change, RENUMBER_CYCLE_NS, offset, stream);
    cfg_flush();
    wait_until(change - ns_fixed(RENUMBER_LEAD_NS));
    write_time_host(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_CHANGE_SEC_HI, change);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_COMMIT), 32'd1);
    read_status(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_STATUS, state, reason);
    expect_true(state == CS_PENDING && reason == CR_NONE,
                $sformatf("bg_flush_renumber: calendar commit at %s has state %0d reason %0d", time_str(change),
                          state, reason));
    swap = model.cal_commit(0, change);

    // the admitted jumbo frame flushed at the head
    port_flushed = 0;
    while (port_flushed == 0 && now() < swap + ns_fixed(RENUMBER_FLUSH_NS)) begin
      numbers_run_until(now() + ns_fixed(1_000));
      port_counter(0, S_FLUSHED, port_flushed);
    end
    flushed_word = word;

    // an empty calendar, and the jumbo frames leave again
    stop_calendar(0, empty_swap);
    horizon = empty_swap + ns_fixed(RENUMBER_AGAIN_NS);
    numbers_run_until(horizon + ns_fixed(2_000));
    void'(sb.check_missing(0, horizon));
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    stream_flushed(RENUMBER_JUMBO_STREAM, jumbo_flushed);
    port_counter(0, S_FLUSHED, port_flushed);
    carried_of(0, RENUMBER_JUMBO_STREAM, gm.timeline.word_of(swap), gm.timeline.word_of(empty_swap), list);
    jumbo_running = list.size();
    carried_of(0, RENUMBER_JUMBO_STREAM, gm.timeline.word_of(empty_swap), word, list);
    jumbo_again = list.size();
    tt_wanted = int'((empty_swap - swap - 1) / ns_fixed(RENUMBER_CYCLE_NS)) + 1;
    gaps = numbers_check("bg_flush_renumber", 0);

    $display("FIGURE bg_flush_renumber calendar from %s, %0d ns after the start due in word %0d", time_str(swap),
             RENUMBER_AFTER_NS, due_word);
    $display("FIGURE bg_flush_renumber first flush seen by word %0d, empty calendar from %s", flushed_word,
             time_str(empty_swap));
    $display("FIGURE bg_flush_renumber jumbo frames %0d while the calendar ran and %0d after it, the first carrying %0d",
             jumbo_running, jumbo_again, jumbo_again != 0 ? list[0].number : -1);
    $display("FIGURE bg_flush_renumber flushed %0d on the port and %0d of the jumbo stream, numbers out of order %0d",
             port_flushed, jumbo_flushed, gaps);
    $display("FIGURE bg_flush_renumber time-triggered %0d late %0d exact %0d", sb.tt_frames[0], sb.late[0],
             sb.exact[0]);
    expect_true(port_flushed >= 1 && jumbo_flushed >= 1,
                $sformatf("bg_flush_renumber: S_FLUSHED %0d and SS_FLUSHED %0d, at least 1 expected", port_flushed,
                          jumbo_flushed));
    expect_true(jumbo_running == 0,
                $sformatf("bg_flush_renumber: %0d jumbo frames started while the calendar ran", jumbo_running));
    expect_true(jumbo_again > 0,
                $sformatf("bg_flush_renumber: no jumbo frame in %0d ns of the empty calendar", RENUMBER_AGAIN_NS));
    numbers_tt_exact("bg_flush_renumber", 0, tt_wanted);
  endtask

  // Four ports, each with three time-triggered entries in a cycle of 1,000 to 1,500 ns and three
  // token-bucket slots of 64- to 1,518-byte frames, together three times line rate. The slots are
  // then written off one at a time, 3 us apart, so the flush of each is followed by frames of the
  // other slots whose work it discarded.
  localparam int     STEADY_SLOT[3] = '{0, 3, 6};
  localparam int     STEADY_RATE = 512;
  localparam int     STEADY_DEPTH = 20_000;
  localparam int     STEADY_LEN_MAX = 1_518;
  localparam longint STEADY_RUN_NS = 60_000;
  localparam longint STEADY_APART_NS = 3_000;

  function automatic int steady_stream(int port, int k);
    return 100 + 8 * port + k;
  endfunction

  task automatic test_bg_flush_steady();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    carried_t list[$];
    fixed_t swap;
    fixed_t horizon;
    longint run_ns;
    longint cycle_ns[PORTS];
    longint first_off;
    longint port_flushed[PORTS];
    longint flushed[PORTS][6];
    longint sum;
    int after_first[PORTS];
    int background[PORTS];
    int seen_after;
    int gaps;
    int tt_wanted;
    if (!$value$plusargs("steady_ns=%d", run_ns)) run_ns = STEADY_RUN_NS;
    sb.strict_on_time = 1;
    checking = 0;
    boot();
    template_l2(0, none);
    for (int p = 0; p < PORTS; p++) begin
      cycle_ns[p] = $urandom_range(1_000, 1_500);
      spread_offsets(3, cycle_ns[p], 50, offset);
      stream.delete();
      for (int j = 0; j < 3; j++) begin
        write_stream_desc(stream_default(steady_stream(p, j), p, 0, $urandom_range(64, 263)));
        stream.push_back(steady_stream(p, j));
      end
      write_calendar(p, to_fixed('{sec: 11, ns: 0}), cycle_ns[p], offset, stream);
      for (int i = 0; i < 3; i++) write_stream_desc(be_stream_cfg(steady_stream(p, 3 + i), p, 0, 64, STEADY_LEN_MAX));
    end
    start_traffic(PORTS, swap);

    numbers_run_until(swap);
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < 3; i++) begin
        enable_slot(p, STEADY_SLOT[i], steady_stream(p, 3 + i), 0, STEADY_RATE, STEADY_DEPTH, 0, 0, STEADY_LEN_MAX);
      end
    end
    numbers_run_until(now() + ns_fixed(run_ns));

    // slots off one at a time
    first_off = word;
    for (int i = 0; i < 3; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        longint issued;
        sb.slot[p][STEADY_SLOT[i]].en = 0;
        write_slot_ctrl(p, STEADY_SLOT[i], 0, 0, steady_stream(p, 3 + i), issued);
      end
      numbers_run_until(now() + ns_fixed(STEADY_APART_NS));
    end
    horizon = now();
    numbers_run_until(now() + ns_fixed(2_000));

    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    for (int p = 0; p < PORTS; p++) begin
      port_counter(p, S_FLUSHED, port_flushed[p]);
      for (int k = 0; k < 6; k++) stream_flushed(steady_stream(p, k), flushed[p][k]);
    end
    gaps = 0;
    seen_after = 0;
    for (int p = 0; p < PORTS; p++) begin
      void'(sb.check_missing(p, horizon));
      gaps += numbers_check("bg_flush_steady", p);
      after_first[p] = 0;
      background[p] = 0;
      for (int i = 0; i < 3; i++) begin
        carried_of(p, steady_stream(p, 3 + i), first_off, word, list);
        after_first[p] += list.size();
        seen_after += list.size();
        carried_of(p, steady_stream(p, 3 + i), 0, word, list);
        background[p] += list.size();
      end
      sum = 0;
      for (int k = 0; k < 6; k++) sum += flushed[p][k];
      $display("FIGURE bg_flush_steady port %0d cycle %0d ns, background %0d, %0d after the first write, flushed %0d (%0d %0d %0d of the slots)",
               p, cycle_ns[p], background[p], after_first[p], port_flushed[p], flushed[p][3], flushed[p][4],
               flushed[p][5]);
      expect_true(port_flushed[p] == sum,
                  $sformatf("bg_flush_steady: port %0d S_FLUSHED %0d, the SS_FLUSHED of its streams sum to %0d", p,
                            port_flushed[p], sum));
      expect_true(port_flushed[p] >= 1, $sformatf("bg_flush_steady: port %0d flushed nothing", p));
      tt_wanted = 3 * int'((horizon - swap) / ns_fixed(cycle_ns[p]));
      numbers_tt_exact("bg_flush_steady", p, tt_wanted);
    end
    $display("FIGURE bg_flush_steady %0d ns of traffic, numbers out of order %0d", run_ns, gaps);

    // A port whose remaining slots all draw frames too long for its windows sends nothing after a
    // flush, so the frames that show the rewind are counted over the four ports.
    expect_true(seen_after > 0, "bg_flush_steady: no background frame started after the first slot write");
  endtask

  // One 64-byte time-triggered frame every 2,500 ns. Slot 2 sends 64-byte frames, and slots 4 and
  // 5 share one stream of 9,216-byte frames, which fit no window. Slot 5 is then written to pace
  // another stream of 64-byte frames, which must not wait behind the jumbo jobs of slot 4.
  localparam int     SHARED_TT_STREAM = 90;
  localparam int     SHARED_SMALL_STREAM = 91;
  localparam int     SHARED_JUMBO_STREAM = 92;
  localparam int     SHARED_NEW_STREAM = 93;
  localparam int     SHARED_SMALL_SLOT = 2;
  localparam int     SHARED_JUMBO_SLOT = 4;
  localparam int     SHARED_RETIRED_SLOT = 5;
  localparam longint SHARED_CYCLE_NS = 2_500;
  localparam longint SHARED_HELD_NS = 15_000;
  localparam longint SHARED_WINDOW_NS = 30_000;

  task automatic test_bg_retire_shared_stream();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    carried_t list[$];
    fixed_t swap;
    fixed_t horizon;
    longint jumbo_on;
    longint write_on;
    longint window;
    longint port_flushed;
    longint tt_flushed;
    longint small_flushed;
    longint jumbo_flushed;
    longint new_flushed;
    int credit;
    int renamed;
    int slot_two;
    int jumbo;
    int tt_wanted;
    int gaps;
    sb.strict_on_time = 1;
    checking = 0;
    boot();
    template_l2(0, none);
    write_stream_desc(stream_default(SHARED_TT_STREAM, 0, 0, 64));
    write_stream_desc(be_stream_cfg(SHARED_SMALL_STREAM, 0, 0, 64, 64));
    write_stream_desc(be_stream_cfg(SHARED_JUMBO_STREAM, 0, 0, LEN_MAX, LEN_MAX));
    write_stream_desc(be_stream_cfg(SHARED_NEW_STREAM, 0, 0, 64, 64));
    offset = '{100};
    stream = '{SHARED_TT_STREAM};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), SHARED_CYCLE_NS, offset, stream);
    start_traffic(1, swap);

    numbers_run_until(swap);
    enable_slot(0, SHARED_SMALL_SLOT, SHARED_SMALL_STREAM, 0, 64, 2_000, 0, 0, 64);
    jumbo_on = word;
    enable_slot(0, SHARED_JUMBO_SLOT, SHARED_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);
    enable_slot(0, SHARED_RETIRED_SLOT, SHARED_JUMBO_STREAM, 0, 4_000, 20_000, 0, 0, LEN_MAX);
    numbers_run_until(gm.timeline.time_of(jumbo_on) + ns_fixed(SHARED_HELD_NS));

    // slot 5 to a 64-byte stream, B_GAP 0 included
    write_on = word;
    enable_slot(0, SHARED_RETIRED_SLOT, SHARED_NEW_STREAM, 0, 64, 2_000, 0, 0, 64);
    horizon = gm.timeline.time_of(write_on) + ns_fixed(SHARED_WINDOW_NS);
    numbers_run_until(horizon + ns_fixed(2_000));
    void'(sb.check_missing(0, horizon));

    window = ns_words(SHARED_WINDOW_NS);
    credit = hold_credit(window);
    carried_of(0, SHARED_NEW_STREAM, write_on, write_on + window, list);
    renamed = list.size();
    carried_of(0, SHARED_SMALL_STREAM, write_on, write_on + window, list);
    slot_two = list.size();
    carried_of(0, SHARED_JUMBO_STREAM, 0, word, list);
    jumbo = list.size();
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    stream_flushed(SHARED_TT_STREAM, tt_flushed);
    stream_flushed(SHARED_SMALL_STREAM, small_flushed);
    stream_flushed(SHARED_JUMBO_STREAM, jumbo_flushed);
    stream_flushed(SHARED_NEW_STREAM, new_flushed);
    port_counter(0, S_FLUSHED, port_flushed);
    tt_wanted = int'((horizon - swap - ns_fixed(offset[0]) - 1) / ns_fixed(SHARED_CYCLE_NS)) + 1;
    gaps = numbers_check("bg_retire_shared_stream", 0);

    $display("FIGURE bg_retire_shared_stream slot 5 written in word %0d, new stream %0d frames and slot 2 %0d in %0d words, credit %0d",
             write_on, renamed, slot_two, window, credit);
    $display("FIGURE bg_retire_shared_stream jumbo frames %0d, flushed %0d on the port, %0d %0d %0d %0d of the streams",
             jumbo, port_flushed, tt_flushed, small_flushed, jumbo_flushed, new_flushed);
    $display("FIGURE bg_retire_shared_stream numbers out of order %0d, time-triggered %0d late %0d exact %0d", gaps,
             sb.tt_frames[0], sb.late[0], sb.exact[0]);
    expect_true(renamed >= credit - HOLD_MARGIN,
                $sformatf("bg_retire_shared_stream: slot 5 sent %0d frames of its new stream, %0d of credit", renamed,
                          credit));
    expect_true(real'(slot_two) >= 0.95 * real'(credit),
                $sformatf("bg_retire_shared_stream: slot 2 sent %0d frames after the write, %0d of credit", slot_two,
                          credit));
    expect_true(jumbo == 0, $sformatf("bg_retire_shared_stream: %0d jumbo frames on the wire", jumbo));
    expect_true(jumbo_flushed >= 1,
                $sformatf("bg_retire_shared_stream: SS_FLUSHED of the jumbo stream is %0d", jumbo_flushed));
    expect_true(port_flushed == tt_flushed + small_flushed + jumbo_flushed + new_flushed,
                $sformatf("bg_retire_shared_stream: S_FLUSHED %0d, the SS_FLUSHED of the port's streams sum to %0d",
                          port_flushed, tt_flushed + small_flushed + jumbo_flushed + new_flushed));
    numbers_tt_exact("bg_retire_shared_stream", 0, tt_wanted);
  endtask

  // Port 0 sends sixteen 64-byte time-triggered frames 50 ns apart from 100 ns into a 2,000 ns
  // cycle, so background frames fit only the window of about 1,200 ns after them. Slots 1, 4 and 6
  // ask for 64-byte frames at four times line rate each. Slot 4 is written off about 500 ns into
  // that window, and a time step is commanded a few core cycles after the write's response, so the
  // frames the step flushes rewind behind those of the background flush.
  localparam int     STEPPED_FIRST_STREAM = 120;
  localparam int     STEPPED_TT_STREAMS = 4;
  localparam int     STEPPED_ENTRIES = 16;
  localparam int     STEPPED_SLOT[3] = '{1, 4, 6};
  localparam int     STEPPED_OFF_SLOT = 1;
  localparam int     STEPPED_RATE = 2_048;
  localparam int     STEPPED_DEPTH = 20_000;
  localparam longint STEPPED_CYCLE_NS = 2_000;
  localparam longint STEPPED_FIRST_NS = 100;
  localparam longint STEPPED_SPACING_NS = 50;
  localparam longint STEPPED_SETTLE_NS = 6_000;
  localparam longint STEPPED_LEAD_NS = 2_000;
  localparam longint STEPPED_INTO_NS = 1_400;
  localparam longint STEPPED_STEP_NS = -5_013;
  localparam longint STEPPED_TAIL_NS = 12_000;
  localparam int     STEPPED_DELAY_CYCLES = 4;

  // the step must reach the clock while the flush runs, a few hundred ns after the write's response
  localparam longint STEPPED_EVENT_WORDS_MAX = 160;

  function automatic int stepped_stream(int k);
    return STEPPED_FIRST_STREAM + k;
  endfunction

  // numbers read from the signatures of the captured frames of one port
  function automatic void numbers_from_captured(int port);
    carried[port].delete();
    unreadable[port] = 0;
    foreach (sb.captured[i]) begin
      stg_frame f;
      logic [15:0] flags;
      carried_t c;
      f = sb.captured[i];
      if (f.port != port) continue;
      flags = 16'(get_be(f.data, NUMBERS_SIG_OFF, 2));
      if (f.data.size() < NUMBERS_SIG_OFF + SIG_BYTES || flags[3:0] != 4'h5) begin
        unreadable[port]++;
        continue;
      end
      c.stream = int'(get_be(f.data, NUMBERS_SIG_OFF + SIG_STREAM_OFF, 2));
      c.number = 32'(get_be(f.data, NUMBERS_SIG_OFF + SIG_SEQ_OFF, 4));
      c.be = flags[14];
      c.start_word = f.start_word;
      carried[port].push_back(c);
    end
  endfunction

  task automatic test_bg_flush_step();
    mod_cfg_t none[$];
    longint offset[$];
    int stream[$];
    carried_t list[$];
    fixed_t base;
    fixed_t swap;
    fixed_t write_at;
    logic [31:0] previous;
    longint step_ns;
    longint into_ns;
    longint issued;
    longint answered;
    longint event_at;
    longint done_word;
    longint port_flushed;
    longint again;
    longint flushed[STEPPED_TT_STREAMS + 3];
    longint tt_flushed;
    longint be_flushed;
    int resumed[3];
    int off_after;
    int tt_after;
    int tt_wanted;
    int gaps;
    if (!$value$plusargs("step_ns=%d", step_ns)) step_ns = STEPPED_STEP_NS;
    if (!$value$plusargs("into_ns=%d", into_ns)) into_ns = STEPPED_INTO_NS;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    template_l2(0, none);
    for (int k = 0; k < STEPPED_TT_STREAMS; k++) write_stream_desc(stream_default(stepped_stream(k), 0, 0, 64));
    for (int i = 0; i < 3; i++) write_stream_desc(be_stream_cfg(stepped_stream(STEPPED_TT_STREAMS + i), 0, 0, 64, 64));
    for (int k = 0; k < STEPPED_TT_STREAMS + 3; k++) sb.capture_stream[stepped_stream(k)] = 1;
    for (int j = 0; j < STEPPED_ENTRIES; j++) begin
      offset.push_back(STEPPED_FIRST_NS + j * STEPPED_SPACING_NS);
      stream.push_back(stepped_stream(j % STEPPED_TT_STREAMS));
    end
    base = to_fixed('{sec: 11, ns: 0});
    write_calendar(0, base, STEPPED_CYCLE_NS, offset, stream);
    start_traffic(1, swap);

    run_until(swap);
    for (int i = 0; i < 3; i++) begin
      enable_slot(0, STEPPED_SLOT[i], stepped_stream(STEPPED_TT_STREAMS + i), 0, STEPPED_RATE, STEPPED_DEPTH, 0, 0,
                  64);
    end
    run_until(now() + ns_fixed(STEPPED_SETTLE_NS));

    // slot off inside the background window, then the step
    step_prepare();
    gm.step_magnitude(step_ns);
    gm.event_count(previous);
    write_at = first_boundary(base, STEPPED_CYCLE_NS, word_time(now()) + ns_fixed(STEPPED_LEAD_NS)) +
               ns_fixed(into_ns);
    wait_until(write_at);
    sb.slot[0][STEPPED_SLOT[STEPPED_OFF_SLOT]].en = 0;
    write_slot_ctrl(0, STEPPED_SLOT[STEPPED_OFF_SLOT], 0, 0, 0, issued);
    answered = word;
    repeat (STEPPED_DELAY_CYCLES) @(posedge clk_core);
    gm.step_command(step_ns < 0);
    gm.locate_step(previous, step_ns, event_at);
    if (event_at < 0) begin
      expect_true(0, "bg_flush_step: step event not found on the time line");
      checking = 1;
      step_irq_armed = 0;
      return;
    end
    $display("tb: bg_flush_step slot %0d off in words %0d to %0d, step of %0d ns at word %0d",
             STEPPED_SLOT[STEPPED_OFF_SLOT], issued, answered, step_ns, event_at);
    step_finish("bg_flush_step", event_at, event_at, 1);
    done_word = step_irq_word;
    run_until(now() + ns_fixed(STEPPED_TAIL_NS));
    check_received();
    void'(sb.check_missing(0, now() - ns_fixed(5_000)));

    // flushed counters at rest, the port read on both sides of the snapshot
    port_counter(0, S_FLUSHED, port_flushed);
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    port_counter(0, S_FLUSHED, again);
    tt_flushed = 0;
    be_flushed = 0;
    for (int k = 0; k < STEPPED_TT_STREAMS + 3; k++) begin
      stream_flushed(stepped_stream(k), flushed[k]);
      if (k < STEPPED_TT_STREAMS) tt_flushed += flushed[k];
      else be_flushed += flushed[k];
    end

    // numbers from the signatures, and the background after the step
    numbers_from_captured(0);
    gaps = numbers_check("bg_flush_step", 0);
    for (int i = 0; i < 3; i++) begin
      carried_of(0, stepped_stream(STEPPED_TT_STREAMS + i), done_word < 0 ? event_at : done_word, word, list);
      resumed[i] = list.size();
    end
    carried_of(0, stepped_stream(STEPPED_TT_STREAMS + STEPPED_OFF_SLOT), answered + LAUNCH_LATENCY, word, list);
    off_after = list.size();
    tt_after = 0;
    for (int k = 0; k < STEPPED_TT_STREAMS; k++) begin
      carried_of(0, stepped_stream(k), event_at, word, list);
      tt_after += list.size();
    end
    tt_wanted = STEPPED_ENTRIES * int'(STEPPED_TAIL_NS / STEPPED_CYCLE_NS - 2);

    $display("FIGURE bg_flush_step slot %0d off in words %0d to %0d, step of %0d ns at word %0d, %0d words after the response",
             STEPPED_SLOT[STEPPED_OFF_SLOT], issued, answered, step_ns, event_at, event_at - answered);
    $display("FIGURE bg_flush_step background flushed %0d (%0d %0d %0d of slots %0d %0d %0d), time-triggered flushed %0d, S_FLUSHED %0d",
             be_flushed, flushed[STEPPED_TT_STREAMS], flushed[STEPPED_TT_STREAMS + 1], flushed[STEPPED_TT_STREAMS + 2],
             STEPPED_SLOT[0], STEPPED_SLOT[1], STEPPED_SLOT[2], tt_flushed, port_flushed);
    $display("FIGURE bg_flush_step after the step %0d time-triggered frames, background %0d and %0d of the slots left on, %0d of slot %0d",
             tt_after, resumed[0], resumed[2], off_after, STEPPED_SLOT[STEPPED_OFF_SLOT]);
    $display("FIGURE bg_flush_step numbers out of order %0d, frames with numbers %0d of %0d, time-triggered %0d late %0d exact %0d",
             gaps, carried[0].size(), sb.tt_frames[0] + sb.be_frames[0], sb.tt_frames[0], sb.late[0], sb.exact[0]);

    expect_true(event_at - answered <= STEPPED_EVENT_WORDS_MAX,
                $sformatf("bg_flush_step: step event %0d words after the slot write's response, %0d at most",
                          event_at - answered, STEPPED_EVENT_WORDS_MAX));
    expect_true(carried[0].size() == sb.tt_frames[0] + sb.be_frames[0],
                $sformatf("bg_flush_step: numbers read from %0d frames, port 0 received %0d", carried[0].size(),
                          sb.tt_frames[0] + sb.be_frames[0]));
    expect_true(port_flushed == again,
                $sformatf("bg_flush_step: S_FLUSHED moved from %0d to %0d around the snapshot", port_flushed, again));
    expect_true(port_flushed == tt_flushed + be_flushed,
                $sformatf("bg_flush_step: S_FLUSHED %0d, the SS_FLUSHED of the port's streams sum to %0d",
                          port_flushed, tt_flushed + be_flushed));
    expect_true(be_flushed >= 1, "bg_flush_step: the slot write flushed no background frame or job");
    expect_true(tt_flushed >= 1, "bg_flush_step: the step flushed no time-triggered frame");
    expect_true(off_after == 0,
                $sformatf("bg_flush_step: slot %0d sent %0d frames after its write", STEPPED_SLOT[STEPPED_OFF_SLOT],
                          off_after));
    expect_true(resumed[0] > 0 && resumed[2] > 0,
                $sformatf("bg_flush_step: slots %0d and %0d sent %0d and %0d frames after the step", STEPPED_SLOT[0],
                          STEPPED_SLOT[2], resumed[0], resumed[2]));
    expect_true(tt_after >= tt_wanted,
                $sformatf("bg_flush_step: %0d time-triggered frames after the step, %0d wanted", tt_after, tt_wanted));
    numbers_tt_exact("bg_flush_step", 0, tt_wanted);
  endtask
