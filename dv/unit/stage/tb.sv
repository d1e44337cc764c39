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
    int           len;
    longint       sched_ns;
    int           slot;
    int           start;
    int           pushed;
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
  logic be_grant = 1'b0;
  logic flush_evt_valid;
  stg_flush_evt_t flush_evt;
  logic rewind_valid;
  stg_flush_evt_t rewind;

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
    .flush_evt_valid(flush_evt_valid),
    .flush_evt(flush_evt),
    .rewind_valid(rewind_valid),
    .rewind(rewind)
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

  function automatic frame_t make_frame(bit be, int len, longint sched_ns);
    frame_t f;
    f.id = next_id++;
    f.be = be;
    f.len = len;
    f.sched_ns = sched_ns;
    f.slot = $urandom_range(0, 7);
    for (int i = 0; i < len - 4; i++) f.data.push_back(8'($urandom));
    return f;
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
    rec.stream = STREAM_W'(f.id);
    rec.seq = SEQ_W'(f.id);
    rec.slot = SLOT_W'(f.slot);
    rec_pushed = 1;
    f.pushed = cycle - 1;
    if (f.be) be_staged.push_back(f);
    else tt_staged.push_back(f);
  endtask

  initial begin
    frame_t f;
    @(posedge rst_n);
    forever begin
      lane_busy = 1;
      if (tt_jobs.size() != 0) begin
        f = tt_jobs.pop_front();
        build(f);
      end else if (be_jobs.size() != 0) begin
        f = be_jobs.pop_front();
        build(f);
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
    be_grant <= ($urandom_range(0, 99) < grant_pct);
  end

  // launch and word checks
  frame_t cur;
  int cur_word = -1;
  bit be_grant_seen[int];
  always @(posedge clk) be_grant_seen[cycle-1] = be_grant && start_ok;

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
            if (!be_grant_seen[decided]) begin
              $error("background frame %0d started without a grant", cur.id);
              errors++;
            end
            foreach (tt_staged[i]) begin
              if (tt_staged[i].pushed + int'(VISIBLE_CYCLES) <= decided &&
                  tt_staged[i].sched_ns < next_ns) begin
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
            launch.rec.start != LINE_W'(cur.start)) begin
          $error("launched record %0d, frame %0d expected", launch.rec.seq, cur.id);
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
      begin
        automatic longint earliest = -1;
        foreach (tt_staged[i]) begin
          if (tt_staged[i].pushed <= cycle - 1 &&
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

  task automatic wait_drained();
    while (tt_jobs.size() != 0 || be_jobs.size() != 0 || tt_staged.size() != 0 ||
           be_staged.size() != 0 || cur_word >= 0) begin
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

  initial #1 rst_n = 1'b0;

  initial begin
    longint sched;
    int late_before;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // on-time frames, spaced and staged ahead: each must leave in the word of its time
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
    #1;
    if (launch_valid || word_valid || alloc_ready || stage_next.valid || be_head_valid) begin
      $error("outputs not cleared by reset");
      errors++;
    end
    dropped_by_reset = tt_staged.size() + be_staged.size();
    tt_staged.delete();
    be_staged.delete();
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

    $display("tt %0d (late %0d), be %0d, allocation stalls %0d, wrapped frames %0d/%0d",
             launched_tt, launched_late, launched_be, alloc_stalls, wrap_tt, wrap_be);
    if (alloc_stalls == 0 || wrap_tt == 0 || wrap_be == 0) begin
      $error("full buffers or ring wrap not exercised");
      errors++;
    end
    if (launched_tt + launched_be + dropped_by_reset != next_id) begin
      $error("%0d frames launched, %0d built", launched_tt + launched_be, next_id);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
