module stg_bg_admit #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned REST_W = 18,
    parameter int unsigned WINDOW_W = 13,
    parameter int unsigned JOBS_W = $clog2(stg_pkg::BE_SLOT_JOBS + 1)
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  stg_pkg::stg_time_t                                            tl,
    input  stg_pkg::stg_next_t    [stg_pkg::NEXT_SOURCES-1:0]             sources,
    input  logic                                                          step_valid,
    input  logic                  [        stg_pkg::NS_W-1:0]             cal_cycle,
    input  logic                                                          cal_switch,
    // jobs made and jobs that leave the pool
    input  logic                                                          be_done_valid,
    input  stg_pkg::stg_be_done_t                                         be_done,
    input  logic                                                          be_take_valid,
    input  stg_pkg::stg_be_take_t                                         be_take,
    // background flush, and its last cycle
    input  logic                                                          be_purge,
    input  logic                                                          purge_clear,
    // frame starts, flushes and the wire
    input  logic                                                          be_start,
    input  logic                                                          be_dropped,
    input  logic                  [      stg_pkg::SLOT_W-1:0]             be_head_slot,
    input  logic                  [       stg_pkg::LEN_W-1:0]             be_head_len,
    input  logic                                                          frame_start,
    input  logic                  [       stg_pkg::LEN_W-1:0]             frame_len,
    input  logic                                                          mac_start_ok,
    // random gaps
    input  logic                  [         CFG.be_slots-1:0]             gap_active,
    input  logic                  [         CFG.be_slots-1:0]             gap_ready,
    input  logic                  [         CFG.be_slots-1:0][REST_W-1:0] gap_rest,
    output logic                  [         CFG.be_slots-1:0]             be_admit,
    output logic                  [             WINDOW_W-1:0]             window_max,
    output logic                                                          learning_held
);

  import stg_pkg::*;

  localparam int unsigned SLOTS = CFG.be_slots;
  localparam int unsigned SOURCES = NEXT_SOURCES;
  localparam int unsigned WORDS_W = 12;
  localparam int unsigned DUR_W = 13;
  localparam int unsigned ROOM_W = WINDOW_W + 2;
  // the frames in flight stay within the lookahead, at most 129 of 64 bytes
  localparam int unsigned INFLIGHT_W = 8;
  localparam logic [WINDOW_W-1:0] WINDOW_MAX = '1;
  localparam logic [WINDOW_W-1:0] CAP_NS = WINDOW_W'(CFG.lookahead_ns);
  // cycles from admission to a head that can start with the lane free, besides one per 16 bytes
  localparam int unsigned BUILD_WORDS = 19;
  // the window is three words old when the pool acts on it, and the head grant keeps 6 ns
  localparam logic [WINDOW_W-1:0] ALLOW_NS = 14;
  // A window sample is exact, and the guard band needs less than 1 ns beyond the duration.
  localparam logic [WINDOW_W-1:0] FIT_NS = 2;
  // A period of the window maximum lasts 13/32 core cycles per ns of the calendar cycle, 4 %
  // more than the word rate, so it spans a whole calendar cycle at any frequency adjustment.
  // With no calendar running the lookahead stands for the cycle.
  localparam int unsigned PERIOD_W = NS_W - 1;
  localparam int unsigned SETTLE_CYCLES = (13 * CFG.lookahead_ns + 31) / 32;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned SCALED_W = NS_W + 4;
  localparam logic [PERIOD_W-1:0] IDLE_PERIOD_LAST =
      PERIOD_W'((13 * CFG.lookahead_ns + 31) / 32 - 1);

  typedef struct packed {
    logic [DUR_W-1:0]   dur;
    logic [DUR_W-1:0]   need;
    logic [WORDS_W-1:0] build;
  } job_t;

  // words of a background frame and its gap, as in the guard band
  function automatic logic [WORDS_W-1:0] frame_words(logic [LEN_W-1:0] len);
    return WORDS_W'((32'(len) + 34) >> 3);
  endfunction

  // ceil(41 w / 16)
  function automatic logic [DUR_W-1:0] words_ns(logic [WORDS_W-1:0] words);
    logic [WORDS_W+5:0] scaled;
    scaled = ((WORDS_W + 6)'(words) << 5) + ((WORDS_W + 6)'(words) << 3) + (WORDS_W + 6)'(words);
    return DUR_W'((scaled + (WORDS_W + 6)'(15)) >> INC_BOUND_SHIFT);
  endfunction

  function automatic job_t job_of(logic [LEN_W-1:0] len);
    job_t job;
    job.dur   = words_ns(frame_words(len));
    job.build = WORDS_W'(BUILD_WORDS) + WORDS_W'((32'(len) + 15) >> 4);
    job.need  = job.dur + words_ns(job.build);
    return job;
  endfunction

  // jobs made and still in the pool
  logic        [   SLOTS-1:0][    JOBS_W-1:0] jobs;
  job_t        [   SLOTS-1:0]                 job_head;
  job_t        [   SLOTS-1:0]                 job_next;
  job_t                                       job_made;

  // frames that left the pool and have not started or been flushed, and the frame on the wire
  logic        [     DUR_W:0]                 queue_ns;
  logic        [   SLOTS-1:0][INFLIGHT_W-1:0] inflight;
  logic                                       started_q;
  logic                                       started_be_q;
  logic        [   LEN_W-1:0]                 started_len_q;
  logic                                       left_q;
  logic        [   LEN_W-1:0]                 left_len_q;
  logic        [ WORDS_W-1:0]                 wire_words;
  logic        [ WORDS_W-1:0]                 wire_words_next;
  logic        [   DUR_W-1:0]                 wire_ns_q;
  logic                                       counted;

  // window to the next time-triggered frame
  logic                                       first_valid_q;
  stg_time_t                                  first_q;
  stg_time_t                                  tl_q;
  logic        [WINDOW_W-1:0]                 window;
  logic        [WINDOW_W-1:0]                 build_limit_q;
  logic        [WINDOW_W-1:0]                 queue_limit_q;

  // window maximum
  logic                                       armed_q;
  logic                                       free_q;
  logic                                       sample_valid_q;
  logic        [WINDOW_W-1:0]                 sample_q;
  logic        [    NS_W-1:0]                 cal_cycle_q;
  logic                                       cycle_idle_q;
  logic                                       replaying_q;
  logic        [SCALED_W-1:0]                 twelve_less_one_q;
  logic        [    NS_W-1:0]                 cycle_once_q;
  logic                                       cycle_changed;
  logic                                       counting_q;
  logic        [PERIOD_W-1:0]                 period_count_q;
  logic        [PERIOD_W-1:0]                 period_last_q;
  logic                                       roll;
  logic                                       cur_sampled_q;
  logic        [WINDOW_W-1:0]                 max_cur_q;
  logic        [SETTLE_W-1:0]                 settle_q;
  logic        [         1:0]                 learning_q;
  logic        [WINDOW_W-1:0]                 max_prev_q;
  logic                                       learning;
  logic        [WINDOW_W-1:0]                 window_q;
  logic        [WINDOW_W-1:0]                 ahead_limit_q;

  // window floor
  logic        [         1:0]                 group_count_q;
  logic        [WINDOW_W-1:0]                 group_max_q;
  logic                                       group_done;
  logic        [WINDOW_W-1:0]                 group_top;
  logic                                       floor_cur_valid_q;
  logic        [WINDOW_W-1:0]                 floor_cur_q;
  logic                                       floor_prev_valid_q;
  logic        [WINDOW_W-1:0]                 floor_prev_q;
  logic        [WINDOW_W-1:0]                 window_floor;
  logic        [WINDOW_W-1:0]                 fit_limit_q;

  // admission
  logic        [  ROOM_W-1:0]                 ahead_ns;
  logic signed [  ROOM_W-1:0]                 window_room;
  logic signed [  ROOM_W-1:0]                 queue_room;
  logic        [   SLOTS-1:0]                 admit_next;
  logic        [   SLOTS-1:0]                 admit_q;

  assign job_made = job_of(be_done.len);

  // jobs in the pool, oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs <= '0;
      job_head <= '0;
      job_next <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        logic made;
        logic taken;
        made  = be_done_valid && !be_done.dropped && (be_done.slot == SLOT_W'(s));
        taken = be_take_valid && (be_take.slot == SLOT_W'(s));
        jobs[s] <= jobs[s] + JOBS_W'(made) - JOBS_W'(taken);
        if (taken) begin
          if (made && jobs[s] == JOBS_W'(1)) begin
            job_head[s] <= job_made;
          end else begin
            job_head[s] <= job_next[s];
          end
          if (made && jobs[s] != JOBS_W'(1)) begin
            job_next[s] <= job_made;
          end
        end else if (made) begin
          if (jobs[s] == '0) begin
            job_head[s] <= job_made;
          end else begin
            job_next[s] <= job_made;
          end
        end
      end
    end
  end

  // Frames on their way to the wire. Every start, time-triggered ones included, is registered
  // before it enters the accounts, which keeps the launch decision off the duration adders. A
  // background frame leaves the queue sum in that same cycle, so the sum never drops in between.
  // A flushed background frame leaves the sum in the same way and never enters the wire count.
  // A job taken during a background flush is discarded by the lane and never counted, and the
  // accounts are cleared at the end of the flush, since discarded jobs never leave them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      started_be_q <= 1'b0;
      started_len_q <= '0;
      left_q <= 1'b0;
      left_len_q <= '0;
    end else begin
      started_q <= frame_start;
      started_be_q <= be_start;
      started_len_q <= frame_len;
      left_q <= be_start || be_dropped;
      left_len_q <= be_head_len;
    end
  end

  assign counted = be_take_valid && !be_purge;

  always_comb begin
    if (started_q) begin
      wire_words_next = frame_words(started_len_q) - WORDS_W'(2);
    end else if (mac_start_ok || wire_words == '0) begin
      wire_words_next = '0;
    end else begin
      wire_words_next = wire_words - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_ns   <= '0;
      inflight   <= '0;
      wire_words <= '0;
      wire_ns_q  <= '0;
    end else begin
      if (purge_clear) begin
        queue_ns <= '0;
        inflight <= '0;
      end else begin
        queue_ns <= queue_ns + (counted ? (DUR_W + 1)'(job_of(
            be_take.len
        ).dur) : '0) - (left_q ? (DUR_W + 1)'(job_of(
            left_len_q
        ).dur) : '0);
        for (int s = 0; s < SLOTS; s++) begin
          inflight[s] <= inflight[s] + INFLIGHT_W'(counted && be_take.slot == SLOT_W'(s)) -
              INFLIGHT_W'((be_start || be_dropped) && be_head_slot == SLOT_W'(s));
        end
      end
      wire_words <= wire_words_next;
      wire_ns_q  <= words_ns(wire_words_next);
    end
  end

  // The first present source and the word time are registered together. A source absent leaves
  // the window open for the build and caps the queue at the lookahead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      first_q <= '0;
      tl_q <= '0;
    end else begin
      logic [SOURCES-1:0] present;
      logic [SOURCES-1:0] first;
      for (int i = 0; i < SOURCES; i++) begin
        present[i] = sources[i].valid;
      end
      first = next_first(present);
      first_valid_q <= present != '0;
      first_q <= '0;
      for (int i = 0; i < SOURCES; i++) begin
        if (first[i]) begin
          first_q <= sources[i].sched;
        end
      end
      tl_q <= tl;
    end
  end

  // window in ns, saturated; a bound in the next second adds the rest of this one
  always_comb begin
    logic [    NS_W:0] ahead;
    logic [    NS_W:0] to_second;
    logic [WINDOW_W:0] wrapped;
    ahead = {1'b0, first_q.ns} - {1'b0, tl_q.ns};
    to_second = {1'b0, NS_PER_SEC} - {1'b0, tl_q.ns};
    wrapped = (WINDOW_W + 1)'(first_q.ns) + (WINDOW_W + 1)'(to_second);
    if (!first_valid_q) begin
      window = WINDOW_MAX;
    end else if (first_q.sec < tl_q.sec) begin
      window = '0;
    end else if (first_q.sec == tl_q.sec) begin
      if (ahead[NS_W]) begin
        window = '0;
      end else begin
        window = (ahead >= (NS_W + 1)'(WINDOW_MAX)) ? WINDOW_MAX : WINDOW_W'(ahead);
      end
    end else if (to_second >= (NS_W + 1)'(WINDOW_MAX) || first_q.ns >= NS_W'(WINDOW_MAX) ||
                 wrapped[WINDOW_W]) begin
      window = WINDOW_MAX;
    end else begin
      window = wrapped[WINDOW_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_limit_q <= '0;
      queue_limit_q <= '0;
    end else begin
      logic [WINDOW_W-1:0] capped;
      capped = (window > CAP_NS) ? CAP_NS : window;
      build_limit_q <= (window > ALLOW_NS) ? window - ALLOW_NS : '0;
      queue_limit_q <= (capped > ALLOW_NS) ? capped - ALLOW_NS : '0;
    end
  end

  // Window samples. After each start that is not background, the first word the wire allows a
  // start is marked, and the window of that word is taken in the next cycle, when the registered
  // window shows it. The word after the start never allows one, so the frame's own start is
  // never taken. A step drops a sample still to come, since its window would mix the time lines.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      free_q <= 1'b0;
      sample_valid_q <= 1'b0;
      sample_q <= '0;
    end else begin
      armed_q <= !step_valid && ((started_q && !started_be_q) || (armed_q && !mac_start_ok));
      free_q <= armed_q && mac_start_ok && !step_valid;
      sample_valid_q <= free_q && !step_valid;
      if (free_q) begin
        sample_q <= window;
      end
    end
  end

  // Period of the window maximum. The product 13 C is split over two stages, which keeps the
  // carry chains of the cycle time apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_cycle_q <= '0;
      cycle_idle_q <= 1'b1;
      replaying_q <= 1'b0;
      twelve_less_one_q <= '0;
      cycle_once_q <= '0;
      period_last_q <= IDLE_PERIOD_LAST;
    end else begin
      cal_cycle_q <= cal_cycle;
      cycle_idle_q <= cal_cycle_q == '0;
      replaying_q <= cal_cycle_q == '1;
      twelve_less_one_q <= (SCALED_W'(cal_cycle_q) << 3) + (SCALED_W'(cal_cycle_q) << 2) -
          SCALED_W'(1);
      cycle_once_q <= cal_cycle_q;
      if (cycle_idle_q) begin
        period_last_q <= IDLE_PERIOD_LAST;
      end else begin
        logic [SCALED_W-1:0] scaled;
        scaled = twelve_less_one_q + SCALED_W'(cycle_once_q);
        period_last_q <= PERIOD_W'(scaled >> 5);
      end
    end
  end

  // a switch to another calendar of the same cycle time restarts the windows too
  assign cycle_changed = cal_cycle != cal_cycle_q || cal_switch;

  // A period ends once it has lasted its length and holds a sample. One that shrinks below the
  // count already reached ends at once, and one past its length with no sample ends in the cycle
  // after its first sample.
  assign roll = counting_q && period_count_q >= period_last_q && cur_sampled_q;

  // The walk takes a new cycle time a lookahead before the wire does, so the windows of that
  // lookahead still belong to the old calendar and are not sampled. The learning flag is held two
  // more cycles, while the last samples of the first period reach the flush compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q   <= '0;
      learning_q <= 2'b11;
    end else begin
      if (cycle_changed) begin
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      learning_q <= {learning_q[0], learning};
    end
  end

  assign learning_held = learning || learning_q != '0;

  // Window maximum over the current and the previous period. After the calendar cycle changes it
  // starts again from nothing, and its first period starts with the first sample, so it is still
  // learning until that period ends. A step keeps the maximum but stops the period until the
  // first sample after it, because no sample is taken while the step holds the calendar. With no
  // time-triggered frame in sight every frame fits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learning <= 1'b1;
      counting_q <= 1'b0;
      period_count_q <= '0;
      cur_sampled_q <= 1'b0;
      max_cur_q <= '0;
      max_prev_q <= '0;
      window_max <= '0;
    end else begin
      logic [WINDOW_W-1:0] held;
      held = (max_cur_q > max_prev_q) ? max_cur_q : max_prev_q;
      if (cycle_changed || settle_q != '0) begin
        learning <= 1'b1;
        counting_q <= 1'b0;
        period_count_q <= '0;
        cur_sampled_q <= 1'b0;
        max_cur_q <= '0;
        max_prev_q <= '0;
      end else if (step_valid) begin
        learning <= 1'b1;
        counting_q <= 1'b0;
        period_count_q <= '0;
      end else if (roll) begin
        learning <= 1'b0;
        period_count_q <= '0;
        cur_sampled_q <= sample_valid_q;
        max_prev_q <= max_cur_q;
        max_cur_q <= sample_valid_q ? sample_q : '0;
      end else begin
        if (counting_q && period_count_q < period_last_q) begin
          period_count_q <= period_count_q + 1'b1;
        end
        if (sample_valid_q) begin
          counting_q <= 1'b1;
          cur_sampled_q <= 1'b1;
          if (sample_q > max_cur_q) begin
            max_cur_q <= sample_q;
          end
        end
      end
      window_max <= first_valid_q ? held : WINDOW_MAX;
    end
  end

  // Window floor, the smallest maximum of groups of four samples over the current and the previous
  // period, and never above the maximum of the same cycle. A floor with no group holds all ones,
  // so the minimum of both needs no valid select. The group maximum and the minimum are compared
  // side by side, which keeps the two compares of the fourth sample out of series.
  assign group_done = sample_valid_q && group_count_q == 2'd3;
  assign group_top  = (sample_q > group_max_q) ? sample_q : group_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= '0;
      group_max_q <= '0;
      floor_cur_valid_q <= 1'b0;
      floor_cur_q <= '1;
      floor_prev_valid_q <= 1'b0;
      floor_prev_q <= '1;
      window_floor <= '0;
      fit_limit_q <= '0;
    end else begin
      logic [WINDOW_W-1:0] lowest;
      logic [WINDOW_W-1:0] floor_new;
      logic [WINDOW_W-1:0] effective;
      logic [WINDOW_W-1:0] held;
      held   = (max_cur_q > max_prev_q) ? max_cur_q : max_prev_q;
      lowest = (floor_cur_q < floor_prev_q) ? floor_cur_q : floor_prev_q;
      if (held < lowest) begin
        lowest = held;
      end
      if (sample_q > group_max_q) begin
        floor_new = (sample_q < floor_cur_q) ? sample_q : floor_cur_q;
      end else begin
        floor_new = (group_max_q < floor_cur_q) ? group_max_q : floor_cur_q;
      end
      if (cycle_changed || settle_q != '0) begin
        group_count_q <= '0;
        group_max_q <= '0;
        floor_cur_valid_q <= 1'b0;
        floor_cur_q <= '1;
        floor_prev_valid_q <= 1'b0;
        floor_prev_q <= '1;
      end else if (step_valid) begin
        group_count_q <= '0;
        group_max_q   <= '0;
      end else begin
        if (sample_valid_q) begin
          group_count_q <= group_count_q + 1'b1;
          group_max_q   <= group_done ? '0 : group_top;
        end
        if (roll) begin
          floor_prev_valid_q <= floor_cur_valid_q;
          floor_prev_q <= floor_cur_q;
          floor_cur_valid_q <= group_done;
          floor_cur_q <= group_done ? group_top : '1;
        end else if (group_done) begin
          floor_cur_valid_q <= 1'b1;
          floor_cur_q <= floor_new;
        end
      end
      // a capture does not repeat, so a replaying port admits by the window in sight alone
      effective = !first_valid_q ? WINDOW_MAX :
          (replaying_q || !(floor_cur_valid_q || floor_prev_valid_q)) ? '0 : lowest;
      window_floor <= effective;
      fit_limit_q  <= (effective > FIT_NS) ? effective - FIT_NS : '0;
    end
  end

  // Frames admitted for a later window queue for the rest of the window in sight and one window
  // of the floor, which keeps a random-gap slot's frame from waiting behind a long queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      ahead_limit_q <= '0;
    end else begin
      logic [WINDOW_W:0] reach;
      window_q <= window;
      reach = (WINDOW_W + 1)'(window_q) + (WINDOW_W + 1)'(window_floor);
      if (reach > (WINDOW_W + 1)'(CAP_NS)) begin
        reach = (WINDOW_W + 1)'(CAP_NS);
      end
      ahead_limit_q <= (reach > (WINDOW_W + 1)'(ALLOW_NS)) ? WINDOW_W'(reach - (WINDOW_W + 1)'(ALLOW_NS)) : '0;
    end
  end

  // admission by the window in sight after the build, or by the window floor
  assign ahead_ns    = ROOM_W'(queue_ns) + ROOM_W'(wire_ns_q);
  assign window_room = $signed(ROOM_W'(queue_limit_q)) - $signed(ahead_ns);
  assign queue_room  = $signed(ROOM_W'(ahead_limit_q)) - $signed(ahead_ns);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic in_sight;
      logic in_floor;
      logic gap_fits;
      in_sight = (job_head[s].need <= DUR_W'(build_limit_q)) &&
          ($signed(ROOM_W'(job_head[s].dur)) <= window_room);
      in_floor = job_head[s].dur <= DUR_W'(fit_limit_q) &&
          ($signed(ROOM_W'(job_head[s].dur)) <= queue_room);
      gap_fits = !gap_active[s] ||
          (gap_ready[s] && inflight[s] == '0 && $signed(gap_rest[s]) <=
           $signed({(REST_W - WORDS_W - 3)'(0), job_head[s].build, 3'b000}));
      admit_next[s] = (jobs[s] != '0) && (in_sight || in_floor) && gap_fits;
    end
  end

  // no admission in the cycle after a take, while the accounts take it in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q <= '0;
    end else begin
      admit_q <= (be_take_valid || step_valid) ? '0 : admit_next;
    end
  end

  // The step arrives in its event word, so it closes the registered vector directly. During a
  // flush every slot admits, and the pool passes its jobs on oldest first to be discarded.
  assign be_admit = be_purge ? '1 : step_valid ? '0 : admit_q;

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  take_of_made_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_take_valid |-> jobs[be_take.slot] != '0 && job_of(
      be_take.len
  ) == job_head[be_take.slot])
  else $error("stg_bg_admit: take of slot %0d does not match its oldest job", be_take.slot);

  made_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_done_valid && !be_done.dropped |-> 32'(jobs[be_done.slot]) < BE_SLOT_JOBS ||
        (be_take_valid && be_take.slot == be_done.slot))
  else $error("stg_bg_admit: slot %0d has more than two jobs in the pool", be_done.slot);

  start_of_taken_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_start |-> frame_start && inflight[be_head_slot] != '0 && queue_ns >= (DUR_W + 1)'(job_of(
      frame_len
  ).dur))
  else $error("stg_bg_admit: start of a slot %0d frame that did not leave the pool", be_head_slot);

  flush_of_taken_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_dropped |-> !be_start && inflight[be_head_slot] != '0 &&
        queue_ns >= (DUR_W + 1)'(job_of(
      be_head_len
  ).dur))
  else $error("stg_bg_admit: flush of a slot %0d frame that did not leave the pool", be_head_slot);

  queue_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ns <= (DUR_W + 1)'(WINDOW_MAX))
  else $error("stg_bg_admit: %0d ns of frames admitted", queue_ns);

  period_within_length :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 period_count_q <= $past(period_last_q))
  else $error("stg_bg_admit: period count %0d past its length", period_count_q);

  period_waits_for_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !counting_q |-> period_count_q == '0 &&
      learning)
  else $error("stg_bg_admit: period counted before the first window sample");

  // values of the cycle before
  logic [WINDOW_W-1:0] sample_last_q;
  logic [WINDOW_W-1:0] max_cur_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_last_q  <= '0;
      max_cur_last_q <= '0;
    end else begin
      sample_last_q  <= sample_q;
      max_cur_last_q <= max_cur_q;
    end
  end

  logic window_kept;

  assign window_kept = !cycle_changed && settle_q == '0 && !step_valid;

  // a period with no sample keeps the maximum of the period before
  maximum_kept_between_rolls :
  assert property (@(posedge clk) disable iff (!rst_n) window_kept && !roll |=> max_prev_q == $past(
      max_prev_q
  ) && max_cur_q >= $past(
      max_cur_q
  ))
  else $error("stg_bg_admit: window maximum fell outside the end of a period");

  period_ends_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) window_kept && roll |=> max_prev_q == $past(
      max_cur_q
  ) && $past(
      cur_sampled_q
  ))
  else $error("stg_bg_admit: a period ended with no sample");

  group_enters_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_kept && group_done |=> floor_cur_valid_q && floor_cur_q <= $past(
      group_top
  ))
  else $error("stg_bg_admit: group maximum %0d missing from the window floor", $past(group_top));

  floor_within_maximum :
  assert property (@(posedge clk) disable iff (!rst_n) window_floor <= window_max)
  else $error("stg_bg_admit: window floor %0d above the maximum %0d", window_floor, window_max);

  empty_floor_all_ones :
  assert property (@(posedge clk) disable iff (!rst_n)
    (floor_cur_valid_q || floor_cur_q == '1) && (floor_prev_valid_q || floor_prev_q == '1))
  else $error("stg_bg_admit: window floor with no group holds %0d", floor_cur_q);

  // the queue does not grow during a flush, and is clear after it
  queue_still_in_purge :
  assert property (@(posedge clk) disable iff (!rst_n) be_purge |=> queue_ns <= $past(queue_ns))
  else $error("stg_bg_admit: %0d ns admitted during a flush", queue_ns);

  all_admit_in_purge :
  assert property (@(posedge clk) disable iff (!rst_n) be_purge |-> be_admit == '1)
  else $error("stg_bg_admit: a slot held its jobs during a flush");

  sample_within_maximum :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid_q && !cycle_changed && settle_q == '0 && !step_valid |=> max_cur_q >= sample_last_q)
  else $error("stg_bg_admit: window sample %0d above the maximum %0d", sample_last_q, max_cur_q);

  // no step window and no window of a background frame ever raises the maximum
  maximum_held_without_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sample_valid_q |=> max_cur_q <= max_cur_last_q)
  else $error("stg_bg_admit: window maximum rose to %0d with no sample", max_cur_q);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    inflight_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) inflight[s] != '1)
    else $error("stg_bg_admit: slot %0d has too many frames in flight", s);

    inflight_still_in_purge :
    assert property (@(posedge clk) disable iff (!rst_n) be_purge |=> inflight[s] <= $past(
        inflight[s]
    ))
    else $error("stg_bg_admit: slot %0d frame counted in flight during a flush", s);

    // the window in sight is two words older than the admission's limits
    admitted_by_rule :
    assert property (@(posedge clk) disable iff (!rst_n) be_admit[s] && !be_purge |-> $past(
        32'(job_head[s].dur) + 32'(FIT_NS) <= 32'(window_floor)
    ) || 32'($past(
        job_head[s].need
    )) + 32'(ALLOW_NS) <= 32'($past(
        window, 2
    )))
    else $error("stg_bg_admit: slot %0d admitted a job that fits no window", s);

    admitted_within_lookahead :
    assert property (@(posedge clk) disable iff (!rst_n) be_admit[s] && !be_purge |-> $past(
        32'(queue_ns) + 32'(wire_ns_q) + 32'(job_head[s].dur) + 32'(ALLOW_NS) <= CFG.lookahead_ns
    ))
    else $error("stg_bg_admit: slot %0d admitted a job past the lookahead", s);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
