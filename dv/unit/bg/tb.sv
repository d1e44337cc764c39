module tb;

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_dv_pkg::time_at_or_after;

  localparam stg_cfg_t CFG = '{
      ports: 2,
      streams: 2048,
      entries: 1024,
      templates: 512,
      stage_bytes: 16384,
      be_slots: 8,
      ts_depth: 512,
      lookahead_ns: 4000,
      replay_buf_bytes: 32768,
      replay_addr_w: 48,
      replay_burst: 16
  };
  localparam int unsigned P = CFG.ports;
  localparam int unsigned WATCHDOG = 2_600_000;
  localparam longint PS_PER_CYCLE = 2560;
  localparam longint START_NS = 64'd41_999_000_000;
  localparam int unsigned RATE_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  stg_reg_req_t reg_req = '0;
  stg_reg_rsp_t reg_rsp;
  stg_time_t tl;
  logic [P-1:0] be_req_valid;
  stg_be_req_t [P-1:0] be_req;
  logic [P-1:0] be_req_ready = '0;
  logic [P-1:0] be_done_valid = '0;
  stg_be_done_t [P-1:0] be_done = '0;
  stg_next_t [P-1:0] stage_next = '0;
  stg_next_t [P-1:0] lane_next = '0;
  stg_next_t [P-1:0] strm_next = '0;
  stg_next_t [P-1:0] cal_next = '0;
  logic [P-1:0] be_head_valid = '0;
  logic [P-1:0][LEN_W-1:0] be_head_len = '0;
  logic [P-1:0][SLOT_W-1:0] be_head_slot = '0;
  logic [P-1:0] mac_start_ok;
  logic [P-1:0] be_grant;
  logic [P-1:0] be_purge;
  logic [P-1:0] lane_be_idle;
  logic [P-1:0] stage_be_quiet;
  logic [P-1:0] be_dropped;
  logic [P-1:0][NS_W-1:0] cal_cycle;
  logic [NS_W-1:0] cal_cycle_0 = '0;
  logic [P-1:0] cal_switch;
  logic cal_switch_0 = 1'b0;
  logic [P-1:0] be_start;
  logic [P-1:0] frame_start;
  logic [P-1:0][LEN_W-1:0] frame_len;
  logic [P-1:0][CFG.be_slots-1:0] be_admit;
  logic [P-1:0] be_take_valid;
  stg_be_take_t [P-1:0] be_take;

  // job pools of both ports: a job is offered when its slot admits it, and leaves when the lane
  // is ready
  logic [P-1:0] offer_valid = '0;
  stg_be_take_t [P-1:0] offer = '0;
  logic [P-1:0] lane_ready = '0;

  assign be_take_valid = offer_valid & lane_ready;
  assign be_take = offer;

  stg_bg #(
    .CFG(CFG)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .tl(tl),
    .be_req_valid(be_req_valid),
    .be_req(be_req),
    .be_req_ready(be_req_ready),
    .be_done_valid(be_done_valid),
    .be_done(be_done),
    .stage_next(stage_next),
    .lane_next(lane_next),
    .strm_next(strm_next),
    .cal_next(cal_next),
    .be_head_valid(be_head_valid),
    .be_head_len(be_head_len),
    .be_head_slot(be_head_slot),
    .mac_start_ok(mac_start_ok),
    .step_valid(bg_step.valid),
    .cal_cycle(cal_cycle),
    .cal_switch(cal_switch),
    .be_grant(be_grant),
    .be_purge(be_purge),
    .lane_be_idle(lane_be_idle),
    .stage_be_quiet(stage_be_quiet),
    .be_start(be_start),
    .be_dropped(be_dropped),
    .frame_start(frame_start),
    .frame_len(frame_len),
    .be_admit(be_admit),
    .be_take_valid(be_take_valid),
    .be_take(be_take)
  );

  // port 0 drives a real mac, so the guard band is judged on the wire it protects
  logic launch_valid = 1'b0;
  stg_launch_t launch = '0;
  logic word_valid = 1'b0;
  logic [WIRE_W-1:0] word = '0;
  logic [WIRE_W-1:0] gmii_txd;
  logic [7:0] gmii_txc;
  logic launch_evt_valid;
  stg_launch_evt_t launch_evt;

  stg_mac #(
    .CFG(CFG),
    .PORT(0)
  ) u_mac (
    .clk(clk),
    .rst_n(rst_n),
    .launch_valid(launch_valid),
    .launch(launch),
    .tl_epoch('0),
    .word_valid(word_valid),
    .word(word),
    .start_ok(mac_start_ok[0]),
    .gmii_txd(gmii_txd),
    .gmii_txc(gmii_txc),
    .launch_evt_valid(launch_evt_valid),
    .launch_evt(launch_evt)
  );

  // port 1 stands for a port whose wire is always free and runs no calendar
  assign mac_start_ok[1] = 1'b1;
  assign cal_cycle = {NS_W'(0), cal_cycle_0};
  assign cal_switch = {1'b0, cal_switch_0};

  always #2 clk = ~clk;
  initial #1 rst_n = 1'b0;

  int cycle = 0;
  int errors = 0;
  stg_step_t bg_step = '0;

  function automatic longint ns_at(int n);
    return START_NS + (longint'(n) * PS_PER_CYCLE) / 1000;
  endfunction

  // word time after the time steps so far
  longint step_offset = 0;

  function automatic longint word_ns(int n);
    return ns_at(n) + step_offset;
  endfunction

  function automatic stg_time_t to_time(longint total_ns);
    stg_time_t t;
    t.sec = SEC_W'(total_ns / 1_000_000_000);
    t.ns = NS_W'(total_ns % 1_000_000_000);
    return t;
  endfunction

  function automatic logic [255:0] admit_state(int p);
    case (p)
      0: return 256'({dut.g_port[0].u_engine.u_admit.jobs,
                      dut.g_port[0].u_engine.u_admit.queue_ns,
                      dut.g_port[0].u_engine.u_admit.inflight,
                      dut.g_port[0].u_engine.u_admit.started_q,
                      dut.g_port[0].u_engine.u_admit.wire_words,
                      dut.g_port[0].u_engine.u_admit.wire_ns_q,
                      dut.g_port[0].u_engine.u_admit.first_valid_q,
                      dut.g_port[0].u_engine.u_admit.admit_q,
                      dut.g_port[0].u_engine.u_admit.window_max,
                      dut.g_port[0].u_engine.u_admit.max_prev_q,
                      dut.g_port[0].u_engine.u_admit.period_count_q,
                      dut.g_port[0].u_engine.u_admit.learning,
                      dut.g_port[0].u_engine.u_admit.armed_q,
                      dut.g_port[0].u_engine.u_admit.sample_valid_q,
                      dut.g_port[0].u_engine.u_admit.floor_cur_q,
                      dut.g_port[0].u_engine.u_admit.group_count_q,
                      dut.g_port[0].u_engine.u_admit.window_floor,
                      dut.g_port[0].u_engine.be_purge,
                      dut.g_port[0].u_engine.too_long_q});
      default: return 256'({dut.g_port[1].u_engine.u_admit.jobs,
                            dut.g_port[1].u_engine.u_admit.queue_ns,
                            dut.g_port[1].u_engine.u_admit.inflight,
                            dut.g_port[1].u_engine.u_admit.started_q,
                            dut.g_port[1].u_engine.u_admit.wire_words,
                            dut.g_port[1].u_engine.u_admit.wire_ns_q,
                            dut.g_port[1].u_engine.u_admit.first_valid_q,
                            dut.g_port[1].u_engine.u_admit.admit_q,
                            dut.g_port[1].u_engine.u_admit.window_max,
                            dut.g_port[1].u_engine.u_admit.max_prev_q,
                            dut.g_port[1].u_engine.u_admit.period_count_q,
                            dut.g_port[1].u_engine.u_admit.learning,
                            dut.g_port[1].u_engine.u_admit.armed_q,
                            dut.g_port[1].u_engine.u_admit.sample_valid_q,
                            dut.g_port[1].u_engine.u_admit.floor_cur_q,
                            dut.g_port[1].u_engine.u_admit.group_count_q,
                            dut.g_port[1].u_engine.u_admit.window_floor,
                            dut.g_port[1].u_engine.be_purge,
                            dut.g_port[1].u_engine.too_long_q});
    endcase
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    tl <= to_time(word_ns(cycle));
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $finish;
    end
  end

  initial tl = to_time(ns_at(0));

  // The first present bound picks the guard band result. The pick is checked against the lowest
  // set bit of the valid flags presented a cycle before, and the fit against that bound alone.
  logic [3:0] presented_q;
  stg_next_t [3:0] bounds_seen_q;
  int pick_checks = 0;
  int pick_later_only = 0;
  bit pick_armed = 0;

  always @(posedge clk) begin
    logic [3:0] presented;
    logic [3:0] want_pick;
    bit want_fits;
    presented = {cal_next[0].valid, strm_next[0].valid, lane_next[0].valid, stage_next[0].valid};
    if (rst_n && pick_armed) begin
      want_pick = presented_q & (~presented_q + 4'd1);
      want_fits = 1'b1;
      for (int i = 0; i < 4; i++) begin
        if (want_pick[i]) begin
          want_fits = time_at_or_after(bounds_seen_q[i].sched, dut.g_port[0].u_engine.end_hold_q);
        end
      end
      if (dut.g_port[0].u_engine.source_first !== want_pick ||
          dut.g_port[0].u_engine.fits !== want_fits) begin
        $error("guard band pick %b fits %b, want %b %b from valid %b",
               dut.g_port[0].u_engine.source_first, dut.g_port[0].u_engine.fits, want_pick,
               want_fits, presented_q);
        errors++;
      end
      pick_checks++;
      if (presented_q[3] && presented_q[2:0] == '0) pick_later_only++;
    end
    pick_armed <= rst_n;
    presented_q <= presented;
    bounds_seen_q <= {cal_next[0], strm_next[0], lane_next[0], stage_next[0]};
  end

  // register access
  task automatic reg_access(bit write, int unsigned addr, logic [31:0] wdata, bit want_error,
                            logic [31:0] want_rdata, bit check_rdata);
    int waited = 0;
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: REG_ADDR_W'(addr), wdata: wdata};
    @(posedge clk);
    reg_req <= '0;
    while (!reg_rsp.valid && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    if (!reg_rsp.valid) begin
      $error("no response at %06x", addr);
      errors++;
    end else if (reg_rsp.error != want_error) begin
      $error("response error %0d at %06x, %0d expected", reg_rsp.error, addr, want_error);
      errors++;
    end else if (check_rdata && reg_rsp.rdata != want_rdata) begin
      $error("read %08x at %06x, %08x expected", reg_rsp.rdata, addr, want_rdata);
      errors++;
    end
  endtask

  function automatic int unsigned slot_addr(int port, int slot, int unsigned word_offset);
    return WIN_BG_BASE + port * BG_PORT_STRIDE + slot * BG_SLOT_STRIDE + word_offset;
  endfunction

  task automatic slot_write(int port, int slot, int unsigned word_offset, logic [31:0] value);
    reg_access(1, slot_addr(port, slot, word_offset), value, 0, 0, 0);
  endtask

  function automatic logic [31:0] ctrl_word(bit en, bit gap_mode, int stream);
    logic [31:0] value = '0;
    value[B_CTRL_EN] = en;
    value[B_CTRL_GAP_MODE] = gap_mode;
    value[B_CTRL_STREAM_LSB+:STREAM_W] = STREAM_W'(stream);
    return value;
  endfunction

  // Port 1: request stage model with random readiness and job latency, the pool, and a lane that
  // starts each frame a few cycles after it leaves the pool.
  typedef struct {
    int slot;
    int len;
    int stream;
  } pool_job_t;

  pool_job_t pool[P][$];
  pool_job_t staged_1[$];
  int staged_1_at[$];
  logic start_1 = 1'b0;
  int admit_seen[P][CFG.be_slots];
  bit pool_overflow[P];

  // the pool's choice: the oldest job admitted by its slot with no older job of its slot or stream
  function automatic int pool_pick(int port);
    for (int i = 0; i < pool[port].size(); i++) begin
      automatic bit blocked = 0;
      for (int j = 0; j < i; j++) begin
        if (pool[port][j].slot == pool[port][i].slot ||
            pool[port][j].stream == pool[port][i].stream) begin
          blocked = 1;
        end
      end
      if (!blocked && be_admit[port][pool[port][i].slot]) return i;
    end
    return -1;
  endfunction

  // offer, take and the lane's readiness of one port, called once a cycle
  task automatic pool_step(int port, output pool_job_t taken, output bit took);
    took = 0;
    if (pool[port].size() > BE_POOL_JOBS && !pool_overflow[port]) begin
      $error("port %0d pool holds %0d jobs", port, pool[port].size());
      pool_overflow[port] = 1;
      errors++;
    end
    for (int s = 0; s < CFG.be_slots; s++) begin
      // the admissions of a flush pass jobs on to be discarded
      if (be_admit[port][s] && !be_purge[port]) admit_seen[port][s]++;
    end
    if (offer_valid[port] && lane_ready[port]) begin
      for (int i = 0; i < pool[port].size(); i++) begin
        if (pool[port][i].slot == int'(offer[port].slot)) begin
          taken = pool[port][i];
          pool[port].delete(i);
          break;
        end
      end
      took = 1;
      offer_valid[port] <= 1'b0;
    end else if (!offer_valid[port]) begin
      automatic int i = pool_pick(port);
      if (i >= 0) begin
        offer_valid[port] <= 1'b1;
        offer[port] <= '{slot: SLOT_W'(pool[port][i].slot), len: LEN_W'(pool[port][i].len)};
      end
    end
  endtask
  int done_delay[$];
  stg_be_done_t done_queue[$];
  // stream each slot of port 1 names, and the holds of its lane and stage
  int stream_1[CFG.be_slots] = '{100, 101, 102, 103, 104, 105, 106, 107};
  bit lane_hold_1 = 0;
  bit stage_hold_1 = 0;
  logic lane_idle_1 = 1'b1;
  int discarded_1 = 0;
  longint bytes_made[CFG.be_slots];
  int requests_seen[CFG.be_slots];
  int jobs_made[CFG.be_slots];
  bit count_bytes = 0;

  // slots 6 and 7 belong to the directed tests, which answer them by hand or with the length
  // chosen here (0 for long frames)
  localparam int unsigned DIRECTED_SLOT = 6;
  bit directed_auto = 1;
  int directed_len = 0;
  int directed_waiting[$];

  function automatic int long_len();
    int pick = $urandom_range(0, 3);
    if (pick == 0) return LEN_MAX;
    if (pick == 1) return LEN_OVERSIZE;
    return $urandom_range(64, LEN_OVERSIZE);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      be_done_valid[1] <= 1'b0;
      offer_valid[1] <= 1'b0;
      lane_ready[1] <= 1'b0;
      start_1 <= 1'b0;
      done_queue.delete();
      done_delay.delete();
      pool[1].delete();
      staged_1.delete();
      staged_1_at.delete();
      lane_idle_1 <= 1'b1;
    end else begin
      be_done_valid[1] <= 1'b0;
      if (be_req_valid[1] && be_req_ready[1]) begin
        automatic stg_be_done_t d;
        d.slot = be_req[1].slot;
        d.dropped = ($urandom_range(0, 9) == 0);
        d.len = LEN_W'(d.slot == 4 ? 64 : $urandom_range(64, 1518));
        if (d.slot >= DIRECTED_SLOT) begin
          d.len = LEN_W'(directed_len != 0 ? directed_len : long_len());
        end
        if (be_req[1].stream != STREAM_W'(stream_1[be_req[1].slot])) begin
          $error("request for slot %0d names stream %0d", be_req[1].slot, be_req[1].stream);
          errors++;
        end
        if (d.slot >= DIRECTED_SLOT && !directed_auto) begin
          directed_waiting.push_back(int'(d.slot));
        end else begin
          done_queue.push_back(d);
          // slot 4 answers at any phase of the refill interval, so charges meet refills
          done_delay.push_back(cycle + (d.slot == 4 ? $urandom_range(2, 70)
                                                    : $urandom_range(2, 20)));
        end
        requests_seen[d.slot]++;
      end
      // a job made now reaches the pool at the end of the cycle, so it is offered a cycle later
      begin
        automatic pool_job_t job;
        automatic bit took;
        pool_step(1, job, took);
        lane_ready[1] <= ($urandom_range(0, 9) < 7);
        if (took) begin
          staged_1.push_back(job);
          staged_1_at.push_back(cycle + $urandom_range(2, 20));
        end
      end
      // jobs finish in any order, one a cycle
      foreach (done_queue[i]) begin
        if (done_delay[i] <= cycle) begin
          automatic stg_be_done_t d = done_queue[i];
          done_queue.delete(i);
          done_delay.delete(i);
          be_done_valid[1] <= 1'b1;
          be_done[1] <= d;
          if (count_bytes && !d.dropped) bytes_made[d.slot] += d.len;
          if (!d.dropped) begin
            jobs_made[d.slot]++;
            pool[1].push_back('{slot: int'(d.slot), len: int'(d.len), stream: 100 + int'(d.slot)});
          end
          break;
        end
      end
      be_req_ready[1] <= ($urandom_range(0, 9) < 7);
      start_1 <= 1'b0;
      // the lane discards every frame of a flush, and the port has no stage to flush
      if (be_purge[1]) begin
        discarded_1 += staged_1.size();
        staged_1.delete();
        staged_1_at.delete();
      end else if (staged_1.size() != 0 && staged_1_at[0] <= cycle) begin
        start_1 <= 1'b1;
        be_head_len[1] <= LEN_W'(staged_1[0].len);
        be_head_slot[1] <= SLOT_W'(staged_1[0].slot);
        void'(staged_1.pop_front());
        void'(staged_1_at.pop_front());
      end
      lane_idle_1 <= staged_1.size() == 0;
    end
  end

  assign lane_be_idle[1] = lane_idle_1 && !lane_hold_1;
  assign stage_be_quiet[1] = !stage_hold_1;

  // job made (or dropped) for the oldest request waiting on a directed slot
  task automatic answer_directed(int len, bit dropped);
    stg_be_done_t d;
    d.slot = SLOT_W'(directed_waiting.pop_front());
    d.len = LEN_W'(len);
    d.dropped = dropped;
    done_queue.push_back(d);
    done_delay.push_back(cycle);
  endtask

  // After a disable the flush lasts until every request outstanding is answered, those still
  // waiting for the request stage to take them included.
  task automatic answer_flush(int len);
    int waited = 0;
    while ((be_purge[1] || directed_waiting.size() != 0) && waited < 1000) begin
      if (directed_waiting.size() != 0) answer_directed(len, 0);
      @(posedge clk);
      waited++;
    end
    if (be_purge[1]) begin
      $error("flush of port 1 still running %0d cycles after a disable", waited);
      errors++;
    end
  endtask

  task automatic wait_directed(int count, int limit, output int waited);
    waited = 0;
    while (directed_waiting.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // port 0: staging model that follows the launch rule, feeding the mac
  typedef struct {
    longint sched_ns;
    int     target;
    int     len;
  } tt_frame_t;

  tt_frame_t tt_list[$];
  int tt_head = 0;
  bit tt_due_q = 0;

  // the start the sequencer decides in this cycle; port 1 starts nothing during a flush
  assign be_start[0] = be_head_valid[0] && mac_start_ok[0] && be_grant[0] && !tt_due_q;
  assign be_start[1] = start_1 && !be_purge[1];

  // The stage flushes the head during a background flush when its event queue has room, which it
  // has in most cycles, and not while its step sequence runs. A flush leaves the stage busy for a
  // few cycles while its rewind is applied. Port 1 shows no head, so it never flushes.
  logic flush_ready_0 = 1'b1;
  bit rewinding = 0;
  logic [2:0] rewind_busy_0 = '0;
  logic lane_idle_0 = 1'b1;
  assign be_dropped[0] = be_purge[0] && be_head_valid[0] && flush_ready_0 && !rewinding;
  assign be_dropped[1] = 1'b0;
  assign stage_be_quiet[0] = !be_head_valid[0] && rewind_busy_0 == '0;
  assign lane_be_idle[0] = lane_idle_0;

  // every start with its length, time-triggered ones included
  logic tt_due_now = 1'b0;
  logic [LEN_W-1:0] tt_len_now = '0;
  assign frame_start[0] = be_start[0] || (tt_due_now && mac_start_ok[0]);
  assign frame_len[0] = tt_due_now ? tt_len_now : be_head_len[0];
  assign frame_start[1] = be_start[1];
  assign frame_len[1] = be_head_len[1];
  bit lower_bounds = 0;
  int bounds_lowered = 0;
  bit step_event = 0;
  int be_in_rewind = 0;
  int tt_flushed = 0;
  int steps_done = 0;
  int be_len_next = 0;
  bit be_offer = 0;
  int be_pause = 0;
  int be_slot = 0;
  int words_left = 0;
  int tt_sent = 0;
  int tt_late = 0;
  int be_sent = 0;
  int be_last = 0;
  int idle_run = 0;
  int gap_samples = 0;
  longint gap_sum = 0;
  int gap_min_seen = 1 << 30;
  int gap_max_seen = 0;
  int gap_low = 0;
  int gap_high = 0;
  bit measure_gap = 0;
  bit fixed_gap = 0;
  int fixed_samples = 0;
  int fixed_wrong = 0;
  logic [31:0] gap_model = 32'h2545_F491;
  int gap_want = 0;
  int gap_mismatch = 0;
  int gap_slot = 1;
  int gap_min = 100;
  int gap_span = 301;

  // Port 0 answers requests in one of two ways. Directly, a request of be_slot is answered when
  // the head is free, and its job leaves the pool at once whatever the admission, so the guard
  // band sees the head frames it is given. Through the pool, every request is answered at once
  // with a length in its slot's range, the pool follows the admission, and the lane builds one
  // frame at a time and shows it at the head LANE_CYCLES plus a cycle per 16 bytes after its take.
  // This lane is faster than the engine's estimate, so a random gap slot alone on the wire starts
  // in the word its gap passes when the gap is longer than the build of its next frame.
  localparam int unsigned LANE_CYCLES = 8;
  int waiting_0[$];
  int waiting_stream_0[$];
  bit pool_mode = 0;
  int slot_len_min[CFG.be_slots];
  int slot_len_max[CFG.be_slots];
  int direct_state = 0;
  pool_job_t direct_job;
  pool_job_t staged_0[$];
  int staged_0_at[$];
  bit staged_0_late[$];
  int lane_free_at = 0;
  int started_frames[CFG.be_slots];
  // frames flushed at the head, and those with the jobs discarded by the lane
  int head_flushed[CFG.be_slots];
  int flushed_frames[CFG.be_slots];
  int head_stream_0 = 0;
  int started_stream[int];
  int flushed_stream[int];
  int last_flush_word = -1;
  // word in which the head frame came to the head, and that of the frame last flushed
  int head_word_0 = 0;
  int last_flush_head_word = -1;
  // windows after time-triggered frames: start word, first word the wire allows, and the window
  // from that word to the next frame
  int tt_start_word[int];
  int tt_free_word[int];
  int tt_window[int];
  int window_pending = -1;
  // window samples due: the first free word after a time-triggered start, and the window from
  // that word to the first bound presented in it
  typedef struct {
    int word;
    int window;
  } sample_t;
  sample_t samples_due[$];
  int samples_checked = 0;
  int samples_wrong = 0;
  int samples_cancelled = 0;
  // the window of the free word is registered twice before it shows as a sample
  localparam int unsigned SAMPLE_DELAY = 2;
  // samples of a lookahead after a change of the cycle time do not count, ceil(13 x 4,000 / 32)
  localparam int SETTLE_WORDS = (13 * CFG.lookahead_ns + 31) / 32;
  // requests of these streams are dropped by the request stage of port 0
  bit stream_dropped[int];
  int drop_words[int][$];
  int take_words[int][$];
  longint started_bytes[CFG.be_slots];
  int last_start[CFG.be_slots];
  int last_len[CFG.be_slots];
  // pool mode: each slot's pacing as written, and the reference random source of port 0
  bit slot_gap_active[CFG.be_slots];
  int slot_gap_min[CFG.be_slots];
  int slot_gap_span[CFG.be_slots];
  int slot_gap[CFG.be_slots];
  bit slot_counted[CFG.be_slots];
  bit gap_exact[CFG.be_slots];
  logic [31:0] source_0 = 32'h2545_F491;
  int gap_early = 0;
  int gap_late = 0;
  int gap_checked = 0;
  int gap_in_flight = 0;

  // a draw of the reference source for a slot, by the rule of the random gap
  function automatic void draw_0(int slot);
    source_0 = xorshift(source_0);
    slot_gap[slot] = slot_gap_min[slot] + int'((longint'(source_0) * slot_gap_span[slot]) >> 32);
  endfunction

  // window from the word time w to the first bound presented in that word, saturated at 8,191 ns
  function automatic int presented_window(stg_time_t w);
    stg_next_t bound[4] = '{stage_next[0], lane_next[0], strm_next[0], cal_next[0]};
    foreach (bound[i]) begin
      if (bound[i].valid) begin
        automatic longint ahead = longint'(bound[i].sched.sec) * 1_000_000_000 +
            longint'(bound[i].sched.ns) - longint'(w.sec) * 1_000_000_000 - longint'(w.ns);
        return ahead < 0 ? 0 : ahead > 8191 ? 8191 : int'(ahead);
      end
    end
    return 8191;
  endfunction

  // reference draw, written from the rule: three shifts of one 32-bit word
  function automatic logic [31:0] xorshift(logic [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
      word_valid <= 1'b0;
      be_head_valid[0] <= 1'b0;
      rewind_busy_0 <= '0;
      lane_idle_0 <= 1'b1;
      be_done_valid[0] <= 1'b0;
      be_req_ready[0] <= 1'b0;
      offer_valid[0] <= 1'b0;
      lane_ready[0] <= 1'b0;
      tt_due_now <= 1'b0;
      direct_state = 0;
      waiting_0.delete();
      waiting_stream_0.delete();
      pool[0].delete();
      staged_0.delete();
      staged_0_at.delete();
      staged_0_late.delete();
      lane_free_at = 0;
      window_pending = -1;
      samples_due.delete();
    end else begin
      // values seen now belong to the cycle just decided
      automatic int decided = cycle - 1;
      automatic bit tt_due = (tt_head < tt_list.size()) &&
          (tt_list[tt_head].sched_ns < word_ns(decided + 1));
      if (tt_due != tt_due_q) begin
        $error("time-triggered due %0d in cycle %0d, the start output had %0d", tt_due, decided,
               tt_due_q);
        errors++;
      end
      launch_valid <= 1'b0;
      word_valid <= 1'b0;
      be_done_valid[0] <= 1'b0;
      // a step drops the sample of a window not yet reached
      if (bg_step.valid && window_pending >= 0) begin
        samples_cancelled++;
        window_pending = -1;
      end
      if (window_pending >= 0 && mac_start_ok[0]) begin
        tt_free_word[window_pending] = decided;
        if (window_pending + 1 < tt_list.size()) begin
          tt_window[window_pending] = int'(tt_list[window_pending + 1].sched_ns - word_ns(decided));
        end
        samples_due.push_back('{word: decided, window: presented_window(tl)});
        window_pending = -1;
      end
      rewind_busy_0 <= (rewind_busy_0 != '0) ? rewind_busy_0 - 1'b1 : '0;
      if (be_dropped[0]) begin
        rewind_busy_0 <= 3'($urandom_range(0, 4));
        head_flushed[be_head_slot[0]]++;
        flushed_frames[be_head_slot[0]]++;
        if (!flushed_stream.exists(head_stream_0)) flushed_stream[head_stream_0] = 0;
        flushed_stream[head_stream_0]++;
        last_flush_word = decided;
        last_flush_head_word = head_word_0;
        be_head_valid[0] <= 1'b0;
        be_pause = 2;
      end
      flush_ready_0 <= ($urandom_range(0, 3) != 0);
      if (mac_start_ok[0]) idle_run++;
      if (words_left != 0) begin
        word_valid <= 1'b1;
        word <= {$urandom, $urandom};
        words_left--;
      end
      if (tt_due && mac_start_ok[0]) begin
        launch_valid <= 1'b1;
        launch <= '0;
        launch.rec.len <= LEN_W'(tt_list[tt_head].len);
        launch.rec.seq <= SEQ_W'(tt_head);
        launch.launch <= to_time(word_ns(decided));
        if (decided != tt_list[tt_head].target) begin
          $error("time-triggered frame %0d left in cycle %0d, its word is %0d", tt_head, decided,
                 tt_list[tt_head].target);
          errors++;
          tt_late++;
        end
        word_valid <= 1'b1;
        word <= {$urandom, $urandom};
        words_left = (tt_list[tt_head].len - 4 + 7) / 8 - 1;
        tt_start_word[tt_head] = decided;
        window_pending = tt_head;
        tt_head++;
        tt_sent++;
        idle_run = 0;
        // a direct head already made goes on, so that its take lasts one cycle
        if (direct_state != 0) direct_head();
      end else if (!tt_due && be_head_valid[0] && mac_start_ok[0] && be_grant[0]) begin
        launch_valid <= 1'b1;
        launch <= '0;
        launch.rec.be <= 1'b1;
        launch.rec.len <= be_head_len[0];
        launch.rec.slot <= be_head_slot[0];
        launch.launch <= to_time(word_ns(decided));
        word_valid <= 1'b1;
        word <= {$urandom, $urandom};
        words_left = (int'(be_head_len[0]) - 4 + 7) / 8 - 1;
        if (fixed_gap && int'(be_head_slot[0]) == gap_slot) begin
          fixed_samples++;
          if (decided - last_start[gap_slot] != (last_len[gap_slot] + 20 + 200 + 7) / 8) begin
            fixed_wrong++;
          end
        end
        if (measure_gap && int'(be_head_slot[0]) == gap_slot) begin
          // the gap has passed ceil((L + 20 + g) / 8) words after the previous start of the slot
          automatic int want_words;
          gap_model = xorshift(gap_model);
          gap_want = gap_min + int'((longint'(gap_model) * gap_span) >> 32);
          want_words = (last_len[gap_slot] + 20 + gap_want + 7) / 8;
          if (decided - last_start[gap_slot] != want_words) begin
            if (gap_mismatch < 3) begin
              $display("gap %0d: start %0d words after the last, %0d bytes drawn, %0d words due",
                       gap_samples, decided - last_start[gap_slot], gap_want, want_words);
            end
            gap_mismatch++;
          end
          gap_samples++;
          gap_sum += 8 * idle_run;
          if (8 * idle_run < gap_min_seen) gap_min_seen = 8 * idle_run;
          if (8 * idle_run > gap_max_seen) gap_max_seen = 8 * idle_run;
        end
        idle_run = 0;
        be_sent++;
        if (pool_mode && slot_gap_active[be_head_slot[0]]) begin
          automatic int slot = int'(be_head_slot[0]);
          automatic int want_words = (last_len[slot] + 20 + slot_gap[slot] + 7) / 8;
          // the first frame after a write counts from the write, which is not checked here
          if (slot_counted[slot]) begin
            gap_checked++;
            if (decided - last_start[slot] < want_words) begin
              $error("slot %0d started %0d words after its last frame, its gap needs %0d", slot,
                     decided - last_start[slot], want_words);
              gap_early++;
              errors++;
            end else if (gap_exact[slot] && decided - last_start[slot] != want_words) begin
              $error("slot %0d started %0d words after its last frame, alone it is due after %0d",
                     slot, decided - last_start[slot], want_words);
              gap_late++;
              errors++;
            end
          end
          slot_counted[slot] = 1;
          draw_0(slot);
        end
        started_frames[be_head_slot[0]]++;
        if (!started_stream.exists(head_stream_0)) started_stream[head_stream_0] = 0;
        started_stream[head_stream_0]++;
        started_bytes[be_head_slot[0]] += be_head_len[0];
        last_start[be_head_slot[0]] = decided;
        last_len[be_head_slot[0]] = int'(be_head_len[0]);
        if (rewinding) be_in_rewind++;
        be_last = decided;
        be_head_valid[0] <= 1'b0;
        be_pause = 2;
      end else if (!be_head_valid[0] && pool_mode) begin
        if (staged_0.size() != 0 && staged_0_at[0] <= cycle) begin
          be_head_valid[0] <= 1'b1;
          be_head_len[0] <= LEN_W'(staged_0[0].len);
          be_head_slot[0] <= SLOT_W'(staged_0[0].slot);
          head_stream_0 = staged_0[0].stream;
          head_word_0 = cycle;
          void'(staged_0.pop_front());
          void'(staged_0_at.pop_front());
          void'(staged_0_late.pop_front());
        end
      end else if (!be_head_valid[0] && (be_offer || direct_state != 0)) begin
        if (be_pause != 0) begin
          be_pause--;
        end else begin
          direct_head();
        end
      end
      port_0_requests();
      lane_idle_0 <= staged_0.size() == 0 && direct_state != 2;
      if (!mac_start_ok[0] && !launch_valid) idle_run = 0;
      tt_due_q = (tt_head < tt_list.size()) && (tt_list[tt_head].sched_ns < word_ns(cycle + 1));
      tt_due_now <= tt_due_q;
      tt_len_now <= tt_due_q ? LEN_W'(tt_list[tt_head].len) : '0;
      present_next();
    end
  end

  // During a flush a port grants no start, admits every slot and makes no request.
  logic [P-1:0] purge_q = '0;
  logic [P-1:0] req_valid_q = '0;
  logic [P-1:0] req_taken_q = '0;
  int purge_cycles[P];
  int purge_starts[P];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < P; p++) begin
        if (be_purge[p]) begin
          purge_cycles[p]++;
          if (be_grant[p] || be_admit[p] != '1) begin
            $error("port %0d flush with grant %0d and admission %b", p, be_grant[p], be_admit[p]);
            errors++;
          end
        end
        if (be_purge[p] && !purge_q[p]) purge_starts[p]++;
        if (purge_q[p] && be_req_valid[p] && (!req_valid_q[p] || req_taken_q[p])) begin
          $error("port %0d request for slot %0d made during a flush", p, be_req[p].slot);
          errors++;
        end
      end
    end
    purge_q <= rst_n ? be_purge : '0;
    req_valid_q <= be_req_valid;
    req_taken_q <= be_req_valid & be_req_ready;
  end

  // Every window sample of port 0 must be one that is due, with the window due, and a fixed
  // number of words after its free word.
  always @(posedge clk) begin
    if (rst_n) begin
      automatic int decided = cycle - 1;
      while (samples_due.size() != 0 && samples_due[0].word + SAMPLE_DELAY < decided) begin
        $error("no window sample for the free word %0d", samples_due[0].word);
        void'(samples_due.pop_front());
        samples_wrong++;
        errors++;
      end
      if (dut.g_port[0].u_engine.u_admit.sample_valid_q) begin
        if (samples_due.size() == 0) begin
          $error("window sample of %0d ns in word %0d with no free word after a time-triggered start",
                 dut.g_port[0].u_engine.u_admit.sample_q, decided);
          samples_wrong++;
          errors++;
        end else begin
          automatic sample_t due = samples_due.pop_front();
          if (decided - due.word != SAMPLE_DELAY ||
              int'(dut.g_port[0].u_engine.u_admit.sample_q) != due.window) begin
            $error("window sample of %0d ns in word %0d, %0d ns due from free word %0d",
                   dut.g_port[0].u_engine.u_admit.sample_q, decided, due.window, due.word);
            samples_wrong++;
            errors++;
          end
          samples_checked++;
        end
      end
    end
  end

  // The first period of the window maximum starts in the word after its first sample and lasts
  // ceil(13 C / 32) words, or 1,625 with no calendar, and learning ends with it and is shown two
  // words longer. The count starts again at a reset, a change of the calendar cycle or a calendar
  // switch, after which the samples of a lookahead (1,625 words) do not count. After a step the
  // period is not checked.
  int learn_first = -1;
  int learn_period = 0;
  int learn_changed = -1_000_000;
  bit learn_armed = 1;
  bit learning_seen_q = 1;
  logic [NS_W-1:0] cycle_seen_q = '0;
  int learn_checked = 0;
  int learn_checked_idle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      learn_first = -1;
      learn_armed = 1;
      learning_seen_q = 1;
      cycle_seen_q = '0;
    end else begin
      if (learning_seen_q && !dut.g_port[0].u_engine.learning && learn_armed) begin
        if (learn_first < 0 || cycle != learn_first + 3 + learn_period) begin
          $error("learning ended in word %0d, first sample in word %0d, period %0d words", cycle,
                 learn_first, learn_period);
          errors++;
        end
        learn_checked++;
        if (cycle_seen_q == '0) learn_checked_idle++;
        learn_armed = 0;
      end
      if (cal_cycle[0] != cycle_seen_q || cal_switch[0]) begin
        learn_armed = 1;
        learn_first = -1;
        learn_changed = cycle;
      end else if (bg_step.valid) begin
        learn_armed = 0;
      end else if (dut.g_port[0].u_engine.u_admit.sample_valid_q && learn_armed &&
                   learn_first < 0 && cycle > learn_changed + SETTLE_WORDS) begin
        learn_first = cycle;
        learn_period = period_cycles(int'(cal_cycle[0]));
      end
      learning_seen_q = dut.g_port[0].u_engine.learning;
      cycle_seen_q = cal_cycle[0];
    end
  end

  // window floor checks
  logic [P-1:0] in_sight_q = '0;
  logic [P-1:0][2:0] replay_seen_q = '0;
  int floor_checks = 0;
  int floor_above_max = 0;
  int replay_checks = 0;
  int replay_floor_wrong = 0;

  // a job the lane discards during a flush counts as flushed
  int discarded_0 = 0;

  function automatic void discard_0(pool_job_t job);
    flushed_frames[job.slot]++;
    if (!flushed_stream.exists(job.stream)) flushed_stream[job.stream] = 0;
    flushed_stream[job.stream]++;
    discarded_0++;
  endfunction

  // head frame of be_slot on demand: job made, then taken, then at the head
  task automatic direct_head();
    case (direct_state)
      0: begin
        foreach (waiting_0[i]) begin
          if (waiting_0[i] == be_slot) begin
            direct_job = '{slot: be_slot, len: be_len_next != 0 ? be_len_next : random_len(),
                           stream: 200 + be_slot};
            waiting_0.delete(i);
            waiting_stream_0.delete(i);
            be_done_valid[0] <= 1'b1;
            be_done[0] <= '{slot: SLOT_W'(be_slot), len: LEN_W'(direct_job.len), dropped: 1'b0};
            direct_state = 1;
            break;
          end
        end
      end
      1: begin
        offer_valid[0] <= 1'b1;
        offer[0] <= '{slot: SLOT_W'(direct_job.slot), len: LEN_W'(direct_job.len)};
        lane_ready[0] <= 1'b1;
        direct_state = 2;
      end
      default: begin
        offer_valid[0] <= 1'b0;
        lane_ready[0] <= 1'b0;
        if (be_purge[0]) begin
          discard_0(direct_job);
        end else begin
          be_head_valid[0] <= 1'b1;
          be_head_len[0] <= LEN_W'(direct_job.len);
          be_head_slot[0] <= SLOT_W'(direct_job.slot);
          head_stream_0 = direct_job.stream;
          head_word_0 = cycle;
        end
        direct_state = 0;
      end
    endcase
  endtask

  task automatic port_0_requests();
    pool_job_t job;
    pool_job_t taken;
    bit took;
    if (be_req_valid[0] && be_req_ready[0]) begin
      waiting_0.push_back(int'(be_req[0].slot));
      waiting_stream_0.push_back(int'(be_req[0].stream));
    end
    be_req_ready[0] <= 1'b1;
    if (pool_mode) begin
      // a job made now reaches the pool at the end of the cycle, so it is offered a cycle later
      pool_step(0, taken, took);
      if (waiting_0.size() != 0) begin
        job.slot = waiting_0.pop_front();
        job.len = $urandom_range(slot_len_min[job.slot], slot_len_max[job.slot]);
        job.stream = waiting_stream_0.pop_front();
        be_done_valid[0] <= 1'b1;
        if (stream_dropped.exists(job.stream)) begin
          be_done[0] <= '{slot: SLOT_W'(job.slot), len: LEN_W'(64), dropped: 1'b1};
          drop_words[job.stream].push_back(cycle);
        end else begin
          be_done[0] <= '{slot: SLOT_W'(job.slot), len: LEN_W'(job.len), dropped: 1'b0};
          pool[0].push_back(job);
        end
      end
      if (took && slot_gap_active[taken.slot]) begin
        automatic int own = 0;
        foreach (staged_0[i]) if (staged_0[i].slot == taken.slot) own++;
        if (be_head_valid[0] && int'(be_head_slot[0]) == taken.slot) own++;
        if (own != 0) begin
          $error("random gap slot %0d left the pool with %0d frames of its own in flight",
                 taken.slot, own);
          gap_in_flight++;
          errors++;
        end
      end
      if (took) begin
        take_words[taken.stream].push_back(cycle);
        staged_0.push_back(taken);
        staged_0_at.push_back(cycle + LANE_CYCLES + (taken.len + 15) / 16);
        staged_0_late.push_back(be_purge[0]);
        // a job taken during a flush is discarded at once, and the lane stays free
        if (!be_purge[0]) lane_free_at = cycle + (taken.len + 15) / 16;
      end
      // During a flush the lane discards every job taken during it, and of the others all but the
      // oldest, which it builds as if it had already asked for its lines.
      if (be_purge[0]) begin
        for (int i = staged_0.size() - 1; i >= 0; i--) begin
          if (staged_0_late[i] || i != 0) begin
            discard_0(staged_0[i]);
            staged_0.delete(i);
            staged_0_at.delete(i);
            staged_0_late.delete(i);
          end
        end
      end
      lane_ready[0] <= (lane_free_at <= cycle + 1);
    end
  endtask

  // A slot of port 0 in pool mode, written disabled first so that only the enabling write can
  // draw. frame lengths are chosen from [len_min, len_max].
  task automatic pool_slot(int slot, bit gap_mode, int rate, int depth, int gap_min_bytes,
                           int gap_max_bytes, int len_min, int len_max);
    pool_slot_stream(slot, 200 + slot, gap_mode, rate, depth, gap_min_bytes, gap_max_bytes,
                     len_min, len_max);
  endtask

  task automatic pool_slot_stream(int slot, int stream, bit gap_mode, int rate, int depth,
                                  int gap_min_bytes, int gap_max_bytes, int len_min, int len_max);
    slot_write(0, slot, B_CTRL, ctrl_word(0, gap_mode, stream));
    slot_write(0, slot, B_RATE, rate);
    slot_write(0, slot, B_DEPTH, depth);
    slot_write(0, slot, B_GAP, {16'(gap_max_bytes), 16'(gap_min_bytes)});
    slot_len_min[slot] = len_min;
    slot_len_max[slot] = len_max;
    slot_gap_min[slot] = gap_min_bytes;
    slot_gap_span[slot] = (gap_max_bytes < gap_min_bytes) ? 1 : gap_max_bytes - gap_min_bytes + 1;
    slot_counted[slot] = 0;
    slot_write(0, slot, B_CTRL, ctrl_word(1, gap_mode, stream));
    slot_gap_active[slot] = gap_mode;
    if (gap_mode) draw_0(slot);
  endtask

  // a disabled slot makes no draw
  task automatic pool_slot_off(int slot, bit gap_mode);
    slot_write(0, slot, B_CTRL, ctrl_word(0, gap_mode, 200 + slot));
    slot_gap_active[slot] = 0;
  endtask

  function automatic int jobs_of(int slot);
    int count = 0;
    for (int i = 0; i < pool[0].size(); i++) if (pool[0][i].slot == slot) count++;
    for (int i = 0; i < staged_0.size(); i++) if (staged_0[i].slot == slot) count++;
    if (be_head_valid[0] && int'(be_head_slot[0]) == slot) count++;
    return count;
  endfunction

  function automatic int jobs_of_stream(int stream);
    int count = 0;
    for (int i = 0; i < pool[0].size(); i++) if (pool[0][i].stream == stream) count++;
    for (int i = 0; i < staged_0.size(); i++) if (staged_0[i].stream == stream) count++;
    if (be_head_valid[0] && head_stream_0 == stream) count++;
    return count;
  endfunction

  function automatic int stream_started(int stream);
    return started_stream.exists(stream) ? started_stream[stream] : 0;
  endfunction

  function automatic int stream_flushed(int stream);
    return flushed_stream.exists(stream) ? flushed_stream[stream] : 0;
  endfunction

  // period of the window maximum in core cycles, for a calendar cycle in ns or none
  function automatic int period_cycles(int cycle_ns);
    return cycle_ns == 0 ? (13 * CFG.lookahead_ns + 31) / 32 : (13 * cycle_ns + 31) / 32;
  endfunction

  // the frames of a disabled slot leave within the limit
  task automatic drain(int slot, int limit);
    int waited = 0;
    while (jobs_of(slot) != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (jobs_of(slot) != 0) begin
      $error("%0d frames of disabled slot %0d still waiting after %0d cycles", jobs_of(slot), slot,
             limit);
      errors++;
    end
  endtask

  // The next frame is reported by the first part of the path that holds it. With lower_bounds
  // set, the first present bound drops below the frame by a random amount each cycle, so it falls
  // and rises while staying a lower bound. In the word of a step the calendar reports tl, and
  // while the rewind runs tl plus the lookahead.
  task automatic present_next();
    int held = tt_list.size() - tt_head;
    int split[4];
    stg_next_t entry[4];
    int index = tt_head;
    bit lowered = 0;
    for (int k = 0; k < 4; k++) begin
      split[k] = (held > 0) ? $urandom_range(0, 2) : 0;
      if (k == 3) split[k] = held;
      held -= split[k];
      entry[k] = '0;
      if (split[k] > 0) begin
        entry[k].valid = 1'b1;
        entry[k].sched = to_time(tt_list[index].sched_ns);
        if (lower_bounds && !lowered && $urandom_range(0, 2) != 0) begin
          entry[k].sched = to_time(tt_list[index].sched_ns - longint'($urandom_range(0, 3000)));
          bounds_lowered++;
        end
        lowered = 1;
      end
      index += split[k];
    end
    bg_step <= '{valid: step_event, epoch: '0};
    if (step_event) begin
      entry[3] = '{valid: 1'b1, sched: to_time(word_ns(cycle))};
      step_event = 0;
    end else if (rewinding) begin
      entry[3] = '{valid: 1'b1, sched: to_time(word_ns(cycle) + longint'(CFG.lookahead_ns))};
    end
    stage_next[0] <= entry[0];
    lane_next[0] <= entry[1];
    strm_next[0] <= entry[2];
    cal_next[0] <= entry[3];
  endtask

  function automatic int random_len();
    int pick = $urandom_range(0, 99);
    if (pick < 30) return 64;
    if (pick < 80) return $urandom_range(65, 600);
    if (pick < 97) return $urandom_range(600, 1518);
    return $urandom_range(1519, 9600);
  endfunction

  // a frame at the start of target's word, or anywhere inside it
  function automatic tt_frame_t tt_at(int target, int len, bit anywhere);
    tt_frame_t f;
    longint lo = word_ns(target);
    longint hi = word_ns(target + 1) - 1;
    f.target = target;
    f.len = len;
    f.sched_ns = anywhere ? lo + $urandom_range(0, int'(hi - lo)) : lo;
    return f;
  endfunction

  // a frame at a given time, in the word that contains it
  function automatic tt_frame_t tt_at_time(longint sched_ns, int len);
    tt_frame_t f;
    int target = int'((sched_ns - START_NS - step_offset) * 1000 / PS_PER_CYCLE);
    while (word_ns(target + 1) <= sched_ns) target++;
    while (word_ns(target) > sched_ns) target--;
    f.target = target;
    f.len = len;
    f.sched_ns = sched_ns;
    return f;
  endfunction

  // random time-triggered frames from a word on
  task automatic schedule_tt(int first, int frames);
    int target = first;
    for (int i = 0; i < frames; i++) begin
      automatic int len = random_len();
      target += $urandom_range(0, 3) == 0 ? $urandom_range(2000, 4000) : $urandom_range(0, 300);
      tt_list.push_back(tt_at(target, len, 1));
      target += 5 + len / 8;
    end
  endtask

  // A step flushes the frames not yet started and moves tl by amount from the next word on. The
  // rewind runs for the given words, after which frames come no earlier than a lookahead later.
  task automatic time_step(longint amount, int rewind_words);
    int steady = 0;

    // a background frame waits at the head, so a grant in the word of the step is possible
    while (steady < 4) begin
      @(negedge clk);
      steady = be_head_valid[0] ? steady + 1 : 0;
    end
    step_now(amount);
    repeat (rewind_words) @(posedge clk);
  endtask

  // called at a falling edge; the next word is the event word
  task automatic step_now(longint amount);
    step_offset += amount;
    tt_flushed += tt_list.size() - tt_head;
    tt_head = tt_list.size();
    tt_due_q = 0;
    tt_due_now <= 1'b0;
    step_event = 1;
    rewinding = 1;
    steps_done++;
  endtask

  task automatic rewind_end();
    @(negedge clk);
    rewinding = 0;
  endtask

  // a schedule starts only once the wire has gone quiet
  task automatic wait_wire_idle();
    be_offer = 0;
    while (be_head_valid[0] || idle_run < 30) @(posedge clk);
  endtask

  // the calendar stops once its frames have left
  task automatic wait_tt_done();
    while (tt_head < tt_list.size()) @(posedge clk);
    repeat (60) @(posedge clk);
    cal_cycle_0 <= '0;
  endtask

  task automatic wait_take(int slot);
    do @(negedge clk); while (!(be_take_valid[0] && int'(be_take[0].slot) == slot));
  endtask

  // time-triggered frames of 64 bytes every 2,500 ns from a word on, from a calendar of that cycle
  task automatic tt_every_2500(int first, int frames);
    cal_cycle_0 <= 2500;
    for (int i = 0; i < frames; i++) begin
      tt_list.push_back(tt_at(first + int'(longint'(i) * 2_500_000 / PS_PER_CYCLE), 64, 0));
    end
  endtask

  // Time-triggered frames of 9,216 bytes every 5,800 ns leave gaps of about 2,840 ns, in which no
  // 9,216-byte background frame fits (2,963 ns by the guard band). The background slot of such
  // frames must wait in the pool, and the slot of 64-byte frames beside it keep its rate.
  task automatic long_tt_case();
    int measured = 12_000;
    int frames_before;
    int jumbo_before;
    int tt_before;
    int first = cycle + int'(4_100_000 / PS_PER_CYCLE);
    for (int i = 0; i < 30; i++) begin
      tt_list.push_back(tt_at(first + int'(longint'(i) * 5_800_000 / PS_PER_CYCLE), 9216, 0));
    end
    cal_cycle_0 <= 5800;
    pool_slot(3, 0, 64, 2000, 0, 0, 64, 64);
    repeat (4000) @(posedge clk);
    frames_before = started_frames[3];
    tt_before = tt_sent;
    repeat (measured) @(posedge clk);
    $display("long time-triggered frames, slot 3 alone: %0d frames in %0d cycles, %0d time-triggered",
             started_frames[3] - frames_before, measured, tt_sent - tt_before);
    pool_slot(5, 0, 4000, 20_000, 0, 0, 9216, 9216);
    repeat (2000) @(posedge clk);
    frames_before = started_frames[3];
    jumbo_before = started_frames[5];
    tt_before = tt_sent;
    repeat (measured) @(posedge clk);
    $display("long time-triggered frames, slot 5 beside: slot 3 %0d frames, slot 5 %0d started and %0d flushed, %0d time-triggered",
             started_frames[3] - frames_before, started_frames[5] - jumbo_before,
             flushed_frames[5], tt_sent - tt_before);
    if (started_frames[3] - frames_before < 20) begin
      $error("a frame admitted during a long time-triggered frame held back the slot beside it");
      errors++;
    end
    if (admit_seen[0][5] != 0 || flushed_frames[5] != 0) begin
      $error("slot 5 admitted frames that fit no window");
      errors++;
    end
    pool_slot_off(3, 0);
    pool_slot_off(5, 0);
    wait_tt_done();
    drain(3, 20_000);
    drain(5, 20_000);
  endtask

  // A 9,216-byte frame leaves the pool with no time-triggered frame in sight, and a calendar
  // then shows its first frame 4,100 ns after the take, with one every 2,500 ns after it. The
  // frame cannot end before that first frame, and no later window fits it. The window maximum
  // learns the new calendar for one period from the first window after that frame, so the frame
  // waits at the head until then, and its flush starts within two periods. The flush also
  // discards the jobs in the pool. The slot of 64-byte frames beside it keeps its rate, and the
  // later 9,216-byte jobs wait in the pool.
  task automatic late_calendar_case();
    int measured = 12_000;
    int want = measured / 64;
    int frames_before;
    int first_tt;
    int learned;
    int flush_limit;
    int tt_first_index;
    pool_slot(3, 0, 64, 2000, 0, 0, 64, 64);
    repeat (2000) @(posedge clk);
    pool_slot(5, 0, 4000, 20_000, 0, 0, 9216, 9216);
    wait_take(5);
    tt_first_index = tt_list.size();
    tt_every_2500(cycle + int'(4_100_000 / PS_PER_CYCLE), 45);
    while (!tt_start_word.exists(tt_first_index)) @(posedge clk);
    first_tt = tt_start_word[tt_first_index];
    flush_limit = first_tt + 2 * period_cycles(2500) + 20;
    while (head_flushed[5] == 0 && cycle < flush_limit + 100) @(posedge clk);
    learned = tt_free_word.exists(tt_first_index) ?
        tt_free_word[tt_first_index] + period_cycles(2500) : flush_limit;
    $display("calendar after the take: first time-triggered frame in word %0d, window maximum learnt in word %0d, slot 5 frame at the head from word %0d, flushed in word %0d (limit %0d), %0d started",
             first_tt, learned, last_flush_head_word, last_flush_word, flush_limit,
             started_frames[5]);
    if (head_flushed[5] != 0 && last_flush_head_word >= first_tt) begin
      $error("the 9,216-byte frame was not at the head when the calendar's first frame started");
      errors++;
    end
    if (head_flushed[5] != 1 || last_flush_word > flush_limit || started_frames[5] != 0) begin
      $error("the 9,216-byte frame taken before the calendar was not flushed within two periods");
      errors++;
    end
    if (last_flush_word < learned) begin
      $error("the 9,216-byte frame was flushed while the window maximum was learning");
      errors++;
    end
    repeat (500) @(posedge clk);
    frames_before = started_frames[3];
    repeat (measured) @(posedge clk);
    $display("calendar after the take: slot 3 started %0d frames in %0d cycles (rate %0d), slot 5 %0d admitted cycles, %0d started, %0d flushed at the head, %0d discarded, %0d jobs waiting",
             started_frames[3] - frames_before, measured, want, admit_seen[0][5],
             started_frames[5], head_flushed[5], flushed_frames[5] - head_flushed[5], jobs_of(5));
    if (started_frames[3] - frames_before < want * 9 / 10) begin
      $error("a frame taken before the calendar appeared held back the slot beside it");
      errors++;
    end
    if (head_flushed[5] != 1 || started_frames[5] != 0 || jobs_of(5) == 0) begin
      $error("slot 5 sent or flushed frames that fit no window, or none waited");
      errors++;
    end
    pool_slot_off(3, 0);
    pool_slot_off(5, 0);
    wait_tt_done();
    drain(3, 20_000);
    drain(5, 20_000);
  endtask

  // A slot whose frames never fit waits 15 us, is disabled, and is enabled again 3 us later with
  // another stream of 64-byte frames. The disable starts a flush, in which its old jobs leave the
  // pool and are discarded, and the new stream is sent at its rate.
  task automatic reenable_case();
    int measured = 12_000;
    int want = measured / 64;
    int old_stream = 205;
    int new_stream = 231;
    int frames_before;
    int other_before;
    int off_cycle;
    int cleared_cycle;
    int purges_before;
    int tt_first_index = tt_list.size();
    tt_every_2500(cycle + int'(4_100_000 / PS_PER_CYCLE), 80);
    pool_slot(2, 0, 64, 2000, 0, 0, 64, 64);
    while (!tt_start_word.exists(tt_first_index)) @(posedge clk);
    repeat (2 * period_cycles(2500) + 20) @(posedge clk);
    pool_slot(5, 0, 4000, 20_000, 0, 0, 9216, 9216);
    repeat (5860) @(posedge clk);
    $display("slot of frames that never fit: %0d admitted cycles, %0d started, %0d jobs waiting",
             admit_seen[0][5], started_frames[5], jobs_of(5));
    if (admit_seen[0][5] != 0 || started_frames[5] != 0 || jobs_of(5) != 2) begin
      $error("frames that never fit were admitted, or fewer than two waited");
      errors++;
    end
    purges_before = purge_starts[0];
    pool_slot_off(5, 0);
    off_cycle = cycle;
    while (jobs_of_stream(old_stream) != 0 && cycle < off_cycle + 1170) @(posedge clk);
    cleared_cycle = cycle;
    while (cycle < off_cycle + 1170) @(posedge clk);
    pool_slot_stream(5, new_stream, 0, 64, 2000, 0, 0, 64, 64);
    if (purge_starts[0] == purges_before) begin
      $error("the disable of a slot with requests outstanding started no flush");
      errors++;
    end
    repeat (2000) @(posedge clk);
    frames_before = stream_started(new_stream);
    other_before = started_frames[2];
    repeat (measured) @(posedge clk);
    $display("slot enabled again with another stream: old jobs gone %0d cycles after the disable, %0d flushed and %0d started; new stream %0d frames in %0d cycles (rate %0d)",
             cleared_cycle - off_cycle, stream_flushed(old_stream), stream_started(old_stream),
             stream_started(new_stream) - frames_before, measured, want);
    if (jobs_of_stream(old_stream) != 0 || stream_flushed(old_stream) != 2 ||
        stream_started(old_stream) != 0) begin
      $error("the old jobs of a disabled slot were not passed on and flushed");
      errors++;
    end
    if (stream_started(new_stream) - frames_before < want * 9 / 10) begin
      $error("a slot enabled again after frames that never fit sent too little");
      errors++;
    end
    $display("slot 2 beside it: %0d frames in %0d cycles (rate %0d)",
             started_frames[2] - other_before, measured, want);
    if (started_frames[2] - other_before < want * 9 / 10) begin
      $error("the slot beside the one enabled again lost its rate");
      errors++;
    end
    pool_slot_off(2, 0);
    pool_slot_off(5, 0);
  endtask

  // Four slots leave frames that never fit in the pool and are then disabled. Their jobs are
  // discarded by the flush that the disable starts, and a slot enabled after that keeps its rate.
  task automatic full_pool_case();
    int measured = 12_000;
    int want = measured / 64;
    int frames_before;
    int never_fit;
    int flushed;
    int started;
    int owed;
    int filler[4] = '{5, 0, 1, 2};
    tt_every_2500(cycle + int'(4_100_000 / PS_PER_CYCLE), 80);
    foreach (filler[i]) pool_slot(filler[i], 0, 4000, 20_000, 0, 0, 9216, 9216);
    repeat (1000) @(posedge clk);
    foreach (filler[i]) pool_slot_off(filler[i], 0);
    // every job of the fillers is flushed, before the disable or after it
    repeat (4) @(posedge clk);
    owed = 0;
    foreach (filler[i]) owed += jobs_of(filler[i]) + flushed_frames[filler[i]];
    pool_slot(4, 0, 64, 2000, 0, 0, 64, 64);
    repeat (2000) @(posedge clk);
    frames_before = started_frames[4];
    repeat (measured) @(posedge clk);
    never_fit = 0;
    flushed = 0;
    started = 0;
    foreach (filler[i]) begin
      never_fit += jobs_of(filler[i]);
      flushed += flushed_frames[filler[i]];
      started += started_frames[filler[i]];
    end
    $display("slot enabled beside frames that never fit: %0d frames in %0d cycles (rate %0d), %0d jobs of disabled slots left, %0d of %0d flushed, %0d started",
             started_frames[4] - frames_before, measured, want, never_fit, flushed, owed, started);
    if (never_fit != 0 || flushed != owed || owed < 8 || started != 0) begin
      $error("the frames of disabled slots were not all flushed: %0d left, %0d of %0d flushed, %0d started",
             never_fit, flushed, owed, started);
      errors++;
    end
    if (started_frames[4] - frames_before < want * 9 / 10) begin
      $error("frames of disabled slots held back an enabled slot");
      errors++;
    end
    pool_slot_off(4, 0);
  endtask

  // frame starts and first admissions of port 0, by word
  int start_word_0 = -1;
  int start_len_0 = 0;
  int admit_word_0[CFG.be_slots];

  always @(posedge clk) begin
    if (rst_n && frame_start[0]) begin
      start_word_0 = cycle;
      start_len_0 = int'(frame_len[0]);
    end
    for (int s = 0; s < CFG.be_slots; s++) begin
      if (rst_n && be_admit[0][s] && !be_purge[0] && admit_word_0[s] < 0) admit_word_0[s] = cycle;
    end
  end

  function automatic int ceil_ns(int words);
    return (41 * words + 15) / 16;
  endfunction

  // A 9,216-byte time-triggered frame is on the wire with nothing scheduled after it, and a slot
  // of 9,216-byte frames waits in the pool. With no frame in sight the window maximum stays far
  // above D + 14, so the rule reduces to Q + D + 14 <= 4,000, and Q counts down with the rest of
  // the frame on the wire. The slot must admit in the first word whose previous word leaves R
  // small enough. For these lengths Q + D + 14 reaches 4,000 exactly, so the boundary itself is
  // checked.
  task automatic admit_bound_case();
    int slot = 1;
    int len = 9216;
    int dur = ceil_ns((len + 34) / 8);
    int rest_max = -1;
    int first;
    int want;
    int wire_words;
    int limit;
    wait_wire_idle();
    first = cycle + 100;
    tt_list.push_back(tt_at(first, len, 0));
    while (tt_head < tt_list.size()) @(posedge clk);
    @(posedge clk);
    admit_word_0[slot] = -1;
    pool_slot(slot, 0, 4000, 20_000, 0, 0, len, len);

    // R of word w - 1 is N - (w - 1 - s) from word s + 2 on
    while (ceil_ns(rest_max + 1) + dur + 14 <= 4000) rest_max++;
    wire_words = (start_len_0 + 34) / 8;
    want = start_word_0 + 1 + wire_words - rest_max;
    limit = want + 2000;
    $display("admission bound: frame of %0d bytes started in word %0d, R at most %0d, D %0d ns, first word %0d, boundary %0s",
             start_len_0, start_word_0, rest_max, dur, want,
             (ceil_ns(rest_max) + dur + 14 == 4000) ? "exact" : "not exact");
    while (jobs_of(slot) == 0 && cycle + 20 < want) @(posedge clk);
    if (start_len_0 != len || jobs_of(slot) == 0 || cycle + 20 >= want ||
        ceil_ns(rest_max) + dur + 14 != 4000) begin
      $error("admission bound: the case did not set up as planned");
      errors++;
    end
    while (admit_word_0[slot] < 0 && cycle < limit) @(posedge clk);
    if (admit_word_0[slot] != want) begin
      $error("slot %0d admitted in word %0d, the rule allows it from word %0d", slot,
             admit_word_0[slot], want);
      errors++;
    end
    pool_slot_off(slot, 0);
    drain(slot, 20_000);
    wait_wire_idle();
  endtask

  // Admission with a time-triggered frame in sight, at the word the rule gives. The rule admits by
  // the window in sight, B + D + 14 <= t - W and Q + D + 14 <= min(t - W, 4,000), or by the
  // window floor, D + 2 <= m and Q + D + 14 <= 4,000, with t and W of word w - 3 and Q of word
  // w - 1. Each trial sets m either far above D or to nothing, so the second rule is known.
  bit record_windows = 0;
  int window_seen[int];

  always @(posedge clk) begin
    if (rst_n && record_windows) window_seen[cycle] = presented_window(tl);
  end

  // rest of a frame of the given words and gap started in word s, as counted in word w
  function automatic int rest_ns(int s, int words, int w);
    if (w < s + 2 || w - s >= words) return 0;
    return ceil_ns(words - (w - s));
  endfunction

  function automatic int need_of(int len);
    return dur_of(len) + ceil_ns(19 + (len + 15) / 16);
  endfunction

  // first word in [from, to] in which the rule admits a job of len, with the last start in word s
  // and no other background frame queued
  function automatic int rule_first(int from, int to, int len, int s, int words, bit max_fits);
    int dur = dur_of(len);
    int need = need_of(len);
    for (int w = from; w <= to; w++) begin
      automatic int sight;
      automatic int queue;
      if (!window_seen.exists(w - 3)) return -2;
      sight = window_seen[w - 3];
      queue = rest_ns(s, words, w - 1) + dur + 14;
      if ((need + 14 <= sight && queue <= (sight < 4000 ? sight : 4000)) ||
          (max_fits && queue <= 4000)) begin
        return w;
      end
    end
    return -1;
  endfunction

  // The calendar cycle changes, which clears the window maximum, and no frame starts until the
  // trial's own frames.
  task automatic clear_window_max();
    logic [NS_W-1:0] next_cycle;
    wait_wire_idle();

    // Wait a word so that a calendar stop written in this time step lands first. Verilator 5.052
    // keeps the first of two nonblocking writes to a variable from one process in a time step,
    // not the last.
    @(posedge clk);
    next_cycle = (cal_cycle_0 == 7000) ? 7100 : 7000;
    cal_cycle_0 <= next_cycle;
    repeat (10) @(posedge clk);
    if (dut.g_port[0].u_engine.u_admit.cal_cycle_q != next_cycle) begin
      $error("window maximum: cycle time %0d not taken, the engine holds %0d", next_cycle,
             dut.g_port[0].u_engine.u_admit.cal_cycle_q);
      errors++;
    end
  endtask

  // A slot of 9,216-byte jobs is enabled while a 9,216-byte time-triggered frame is on the wire,
  // and a second frame is in sight. Its window in the word where Q + D + 14 reaches 4,000 is
  // either 200 ns short of B + D + 14, with the window floor held at 8,191 ns, or 300 ns past it,
  // with the floor cleared. So exactly one of the two rules admits the job, and it must do so in
  // that word, where the lookahead bound is met with no margin.
  task automatic lookahead_trial(bit max_held);
    int slot = 1;
    int len = 9216;
    int words = (len + 34) / 8;
    int need = need_of(len);
    int rest_max = -1;
    int index;
    int first;
    int estimate;
    int want;
    int sight;
    bit waited;
    if (max_held) begin
      // Four frames, each with nothing after it, give a group of samples of 8,191 ns, so the
      // window floor holds 8,191 ns for at least a period.
      wait_wire_idle();
      for (int k = 0; k < 4; k++) begin
        index = tt_list.size();
        tt_list.push_back(tt_at(cycle + 50, 64, 0));
        while (!tt_free_word.exists(index)) @(posedge clk);
        repeat (SAMPLE_DELAY + 4) @(posedge clk);
      end
    end else begin
      clear_window_max();
    end
    record_windows = 1;
    while (ceil_ns(rest_max + 1) + dur_of(len) + 14 <= 4000) rest_max++;
    first = cycle + 50;
    estimate = first + 1 + words - rest_max;
    index = tt_list.size();
    tt_list.push_back(tt_at(first, len, 0));
    tt_list.push_back(tt_at_time(word_ns(estimate - 3) + need + 14 + (max_held ? -200 : 300), 64));
    while (tt_head <= index) @(posedge clk);
    @(posedge clk);
    admit_word_0[slot] = -1;
    pool_slot(slot, 0, 4000, 20_000, 0, 0, len, len);
    while (jobs_of(slot) == 0 && cycle + 20 < estimate) @(posedge clk);
    waited = jobs_of(slot) != 0 && cycle + 20 < estimate;
    while (admit_word_0[slot] < 0 && cycle < estimate + 2000) @(posedge clk);
    want = rule_first(start_word_0 + 3, estimate + 2000, len, start_word_0, words, max_held);
    sight = want >= 0 ? window_seen[want - 3] : -1;
    $display("lookahead bound, maximum %0s: frame started in word %0d, admitted in word %0d, rule gives %0d, window in sight %0d ns, B + D + 14 = %0d ns",
             max_held ? "held" : "cleared", start_word_0, admit_word_0[slot], want, sight,
             need + 14);
    if (start_len_0 != len || want < 0 || !waited ||
        rest_ns(start_word_0, words, want - 1) + dur_of(len) + 14 != 4000 ||
        (max_held ? need + 14 <= sight : need + 14 > sight || sight < 4000)) begin
      $error("lookahead bound: the trial did not set up as planned");
      errors++;
    end
    if (admit_word_0[slot] != want) begin
      $error("slot %0d admitted in word %0d, the rule allows it from word %0d", slot,
             admit_word_0[slot], want);
      errors++;
    end
    pool_slot_off(slot, 0);
    drain(slot, 20_000);
    wait_tt_done();
    record_windows = 0;
    window_seen.delete();
  endtask

  // With the maximum cleared, a 64-byte time-triggered frame close ahead holds back a slot of
  // 1,500-byte jobs. When it starts, the next frame comes into sight with a window of about
  // B + D + 14 + offset ns. The job must leave in the third word after that when the window
  // reaches B + D + 14, and not by the window in sight when it falls short. The maximum can
  // admit it only after the sample that follows the first frame.
  task automatic build_trial(int offset, output int outcome);
    int slot = 1;
    int len = 1500;
    int need = need_of(len);
    int index;
    int y;
    int want;
    int limit;
    bit waited;
    clear_window_max();
    record_windows = 1;
    y = cycle + 280;
    index = tt_list.size();
    tt_list.push_back(tt_at(y, 64, 0));
    tt_list.push_back(tt_at_time(word_ns(y + 1) + need + 14 + offset, 64));
    admit_word_0[slot] = -1;
    pool_slot(slot, 0, 4000, 20_000, 0, 0, len, len);
    while (tt_head <= index) @(posedge clk);
    waited = jobs_of(slot) != 0 && admit_word_0[slot] < 0;
    while (!tt_free_word.exists(index)) @(posedge clk);
    repeat (SAMPLE_DELAY + 4) @(posedge clk);
    limit = tt_free_word[index] + 1 + SAMPLE_DELAY;
    want = rule_first(start_word_0 + 1, limit, len, start_word_0, (64 + 34) / 8, 0);
    $display("build bound, offset %0d ns: frame started in word %0d, admitted in word %0d, rule gives %0d (to word %0d), window %0d ns, B + D + 14 = %0d ns",
             offset, start_word_0, admit_word_0[slot], want, limit,
             want >= 0 ? window_seen[want - 3] : -1, need + 14);
    if (!waited || start_len_0 != 64 || want == -2) begin
      $error("build bound: the trial did not set up as planned");
      errors++;
    end
    if (want >= 0 ? admit_word_0[slot] != want :
        admit_word_0[slot] >= 0 && admit_word_0[slot] <= limit) begin
      $error("slot %0d admitted in word %0d, the window in sight allows it from word %0d", slot,
             admit_word_0[slot], want);
      errors++;
    end
    outcome = want < 0 ? 0 : window_seen[want - 3] == need + 14 ? 1 : 2;
    pool_slot_off(slot, 0);
    drain(slot, 20_000);
    wait_tt_done();
    record_windows = 0;
    window_seen.delete();
  endtask

  task automatic in_sight_case();
    bit exact = 0;
    bit fell_short = 0;
    lookahead_trial(1);
    lookahead_trial(0);
    for (int offset = -3; offset <= 3; offset++) begin
      automatic int outcome;
      build_trial(offset, outcome);
      if (outcome == 0) fell_short = 1;
      if (outcome == 1) exact = 1;
    end
    if (!exact || !fell_short) begin
      $error("build bound: the trials did not reach B + D + 14 exactly and short of it");
      errors++;
    end
  endtask

  // frame length whose guard band duration is d ns, or 0 when no length has it
  function automatic int len_for_dur(int d);
    for (int words = (16 * d) / 41; words <= (16 * d) / 41 + 1; words++) begin
      if (ceil_ns(words) == d && words >= 13 && 8 * words - 34 <= LEN_MAX) return 8 * words - 34;
    end
    return 0;
  endfunction

  function automatic int dur_of(int len);
    return ceil_ns((len + 34) / 8);
  endfunction

  // Time-triggered frames of 64 bytes every period words, each offset ns into its word, from a
  // calendar of that cycle. The period is a multiple of 25 words (64 ns) and the first word a
  // multiple of 25, so every window between two frames has the same length. As in the calendar,
  // the cycle time changes a lookahead and more before the first frame reaches the wire.
  task automatic tt_periodic(int period, int offset, int frames, output int first_index);
    int first = ((cycle + 1700) / 25) * 25;
    first_index = tt_list.size();
    cal_cycle_0 <= NS_W'(period * 64 / 25);
    for (int i = 0; i < frames; i++) begin
      automatic tt_frame_t f = tt_at(first + i * period, 64, 0);
      f.sched_ns += offset;
      tt_list.push_back(f);
    end
  endtask

  // Waits until the window maximum holds only windows of the schedule, that is two periods after
  // its first frame, and returns the largest window seen on the wire, from the first word the
  // wire allows a start after a frame to the next frame.
  task automatic settle_periodic(int period, int offset, int frames, int want, output int largest);
    int first_index;
    int smallest = 1 << 30;
    tt_periodic(period, offset, frames, first_index);
    while (!tt_start_word.exists(first_index)) @(posedge clk);
    repeat (2 * period_cycles(period * 64 / 25) + 20) @(posedge clk);
    largest = -1;
    for (int i = first_index; i < tt_head; i++) begin
      if (tt_window.exists(i)) begin
        if (tt_window[i] > largest) largest = tt_window[i];
        if (tt_window[i] < smallest) smallest = tt_window[i];
      end
    end
    $display("schedule of %0d words, %0d ns into the word: windows %0d..%0d ns, %0d expected",
             period, offset, smallest, largest, want);
    if (largest < 0 || smallest != largest || (want >= 0 && largest != want)) begin
      $error("window maximum: the schedule did not set up as planned");
      errors++;
    end
  endtask

  // returns a given number of words after the next time-triggered start
  task automatic wait_tt_phase(int words);
    int sent = tt_sent;
    while (tt_sent == sent) @(posedge clk);
    repeat (words) @(posedge clk);
  endtask

  // Time-triggered frames of 64 bytes after the given gaps in words, repeated, each offset ns
  // into its word, from a calendar of their cycle. Every gap is a multiple of 25 words (64 ns), so
  // the windows of equal gaps are equal. The frames start 12 words past a multiple of 25, whose
  // time lies 0.72 ns past a whole ns, so that an offset of up to 2 ns stays in the word.
  localparam int PATTERN_PHASE = 12;

  task automatic tt_pattern(int gaps[8], int offset, int rounds, output int first_index);
    int at = ((cycle + 1700) / 25) * 25 + PATTERN_PHASE;
    int total = 0;
    foreach (gaps[i]) total += gaps[i];
    first_index = tt_list.size();
    cal_cycle_0 <= NS_W'(total * 64 / 25);
    for (int r = 0; r < rounds; r++) begin
      foreach (gaps[i]) begin
        automatic tt_frame_t f = tt_at(at, 64, 0);
        f.sched_ns += offset;
        tt_list.push_back(f);
        at += gaps[i];
      end
    end
  endtask

  // Windows of one long gap, three short, one middle and three short, in turn. Every group of
  // four samples holds one long or one middle window, so the window floor m is the middle window
  // and the window maximum M the long one. Jobs with D + 2 = m + 1 fit M but not m and wait in
  // the pool, and jobs with D + 2 = m are admitted and start. Their build time keeps the window in
  // sight from admitting either. No flush starts from the head while the slot is enabled, and
  // the disable discards its jobs. The window of a 1,000-word gap, measured before, gives the
  // windows of the other gaps.
  task automatic floor_boundary(int window_1000);
    int lost = 2560 - window_1000;
    int free_words = 0;
    int long_gap = 250;
    int short_gap = 100;
    int middle_gap = 0;
    int long_window = 64 * long_gap / 25 - lost;
    int middle_window = 0;
    int len = 0;
    int base = 0;
    int slot = 1;

    // the words from a start to the first free word, and the window lost to them at the phase
    while (int'(longint'(free_words) * PS_PER_CYCLE / 1000) != lost && free_words < 100) free_words++;
    lost = int'(longint'(PATTERN_PHASE + free_words) * PS_PER_CYCLE / 1000) -
        int'(longint'(PATTERN_PHASE) * PS_PER_CYCLE / 1000);
    long_window = 64 * long_gap / 25 - lost;

    // Not every D exists, so the frames are moved up to 1 ns into their words until one does. The
    // first offset gives D + 2 = m + 1 and the next D + 2 = m.
    for (int gap = 175; gap <= 225 && len == 0; gap += 25) begin
      for (int shift = 0; shift < 2 && len == 0; shift++) begin
        automatic int window = 64 * gap / 25 - lost;
        automatic int candidate = len_for_dur(window + shift - 1);
        if (candidate != 0 && window + shift + 2 < long_window &&
            need_of(candidate) + 14 > 64 * long_gap / 25 + shift + 1) begin
          middle_gap = gap;
          middle_window = window;
          base = shift;
          len = candidate;
        end
      end
    end
    $display("window floor: long window %0d ns, middle window %0d ns, frames %0d ns into their word, %0d-byte frames with D = %0d",
             long_window, middle_window, base, len, len != 0 ? dur_of(len) : 0);
    if (len == 0) begin
      $error("window floor: no length meets the boundary");
      errors++;
      return;
    end
    for (int offset = base; offset < base + 2; offset++) begin
      automatic int gaps[8] = '{long_gap, short_gap, short_gap, short_gap, middle_gap, short_gap,
                                short_gap, short_gap};
      automatic int period = period_cycles((long_gap + middle_gap + 6 * short_gap) * 64 / 25);
      automatic int first_index;
      automatic int windows[int];
      automatic int admits_before;
      automatic int started_before;
      automatic int heads_before;
      automatic int enabled;
      tt_pattern(gaps, offset, 10, first_index);
      while (!tt_start_word.exists(first_index)) @(posedge clk);
      repeat (2 * period + 20) @(posedge clk);
      for (int i = first_index; i < tt_head; i++) begin
        if (tt_window.exists(i)) windows[tt_window[i]] = 1;
      end
      $display("window floor, offset %0d ns: %0d distinct windows, m %0d ns, M %0d ns", offset,
               windows.num(), dut.g_port[0].u_engine.u_admit.window_floor,
               dut.g_port[0].u_engine.window_max);
      if (windows.num() != 3 || !windows.exists(long_window + offset) ||
          !windows.exists(middle_window + offset)) begin
        $error("window floor: the schedule did not set up as planned");
        errors++;
      end
      if (int'(dut.g_port[0].u_engine.u_admit.window_floor) != middle_window + offset ||
          int'(dut.g_port[0].u_engine.window_max) != long_window + offset) begin
        $error("window floor %0d ns and maximum %0d ns, %0d and %0d expected",
               dut.g_port[0].u_engine.u_admit.window_floor, dut.g_port[0].u_engine.window_max,
               middle_window + offset, long_window + offset);
        errors++;
      end
      admits_before = admit_seen[0][slot];
      started_before = started_frames[slot];
      heads_before = head_flushed[slot];
      admit_word_0[slot] = -1;
      pool_slot(slot, 0, 4000, 20_000, 0, 0, len, len);
      enabled = cycle;
      repeat (3 * period) @(posedge clk);
      $display("window floor %0d ns, %0d-byte frames with D + 2 = %0d: %0d admitted cycles, first %0d cycles after the enable, %0d started, %0d jobs waiting",
               middle_window + offset, len, dur_of(len) + 2, admit_seen[0][slot] - admits_before,
               admit_word_0[slot] < 0 ? -1 : admit_word_0[slot] - enabled,
               started_frames[slot] - started_before, jobs_of(slot));
      if (offset == base && (admit_seen[0][slot] != admits_before || jobs_of(slot) != 2)) begin
        $error("a job with D + 2 one above the window floor was admitted");
        errors++;
      end
      if (offset != base && (admit_word_0[slot] < 0 || started_frames[slot] - started_before < 2)) begin
        $error("jobs with D + 2 equal to the window floor were not admitted or did not start");
        errors++;
      end
      if (head_flushed[slot] != heads_before) begin
        $error("a flush started from a head that fits the window maximum");
        errors++;
      end
      pool_slot_off(slot, 0);
      drain(slot, 2 * period);
      wait_tt_done();
    end
  endtask

  // Windows of one length W only, so the window floor and the window maximum are both W. Jobs
  // with D + 2 = W fit the window maximum exactly, so they are admitted and start, and no flush
  // starts from their head while it waits for its window.
  task automatic max_boundary(int window_1000);
    int lost = 2560 - window_1000;
    int free_words = 0;
    int gap = 200;
    int window;
    int len = 0;
    int base = 0;
    int slot = 1;
    int gaps[8] = '{gap, gap, gap, gap, gap, gap, gap, gap};
    int period = period_cycles(8 * gap * 64 / 25);
    int first_index;
    int started_before;
    int heads_before;
    int max_seen;

    // the window lost to the words from a start to the first free word, at the phase
    while (int'(longint'(free_words) * PS_PER_CYCLE / 1000) != lost && free_words < 100) free_words++;
    lost = int'(longint'(PATTERN_PHASE + free_words) * PS_PER_CYCLE / 1000) -
        int'(longint'(PATTERN_PHASE) * PS_PER_CYCLE / 1000);
    window = 64 * gap / 25 - lost;
    for (int shift = 0; shift < 2 && len == 0; shift++) begin
      len = len_for_dur(window + shift - 2);
      base = shift;
    end
    if (len == 0) begin
      $error("window maximum boundary: no length meets it");
      errors++;
      return;
    end

    tt_pattern(gaps, base, 10, first_index);
    while (!tt_start_word.exists(first_index)) @(posedge clk);
    repeat (2 * period + 20) @(posedge clk);
    max_seen = int'(dut.g_port[0].u_engine.window_max);
    if (max_seen != window + base) begin
      $error("window maximum boundary: maximum %0d ns, %0d expected", max_seen, window + base);
      errors++;
    end
    started_before = started_frames[slot];
    heads_before = head_flushed[slot];
    pool_slot(slot, 0, 4000, 20_000, 0, 0, len, len);
    repeat (3 * period) @(posedge clk);
    $display("window maximum %0d ns, %0d-byte frames with D + 2 = %0d: %0d started, %0d head flushes",
             max_seen, len, dur_of(len) + 2, started_frames[slot] - started_before,
             head_flushed[slot] - heads_before);
    if (started_frames[slot] - started_before < 2) begin
      $error("jobs with D + 2 equal to the window maximum did not start");
      errors++;
    end
    if (head_flushed[slot] != heads_before) begin
      $error("a flush started from a head with D + 2 equal to the window maximum");
      errors++;
    end
    pool_slot_off(slot, 0);
    drain(slot, 2 * period);
    wait_tt_done();
  endtask

  // A schedule of 64-byte frames every 1,000 words has a gap of three periods before its ninth
  // frame, and the calendar cycle stays. No sample comes in the gap, so M and m must keep their
  // values, and the period that runs past its length must take the first sample after the gap and
  // end in the next cycle.
  task automatic sample_gap_case();
    int period = period_cycles(2560);
    int first = ((cycle + 1700) / 25) * 25;
    int index = tt_list.size();
    int held;
    int floor_held;
    int changed = 0;
    int sample;
    bit waited;
    bit taken;
    bit rolled;
    cal_cycle_0 <= 2560;
    for (int i = 0; i < 8; i++) tt_list.push_back(tt_at(first + i * 1000, 64, 0));
    for (int i = 0; i < 4; i++) tt_list.push_back(tt_at(first + 7000 + 3 * period + i * 1000, 64, 0));
    while (!tt_free_word.exists(index + 7)) @(posedge clk);
    repeat (SAMPLE_DELAY + 4) @(posedge clk);
    held = int'(dut.g_port[0].u_engine.window_max);
    floor_held = int'(dut.g_port[0].u_engine.u_admit.window_floor);
    while (!tt_free_word.exists(index + 8)) begin
      @(posedge clk);
      if (int'(dut.g_port[0].u_engine.window_max) != held ||
          int'(dut.g_port[0].u_engine.u_admit.window_floor) != floor_held) begin
        changed++;
      end
    end
    do @(posedge clk); while (!dut.g_port[0].u_engine.u_admit.sample_valid_q);
    sample = int'(dut.g_port[0].u_engine.u_admit.sample_q);
    waited = dut.g_port[0].u_engine.u_admit.period_count_q >=
        dut.g_port[0].u_engine.u_admit.period_last_q && !dut.g_port[0].u_engine.u_admit.cur_sampled_q;
    @(posedge clk);
    taken = int'(dut.g_port[0].u_engine.u_admit.max_cur_q) == sample &&
        dut.g_port[0].u_engine.u_admit.period_count_q != '0;
    @(posedge clk);
    rolled = int'(dut.g_port[0].u_engine.u_admit.max_prev_q) == sample &&
        dut.g_port[0].u_engine.u_admit.period_count_q == '0;
    $display("gap of three periods: M %0d ns and m %0d ns held, %0d changes, sample of %0d ns after it, period %0s past its length, %0s taken, %0s rolled in the next cycle",
             held, floor_held, changed, sample, waited ? "waited" : "not", taken ? "" : "not",
             rolled ? "" : "not");
    if (held != tt_window[index + 7] || floor_held == 0 || sample != tt_window[index + 8]) begin
      $error("sample gap: the case did not set up as planned");
      errors++;
    end
    if (changed != 0) begin
      $error("the window maximum or floor changed in a period with no sample");
      errors++;
    end
    if (!waited || !taken || !rolled) begin
      $error("a period past its length did not end in the cycle after its first sample");
      errors++;
    end
    wait_tt_done();
  endtask

  // A 9,216-byte frame leaves the pool with nothing in sight, and a schedule of 64-byte frames
  // every 1,000 words (2,560 ns) then starts. No window of it fits the frame, whose flush must
  // start once the window maximum has learnt the schedule, one period after its first window,
  // and within two periods after its first frame. The window of the schedule then sets up the
  // admission boundary of the window floor.
  task automatic window_max_case();
    int largest;
    int first_index;
    int flush_limit;
    int learned;
    int flushed_before;
    int waiting;
    wait_wire_idle();
    pool_slot(5, 0, 4000, 20_000, 0, 0, 9216, 9216);
    wait_take(5);
    first_index = tt_list.size();
    settle_periodic(1000, 0, 12, -1, largest);
    flush_limit = tt_start_word[first_index] + 2 * period_cycles(2560) + 20;
    while (head_flushed[5] == 0 && cycle < flush_limit + 100) @(posedge clk);
    learned = tt_free_word[first_index] + period_cycles(2560);
    $display("window maximum: 9,216-byte frame flushed in word %0d, learnt in word %0d, limit %0d (two periods after the first frame)",
             last_flush_word, learned, flush_limit);
    if (head_flushed[5] != 1 || last_flush_word > flush_limit || started_frames[5] != 0 ||
        dur_of(9216) + 2 <= largest) begin
      $error("a frame that fits no window of the schedule was not flushed within two periods");
      errors++;
    end
    if (last_flush_word < learned) begin
      $error("a frame was flushed while the window maximum was learning");
      errors++;
    end
    waiting = jobs_of(5);
    flushed_before = flushed_frames[5];
    pool_slot_off(5, 0);
    drain(5, 4000);
    wait_tt_done();
    $display("window maximum: %0d waiting 9,216-byte jobs, %0d discarded after the disable",
             waiting, flushed_frames[5] - flushed_before);
    if (waiting == 0 || flushed_frames[5] - flushed_before != waiting || started_frames[5] != 0 ||
        head_flushed[5] != 1) begin
      $error("the waiting 9,216-byte jobs were not discarded after their slot was disabled");
      errors++;
    end
    floor_boundary(largest);
    max_boundary(largest);
  endtask

  // A time step under a schedule of 64-byte frames every 1,000 words, two words after one of them
  // starts. While the step holds the calendar, which shows only a bound a lookahead ahead, no
  // window is sampled, not even that of the frame on the wire, so the window maximum must not
  // rise until the first time-triggered frame after the step starts. A slot of 8,400-byte frames
  // (D = 2,701 ns, B + D + 14 = 4,109 ns) fits no window of the schedule, nor the bound of the
  // hold after its build, so it is never admitted. The schedule starts again a little less than a
  // lookahead after the hold, and the window maximum must take its windows again.
  task automatic step_hold_case();
    int largest;
    int admits_before;
    int held;
    int at_step;
    int lowest;
    int rose = 0;
    int restart_index;
    int restart_first;
    int learned;
    int flushed_before;
    int lookahead_words = int'(longint'(CFG.lookahead_ns) * 1000 / PS_PER_CYCLE) + 1;
    wait_wire_idle();
    pool_slot(3, 0, 64, 2000, 0, 0, 64, 64);
    settle_periodic(1000, 0, 12, -1, largest);
    admits_before = admit_seen[0][1];
    flushed_before = flushed_frames[3];
    pool_slot(1, 0, 4000, 20_000, 0, 0, 8400, 8400);
    repeat (1500) @(posedge clk);
    // the step comes while a time-triggered frame is on the wire, before its window starts
    wait_tt_phase(2);
    @(negedge clk);
    step_now(50_000);
    repeat (4) @(posedge clk);
    at_step = int'(dut.g_port[0].u_engine.window_max);
    held = at_step;
    lowest = at_step;
    for (int i = 0; i < 300; i++) begin
      @(posedge clk);
      if (int'(dut.g_port[0].u_engine.window_max) > held) rose++;
      held = int'(dut.g_port[0].u_engine.window_max);
      if (held < lowest) lowest = held;
    end
    restart_index = tt_list.size();
    restart_first = ((cycle + lookahead_words - 100) / 25) * 25;
    for (int i = 0; i < 12; i++) tt_list.push_back(tt_at(restart_first + i * 1000, 64, 0));
    rewind_end();
    while (!tt_start_word.exists(restart_index)) begin
      @(posedge clk);
      if (int'(dut.g_port[0].u_engine.window_max) > held) rose++;
      held = int'(dut.g_port[0].u_engine.window_max);
      if (held < lowest) lowest = held;
    end
    $display("step hold: window maximum %0d ns at the step, %0d at the lowest, %0d rises before the first frame after the step",
             at_step, lowest, rose);
    if (at_step != largest) begin
      $error("the window maximum at the step was not the window of the schedule");
      errors++;
    end
    if (rose != 0) begin
      $error("the window maximum rose while a step held the calendar");
      errors++;
    end
    if (lowest != at_step) begin
      $error("the window maximum fell to %0d ns while a step held the calendar", lowest);
      errors++;
    end
    repeat (period_cycles(2560) + 20) @(posedge clk);
    learned = int'(dut.g_port[0].u_engine.window_max);
    repeat (period_cycles(2560)) @(posedge clk);
    $display("step hold: window maximum %0d ns one period after the first frame, %0d admitted cycles of 8,400-byte frames, %0d frames of 64 bytes flushed",
             learned, admit_seen[0][1] - admits_before, flushed_frames[3] - flushed_before);
    if (learned != largest) begin
      $error("the window maximum did not take the windows of the schedule again after the step");
      errors++;
    end
    if (admit_seen[0][1] != admits_before || jobs_of(1) != 2) begin
      $error("8,400-byte frames that fit no window were admitted around a step");
      errors++;
    end
    if (flushed_frames[3] != flushed_before) begin
      $error("%0d frames of 64 bytes flushed around a step", flushed_frames[3] - flushed_before);
      errors++;
    end
    pool_slot_off(1, 0);
    pool_slot_off(3, 0);
    drain(1, 6000);
    drain(3, 2000);
    wait_tt_done();
  endtask

  // smallest group maximum of the current and the previous period, all ones with no group
  function automatic int group_floor_0();
    int low = 8191;
    if (dut.g_port[0].u_engine.u_admit.floor_cur_valid_q &&
        int'(dut.g_port[0].u_engine.u_admit.floor_cur_q) < low) begin
      low = int'(dut.g_port[0].u_engine.u_admit.floor_cur_q);
    end
    if (dut.g_port[0].u_engine.u_admit.floor_prev_valid_q &&
        int'(dut.g_port[0].u_engine.u_admit.floor_prev_q) < low) begin
      low = int'(dut.g_port[0].u_engine.u_admit.floor_prev_q);
    end
    return low;
  endfunction

  // Windows that shrink under one calendar of 2,560 ns (a period of 1,040 words). Five 64-byte
  // frames 1,000 words apart are followed by 9,216-byte frames 1,270 words apart, which leave
  // about 290 ns between them and give one sample a period. The second group of four samples
  // holds the last long window and three short ones. It completes once the long window has left
  // M, so its maximum stays above M until the next period ends. A slot of 4,000-byte jobs
  // (D + 2 = 1,294 ns) fits that group maximum but not M, and never fits the window in sight, so
  // its jobs must stay in the pool.
  task automatic floor_limit_case();
    int slot = 1;
    int len = 4000;
    int long_frames = 5;
    int short_frames = 12;
    int first;
    int index;
    int last;
    int admits_before;
    int admits;
    int stale_cycles = 0;
    int stale_top = 0;
    int short_top = 0;
    wait_wire_idle();
    first = ((cycle + 1700) / 25) * 25;
    index = tt_list.size();
    last = index + long_frames + short_frames - 1;
    cal_cycle_0 <= 2560;
    for (int i = 0; i < long_frames; i++) tt_list.push_back(tt_at(first + i * 1000, 64, 0));
    for (int i = 0; i < short_frames; i++) begin
      tt_list.push_back(tt_at(first + long_frames * 1000 + i * 1270, 9216, 0));
    end

    // enabled once the long windows are past
    while (!tt_start_word.exists(index + long_frames)) @(posedge clk);
    admits_before = admit_seen[0][slot];
    pool_slot(slot, 0, 4000, 20_000, 0, 0, len, len);
    while (!tt_start_word.exists(last)) begin
      @(posedge clk);
      if (jobs_of(slot) != 0 && group_floor_0() != 8191 &&
          group_floor_0() > int'(dut.g_port[0].u_engine.u_admit.window_max)) begin
        stale_cycles++;
        if (group_floor_0() > stale_top) stale_top = group_floor_0();
      end
    end
    admits = admit_seen[0][slot] - admits_before;
    for (int i = index + long_frames; i < last; i++) begin
      if (tt_window.exists(i) && tt_window[i] > short_top) short_top = tt_window[i];
    end
    $display("floor above the maximum: long window %0d ns, short windows up to %0d ns, a group maximum of %0d ns above M for %0d cycles, %0d-byte jobs with D + 2 = %0d ns: %0d admitted cycles",
             tt_window.exists(index + long_frames - 1) ? tt_window[index + long_frames - 1] : -1,
             short_top, stale_top, stale_cycles, len, dur_of(len) + 2, admits);
    if (stale_cycles < 500 || stale_top < dur_of(len) + 2 || short_top == 0 ||
        short_top >= dur_of(len) + 2) begin
      $error("floor above the maximum: the case did not set up as planned");
      errors++;
    end
    if (admits != 0) begin
      $error("slot %0d admitted a job by a window floor above the window maximum", slot);
      errors++;
    end
    pool_slot_off(slot, 0);
    drain(slot, 20_000);
    wait_tt_done();
  endtask

  // A replaying port (cal_cycle all ones) under 64-byte frames 1,000 words apart. Its period does
  // not end, so M holds the window of about 2,535 ns, and groups of four samples complete. A slot
  // of 6,000-byte jobs (D + 2 = 1,935 ns, B + D + 14 = 2,957 ns) fits M and the group maxima but
  // no window in sight. The window floor is zero while the port replays, so its jobs must stay
  // in the pool.
  task automatic replay_floor_case();
    int slot = 1;
    int len = 6000;
    int frames = 12;
    int first;
    int index;
    int admits_before;
    int admits;
    int grouped_cycles = 0;
    int widest = 0;
    int checks_before = replay_checks;
    wait_wire_idle();
    first = ((cycle + 1700) / 25) * 25;
    index = tt_list.size();
    cal_cycle_0 <= '1;
    for (int i = 0; i < frames; i++) tt_list.push_back(tt_at(first + i * 1000, 64, 0));

    // enabled once the first frame has started, so that no window in sight fits the jobs
    while (!tt_start_word.exists(index)) @(posedge clk);
    admits_before = admit_seen[0][slot];
    pool_slot(slot, 0, 4000, 20_000, 0, 0, len, len);
    while (!tt_start_word.exists(index + frames - 1)) begin
      @(posedge clk);
      if (jobs_of(slot) != 0 && group_floor_0() >= dur_of(len) + 2 &&
          int'(dut.g_port[0].u_engine.u_admit.window_max) >= dur_of(len) + 2) begin
        grouped_cycles++;
      end
    end
    admits = admit_seen[0][slot] - admits_before;
    for (int i = index; i < index + frames - 1; i++) begin
      if (tt_window.exists(i) && tt_window[i] > widest) widest = tt_window[i];
    end
    $display("replaying port: windows up to %0d ns, groups and M that fit D + 2 = %0d ns for %0d cycles, %0d replay floor checks, %0d-byte jobs: %0d admitted cycles",
             widest, dur_of(len) + 2, grouped_cycles, replay_checks - checks_before, len, admits);
    if (grouped_cycles < 2000 || widest == 0 || need_of(len) + 14 <= widest + 64 ||
        replay_checks - checks_before < 2000) begin
      $error("replaying port: the case did not set up as planned");
      errors++;
    end
    if (admits != 0) begin
      $error("slot %0d admitted a job by the window floor while the port replays", slot);
      errors++;
    end
    pool_slot_off(slot, 0);
    drain(slot, 20_000);
    wait_tt_done();
  endtask

  // A calendar switch with the cycle time kept, under 64-byte frames 1,000 words apart, 300 words
  // after the eighth of them starts. M and m start again from zero, learning is set again, the
  // samples of the 1,625 words after the switch are not taken, and m stays zero until four
  // samples after that. The learning monitor checks the end of the first period after the
  // switch.
  task automatic switch_restart_case();
    int frames = 16;
    int first;
    int index;
    int learnt_max;
    int learnt_floor;
    bit learnt;
    int learn_before;
    int wrong_settle = 0;
    int settle_samples = 0;
    int wrong_floor = 0;
    int later_samples = 0;
    int waited = 0;
    int floor_after;
    wait_wire_idle();
    first = ((cycle + 1700) / 25) * 25;
    index = tt_list.size();
    cal_cycle_0 <= 2560;
    for (int i = 0; i < frames; i++) tt_list.push_back(tt_at(first + i * 1000, 64, 0));
    // the second group completes with the sample after the eighth frame
    while (!tt_start_word.exists(index + 7)) @(posedge clk);
    repeat (300) @(posedge clk);
    learnt_max = int'(dut.g_port[0].u_engine.u_admit.window_max);
    learnt_floor = int'(dut.g_port[0].u_engine.u_admit.window_floor);
    learnt = !dut.g_port[0].u_engine.learning;
    learn_before = learn_checked;

    // one-cycle switch pulse
    cal_switch_0 <= 1'b1;
    @(posedge clk);
    cal_switch_0 <= 1'b0;
    repeat (4) @(posedge clk);
    for (int i = 5; i < SETTLE_WORDS - 5; i++) begin
      @(posedge clk);
      if (dut.g_port[0].u_engine.u_admit.window_max != '0 ||
          dut.g_port[0].u_engine.u_admit.window_floor != '0 || !dut.g_port[0].u_engine.learning) begin
        wrong_settle++;
      end
      if (dut.g_port[0].u_engine.u_admit.sample_valid_q) settle_samples++;
    end
    repeat (10) @(posedge clk);

    // no floor before the fourth sample after the settle
    while (later_samples < 4 && waited < 6000) begin
      @(posedge clk);
      waited++;
      if (dut.g_port[0].u_engine.u_admit.window_floor != '0) wrong_floor++;
      if (dut.g_port[0].u_engine.u_admit.sample_valid_q) later_samples++;
    end
    repeat (4) @(posedge clk);
    floor_after = int'(dut.g_port[0].u_engine.u_admit.window_floor);
    while (!tt_start_word.exists(index + frames - 1)) @(posedge clk);
    $display("calendar switch: M %0d ns and m %0d ns before it; %0d settle cycles off, %0d samples in the settle; m nonzero in %0d cycles before the fourth later sample, %0d ns after it; %0d first periods checked after it",
             learnt_max, learnt_floor, wrong_settle, settle_samples, wrong_floor, floor_after,
             learn_checked - learn_before);
    if (!learnt || learnt_max != tt_window[index] || learnt_floor != learnt_max ||
        settle_samples == 0 || later_samples != 4) begin
      $error("calendar switch: the case did not set up as planned");
      errors++;
    end
    if (wrong_settle != 0) begin
      $error("M, m or learning not restarted by a calendar switch for %0d cycles", wrong_settle);
      errors++;
    end
    if (wrong_floor != 0 || floor_after != learnt_floor) begin
      $error("window floor after a calendar switch not from the groups after its settle");
      errors++;
    end
    if (learn_checked != learn_before + 1) begin
      $error("the first period after a calendar switch was not checked");
      errors++;
    end
    wait_tt_done();
  endtask

  // A control write to slot 7 of port 1, whose requests are answered by hand. The flush must
  // start in the cycle after the write exactly when one is expected, and not within 20 cycles
  // otherwise.
  task automatic ctrl_write_1(logic [31:0] value, bit want_purge, string what);
    int waited = 0;
    bit rose = 0;
    @(posedge clk);
    if (be_purge[1]) begin
      $error("%s: flush already running", what);
      errors++;
    end
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: REG_ADDR_W'(slot_addr(1, 7, B_CTRL)), wdata: value};
    @(posedge clk);
    reg_req <= '0;
    #1;
    rose = be_purge[1];
    if (!want_purge) begin
      repeat (20) begin
        @(negedge clk);
        rose |= be_purge[1];
      end
    end
    $display("%s: flush %0s", what, rose ? "started" : "not started");
    if (rose != want_purge) begin
      $error("%s: flush %0s", what, rose ? "started" : "did not start in the next cycle");
      errors++;
    end
  endtask

  // the flush of port 1 must still run after 50 cycles, with the given conditions of its end
  task automatic purge_held_1(bit want_pending, bit want_idle, bit want_quiet, string what);
    bit pending = dut.g_port[1].u_engine.pending != '0;
    bit ended = 0;
    if (pending != want_pending || lane_be_idle[1] != want_idle || stage_be_quiet[1] != want_quiet) begin
      $error("%s: end conditions %0d %0d %0d, %0d %0d %0d planned", what, pending, lane_be_idle[1],
             stage_be_quiet[1], want_pending, want_idle, want_quiet);
      errors++;
    end
    repeat (50) begin
      @(negedge clk);
      ended |= !be_purge[1];
    end
    $display("flush held by %s: %0s", what, ended ? "ended" : "held");
    if (ended) begin
      $error("the flush ended while %s", what);
      errors++;
    end
  endtask

  // Retire writes to slot 7 of port 1. A write that disables the slot or names another stream
  // starts a flush only while the slot has requests outstanding, and a write that keeps both
  // starts none. The flush then lasts while requests are outstanding, the lane is busy or the
  // stage is not quiet, each held alone, and ends in the cycle after the last of them clears.
  task automatic retire_case();
    int slot = 7;
    int waited;
    directed_auto = 0;
    lane_hold_1 = 0;
    stage_hold_1 = 0;

    // two 64-byte jobs empty a bucket with no refill, and leave nothing outstanding
    slot_write(1, slot, B_RATE, 0);
    slot_write(1, slot, B_DEPTH, 0);
    slot_write(1, slot, B_CTRL, ctrl_word(1, 0, 107));
    wait_directed(2, 200, waited);
    while (directed_waiting.size() != 0) begin
      answer_directed(64, 0);
      @(posedge clk);
    end
    waited = 0;
    while (dut.g_port[1].u_engine.pending[slot] != '0 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (dut.g_port[1].u_engine.pending[slot] != '0 || directed_waiting.size() != 0) begin
      $error("retire: slot %0d did not settle with nothing outstanding", slot);
      errors++;
    end
    ctrl_write_1(ctrl_word(0, 0, 107), 0, "disable with nothing outstanding");
    ctrl_write_1(ctrl_word(0, 0, 108), 0, "another stream with nothing outstanding");

    // refills up to the depth of zero, then two requests outstanding
    slot_write(1, slot, B_RATE, 600);
    repeat (2 * BG_RATE_CYCLES) @(posedge clk);
    stream_1[slot] = 108;
    slot_write(1, slot, B_CTRL, ctrl_word(1, 0, 108));
    wait_directed(2, 200, waited);
    if (directed_waiting.size() != 2) begin
      $error("retire: %0d requests outstanding, two planned", directed_waiting.size());
      errors++;
    end
    slot_write(1, slot, B_RATE, 600);
    ctrl_write_1(ctrl_word(1, 0, 108), 0, "enable and stream kept with requests outstanding");
    stream_1[slot] = 109;
    ctrl_write_1(ctrl_word(1, 0, 109), 1, "another stream with requests outstanding");

    // each end condition held alone
    purge_held_1(1, 1, 1, "requests outstanding");
    lane_hold_1 = 1;
    while (directed_waiting.size() != 0) begin
      answer_directed(64, 0);
      @(posedge clk);
    end
    waited = 0;
    while (dut.g_port[1].u_engine.pending != '0 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    purge_held_1(0, 0, 1, "the lane busy");
    stage_hold_1 = 1;
    lane_hold_1 = 0;
    @(negedge clk);
    purge_held_1(0, 1, 0, "the stage not quiet");
    @(negedge clk);
    stage_hold_1 = 0;
    @(posedge clk);
    #1;
    $display("flush ended %0s the cycle after the stage became quiet", be_purge[1] ? "not in" : "in");
    if (be_purge[1]) begin
      $error("the flush did not end in the cycle after its last condition cleared");
      errors++;
    end

    // the new stream asks again, and a disable with a request outstanding starts a flush
    wait_directed(1, 200, waited);
    if (directed_waiting.size() == 0) begin
      $error("retire: no request of the new stream after the flush");
      errors++;
    end
    ctrl_write_1(ctrl_word(0, 0, 109), 1, "disable with requests outstanding");
    while (directed_waiting.size() != 0) begin
      answer_directed(64, 0);
      @(posedge clk);
    end
    waited = 0;
    while (be_purge[1] && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (be_purge[1]) begin
      $error("retire: the flush after the disable did not end");
      errors++;
    end
    stream_1[slot] = 107;
    directed_auto = 1;
  endtask

  task automatic samples_end();
    $display("window samples: %0d checked, %0d wrong, %0d dropped by a step; %0d cycles run",
             samples_checked, samples_wrong, samples_cancelled, cycle);
    if (samples_checked == 0) begin
      $error("no window sample checked");
      errors++;
    end
    $display("window floor: %0d cycles checked against the window maximum, %0d above it; %0d cycles checked while replaying, %0d wrong",
             floor_checks, floor_above_max, replay_checks, replay_floor_wrong);
    if (floor_checks == 0) begin
      $error("window floor not checked against the window maximum");
      errors++;
    end
  endtask

  task automatic purges_end();
    $display("flushes: port 0 %0d started, %0d cycles; port 1 %0d started, %0d cycles; %0d jobs discarded by the lane of port 0, %0d of port 1",
             purge_starts[0], purge_cycles[0], purge_starts[1], purge_cycles[1], discarded_0,
             discarded_1);
    if (purge_starts[0] == 0) begin
      $error("no flush on port 0");
      errors++;
    end
  endtask

  task automatic pool_hold_end();
    samples_end();
    purges_end();
    if (tt_late != 0) begin
      $error("%0d time-triggered frames left after their word", tt_late);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    int target;
    int launched_before;
    int fit_trials;
    repeat (5) @(posedge clk);

    // admission state must be known while the reset is held
    #1;
    for (int p = 0; p < P; p++) begin
      if ($isunknown(admit_state(p))) begin
        $error("port %0d admission state unknown in reset", p);
        errors++;
      end
    end
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

`ifdef BG_POOL_HOLD_ALONE
    pool_mode = 1;
    long_tt_case();
    full_pool_case();
    pool_hold_end();
`endif
`ifdef BG_LATE_CALENDAR_ALONE
    pool_mode = 1;
    late_calendar_case();
    pool_hold_end();
`endif
`ifdef BG_REENABLE_HOLD_ALONE
    pool_mode = 1;
    reenable_case();
    retire_case();
    pool_hold_end();
`endif

    // registers
    for (int p = 0; p < P; p++) begin
      for (int s = 0; s < CFG.be_slots; s++) begin
        reg_access(1, slot_addr(p, s, B_RATE), 32'(p * 16 + s + 1), 0, 0, 0);
        reg_access(1, slot_addr(p, s, B_DEPTH), 32'h00AB_0000 + 32'(s), 0, 0, 0);
        reg_access(1, slot_addr(p, s, B_GAP), {16'(300 + s), 16'(s)}, 0, 0, 0);
        reg_access(1, slot_addr(p, s, B_CTRL), ctrl_word(0, s[0], 2000 + s), 0, 0, 0);
      end
    end
    for (int p = 0; p < P; p++) begin
      for (int s = 0; s < CFG.be_slots; s++) begin
        reg_access(0, slot_addr(p, s, B_RATE), 0, 0, 32'(p * 16 + s + 1), 1);
        reg_access(0, slot_addr(p, s, B_DEPTH), 0, 0, 32'h00AB_0000 + 32'(s), 1);
        reg_access(0, slot_addr(p, s, B_GAP), 0, 0, {16'(300 + s), 16'(s)}, 1);
        reg_access(0, slot_addr(p, s, B_CTRL), 0, 0, ctrl_word(0, s[0], 2000 + s), 1);
      end
    end
    reg_access(0, slot_addr(0, 8, B_CTRL), 0, 1, 0, 0);
    reg_access(1, slot_addr(1, 15, B_RATE), 5, 1, 0, 0);
    reg_access(1, slot_addr(2, 0, B_RATE), 5, 1, 0, 0);
    reg_access(0, slot_addr(3, 7, B_GAP), 0, 1, 0, 0);
    reg_access(1, slot_addr(0, 0, B_CTRL), ctrl_word(1, 0, 2048), 1, 0, 0);
    reg_access(0, slot_addr(0, 0, B_CTRL), 0, 0, ctrl_word(0, 0, 2000), 1);
    reg_access(0, slot_addr(0, 0, 16'h10), 0, 0, ctrl_word(0, 1, 2001), 1);
    reg_access(1, slot_addr(0, 0, B_RATE), 32'hFFFF_0007, 0, 0, 0);
    reg_access(0, slot_addr(0, 0, B_RATE), 0, 0, 32'd7, 1);
    reg_access(1, slot_addr(0, 0, B_DEPTH), 32'hFF12_3456, 0, 0, 0);
    reg_access(0, slot_addr(0, 0, B_DEPTH), 0, 0, 32'h0012_3456, 1);
    reg_access(1, slot_addr(0, 0, B_CTRL), 32'hF000_FFFC | ctrl_word(0, 0, 5), 0, 0, 0);
    reg_access(0, slot_addr(0, 0, B_CTRL), 0, 0, ctrl_word(0, 0, 5), 1);

    // token bucket rates on port 1; slot 4 makes only 64-byte frames, so its count is exact to
    // within a few frames
    begin
      automatic int rate[5] = '{40, 100, 7, 256, 150};
      automatic int depth[5] = '{2000, 500, 100, 3000, 2000};
      automatic int frame_max[5] = '{1518, 1518, 1518, 1518, 64};
      for (int s = 0; s < 5; s++) begin
        slot_write(1, s, B_RATE, rate[s]);
        slot_write(1, s, B_DEPTH, depth[s]);
        slot_write(1, s, B_CTRL, ctrl_word(1, 0, 100 + s));
      end
      repeat (20_000) @(posedge clk);
      count_bytes = 1;
      repeat (RATE_CYCLES) @(posedge clk);
      count_bytes = 0;
      for (int s = 0; s < 5; s++) begin
        automatic real want = real'(rate[s]) * RATE_CYCLES / BG_RATE_CYCLES;
        // two requests in flight can each be charged once the bucket is below zero
        automatic real slack = depth[s] + 2 * frame_max[s] + rate[s];
        $display("slot %0d: %0d bytes in %0d cycles, %.0f programmed", s, bytes_made[s],
                 RATE_CYCLES, want);
        if (bytes_made[s] < want - slack || bytes_made[s] > want + slack) begin
          $error("slot %0d rate off the programmed rate", s);
          errors++;
        end
      end
      for (int s = 5; s < CFG.be_slots; s++) begin
        if (requests_seen[s] != 0) begin
          $error("disabled slot %0d requested", s);
          errors++;
        end
      end
      for (int s = 0; s < 5; s++) slot_write(1, s, B_CTRL, ctrl_word(0, 0, 100 + s));
    end

    // random gap mode with long frames and no refill: the bucket is never charged, so token
    // bucket mode afterwards runs from the refills alone
    begin
      automatic int gap_requests;
      automatic int rate_cycle;
      automatic int jobs_before;
      automatic int bucket_jobs;
      automatic int allowed;
      slot_write(1, DIRECTED_SLOT, B_RATE, 0);
      slot_write(1, DIRECTED_SLOT, B_DEPTH, 0);
      slot_write(1, DIRECTED_SLOT, B_GAP, 0);
      slot_write(1, DIRECTED_SLOT, B_CTRL, ctrl_word(1, 1, 100 + DIRECTED_SLOT));
      repeat (10_000) @(posedge clk);
      gap_requests = requests_seen[DIRECTED_SLOT];
      directed_len = 64;
      rate_cycle = cycle;
      slot_write(1, DIRECTED_SLOT, B_RATE, 64);
      slot_write(1, DIRECTED_SLOT, B_DEPTH, 20_000);
      slot_write(1, DIRECTED_SLOT, B_CTRL, ctrl_word(1, 0, 100 + DIRECTED_SLOT));
      jobs_before = jobs_made[DIRECTED_SLOT];
      repeat (2000) @(posedge clk);
      // a 64-byte job per refill since the rate was set, two in flight and two left from gap mode
      allowed = (cycle - rate_cycle) / 64 + 1 + 4;
      bucket_jobs = jobs_made[DIRECTED_SLOT] - jobs_before;
      $display("random gap, long frames: %0d requests; then token bucket: %0d jobs, %0d allowed",
               gap_requests, bucket_jobs, allowed);
      // a frame of at most LEN_OVERSIZE bytes and no gap, then the next one admitted: at least one
      // request in 1,233 words
      if (gap_requests < 10_000 / ((LEN_OVERSIZE + 20 + 7) / 8 + 30) - 1) begin
        $error("random gap slot stopped requesting");
        errors++;
      end
      if (bucket_jobs < 20 || bucket_jobs > allowed) begin
        $error("token bucket after random gap off its refills, the bucket was charged in gap mode");
        errors++;
      end
      slot_write(1, DIRECTED_SLOT, B_CTRL, ctrl_word(0, 0, 100 + DIRECTED_SLOT));
      repeat (100) @(posedge clk);
      directed_len = 0;
    end

    // token bucket: two oversize frames charged from a bucket at zero take it to -19,200, and
    // the next request waits for 32 refills of 600
    begin
      automatic int waited;
      automatic int refill_wait;
      directed_auto = 0;
      slot_write(1, 7, B_RATE, 600);
      slot_write(1, 7, B_DEPTH, 0);
      repeat (2 * BG_RATE_CYCLES) @(posedge clk);
      slot_write(1, 7, B_CTRL, ctrl_word(1, 0, 107));
      wait_directed(2, 200, waited);
      repeat (300) @(posedge clk);
      if (directed_waiting.size() != 2) begin
        $error("token bucket at zero gave %0d requests, two expected", directed_waiting.size());
        errors++;
      end
      while (directed_waiting.size() != 0) begin
        answer_directed(LEN_OVERSIZE, 0);
        @(posedge clk);
      end
      wait_directed(1, 4000, refill_wait);
      $display("two oversize frames from an empty bucket: next request after %0d cycles",
               refill_wait);
      if (refill_wait < 30 * BG_RATE_CYCLES || refill_wait > 33 * BG_RATE_CYCLES) begin
        $error("request %0d cycles after two oversize charges, 32 refills expected", refill_wait);
        errors++;
      end

      // requests made in random gap mode stay uncharged when the slot returns to token bucket
      // mode before their jobs are made
      slot_write(1, 7, B_CTRL, ctrl_word(0, 0, 107));
      answer_flush(64);
      // refilled to its depth of zero
      repeat (40 * BG_RATE_CYCLES) @(posedge clk);
      slot_write(1, 7, B_CTRL, ctrl_word(1, 1, 107));
      wait_directed(2, 200, waited);
      slot_write(1, 7, B_CTRL, ctrl_word(1, 0, 107));
      repeat (20) @(posedge clk);
      if (directed_waiting.size() != 2) begin
        $error("random gap slot gave %0d requests, two expected", directed_waiting.size());
        errors++;
      end
      while (directed_waiting.size() != 0) begin
        answer_directed(LEN_OVERSIZE, 0);
        @(posedge clk);
      end
      wait_directed(1, 1000, waited);
      $display("after the switch back to token bucket: next request after %0d cycles", waited);
      if (waited > 100) begin
        $error("requests made in random gap mode were charged to the bucket");
        errors++;
      end
      slot_write(1, 7, B_CTRL, ctrl_word(0, 0, 107));
      answer_flush(64);
      directed_auto = 1;
      repeat (100) @(posedge clk);
    end

    // background only, nothing time-triggered ahead: any frame fits
    slot_write(0, 2, B_RATE, 32'hFFFF);
    slot_write(0, 2, B_DEPTH, 32'hFF_FFFF);
    slot_write(0, 2, B_CTRL, ctrl_word(1, 0, 2002));
    be_offer = 1;
    be_slot = 2;
    repeat (20_000) @(posedge clk);
    $display("background alone: %0d frames", be_sent);
    if (be_sent < 100) begin
      $error("background frames held back with no time-triggered frame ahead");
      errors++;
    end

    // random time-triggered frames with background filling the gaps
    wait_wire_idle();
    be_offer = 1;
    target = cycle + 50;
    for (int i = 0; i < 1500; i++) begin
      automatic int len = random_len();
      target += $urandom_range(0, 3) == 0 ? $urandom_range(2000, 4000) : $urandom_range(0, 300);
      tt_list.push_back(tt_at(target, len, 1));
      target += 5 + len / 8;
    end
    launched_before = be_sent;
    wait_tt_done();
    $display("random schedule: %0d time-triggered, %0d late, %0d background between", tt_sent,
             tt_late, be_sent - launched_before);
    if (be_sent - launched_before < 500) begin
      $error("guard band let too few background frames through");
      errors++;
    end

    // falling bounds and time steps forward and back, one of them during the rewind of another
    wait_wire_idle();
    lower_bounds = 1;
    be_offer = 1;
    launched_before = be_sent;
    begin
      automatic longint amount[4] = '{50_000, -30_000, 70_000, -1_000_000};
      automatic int rewind_words[4] = '{1_900, 1, 300, 800};
      automatic int lookahead_words = int'(longint'(CFG.lookahead_ns) * 1000 / PS_PER_CYCLE) + 1;
      for (int round = 0; round < 4; round++) begin
        schedule_tt(cycle + lookahead_words + 20, 120);
        repeat ($urandom_range(3_000, 9_000)) @(posedge clk);
        time_step(amount[round], rewind_words[round]);
        if (round == 2) time_step(9_000, 400);
        rewind_end();
      end
      schedule_tt(cycle + lookahead_words + 20, 120);
    end
    wait_tt_done();
    lower_bounds = 0;
    $display("falling bounds and %0d steps: %0d time-triggered flushed, %0d background, %0d during rewinds, %0d bounds lowered",
             steps_done, tt_flushed, be_sent - launched_before, be_in_rewind, bounds_lowered);
    if (tt_flushed == 0 || be_in_rewind < 20 || bounds_lowered < 1000 || be_sent - launched_before < 200) begin
      $error("falling bounds and steps: scenario too thin");
      errors++;
    end

    // 65-byte background frame ahead of a line-rate burst
    be_len_next = 65;
    fit_trials = 0;
    for (int offset = 4; offset < 40; offset++) begin
      automatic int starts[8] = '{0, 10, 21, 31, 42, 52, 63, 73};
      wait_wire_idle();
      launched_before = be_sent;
      target = cycle + offset;
      foreach (starts[k]) tt_list.push_back(tt_at(target + starts[k], 64, 0));
      be_offer = 1;
      wait (cycle > target);
      if (be_sent != launched_before) begin
        fit_trials++;
        if (fit_trials == 1) begin
          $display("background frame first sent ahead of a burst %0d words away", offset);
        end
      end
      wait (tt_head == tt_list.size());
      be_offer = 0;
      repeat (60) @(posedge clk);
    end
    be_len_next = 0;
    $display("burst trials: background frame sent ahead in %0d of 36", fit_trials);
    if (fit_trials == 0 || fit_trials == 36) begin
      $error("burst trials did not cover both outcomes");
      errors++;
    end

    // random gap mode on slot 1
    wait (!be_head_valid[0]);
    repeat (10) @(posedge clk);
    slot_write(0, 1, B_GAP, {16'd400, 16'd100});
    slot_write(0, 1, B_CTRL, ctrl_word(1, 1, 7));
    be_slot = 1;
    be_offer = 1;
    launched_before = be_sent;
    wait (be_sent > launched_before);
    gap_model = xorshift(gap_model);
    measure_gap = 1;
    repeat (100_000) @(posedge clk);
    measure_gap = 0;

    // a maximum below the minimum gives the minimum
    slot_write(0, 1, B_GAP, {16'd50, 16'd200});
    launched_before = be_sent;
    wait (be_sent > launched_before + 1);
    fixed_gap = 1;
    repeat (5_000) @(posedge clk);
    fixed_gap = 0;
    be_offer = 0;
    $display("inverted gap range: %0d frames, %0d off the minimum", fixed_samples, fixed_wrong);
    if (fixed_samples < 10 || fixed_wrong != 0) begin
      $error("inverted gap range did not give the minimum");
      errors++;
    end
    $display("random gap: %0d frames, idle bytes %0d..%0d, mean %.1f", gap_samples, gap_min_seen,
             gap_max_seen, real'(gap_sum) / gap_samples);
    if (gap_mismatch != 0) begin
      $error("%0d of %0d gaps differ from the reference draw", gap_mismatch, gap_samples);
      errors++;
    end
    // the idle bytes differ from the drawn gap by the rounding to words and the deficit idle count
    if (gap_samples < 300 || gap_min_seen < 100 - 8 || gap_max_seen > 400 + 24 ||
        real'(gap_sum) / gap_samples < 240.0 || real'(gap_sum) / gap_samples > 280.0) begin
      $error("random gaps outside [100, 400] or off their mean");
      errors++;
    end

    // reset under request traffic, then a register read in the first cycle after it
    slot_write(1, 5, B_RATE, 300);
    slot_write(1, 5, B_DEPTH, 4000);
    slot_write(1, 5, B_CTRL, ctrl_word(1, 0, 105));
    repeat (2000) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (be_req_valid != '0 || be_grant != '0 || reg_rsp != '0) begin
      $error("outputs not cleared by reset");
      errors++;
    end
    done_queue.delete();
    done_delay.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: REG_ADDR_W'(slot_addr(1, 5, B_RATE)), wdata: '0};
    @(posedge clk);
    reg_req <= '0;
    @(posedge clk);
    if (!reg_rsp.valid || reg_rsp.error || reg_rsp.rdata != '0) begin
      $error("first access after reset answered %0d/%0d/%08x", reg_rsp.valid, reg_rsp.error,
             reg_rsp.rdata);
      errors++;
    end
    requests_seen[5] = 0;
    slot_write(1, 5, B_RATE, 300);
    slot_write(1, 5, B_DEPTH, 4000);
    slot_write(1, 5, B_CTRL, ctrl_word(1, 0, 105));
    repeat (2000) @(posedge clk);
    $display("after reset: %0d requests from slot 5", requests_seen[5]);
    if (requests_seen[5] < 5) begin
      $error("requests did not resume after reset");
      errors++;
    end
    slot_write(1, 5, B_CTRL, ctrl_word(0, 0, 105));

    // From here port 0 runs through the pool, and its random source starts from the seed again.
    pool_mode = 1;
    source_0 = 32'h2545_F491;
    admit_bound_case();
    in_sight_case();
    window_max_case();
    sample_gap_case();
    step_hold_case();
    floor_limit_case();
    replay_floor_case();
    switch_restart_case();

    // A slot whose 9,216-byte frames never fit between time-triggered frames 2,500 ns apart
    // (2,963 ns by the guard band) is never admitted, and a slot of 64-byte frames beside it keeps
    // its rate of one frame per 64 cycles.
    begin
      automatic int first = cycle + 100;
      automatic int frames_before;
      automatic int measured = 12_000;
      automatic int want = measured / 64;
      automatic int admit_before;
      cal_cycle_0 <= 2500;
      for (int i = 0; i < 60; i++) begin
        tt_list.push_back(tt_at(first + int'(longint'(i) * 2_500_000 / PS_PER_CYCLE), 64, 0));
      end
      pool_slot(3, 0, 64, 2000, 0, 0, 64, 64);
      repeat (4000) @(posedge clk);
      pool_slot(5, 0, 4000, 20_000, 0, 0, 9216, 9216);
      repeat (2000) @(posedge clk);
      frames_before = started_frames[3];
      admit_before = admit_seen[0][5];
      repeat (measured) @(posedge clk);
      $display("frames that never fit: slot 3 started %0d frames in %0d cycles (rate %0d), slot 5 %0d admitted cycles, %0d jobs waiting",
               started_frames[3] - frames_before, measured, want, admit_seen[0][5], jobs_of(5));
      if (started_frames[3] - frames_before < want * 9 / 10) begin
        $error("a slot of frames that never fit held back the slot beside it");
        errors++;
      end
      if (admit_seen[0][5] != admit_before || started_frames[5] != 0 || jobs_of(5) == 0) begin
        $error("frames that never fit were admitted, or none waited");
        errors++;
      end
      pool_slot_off(3, 0);
      wait_tt_done();
      // with no time-triggered frame ahead the long frames leave an idle port
      repeat (4000) @(posedge clk);
      $display("idle port: %0d frames of 9,216 bytes", started_frames[5]);
      if (started_frames[5] < 2) begin
        $error("9,216-byte frames held back on an idle port");
        errors++;
      end
      pool_slot_off(5, 0);
      drain(5, 10_000);
    end

    // A long random gap beside a token bucket: the bucket slot keeps 2 bytes a cycle, and the gap
    // slot starts every ceil((256 + 20 + 16,000) / 8) = 2,035 words or a frame later.
    begin
      automatic int measured = 23_000;
      automatic longint bytes_before;
      automatic int frames_before;
      pool_slot(2, 0, 128, 2128, 0, 0, 256, 256);
      pool_slot(4, 1, 0, 0, 16_000, 16_000, 256, 256);
      repeat (3000) @(posedge clk);
      bytes_before = started_bytes[2];
      frames_before = started_frames[4];
      repeat (measured) @(posedge clk);
      $display("long gap beside a bucket: slot 2 %0d bytes in %0d cycles, slot 4 %0d frames",
               started_bytes[2] - bytes_before, measured, started_frames[4] - frames_before);
      if (started_bytes[2] - bytes_before < longint'(measured) * 2 * 9 / 10) begin
        $error("a long random gap held back the token bucket slot beside it");
        errors++;
      end
      if (started_frames[4] - frames_before < measured / 2035 - 1) begin
        $error("random gap slot sent fewer frames than its gap allows");
        errors++;
      end
      pool_slot_off(2, 0);
      pool_slot_off(4, 1);
      drain(2, 2000);
      drain(4, 3000);
    end

    // A random gap slot disabled with GAP_MODE kept: its frames leave without a gap, it draws
    // nothing, not even for a register write, and the port's other slots carry on.
    begin
      automatic int left;
      automatic int off_cycle;
      automatic int checked_before;
      automatic longint bytes_before;
      pool_slot(6, 1, 0, 0, 2000, 2400, 64, 264);
      repeat (7800) @(posedge clk);
      // off between two draws: ten cycles after a start, with the next frame some 250 words away
      begin
        automatic int seen = started_frames[6];
        wait (started_frames[6] != seen);
      end
      repeat (10) @(posedge clk);
      pool_slot_off(6, 1);
      off_cycle = cycle;
      left = jobs_of(6);
      slot_write(0, 6, B_GAP, {16'd900, 16'd800});
      while (jobs_of(6) != 0 && cycle < off_cycle + 200) @(posedge clk);
      $display("gap slot disabled: %0d frames, %0d left at the write, %0d still waiting after %0d cycles",
               started_frames[6], left, jobs_of(6), cycle - off_cycle);
      if (left == 0 || jobs_of(6) != 0) begin
        $error("frames of a disabled random gap slot waited for a gap");
        errors++;
      end
      checked_before = gap_checked;
      pool_slot(7, 1, 0, 0, 300, 600, 64, 64);
      gap_exact[7] = 1;
      repeat (5000) @(posedge clk);
      pool_slot_off(7, 1);
      $display("gap slot after it: %0d gaps checked against the reference draws",
               gap_checked - checked_before);
      if (gap_checked - checked_before < 50) begin
        $error("too few gaps checked after the disabled slot");
        errors++;
      end
      drain(7, 2000);
      pool_slot(2, 0, 256, 4000, 0, 0, 64, 1518);
      repeat (1000) @(posedge clk);
      bytes_before = started_bytes[2];
      repeat (11_700) @(posedge clk);
      $display("token bucket slot after it: %0d bytes in 11,700 cycles", started_bytes[2] - bytes_before);
      if (started_bytes[2] - bytes_before < 11_700 * 4 * 9 / 10) begin
        $error("the port stopped after a random gap slot was disabled");
        errors++;
      end
      pool_slot_off(2, 0);
    end
    if (gap_early != 0 || gap_late != 0 || gap_in_flight != 0) begin
      $error("random gaps: %0d early, %0d late, %0d admitted with a frame in flight", gap_early,
             gap_late, gap_in_flight);
    end

    if (tt_late != 0) begin
      $error("%0d time-triggered frames left after their word", tt_late);
      errors++;
    end
    samples_end();
    purges_end();
    if (purge_starts[1] == 0) begin
      $error("no flush on port 1");
      errors++;
    end
    $display("window maximum periods: %0d first periods checked, %0d of them with no calendar",
             learn_checked, learn_checked_idle);
    if (learn_checked_idle == 0 || learn_checked == learn_checked_idle) begin
      $error("first periods of the window maximum not checked with and without a calendar");
      errors++;
    end
    $display("guard band picks checked %0d, calendar alone %0d", pick_checks, pick_later_only);
    if (pick_checks == 0 || pick_later_only == 0) begin
      $error("guard band pick checks not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // The window floor is never above the window maximum of the same cycle, and while a port
  // has replayed for three cycles it is zero, or 8,191 ns with nothing in sight. These checks
  // stand after the stimulus, which keeps the random draws of the processes above unchanged.
  function automatic logic [12:0] floor_of(int p);
    return p == 0 ? dut.g_port[0].u_engine.u_admit.window_floor :
        dut.g_port[1].u_engine.u_admit.window_floor;
  endfunction

  function automatic logic [12:0] max_of(int p);
    return p == 0 ? dut.g_port[0].u_engine.u_admit.window_max :
        dut.g_port[1].u_engine.u_admit.window_max;
  endfunction

  function automatic logic in_sight_of(int p);
    return p == 0 ? dut.g_port[0].u_engine.u_admit.first_valid_q :
        dut.g_port[1].u_engine.u_admit.first_valid_q;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_seen_q <= '0;
    end else begin
      for (int p = 0; p < P; p++) begin
        if (in_sight_q[p]) begin
          floor_checks++;
          if (floor_of(p) > max_of(p)) begin
            if (floor_above_max < 5) begin
              $error("port %0d window floor %0d ns above the window maximum %0d ns", p,
                     floor_of(p), max_of(p));
            end
            floor_above_max++;
            errors++;
          end
        end
        if (replay_seen_q[p] == 3'b111) begin
          replay_checks++;
          if (floor_of(p) != (in_sight_q[p] ? 13'd0 : 13'd8191)) begin
            if (replay_floor_wrong < 5) begin
              $error("port %0d window floor %0d ns while replaying", p, floor_of(p));
            end
            replay_floor_wrong++;
            errors++;
          end
        end
        replay_seen_q[p] <= {replay_seen_q[p][1:0], cal_cycle[p] == '1};
      end
    end
    for (int p = 0; p < P; p++) begin
      in_sight_q[p] <= rst_n && in_sight_of(p);
    end
  end

endmodule
