  // capture replay: frames of replay ports go to the replay reference, background frames to the
  // scoreboard
  typedef struct {
    longint unsigned base;
    longint unsigned size;
    fixed_t          start;
    int unsigned     loops;
    longint unsigned period_ns;
  } rp_setup_t;

  typedef byte unsigned rp_bytes_t[$];

  // counters S_RP_FRAMES, S_RP_BYTES, S_RP_LATE, S_RP_FLUSHED, S_FRAMES, S_BYTES, S_LATE, S_FLUSHED
  localparam int RP_COUNTERS = 8;
  localparam int unsigned RP_COUNTER_OFFSET[RP_COUNTERS] = '{S_RP_FRAMES, S_RP_BYTES, S_RP_LATE, S_RP_FLUSHED, S_FRAMES,
                                                             S_BYTES, S_LATE, S_FLUSHED};

  stg_replay_ref_pkg::stg_replay_ref rp_ref[PORTS];
  rp_bytes_t rp_image[PORTS];
  rp_setup_t rp_setups[PORTS];

  int     rp_frames[PORTS];
  int     rp_late[PORTS];
  int     rp_late_unforced[PORTS];
  int     rp_exact[PORTS];
  bit     rp_allow_late[PORTS];
  longint rp_be_frames[PORTS];
  longint rp_be_bytes[PORTS];
  longint rp_be_starts[PORTS][$];
  longint rp_first_beat[PORTS];
  longint rp_last_start[PORTS];
  longint rp_first_start[PORTS];
  longint rp_base_count[PORTS][RP_COUNTERS];
  longint rp_base_be_frames[PORTS];
  longint rp_base_be_bytes[PORTS];
  longint rp_base_be_flushed_low[PORTS];
  longint rp_base_be_flushed_high[PORTS];

  // wire state of each port, for the word in which a late frame may leave
  longint rp_wire_start[PORTS];
  int     rp_wire_len[PORTS];
  bit     rp_wire_be[PORTS];
  int     rp_wire_deficit[PORTS];

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      rp_divert[p] = 0;
      rp_wire_start[p] = -1;
      rp_first_beat[p] = -1;
    end
  end

  always @(posedge clk_core) begin
    if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && int'(m_axi_rid) < PORTS && rp_first_beat[m_axi_rid] < 0) begin
      rp_first_beat[m_axi_rid] <= word;
    end
  end

  function automatic void rp_models();
    mem.clear_counters();
    for (int p = 0; p < PORTS; p++) begin
      rp_ref[p] = new(p, sb.timeline[p]);
      rp_frames[p] = 0;
      rp_late[p] = 0;
      rp_late_unforced[p] = 0;
      rp_exact[p] = 0;
      rp_allow_late[p] = 0;
      rp_be_frames[p] = 0;
      rp_be_bytes[p] = 0;
      rp_first_start[p] = -1;
      rp_last_start[p] = -1;
      rp_be_starts[p].delete();
    end
  endfunction

  function automatic void rp_wire_reset();
    for (int p = 0; p < PORTS; p++) begin
      rp_wire_start[p] = -1;
      rp_wire_deficit[p] = 0;
      rp_records[p].delete();
      rp_free_word[p].delete();
    end
  endfunction

  function automatic void rp_route(int p, stg_rx_record r);
    longint free_word;
    int offset;
    int stream;
    bit be;
    be = 0;
    if (rp_divert[p] && r.data.size() >= 60) be = sb.find_be_signature(p, r.data, r.data.size() - 4, offset, stream);

    // the scoreboard sees no replay frame, so the windows it would measure between frames are not the port's
    if (rp_divert[p]) sb.window_blind[p] = 1;

    // gap rule of the wire timing, from the frame before on the same port
    free_word = r.start_word;
    if (rp_wire_start[p] >= 0) begin
      int gap;
      int allowed;
      allowed = stg_scoreboard::min_gap(rp_wire_len[p], rp_wire_deficit[p], rp_wire_be[p]);
      free_word = rp_wire_start[p] + (8 + rp_wire_len[p] + allowed) / 8;
      gap = int'(r.start_word * 8 - (rp_wire_start[p] * 8 + 8 + rp_wire_len[p]));
      rp_wire_deficit[p] = rp_wire_deficit[p] + 12 - gap;
      if (rp_wire_deficit[p] < 0) rp_wire_deficit[p] = 0;
    end
    rp_wire_start[p] = r.start_word;
    rp_wire_len[p] = r.data.size();
    rp_wire_be[p] = be;

    if (rp_divert[p] && be) begin
      rp_be_starts[p].push_back(r.start_word);
      rp_be_frames[p]++;
      rp_be_bytes[p] += r.data.size();
    end
    if (rp_divert[p] && !be) begin
      rp_records[p].push_back(r);
      rp_free_word[p].push_back(free_word);
    end else begin
      rx_records[p].push_back(r);
    end
  endfunction

  // one replay frame: bytes, word, stamp and order by the reference, and a late frame only where the
  // wire was busy
  function automatic void rp_check_frame(int p, stg_rx_record r, longint free_word);
    longint late_before;
    late_before = rp_ref[p].late;
    rp_ref[p].check_frame(r.data, r.start_word);
    rp_frames[p]++;
    if (rp_first_start[p] < 0) rp_first_start[p] = r.start_word;
    rp_last_start[p] = r.start_word;
    if (rp_ref[p].late != late_before) begin
      rp_late[p]++;
      if (r.start_word != free_word) begin
        rp_late_unforced[p]++;
        if (!rp_allow_late[p]) begin
          expect_true(0, $sformatf("port %0d: replay frame late in word %0d, wire free from word %0d", p, r.start_word,
                                   free_word));
        end
      end
    end else begin
      rp_exact[p]++;
    end
    if (r.data.size() > 4) sb.write_pcap(p, from_fixed(word_time(sb.timeline[p].time_of(r.start_word))), r.data,
                                         r.data.size() - 4);
  endfunction

  function automatic void rp_collect();
    for (int p = 0; p < PORTS; p++) begin
      while (rp_records[p].size() != 0) rp_check_frame(p, rp_records[p].pop_front(), rp_free_word[p].pop_front());
    end
    if (checking) check_received();
  endfunction

  task automatic rp_run_until(fixed_t t);
    while (now() < t) begin
      repeat (256) @(posedge clk_core);
      rp_collect();
    end
  endtask

  task automatic rp_run_ns(longint ns);
    rp_run_until(now() + ns_fixed(ns));
  endtask

  function automatic int unsigned rp_reg(int port, int unsigned offset);
    return WIN_REPLAY_BASE + port * REPLAY_PORT_STRIDE + offset;
  endfunction

  // registers
  task automatic rp_write(int port, int unsigned offset, logic [31:0] data, bit expect_error = 0);
    host.write_ok(22'(rp_reg(port, offset)), data, expect_error);
  endtask

  task automatic rp_read(int port, int unsigned offset, output logic [31:0] data);
    logic [1:0] resp;
    host.read(22'(rp_reg(port, offset)), data, resp);
    expect_true(resp == 2'b00, $sformatf("port %0d replay register 0x%02x answered %0d", port, offset, resp));
  endtask

  task automatic rp_program(int port, rp_setup_t s, bit expect_error = 0);
    stg_time_t t;
    t = from_fixed(s.start);
    rp_write(port, RP_BASE_LO, s.base[31:0], expect_error);
    rp_write(port, RP_BASE_HI, 32'(s.base[47:32]), expect_error);
    rp_write(port, RP_SIZE, 32'(s.size), expect_error);
    rp_write(port, RP_START_SEC_HI, 32'(t.sec[47:32]), expect_error);
    rp_write(port, RP_START_SEC_LO, t.sec[31:0], expect_error);
    rp_write(port, RP_START_NS, t.ns, expect_error);
    rp_write(port, RP_LOOPS, s.loops, expect_error);
    rp_write(port, RP_PERIOD_SEC, 32'(s.period_ns / 1_000_000_000), expect_error);
    rp_write(port, RP_PERIOD_NS, 32'(s.period_ns % 1_000_000_000), expect_error);
  endtask

  task automatic rp_state(int port, output logic [2:0] state);
    logic [31:0] data;
    rp_read(port, RP_STATE, data);
    state = data[2:0];
  endtask

  // counters and interrupt bits before an arm, so that the end of this replay is checked alone
  task automatic rp_baseline(int port);
    for (int c = 0; c < RP_COUNTERS; c++) port_counter(port, RP_COUNTER_OFFSET[c], rp_base_count[port][c]);
    rp_base_be_frames[port] = rp_be_frames[port];
    rp_base_be_bytes[port] = rp_be_bytes[port];
    sb.be_port_flush_range(port, word, rp_base_be_flushed_low[port], rp_base_be_flushed_high[port]);
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'((1 << (IRQ_RP_DONE + port)) | (1 << (IRQ_RP_STOPPED + port)) |
                                                           (1 << (IRQ_RP_ERROR + port))));
  endtask

  // an arm, accepted or refused with the reason given; the state must not change on a refusal
  task automatic rp_arm(int port, logic [2:0] reason = RPR_NONE);
    logic [1:0] resp;
    logic [31:0] data;
    logic [2:0] state_before;
    state_before = RPS_IDLE;
    if (reason != RPR_NONE) rp_state(port, state_before);
    host.write(22'(rp_reg(port, RP_CTRL)), 32'(1 << RP_CTRL_ARM), resp);
    if (reason == RPR_NONE) begin
      expect_true(resp == 2'b00, $sformatf("port %0d arm answered %0d", port, resp));
      rp_read(port, RP_STATE, data);
      expect_true(data[2:0] != RPS_IDLE, $sformatf("port %0d replay idle after an accepted arm", port));
      return;
    end
    expect_true(resp == 2'b10, $sformatf("port %0d arm answered %0d, refusal %0d expected", port, resp, reason));
    rp_read(port, RP_REFUSAL, data);
    expect_true(data[2:0] == reason, $sformatf("port %0d arm refused for %0d, %0d expected", port, data[2:0], reason));
    rp_read(port, RP_STATE, data);
    expect_true(data[2:0] == state_before, $sformatf("port %0d replay state %0d after a refused arm, %0d before", port,
                                                     data[2:0], state_before));
  endtask

  // load, program, tell the reference and arm
  task automatic rp_start(int port, stg_capture_pkg::stg_capture cap, rp_setup_t s);
    rp_prepare(port, cap, s);
    rp_arm_at(port, s.start);
  endtask

  // everything but the start time and the arm, which a test can then give several ports at once
  task automatic rp_prepare(int port, stg_capture_pkg::stg_capture cap, rp_setup_t s);
    rp_baseline(port);
    s.start -= s.start % NS_ONE;
    cap.image(rp_image[port]);
    mem.write_bytes(s.base, rp_image[port]);
    rp_program(port, s);
    rp_setups[port] = s;
    rp_divert[port] = 1;
  endtask

  task automatic rp_arm_at(int port, fixed_t start);
    stg_time_t t;
    rp_setup_t s;
    s = rp_setups[port];
    start -= start % NS_ONE;
    if (start != s.start) begin
      t = from_fixed(start);
      rp_write(port, RP_START_SEC_HI, 32'(t.sec[47:32]));
      rp_write(port, RP_START_SEC_LO, t.sec[31:0]);
      rp_write(port, RP_START_NS, t.ns);
      s.start = start;
    end
    rp_ref[port].arm(rp_image[port], s.base, s.start, longint'(s.loops), longint'(s.period_ns), s.size);
    rp_first_beat[port] = -1;
    rp_arm(port);
  endtask

  task automatic rp_stop(int port);
    longint issued;
    issued = word;
    rp_write(port, RP_CTRL, 32'(1 << RP_CTRL_STOP));
    rp_ref[port].stop(issued, word);
  endtask

  // a step of the clock under replay
  task automatic rp_step(longint offset_ns);
    longint event_at;
    gm.step(offset_ns, event_at);
    expect_true(event_at >= 0, "replay step: event not found on the time line");
    $display("tb: replay step of %0d ns at word %0d", offset_ns, event_at);
    for (int p = 0; p < PORTS; p++) if (rp_divert[p] && event_at >= 0) rp_ref[p].step(event_at);
  endtask

  // the magnitude first, then the command at a set time
  task automatic rp_step_at(longint offset_ns, fixed_t fire_at, output longint event_at);
    logic [31:0] previous;
    gm.step_magnitude(offset_ns);
    gm.event_count(previous);
    rp_run_until(fire_at - ns_fixed(1_000));
    while (now() < fire_at) @(posedge clk_core);
    gm.step_command(offset_ns < 0);
    gm.locate_step(previous, offset_ns, event_at);
    expect_true(event_at >= 0, "replay step: event not found on the time line");
    $display("tb: replay step of %0d ns at word %0d, %0d words after the set time", offset_ns, event_at,
             event_at - gm.timeline.word_of(fire_at));
    for (int p = 0; p < PORTS; p++) if (rp_divert[p] && event_at >= 0) rp_ref[p].step(event_at);
  endtask

  // the event word of the latest set or step, for steps taken by the generator's own routine
  function automatic longint rp_latest_event(int p);
    return sb.timeline[p].seg_word[sb.timeline[p].seg_word.size() - 1];
  endfunction

  // wait for an end state, then for the counters to settle
  task automatic rp_wait_end(int port, longint limit_ns, output logic [2:0] state);
    fixed_t limit;
    limit = now() + ns_fixed(limit_ns);
    rp_state(port, state);
    while ((state < RPS_DONE) && now() < limit) begin
      rp_run_ns(2_000);
      rp_state(port, state);
    end
    expect_true(state >= RPS_DONE, $sformatf("port %0d replay still in state %0d after %0d ns", port, state, limit_ns));

    // the last frame may have just started, and a 9,600-byte frame takes 1,203 words
    repeat ((LEN_OVERSIZE + 20) / 8 + STAT_DELAY_WORDS + 64) @(posedge clk_core);
    rp_collect();
  endtask

  // registers and counters of an ended replay against the reference, and the interrupt bit
  task automatic rp_end_check(int p, bit port_alone = 1);
    logic [31:0] state;
    logic [31:0] loops_done;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] irq_status;
    logic [1:0] resp;
    longint frames;
    longint bytes;
    longint late;
    longint flushed;
    longint value;
    int irq_bit;
    rp_collect();
    rp_read(p, RP_STATE, state);
    rp_read(p, RP_LOOPS_DONE, loops_done);
    rp_read(p, RP_ERR_ADDR_LO, low);
    rp_read(p, RP_ERR_ADDR_HI, high);
    port_counter(p, S_RP_FRAMES, frames);
    port_counter(p, S_RP_BYTES, bytes);
    port_counter(p, S_RP_LATE, late);
    port_counter(p, S_RP_FLUSHED, flushed);
    frames -= rp_base_count[p][0];
    bytes -= rp_base_count[p][1];
    late -= rp_base_count[p][2];
    flushed -= rp_base_count[p][3];
    rp_ref[p].check_end(int'(state[2:0]), longint'(loops_done), {high[15:0], low}, frames, bytes, late, flushed);
    $display("tb: port %0d replay ended in state %0d, loops %0d, frames %0d, late %0d, flushed %0d", p, state[2:0],
             loops_done, frames, late, flushed);

    // the port counters count replay frames like calendar frames
    if (port_alone) begin
      longint be_frames;
      longint be_bytes;
      be_frames = rp_be_frames[p] - rp_base_be_frames[p];
      be_bytes = rp_be_bytes[p] - rp_base_be_bytes[p];
      port_counter(p, S_LATE, value);
      expect_true(value - rp_base_count[p][6] == late, $sformatf("port %0d S_LATE rose by %0d, S_RP_LATE by %0d", p,
                                                                 value - rp_base_count[p][6], late));
      // background frames flushed at the head of their buffer count in S_FLUSHED too
      begin
        longint least;
        longint most;
        sb.be_port_flush_range(p, word, least, most);
        least -= rp_base_be_flushed_high[p];
        most -= rp_base_be_flushed_low[p];
        port_counter(p, S_FLUSHED, value);
        expect_true(value - rp_base_count[p][7] - flushed >= least && value - rp_base_count[p][7] - flushed <= most,
                    $sformatf("port %0d S_FLUSHED rose by %0d, S_RP_FLUSHED by %0d, background frames by %0d to %0d",
                              p, value - rp_base_count[p][7], flushed, least, most));
      end
      port_counter(p, S_FRAMES, value);
      expect_true(value - rp_base_count[p][4] == frames + be_frames,
                  $sformatf("port %0d S_FRAMES rose by %0d, %0d replay and %0d background frames", p,
                            value - rp_base_count[p][4], frames, be_frames));
      port_counter(p, S_BYTES, value);
      expect_true(value - rp_base_count[p][5] == bytes + be_bytes,
                  $sformatf("port %0d S_BYTES rose by %0d, %0d replay and %0d background bytes", p,
                            value - rp_base_count[p][5], bytes, be_bytes));
    end

    case (state[2:0])
      RPS_DONE: irq_bit = IRQ_RP_DONE + p;
      RPS_STOPPED: irq_bit = IRQ_RP_STOPPED + p;
      default: irq_bit = IRQ_RP_ERROR + p;
    endcase
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), irq_status, resp);
    expect_true(irq_status[irq_bit], $sformatf("port %0d replay ended in state %0d without G_IRQ_STATUS bit %0d (%08x)",
                                               p, state[2:0], irq_bit, irq_status));
    for (int b = IRQ_RP_DONE; b < IRQ_RP_ERROR + 4; b++) begin
      if ((b - IRQ_RP_DONE) % 4 != p || b == irq_bit) continue;
      expect_true(!irq_status[b], $sformatf("port %0d replay ended in state %0d with G_IRQ_STATUS bit %0d also set", p,
                                            state[2:0], b));
    end
  endtask

  task automatic rp_finish(int p, longint limit_ns, bit port_alone = 1);
    logic [2:0] state;
    rp_wait_end(p, limit_ns, state);
    rp_end_check(p, port_alone);
  endtask

  // timestamp fifo entries, each checked by the reference of its port
  task automatic rp_check_timestamps(int expected_total = -1);
    logic [31:0] data;
    logic [31:0] t_id;
    logic [31:0] t_seq;
    logic [1:0] resp;
    stg_time_t launch;
    int held;
    host.read(22'(WIN_TS_BASE + T_STATUS), data, resp);
    held = int'(data[9:0]);
    if (expected_total >= 0) expect_true(held == expected_total, $sformatf("timestamp fifo holds %0d entries, %0d expected",
                                                                           held, expected_total));
    for (int i = 0; i < held; i++) begin
      host.read(22'(WIN_TS_BASE + T_ID), t_id, resp);
      host.read(22'(WIN_TS_BASE + T_SEQ), t_seq, resp);
      host.read(22'(WIN_TS_BASE + T_SEC_HI), data, resp);
      launch.sec[47:32] = data[15:0];
      host.read(22'(WIN_TS_BASE + T_SEC_LO), data, resp);
      launch.sec[31:0] = data;
      host.read(22'(WIN_TS_BASE + T_NS), data, resp);
      launch.ns = data;
      host.write_ok(22'(WIN_TS_BASE + T_POP), 32'd1);
      if (!t_id[30]) begin
        expect_true(0, $sformatf("timestamp entry %08x %08x without the replay bit", t_id, t_seq));
        continue;
      end
      rp_ref[t_id[17:16] % PORTS].check_ts(t_id, t_seq, launch);
    end
  endtask

  function automatic int rp_ts_expected();
    rp_ts_expected = 0;
    for (int p = 0; p < PORTS; p++) rp_ts_expected += rp_ref[p].ts_expected.size();
  endfunction

  function automatic rp_setup_t rp_setup(longint unsigned base, stg_capture_pkg::stg_capture cap, fixed_t start,
                                         int unsigned loops, longint unsigned period_ns);
    rp_setup_t s;
    s.base = base;
    s.size = cap.size();
    s.start = start;
    s.loops = loops;
    s.period_ns = period_ns;
    return s;
  endfunction

  // A start on the 64 ns grid of the time line (25 words), so that the capture writer's line-rate
  // times fall inside their words.
  function automatic fixed_t rp_grid_start(longint ahead_ns);
    longint w;
    w = word + ahead_ns * 100 / 256;
    for (int i = 0; i < 25; i++) begin
      fixed_t t;
      fixed_t frac;
      t = gm.timeline.time_of(w + i);
      frac = t % NS_ONE;
      if (frac < (NS_ONE >> 4) || frac > NS_ONE - (NS_ONE >> 4)) return ((t + (NS_ONE >> 1)) / NS_ONE) * NS_ONE;
    end
    expect_true(0, "no word on the 64 ns grid of the time line");
    return gm.timeline.time_of(w);
  endfunction

  function automatic fixed_t rp_start_after(longint ahead_ns);
    fixed_t t;
    t = after(now(), ahead_ns);
    return t - (t % NS_ONE);
  endfunction

  // layer 2 frame with the signature placeholder right after the type field
  function automatic stg_capture_pkg::stg_record_t rp_record_l2(int len, longint rel_ns, int stream, int seq,
                                                                logic [31:0] tag, bit sig = 1, bit ts = 0,
                                                                bit bad_fcs = 0);
    stg_capture_pkg::stg_record_t r;
    r.sec = int'(rel_ns / 1_000_000_000);
    r.ns = int'(rel_ns % 1_000_000_000);
    r.len = len;
    r.bad_fcs = bad_fcs;
    r.ts = ts;
    r.sig = sig;
    r.sig_off = 14;
    r.tag = tag;
    r.spare_flags = 8'h00;
    r.pad_fill = 8'hA7;
    r.frame = '{8'h02, 8'h00, 8'h5E, 8'h30, 8'h00, 8'(stream), 8'h02, 8'h00, 8'h5E, 8'h40, 8'h00, 8'(seq), 8'h88, 8'hB5};
    r.frame.push_back(ts ? 8'h20 : 8'h00);
    r.frame.push_back(8'(SIG_MAGIC));
    r.frame.push_back(8'(stream >> 8));
    r.frame.push_back(8'(stream));
    for (int b = 3; b >= 0; b--) r.frame.push_back(8'(seq >> (8 * b)));
    repeat (12) r.frame.push_back(8'h00);
    while (r.frame.size() < len - 4) r.frame.push_back(8'(r.frame.size() * 7 + seq * 13 + 1));
    return r;
  endfunction

  // records spaced evenly, udp with the signature at the payload start
  function automatic stg_capture_pkg::stg_capture rp_capture_spaced(int count, int len, longint spacing_ns,
                                                                    longint first_ns, int unsigned seed_value,
                                                                    bit ts = 0);
    stg_capture_pkg::stg_capture cap;
    cap = new();
    cap.seed(seed_value);
    for (int i = 0; i < count; i++) begin
      longint t;
      t = first_ns + longint'(i) * spacing_ns;
      cap.add(cap.make_udp(len, stg_capture_pkg::UDP_PAYLOAD_OFF, int'(t / 1_000_000_000), int'(t % 1_000_000_000), ts,
                           0, 32'hC0DE_0000 + i, 100 + i % 8));
    end
    return cap;
  endfunction

  // the protocol checks of the memory model and the reference's mismatches count as failures
  function automatic void rp_account();
    for (int p = 0; p < PORTS; p++) if (rp_ref[p] != null) failures += rp_ref[p].errors;
    if (!mem.expect_violations) foreach (mem.violations[i]) failures += mem.violations[i];
  endfunction

  function automatic void rp_memory_figure(string name);
    $display("FIGURE %s_memory bursts %0d beats %0d max_outstanding %0d interleaved_beats %0d reordered_bursts %0d", name,
             mem.bursts, mem.beats, mem.max_outstanding, mem.interleaved_beats, mem.reordered_bursts);
  endfunction

  // background stream on a replay port, under a token bucket
  task automatic rp_background(int p, int stream, int len_min, int len_max, int rate, int depth);
    write_stream_desc(be_stream_cfg(stream, p, 0, len_min, len_max));
    commit_streams(8_000);
    enable_slot(p, 0, stream, 0, rate, depth, 0, 0, len_max);
  endtask


  // a loop of three 64-byte records takes 240 bytes, so loop 1 starts a new buffer row behind bytes
  // that look like a header
  task automatic test_rp_review4();
    stg_capture_pkg::stg_capture cap;
    stg_capture_pkg::stg_capture mixed;
    byte unsigned stray[$];
    int lengths[5] = '{60, 61, 75, 76, 93};
    boot();
    rp_models();
    mem.set_latency(60, 30);
    cap = new();
    for (int i = 0; i < 3; i++) cap.add(rp_record_l2(64, 300 + 250 * i, 910, i, 32'(i)));
    expect_true(cap.size() == 240, $sformatf("capture of three 64-byte records takes %0d bytes", cap.size()));
    stray = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h32, 8'h00, 8'h00, 8'h00, 8'd64, 8'h00, 8'h00, 8'h00, 8'hEF, 8'hBE, 8'hAD,
              8'hDE};
    mem.write_bytes(64'h1_0000 + 240, stray);
    rp_start(0, cap, rp_setup(64'h1_0000, cap, rp_start_after(20_000), 2, 2_000));

    // odd lengths, so no loop ends on a row
    mixed = new();
    foreach (lengths[i]) mixed.add(rp_record_l2(lengths[i], 200 + 400 * i, 911, i, 32'(i)));
    mem.write_bytes(64'h2_0000 + mixed.size(), stray);
    rp_start(1, mixed, rp_setup(64'h2_0000, mixed, rp_start_after(20_000), 3, 2_400));

    rp_finish(0, 40_000);
    rp_finish(1, 40_000);
    expect_true(rp_frames[0] == 6 && rp_frames[1] == 15, $sformatf("%0d and %0d replay frames, 6 and 15 expected",
                                                                    rp_frames[0], rp_frames[1]));
  endtask

  // 9,600-byte records back to back with 4 us read latency: two records do not fit in 16 KB
  task automatic test_rp_review3();
    stg_capture_pkg::stg_capture cap;
    int count;
    count = $test$plusargs("long") ? 200 : 24;
    watchdog_words = 200_000 + longint'(count) * 1_300;
    boot();
    rp_models();
    mem.set_latency(1_563, 0);
    cap = new();
    cap.line_rate(count, 9_600, 0, 3, 0, stg_capture_pkg::UDP_PAYLOAD_OFF);
    rp_start(0, cap, rp_setup(64'h40_0000, cap, rp_grid_start(25_000), 1, 0));
    rp_finish(0, 40_000 + longint'(count) * 3_100);
    $display("FIGURE rp_review3 port 0 frames %0d late %0d exact %0d read_latency_ns 4000", rp_frames[0], rp_late[0],
             rp_exact[0]);
    rp_memory_figure("rp_review3");
    expect_true(rp_frames[0] == count && rp_late[0] == 0, $sformatf("%0d of %0d frames sent, %0d late", rp_frames[0],
                                                                  count, rp_late[0]));
  endtask

  // An armed replay (port 0) keeps its start across steps, and a sparse capture whose next record lies
  // beyond R at both steps (port 3) keeps its times. Port 2's next record is due just past the
  // lookahead at the +200 ns step, so it falls below R and port 2 moves by R - (L + r), and the +10 us
  // step, whose R lies before port 2's next record, keeps that move. The +10 us step leaves port 1's
  // next records behind R, so they move. Then armed replays that have emitted nothing meet two more
  // steps: a +10 us step moves a first record due 6 us ahead to R and leaves one due 24 us ahead at
  // its S, and a -5 us step leaves a first record due 6 us ahead at its S.
  task automatic test_rp_review1();
    stg_capture_pkg::stg_capture armed;
    stg_capture_pkg::stg_capture dense;
    stg_capture_pkg::stg_capture sparse;
    stg_capture_pkg::stg_capture far;
    stg_capture_pkg::stg_capture near_cap;
    stg_capture_pkg::stg_capture beyond_cap;
    stg_capture_pkg::stg_capture back_cap;
    fixed_t t0;
    fixed_t fire_first;
    fixed_t fire_second;
    fixed_t fire_ahead;
    fixed_t fire_back;
    fixed_t near_start;
    fixed_t beyond_start;
    fixed_t back_start;
    fixed_t r_lo;
    fixed_t r_hi;
    fixed_t first_time;
    fixed_t last_time;
    longint event_at;
    longint moved_lo;
    longint moved_hi;
    longint first_word;
    longint spacing_ns;
    int frames_before[PORTS];
    int late_before[PORTS];
    logic [2:0] state;
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(100, 50);
    t0 = rp_start_after(0);
    fire_first = t0 + ns_fixed(45_000);
    fire_second = t0 + ns_fixed(57_000);
    armed = rp_capture_spaced(6, 128, 3_000, 0, 1);
    dense = rp_capture_spaced(60, 128, 1_000, 0, 2);
    sparse = rp_capture_spaced(4, 128, 25_000, 0, 3);
    far = rp_capture_spaced(4, 128, 25_000, 0, 4);
    rp_start(0, armed, rp_setup(64'h1_0000, armed, t0 + ns_fixed(85_000), 1, 1_000_000));
    rp_start(1, dense, rp_setup(64'h2_0000, dense, t0 + ns_fixed(25_000), 1, 1_000_000));

    // the event comes about 80 ns after the command, and port 2's record 1 is due 4,100 ns after it
    rp_start(2, sparse, rp_setup(64'h3_0000, sparse, fire_first + ns_fixed(80 + 4_100) - ns_fixed(25_000), 1,
                                 1_000_000));
    rp_start(3, far, rp_setup(64'h4_0000, far, t0 + ns_fixed(30_000), 1, 1_000_000));
    rp_step_at(200, fire_first, event_at);
    expect_true(rp_first_beat[0] >= 0 && rp_first_beat[0] < event_at, "port 0: nothing fetched before the step");

    // the move of port 2 as its record 1 shows it, which its later records must keep, because the
    // second step widens the reference's window to the longest step sequence
    rp_run_until(fire_second - ns_fixed(2_000));
    expect_true(rp_ref[2].next_position == 2, $sformatf("port 2 sent %0d records before the second step, 2 expected",
                                                        rp_ref[2].next_position));
    moved_lo = rp_ref[2].shift_lo;
    moved_hi = rp_ref[2].shift_hi;
    rp_step_at(10_000, fire_second, event_at);
    for (int p = 0; p < 4; p++) rp_finish(p, 150_000);
    $display("FIGURE rp_review1 shift_ns port 0 %0d to %0d, port 1 %0d to %0d, port 2 %0d to %0d, port 3 %0d to %0d",
             rp_ref[0].shift_lo, rp_ref[0].shift_hi, rp_ref[1].shift_lo, rp_ref[1].shift_hi, rp_ref[2].shift_lo,
             rp_ref[2].shift_hi, rp_ref[3].shift_lo, rp_ref[3].shift_hi);
    expect_true(rp_ref[0].shift_hi == 0 && rp_ref[3].shift_hi == 0, "an armed or sparse replay moved at a step");
    expect_true(rp_ref[1].shift_lo > 0 && rp_ref[2].shift_lo > 0, "a replay behind R did not move at a step");
    expect_true(rp_ref[2].shift_lo <= moved_hi && rp_ref[2].shift_hi >= moved_lo,
                $sformatf("port 2 moved by %0d to %0d ns at the first step and by %0d to %0d ns in all", moved_lo,
                          moved_hi, rp_ref[2].shift_lo, rp_ref[2].shift_hi));

    // armed replays at a +10 us step
    near_cap = rp_capture_spaced(3, 128, 1_000, 0, 5);
    beyond_cap = rp_capture_spaced(3, 128, 1_000, 0, 6);
    back_cap = rp_capture_spaced(3, 128, 1_000, 0, 7);
    fire_ahead = rp_start_after(30_000);
    near_start = fire_ahead + ns_fixed(6_000);
    beyond_start = fire_ahead + ns_fixed(24_000);
    for (int p = 0; p < PORTS; p++) begin
      frames_before[p] = rp_frames[p];
      late_before[p] = rp_late[p];
      rp_first_start[p] = -1;
      rp_last_start[p] = -1;
    end
    rp_start(0, near_cap, rp_setup(64'h5_0000, near_cap, near_start, 1, 1_000_000));
    rp_start(1, beyond_cap, rp_setup(64'h6_0000, beyond_cap, beyond_start, 1, 1_000_000));
    rp_state(0, state);
    expect_true(state == RPS_ARMED, $sformatf("port 0 in state %0d before the +10 us step, armed expected", state));
    rp_step_at(10_000, fire_ahead, event_at);
    expect_true(rp_first_beat[0] >= 0 && rp_first_beat[0] < event_at, "port 0: nothing fetched before the +10 us step");
    rp_finish(0, 60_000);
    rp_finish(1, 60_000);

    // port 0 starts at R, within the bound of the step sequence, and keeps its spacing
    r_lo = sb.timeline[0].time_of(event_at) + ns_fixed(4_000);
    r_hi = sb.timeline[0].time_of(event_at + stg_replay_ref_pkg::STEP_CYCLES_MAX) + ns_fixed(4_000) + NS_ONE * 3;
    first_word = rp_first_start[0];
    first_time = sb.timeline[0].time_of(first_word);
    last_time = sb.timeline[0].time_of(rp_last_start[0]);
    spacing_ns = (rp_last_start[0] > first_word) ? longint'((last_time - first_time) >> 32) : -1;
    $display("FIGURE rp_review1 armed at +10 us: port 0 first record %0d words after the event at %s, R from %s to %s",
             first_word - event_at, time_str(first_time), time_str(r_lo), time_str(r_hi));
    expect_true(rp_frames[0] - frames_before[0] == 3 && rp_late[0] == late_before[0],
                $sformatf("port 0: %0d frames, %0d late, after the +10 us step, 3 on time expected",
                          rp_frames[0] - frames_before[0], rp_late[0] - late_before[0]));
    expect_true(first_word >= 0 && sb.timeline[0].time_of(first_word + 1) > r_lo && first_time <= r_hi,
                $sformatf("port 0: first record at %s, S %s, R from %s to %s", time_str(first_time),
                          time_str(near_start), time_str(r_lo), time_str(r_hi)));
    expect_true(spacing_ns >= 1_997 && spacing_ns <= 2_003,
                $sformatf("port 0: records 0 and 2 %0d ns apart, 2,000 expected", spacing_ns));
    expect_true(rp_ref[0].shift_lo > 0, "port 0: the reference kept an armed replay below R at its S");

    // port 1's first record lies beyond R and leaves in the word of its S
    first_word = rp_first_start[1];
    first_time = sb.timeline[1].time_of(first_word);
    last_time = sb.timeline[1].time_of(rp_last_start[1]);
    spacing_ns = (rp_last_start[1] > first_word) ? longint'((last_time - first_time) >> 32) : -1;
    expect_true(rp_frames[1] - frames_before[1] == 3 && rp_late[1] == late_before[1],
                $sformatf("port 1: %0d frames, %0d late, after the +10 us step, 3 on time expected",
                          rp_frames[1] - frames_before[1], rp_late[1] - late_before[1]));
    expect_true(first_word >= 0 && first_word == sb.timeline[1].word_of(beyond_start),
                $sformatf("port 1: first record at %s, S %s", time_str(first_time), time_str(beyond_start)));
    expect_true(spacing_ns >= 1_997 && spacing_ns <= 2_003,
                $sformatf("port 1: records 0 and 2 %0d ns apart, 2,000 expected", spacing_ns));
    expect_true(rp_ref[1].shift_hi == 0, "port 1: an armed replay beyond R moved at the +10 us step");

    // an armed replay at a -5 us step keeps its S
    fire_back = rp_start_after(30_000);
    back_start = fire_back + ns_fixed(6_000);
    frames_before[2] = rp_frames[2];
    late_before[2] = rp_late[2];
    rp_first_start[2] = -1;
    rp_last_start[2] = -1;
    rp_start(2, back_cap, rp_setup(64'h7_0000, back_cap, back_start, 1, 1_000_000));
    rp_state(2, state);
    expect_true(state == RPS_ARMED, $sformatf("port 2 in state %0d before the -5 us step, armed expected", state));
    rp_step_at(-5_000, fire_back, event_at);
    rp_finish(2, 60_000);
    first_word = rp_first_start[2];
    first_time = sb.timeline[2].time_of(first_word);
    last_time = sb.timeline[2].time_of(rp_last_start[2]);
    spacing_ns = (rp_last_start[2] > first_word) ? longint'((last_time - first_time) >> 32) : -1;
    expect_true(rp_frames[2] - frames_before[2] == 3 && rp_late[2] == late_before[2],
                $sformatf("port 2: %0d frames, %0d late, after the -5 us step, 3 on time expected",
                          rp_frames[2] - frames_before[2], rp_late[2] - late_before[2]));
    expect_true(first_word > event_at && first_word == sb.timeline[2].word_of(back_start),
                $sformatf("port 2: first record at word %0d (%s), S %s, step event at word %0d", first_word,
                          time_str(first_time), time_str(back_start), event_at));
    expect_true(spacing_ns >= 1_997 && spacing_ns <= 2_003,
                $sformatf("port 2: records 0 and 2 %0d ns apart, 2,000 expected", spacing_ns));
    expect_true(rp_ref[2].shift_hi == 0, "port 2: an armed replay moved at the -5 us step");
  endtask

  // loop count 1, the last record behind a long background build when the step comes
  task automatic test_rp_review2();
    mod_cfg_t none[$];
    stg_capture_pkg::stg_capture cap[PORTS];
    fixed_t step_at;
    fixed_t last_due[PORTS];
    fixed_t event_time;
    longint event_at;
    bit emitted[PORTS];
    int discarded;
    watchdog_words = 500_000;
    boot();
    rp_models();
    template_l2(0, none);
    mem.set_latency(60, 20);
    for (int p = 0; p < PORTS; p++) begin
      stream_cfg_t s;
      s = be_stream_cfg(40 + p, p, 0, 9_216, 9_216);
      s.inj = INJ_OVERSIZE;
      s.inj_n = 1;
      write_stream_desc(s);
    end
    commit_streams(8_000);
    for (int p = 0; p < PORTS; p++) begin
      rp_divert[p] = 1;
      enable_slot(p, 0, 40 + p, 0, 2_000, 19_600, 0, 0, 9_600);
    end
    rp_run_ns(10_000);

    // The step's event comes about 70 ns after its command. Port p's last record is emitted 10 to 85 ns
    // before the event, while its copy may still wait behind a 9,600-byte background build.
    step_at = now() + ns_fixed(80_000);
    for (int p = 0; p < PORTS; p++) begin
      cap[p] = rp_capture_spaced(4, 128, 20_000, 0, 10 + p);
      last_due[p] = after(step_at, 70 + 4_000 - 10 - 25 * p);
      rp_start(p, cap[p], rp_setup(64'h10_0000 * (p + 1), cap[p], after(last_due[p], -60_000), 1, 1_000_000));
    end
    rp_step_at(200, step_at, event_at);

    // emitted for certain when its time was inside the lookahead 10 ns before the event
    event_time = gm.timeline.time_of(event_at - 1);
    for (int p = 0; p < PORTS; p++) emitted[p] = last_due[p] + ns_fixed(10) < event_time + ns_fixed(4_000);
    rp_run_ns(20_000);
    for (int p = 0; p < PORTS; p++) disable_slot(p, 0);
    discarded = 0;
    for (int p = 0; p < PORTS; p++) begin
      longint flushed;
      rp_finish(p, 40_000, 0);
      port_counter(p, S_RP_FLUSHED, flushed);
      if (emitted[p] && flushed == 0) discarded++;
      $display("FIGURE rp_review2 port %0d sent %0d flushed %0d last record emitted before the step %0d background %0d",
               p, rp_frames[p], flushed, emitted[p], rp_be_frames[p]);
      expect_true(rp_frames[p] + flushed == 4, $sformatf("port %0d: %0d sent and %0d flushed of 4 records", p,
                                                         rp_frames[p], flushed));
      expect_true(rp_be_frames[p] > 0, $sformatf("port %0d: no background frame", p));
    end

    // a port whose last record was emitted and not flushed had it discarded and emitted again
    $display("FIGURE rp_review2 last records discarded and emitted again %0d of %0d", discarded, PORTS);
    expect_true(discarded > 0, "no port had its last record discarded by the step, the case was not reached");
  endtask

  // tags that read as stream and sequence pairs must not reach the launch marks or stream counters
  task automatic test_rp_review5();
    mod_cfg_t none[$];
    stg_capture_pkg::stg_capture cap;
    logic [31:0] tags[12] = '{32'h0388_1388, 32'h0000_1388, 32'h1388_0388, 32'h0000_0002, 32'h0000_0003,
                              32'h0000_0004, 32'h0388_0005, 32'h0000_0006, 32'h0000_0008, 32'h0000_000A,
                              32'h0000_000C, 32'h0388_0006};
    longint offset[$];
    int stream[$];
    int streams[3] = '{0, 904, 905};
    fixed_t swap;
    watchdog_words = 500_000;
    sb.strict_on_time = 1;
    boot();
    rp_models();
    template_l2(0, none);
    template_udp(1, none);
    foreach (streams[i]) begin
      stream_cfg_t s;
      s = stream_default(streams[i], 0, i % 2, 96);
      s.len_mode = LEN_INCR;
      s.len_max = 160;
      write_stream_desc(s);
    end
    for (int j = 0; j < 6; j++) begin
      offset.push_back(300 + 1_500 * j);
      stream.push_back(streams[j % 3]);
    end
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    start_traffic(1, swap);
    run_until(swap + ns_fixed(20_000));

    cap = new();
    foreach (tags[i]) cap.add(rp_record_l2(64, 400 * i, 904, 5_000 + i, tags[i], 1, i % 2));
    rp_start(1, cap, rp_setup(64'h5_0000, cap, rp_start_after(10_000), 1, 0));
    rp_wait_end_only(1, 40_000);

    // the step flushes the calendar's staged frames of streams 0 and 904, which must rewind
    step_under_traffic(300, 1);
    run_until(now() + ns_fixed(30_000));
    check_counters(1, 0);
    void'(sb.check_missing(0, now() - ns_fixed(5_000)));
    rp_check_timestamps(6);
    rp_end_check(1);
    rp_stream_counters('{0, 904});
  endtask

  task automatic rp_wait_end_only(int p, longint limit_ns);
    logic [2:0] state;
    rp_wait_end(p, limit_ns, state);
  endtask

  // per-stream frame counters through a snapshot, against the frames of the stream seen on port 0
  task automatic rp_stream_counters(int list[2]);
    longint issued;
    longint answered;
    longint counted;
    int lower;
    int upper;
    issued = word;
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    answered = word;
    foreach (list[i]) begin
      read_counter(WIN_STAT_STRM_BASE + list[i] * STAT_STRM_STRIDE + SS_FRAMES, counted);
      repeat (2000) @(posedge clk_core);
      check_received();
      counted_bounds(0, list[i], issued, answered, lower, upper);
      expect_true(counted >= lower && counted <= upper, $sformatf("stream %0d snapshot frame counter %0d, %0d to %0d sent",
                                                                  list[i], counted, lower, upper));
    end
  endtask

  // each refusal of an arm in the order the rules are checked, writes to a busy replay, and the
  // calendar commit refused while a replay is armed
  task automatic test_rp_refusals();
    mod_cfg_t none[$];
    stg_capture_pkg::stg_capture cap;
    stg_capture_pkg::stg_capture empty;
    rp_setup_t s;
    rp_setup_t bad;
    byte unsigned image[$];
    longint offset[$];
    int stream[$];
    longint no_offset[$];
    int no_stream[$];
    fixed_t swap;
    logic [31:0] data;
    logic [1:0] resp;
    longint bursts;
    watchdog_words = 400_000;
    sb.strict_on_time = 1;
    boot();
    rp_models();
    template_l2(0, none);
    cap = rp_capture_spaced(4, 128, 2_000, 0, 5);
    for (int p = 0; p < PORTS; p++) begin
      byte unsigned bytes[$];
      cap.image(bytes);
      mem.write_bytes(64'h10_0000 * (p + 1), bytes);
    end

    // parameters, each alone
    s = rp_setup(64'h10_0000, cap, rp_start_after(40_000), 1, 0);
    bad = s;
    bad.size = 0;
    rp_program(0, bad);
    rp_arm(0, RPR_PARAM);
    bad = s;
    bad.base = (64'd1 << 48) - 64;
    bad.size = 128;
    rp_program(0, bad);
    rp_arm(0, RPR_PARAM);
    bad = s;
    bad.loops = 2;
    bad.period_ns = 0;
    rp_program(0, bad);
    rp_arm(0, RPR_PARAM);
    bad.loops = 0;
    rp_program(0, bad);
    rp_arm(0, RPR_PARAM);
    bad = s;
    bad.loops = 2;
    rp_program(0, bad);
    rp_write(0, RP_PERIOD_NS, 32'd1_000_000_000);
    rp_arm(0, RPR_PARAM);

    // time: past, and inside the lookahead when the arm reaches the core
    bad = s;
    bad.start = rp_start_after(-1_000);
    rp_program(0, bad);
    rp_arm(0, RPR_TIME);
    rp_program(0, s);
    bad.start = now() + ns_fixed(3_000);
    rp_write(0, RP_START_SEC_HI, 32'(from_fixed(bad.start).sec[47:32]));
    rp_write(0, RP_START_SEC_LO, from_fixed(bad.start).sec[31:0]);
    rp_write(0, RP_START_NS, from_fixed(bad.start).ns);
    rp_arm(0, RPR_TIME);

    // parameter ahead of time
    bad = s;
    bad.size = 0;
    bad.start = rp_start_after(-1_000);
    rp_program(0, bad);
    rp_arm(0, RPR_PARAM);
    host.expect_read(22'(rp_reg(0, RP_STATE)), 32'(RPS_IDLE));

    // calendar in force on port 1, behind the parameters and ahead of time
    write_stream_desc(stream_default(300, 1, 0, 80));
    commit_streams(8_000);
    offset = '{500, 3_000};
    stream = '{300, 300};
    write_calendar(1, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    cfg_flush();
    commit_calendar(1, 12_000, 0, CR_NONE, swap);
    run_until(swap + ns_fixed(2_000));
    bad = rp_setup(64'h20_0000, cap, rp_start_after(40_000), 1, 0);
    bad.size = 0;
    rp_program(1, bad);
    rp_arm(1, RPR_PARAM);
    bad = rp_setup(64'h20_0000, cap, rp_start_after(-1_000), 1, 0);
    rp_program(1, bad);
    rp_arm(1, RPR_CALENDAR);
    rp_program(1, rp_setup(64'h20_0000, cap, rp_start_after(40_000), 1, 0));
    rp_arm(1, RPR_CALENDAR);

    // calendar commit of port 2 pending
    offset = '{800};
    stream = '{300};
    write_calendar(2, to_fixed('{sec: 12, ns: 0}), 10_000, offset, stream);
    cfg_flush();
    commit_calendar(2, 1_000_000, 0, CR_NONE, swap);
    rp_program(2, rp_setup(64'h30_0000, cap, rp_start_after(40_000), 1, 0));
    rp_arm(2, RPR_CALENDAR);

    // busy: an armed port refuses a second arm, writes to its settings and a calendar with entries
    s = rp_setup(64'h10_0000, cap, rp_start_after(40_000), 1, 0);
    rp_program(0, s);
    image = bytes_of(cap);
    rp_ref[0].arm(image, s.base, s.start, 1, 0, s.size);
    rp_divert[0] = 1;
    rp_baseline(0);
    expect_true(mem.bursts == 0, $sformatf("%0d capture reads after refused arms alone", mem.bursts));
    rp_arm(0);
    host.expect_read(22'(rp_reg(0, RP_REFUSAL)), 32'(RPR_PARAM));
    rp_arm(0, RPR_BUSY);
    rp_write(0, RP_SIZE, 32'd64, 1);
    rp_write(0, RP_BASE_LO, 32'h40_0000, 1);
    rp_write(0, RP_START_NS, 32'd5, 1);
    rp_write(0, RP_LOOPS, 32'd9, 1);
    rp_write(0, RP_PERIOD_NS, 32'd7, 1);
    host.expect_read(22'(rp_reg(0, RP_SIZE)), 32'(s.size));
    offset = '{1_000};
    stream = '{300};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    cfg_flush();
    commit_calendar(0, 12_000, 1, CR_REPLAY, swap);
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), data, resp);
    expect_true(data[IRQ_CAL_REFUSED], "calendar commit refused for a replay without IRQ_CAL_REFUSED of port 0");

    // a commit with no entries is taken while the replay is armed, and busy goes ahead of it
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, no_offset, no_stream);
    cfg_flush();
    commit_calendar(0, 12_000, 0, CR_NONE, swap);
    host.read(22'(WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_STATUS), data, resp);
    expect_true(data[1:0] == CS_PENDING, $sformatf("port 0 commit state %0d, pending expected", data[1:0]));
    rp_arm(0, RPR_BUSY);
    rp_finish(0, 80_000);

    // the top of the address space is in range, and memory that reads zero is a format error
    empty = new();
    s = rp_setup((64'd1 << 48) - 128, empty, rp_start_after(30_000), 1, 0);
    s.size = 128;
    rp_program(3, s);
    begin
      byte unsigned zeros[$];
      repeat (128) zeros.push_back(8'h00);
      rp_ref[3].arm(zeros, s.base, s.start, 1, 0, 128);
    end
    rp_divert[3] = 1;
    rp_baseline(3);
    rp_arm(3);
    rp_finish(3, 60_000);

    // refused arms of ended replays keep their registers and read nothing
    rp_write(3, RP_SIZE, 32'd0);
    bursts = mem.bursts;
    rp_arm(3, RPR_PARAM);
    host.expect_read(22'(rp_reg(3, RP_ERR_ADDR_LO)), s.base[31:0]);
    host.expect_read(22'(rp_reg(3, RP_ERR_ADDR_HI)), 32'(s.base[47:32]));
    host.expect_read(22'(rp_reg(0, RP_LOOPS_DONE)), 32'd1);
    rp_program(0, rp_setup(64'h10_0000, cap, rp_start_after(-1_000), 1, 0));
    rp_arm(0, RPR_TIME);
    host.expect_read(22'(rp_reg(0, RP_LOOPS_DONE)), 32'd1);
    rp_run_ns(5_000);
    expect_true(mem.bursts == bursts, $sformatf("%0d capture reads after refused arms of ended replays",
                                                mem.bursts - bursts));

    // a done replay arms again
    s = rp_setup(64'h10_0000, cap, rp_start_after(30_000), 1, 0);
    rp_program(0, s);
    rp_ref[0].arm(image, s.base, s.start, 1, 0, s.size);
    rp_baseline(0);
    rp_arm(0);
    rp_finish(0, 80_000);
  endtask

  function automatic rp_bytes_t bytes_of(stg_capture_pkg::stg_capture cap);
    byte unsigned bytes[$];
    cap.image(bytes);
    return bytes;
  endfunction

  // an arm and a calendar commit of one port written back to back: the first taken wins
  task automatic test_rp_arm_race();
    mod_cfg_t none[$];
    stg_capture_pkg::stg_capture cap;
    rp_setup_t s;
    longint offset[$];
    int stream[$];
    fixed_t change;
    fixed_t swap;
    logic [1:0] resp;
    logic [31:0] data;
    int unsigned commit_base;
    byte unsigned image[$];
    int saved;
    watchdog_words = 400_000;
    sb.strict_on_time = 1;
    boot();
    rp_models();
    template_l2(0, none);
    write_stream_desc(stream_default(300, 0, 0, 80));
    write_stream_desc(stream_default(301, 1, 0, 90));
    commit_streams(8_000);
    cap = rp_capture_spaced(6, 128, 1_500, 0, 6);
    saved = host.max_delay;
    host.max_delay = 0;

    // port 0: commit first, then the arm, which finds the commit pending
    offset = '{700, 4_100};
    stream = '{300, 300};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    cfg_flush();
    s = rp_setup(64'h10_0000, cap, rp_start_after(60_000), 1, 0);
    mem.write_bytes(s.base, bytes_of(cap));
    rp_program(0, s);
    commit_base = WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE;
    change = after(word_time(now()), 20_000);
    write_time_host(commit_base + G_CAL_CHANGE_SEC_HI, change);
    host.write_ok(22'(commit_base + G_CAL_COMMIT), 32'd1);
    host.write(22'(rp_reg(0, RP_CTRL)), 32'(1 << RP_CTRL_ARM), resp);
    host.max_delay = saved;
    expect_true(resp == 2'b10, $sformatf("port 0 arm right after a calendar commit answered %0d", resp));
    rp_read(0, RP_REFUSAL, data);
    expect_true(data[2:0] == RPR_CALENDAR, $sformatf("port 0 arm refused for %0d, calendar expected", data[2:0]));
    host.read(22'(commit_base + G_CAL_STATUS), data, resp);
    expect_true(data[1:0] == CS_PENDING || data[1:0] == CS_DONE, $sformatf("port 0 commit state %0d", data[1:0]));
    swap = model.cal_commit(0, change);

    // the refused arm leaves port 0 idle and reads nothing
    host.expect_read(22'(rp_reg(0, RP_STATE)), 32'(RPS_IDLE));
    rp_run_ns(2_000);
    expect_true(mem.bursts == 0, $sformatf("%0d capture reads after a refused arm", mem.bursts));

    // port 1: the arm first, then the commit, which is refused for the replay
    offset = '{900};
    stream = '{301};
    write_calendar(1, to_fixed('{sec: 11, ns: 0}), 10_000, offset, stream);
    cfg_flush();
    s = rp_setup(64'h20_0000, cap, rp_start_after(30_000), 1, 0);
    mem.write_bytes(s.base, bytes_of(cap));
    rp_program(1, s);
    image = bytes_of(cap);
    rp_ref[1].arm(image, s.base, s.start, 1, 0, s.size);
    rp_divert[1] = 1;
    rp_baseline(1);
    commit_base = WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + G_CAL_COMMIT_STRIDE;
    change = after(word_time(now()), 20_000);
    write_time_host(commit_base + G_CAL_CHANGE_SEC_HI, change);
    host.max_delay = 0;
    host.write(22'(rp_reg(1, RP_CTRL)), 32'(1 << RP_CTRL_ARM), resp);
    host.write_ok(22'(commit_base + G_CAL_COMMIT), 32'd1);
    host.max_delay = saved;
    expect_true(resp == 2'b00, $sformatf("port 1 arm ahead of a calendar commit answered %0d", resp));
    host.read(22'(commit_base + G_CAL_STATUS), data, resp);
    expect_true(data[1:0] == CS_REFUSED && data[6:4] == CR_REPLAY,
                $sformatf("port 1 commit behind an arm: state %0d reason %0d, refused for the replay expected",
                          data[1:0], data[6:4]));

    rp_finish(1, 80_000);
    run_until(swap + ns_fixed(25_000));
    void'(sb.check_missing(0, swap + ns_fixed(20_000)));
    expect_true(sb.tt_frames[0] >= 4, $sformatf("port 0 calendar sent %0d frames", sb.tt_frames[0]));
  endtask

  // a stop while running, a stop of an armed replay, and stops that do nothing
  task automatic test_rp_stop();
    stg_capture_pkg::stg_capture cap;
    logic [1:0] resp;
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(80, 40);
    cap = rp_capture_spaced(20, 100, 500, 0, 7, 1);
    rp_start(0, cap, rp_setup(64'h10_0000, cap, rp_start_after(15_000), 0, 12_000));
    rp_start(1, cap, rp_setup(64'h20_0000, cap, rp_start_after(200_000), 3, 12_000));
    rp_run_ns(15_000 + 2 * 12_000 + 6_000);
    rp_stop(0);
    rp_stop(1);
    host.write(22'(rp_reg(2, RP_CTRL)), 32'(1 << RP_CTRL_STOP), resp);
    expect_true(resp == 2'b00, $sformatf("stop of an idle replay answered %0d", resp));
    host.expect_read(22'(rp_reg(2, RP_STATE)), 32'(RPS_IDLE));
    rp_wait_end_only(0, 40_000);
    rp_wait_end_only(1, 40_000);
    rp_check_timestamps(rp_ts_expected());
    rp_end_check(0);
    rp_end_check(1);
    rp_stop(1);
    host.expect_read(22'(rp_reg(1, RP_STATE)), 32'(RPS_STOPPED));
    expect_true(rp_frames[1] == 0, $sformatf("a replay stopped while armed sent %0d frames", rp_frames[1]));
    expect_true(rp_frames[0] > 40, $sformatf("%0d frames before the stop", rp_frames[0]));
    $display("FIGURE rp_stop port 0 frames %0d loops_done %0d", rp_frames[0], rp_frames[0] / 20);
  endtask

  // format errors, one a port: short, long, nanoseconds and a record past the end
  task automatic test_rp_format_errors();
    stg_capture_pkg::stg_capture cap[PORTS];
    stg_capture_pkg::stg_capture oversize;
    int oversize_lengths[6] = '{128, 9_600, 128, 9_600, 128, 128};
    int oversize_times[6] = '{0, 1_000, 5_000, 6_000, 10_000, 11_000};
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(50, 30);
    for (int p = 0; p < PORTS; p++) cap[p] = rp_capture_spaced(8, 128 + 64 * p, 1_000, 0, 20 + p);
    cap[0].corrupt_len(5, 59);
    if (PORTS > 1) cap[1].corrupt_len(3, 9_601);
    if (PORTS > 2) cap[2].corrupt_ns(4, 1_000_000_000);
    if (PORTS > 3) cap[3].truncate(16);
    for (int p = 0; p < PORTS; p++) begin
      rp_start(p, cap[p], rp_setup(64'h10_0000 * (p + 1), cap[p], rp_start_after(20_000), 2, 20_000));
    end
    for (int p = 0; p < PORTS; p++) rp_finish(p, 80_000);
    for (int p = 0; p < PORTS; p++) begin
      int want[4] = '{5, 3, 4, 7};
      expect_true(rp_frames[p] == want[p], $sformatf("port %0d sent %0d records before the bad one, %0d expected", p,
                                                     rp_frames[p], want[p]));
    end

    // A length of 9,601 alone on port 1. The record takes the 9,616 bytes of a 9,600-byte record
    // and two records follow it, so it lies inside the capture and only the length rule is broken.
    oversize = new();
    oversize.seed(24);
    foreach (oversize_lengths[i]) begin
      oversize.add(oversize.make_udp(oversize_lengths[i], stg_capture_pkg::UDP_PAYLOAD_OFF, 0, oversize_times[i], 0,
                                     0, 32'hC0DE_0100 + i, 100 + i));
    end
    oversize.corrupt_len(3, 9_601);
    expect_true(stg_capture_pkg::record_bytes(9_601) == stg_capture_pkg::record_bytes(9_600) &&
                oversize.size() == 9_904 + 9_616 + 2 * 144, $sformatf("capture of %0d bytes", oversize.size()));
    rp_prepare(1, oversize, rp_setup(64'h50_0000, oversize, rp_start_after(20_000), 2, 20_000));
    rp_irq_watch(PORTS'(4'b0010));
    rp_error_arm(1, rp_start_after(12_000));
    rp_wait_ends(PORTS'(4'b0010), 40_000);
    rp_expect_end(1, RPS_FORMAT_ERROR, 64'h50_0000 + 9_904, 0, 3);
    rp_irq_release(PORTS'(4'b0010));
    rp_expect_quiet(PORTS'(4'b0010), 2_000);
  endtask

  // SLVERR and DECERR beats
  task automatic test_rp_bus_errors();
    stg_capture_pkg::stg_capture cap;
    longint unsigned base[2] = '{64'h10_0000, 64'h20_0000};
    longint unsigned beat[2];
    logic [1:0] kind[2] = '{2'b10, 2'b11};
    fixed_t start;
    longint error_beats;
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(50, 30);
    mem.set_interleave(1);
    cap = rp_capture_spaced(12, 128, 1_000, 0, 30);
    beat[0] = base[0] + 5 * 64;
    beat[1] = base[1] + 13 * 64;
    for (int p = 0; p < 2; p++) begin
      mem.add_error(beat[p], beat[p], kind[p]);
      rp_start(p, cap, rp_setup(base[p], cap, rp_start_after(20_000), 1, 0));
      rp_ref[p].add_bus_error(beat[p], beat[p]);
    end
    for (int p = 0; p < 2; p++) rp_finish(p, 60_000);

    // records of 144 bytes: beat 5 holds bytes of record 2, beat 13 of record 5
    expect_true(rp_frames[0] == 2 && rp_frames[1] == 5, $sformatf("%0d and %0d records sent before the bad beats",
                                                                    rp_frames[0], rp_frames[1]));
    mem.clear_errors();
    error_beats = mem.error_beats;

    // Port 0 fails on beat 9, which starts with the header of record 4. Port 1 fails on beat 5 in
    // loop 1 and port 2 on beat 0 in loop 2. Port 3 has no error and runs on past them.
    cap = rp_capture_spaced(12, 128, 500, 0, 31);
    for (int p = 0; p < PORTS; p++) begin
      rp_prepare(p, cap, rp_setup(64'h30_0000 + 64'h10_0000 * p, cap, rp_start_after(15_000), (p == 0) ? 1 : 3,
                                  7_000));
    end
    mem.add_error(64'h30_0000 + 9 * 64, 64'h30_0000 + 9 * 64, 2'b11);
    if (PORTS > 1) mem.add_error(64'h40_0000 + 5 * 64, 64'h40_0000 + 5 * 64, 2'b10, 1);
    if (PORTS > 2) mem.add_error(64'h50_0000, 64'h50_0000, 2'b11, 2);
    rp_irq_watch(PORTS'(4'b0111));
    start = rp_start_after(15_000);
    for (int p = 0; p < PORTS; p++) rp_error_arm(p, start);
    rp_ref[0].add_bus_error(64'h30_0000 + 9 * 64, 64'h30_0000 + 9 * 64);
    if (PORTS > 1) rp_ref[1].add_bus_error(64'h40_0000 + 5 * 64, 64'h40_0000 + 5 * 64, 1);
    if (PORTS > 2) rp_ref[2].add_bus_error(64'h50_0000, 64'h50_0000, 2);
    rp_wait_ends(PORTS'(4'b1111), 60_000);
    expect_true(mem.error_beats - error_beats >= ((PORTS > 2) ? 3 : PORTS),
                $sformatf("%0d error beats read, one a failing port expected", mem.error_beats - error_beats));
    rp_expect_end(0, RPS_BUS_ERROR, 64'h30_0000 + 9 * 64, 0, 4);
    if (PORTS > 1) rp_expect_end(1, RPS_BUS_ERROR, 64'h40_0000 + 5 * 64, 1, 12 + 2);
    if (PORTS > 2) rp_expect_end(2, RPS_BUS_ERROR, 64'h50_0000, 2, 24);
    if (PORTS > 3) rp_expect_end(3, RPS_DONE, 0, 3, 36);
    rp_irq_release(PORTS'(4'b0111));
    rp_expect_quiet(PORTS'(4'b1111), 2_000);
    mem.clear_errors();
  endtask

  // core reset in mid-replay with the memory reset with it, then an arm in the first cycle after
  task automatic test_rp_reset_core_mid();
    stg_capture_pkg::stg_capture cap;
    logic [1:0] resp;
    logic [31:0] data;
    int saved;
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(200, 100);
    mem.set_interleave(1);
    cap = rp_capture_spaced(40, 200, 1_000, 0, 40);
    rp_start(0, cap, rp_setup(64'h10_0000, cap, rp_start_after(10_000), 1, 0));
    rp_start(1, cap, rp_setup(64'h20_0000, cap, rp_start_after(10_000), 1, 0));
    rp_run_ns(25_000);
    expect_true(rp_frames[0] > 0 && mem.bursts != 0, "no replay frame before the core reset");

    rx_quiet = 1;
    @(posedge clk_core);
    #1ps rst_core_n = 0;
    repeat (30) begin
      @(posedge clk_core);
      expect_true(m_axi_arvalid === 1'b0 && m_axi_rready === 1'b0, "arvalid or rready high during the core reset");
      for (int p = 0; p < PORTS; p++) begin
        expect_true(gmii_txc[p] === 8'hFF && gmii_txd[p] === {8{GMII_IDLE}}, $sformatf("port %0d not idle in reset", p));
      end
    end
    expect_true(mem.pending_bursts() == 0, "memory model kept reads across the core reset");
    #1ps rst_core_n = 1;

    // the first access after the release is an arm, refused because the reset cleared the size
    saved = host.max_delay;
    host.max_delay = 0;
    host.write(22'(rp_reg(0, RP_CTRL)), 32'(1 << RP_CTRL_ARM), resp);
    host.max_delay = saved;
    expect_true(resp == 2'b10, $sformatf("arm in the first cycle after the core reset answered %0d", resp));
    host.expect_read(22'(rp_reg(0, RP_REFUSAL)), 32'(RPR_PARAM));
    for (int p = 0; p < PORTS; p++) begin
      host.expect_read(22'(rp_reg(p, RP_STATE)), 32'(RPS_IDLE));
      host.expect_read(22'(rp_reg(p, RP_SIZE)), 32'h0);
      host.expect_read(22'(rp_reg(p, RP_BASE_LO)), 32'h0);
      host.expect_read(22'(rp_reg(p, RP_LOOPS_DONE)), 32'h0);
      host.expect_read(22'(WIN_STAT_PORT_BASE + p * STAT_PORT_STRIDE + S_RP_FRAMES), 32'h0);
    end
    host.expect_read(22'(WIN_REPLAY_BASE + RP_AXI_ATTR), 32'h002, 32'hFFF);
    repeat (20) @(posedge clk_core);
    rx_quiet = 0;
    for (int p = 0; p < PORTS; p++) begin
      rx_records[p].delete();
      rp_ref[p].reset();
    end
    rp_wire_reset();
    wait_ns(10_000);
    for (int p = 0; p < PORTS; p++) begin
      expect_true(rx_records[p].size() == 0 && rp_records[p].size() == 0,
                  $sformatf("port %0d sent frames after the core reset", p));
      rx_records[p].delete();
      rp_records[p].delete();
    end

    // the same captures again from a fresh clock
    model.core_reset();
    sb.restart();
    gm.set_clock('{sec: 20, ns: 999_980_000});
    rp_models();
    rp_start(0, cap, rp_setup(64'h10_0000, cap, rp_start_after(15_000), 1, 0));
    rp_finish(0, 80_000);
    expect_true(rp_frames[0] == 40, $sformatf("%0d of 40 frames after the core reset", rp_frames[0]));
  endtask

  // host reset alone during a replay
  task automatic test_rp_reset_host_mid();
    stg_capture_pkg::stg_capture cap;
    logic [31:0] data;
    logic [1:0] resp;
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(100, 50);
    cap = rp_capture_spaced(40, 200, 1_000, 0, 41);
    rp_start(0, cap, rp_setup(64'h10_0000, cap, rp_start_after(10_000), 1, 0));
    rp_run_ns(25_000);
    @(posedge clk_host);
    #1ps rst_host_n = 0;
    repeat (25) @(posedge clk_host);
    #1ps rst_host_n = 1;
    first_cycle_read(22'(WIN_GLOBAL_BASE + G_ID), ID_VALUE);
    host.read(22'(rp_reg(0, RP_STATE)), data, resp);
    expect_true(resp == 2'b00 && data[2:0] == RPS_RUNNING, $sformatf("replay state %0d after a host reset", data[2:0]));
    rp_finish(0, 60_000);
    expect_true(rp_frames[0] == 40, $sformatf("%0d of 40 frames across the host reset", rp_frames[0]));
  endtask

  // stamped replay frames looped into the receive analyzer of their port
  task automatic test_rp_analyzer();
    stg_capture_pkg::stg_capture cap;
    int l2_seq[2];
    watchdog_words = 400_000;
    boot();
    rp_models();
    rx_enable(0, 14, stg_capture_pkg::UDP_PAYLOAD_OFF);
    rx_mode[0] = RX_STRAIGHT;
    mem.set_latency(100, 50);
    cap = new();
    cap.seed(50);
    l2_seq = '{0, 0};
    for (int i = 0; i < 60; i++) begin
      longint t;
      t = 700 * i;
      if (i % 3 == 0) begin
        cap.add(rp_record_l2(64 + 10 * (i % 7), t, 20 + i % 2, l2_seq[i % 2], 32'(i)));
        l2_seq[i % 2]++;
      end else begin
        cap.add(cap.make_udp(80 + 37 * (i % 9), stg_capture_pkg::UDP_PAYLOAD_OFF, 0, int'(t), 0, 0, 32'(i), 30));
      end
    end
    rp_start(0, cap, rp_setup(64'h10_0000, cap, rp_start_after(15_000), 1, 0));
    rp_finish(0, 80_000);
    rx_check_all(64);
    rx_check_overflow();
    expect_true(rx_lat_valid[0] == 60 && rx_lat_min[0] == 0 && rx_lat_max[0] == 0,
                $sformatf("replay wired straight: %0d latencies from %0d to %0d ns", rx_lat_valid[0], rx_lat_min[0],
                          rx_lat_max[0]));
    rx_check_straight_rows(0);
    rx_report("rp_analyzer");
    rx_check_consumed();
  endtask

  // timestamp entries of replay frames, with a late one and a bad fcs, both flagged
  task automatic test_rp_timestamps();
    stg_capture_pkg::stg_capture cap[2];
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(100, 50);
    for (int p = 0; p < 2; p++) begin
      cap[p] = new();
      for (int i = 0; i < 16; i++) begin
        longint t;
        t = (i == 9) ? 600 * 8 - 100 : 600 * i;
        cap[p].add(rp_record_l2(96 + 8 * i, t, 60 + p, i, 32'hA500_0000 + p * 256 + i, 1,
                                i % 2 == 0 || i == 9 || i == 11, i == 11));
      end
      rp_allow_late[p] = 0;
      rp_start(p, cap[p], rp_setup(64'h10_0000 * (p + 1), cap[p], rp_start_after(15_000), 2, 12_000));
    end
    rp_wait_end_only(0, 60_000);
    rp_wait_end_only(1, 60_000);
    $display("FIGURE rp_timestamps entries %0d late %0d %0d", rp_ts_expected(), rp_late[0], rp_late[1]);
    expect_true(rp_late[0] == 2 && rp_late[1] == 2, $sformatf("%0d and %0d late frames, 2 each expected", rp_late[0],
                                                               rp_late[1]));
    rp_check_timestamps(20 * 2);
    rp_end_check(0);
    rp_end_check(1);
  endtask

  // background fill between replay frames, then a slow memory that holds background frames back
  // until the first header is in
  task automatic test_rp_background();
    mod_cfg_t none[$];
    stg_capture_pkg::stg_capture cap;
    longint armed_word;
    int held;
    int ahead;
    int after_header;
    logic [1:0] resp;
    watchdog_words = 600_000;
    boot();
    rp_models();
    template_l2(0, none);
    mem.set_latency(100, 50);
    rp_divert[0] = 1;
    rp_background(0, 40, 64, 600, 160, 4_096);
    rp_run_ns(10_000);

    cap = new();
    cap.seed(60);
    for (int i = 0; i < 40; i++) begin
      cap.add(cap.make_udp(66 + (i * 389) % 1_435, stg_capture_pkg::UDP_PAYLOAD_OFF, 0, 300 + 2_000 * i, 0, 0,
                           32'(i), 70));
    end
    rp_start(0, cap, rp_setup(64'h10_0000, cap, rp_start_after(15_000), 1, 0));
    rp_finish(0, 120_000, 0);
    expect_true(rp_late[0] == 0, $sformatf("%0d replay frames late beside background traffic", rp_late[0]));
    expect_true(rp_be_frames[0] > 40, $sformatf("%0d background frames beside 40 replay frames", rp_be_frames[0]));

    // 8 us read latency: no background frame starts between the arm and the first beat, counted
    // from the arm's response
    mem.set_latency(3_125, 0);
    rp_run_ns(10_000);
    rp_prepare(0, cap, rp_setup(64'h10_0000, cap, rp_start_after(30_000), 1, 0));
    rp_ref[0].arm(rp_image[0], rp_setups[0].base, rp_setups[0].start, 1, 0, rp_setups[0].size);
    rp_first_beat[0] = -1;
    host.write(22'(rp_reg(0, RP_CTRL)), 32'(1 << RP_CTRL_ARM), resp);
    armed_word = word;
    expect_true(resp == 2'b00, $sformatf("port 0 arm answered %0d", resp));
    rp_run_ns(12_000);
    held = 0;
    ahead = 0;
    after_header = 0;
    for (int i = 0; i < rp_be_starts[0].size(); i++) begin
      longint w;
      w = rp_be_starts[0][i];
      if (w >= armed_word - 3_000 && w < armed_word) ahead++;
      if (w > armed_word + 16 && w <= rp_first_beat[0]) held++;
      if (rp_first_beat[0] >= 0 && w > rp_first_beat[0] + 100 && w < rp_first_beat[0] + 2_000) after_header++;
    end
    $display("FIGURE rp_background port 0 replay %0d background %0d, slow memory: first beat %0d words after the arm, background starts %0d before, %0d while the header was missing, %0d after",
             rp_frames[0], rp_be_frames[0], rp_first_beat[0] - armed_word, ahead, held, after_header);
    expect_true(rp_first_beat[0] > armed_word + 2_500, "first beat came before the set latency");
    expect_true(ahead > 0 && after_header > 0, "background traffic did not run around the arm");
    expect_true(held == 0, $sformatf("%0d background frames started while the first header was missing", held));
    rp_finish(0, 120_000, 0);
    expect_true(rp_late[0] == 0, $sformatf("%0d replay frames late with the slow memory", rp_late[0]));
    disable_slot(0, 0);
  endtask

  // loops whose period is shorter than the capture: frames leave late, right after each other, in order
  task automatic test_rp_short_period();
    stg_capture_pkg::stg_capture cap;
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(100, 50);
    cap = rp_capture_spaced(8, 128, 2_000, 0, 70, 1);
    rp_start(0, cap, rp_setup(64'h10_0000, cap, rp_start_after(15_000), 3, 6_000));
    rp_wait_end_only(0, 80_000);
    rp_check_timestamps(24);
    rp_end_check(0);
    $display("FIGURE rp_short_period port 0 frames %0d late %0d", rp_frames[0], rp_late[0]);
    expect_true(rp_frames[0] == 24 && rp_late[0] > 0 && rp_late_unforced[0] == 0,
                $sformatf("%0d frames, %0d late, %0d late with the wire free", rp_frames[0], rp_late[0],
                          rp_late_unforced[0]));
  endtask

  // target: four ports replay 64-byte frames 10 and 11 words apart from a 1 us memory with stalls and
  // interleaved read data
  task automatic test_rp_line_rate();
    stg_capture_pkg::stg_capture cap[PORTS];
    int count;
    longint period;
    fixed_t start;
    count = 1_000;
    watchdog_words = 400_000;
    boot();
    rp_models();
    mem.set_latency(391, 40);
    mem.set_stalls(15, 10);
    mem.set_interleave(1);
    mem.clear_counters();
    for (int p = 0; p < PORTS; p++) begin
      cap[p] = new();
      cap[p].line_rate(count, 64, 0, p + 1, 0, stg_capture_pkg::NO_SIGNATURE);
      foreach (cap[p].records[i]) begin
        stg_capture_pkg::stg_record_t r;
        r = cap[p].records[i];
        cap[p].records[i] = rp_record_l2(64, stg_capture_pkg::rel_ns(r.sec, r.ns), 200 + p, i, 32'(i));
      end
    end
    period = cap[0].line_rate_period_ns();
    for (int p = 0; p < PORTS; p++) rp_prepare(p, cap[p], rp_setup(64'h100_0000 * (p + 1), cap[p], '0, 2, period));
    start = rp_grid_start(20_000);
    for (int p = 0; p < PORTS; p++) rp_arm_at(p, start);
    for (int p = 0; p < PORTS; p++) rp_finish(p, 150_000);
    for (int p = 0; p < PORTS; p++) begin
      longint span;
      real gap;
      span = rp_last_start[p] - rp_first_start[p];
      gap = (rp_frames[p] > 1) ? (8.0 * span - 72.0 * (rp_frames[p] - 1)) / (rp_frames[p] - 1) : 0.0;
      $display("FIGURE rp_line_rate port %0d frames %0d late %0d exact %0d words %0d average_gap %0.3f bytes", p,
               rp_frames[p], rp_late[p], rp_exact[p], span, gap);
      expect_true(rp_frames[p] == 2 * count && rp_late[p] == 0 && rp_exact[p] == rp_frames[p],
                  $sformatf("port %0d: %0d of %0d frames, %0d late", p, rp_frames[p], 2 * count, rp_late[p]));
    end
    rp_memory_figure("rp_line_rate");
    expect_true(mem.interleaved_beats > 0 && mem.reordered_bursts > 0, "read data never interleaved or reordered");
  endtask

  // Back-to-back records of the lengths given, each starting in the first word the wire timing allows
  // after the one before (the smallest time-triggered gap), 0.28 to 1.28 ns into its word.
  function automatic void rp_back_to_back(stg_capture_pkg::stg_capture cap, const ref int lengths[$]);
    longint word_index;
    int deficit;
    int gap;
    word_index = 0;
    deficit = 0;
    foreach (lengths[i]) begin
      longint rel;
      int unsigned off;
      rel = (word_index * 256 + 128) / 100;
      off = (lengths[i] >= 66) ? stg_capture_pkg::UDP_PAYLOAD_OFF : stg_capture_pkg::NO_SIGNATURE;
      cap.add(cap.make_udp(lengths[i], off, int'(rel / 1_000_000_000), int'(rel % 1_000_000_000), 0, 0, 32'(i), 7));
      gap = deficit + 5;
      while ((8 + lengths[i] + gap) % 8 != 0) gap++;
      deficit = deficit + 12 - gap;
      if (deficit < 0) deficit = 0;
      word_index += (8 + lengths[i] + gap) / 8;
    end
  endfunction

  // target: lengths from 60 to 9,600 bytes back to back, 4 us read latency
  task automatic test_rp_mixed_lengths();
    stg_capture_pkg::stg_capture cap[PORTS];
    int count;
    fixed_t start;
    count = $test$plusargs("long") ? 1_000 : 100;
    watchdog_words = 200_000 + longint'(count) * 700;
    boot();
    rp_models();
    mem.set_latency(1_563, 0);
    mem.set_interleave(1);
    mem.clear_counters();
    // both ends of the range on every port, the rest drawn, small and large lengths mixed
    for (int p = 0; p < PORTS; p++) begin
      int lengths[$];
      lengths = '{60, 9_600, 61, 9_599, 64, 9_216};
      while (lengths.size() < count) begin
        case ($urandom_range(2))
          0: lengths.push_back($urandom_range(60, 200));
          1: lengths.push_back($urandom_range(201, 2_000));
          default: lengths.push_back($urandom_range(2_001, 9_600));
        endcase
      end
      cap[p] = new();
      cap[p].seed(11 + p);
      rp_back_to_back(cap[p], lengths);
    end
    for (int p = 0; p < PORTS; p++) rp_prepare(p, cap[p], rp_setup(64'h100_0000 * (p + 1), cap[p], '0, 1, 0));
    start = rp_grid_start(20_000);
    for (int p = 0; p < PORTS; p++) rp_arm_at(p, start);
    for (int p = 0; p < PORTS; p++) rp_finish(p, 40_000 + longint'(count) * 1_600);
    for (int p = 0; p < PORTS; p++) begin
      int shortest;
      int longest;
      shortest = 9_600;
      longest = 0;
      foreach (cap[p].records[i]) begin
        if (cap[p].records[i].len < shortest) shortest = cap[p].records[i].len;
        if (cap[p].records[i].len > longest) longest = cap[p].records[i].len;
      end
      $display("FIGURE rp_mixed_lengths port %0d frames %0d late %0d exact %0d lengths %0d to %0d read_latency_ns 4000", p,
               rp_frames[p], rp_late[p], rp_exact[p], shortest, longest);
      expect_true(rp_frames[p] == count && rp_late[p] == 0, $sformatf("port %0d: %0d of %0d frames, %0d late", p,
                                                                      rp_frames[p], count, rp_late[p]));
    end
    rp_memory_figure("rp_mixed_lengths");
    expect_true(mem.interleaved_beats > 0, "read data of the four ports never interleaved");
  endtask

  // target: at least 20,000 frames a port with loops, background load, two steps and a stop, every
  // frame, counter and timestamp entry against the reference
  task automatic test_rp_exact();
    mod_cfg_t none[$];
    stg_capture_pkg::stg_capture cap[PORTS];
    int target;
    int records;
    int loops;
    longint period;
    longint run_ns;
    fixed_t start;
    target = $test$plusargs("long") ? 20_000 : 2_000;
    records = 250;
    loops = (target + records - 1) / records + 1;
    boot();
    rp_models();
    template_l2(0, none);
    mem.set_latency(391, 100);
    mem.set_stalls(10, 5);
    mem.set_interleave(1);
    mem.clear_counters();
    for (int p = 0; p < PORTS; p++) begin
      rp_divert[p] = 1;
      write_stream_desc(be_stream_cfg(40 + p, p, 0, 64, 600));
    end
    commit_streams(8_000);
    for (int p = 0; p < PORTS; p++) begin
      cap[p] = new();
      cap[p].line_rate(records, 64, 600, 80 + p, 0, stg_capture_pkg::UDP_PAYLOAD_OFF, 40);
      cap[p].records[0].ts = 1;
    end
    period = cap[0].line_rate_period_ns(40);
    for (int p = 1; p < PORTS; p++) if (cap[p].line_rate_period_ns(40) > period) period = cap[p].line_rate_period_ns(40);
    period = (period + 64 + 63) / 64 * 64;
    run_ns = longint'(loops) * period;
    watchdog_words = 300_000 + run_ns * 100 / 256;
    for (int p = 0; p < PORTS; p++) begin
      rp_prepare(p, cap[p], rp_setup(64'h100_0000 * (p + 1), cap[p], '0, (p == PORTS - 1) ? 0 : loops, period));
    end
    start = rp_grid_start(20_000);
    for (int p = 0; p < PORTS; p++) rp_arm_at(p, start);
    for (int p = 0; p < PORTS; p++) enable_slot(p, 0, 40 + p, 0, 24, 4_096, 0, 0, 600);

    // a forward step a third of the way in, a backward one at two thirds, a stop near the end
    rp_run_until(start + ns_fixed(run_ns / 3));
    rp_step(1_500);
    rp_run_until(start + ns_fixed(2 * run_ns / 3));
    rp_step(-2_500);
    rp_run_until(start + ns_fixed(run_ns - period / 2));
    rp_stop(PORTS - 1);
    for (int p = 0; p < PORTS; p++) rp_wait_end_only(p, run_ns);
    for (int p = 0; p < PORTS; p++) disable_slot(p, 0);
    rp_run_ns(10_000);
    rp_check_timestamps(rp_ts_expected());
    for (int p = 0; p < PORTS; p++) begin
      longint flushed;
      rp_end_check(p);
      port_counter(p, S_RP_FLUSHED, flushed);
      $display("FIGURE rp_exact port %0d frames %0d late %0d exact %0d flushed %0d background %0d loops %0d", p,
               rp_frames[p], rp_late[p], rp_exact[p], flushed, rp_be_frames[p], (p == PORTS - 1) ? 0 : loops);
      expect_true(rp_frames[p] >= target, $sformatf("port %0d sent %0d replay frames, %0d wanted", p, rp_frames[p],
                                                    target));
      expect_true(rp_late[p] == 0, $sformatf("port %0d: %0d replay frames late beside background traffic", p,
                                             rp_late[p]));
      expect_true(rp_be_frames[p] > 0, $sformatf("port %0d: no background frame", p));
    end
    rp_memory_figure("rp_exact");
  endtask

  task automatic run_replay_test(string name);
    fork
`ifndef STG_TB_SKIP_rp_review1
      if (chosen(name, "rp_review1")) test_rp_review1();
`endif
`ifndef STG_TB_SKIP_rp_review2
      if (chosen(name, "rp_review2")) test_rp_review2();
`endif
`ifndef STG_TB_SKIP_rp_review3
      if (chosen(name, "rp_review3")) test_rp_review3();
`endif
`ifndef STG_TB_SKIP_rp_review4
      if (chosen(name, "rp_review4")) test_rp_review4();
`endif
`ifndef STG_TB_SKIP_rp_review5
      if (chosen(name, "rp_review5")) test_rp_review5();
`endif
`ifndef STG_TB_SKIP_rp_refusals
      if (chosen(name, "rp_refusals")) test_rp_refusals();
`endif
`ifndef STG_TB_SKIP_rp_arm_race
      if (chosen(name, "rp_arm_race")) test_rp_arm_race();
`endif
`ifndef STG_TB_SKIP_rp_stop
      if (chosen(name, "rp_stop")) test_rp_stop();
`endif
`ifndef STG_TB_SKIP_rp_format_errors
      if (chosen(name, "rp_format_errors")) test_rp_format_errors();
`endif
`ifndef STG_TB_SKIP_rp_bus_errors
      if (chosen(name, "rp_bus_errors")) test_rp_bus_errors();
`endif
`ifndef STG_TB_SKIP_rp_reset_core_mid
      if (chosen(name, "rp_reset_core_mid")) test_rp_reset_core_mid();
`endif
`ifndef STG_TB_SKIP_rp_reset_host_mid
      if (chosen(name, "rp_reset_host_mid")) test_rp_reset_host_mid();
`endif
`ifndef STG_TB_SKIP_rp_analyzer
      if (chosen(name, "rp_analyzer")) test_rp_analyzer();
`endif
`ifndef STG_TB_SKIP_rp_timestamps
      if (chosen(name, "rp_timestamps")) test_rp_timestamps();
`endif
`ifndef STG_TB_SKIP_rp_background
      if (chosen(name, "rp_background")) test_rp_background();
`endif
`ifndef STG_TB_SKIP_rp_short_period
      if (chosen(name, "rp_short_period")) test_rp_short_period();
`endif
`ifndef STG_TB_SKIP_rp_line_rate
      if (chosen(name, "rp_line_rate")) test_rp_line_rate();
`endif
`ifndef STG_TB_SKIP_rp_mixed_lengths
      if (chosen(name, "rp_mixed_lengths")) test_rp_mixed_lengths();
`endif
`ifndef STG_TB_SKIP_rp_exact
      if (chosen(name, "rp_exact")) test_rp_exact();
`endif
    join
    if (test_found) rp_account();
  endtask
