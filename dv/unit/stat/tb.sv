module tb;
  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam stg_cfg_t CFG = '{
    ports: 4,
    streams: 1024,
    entries: 8192,
    templates: 512,
    stage_bytes: 16384,
    be_slots: 8,
    ts_depth: 48,
    lookahead_ns: 4000,
    replay_buf_bytes: 32768,
    replay_addr_w: 48,
    replay_burst: 16
  };
  localparam int P = CFG.ports;
  localparam int S = CFG.streams;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int RESPONSE_LIMIT = 300;
  localparam int FLUSH_QUEUE = CFG.stage_bytes / 64 + 16;
  localparam int FLUSH_BURST = 272;
  localparam int ONE_US_CYCLES = 390;
  localparam int PORT_COUNTERS = 12;

  typedef longint unsigned row_t[4];

  logic clk;
  logic rst_n;
  stg_reg_req_t reg_req;
  stg_reg_rsp_t reg_rsp;
  logic [P-1:0] launch_evt_valid;
  stg_launch_evt_t [P-1:0] launch_evt;
  logic [P-1:0] flush_evt_valid;
  stg_flush_evt_t [P-1:0] flush_evt;
  logic [P-1:0] flush_evt_ready;
  logic [P-1:0] skip_evt;
  logic [P-1:0] drop_evt;
  logic ts_event;

  stg_stat #(
    .CFG(CFG)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .launch_evt_valid(launch_evt_valid),
    .launch_evt(launch_evt),
    .flush_evt_valid(flush_evt_valid),
    .flush_evt(flush_evt),
    .flush_evt_ready(flush_evt_ready),
    .skip_evt(skip_evt),
    .drop_evt(drop_evt),
    .ts_event(ts_event)
  );

  int errors = 0;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test did not finish");
      $finish;
    end
  end

  // stimulus controls
  bit traffic_on = 0;
  int launch_gap_max = 20;
  int hot_streams = 8;
  int ts_percent = 0;
  int replay_percent = 0;
  int flush_replay_percent = 0;
  int replay_launches = 0;
  int replay_flushes = 0;
  int be_flushes = 0;
  int ts_replay_popped = 0;
  int ts_plain_popped = 0;
  bit flush_start = 0;
  bit flush_full = 0;
  int flush_spacing = 0;
  longint last_flush_cycle = 0;
  bit aligned_same_stream = 0;
  int flush_length = 0;
  int flush_parity = -1;
  bit flush_spread = 0;
  longint last_accept_cycle[P];
  longint last_flush_issue_cycle[P];
  longint refused_cycles = 0;
  int flushed_streams[$];

  // model
  longint unsigned live_model[int][4];
  longint unsigned snap_model[int][4];
  int snapshots = 0;
  longint unsigned port_model[P][PORT_COUNTERS];
  typedef struct {
    bit flush;
    int stream;
    int len;
    bit late;
  } update_t;
  update_t pending_updates[P][$];
  update_t pending_flushes[P][$];
  typedef struct {
    int stream;
    longint unsigned seq;
    longint unsigned sec;
    longint unsigned ns;
    bit late;
    bit replay;
  } ts_entry_t;
  ts_entry_t ts_sent[P][$];
  int ts_popped[P];
  longint unsigned read_expected[4];
  bit read_seen;
  longint updates_applied = 0;
  int flush_drain_cycles = 0;
  longint same_stream_back_to_back = 0;
  int last_issue_stream = -1;
  longint last_issue_cycle = -10;

  // reads show the latest snapshot, and a reset counts as a snapshot of zeros
  function automatic longint unsigned model_value(int stream, int counter);
    return snap_model.exists(stream) ? snap_model[stream][counter] : 0;
  endfunction

  // flushed streams: the hot set, or any stream, of one parity when flush_parity is set
  function automatic int next_flush_stream(int hot);
    int stream;
    stream = flush_spread ? $urandom_range(0, S - 1) : $urandom_range(0, hot - 1);
    if (flush_parity >= 0) begin
      stream = (stream & ~1) | flush_parity;
    end
    return stream;
  endfunction

  // event generators, one per port, at most one launch per eight cycles
  for (genvar p = 0; p < P; p++) begin : g_port
    int gap;
    longint unsigned seq;
    int flush_left;
    int flush_stream;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        launch_evt_valid[p] <= 1'b0;
        launch_evt[p] <= '0;
        flush_evt_valid[p] <= 1'b0;
        flush_evt[p] <= '0;
        skip_evt[p] <= 1'b0;
        drop_evt[p] <= 1'b0;
        gap = 8;
        seq = 0;
        flush_left = 0;
      end else begin
        launch_evt_valid[p] <= 1'b0;
        flush_evt_valid[p] <= 1'b0;
        skip_evt[p] <= 1'b0;
        drop_evt[p] <= 1'b0;
        if (gap > 0) begin
          gap--;
        end
        if (traffic_on && gap == 0 && (aligned_same_stream ? (cycle % 8 == 0) : 1)) begin
          stg_launch_evt_t event_value;
          int stream;
          bit replay;
          stream = aligned_same_stream ? 5 : ($urandom_range(0, 3) == 0 ? $urandom_range(0, S - 1) :
                                              $urandom_range(0, hot_streams - 1));
          // a replay frame carries stream 0 and its tag in place of the sequence number
          replay = $urandom_range(0, 99) < replay_percent;
          if (replay) stream = 0;
          event_value.port = PORT_W'(p);
          event_value.stream = STREAM_W'(stream);
          event_value.len = LEN_W'($urandom_range(0, 7) == 0 ? $urandom_range(64, 9216) : 64);
          event_value.be = !replay && $urandom_range(0, 3) == 0;
          event_value.late = $urandom_range(0, 4) == 0;
          event_value.ts_flag = $urandom_range(0, 99) < ts_percent;
          event_value.seq = replay ? SEQ_W'($urandom) : SEQ_W'(seq);
          event_value.launch = '{sec: 48'(cycle / 1000), ns: 32'((cycle % 1000) * 1000 + p)};
          event_value.replay = replay;
          if (!replay) seq++;
          launch_evt_valid[p] <= 1'b1;
          launch_evt[p] <= event_value;
          port_model[p][0]++;
          port_model[p][1] += event_value.len;
          port_model[p][2] += event_value.late;
          port_model[p][4] += event_value.be;
          if (replay) begin
            port_model[p][8]++;
            port_model[p][9] += event_value.len;
            port_model[p][10] += event_value.late;
            replay_launches++;
          end else begin
            pending_updates[p].push_back('{0, stream, int'(event_value.len), event_value.late});
          end
          if (event_value.ts_flag) begin
            ts_sent[p].push_back('{stream, event_value.seq, event_value.launch.sec,
                                 event_value.launch.ns, event_value.late, replay});
          end
          gap = aligned_same_stream ? 8 : $urandom_range(8, launch_gap_max);
        end
        if (flush_start) begin
          flush_left = flush_length > 0 ? flush_length
              : flush_full ? 256 : $urandom_range(1, 256);
          flush_stream = next_flush_stream(hot_streams);
        end

        // a refused event is held until the queue takes it
        if (flush_evt_valid[p] && flush_evt_ready[p]) begin
          if (flush_evt[p].replay) begin
            port_model[p][11]++;
            replay_flushes++;
          end else begin
            pending_flushes[p].push_back('{1, int'(flush_evt[p].stream), 0, 0});
            be_flushes += int'(flush_evt[p].be);
          end
          last_flush_cycle = cycle;
          last_accept_cycle[p] = cycle;
          port_model[p][3]++;
        end else if (flush_evt_valid[p]) begin
          flush_evt_valid[p] <= 1'b1;
          refused_cycles++;
        end
        if ((!flush_evt_valid[p] || flush_evt_ready[p]) && flush_left > 0
            && (flush_spacing == 0 || $urandom_range(0, flush_spacing) == 0)) begin
          flush_left--;
          flush_evt_valid[p] <= 1'b1;
          if ($urandom_range(0, 99) < flush_replay_percent) begin
            flush_evt[p] <= '{stream: '0, len: LEN_W'(64), seq_state: '0, replay: 1'b1, be: 1'b0};
          end else begin
            // a flushed background frame counts as any other
            flush_evt[p] <= '{stream: STREAM_W'(flush_stream), len: LEN_W'(64), seq_state: '0,
                              replay: 1'b0, be: (flush_left % 3 == 0)};
          end
          if (flush_spread || $urandom_range(0, 2) == 0) begin
            flush_stream = next_flush_stream(hot_streams);
          end
        end
        if (traffic_on && $urandom_range(0, 30) == 0) begin
          skip_evt[p] <= 1'b1;
          port_model[p][5]++;
        end
        if (traffic_on && $urandom_range(0, 30) == 0) begin
          drop_evt[p] <= 1'b1;
          port_model[p][6]++;
        end
      end
    end
  end

  // update order as the pipelines take it; each must be the oldest of its port
  function automatic void note_read(int stream);
    for (int c = 0; c < 4; c++) begin
      read_expected[c] = model_value(stream, c);
    end
    read_seen = 1;
  endfunction

  function automatic void apply_update(bit flush, int stream, int port, int len, bit late);
    bit matched;
    // the port taken is read from the arbiter, so each port's order is checked exactly
    if (flush) begin
      matched = pending_flushes[port].size() > 0 && pending_flushes[port][0].stream == stream;
      if (matched) begin
        void'(pending_flushes[port].pop_front());
      end
    end else begin
      matched = pending_updates[port].size() > 0 && pending_updates[port][0].stream == stream
          && pending_updates[port][0].len == len && pending_updates[port][0].late == late;
      if (matched) begin
        void'(pending_updates[port].pop_front());
      end
    end
    if (!matched) begin
      $error("update of stream %0d (flush %0d) from port %0d is not that port's oldest event",
             stream, flush, port);
      errors++;
    end
    if (!live_model.exists(stream)) begin
      live_model[stream] = '{0, 0, 0, 0};
    end
    if (flush) begin
      live_model[stream][3]++;
      flushed_streams.push_back(stream);
      if (flushed_streams.size() > 64) begin
        void'(flushed_streams.pop_front());
      end
    end else begin
      live_model[stream][0]++;
      live_model[stream][1] += len;
      live_model[stream][2] += late;
      if (stream == last_issue_stream && cycle - last_issue_cycle <= 2) begin
        same_stream_back_to_back++;
      end
      last_issue_stream = stream;
      last_issue_cycle  = cycle;
    end
    updates_applied++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.snapshot) begin
        snap_model = live_model;
        snapshots++;
      end
      if (u_dut.launch_issue_valid) begin
        if (u_dut.launch_issue_read) begin
          note_read(int'(u_dut.launch_issue_stream));
        end else begin
          apply_update(0, int'(u_dut.launch_issue_stream), int'(u_dut.launch_pick),
                       int'(u_dut.launch_issue_len), u_dut.launch_issue_late);
        end
      end
      if (u_dut.flush_read_issue) begin
        note_read(int'(u_dut.strm_read_stream));
      end else begin
        for (int p = 0; p < P; p++) begin
          if (u_dut.flush_issue_valid[p]) begin
            apply_update(1, int'(u_dut.flush_issue_stream[p]), p, 0, 0);
            last_flush_issue_cycle[p] = cycle;
          end
        end
      end
    end
  end

  // the flush queue refuses an event only when it holds a full queue of events not yet counted
  bit was_running = 0;
  always @(negedge clk) begin
    if (rst_n && was_running) begin
      for (int p = 0; p < P; p++) begin
        if (!flush_evt_ready[p] && pending_flushes[p].size() != FLUSH_QUEUE) begin
          $error("port %0d refused a flush event with %0d of %0d queued", p,
                 pending_flushes[p].size(), FLUSH_QUEUE);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if ((!rst_n || !was_running) && flush_evt_ready != '0) begin
      $error("flush_evt_ready %b in reset or at the first edge after it", flush_evt_ready);
      errors++;
    end
    was_running <= rst_n;
  end

  // register bus
  task automatic access (input bit write, input logic [21:0] addr, input logic [31:0] wdata,
                         output bit error, output logic [31:0] rdata, input bit at_once = 1'b0);
    int wait_cycles;
    if (!at_once) begin
      @(negedge clk);
    end
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    @(negedge clk);
    reg_req = '0;
    wait_cycles = 0;
    while (!reg_rsp.valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > RESPONSE_LIMIT) begin
        $error("no response to %06h", addr);
        errors++;
        break;
      end
    end
    error = reg_rsp.error;
    rdata = reg_rsp.rdata;
  endtask

  task automatic expect_error(bit write, logic [21:0] addr, string what);
    bit error;
    logic [31:0] rdata;
    access (write, addr, 0, error, rdata);
    if (!error) begin
      $error("%s: %06h answered without error", what, addr);
      errors++;
    end
  endtask

  task automatic read_word(logic [21:0] addr, output logic [31:0] rdata);
    bit error;
    access (0, addr, 0, error, rdata);
    if (error) begin
      $error("read of %06h answered error", addr);
      errors++;
    end
  endtask

  // a stream counter, low word then high word
  task automatic check_stream(int stream, int counter);
    logic [21:0] addr;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned expected;
    addr = WIN_STAT_STRM_BASE + 22'(stream * STAT_STRM_STRIDE + counter * 8);
    read_seen = 0;
    read_word(addr, low);
    if (!read_seen) begin
      $error("stream read of %0d never went through the pipeline", stream);
      errors++;
    end
    expected = read_expected[counter];
    read_word(addr + 4, high);
    if ({high, low} != expected) begin
      $error("stream %0d counter %0d: %016h, expected %016h", stream, counter, {high, low},
             expected);
      errors++;
    end
  endtask

  task automatic check_port(int port);
    for (int c = 0; c < PORT_COUNTERS; c++) begin
      logic [21:0] addr;
      logic [31:0] low;
      logic [31:0] high;
      addr = WIN_STAT_PORT_BASE + 22'(port * STAT_PORT_STRIDE + c * 8);
      read_word(addr, low);
      read_word(addr + 4, high);
      if ({high, low} != port_model[port][c]) begin
        $error("port %0d counter %0d: %016h, expected %016h", port, c, {high, low},
               port_model[port][c]);
        errors++;
      end
    end
  endtask

  // a time step flushes up to one staging buffer of frames on every port
  task automatic step_flush();
    @(negedge clk);
    flush_start = 1;
    @(negedge clk);
    flush_start = 0;
  endtask

  // a step that flushes a full buffer on every port while background frames keep the
  // wire busy (64-byte frames at line rate, one per 10.5 words)
  task automatic flush_stress(int spacing);
    int drain;
    launch_gap_max = 13;
    hot_streams = 64;
    ts_percent = 0;
    flush_spacing = spacing;
    traffic_on = 1;
    repeat (200) @(negedge clk);
    flush_full = 1;
    step_flush();
    flush_full = 0;
    repeat (300) @(negedge clk);
    drain = 0;
    while (pending_flushes[0].size() + pending_flushes[1].size() + pending_flushes[2].size()
           + pending_flushes[3].size() != 0) begin
      @(negedge clk);
      drain++;
    end
    flush_drain_cycles = int'(cycle - last_flush_cycle);
    traffic_on = 0;
    flush_spacing = 0;
    launch_gap_max = 20;
    hot_streams = 8;
  endtask

  // a step on every port at once, one flush a cycle a port, with a snapshot and reads in mid-burst
  task automatic flush_burst(int length, int parity, bit mid_snapshot, output int worst_lag);
    bit busy;
    flush_spread = 1;
    flush_parity = parity;
    flush_length = length;
    for (int p = 0; p < P; p++) begin
      last_accept_cycle[p] = cycle;
      last_flush_issue_cycle[p] = cycle;
    end
    step_flush();
    if (mid_snapshot) begin
      repeat ($urandom_range(20, length / 2)) @(negedge clk);
      snapshot();
      for (int i = 0; i < 4; i++) begin
        check_stream(flushed_streams[$urandom_range(0, flushed_streams.size() - 1)], 3);
      end
    end
    busy = 1;
    while (busy) begin
      @(negedge clk);
      busy = 0;
      for (int p = 0; p < P; p++) begin
        busy |= pending_flushes[p].size() != 0 || flush_evt_valid[p];
      end
      busy |= g_port[0].flush_left + g_port[1].flush_left + g_port[2].flush_left
          + g_port[3].flush_left != 0;
    end
    worst_lag = 0;
    for (int p = 0; p < P; p++) begin
      if (last_flush_issue_cycle[p] - last_accept_cycle[p] > worst_lag) begin
        worst_lag = int'(last_flush_issue_cycle[p] - last_accept_cycle[p]);
      end
    end
    flush_spread = 0;
    flush_parity = -1;
    flush_length = 0;
  endtask

  // the model after a core reset: zero counters, a snapshot of zeros and nothing queued
  task automatic clear_model();
    live_model.delete();
    snap_model.delete();
    snapshots = 0;
    flushed_streams.delete();
    for (int p = 0; p < P; p++) begin
      pending_updates[p].delete();
      pending_flushes[p].delete();
      ts_sent[p].delete();
      ts_popped[p] = 0;
      for (int c = 0; c < PORT_COUNTERS; c++) begin
        port_model[p][c] = 0;
      end
    end
  endtask

  // a core reset in the middle of a burst, then a burst from the first cycle after it
  task automatic reset_mid_burst();
    bit error;
    logic [31:0] rdata;
    int lag;
    traffic_on = 1;
    flush_spread = 1;
    flush_length = FLUSH_BURST;
    step_flush();
    repeat ($urandom_range(30, 200)) @(negedge clk);
    rst_n = 1'b0;
    traffic_on = 0;
    flush_spread = 0;
    flush_length = 0;
    repeat (4) @(negedge clk);
    if (flush_evt_ready != '0 || reg_rsp.valid) begin
      $error("flush_evt_ready %b or a response in reset", flush_evt_ready);
      errors++;
    end
    clear_model();

    // the reset ends at this edge, and the read and the burst start in the first cycle after it
    rst_n = 1'b1;
    fork
      begin
        access (0, WIN_STAT_PORT_BASE + 22'(S_SNAPSHOT_STATUS), 0, error, rdata, 1'b1);
        if (error || rdata != 0) begin
          $error("snapshot status %0d, error %0d, in the first cycle after reset", rdata, error);
          errors++;
        end
      end
      begin
        flush_burst(FLUSH_BURST, -1, 1'b1, lag);
      end
    join
    if (lag > ONE_US_CYCLES) begin
      $error("flushes after the reset counted %0d cycles after the last one", lag);
      errors++;
    end
    quiesce();
    check_streams(8);
    for (int i = 0; i < 16; i++) begin
      check_stream(flushed_streams[$urandom_range(0, flushed_streams.size() - 1)], 3);
    end
    snapshot();
    for (int i = 0; i < 16; i++) begin
      check_stream(flushed_streams[$urandom_range(0, flushed_streams.size() - 1)], 3);
    end
    for (int p = 0; p < P; p++) begin
      check_port(p);
    end
  endtask

  task automatic quiesce();
    traffic_on = 0;
    repeat (4000) @(negedge clk);
    for (int p = 0; p < P; p++) begin
      if (pending_updates[p].size() != 0 || pending_flushes[p].size() != 0) begin
        $error("port %0d: %0d launches and %0d flushes never reached the counters", p,
               pending_updates[p].size(), pending_flushes[p].size());
        errors++;
      end
    end
  endtask

  task automatic check_streams(int count);
    for (int i = 0; i < count; i++) begin
      int stream;
      stream = i < hot_streams ? i : $urandom_range(0, S - 1);
      for (int c = 0; c < 4; c++) begin
        check_stream(stream, c);
      end
    end
  endtask

  task automatic snapshot();
    bit error;
    logic [31:0] rdata;
    access (1, WIN_STAT_PORT_BASE + 22'(S_SNAPSHOT), $urandom, error, rdata);
    if (error) begin
      $error("snapshot command refused");
      errors++;
    end
  endtask

  // timestamp fifo
  task automatic ts_pop_all(int expected_count);
    logic [31:0] count;
    logic [31:0] id;
    logic [31:0] value;
    bit error;
    logic [31:0] rdata;
    read_word(WIN_TS_BASE + 22'(T_STATUS), count);
    if (count != expected_count) begin
      $error("timestamp count %0d, expected %0d", count, expected_count);
      errors++;
    end
    for (int i = 0; i < count; i++) begin
      int port;
      ts_entry_t entry;
      read_word(WIN_TS_BASE + 22'(T_ID), id);
      port = int'(id[17:16]);
      if (ts_popped[port] >= ts_sent[port].size()) begin
        $error("timestamp of port %0d that was never sent", port);
        errors++;
      end else begin
        entry = ts_sent[port][ts_popped[port]];
        ts_popped[port]++;
        if (id[11:0] != 12'(entry.stream) || id[31] != entry.late || id[30] != entry.replay
            || id[29:18] != 0 || id[15:12] != 0) begin
          $error("timestamp id %08h, expected stream %0d late %0d replay %0d", id, entry.stream,
                 entry.late, entry.replay);
          errors++;
        end
        if (entry.replay) ts_replay_popped++;
        else ts_plain_popped++;
        read_word(WIN_TS_BASE + 22'(T_SEQ), value);
        if (value != 32'(entry.seq)) begin
          $error("timestamp seq %0d, expected %0d", value, entry.seq);
          errors++;
        end
        read_word(WIN_TS_BASE + 22'(T_SEC_HI), value);
        if (value != 32'(entry.sec >> 32)) begin
          $error("timestamp seconds high %08h", value);
          errors++;
        end
        read_word(WIN_TS_BASE + 22'(T_SEC_LO), value);
        if (value != 32'(entry.sec)) begin
          $error("timestamp seconds %0d, expected %0d", value, entry.sec);
          errors++;
        end
        read_word(WIN_TS_BASE + 22'(T_NS), value);
        if (value != 32'(entry.ns)) begin
          $error("timestamp ns %0d, expected %0d", value, entry.ns);
          errors++;
        end
      end
      access (1, WIN_TS_BASE + 22'(T_POP), 1, error, rdata);
      if (error) begin
        $error("pop refused with %0d entries left", count - i);
        errors++;
      end
      if (i == count - 1) begin
        @(negedge clk);
        if (ts_event) begin
          $error("ts_event still high after the last pop");
          errors++;
        end
      end else if (!ts_event) begin
        $error("ts_event low with entries left");
        errors++;
      end
    end
    read_word(WIN_TS_BASE + 22'(T_STATUS), count);
    if (count != 0) begin
      $error("timestamp count %0d after popping all", count);
      errors++;
    end
    expect_error(1, WIN_TS_BASE + 22'(T_POP), "pop of an empty fifo");
    for (int offset = T_ID; offset <= T_NS; offset += 4) begin
      read_word(WIN_TS_BASE + 22'(offset), id);
      if (id != 0) begin
        $error("head register %02h reads %08h with the fifo empty", offset, id);
        errors++;
      end
    end
  endtask

  // dropped timestamps: every port's entries after the ones kept
  task automatic check_ts_overflow();
    for (int p = 0; p < P; p++) begin
      port_model[p][7] += longint'(ts_sent[p].size() - ts_popped[p]);
      ts_sent[p].delete();
      ts_popped[p] = 0;
    end
  endtask

  // counters near the 32-bit boundary, planted in the memory behind the wrapper
  localparam int PLANTED = 11;
  localparam longint unsigned PLANTED_FRAMES = 64'hFFFF_FFFF;
  localparam longint unsigned PLANTED_BYTES = 64'h0000_0002_FFFF_FF00;

  task automatic high_word_latch();
    logic [21:0] addr;
    logic [31:0] low;
    logic [31:0] high;
    @(negedge clk);
    u_dut.g_bank[PLANTED%2].u_launch.u_live.g_flops.mem[PLANTED/2] = {
      64'd0, PLANTED_BYTES, PLANTED_FRAMES
    };
    u_dut.g_bank[PLANTED%2].u_launch.written[PLANTED/2] = 1'b1;
    live_model[PLANTED] = '{PLANTED_FRAMES, PLANTED_BYTES, 0, 0};
    snapshot();

    // a new snapshot between the two reads must not show in the high word
    addr = WIN_STAT_STRM_BASE + 22'(PLANTED * STAT_STRM_STRIDE);
    read_word(addr, low);
    @(negedge clk);
    launch_evt_valid[0] = 1'b1;
    launch_evt[0] = '{
      port: 0,
      stream: STREAM_W'(PLANTED),
      len: 14'd300,
      be: 0,
      late: 0,
      ts_flag: 0,
      seq: 0,
      launch: '0,
      replay: 0
    };
    pending_updates[0].push_back('{0, PLANTED, 300, 0});
    port_model[0][0]++;
    port_model[0][1] += 300;
    @(negedge clk);
    launch_evt_valid[0] = 1'b0;
    repeat (20) @(negedge clk);
    snapshot();
    read_word(addr + 4, high);
    if ({high, low} != PLANTED_FRAMES) begin
      $error("frames low then high: %08h_%08h, expected the held 00000000_ffffffff", high, low);
      errors++;
    end
    check_stream(PLANTED, 0);
    check_stream(PLANTED, 1);

    // a low read of another counter in between gives the current high word
    read_word(addr, low);
    read_word(WIN_STAT_PORT_BASE, low);
    read_word(addr + 4, high);
    if (high != 32'd1) begin
      $error("high word after another low read: %08h, expected the current 00000001", high);
      errors++;
    end
  endtask

  initial begin
    logic [31:0] rdata;
    bit error;
    reg_req = '0;
    // the reset falls after time zero so a random start state still sees the edge
    rst_n   = 1'b1;
    #1;
    rst_n = 1'b0;
    for (int p = 0; p < P; p++) begin
      ts_popped[p] = 0;
      for (int c = 0; c < PORT_COUNTERS; c++) begin
        port_model[p][c] = 0;
      end
    end
    repeat (5) @(negedge clk);

    // control state must be known while the reset is held
    if ($isunknown({u_dut.g_bank[0].u_launch.read_done, u_dut.g_bank[0].u_launch.write_pending,
                    u_dut.g_bank[0].g_flush[0].u_flush.read_done,
                    u_dut.g_bank[0].g_flush[3].u_flush.write_pending,
                    u_dut.g_bank[1].u_launch.read_done, u_dut.g_bank[1].u_launch.write_pending,
                    u_dut.g_bank[1].g_flush[2].u_flush.read_done,
                    u_dut.g_bank[1].g_flush[1].u_flush.write_pending, flush_evt_ready})) begin
      $error("counter bank control state unknown in reset");
      errors++;
    end
    if ($isunknown({reg_rsp.valid, ts_event, u_dut.host_state, u_dut.ts_settled})) begin
      $error("host or timestamp state unknown in reset");
      errors++;
    end
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // refused and unmapped accesses
    expect_error(0, WIN_STAT_STRM_BASE + 22'(S * STAT_STRM_STRIDE),
                 "stream past the configuration");
    expect_error(0, WIN_STAT_STRM_BASE + 22'h20, "unmapped stream word");
    expect_error(1, WIN_STAT_STRM_BASE, "write to a stream counter");
    expect_error(0, WIN_STAT_PORT_BASE + 22'(S_RP_FLUSHED + 8), "unmapped port word");
    expect_error(0, WIN_STAT_PORT_BASE + 22'(STAT_PORT_STRIDE - 4), "unmapped port word");
    expect_error(1, WIN_STAT_PORT_BASE, "write to a port counter");
    expect_error(0, WIN_TS_BASE + 22'h1C, "unmapped timestamp word");
    expect_error(1, WIN_TS_BASE + 22'(T_ID), "write to the timestamp head");

    // before any snapshot the reset counts as one of zeros
    traffic_on = 1;
    repeat (1000) @(negedge clk);
    quiesce();
    check_streams(8);
    snapshot();
    check_streams(8);

    // live counters, including back-to-back updates of one stream
    high_word_latch();
    traffic_on = 1;
    repeat (3000) @(negedge clk);
    aligned_same_stream = 1;
    repeat (800) @(negedge clk);
    aligned_same_stream = 0;
    step_flush();
    repeat (3000) @(negedge clk);
    quiesce();
    check_streams(24);
    snapshot();
    check_streams(24);
    for (int p = 0; p < P; p++) begin
      check_port(p);
    end

    // snapshots under traffic: every read shows the counters as they were at the command
    for (int round = 0; round < 6; round++) begin
      traffic_on = 1;
      if (round % 2 == 1) begin
        step_flush();
      end
      repeat ($urandom_range(200, 2000)) @(negedge clk);
      snapshot();
      for (int i = 0; i < 6; i++) begin
        int stream;
        stream = $urandom_range(0, hot_streams - 1);
        for (int c = 0; c < 4; c++) begin
          check_stream(stream, c);
        end
      end
    end
    quiesce();
    check_streams(12);
    snapshot();
    check_streams(24);
    read_word(WIN_STAT_PORT_BASE + 22'(S_SNAPSHOT_STATUS), rdata);
    if (rdata != snapshots) begin
      $error("snapshot count %0d, expected %0d", rdata, snapshots);
      errors++;
    end

    // timestamp fifo: fill past its depth, then pop everything
    read_word(WIN_TS_BASE + 22'(T_STATUS), rdata);
    if (rdata != 0 || ts_event) begin
      $error("timestamp fifo not empty at the start");
      errors++;
    end
    ts_percent = 100;
    traffic_on = 1;
    repeat (1000) @(negedge clk);
    quiesce();
    if (!ts_event) begin
      $error("ts_event low with a full fifo");
      errors++;
    end
    ts_pop_all(CFG.ts_depth);
    check_ts_overflow();
    for (int p = 0; p < P; p++) begin
      check_port(p);
    end

    // a second fill that stays below the depth
    ts_percent = 30;
    traffic_on = 1;

    // a read that arrives while the first entry moves to the head waits for it
    begin
      int waited;
      logic [31:0] id;
      int port;
      waited = 0;
      while (u_dut.ts_settled && waited < 300) begin
        @(negedge clk);
        waited++;
      end
      if (u_dut.ts_settled) begin
        $error("no timestamp reached the head of the empty fifo");
        errors++;
      end else begin
        access (0, WIN_TS_BASE + 22'(T_ID), 0, error, id, 1'b1);
        port = int'(id[17:16]);
        if (error || ts_sent[port].size() == 0 || id[11:0] != 12'(ts_sent[port][0].stream)
            || id[31] != ts_sent[port][0].late) begin
          $error("head read during its fetch answered %08h, error %0d", id, error);
          errors++;
        end
      end
    end
    repeat (300) @(negedge clk);
    quiesce();
    begin
      int sent;
      sent = 0;
      for (int p = 0; p < P; p++) begin
        sent += ts_sent[p].size();
      end
      ts_pop_all(sent > CFG.ts_depth ? CFG.ts_depth : sent);
    end
    check_ts_overflow();
    snapshot();
    check_streams(16);
    for (int p = 0; p < P; p++) begin
      check_port(p);
    end

    // replay frames count in the port counters and their own, never per stream, and push
    // timestamps with the replay bit, stream 0 and the tag
    replay_percent = 40;
    flush_replay_percent = 40;
    ts_percent = 20;
    traffic_on = 1;
    repeat (1500) @(negedge clk);
    step_flush();
    repeat (1500) @(negedge clk);
    quiesce();
    begin
      int sent;
      sent = 0;
      for (int p = 0; p < P; p++) begin
        sent += ts_sent[p].size();
      end
      ts_pop_all(sent > CFG.ts_depth ? CFG.ts_depth : sent);
    end
    check_ts_overflow();
    snapshot();
    check_streams(16);
    for (int p = 0; p < P; p++) begin
      check_port(p);
    end
    $display("stat: %0d replay launches, %0d replay flushes, %0d replay and %0d other timestamps popped",
             replay_launches, replay_flushes, ts_replay_popped, ts_plain_popped);
    if (replay_launches < 100 || replay_flushes < 20 || ts_replay_popped == 0 || ts_plain_popped == 0) begin
      $error("replay scenario too thin");
      errors++;
    end
    replay_percent = 0;
    flush_replay_percent = 0;
    ts_percent = 0;

    flush_stress(0);
    $display(
      "stat: 1,024 flushes in 256 cycles under line-rate launches counted %0d cycles after the last one",
      flush_drain_cycles);
    // at the rewind rate of about one flush a cycle over all ports, every flush is counted
    // within 1 us (391 cycles) of the last one
    flush_stress(3);
    $display(
      "stat: 1,024 flushes in about 1,000 cycles under line-rate launches counted %0d cycles after the last one",
      flush_drain_cycles);
    if (flush_drain_cycles > 391) begin
      $error("flushes counted %0d cycles after the rewind ended, more than 1 us",
             flush_drain_cycles);
      errors++;
    end
    quiesce();
    snapshot();
    check_streams(64);
    for (int p = 0; p < P; p++) begin
      check_port(p);
    end

    // bursts of a full staging buffer on every port: any streams, then all of one parity
    for (int parity = -1; parity <= 1; parity++) begin
      int lag;
      traffic_on = 1;
      flush_burst(FLUSH_BURST, parity, 1'b1, lag);
      $display("stat: %0d flushes a port, parity %0d, last counted %0d cycles after the last taken",
               FLUSH_BURST, parity, lag);
      if (lag > ONE_US_CYCLES) begin
        $error("flushes counted %0d cycles after the last one, more than 1 us", lag);
        errors++;
      end
      quiesce();
      for (int i = 0; i < 16; i++) begin
        check_stream(flushed_streams[$urandom_range(0, flushed_streams.size() - 1)], 3);
      end
      snapshot();
      for (int i = 0; i < 16; i++) begin
        check_stream(flushed_streams[$urandom_range(0, flushed_streams.size() - 1)], 3);
      end
      for (int p = 0; p < P; p++) begin
        check_port(p);
      end
    end

    // a burst longer than the queue on one parity fills it, and the queue holds the sender back
    begin
      int lag;
      refused_cycles = 0;
      traffic_on = 1;
      flush_burst(3 * FLUSH_QUEUE, 0, 1'b0, lag);
      $display("stat: %0d flushes a port on even streams, refused in %0d port cycles",
               3 * FLUSH_QUEUE, refused_cycles);
      if (refused_cycles == 0) begin
        $error("the flush queue never filled");
        errors++;
      end
      quiesce();
      snapshot();
      for (int i = 0; i < 16; i++) begin
        check_stream(flushed_streams[$urandom_range(0, flushed_streams.size() - 1)], 3);
      end
      for (int p = 0; p < P; p++) begin
        check_port(p);
      end
    end

    reset_mid_burst();

    $display("stat: %0d updates, %0d back-to-back updates of one stream", updates_applied,
             same_stream_back_to_back);
    if (same_stream_back_to_back < 10) begin
      $error("too few back-to-back updates of one stream");
      errors++;
    end
    $display("stat: %0d flushes of background frames", be_flushes);
    if (be_flushes == 0) begin
      $error("no background flush counted");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
