  // regression tests of the injection counters, register writes, commit completion and steps
  task automatic run_regress_test(string name);
    fork
`ifndef STG_TB_SKIP_inject_count_after_step
      if (chosen(name, "inject_count_after_step")) test_inject_count_after_step();
`endif
`ifndef STG_TB_SKIP_register_unnamed_bits
      if (chosen(name, "register_unnamed_bits")) test_register_unnamed_bits();
`endif
`ifndef STG_TB_SKIP_commit_done_time
      if (chosen(name, "commit_done_time")) test_commit_done_time();
`endif
`ifndef STG_TB_SKIP_two_step_four_ports
      if (chosen(name, "two_step_four_ports")) test_two_step_four_ports();
`endif
    join
  endtask

  // one descriptor copy of the injection test, told apart on the wire by its length
  typedef struct {
    int       len;
    stg_inj_e inj;
    int       inj_n;
    int       inj_count;
  } copy_cfg_t;

  localparam int     COUNT_STREAM = 5;
  localparam int     COUNT_SIG_OFF = 42;
  localparam longint COUNT_CYCLE = 1_000;
  localparam longint COUNT_OFFSET = 500;
  localparam longint COUNT_BACK_NS = 7_000;

  function automatic stream_cfg_t count_desc(copy_cfg_t c);
    stream_cfg_t s;
    s = stream_default(COUNT_STREAM, 0, 1, c.len);
    s.inj = c.inj;
    s.inj_n = c.inj_n;
    s.inj_count = c.inj_count;
    return s;
  endfunction

  // Expected numbers of the frames sent, in start order. The counters restart at the first frame
  // sent of each newer copy, and frames that a step flushed count as never built.
  function automatic void count_expected(const ref stg_frame frames[$], const ref copy_cfg_t copies[$],
                                         ref logic [31:0] expected[$], ref int copy_of[$], ref int phase_after[$]);
    logic [31:0] seq;
    int phase;
    int done;
    int newest;
    seq = 0;
    phase = 0;
    done = 0;
    newest = -1;
    expected.delete();
    copy_of.delete();
    phase_after.delete();
    foreach (frames[i]) begin
      int c;
      bit inject;
      c = -1;
      foreach (copies[k]) if (copies[k].len == frames[i].len) c = k;
      copy_of.push_back(c);
      if (c < 0) begin
        expected.push_back(32'hFFFF_FFFF);
        phase_after.push_back(-1);
        continue;
      end
      if (c > newest) begin
        newest = c;
        phase = 0;
        done = 0;
      end
      inject = 0;
      if (copies[c].inj != INJ_NONE && (copies[c].inj_count == 0 || done < copies[c].inj_count)) begin
        if (phase + 1 >= copies[c].inj_n) begin
          inject = 1;
          phase = 0;
          done++;
        end else begin
          phase++;
        end
      end
      expected.push_back(inject ? seq + 1 : seq);
      seq += inject ? 2 : 1;
      phase_after.push_back(phase);
    end
  endfunction

  // One commit of a new copy with T 100 ns before an entry, and a backward step written 650 ns
  // before T. The write takes about 90 ns to reach the clock, and an event about 560 ns before T
  // restarts the calendar at the boundary 3,400 ns before T, so three entries of the older copy
  // are built again.
  task automatic count_step(string name, fixed_t change, copy_cfg_t next, output longint event_at,
                            output longint flushed);
    fixed_t fire_at;
    fixed_t event_old;
    longint after_count;
    write_stream_desc(count_desc(next));
    commit_streams_at(change, 0, name);
    step_checked_at(name, -COUNT_BACK_NS, change - ns_fixed(650), 0, 0, 0, fire_at, event_old);
    event_at = gm.timeline.seg_word[$];
    port_counter(0, S_FLUSHED, after_count);
    flushed = after_count - step_flushed_before[0];
    $display("FIGURE %s change %s event old time %s flushed %0d", name, time_str(change), time_str(event_old),
             flushed);

    // the case needs the last old-copy frame below T started and four new-copy frames built
    expect_true(event_old >= change - ns_fixed(800) && event_old <= change - ns_fixed(200),
                $sformatf("%s: step event at %s, 200 to 800 ns before the change time %s wanted", name,
                          time_str(event_old), time_str(change)));
    expect_true(flushed == 4, $sformatf("%s: %0d frames flushed, the four new-copy frames in the lookahead expected",
                                        name, flushed));
    run_until(now() + ns_fixed(2_000));
    wait_commit_done(-1, name);
  endtask

  // old-copy frames sent after the step's event word, with their numbers
  function automatic string count_after_step(const ref stg_frame frames[$], const ref int copy_of[$], input int copy,
                                             input longint event_at, ref int first, ref int count);
    string text;
    text = "";
    first = -1;
    count = 0;
    foreach (frames[i]) begin
      if (copy_of[i] != copy || frames[i].start_word < event_at) continue;
      if (first < 0) first = i;
      count++;
      text = {text, $sformatf(" %0d", carried_seq(frames[i], COUNT_SIG_OFF))};
    end
    return text;
  endfunction

  // Stream 5 alone on port 0, one entry every 1,000 ns. The first copy skips a number in every
  // second frame until two are injected, the third in every second frame without limit. Each is
  // replaced by a copy without injection at a change time T, and a step of -7 us just before T
  // flushes only frames of the newer copy, so the older copy's frames below T are built again.
  task automatic test_inject_count_after_step();
    string name;
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t base;
    fixed_t change;
    fixed_t second_change;
    copy_cfg_t copies[$];
    stg_frame frames[$];
    logic [31:0] expected[$];
    int copy_of[$];
    int phase_after[$];
    longint event_first;
    longint event_second;
    longint flushed;
    int first;
    int count;
    int last_before;
    string text;

    name = "inject_count_after_step";
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    copies = '{'{len: 100, inj: INJ_SKIP_SEQ, inj_n: 2, inj_count: 2},
               '{len: 120, inj: INJ_NONE, inj_n: 1, inj_count: 0},
               '{len: 140, inj: INJ_SKIP_SEQ, inj_n: 2, inj_count: 0},
               '{len: 160, inj: INJ_NONE, inj_n: 1, inj_count: 0}};
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    write_stream_desc(count_desc(copies[0]));
    offset = '{COUNT_OFFSET};
    stream = '{COUNT_STREAM};
    write_calendar(0, base, COUNT_CYCLE, offset, stream);
    sb.capture_stream[COUNT_STREAM] = 1;
    start_traffic(1, swap);

    // eight frames of the first copy below T, both injections among them
    change = entry_at_or_after(base, COUNT_CYCLE, COUNT_OFFSET, swap) + ns_fixed(8 * COUNT_CYCLE - 100);
    count_step({name, "_count"}, change, copies[1], event_first, flushed);
    run_until(now() + ns_fixed(3 * COUNT_CYCLE));

    // eleven frames of the third copy below its T, so the phase at the step is one
    second_change = entry_at_or_after(base, COUNT_CYCLE, COUNT_OFFSET, word_time(now()) + ns_fixed(5_500)) -
                    ns_fixed(100);
    write_stream_desc(count_desc(copies[2]));
    commit_streams_at(second_change, 1, {name, "_every"});
    count_step({name, "_every_step"}, second_change + ns_fixed(11 * COUNT_CYCLE), copies[3], event_second, flushed);
    run_until(now() + ns_fixed(6 * COUNT_CYCLE));
    rest_ports(1);

    // every number carried against the injection rules
    captured_in_order(COUNT_STREAM, frames);
    count_expected(frames, copies, expected, copy_of, phase_after);
    foreach (frames[i]) begin
      logic [31:0] carried;
      carried = carried_seq(frames[i], COUNT_SIG_OFF);
      expect_true(copy_of[i] >= 0, $sformatf("%s: frame %0d has length %0d, which no copy has", name, i,
                                             frames[i].len));
      if (copy_of[i] < 0) continue;
      expect_true(carried == expected[i], $sformatf("%s: frame %0d of copy %0d scheduled at %s carries %0d, %0d expected",
                                                    name, i, copy_of[i], time_str(frames[i].sched), carried,
                                                    expected[i]));
    end

    // first step: the count of two is used up, so the numbers run on without a gap
    last_before = -1;
    foreach (frames[i]) if (copy_of[i] == 0 && frames[i].start_word < event_first) last_before = i;
    text = count_after_step(frames, copy_of, 0, event_first, first, count);
    $display("FIGURE %s count of two: last number before the step %0d, after the step%s", name,
             last_before < 0 ? -1 : carried_seq(frames[last_before], COUNT_SIG_OFF), text);
    expect_true(last_before >= 0 && count >= 2,
                $sformatf("%s: %0d first-copy frames sent after the first step, two or more expected", name, count));
    if (last_before >= 0 && count >= 2) begin
      for (int i = 0; i < count; i++) begin
        expect_true(carried_seq(frames[first + i], COUNT_SIG_OFF) == carried_seq(frames[last_before], COUNT_SIG_OFF) + 1 + i,
                    $sformatf("%s: first-copy frame %0d after the step carries %0d, %0d expected", name, i,
                              carried_seq(frames[first + i], COUNT_SIG_OFF),
                              carried_seq(frames[last_before], COUNT_SIG_OFF) + 1 + i));
      end
    end

    // second step: the every-second schedule goes on from phase one, so the next frame skips
    last_before = -1;
    foreach (frames[i]) if (copy_of[i] == 2 && frames[i].start_word < event_second) last_before = i;
    text = count_after_step(frames, copy_of, 2, event_second, first, count);
    $display("FIGURE %s no limit: phase at the step %0d, last number before the step %0d, after the step%s", name,
             last_before < 0 ? -1 : phase_after[last_before],
             last_before < 0 ? -1 : carried_seq(frames[last_before], COUNT_SIG_OFF), text);
    expect_true(last_before >= 0 && phase_after[last_before] == 1,
                $sformatf("%s: the third copy is not at phase one when the second step hits", name));
    expect_true(count >= 2, $sformatf("%s: %0d third-copy frames sent after the second step, two or more expected",
                                      name, count));
    if (last_before >= 0 && count >= 2) begin
      expect_true(carried_seq(frames[first], COUNT_SIG_OFF) == carried_seq(frames[last_before], COUNT_SIG_OFF) + 2 &&
                  carried_seq(frames[first + 1], COUNT_SIG_OFF) == carried_seq(frames[last_before], COUNT_SIG_OFF) + 3,
                  $sformatf("%s: third-copy frames after the step carry%s, %0d and %0d expected", name, text,
                            carried_seq(frames[last_before], COUNT_SIG_OFF) + 2,
                            carried_seq(frames[last_before], COUNT_SIG_OFF) + 3));
    end
    print_step_summary(name);
  endtask

  // a write that must be answered as told; the model takes it only when it was accepted
  task automatic answered_write(int unsigned addr, logic [31:0] data, bit refused, string what);
    logic [1:0] resp;
    host.write(22'(addr), data, resp);
    expect_true(resp == (refused ? 2'b10 : 2'b00), $sformatf("register_unnamed_bits: %s: write %06x = %08x answered %0d, %s expected",
                                                            what, addr, data, resp, refused ? "SLVERR" : "OKAY"));
    if (resp == 2'b00) model.write(22'(addr), data);
  endtask

  task automatic read_back(int unsigned addr, logic [31:0] value, string what);
    logic [31:0] data;
    logic [1:0] resp;
    host.read(22'(addr), data, resp);
    expect_true(resp == 2'b00 && data == value, $sformatf("register_unnamed_bits: %s: %06x reads %08x (response %0d), %08x expected",
                                                          what, addr, data, resp, value));
  endtask

  localparam int UNNAMED_STREAM = 'h9C6;
  localparam int UNNAMED_OTHER = 7;
  localparam int UNNAMED_TEMPLATE = 3;

  // E_STREAM, P_INC_NS, the two mark commands and the two change times, each written with bits
  // set that the register does not name
  task automatic test_register_unnamed_bits();
    mod_cfg_t none[$];
    stream_cfg_t s;
    longint offset[$];
    int stream[$];
    fixed_t base;
    fixed_t change;
    fixed_t swap;
    fixed_t swap_read;
    fixed_t stop_swap;
    stg_time_t t;
    stg_time_t event_time;
    logic [31:0] previous;
    logic [31:0] count;
    logic [31:0] frac;
    logic [31:0] data;
    logic [1:0] resp;
    logic [1:0] state;
    logic [2:0] reason;
    int unsigned entry;
    int unsigned cal;
    longint event_word_at;
    bit found;
    int old_frames;
    int new_frames;
    int wrong;
    stg_frame frames[$];

    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    s = stream_default(UNNAMED_STREAM, 0, 1, 100);
    write_stream_desc(s);
    s = stream_default(UNNAMED_OTHER, 0, 0, 80);
    write_stream_desc(s);
    commit_streams(8_000);
    sb.capture_stream[UNNAMED_STREAM] = 1;

    // E_STREAM names the entry's stream in [11:0]
    base = to_fixed('{sec: 11, ns: 0});
    offset = '{200, 1_700};
    stream = '{UNNAMED_OTHER, UNNAMED_OTHER};
    write_calendar(0, base, 3_000, offset, stream);
    cfg_flush();
    entry = WIN_CAL_BANK_BASE + 1 * CAL_ENTRY_STRIDE + E_STREAM;
    answered_write(entry, 32'h11B8_C9C6, 0, "E_STREAM");
    read_back(entry, 32'(UNNAMED_STREAM), "E_STREAM");
    if (CFG.streams < 4096) begin
      answered_write(entry, 32'hFFFF_F000 | 32'(CFG.streams), 1, "E_STREAM past the streams of the build");
      read_back(entry, 32'(UNNAMED_STREAM), "E_STREAM after a refusal");
    end

    // G_CAL_CHANGE_NS holds the nanoseconds in [29:0]
    cal = WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE;
    change = first_boundary(base, 3_000, word_time(now()) + ns_fixed(9_000)) + ns_fixed(1_234);
    t = from_fixed(change);
    host.write_ok(22'(cal + G_CAL_CHANGE_SEC_HI), 32'(t.sec[47:32]));
    host.write_ok(22'(cal + G_CAL_CHANGE_SEC_HI + 4), t.sec[31:0]);
    answered_write(cal + G_CAL_CHANGE_NS, 32'hC000_0000 | t.ns, 0, "G_CAL_CHANGE_NS");
    answered_write(cal + G_CAL_CHANGE_NS, 32'hC000_0000 | 32'd1_000_000_000, 1, "G_CAL_CHANGE_NS of 10^9");
    answered_write(cal + G_CAL_CHANGE_NS, 32'h3FFF_FFFF, 1, "G_CAL_CHANGE_NS of 2^30 - 1");
    read_back(cal + G_CAL_CHANGE_NS, t.ns, "G_CAL_CHANGE_NS");
    host.write_ok(22'(cal + G_CAL_COMMIT), 32'd1);
    read_status(cal + G_CAL_STATUS, state, reason);
    expect_true(state == CS_PENDING, $sformatf("register_unnamed_bits: calendar commit at %s has state %0d reason %0d",
                                               time_str(change), state, reason));
    if (state == CS_PENDING) begin
      swap = model.cal_commit(0, change);
      for (int i = 0; i < 50; i++) begin
        host.read(22'(WIN_CAL_CTRL_BASE + C_STATE), data, resp);
        if (data[5:4] != 2'd1) break;
      end
      read_swap(0, swap_read);
      $display("FIGURE register_unnamed_bits calendar change %s swap read %s expected %s", time_str(change),
               time_str(swap_read), time_str(swap));
      expect_true(swap_read == swap, $sformatf("register_unnamed_bits: swap instant %s, %s expected from the change time %s",
                                               time_str(swap_read), time_str(swap), time_str(change)));
    end else begin
      // start the port all the same, so that the checks after this one still run
      commit_calendar(0, 12_000, 0, CR_NONE, swap);
    end

    // E_STREAM is locked while the commit is pending
    answered_write(entry, 32'h11B8_C9C6, 1, "E_STREAM while the calendar commit is pending");

    // P_INC_NS holds the nanoseconds in [7:0], and the only value the range allows is 2
    host.read(22'(WIN_PTC_BASE + P_INC_FRAC), frac, resp);
    gm.event_count(previous);
    answered_write(WIN_PTC_BASE + P_INC_NS, 32'hFFFF_FF02, 0, "P_INC_NS");
    gm.read_event(previous, count, event_time);
    gm.event_word(to_fixed(event_time), event_word_at, found);
    expect_true(count == previous + 1 && found,
                $sformatf("register_unnamed_bits: P_INC_NS write gave event count %0d after %0d, latch %s %s", count,
                          previous, time_str(to_fixed(event_time)), found ? "on the time line" : "off the time line"));
    repeat (8) @(posedge clk_core);
    read_back(WIN_PTC_BASE + P_INC_NS, 32'd2, "P_INC_NS");
    read_back(WIN_PTC_BASE + P_INC_FRAC, frac, "P_INC_FRAC after P_INC_NS");
    answered_write(WIN_PTC_BASE + P_INC_NS, 32'hFFFF_FF03, 1, "P_INC_NS of 3");
    answered_write(WIN_PTC_BASE + P_INC_NS, 32'h0000_0001, 1, "P_INC_NS of 1");
    read_back(WIN_PTC_BASE + P_INC_NS, 32'd2, "P_INC_NS after refusals");
    gm.event_count(count);
    expect_true(count == previous + 1, $sformatf("register_unnamed_bits: refused P_INC_NS writes moved the event count to %0d",
                                                 count));

    // the entry named through E_STREAM sends, and every stamp follows the time line
    wait_commit_done(0, "register_unnamed_bits calendar");
    run_until(swap + ns_fixed(15_000));

    // marks name the stream in [11:0] and the template in [8:0]
    s = stream_default(UNNAMED_STREAM, 0, UNNAMED_TEMPLATE, 150);
    s.pay_mode = PAY_PRBS15;
    write_stream_desc(s, 0);
    template_udp(UNNAMED_TEMPLATE, none, 1, 0);
    cfg_flush();
    read_back(WIN_STRM_CTRL_BASE + M_MARK_COUNT, 32'h0, "M_MARK_COUNT before the marks");
    answered_write(WIN_STRM_CTRL_BASE + M_MARK_STREAM, 32'hFFFF_F000 | 32'(UNNAMED_STREAM), 0, "M_MARK_STREAM");
    answered_write(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE, 32'hFFFF_FE00 | 32'(UNNAMED_TEMPLATE), 0, "M_MARK_TEMPLATE");
    if (CFG.streams < 4096) begin
      answered_write(WIN_STRM_CTRL_BASE + M_MARK_STREAM, 32'hFFFF_F000 | 32'(CFG.streams), 1,
                     "M_MARK_STREAM past the streams of the build");
    end
    if (CFG.templates < 512) begin
      answered_write(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE, 32'hFFFF_FE00 | 32'(CFG.templates), 1,
                     "M_MARK_TEMPLATE past the templates of the build");
    end
    read_back(WIN_STRM_CTRL_BASE + M_MARK_COUNT, 32'h0001_0001, "M_MARK_COUNT after the marks");

    // G_STRM_CHANGE_NS holds the nanoseconds in [29:0]
    change = word_time(now()) + ns_fixed(8_000);
    t = from_fixed(change);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_STRM_CHANGE_SEC_HI), 32'(t.sec[47:32]));
    host.write_ok(22'(WIN_GLOBAL_BASE + G_STRM_CHANGE_SEC_HI + 4), t.sec[31:0]);
    answered_write(WIN_GLOBAL_BASE + G_STRM_CHANGE_NS, 32'hC000_0000 | t.ns, 0, "G_STRM_CHANGE_NS");
    answered_write(WIN_GLOBAL_BASE + G_STRM_CHANGE_NS, 32'hC000_0000 | 32'd1_000_000_000, 1, "G_STRM_CHANGE_NS of 10^9");
    answered_write(WIN_GLOBAL_BASE + G_STRM_CHANGE_NS, 32'h3FFF_FFFF, 1, "G_STRM_CHANGE_NS of 2^30 - 1");
    read_back(WIN_GLOBAL_BASE + G_STRM_CHANGE_NS, t.ns, "G_STRM_CHANGE_NS");
    host.write_ok(22'(WIN_GLOBAL_BASE + G_STRM_COMMIT), 32'd1);
    read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
    expect_true(state == CS_PENDING, $sformatf("register_unnamed_bits: stream commit at %s has state %0d reason %0d",
                                               time_str(change), state, reason));
    if (state == CS_PENDING) model.strm_commit(change);

    // the marks are locked while the commit is pending
    answered_write(WIN_STRM_CTRL_BASE + M_MARK_STREAM, 32'hFFFF_F000 | 32'(UNNAMED_OTHER), 1,
                   "M_MARK_STREAM while the stream commit is pending");
    answered_write(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE, 32'hFFFF_FE00, 1,
                   "M_MARK_TEMPLATE while the stream commit is pending");
    read_back(WIN_STRM_CTRL_BASE + M_MARK_COUNT, 32'h0001_0001, "M_MARK_COUNT while pending");
    run_until(change);
    wait_commit_done(-1, "register_unnamed_bits stream");
    read_back(WIN_STRM_CTRL_BASE + M_MARK_COUNT, 32'h0, "M_MARK_COUNT after done");
    run_until(change + ns_fixed(12_000));

    // stop port 0, with E_STREAM locked again by the pending commit
    stop_calendar(0, stop_swap);
    answered_write(entry, 32'h11B8_C9C6, 1, "E_STREAM while the stop commit is pending");
    run_until(stop_swap + ns_fixed(12_000));
    void'(sb.check_missing(0, stop_swap + ns_fixed(1_000_000)));
    check_received();

    // frames of the marked stream change copy at the change time
    captured_in_order(UNNAMED_STREAM, frames);
    old_frames = 0;
    new_frames = 0;
    wrong = 0;
    foreach (frames[i]) begin
      if (frames[i].sched < change) begin
        old_frames++;
        if (frames[i].len != 100) wrong++;
      end else begin
        new_frames++;
        if (frames[i].len != 150) wrong++;
      end
    end
    $display("FIGURE register_unnamed_bits stream %0x frames of the old copy %0d of the new copy %0d of the wrong length %0d",
             UNNAMED_STREAM, old_frames, new_frames, wrong);
    expect_true(old_frames >= 3 && new_frames >= 3 && wrong == 0,
                $sformatf("register_unnamed_bits: stream %0x sent %0d old-copy and %0d new-copy frames, %0d of the wrong length",
                          UNNAMED_STREAM, old_frames, new_frames, wrong));
  endtask

  // Done comes two words after W reaches T, as the conditions are checked two words behind, and a
  // word each for the compare and the done register. irq follows within one core cycle and three
  // host cycles, which is 13 core cycles, and one more covers the sample.
  localparam longint DONE_CYCLES = 4;
  localparam longint DONE_IRQ_CYCLES = DONE_CYCLES + 14;
  localparam int     DONE_STREAM = 9;
  localparam longint DONE_CYCLE = 3_000;

  bit     done_irq_armed = 0;
  longint done_irq_word = -1;

  always @(posedge clk_core) begin
    if (done_irq_armed && done_irq_word < 0 && irq === 1'b1) done_irq_word = word;
  end

  // first core word whose decided word has a word time at or after t
  function automatic longint decided_word(fixed_t t);
    longint w;
    w = gm.timeline.word_of(t) - LAUNCH_LATENCY - 4;
    while (word_time(gm.timeline.time_of(w + LAUNCH_LATENCY)) < t) w++;
    return w;
  endfunction

  // one commit of a changed descriptor with T a given time ahead, and the time its done shows
  task automatic done_case(int index, longint ahead_ns, fixed_t base);
    string name;
    stream_cfg_t s;
    fixed_t change;
    fixed_t below;
    longint reach;
    longint issued;
    longint answered;
    longint irq_latency;
    longint status_latency;
    logic [31:0] saved_enable;
    logic [31:0] data;
    logic [1:0] resp;
    bit done_seen;
    stg_frame frames[$];

    name = $sformatf("commit_done_time_%0d", index);
    s = stream_default(DONE_STREAM, 0, index % 2, (index % 2 == 0) ? 64 : 200);
    s.pay_mode = (index % 2 == 0) ? PAY_PRBS7 : PAY_PRBS23;
    write_stream_desc(s);
    cfg_flush();

    // only IRQ_STRM_DONE drives irq
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), saved_enable, resp);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), 32'(1 << IRQ_STRM_DONE));
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1 << IRQ_STRM_DONE));
    wait_irq(0, 20, $sformatf("%s: before the commit", name));
    done_irq_word = -1;
    done_irq_armed = 1;

    change = word_time(now()) + ns_fixed(ahead_ns);
    commit_streams_at(change, 0, name);
    below = entry_at_or_after(base, DONE_CYCLE, 100, change) - ns_fixed(DONE_CYCLE);
    reach = decided_word(change);

    // status reads from just before T; a read issued once done is due must show done
    wait_until(change - ns_fixed(300));
    done_seen = 0;
    status_latency = -1;
    while (!done_seen && now() < change + ns_fixed(6_000)) begin
      issued = word;
      host.read(22'(WIN_GLOBAL_BASE + G_STRM_STATUS), data, resp);
      answered = word;
      done_seen = data[1:0] == CS_DONE && !data[8];
      if (answered < reach) begin
        expect_true(!done_seen, $sformatf("%s: G_STRM_STATUS %03x answered at word %0d, before W reached T at word %0d",
                                          name, data, answered, reach));
      end
      if (done_seen) status_latency = answered - reach;
      if (issued >= reach + DONE_CYCLES) begin
        expect_true(done_seen, $sformatf("%s: G_STRM_STATUS %03x read at word %0d, %0d core cycles after W reached T",
                                         name, data, issued, issued - reach));
        if (!done_seen) break;
      end
    end
    while (done_irq_word < 0 && word < reach + 4_000) @(posedge clk_core);
    irq_latency = (done_irq_word < 0) ? -1 : done_irq_word - reach;
    done_irq_armed = 0;
    $display("FIGURE %s T %0d ns ahead, frame below T at %s, irq %0d and status %0d core cycles after W reached T, irq bound %0d",
             name, ahead_ns, time_str(below), irq_latency, status_latency, DONE_IRQ_CYCLES);
    expect_true(irq_latency >= 0 && irq_latency <= DONE_IRQ_CYCLES,
                $sformatf("%s: irq for IRQ_STRM_DONE %s", name, irq_latency < 0 ? "never rose" :
                          $sformatf("rose %0d core cycles after W reached T, bound %0d", irq_latency, DONE_IRQ_CYCLES)));
    if (!done_seen) wait_commit_done(-1, name);
    else expect_irq_bit(IRQ_STRM_DONE, name);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), saved_enable);

    // the frame below T left before T, so the calendar and the port had nothing below T left
    run_until(now() + ns_fixed(1_000));
    captured_in_order(DONE_STREAM, frames);
    foreach (frames[i]) begin
      if (frames[i].sched != below) continue;
      expect_true(frames[i].start_word < reach, $sformatf("%s: the frame at %s below T started at word %0d, W reached T at %0d",
                                                          name, time_str(below), frames[i].start_word, reach));
    end
  endtask

  // one port, one entry at offset 100 of a 3,000 ns cycle, and three stream commits with T from
  // 5.0 to 7.4 us ahead
  task automatic test_commit_done_time();
    longint offset[$];
    int stream[$];
    fixed_t swap;
    fixed_t base;
    stream_cfg_t s;
    watchdog_words = 1_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    s = stream_default(DONE_STREAM, 0, 1, 100);
    write_stream_desc(s);
    offset = '{100};
    stream = '{DONE_STREAM};
    write_calendar(0, base, DONE_CYCLE, offset, stream);
    sb.capture_stream[DONE_STREAM] = 1;
    start_traffic(1, swap);
    run_until(swap + ns_fixed(7_000));
    done_case(0, 5_000, base);
    run_until(now() + ns_fixed(1_700));
    done_case(1, 6_200, base);
    run_until(now() + ns_fixed(2_300));
    done_case(2, 7_400, base);
    rest_ports(1);
  endtask

  // Nine entries at the same offsets of a 2,289 ns cycle on every port keep 4 to 17 frames staged a
  // port, with longer frames on the higher ports. Each round is a backward step of several cycles,
  // then, once every port has restarted, a forward step of six cycles. The forward step is aimed a
  // few nanoseconds past the start of the frames of entry 0 or 1 on all four ports, which is also
  // where the lookahead emits entries 7 and 8 of the next cycle, so old work of every port is
  // still being built and the launch marks of those starts are being recorded when the rewinds of
  // the four ports queue up. The aim moves by 4 ns from round to round, and the host's write
  // latency is taken from the step before.
  localparam longint TWO_STEP_CYCLE = 2_289;
  localparam int     TWO_STEP_ENTRIES = 9;
  localparam int     TWO_STEP_ROUNDS = 10;

  task automatic test_two_step_four_ports();
    longint offset[$];
    int stream[$];
    int streams[$];
    fixed_t swap;
    fixed_t base;
    fixed_t fire_at;
    fixed_t event_old;
    fixed_t entry;
    fixed_t latency;
    longint aim_ns;
    longint seen_ns;
    int k;
    watchdog_words = 2_000_000;
    sb.strict_on_time = 1;
    boot();
    step_templates();
    base = to_fixed('{sec: 11, ns: 0});
    for (int j = 0; j < TWO_STEP_ENTRIES; j++) offset.push_back(100 + 243 * j);
    for (int p = 0; p < PORTS; p++) begin
      streams.delete();
      stream.delete();
      visible_streams(p, p * 32, TWO_STEP_ENTRIES, 0, (p % 2 == 0) ? 2 : 1, 520 + 30 * p, 0, streams);
      for (int j = 0; j < TWO_STEP_ENTRIES; j++) stream.push_back(streams[j]);
      write_calendar(p, base, TWO_STEP_CYCLE, offset, stream);
    end
    start_traffic(PORTS, swap);
    run_until(swap + ns_fixed(12_000));
    for (int round = 0; round < TWO_STEP_ROUNDS; round++) begin
      step_checked_at($sformatf("two_step_four_ports_back_%0d", round), -(3 * TWO_STEP_CYCLE + 411 + 97 * round),
                      base, TWO_STEP_CYCLE, 3_000, 131 + 557 * round, fire_at, event_old);
      if (round == 0) latency = event_old - fire_at;
      run_until(now() + ns_fixed(1_000));

      k = round % 2;
      aim_ns = 4 * round - 8;
      entry = first_boundary(base, TWO_STEP_CYCLE, word_time(now()) + ns_fixed(11_000)) + ns_fixed(offset[k]);
      step_checked_at($sformatf("two_step_four_ports_forward_%0d", round), 6 * TWO_STEP_CYCLE,
                      after(entry, aim_ns) - latency, 0, 0, 0, fire_at, event_old);
      latency = event_old - fire_at;
      seen_ns = (event_old >= entry) ? longint'((event_old - entry) >> 32) : -longint'((entry - event_old) >> 32);
      $display("FIGURE two_step_four_ports round %0d forward step aimed %0d ns past entry %0d, event %0d ns past it",
               round, aim_ns, k, seen_ns);
      run_until(now() + ns_fixed(3_000));
    end
    finish_ports("two_step_four_ports", PORTS, 15_000);
    check_counters(PORTS, 1);
  endtask
