module tb;

  import stg_pkg::*;

  localparam stg_cfg_t CFG = STG_CFG_FULL;
  localparam int unsigned LINES = CFG.stage_bytes / 16;
  localparam int unsigned WATCHDOG = 600_000;
  localparam longint PS_PER_CYCLE = 2560;
  // start just below a second so the run crosses it
  localparam longint START_NS = 64'd7_999_990_000;
  localparam int unsigned VISIBLE_CYCLES = 8;

  typedef struct {
    int           id;
    bit           be;
    bit           replay;
    int           len;
    longint       sched_ns;
    int           slot;
    int           start;
    int           pushed;
    int           epoch;
    int           inj;
    byte unsigned data[$];
  } frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic alloc_valid = 1'b0;
  stg_alloc_t alloc = '0;
  logic alloc_ready;
  logic [LINE_W-1:0] alloc_start;
  logic line_valid = 1'b0;
  stg_line_t line = '0;
  logic rec_valid = 1'b0;
  stg_rec_t rec = '0;
  stg_time_t tl;
  stg_time_t tl_next;
  stg_step_t step = '0;
  logic launch_valid;
  stg_launch_t launch;
  logic word_valid;
  logic [WIRE_W-1:0] word;
  logic start_ok;
  logic wire_free = 1'b1;
  stg_next_t stage_next;
  logic be_head_valid;
  logic [LEN_W-1:0] be_head_len;
  logic [SLOT_W-1:0] be_head_slot;
  logic be_grant;
  logic be_grant_raw = 1'b0;
  logic be_start;
  logic be_purge = 1'b0;
  logic be_dropped;
  logic be_quiet;
  logic frame_start;
  logic [LEN_W-1:0] frame_len;
  logic strm_old_tt;
  logic lane_old_tt;
  logic lane_flush_valid = 1'b0;
  stg_flush_evt_t lane_flush = '0;
  logic lane_flush_ready;
  logic flush_evt_valid;
  stg_flush_evt_t flush_evt;
  logic flush_evt_ready = 1'b1;
  logic rewind_valid;
  stg_flush_evt_t rewind;
  logic rewind_ready = 1'b1;
  logic tt_rewinds_queued;
  logic rewind_done;
  logic step_busy;

  stg_stage #(
    .CFG(CFG),
    .PORT(2)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc(alloc),
    .alloc_ready(alloc_ready),
    .alloc_start(alloc_start),
    .line_valid(line_valid),
    .line(line),
    .rec_valid(rec_valid),
    .rec(rec),
    .tl(tl),
    .tl_next(tl_next),
    .step(step),
    .launch_valid(launch_valid),
    .launch(launch),
    .word_valid(word_valid),
    .word(word),
    .mac_start_ok(start_ok),
    .stage_next(stage_next),
    .be_head_valid(be_head_valid),
    .be_head_len(be_head_len),
    .be_head_slot(be_head_slot),
    .be_grant(be_grant),
    .be_start(be_start),
    .be_purge(be_purge),
    .be_dropped(be_dropped),
    .be_quiet(be_quiet),
    .frame_start(frame_start),
    .frame_len(frame_len),
    .strm_old_tt(strm_old_tt),
    .lane_old_tt(lane_old_tt),
    .lane_flush_valid(lane_flush_valid),
    .lane_flush(lane_flush),
    .lane_flush_ready(lane_flush_ready),
    .flush_evt_valid(flush_evt_valid),
    .flush_evt(flush_evt),
    .flush_evt_ready(flush_evt_ready),
    .rewind_valid(rewind_valid),
    .rewind(rewind),
    .rewind_ready(rewind_ready),
    .tt_rewinds_queued(tt_rewinds_queued),
    .rewind_done(rewind_done),
    .step_busy(step_busy)
  );

  always #2 clk = ~clk;

  // the mac drops start permission while it takes a launch, as the real one does
  assign start_ok = wire_free && !launch_valid;

  int cycle = 0;
  int errors = 0;

  function automatic longint ns_at(int n);
    return START_NS + (longint'(n) * PS_PER_CYCLE) / 1000;
  endfunction

  function automatic stg_time_t to_time(longint total_ns);
    stg_time_t t;
    t.sec = SEC_W'(total_ns / 1_000_000_000);
    t.ns = NS_W'(total_ns % 1_000_000_000);
    return t;
  endfunction

  function automatic longint from_time(stg_time_t t);
    return longint'(t.sec) * 1_000_000_000 + longint'(t.ns);
  endfunction

  // time base: tl is the time of the word decided in this cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    tl <= to_time(ns_at(cycle));
    tl_next <= to_time(ns_at(cycle + 1));
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $finish;
    end
  end

  initial begin
    tl = to_time(ns_at(0));
    tl_next = to_time(ns_at(1));
  end

  // jobs and model state
  frame_t tt_jobs[$];
  frame_t be_jobs[$];
  frame_t tt_staged[$];
  frame_t be_staged[$];
  int next_id = 0;
  // step model: the epoch in force, frames not yet launched or flushed, rows owed a rewind
  int tb_epoch = 0;
  frame_t alive[int];
  frame_t rewind_owed[int];
  int old_jobs = 0;
  bit building = 0;
  int building_epoch = 0;
  int discards_pending = 0;
  int strm_hold_until = 0;
  bit rec_pushed = 0;
  bit lane_busy = 0;
  int dropped_by_reset = 0;
  int lane_gaps = 0;
  int mac_extra = 0;
  int grant_pct = 0;
  int launched_tt = 0;
  int launched_be = 0;
  int launched_late = 0;
  int exact_word = 0;
  int alloc_stalls = 0;
  int wrap_tt = 0;
  int wrap_be = 0;
  // share of time-triggered frames that are replay copies, and what became of them
  int replay_pct = 0;
  int launched_replay = 0;
  int replay_flushed = 0;
  int replay_dropped = 0;
  // background flush: the purge level, the background jobs it may still discard in the lane, and
  // the background records, events and rewinds the stage holds as seen from its ports
  int purge_pct = 0;
  int purge_quota = 0;
  bit purge_on_discard = 0;
  bit lane_be_busy = 0;
  frame_t be_flushed[int];
  bit be_flushed_id[int];
  int be_drops = 0;
  int be_discards = 0;
  int be_events = 0;
  int be_rewinds = 0;
  int tt_queued_count = 0;
  int tt_behind_be = 0;
  int purges = 0;
  int drop_waits_tt = 0;
  int drop_waits_lane = 0;
  int be_records_held = 0;
  int be_events_held = 0;
  int quiet_cycles = 0;

  function automatic frame_t make_frame(bit be, int len, longint sched_ns);
    frame_t f;
    f.id = next_id++;
    f.be = be;
    f.replay = !be && ($urandom_range(0, 99) < replay_pct);
    f.len = len;
    f.sched_ns = sched_ns;
    f.slot = $urandom_range(0, 7);
    f.epoch = tb_epoch;
    f.inj = $urandom_range(0, 32'hFFFF_FFFF);
    for (int i = 0; i < len - 4; i++) f.data.push_back(8'($urandom));
    if (!be) alive[f.id] = f;
    return f;
  endfunction

  function automatic stg_seq_state_t seq_state_of(frame_t f);
    stg_seq_state_t state;
    state.seq = SEQ_W'(f.id);
    state.inj_done = f.inj[15:0];
    state.inj_phase = f.inj[31:16];
    state.restart = 2'(f.id % 3);
    return state;
  endfunction

  function automatic int lines_of(int len);
    return (len - 4 + 15) / 16;
  endfunction

  // lane model: one frame at a time, lines in a shuffled order, record after the last line
  // it drives on the falling edge so that every simulator samples the same values
  task automatic build(ref frame_t f);
    int order[$];
    int deferred[$];
    @(negedge clk);
    alloc_valid = 1'b1;
    alloc.be = f.be;
    alloc.lines = (LINE_W + 1)'(lines_of(f.len));
    #1;
    while (!alloc_ready) begin
      @(negedge clk);
      #1;
    end
    f.start = int'(alloc_start);
    @(negedge clk);
    alloc_valid = 1'b0;
    for (int i = 0; i < lines_of(f.len); i++) begin
      if (i < 3 && $urandom_range(0, 3) == 0) deferred.push_back(i);
      else order.push_back(i);
    end
    foreach (deferred[i]) order.push_back(deferred[i]);
    foreach (order[k]) begin
      logic [LINE_DATA_W-1:0] data = {$urandom, $urandom, $urandom, $urandom};
      for (int j = 0; j < 16; j++) begin
        if (16 * order[k] + j < f.data.size()) data[8*j+:8] = f.data[16*order[k]+j];
      end
      line_valid = 1'b1;
      line.be = f.be;
      line.line = LINE_W'((f.start + order[k]) % LINES);
      line.data = data;
      if (k == order.size() - 1 && $urandom_range(0, 1) == 0) begin
        push_record(f);
      end
      @(negedge clk);
      line_valid = 1'b0;
      rec_valid = 1'b0;
      if (lane_gaps != 0) repeat ($urandom_range(0, lane_gaps)) @(negedge clk);
    end
    if (!rec_pushed) begin
      repeat ($urandom_range(0, 3)) @(negedge clk);
      push_record(f);
      @(negedge clk);
      rec_valid = 1'b0;
    end
    rec_pushed = 0;
  endtask

  // called between edges, where cycle already names the next cycle
  task automatic push_record(ref frame_t f);
    rec_valid = 1'b1;
    rec = '0;
    rec.be = f.be;
    rec.start = LINE_W'(f.start);
    rec.len = LEN_W'(f.len);
    rec.sched = to_time(f.sched_ns);
    rec.stream = f.replay ? '0 : STREAM_W'(f.id);
    rec.seq = SEQ_W'(f.id);
    rec.seq_state = f.replay ? '0 : seq_state_of(f);
    rec.replay = f.replay;
    rec.sig_en = f.replay && f.inj[0];
    rec.sig_off = f.replay ? SIG_OFF_W'(2 * f.inj[8:1]) : '0;
    rec.epoch = EPOCH_W'(f.epoch);
    rec.slot = SLOT_W'(f.slot);
    rec_pushed = 1;
    if (!f.be) building = 0;
    f.pushed = cycle - 1;
    if (f.be) be_staged.push_back(f);
    else tt_staged.push_back(f);
  endtask

  // a job that is old when the lane takes it is reported and not built
  task automatic discard(frame_t f);
    if (!f.be) discards_pending++;
    @(negedge clk);
    lane_flush_valid = 1'b1;
    if (purge_on_discard && !f.be) be_purge = 1'b1;
    lane_flush.be = f.be;
    lane_flush.replay = 1'b0;
    lane_flush.stream = STREAM_W'(f.id);
    lane_flush.len = LEN_W'(f.len);
    lane_flush.seq_state = seq_state_of(f);
    @(posedge clk);
    while (!lane_flush_ready) @(posedge clk);
    @(negedge clk);
    lane_flush_valid = 1'b0;
    lane_flush.be = 1'b0;
    if (!f.be) discards_pending--;
    repeat ($urandom_range(0, 4)) @(negedge clk);
  endtask

  assign lane_old_tt = (building && building_epoch != tb_epoch) || old_jobs != 0 ||
      discards_pending != 0;
  assign strm_old_tt = cycle < strm_hold_until;

  initial begin
    frame_t f;
    @(posedge rst_n);
    forever begin
      lane_busy = 1;
      if (tt_jobs.size() != 0) begin
        f = tt_jobs.pop_front();
        if (f.epoch != tb_epoch) begin
          old_jobs--;
          // a replay job that was never copied leaves without a flush report
          if (f.replay) begin
            alive.delete(f.id);
            replay_dropped++;
            repeat ($urandom_range(0, 4)) @(negedge clk);
          end else begin
            discard(f);
          end
        end else begin
          building = 1;
          building_epoch = f.epoch;
          build(f);
        end
      end else if (be_jobs.size() != 0 && !be_purge) begin
        f = be_jobs.pop_front();
        build(f);
      end else if (be_jobs.size() != 0 && purge_quota > 0) begin
        // a job that had asked for lines is built, the others are discarded
        purge_quota--;
        f = be_jobs.pop_front();
        lane_be_busy = 1;
        if ($urandom_range(0, 1) == 0) begin
          build(f);
        end else begin
          be_flushed[f.id] = f;
          be_flushed_id[f.id] = 1'b1;
          be_discards++;
          discard(f);
        end
        lane_be_busy = 0;
      end else begin
        lane_busy = 0;
        @(posedge clk);
      end
    end
  end

  // mac model: the wire stays busy for the frame and its gap, plus random stalls
  int busy_until = 0;
  always @(posedge clk) begin
    if (launch_valid) begin
      busy_until = cycle - 2 + 2 + (launch.rec.len + 12 + 7) / 8;
    end
    wire_free <= (cycle >= busy_until) && ($urandom_range(0, 99) >= mac_extra);
    be_grant_raw <= ($urandom_range(0, 99) < grant_pct);
  end

  // the background unit grants no start while it purges
  assign be_grant = be_grant_raw && !be_purge;

  // A purge starts at random or from a scenario and ends as the engine ends it, once no job is
  // left to discard, the lane holds no background job and the stage reports quiet.
  always @(negedge clk) begin
    if (rst_n && !be_purge && purge_pct != 0 && $urandom_range(0, 999) < purge_pct) begin
      be_purge = 1'b1;
      purge_quota = $urandom_range(0, 2);
    end else if (be_purge && (purge_quota == 0 || be_jobs.size() == 0) && !lane_be_busy &&
                 be_quiet) begin
      be_purge = 1'b0;
      purges++;
    end
  end

  // launch and word checks
  frame_t cur;
  int cur_word = -1;
  bit be_grant_seen[int];
  always @(posedge clk) be_grant_seen[cycle-1] = be_grant && start_ok;

  // background start reported in the cycle of the decision, with the head it names
  bit be_start_seen[int];
  int be_start_slot[int];
  int be_start_len[int];
  int be_starts = 0;
  always @(posedge clk) begin
    be_start_seen[cycle-1] = be_start;
    be_start_slot[cycle-1] = int'(be_head_slot);
    be_start_len[cycle-1] = int'(be_head_len);
    if (rst_n && be_start) be_starts++;
  end

  // start of a frame of either class, reported in the cycle of the decision with its length
  bit frame_start_seen[int];
  int frame_start_len[int];
  int frame_starts = 0;
  always @(posedge clk) begin
    frame_start_seen[cycle-1] = frame_start;
    frame_start_len[cycle-1] = int'(frame_len);
    if (rst_n && frame_start) frame_starts++;
  end

  // coverage of full buffers and of frames that wrap the ring
  always @(posedge clk) begin
    if (alloc_valid && !alloc_ready) alloc_stalls++;
    if (alloc_valid && alloc_ready && 32'(alloc_start) + 32'(alloc.lines) > LINES) begin
      if (alloc.be) wrap_be++;
      else wrap_tt++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // values sampled here belong to cycle - 1; a launch seen now was decided in cycle - 2
      if (launch_valid) begin
        automatic int decided = cycle - 2;
        automatic longint tl_ns = ns_at(decided);
        automatic longint next_ns = ns_at(decided + 1);
        if (cur_word >= 0) begin
          $error("launch while frame %0d is still streaming", cur.id);
          errors++;
        end
        if (launch.rec.be) begin
          if (be_staged.size() == 0) begin
            $error("background launch with nothing staged");
            errors++;
          end else begin
            cur = be_staged.pop_front();
            launched_be++;
            if (be_flushed_id.exists(int'(launch.rec.seq))) begin
              $error("dropped background frame %0d launched", launch.rec.seq);
              errors++;
            end
            if (!be_grant_seen[decided]) begin
              $error("background frame %0d started without a grant", cur.id);
              errors++;
            end
            if (!be_start_seen[decided] || be_start_slot[decided] != cur.slot ||
                be_start_len[decided] != cur.len) begin
              $error("background frame %0d (slot %0d, %0d bytes) started with be_start %0d %0d %0d",
                     cur.id, cur.slot, cur.len, be_start_seen[decided], be_start_slot[decided],
                     be_start_len[decided]);
              errors++;
            end
            foreach (tt_staged[i]) begin
              if (tt_staged[i].pushed + int'(VISIBLE_CYCLES) <= decided &&
                  tt_staged[i].epoch == epoch_at(decided) && tt_staged[i].sched_ns < next_ns) begin
                $error("background frame %0d started over due frame %0d", cur.id, tt_staged[i].id);
                errors++;
              end
            end
          end
        end else begin
          if (tt_staged.size() == 0) begin
            $error("time-triggered launch with nothing staged");
            errors++;
          end else begin
            cur = tt_staged.pop_front();
            launched_tt++;
            if (be_start_seen[decided]) begin
              $error("be_start with time-triggered frame %0d", cur.id);
              errors++;
            end
            launched_replay += cur.replay;
            alive.delete(cur.id);
            if (cur.epoch != epoch_at(decided)) begin
              $error("frame %0d of epoch %0d launched in epoch %0d", cur.id, cur.epoch,
                     epoch_at(decided));
              errors++;
            end
            if (cur.sched_ns >= next_ns) begin
              $error("frame %0d started late_before its word", cur.id);
              errors++;
            end
            if (launch.late != (cur.sched_ns < tl_ns)) begin
              $error("frame %0d late flag %0d, sched %0d, word %0d", cur.id, launch.late,
                     cur.sched_ns, tl_ns);
              errors++;
            end
            if (!launch.late) exact_word++;
            launched_late += launch.late;
          end
        end
        if (launch.rec.seq != SEQ_W'(cur.id) || launch.rec.len != LEN_W'(cur.len) ||
            launch.rec.start != LINE_W'(cur.start) || launch.rec.replay != cur.replay ||
            launch.rec.stream != (cur.replay ? '0 : STREAM_W'(cur.id))) begin
          $error("launched record %0d, frame %0d expected", launch.rec.seq, cur.id);
          errors++;
        end
        if (!frame_start_seen[decided] || frame_start_len[decided] != cur.len) begin
          $error("frame %0d of %0d bytes started with frame_start %0d, %0d bytes", cur.id, cur.len,
                 frame_start_seen[decided], frame_start_len[decided]);
          errors++;
        end
        if (from_time(launch.launch) != tl_ns) begin
          $error("launch time %0d, word time %0d", from_time(launch.launch), tl_ns);
          errors++;
        end
        cur_word = 0;
      end
      if (cur_word >= 0) begin
        if (!word_valid) begin
          $error("frame %0d: word %0d missing", cur.id, cur_word);
          errors++;
          cur_word = -1;
        end else begin
          for (int j = 0; j < 8; j++) begin
            automatic int index = 8 * cur_word + j;
            if (index < cur.data.size() && word[8*j+:8] != cur.data[index]) begin
              $error("frame %0d: byte %0d is %02x, %02x expected", cur.id, index, word[8*j+:8],
                     cur.data[index]);
              errors++;
              break;
            end
          end
          cur_word++;
          if (8 * cur_word >= cur.data.size()) cur_word = -1;
        end
      end else if (word_valid) begin
        $error("word outside a frame");
        errors++;
      end

      // guard band outputs
      if (be_head_valid) begin
        if (be_staged.size() == 0 || be_head_len != LEN_W'(be_staged[0].len) ||
            be_head_slot != SLOT_W'(be_staged[0].slot)) begin
          $error("background head does not match the oldest staged frame");
          errors++;
        end
      end

      // be_quiet: nothing background held by the stage in this cycle, counted from the ports
      if (be_quiet && (be_records_held != 0 || be_events_held != 0)) begin
        $error("be_quiet with %0d background records and %0d events or rewinds held",
               be_records_held, be_events_held);
        errors++;
      end
      if (be_quiet) quiet_cycles++;
      be_records_held += int'(rec_valid && rec.be) - int'(be_start) - int'(be_dropped);
      be_events_held += int'(be_dropped) + int'(lane_flush_valid && lane_flush_ready &&
                                                lane_flush.be) - int'(rewind_valid && rewind_ready &&
                                                                      rewind.be);

      // a flushed head leaves the buffer, only while purging and after the other flushes
      if (be_dropped) begin
        if (!be_head_valid || be_staged.size() == 0) begin
          $error("background flush with no head");
          errors++;
        end else begin
          automatic frame_t f = be_staged.pop_front();
          be_flushed[f.id] = f;
          be_flushed_id[f.id] = 1'b1;
          be_drops++;
        end
        if (!be_purge || be_start || dut.head_flush || step_busy ||
            (lane_flush_valid && lane_flush_ready)) begin
          $error("background flush with purge %0d, be_start %0d, tt flush %0d, lane discard %0d, step %0d",
                 be_purge, be_start, dut.head_flush, lane_flush_valid && lane_flush_ready,
                 step_busy);
          errors++;
        end
      end
      if (be_start && be_purge) begin
        $error("background start while purging");
        errors++;
      end
      if (be_purge && be_head_valid && dut.be_primed) begin
        if (dut.head_flush) drop_waits_tt++;
        if (lane_flush_valid && lane_flush_ready) drop_waits_lane++;
      end

      // stage_next is registered, so it covers a frame from the second cycle after its push,
      // while the lane still covers it in the first
      begin
        automatic longint earliest = -1;
        foreach (tt_staged[i]) begin
          if (tt_staged[i].pushed <= cycle - 2 && tt_staged[i].epoch == epoch_at(cycle - 2) &&
              (earliest < 0 || tt_staged[i].sched_ns < earliest)) begin
            earliest = tt_staged[i].sched_ns;
          end
        end
        if (earliest >= 0 && (!stage_next.valid || from_time(stage_next.sched) > earliest)) begin
          $error("stage_next %0d/%0d above the earliest staged frame %0d", stage_next.valid,
                 from_time(stage_next.sched), earliest);
          errors++;
        end
      end
    end
  end

  // epoch history, for the launch check
  int epoch_cycles[$];
  int epoch_values[$];

  function automatic int epoch_at(int at);
    int value = 0;
    foreach (epoch_cycles[i]) begin
      if (epoch_cycles[i] <= at) value = epoch_values[i];
    end
    return value;
  endfunction

  // statistics and rewind ends: ready held low for long random stretches when enabled
  int stat_stall_max = 0;
  int rewind_stall_max = 0;
  bit rewind_hold = 0;
  int stat_left = 0;
  int rewind_left = 0;

  always @(negedge clk) begin
    if (stat_left > 0) begin
      stat_left--;
    end else if (stat_stall_max == 0) begin
      flush_evt_ready = 1'b1;
    end else if (flush_evt_ready) begin
      flush_evt_ready = 1'b0;
      stat_left = $urandom_range(1, stat_stall_max);
    end else begin
      flush_evt_ready = 1'b1;
      stat_left = $urandom_range(1, stat_stall_max / 2 + 1);
    end
    if (rewind_hold) begin
      rewind_ready = 1'b0;
    end else if (rewind_left > 0) begin
      rewind_left--;
    end else if (rewind_stall_max == 0) begin
      rewind_ready = 1'b1;
    end else if (rewind_ready) begin
      rewind_ready = 1'b0;
      rewind_left = $urandom_range(1, rewind_stall_max);
    end else begin
      rewind_ready = 1'b1;
      rewind_left = $urandom_range(1, rewind_stall_max / 4 + 1);
    end
  end

  // flush events and rewinds against the model
  int step_cycle = -1;
  int sequences_ended = 0;
  int sequence_flushes = 0;
  int flushed_total = 0;
  int rewound_total = 0;
  int longest_sequence = 0;
  int be_during_step = 0;
  int queued_rewinds = 0;
  int most_queued_rewinds = 0;
  int full_stall_cycles = 0;

  function automatic bit same_row(stg_flush_evt_t got, frame_t f);
    return got.stream == STREAM_W'(f.id) && got.len == LEN_W'(f.len) &&
        got.seq_state == seq_state_of(f);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // A background flush is matched to its flushed head or discarded job, and owes a rewind. A
      // replay flush carries no stream or sequence, so it is matched to the oldest staged replay
      // frame of an old epoch, and owes none.
      if (flush_evt_valid && flush_evt_ready && flush_evt.be) begin
        automatic int id = int'(flush_evt.seq_state.seq);
        if (!be_flushed.exists(id)) begin
          $error("background flush event of stream %0h with no background frame flushed",
                 flush_evt.stream);
          errors++;
        end else begin
          if (!same_row(flush_evt, be_flushed[id]) || flush_evt.replay) begin
            $error("background flush event of frame %0d carries stream %0h len %0d seq %0d",
                   id, flush_evt.stream, flush_evt.len, flush_evt.seq_state.seq);
            errors++;
          end
          rewind_owed[id] = be_flushed[id];
          be_flushed.delete(id);
          queued_rewinds++;
        end
        be_events++;
      end else if (flush_evt_valid && flush_evt_ready && flush_evt.replay) begin
        automatic int id = -1;
        foreach (alive[k]) begin
          if (alive[k].replay && alive[k].epoch != tb_epoch) begin
            id = k;
            break;
          end
        end
        if (id < 0) begin
          $error("replay flush event with no old replay frame staged");
          errors++;
        end else begin
          if (flush_evt.stream != '0 || flush_evt.seq_state != '0 ||
              flush_evt.len != LEN_W'(alive[id].len)) begin
            $error("replay flush event of frame %0d carries stream %0h len %0d", id,
                   flush_evt.stream, flush_evt.len);
            errors++;
          end
          alive.delete(id);
          foreach (tt_staged[i]) begin
            if (tt_staged[i].id == id) begin
              tt_staged.delete(i);
              break;
            end
          end
        end
        sequence_flushes++;
        flushed_total++;
        replay_flushed++;
      end else if (flush_evt_valid && flush_evt_ready) begin
        automatic int id = int'(flush_evt.seq_state.seq);
        if (!alive.exists(id)) begin
          $error("flush event for frame %0d, which is launched, flushed or unknown", id);
          errors++;
        end else begin
          if (alive[id].epoch == tb_epoch) begin
            $error("frame %0d of the current epoch flushed", id);
            errors++;
          end
          if (alive[id].replay) begin
            $error("replay frame %0d flushed without its replay bit", id);
            errors++;
          end
          if (!same_row(flush_evt, alive[id])) begin
            $error("flush event of frame %0d carries the wrong row", id);
            errors++;
          end
          rewind_owed[id] = alive[id];
          alive.delete(id);
          foreach (tt_staged[i]) begin
            if (tt_staged[i].id == id) begin
              tt_staged.delete(i);
              break;
            end
          end
        end
        sequence_flushes++;
        flushed_total++;
        queued_rewinds++;
      end
      if (rewind_valid && rewind.replay) begin
        $error("rewind with the replay bit");
        errors++;
      end
      if (rewind_valid && rewind_ready && rewind.be) be_rewinds++;

      // time-triggered rewinds queued or offered, counted from the events of the cycles before
      if (tt_rewinds_queued !== (tt_queued_count != 0)) begin
        $error("tt_rewinds_queued %b with %0d time-triggered rewinds queued", tt_rewinds_queued,
               tt_queued_count);
        errors++;
      end
      if (tt_rewinds_queued && tt_queued_count > 0 && rewind_valid && rewind.be) tt_behind_be++;
      tt_queued_count += int'(flush_evt_valid && flush_evt_ready && !flush_evt.be &&
                              !flush_evt.replay) - int'(rewind_valid && rewind_ready && !rewind.be);
      if (rewind_valid && rewind_ready) begin
        automatic int id = int'(rewind.seq_state.seq);
        if (!rewind_owed.exists(id)) begin
          $error("rewind for frame %0d, which owes none", id);
          errors++;
        end else begin
          if (!same_row(rewind, rewind_owed[id])) begin
            $error("rewind of frame %0d carries the wrong row", id);
            errors++;
          end
          rewind_owed.delete(id);
        end
        rewound_total++;
        queued_rewinds--;
      end
      if (queued_rewinds > most_queued_rewinds) most_queued_rewinds = queued_rewinds;
      if (queued_rewinds > 512 + 4) begin
        $error("%0d rewinds queued, above the queue", queued_rewinds);
        errors++;
      end
      if (queued_rewinds >= 512 && !flush_evt_valid && step_busy) full_stall_cycles++;
      if (step_busy && launch_valid && launch.rec.be) be_during_step++;
      if (rewind_done) begin
        automatic int length = cycle - 1 - step_cycle;
        sequences_ended++;
        $display("step sequence %0d: %0d cycles, %0d flushed", sequences_ended, length,
                 sequence_flushes);
        if (length > longest_sequence) longest_sequence = length;
        if (step_cycle < 0 || length > 2000) begin
          $error("step sequence ended %0d cycles after its event word", length);
          errors++;
        end
        foreach (alive[id]) begin
          if (alive[id].epoch != tb_epoch) begin
            $error("frame %0d of an old epoch neither launched nor flushed at the end", id);
            errors++;
          end
        end
        if (lane_old_tt || strm_old_tt) begin
          $error("sequence ended while old jobs remain");
          errors++;
        end
      end
    end
  end

  // event word: every tt item becomes old, and the strm model drains for a while
  task automatic time_step(int strm_cycles = 0);
    @(negedge clk);
    tb_epoch = (tb_epoch + 1) % 16;
    step.valid = 1'b1;
    step.epoch = EPOCH_W'(tb_epoch);
    old_jobs = tt_jobs.size();
    step_cycle = cycle - 1;
    epoch_cycles.push_back(step_cycle);
    epoch_values.push_back(tb_epoch);
    strm_hold_until = cycle + strm_cycles;
    sequence_flushes = 0;
    @(negedge clk);
    step.valid = 1'b0;
  endtask

  task automatic wait_sequence_end();
    int ended = sequences_ended;
    int waited = 0;
    while (sequences_ended == ended) begin
      @(posedge clk);
      waited++;
      if (waited > 20_000) begin
        $error("step sequence did not end");
        errors++;
        break;
      end
    end
    @(negedge clk);
  endtask

  // The lane model takes a job from its queue before it builds it, so a long frame can still be
  // in the lane while the one before it has already left the wire. Wait for the lane as well.
  task automatic wait_drained();
    while (tt_jobs.size() != 0 || be_jobs.size() != 0 || lane_busy || tt_staged.size() != 0 ||
           be_staged.size() != 0 || cur_word >= 0 || be_flushed.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  function automatic int random_len();
    int pick = $urandom_range(0, 99);
    if (pick < 40) return 64;
    if (pick < 45) return 60;
    if (pick < 85) return $urandom_range(64, 600);
    if (pick < 97) return $urandom_range(600, 1518);
    return $urandom_range(8000, 9600);
  endfunction

  // frames far in the future, so that none can launch before the step
  task automatic stage_future(int count, int len, int extra_jobs = 0);
    longint sched = ns_at(cycle) + 1_000_000;
    for (int i = 0; i < count + extra_jobs; i++) begin
      tt_jobs.push_back(make_frame(0, len, sched + 10 * i));
    end
    while (tt_staged.size() < count) @(posedge clk);
  endtask

  task automatic expect_flushes(string name, int expected);
    $display("%s: %0d flushed, %0d expected", name, sequence_flushes, expected);
    if (sequence_flushes != expected) begin
      $error("%s: %0d frames flushed, %0d expected", name, sequence_flushes, expected);
      errors++;
    end
  endtask

  task automatic step_scenarios();
    int expected;
    int ended;
    int lost;
    int first_count;

    grant_pct = 0;
    mac_extra = 0;
    lane_gaps = 0;

    // a full buffer of 64-byte records, with background frames waiting to go during the flush
    for (int i = 0; i < 40; i++) be_jobs.push_back(make_frame(1, 64, 0));
    while (be_jobs.size() != 0) @(posedge clk);
    stage_future(LINES / 4, 64, 6);
    repeat (50) @(posedge clk);
    expected = alive.size();
    grant_pct = 50;
    time_step();
    wait_sequence_end();
    expect_flushes("full buffer", expected);
    wait_drained();
    if (be_during_step == 0) begin
      $error("no background frame launched during a step sequence");
      errors++;
    end

    // a jumbo frame among small ones, with both readies held low in long stretches
    stat_stall_max = 150;
    rewind_stall_max = 800;
    for (int i = 0; i < 20; i++) begin
      tt_jobs.push_back(make_frame(0, (i == 7) ? LEN_MAX : $urandom_range(64, 300),
                                   ns_at(cycle) + 1_000_000));
    end
    while (tt_staged.size() < 20) @(posedge clk);
    expected = alive.size();
    time_step();
    wait_sequence_end();
    expect_flushes("jumbo", expected);

    // a jumbo frame on the wire at the event word completes, the frames behind it are flushed
    begin
      first_count = launched_tt;
      tt_jobs.push_back(make_frame(0, LEN_MAX, ns_at(cycle) + 3_000));
      for (int i = 0; i < 8; i++) tt_jobs.push_back(make_frame(0, 64, ns_at(cycle) + 1_000_000));
      while (tt_staged.size() < 9) @(posedge clk);
      while (!(cur_word > 20 && !cur.be && cur.len == LEN_MAX)) @(posedge clk);
      expected = alive.size();
      time_step();
      wait_sequence_end();
      expect_flushes("frame on the wire", expected);
      while (cur_word >= 0) @(posedge clk);
      if (launched_tt != first_count + 1) begin
        $error("the frame on the wire at the event word was not sent whole");
        errors++;
      end
    end

    // frames already due at the event word, behind a slow wire, are flushed and not sent, also
    // while the statistics end holds the flush back
    stat_stall_max = 100;
    mac_extra = 85;
    for (int i = 0; i < 40; i++) begin
      tt_jobs.push_back(make_frame(0, $urandom_range(64, 200), ns_at(cycle) - 2_000 + 10 * i));
    end
    while (tt_jobs.size() != 0 || lane_busy) @(posedge clk);
    time_step();
    wait_sequence_end();
    $display("due frames: %0d flushed", sequence_flushes);
    if (sequence_flushes == 0) begin
      $error("no due frame was staged at the event word");
      errors++;
    end
    mac_extra = 0;
    stat_stall_max = 0;
    wait_drained();

    // the last old record reaches the queue after everything else is flushed
    tt_jobs.push_back(make_frame(0, LEN_MAX, ns_at(cycle) + 1_000_000));
    while (!building) @(posedge clk);
    repeat (20) @(posedge clk);
    expected = alive.size();
    time_step();
    wait_sequence_end();
    expect_flushes("record pushed last", expected);

    // lane discards while records flush, the request stage still draining for a while
    lane_gaps = 3;
    stage_future(60, 64, 25);
    expected = alive.size();
    fork
      time_step(200);
      begin
        repeat (20) @(posedge clk);
        for (int i = 0; i < 10; i++) begin
          automatic frame_t f = make_frame(0, $urandom_range(64, 200), ns_at(cycle) + 1_000_000);
          f.epoch = (tb_epoch + 15) % 16;
          alive[f.id] = f;
          @(negedge clk);
          tt_jobs.push_back(f);
          old_jobs++;
          expected++;
          repeat ($urandom_range(1, 10)) @(posedge clk);
        end
      end
    join
    wait_sequence_end();
    expect_flushes("lane discards", expected);
    lane_gaps = 0;

    // a step during a running sequence restarts it, and only the second one ends
    stat_stall_max = 60;
    stage_future(200, 64);
    expected = alive.size();
    ended = sequences_ended;
    first_count = flushed_total;
    time_step();
    repeat (80) @(posedge clk);
    time_step(40);
    wait_sequence_end();
    if (sequences_ended != ended + 1) begin
      $error("a restarted sequence ended %0d times", sequences_ended - ended);
      errors++;
    end
    $display("restart: %0d flushed over both event words, %0d expected", flushed_total - first_count,
             expected);
    if (flushed_total - first_count != expected) begin
      $error("restart: %0d flushed, %0d expected", flushed_total - first_count, expected);
      errors++;
    end

    // a step in the cycle in which the end shows withholds rewind_done
    stat_stall_max = 0;
    stage_future(10, 64);
    ended = sequences_ended;
    time_step();
    @(posedge clk);
    while (dut.sequence_end !== 1'b1) @(posedge clk);
    time_step();
    wait_sequence_end();
    repeat (20) @(posedge clk);
    if (sequences_ended != ended + 1) begin
      $error("a step in the end cycle gave %0d ends", sequences_ended - ended);
      errors++;
    end

    // the rewind queue starts empty for the next case
    rewind_stall_max = 0;
    while (queued_rewinds != 0) @(posedge clk);

    // a full rewind queue holds the flush back
    stat_stall_max = 0;
    rewind_hold = 1;
    for (int round = 0; round < 3; round++) begin
      stage_future(LINES / 4, 64);
      expected = alive.size();
      time_step();
      if (round == 2) begin
        while (full_stall_cycles < 100) @(posedge clk);
        rewind_hold = 0;
      end
      wait_sequence_end();
      expect_flushes("rewind queue", expected);
    end
    $display("rewind queue: %0d held at most, %0d cycles stalled while full", most_queued_rewinds,
             full_stall_cycles);
    if (most_queued_rewinds != 512 + 4) begin
      $error("rewind queue held %0d, %0d expected", most_queued_rewinds, 512 + 4);
      errors++;
    end

    // reset in mid-sequence, then traffic and a step again
    rewind_stall_max = 0;
    stat_stall_max = 40;
    for (int i = 0; i < 20; i++) be_jobs.push_back(make_frame(1, 64, 0));
    stage_future(200, 64);
    while (be_jobs.size() != 0 || lane_busy) @(posedge clk);
    grant_pct = 0;
    time_step();
    while (sequence_flushes < 50) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    tt_queued_count = 0;
    #1;
    if (step_busy || rewind_done || rewind_valid || flush_evt_valid || lane_flush_ready) begin
      $error("step outputs not cleared by reset");
      errors++;
    end
    lost = alive.size() + be_staged.size();
    dropped_by_reset += lost;
    alive.delete();
    tt_staged.delete();
    be_staged.delete();
    be_flushed.delete();
    rewind_owed.delete();
    queued_rewinds = 0;
    be_records_held = 0;
    be_events_held = 0;
    cur_word = -1;
    tb_epoch = 0;
    epoch_cycles.push_back(cycle);
    epoch_values.push_back(0);
    step_cycle = -1;
    strm_hold_until = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("reset in mid-sequence: %0d frames lost", lost);
    grant_pct = 50;
    for (int i = 0; i < 30; i++) be_jobs.push_back(make_frame(1, random_len(), 0));
    begin
      longint sched = ns_at(cycle) + 3_000;
      for (int i = 0; i < 30; i++) tt_jobs.push_back(make_frame(0, random_len(), sched + 300 * i));
    end
    wait_drained();
    stage_future(30, 128);
    expected = alive.size();
    time_step();
    wait_sequence_end();
    expect_flushes("after reset", expected);

    // replay frames among calendar frames: flushed with the replay bit and never rewound, and
    // replay jobs not yet copied dropped without a report
    stat_stall_max = 30;
    replay_pct = 40;
    for (int round = 0; round < 3; round++) begin
      int replay_before;
      int replay_staged;
      int dropped_before;
      replay_before = replay_flushed;
      stage_future(30, $urandom_range(60, 300), (round == 0) ? 0 : 12);
      replay_staged = 0;
      foreach (alive[k]) replay_staged += alive[k].replay;
      expected = alive.size();
      dropped_before = replay_dropped;
      time_step();
      wait_sequence_end();
      // the lane model decides at each job whether it was taken before the event word
      replay_staged -= replay_dropped - dropped_before;
      expected -= replay_dropped - dropped_before;
      expect_flushes($sformatf("replay round %0d", round), expected);
      if (replay_flushed - replay_before != replay_staged) begin
        $error("replay round %0d: %0d replay frames flushed, %0d staged", round,
               replay_flushed - replay_before, replay_staged);
        errors++;
      end
    end
    replay_pct = 0;
    $display("replay: %0d flushed, %0d dropped before the copy", replay_flushed, replay_dropped);
    if (replay_flushed == 0 || replay_dropped == 0) begin
      $error("replay flush or drop not exercised");
      errors++;
    end

    // every rewind owed is delivered once the strm end takes them
    stat_stall_max = 0;
    wait_drained();
    repeat (600) @(posedge clk);
    if (rewind_owed.size() != 0 || queued_rewinds != 0) begin
      $error("%0d rewinds never delivered", rewind_owed.size());
      errors++;
    end
    $display("steps: %0d sequences, %0d flushed, %0d rewound, longest sequence %0d cycles",
             sequences_ended, flushed_total, rewound_total, longest_sequence);
  endtask

  task automatic wait_purge_end(string name);
    int waited = 0;
    while (be_purge) begin
      @(posedge clk);
      waited++;
      if (waited > 20_000) begin
        $error("%s: purge still running, be_quiet %0d, %0d records and %0d events held", name,
               be_quiet, be_records_held, be_events_held);
        errors++;
        break;
      end
    end
  endtask

  task automatic start_purge(int quota);
    @(negedge clk);
    purge_quota = quota;
    be_purge = 1'b1;
  endtask

  // background flushes: every background record, event and rewind of the port goes before the
  // purge ends
  task automatic purge_scenarios();
    int launched_before;
    int drops_before;
    int discards_before;
    int events_before;
    int expected;
    frame_t first;
    frame_t second;

    grant_pct = 0;
    mac_extra = 0;
    lane_gaps = 0;
    stat_stall_max = 0;
    rewind_stall_max = 0;

    // every staged background frame is flushed, and frames made later start as usual
    for (int i = 0; i < 3; i++) be_jobs.push_back(make_frame(1, $urandom_range(64, 1518), 0));
    while (be_staged.size() < 3) @(posedge clk);
    while (!(be_head_valid && dut.be_primed)) @(posedge clk);
    repeat (10) @(posedge clk);
    first = be_staged[0];
    second = be_staged[2];
    launched_before = launched_be;
    drops_before = be_drops;
    events_before = be_events;
    start_purge(0);
    wait_purge_end("staged frames");
    repeat (5) @(posedge clk);
    if (be_drops != drops_before + 3 || be_events != events_before + 3 ||
        !be_flushed_id.exists(first.id) || !be_flushed_id.exists(second.id) ||
        launched_be != launched_before || rewind_owed.size() != 0) begin
      $error("staged frames: %0d flushed, %0d events, %0d launched, %0d rewinds owed",
             be_drops - drops_before, be_events - events_before, launched_be - launched_before,
             rewind_owed.size());
      errors++;
    end
    grant_pct = 100;
    for (int i = 0; i < 2; i++) be_jobs.push_back(make_frame(1, $urandom_range(64, 1518), 0));
    wait_drained();
    if (launched_be != launched_before + 2) begin
      $error("staged frames: %0d frames started after the purge, 2 expected",
             launched_be - launched_before);
      errors++;
    end

    // lane jobs discarded and built during the purge, under stalled event and rewind ends
    grant_pct = 0;
    stat_stall_max = 12;
    rewind_stall_max = 20;
    drops_before = be_drops;
    discards_before = be_discards;
    events_before = be_events;
    for (int i = 0; i < 4; i++) be_jobs.push_back(make_frame(1, $urandom_range(64, 600), 0));
    while (be_staged.size() < 4) @(posedge clk);
    for (int i = 0; i < 12; i++) be_jobs.push_back(make_frame(1, $urandom_range(64, 600), 0));
    start_purge(12);
    wait_purge_end("lane jobs");
    if (be_jobs.size() != 0 || be_staged.size() != 0 || rewind_owed.size() != 0 ||
        be_discards == discards_before ||
        be_events - events_before != be_drops - drops_before + be_discards - discards_before) begin
      $error("lane jobs: %0d left, %0d staged, %0d rewinds owed, %0d flushed, %0d discarded, %0d events",
             be_jobs.size(), be_staged.size(), rewind_owed.size(), be_drops - drops_before,
             be_discards - discards_before, be_events - events_before);
      errors++;
    end
    stat_stall_max = 0;
    rewind_stall_max = 0;
    grant_pct = 100;
    wait_drained();

    // head flushes wait for the time-triggered flushes of a step
    grant_pct = 0;
    for (int i = 0; i < 8; i++) be_jobs.push_back(make_frame(1, 64, 0));
    while (be_jobs.size() != 0 || lane_busy) @(posedge clk);
    stage_future(40, 64);
    expected = alive.size();
    drops_before = be_drops;
    time_step();
    start_purge(0);
    wait_sequence_end();
    expect_flushes("purge during a step", expected);
    wait_purge_end("purge during a step");
    if (be_drops != drops_before + 8) begin
      $error("purge during a step: %0d heads flushed, 8 expected", be_drops - drops_before);
      errors++;
    end
    wait_drained();

    // head flushes wait for lane discards
    purge_on_discard = 1;
    lane_gaps = 3;
    for (int i = 0; i < 30; i++) be_jobs.push_back(make_frame(1, 64, 0));
    while (be_jobs.size() != 0 || lane_busy) @(posedge clk);
    stage_future(20, 64, 25);
    expected = alive.size();
    time_step(200);
    wait_sequence_end();
    expect_flushes("purge beside lane discards", expected);
    purge_on_discard = 0;
    lane_gaps = 0;
    wait_purge_end("purge beside lane discards");
    grant_pct = 100;
    wait_drained();

    // random purges among mixed traffic, the wire the bottleneck
    grant_pct = 60;
    mac_extra = 50;
    purge_pct = 3;
    begin
      longint sched = ns_at(cycle) + 1_000;
      for (int i = 0; i < 800; i++) begin
        if ($urandom_range(0, 1) == 0) begin
          tt_jobs.push_back(make_frame(0, random_len(), sched));
          sched += $urandom_range(0, 400);
        end else begin
          be_jobs.push_back(make_frame(1, random_len(), 0));
        end
      end
    end
    wait_drained();
    purge_pct = 0;
    wait_purge_end("random purges");
    mac_extra = 0;
    repeat (600) @(posedge clk);

    $display("purges: %0d ended, %0d heads flushed, %0d jobs discarded, %0d events, %0d rewinds",
             purges, be_drops, be_discards, be_events, be_rewinds);
    $display("purges: %0d waits for a step flush, %0d for a discard, quiet %0d cycles",
             drop_waits_tt, drop_waits_lane, quiet_cycles);
    $display("purges: %0d cycles with a time-triggered rewind queued behind a background one",
             tt_behind_be);
    if (be_events != be_drops + be_discards || be_rewinds != be_events || drop_waits_tt == 0 ||
        drop_waits_lane == 0 || be_drops < 50 || be_discards == 0 || quiet_cycles == 0) begin
      $error("purges: %0d events for %0d flushes and %0d discards, %0d rewinds, %0d and %0d waits",
             be_events, be_drops, be_discards, be_rewinds, drop_waits_tt, drop_waits_lane);
      errors++;
    end
  endtask

  initial #1 rst_n = 1'b0;

  initial begin
    longint sched;
    int late_before;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // on-time frames, spaced and staged ahead: each must leave in the word of its time
    replay_pct = 30;
    sched = ns_at(cycle) + 2_000;
    for (int i = 0; i < 300; i++) begin
      automatic int len = random_len();
      tt_jobs.push_back(make_frame(0, len, sched));
      sched += ((len + 40) / 8) * 3 + $urandom_range(0, 200);
    end
    wait_drained();
    $display("on time: %0d launched, %0d late, %0d in their exact word", launched_tt,
             launched_late, exact_word);
    if (launched_late != 0 || exact_word != 300) begin
      $error("on-time frames left late or off their word");
      errors++;
    end

    // frames staged after their time leave late, in order
    late_before = launched_late;
    for (int i = 0; i < 100; i++) begin
      tt_jobs.push_back(make_frame(0, random_len(), ns_at(cycle) - 5_000 + 10 * i));
    end
    wait_drained();
    $display("late: %0d flagged", launched_late - late_before);
    if (launched_late - late_before != 100) begin
      $error("past frames not all flagged late");
      errors++;
    end

    // background only, random grants and stalls, slow lane
    grant_pct = 40;
    mac_extra = 30;
    lane_gaps = 2;
    for (int i = 0; i < 400; i++) be_jobs.push_back(make_frame(1, random_len(), 0));
    wait_drained();

    // mixed traffic with the wire as the bottleneck, so both buffers fill and wrap
    grant_pct = 60;
    mac_extra = 50;
    lane_gaps = 0;
    sched = ns_at(cycle) + 1_000;
    for (int i = 0; i < 1500; i++) begin
      if ($urandom_range(0, 1) == 0) begin
        tt_jobs.push_back(make_frame(0, random_len(), sched));
        sched += $urandom_range(0, 400);
      end else begin
        be_jobs.push_back(make_frame(1, random_len(), 0));
      end
    end
    wait_drained();

    // reset with both buffers holding frames and one on its way out
    mac_extra = 80;
    for (int i = 0; i < 60; i++) be_jobs.push_back(make_frame(1, random_len(), 0));
    sched = ns_at(cycle) + 500;
    for (int i = 0; i < 60; i++) tt_jobs.push_back(make_frame(0, random_len(), sched + 20 * i));
    wait (tt_jobs.size() == 0 && be_jobs.size() == 0);
    while (lane_busy) @(posedge clk);
    wait (cur_word >= 0);
    @(negedge clk);
    rst_n = 1'b0;
    tt_queued_count = 0;
    #1;
    if (launch_valid || word_valid || alloc_ready || stage_next.valid || be_head_valid) begin
      $error("outputs not cleared by reset");
      errors++;
    end
    dropped_by_reset = tt_staged.size() + be_staged.size();
    alive.delete();
    tt_staged.delete();
    be_staged.delete();
    be_flushed.delete();
    be_records_held = 0;
    be_events_held = 0;
    cur_word = -1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    mac_extra = 20;
    for (int i = 0; i < 100; i++) be_jobs.push_back(make_frame(1, random_len(), 0));
    sched = ns_at(cycle) + 2_000;
    for (int i = 0; i < 100; i++) tt_jobs.push_back(make_frame(0, random_len(), sched + 20 * i));
    wait_drained();
    $display("reset with %0d frames staged, traffic resumed", dropped_by_reset);
    if (dropped_by_reset == 0) begin
      $error("reset test found no staged frames");
      errors++;
    end

    replay_pct = 0;
    step_scenarios();
    purge_scenarios();

    $display("tt %0d (late %0d), be %0d, allocation stalls %0d, wrapped frames %0d/%0d",
             launched_tt, launched_late, launched_be, alloc_stalls, wrap_tt, wrap_be);
    if (alloc_stalls == 0 || wrap_tt == 0 || wrap_be == 0) begin
      $error("full buffers or ring wrap not exercised");
      errors++;
    end
    if (launched_tt + launched_be + flushed_total + be_drops + be_discards + dropped_by_reset +
        replay_dropped != next_id) begin
      $error("%0d launched, %0d flushed, %0d background flushed or discarded, %0d lost to resets, %0d replay dropped, %0d made",
             launched_tt + launched_be, flushed_total, be_drops + be_discards, dropped_by_reset,
             replay_dropped, next_id);
      errors++;
    end
    if (be_starts != launched_be) begin
      $error("%0d be_start pulses for %0d background launches", be_starts, launched_be);
      errors++;
    end
    if (frame_starts != launched_be + launched_tt) begin
      $error("%0d frame_start pulses for %0d launches", frame_starts, launched_be + launched_tt);
      errors++;
    end
    $display("replay frames launched: %0d", launched_replay);
    if (launched_replay == 0) begin
      $error("no replay frame launched");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
