module stg_bg_engine #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned PORT = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // slot registers
    input  logic                                        cfg_write,
    input  logic                  [stg_pkg::SLOT_W-1:0] cfg_slot,
    input  logic                  [                1:0] cfg_word,
    input  logic                  [               31:0] cfg_wdata,
    output logic                  [               31:0] cfg_rdata,
    // requests
    input  stg_pkg::stg_time_t                          tl,
    output logic                                        be_req_valid,
    output stg_pkg::stg_be_req_t                        be_req,
    input  logic                                        be_req_ready,
    input  logic                                        be_done_valid,
    input  stg_pkg::stg_be_done_t                       be_done,
    // guard band
    input  stg_pkg::stg_next_t                          stage_next,
    input  stg_pkg::stg_next_t                          lane_next,
    input  stg_pkg::stg_next_t                          strm_next,
    input  stg_pkg::stg_next_t                          cal_next,
    input  logic                                        be_head_valid,
    input  logic                  [ stg_pkg::LEN_W-1:0] be_head_len,
    input  logic                  [stg_pkg::SLOT_W-1:0] be_head_slot,
    input  logic                                        mac_start_ok,
    input  logic                                        step_valid,
    input  logic                  [  stg_pkg::NS_W-1:0] cal_cycle,
    input  logic                                        cal_switch,
    output logic                                        be_grant,
    output logic                                        be_purge,
    input  logic                                        lane_be_idle,
    input  logic                                        stage_be_quiet,
    // pool and frame starts
    input  logic                                        be_start,
    input  logic                                        be_dropped,
    input  logic                                        frame_start,
    input  logic                  [ stg_pkg::LEN_W-1:0] frame_len,
    output logic                  [   CFG.be_slots-1:0] be_admit,
    input  logic                                        be_take_valid,
    input  stg_pkg::stg_be_take_t                       be_take
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam int unsigned SLOTS = CFG.be_slots;
  localparam int unsigned RATE_W = 16;
  localparam int unsigned DEPTH_W = 24;
  localparam int unsigned BUCKET_W = DEPTH_W + 2;
  localparam int unsigned GAP_W = 16;
  localparam int unsigned TICK_W = $clog2(BG_RATE_CYCLES);
  localparam int unsigned REST_W = 18;
  localparam int unsigned DUR_W = 13;
  localparam int unsigned WINDOW_W = 13;
  localparam int unsigned WORDS_W = 12;
  localparam int unsigned HISTORY = 3;
  // two requests in flight let one slot keep up with 64-byte frames across the job latency
  localparam int unsigned PENDING_MAX = BE_SLOT_JOBS;
  localparam int unsigned PENDING_W = $clog2(PENDING_MAX + 1);
  // preamble and the smallest interframe gap, in bytes
  localparam int unsigned WIRE_EXTRA = 20;
  // the rest of a gap falls to this floor and stays below zero whatever gap is added to it
  localparam logic signed [REST_W-1:0] REST_FLOOR = -(REST_W'(1) << (REST_W - 1));
  localparam logic signed [REST_W-1:0] WORD_BYTES = 8;
  // the end is formed two words ahead of the launch, so two extra words of 3 ns are charged
  localparam int unsigned LEAD_NS = 6;
  // a head is flushed when its duration and this margin exceed the window maximum, as for admission
  localparam int unsigned FIT_NS = 2;
  localparam int unsigned SOURCES = NEXT_SOURCES;
  localparam logic [31:0] RAND_SEED = 32'h2545_F491;

  typedef enum logic [1:0] {
    DRAW_IDLE  = 2'd0,
    DRAW_STEP  = 2'd1,
    DRAW_SCALE = 2'd2,
    DRAW_PLACE = 2'd3
  } draw_state_e;

  function automatic logic [31:0] xorshift(logic [31:0] x);
    logic [31:0] value;
    value = x ^ (x << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  // wire words of a background frame: preamble, frame, and the gap that clears the deficit
  function automatic logic [DUR_W-1:0] wire_ns(logic [LEN_W-1:0] len);
    logic [WORDS_W-1:0] words;
    logic [WORDS_W+5:0] scaled;
    words  = WORDS_W'(1) + WORDS_W'((32'(len) + 26) >> 3);
    scaled = ((WORDS_W + 6)'(words) << 5) + ((WORDS_W + 6)'(words) << 3) + (WORDS_W + 6)'(words);
    return DUR_W'((32'(scaled) + 15) >> INC_BOUND_SHIFT);
  endfunction

  // slot registers
  logic        [   SLOTS-1:0]                slot_en;
  logic        [   SLOTS-1:0]                slot_gap_mode;
  logic        [   SLOTS-1:0][ STREAM_W-1:0] slot_stream;
  logic        [   SLOTS-1:0][   RATE_W-1:0] slot_rate;
  logic        [   SLOTS-1:0][  DEPTH_W-1:0] slot_depth;
  logic        [   SLOTS-1:0][    GAP_W-1:0] slot_gap_min;
  logic        [   SLOTS-1:0][    GAP_W-1:0] slot_gap_max;

  // pacing
  logic        [  TICK_W-1:0]                tick;
  logic signed [BUCKET_W-1:0]                bucket           [SLOTS];
  logic        [   SLOTS-1:0]                refill_owed;
  logic        [   SLOTS-1:0][PENDING_W-1:0] pending;
  logic        [   SLOTS-1:0][PENDING_W-1:0] pending_next;
  logic        [   SLOTS-1:0]                req_dropped;
  logic        [   SLOTS-1:0]                retired;
  logic        [   SLOTS-1:0]                retired_busy;
  logic        [   SLOTS-1:0]                pending_gap_mode;
  logic        [   SLOTS-1:0]                eligible;
  logic        [   SLOTS-1:0]                charge;
  logic        [  SLOT_W-1:0]                last_slot;
  logic        [  SLOT_W-1:0]                pick;
  logic                                      pick_valid;
  logic                                      req_take;
  logic                                      req_make;
  logic        [   SLOTS-1:0]                asked;
  logic        [   SLOTS-1:0]                taken;

  // random gaps
  draw_state_e                               draw_state;
  logic        [        31:0]                rand_state;
  logic        [  SLOT_W-1:0]                draw_slot;
  logic        [     GAP_W:0]                draw_span;
  logic        [         1:0]                draw_byte;
  logic        [        31:0]                draw_x;
  logic        [     GAP_W:0]                draw_acc;
  logic        [   SLOTS-1:0]                gap_ready;
  logic        [   SLOTS-1:0]                gap_wanted;
  logic        [  SLOT_W-1:0]                want_slot;
  logic                                      want_valid;
  logic                                      draw_place;
  logic        [   SLOTS-1:0]                gap_active;
  logic        [   SLOTS-1:0][   REST_W-1:0] gap_rest;
  logic        [   SLOTS-1:0]                gap_passed;
  logic                                      gap_ok;

  // guard band
  stg_next_t   [ SOURCES-1:0]                sources;
  logic        [ SOURCES-1:0]                bound_valid_q;
  logic        [ SOURCES-1:0][     NS_W-1:0] bound_ns_q;
  logic        [ SOURCES-1:0]                sec_below_q;
  logic        [ SOURCES-1:0]                sec_same_q;
  logic                                      step_q;
  logic        [ SOURCES-1:0]                source_fits;
  logic        [ SOURCES-1:0]                source_first;
  logic                                      fits;
  logic                                      in_time;
  logic        [   DUR_W-1:0]                dur_q;
  stg_time_t                                 end_q;
  logic        [    NS_W-1:0]                end_ns_hold_q;
  stg_time_t                                 late_q;
  stg_time_t                                 late_hold_q;
  logic        [ HISTORY-1:0]                head_seen;
  logic        [ HISTORY-1:0][    LEN_W-1:0] head_len_seen;
  logic                                      head_steady;
  logic        [WINDOW_W-1:0]                window_max;
  logic                                      learning;
  logic                                      too_long_q;

  // background flush
  logic                                      purge_head;
  logic                                      purge_retire;
  logic                                      purge_clear;

  // register reads
  always_comb begin
    case (cfg_word)
      2'(B_CTRL >> 2): begin
        cfg_rdata = '0;
        cfg_rdata[B_CTRL_EN] = slot_en[cfg_slot];
        cfg_rdata[B_CTRL_GAP_MODE] = slot_gap_mode[cfg_slot];
        cfg_rdata[B_CTRL_STREAM_LSB+:STREAM_W] = slot_stream[cfg_slot];
      end
      2'(B_RATE >> 2): cfg_rdata = 32'(slot_rate[cfg_slot]);
      2'(B_DEPTH >> 2): cfg_rdata = 32'(slot_depth[cfg_slot]);
      default: cfg_rdata = {slot_gap_max[cfg_slot], slot_gap_min[cfg_slot]};
    endcase
  end

  // register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_en <= '0;
      slot_gap_mode <= '0;
      slot_stream <= '0;
      slot_rate <= '0;
      slot_depth <= '0;
      slot_gap_min <= '0;
      slot_gap_max <= '0;
    end else if (cfg_write) begin
      case (cfg_word)
        2'(B_CTRL >> 2): begin
          slot_en[cfg_slot] <= cfg_wdata[B_CTRL_EN];
          slot_gap_mode[cfg_slot] <= cfg_wdata[B_CTRL_GAP_MODE];
          slot_stream[cfg_slot] <= cfg_wdata[B_CTRL_STREAM_LSB+:STREAM_W];
        end
        2'(B_RATE >> 2):  slot_rate[cfg_slot] <= cfg_wdata[RATE_W-1:0];
        2'(B_DEPTH >> 2): slot_depth[cfg_slot] <= cfg_wdata[DEPTH_W-1:0];
        default: begin
          slot_gap_min[cfg_slot] <= cfg_wdata[GAP_W-1:0];
          slot_gap_max[cfg_slot] <= cfg_wdata[2*GAP_W-1:GAP_W];
        end
      endcase
    end
  end

  // token buckets, one slot refilled per cycle of the interval. Only jobs of requests made in
  // token bucket mode are charged.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      charge[s] = be_done_valid && !be_done.dropped && (be_done.slot == SLOT_W'(s)) &&
          !pending_gap_mode[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        bucket[s] <= '0;
      end
      refill_owed <= '0;
    end else begin
      tick <= tick + 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        logic signed [BUCKET_W-1:0] filled;
        logic signed [BUCKET_W-1:0] depth;
        filled = bucket[s] + BUCKET_W'(slot_rate[s]);
        depth  = BUCKET_W'(slot_depth[s]);
        if (charge[s]) begin
          // a refill that meets a charge waits one cycle
          bucket[s] <= bucket[s] - BUCKET_W'(be_done.len);
          refill_owed[s] <= refill_owed[s] || (tick == TICK_W'(s));
        end else if (refill_owed[s] || tick == TICK_W'(s)) begin
          bucket[s] <= (filled > depth) ? depth : filled;
          refill_owed[s] <= 1'b0;
        end
      end
    end
  end

  // Requests, round robin over eligible slots. A request is outstanding from the cycle it is made
  // until its job leaves the pool or it is dropped, and it holds one of its slot's own places in
  // the pool. After a mode change the slot waits for the old mode's requests before it asks again.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      eligible[s] = slot_en[s] && (32'(pending[s]) < PENDING_MAX) &&
          (pending[s] == '0 || pending_gap_mode[s] == slot_gap_mode[s]) &&
          (slot_gap_mode[s] || !bucket[s][BUCKET_W-1]);
    end
    pick = last_slot;
    pick_valid = 1'b0;
    for (int k = SLOTS; k >= 1; k--) begin
      logic [SLOT_W-1:0] s;
      s = SLOT_W'((32'(last_slot) + k) % SLOTS);
      if (eligible[s]) begin
        pick = s;
        pick_valid = 1'b1;
      end
    end
  end

  assign req_take = be_req_valid && be_req_ready;
  assign req_make = (!be_req_valid || req_take) && pick_valid && !be_purge;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      asked[s] = req_make && (pick == SLOT_W'(s));
      taken[s] = 1'b0;
    end
    if (be_take_valid) begin
      taken[be_take.slot] = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      req_dropped[s] = be_done_valid && be_done.dropped && (be_done.slot == SLOT_W'(s));
      pending_next[s] = pending[s] + PENDING_W'(asked[s]) - PENDING_W'(taken[s]) -
          PENDING_W'(req_dropped[s]);
      retired[s] = cfg_write && (cfg_slot == SLOT_W'(s)) && (cfg_word == 2'(B_CTRL >> 2)) &&
          (!cfg_wdata[B_CTRL_EN] || cfg_wdata[B_CTRL_STREAM_LSB+:STREAM_W] != slot_stream[s]);
      retired_busy[s] = retired[s] && pending_next[s] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_req_valid <= 1'b0;
      be_req <= '0;
      last_slot <= SLOT_W'(SLOTS - 1);
      pending <= '0;
      pending_gap_mode <= '0;
    end else begin
      pending <= pending_next;
      if (req_make) begin
        pending_gap_mode[pick] <= slot_gap_mode[pick];
      end
      if (!be_req_valid || req_take) begin
        be_req_valid <= req_make;
        if (req_make) begin
          be_req.slot <= pick;
          be_req.stream <= slot_stream[pick];
          last_slot <= pick;
        end
      end
    end
  end

  // random gap draws, one slot at a time
  always_comb begin
    want_slot  = '0;
    want_valid = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      gap_wanted[s] = slot_en[s] && slot_gap_mode[s] && !gap_ready[s];
      if (gap_wanted[s]) begin
        want_slot  = SLOT_W'(s);
        want_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draw_state <= DRAW_IDLE;
      rand_state <= RAND_SEED ^ 32'(PORT);
      draw_slot <= '0;
      draw_span <= '0;
      draw_byte <= '0;
      draw_x <= '0;
      draw_acc <= '0;
    end else begin
      case (draw_state)
        DRAW_IDLE: begin
          if (want_valid) begin
            draw_slot  <= want_slot;
            draw_state <= DRAW_STEP;
          end
        end
        DRAW_STEP: begin
          rand_state <= xorshift(rand_state);
          draw_x <= xorshift(rand_state);
          // a maximum below the minimum gives the minimum
          draw_span <= (slot_gap_max[draw_slot] < slot_gap_min[draw_slot]) ? (GAP_W + 1)'(1) :
              (GAP_W + 1)'(slot_gap_max[draw_slot]) - (GAP_W + 1)'(slot_gap_min[draw_slot]) + 1'b1;
          draw_byte <= '0;
          draw_acc <= '0;
          draw_state <= DRAW_SCALE;
        end
        // (x * span) >> 32 is formed one byte of x a cycle, lowest first. dropping the low byte
        // of each partial sum loses no carry, so the result is exact
        DRAW_SCALE: begin
          /* verilator lint_off UNUSEDSIGNAL */
          logic [GAP_W+8:0] partial;
          /* verilator lint_on UNUSEDSIGNAL */
          partial = (GAP_W + 9)'(draw_acc) + (GAP_W + 9)'(draw_x[7:0]) * (GAP_W + 9)'(draw_span);
          draw_acc <= partial[GAP_W+8:8];
          draw_x <= draw_x >> 8;
          draw_byte <= draw_byte + 1'b1;
          if (draw_byte == 2'd3) begin
            draw_state <= DRAW_PLACE;
          end
        end
        default: begin
          draw_state <= DRAW_IDLE;
        end
      endcase
    end
  end

  assign draw_place = (draw_state == DRAW_PLACE);

  // Gap count. The rest of a slot's gap, in bytes, falls by 8 every word from the start of its
  // frame, which sets it to the frame's wire bytes, or from a write to its registers, which sets
  // it to zero. The drawn gap is added when the draw ends, so a cause that meets a draw of the
  // same slot shares it. The start comes late in the cycle from the launch decision, so both
  // outcomes are formed first and the start only selects between them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_ready  <= '0;
      gap_rest   <= '0;
      gap_passed <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        logic signed [REST_W-1:0] added;
        logic signed [REST_W-1:0] rest_kept;
        logic signed [REST_W-1:0] rest_started;
        logic                     ready_kept;
        logic                     started;
        logic                     written;
        logic                     placed;
        started = be_start && (be_head_slot == SLOT_W'(s));
        written = cfg_write && (cfg_slot == SLOT_W'(s));
        placed = draw_place && (draw_slot == SLOT_W'(s));
        added = $signed(REST_W'(slot_gap_min[s]) + REST_W'(draw_acc));

        // no start
        rest_kept = written ? '0 : $signed(gap_rest[s]);
        ready_kept = gap_ready[s] && !written;
        rest_kept = (rest_kept < REST_FLOOR + WORD_BYTES) ? REST_FLOOR : rest_kept - WORD_BYTES;
        if (placed) begin
          rest_kept  = rest_kept + added;
          ready_kept = 1'b1;
        end

        // a start of the slot's frame
        rest_started = $signed(REST_W'(be_head_len) + REST_W'(WIRE_EXTRA)) - WORD_BYTES;
        if (placed) begin
          rest_started = rest_started + added;
        end

        if (started) begin
          gap_rest[s]   <= rest_started;
          gap_ready[s]  <= placed;
          gap_passed[s] <= placed && rest_started <= 0;
        end else begin
          gap_rest[s]   <= rest_kept;
          gap_ready[s]  <= ready_kept;
          gap_passed[s] <= ready_kept && rest_kept <= 0;
        end
      end
    end
  end

  assign gap_active = slot_en & slot_gap_mode;

  assign gap_ok = !gap_active[be_head_slot] || gap_passed[be_head_slot];

  // admission of pool jobs
  stg_bg_admit #(
      .CFG     (CFG),
      .REST_W  (REST_W),
      .WINDOW_W(WINDOW_W),
      .JOBS_W  (PENDING_W)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl           (tl),
      .sources      (sources),
      .step_valid   (step_valid),
      .cal_cycle    (cal_cycle),
      .cal_switch   (cal_switch),
      .be_done_valid(be_done_valid),
      .be_done      (be_done),
      .be_take_valid(be_take_valid),
      .be_take      (be_take),
      .be_purge     (be_purge),
      .purge_clear  (purge_clear),
      .be_start     (be_start),
      .be_dropped   (be_dropped),
      .be_head_slot (be_head_slot),
      .be_head_len  (be_head_len),
      .frame_start  (frame_start),
      .frame_len    (frame_len),
      .mac_start_ok (mac_start_ok),
      .gap_active   (gap_active),
      .gap_ready    (gap_ready),
      .gap_rest     (gap_rest),
      .be_admit     (be_admit),
      .window_max   (window_max),
      .learning_held(learning)
  );

  // Guard band. The frame end and the latest allowed tl are formed from tl two words back, and
  // the bound is compared in the word of the grant, so a bound that falls in that word is seen.
  // A time step moves tl past the latest allowed value, which holds grants for two words.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dur_q <= '0;
      end_q <= '0;
      end_ns_hold_q <= '0;
      late_q <= '0;
      late_hold_q <= '0;
      head_seen <= '0;
      head_len_seen <= '0;
      too_long_q <= 1'b0;
    end else begin
      dur_q <= wire_ns(be_head_len) + DUR_W'(LEAD_NS);
      end_q <= time_add_ns(tl, NS_W'(dur_q));
      end_ns_hold_q <= end_q.ns;
      late_q <= time_add_ns(tl, NS_W'(LEAD_NS));
      late_hold_q <= late_q;
      head_seen <= {head_seen[HISTORY-2:0], be_head_valid};
      head_len_seen <= {head_len_seen[HISTORY-2:0], be_head_len};
      too_long_q <= (DUR_W + 1)'(dur_q) + (DUR_W + 1)'(FIT_NS) >
          (DUR_W + 1)'(window_max) + (DUR_W + 1)'(LEAD_NS);
    end
  end

  // The bounds of all sources are registered together, which keeps the sources' own logic off
  // the grant path and keeps a hand-over between two sources seamless. The bound is a cycle old,
  // which is safe because it falls only at a time step, and no grant is given in the event word
  // or the word after it.
  assign sources = {cal_next, strm_next, lane_next, stage_next};

  // Each source is compared on its own and the first present one picks the result, which keeps
  // the source select off the compare path. The seconds are compared a word ahead, on the values
  // that the bound and the frame end take in the grant word, so that only the nanoseconds compare
  // is left in that word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q <= '0;
      bound_ns_q <= '0;
      sec_below_q <= '0;
      sec_same_q <= '1;
      step_q <= 1'b0;
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        bound_valid_q[i] <= sources[i].valid;
        bound_ns_q[i] <= sources[i].sched.ns;
        sec_below_q[i] <= sources[i].sched.sec < end_q.sec;
        sec_same_q[i] <= sources[i].sched.sec == end_q.sec;
      end
      step_q <= step_valid;
    end
  end

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      source_fits[i] = !(sec_below_q[i] || (sec_same_q[i] && (bound_ns_q[i] < end_ns_hold_q)));
    end
  end

  always_comb begin
    logic [SOURCES-1:0] present;
    for (int i = 0; i < SOURCES; i++) begin
      present[i] = bound_valid_q[i];
    end
    source_first = next_first(present);
  end

  assign fits = (source_first == '0) || ((source_first & source_fits) != '0);

  assign in_time = !time_lt(late_hold_q, tl);

  always_comb begin
    head_steady = be_head_valid && (head_seen == '1);
    for (int i = 0; i < HISTORY; i++) begin
      if (head_len_seen[i] != be_head_len) begin
        head_steady = 1'b0;
      end
    end
  end

  assign be_grant = head_steady && fits && in_time && gap_ok && !step_valid && !step_q && !be_purge;

  // Background flush. A head that no window of the last periods fits, and that does not fit now,
  // starts it, as does a retire write while the slot has requests outstanding. The head start
  // waits while the window maximum is still learning, and like the grant it waits out a step.
  assign purge_head = head_steady && too_long_q && !fits && !learning && !step_valid && !step_q;
  assign purge_retire = retired_busy != '0;

  // nothing of the port left anywhere on the way to the wire
  assign purge_clear = be_purge && pending == '0 && lane_be_idle && stage_be_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_purge <= 1'b0;
    end else begin
      be_purge <= purge_head || purge_retire || (be_purge && !purge_clear);
    end
  end

`ifndef SYNTHESIS
  // a bucket at zero can still owe the two frames in flight
  localparam logic signed [BUCKET_W-1:0] DEBT_LIMIT = -(BUCKET_W'(PENDING_MAX * LEN_OVERSIZE));

  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  logic        req_waits;
  logic        req_kept;
  logic        grant_fits;
  stg_next_t   next_now;
  stg_be_req_t req_last;

  always_ff @(posedge clk) req_last <= be_req;

  // the whole bounds and frame end, as registered before the compare was split
  stg_next_t [SOURCES-1:0] bounds_q;
  stg_time_t               end_hold_q;
  logic      [SOURCES-1:0] whole_fits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bounds_q   <= '0;
      end_hold_q <= '0;
    end else begin
      bounds_q   <= sources;
      end_hold_q <= end_q;
    end
  end

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      whole_fits[i] = !time_lt(bounds_q[i].sched, end_hold_q);
    end
  end

  // the next time-triggered frame as the first present source reported it a word earlier,
  // which is a lower bound of the next frame in this word unless a step came between
  always_comb begin
    next_now = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (source_first[i]) begin
        next_now = bounds_q[i];
      end
    end
  end

  assign req_waits = be_req_valid && !be_req_ready;
  assign req_kept = be_req_valid && (be_req == req_last);
  assign grant_fits = !next_now.valid || !time_lt(
      next_now.sched, time_add_ns(tl, NS_W'(wire_ns(be_head_len)))
  );

  // sources that are not present may hold any time, unknown ones included
  split_compare_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((source_fits ^ whole_fits) & bound_valid_q) == '0)
  else $error("stg_bg_engine: the split guard band compare differs from the whole one");

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_waits |=> req_kept)
  else $error("stg_bg_engine: request changed before it was taken");

  requests_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_make |-> 32'(pending[pick]) < PENDING_MAX)
  else $error("stg_bg_engine: too many requests for slot %0d", pick);

  done_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n) be_done_valid |-> pending[be_done.slot] != '0)
  else $error("stg_bg_engine: done for slot %0d with nothing outstanding", be_done.slot);

  take_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n) be_take_valid |-> pending[be_take.slot] != '0)
  else $error("stg_bg_engine: take for slot %0d with nothing outstanding", be_take.slot);

  grant_before_next_tt :
  assert property (@(posedge clk) disable iff (!rst_n) be_grant |-> grant_fits)
  else $error("stg_bg_engine: background frame granted past the next time-triggered word");

  background_start_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_start |-> frame_start && frame_len == be_head_len)
  else $error("stg_bg_engine: background start of %0d bytes not reported", be_head_len);

  done_within_oversize :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_done_valid && !be_done.dropped |-> 32'(be_done.len) <= LEN_OVERSIZE)
  else $error("stg_bg_engine: job of %0d bytes for slot %0d", be_done.len, be_done.slot);

  in_flight_share_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_make && pending[pick] != '0 |-> pending_gap_mode[pick] == slot_gap_mode[pick])
  else $error("stg_bg_engine: slot %0d has requests of both pacing modes", pick);

  purge_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n) purge_head |-> !be_grant)
  else $error("stg_bg_engine: flush started from a granted head");

  purge_starts :
  assert property (@(posedge clk) disable iff (!rst_n) purge_head || purge_retire |=> be_purge)
  else $error("stg_bg_engine: flush start not taken");

  purge_held :
  assert property (@(posedge clk) disable iff (!rst_n) be_purge && !purge_clear |=> be_purge)
  else $error("stg_bg_engine: flush ended early");

  purge_ends_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      be_purge
  ) |-> $past(
      pending == '0 && lane_be_idle && stage_be_quiet
  ))
  else $error("stg_bg_engine: flush ended with background work left");

  no_start_in_purge :
  assert property (@(posedge clk) disable iff (!rst_n) be_purge |-> !be_grant && !be_start)
  else $error("stg_bg_engine: background frame started during a flush");

  no_request_in_purge :
  assert property (@(posedge clk) disable iff (!rst_n) be_purge |-> !req_make)
  else $error("stg_bg_engine: request made during a flush");

  flush_in_purge :
  assert property (@(posedge clk) disable iff (!rst_n) be_dropped |-> be_purge && !be_start)
  else $error("stg_bg_engine: head of slot %0d flushed outside a flush", be_head_slot);

  // a slot's outstanding requests hold its own places in the pool
  for (genvar s = 0; s < SLOTS; s++) begin : g_place_check
    own_places_only :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(pending[s]) <= PENDING_MAX)
    else $error("stg_bg_engine: slot %0d holds %0d places", s, pending[s]);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_bucket_check
    bucket_above_two_frame_debt :
    assert property (@(posedge clk) disable iff (!rst_n) bucket[s] >= DEBT_LIMIT)
    else $error("stg_bg_engine: slot %0d bucket %0d below two frames", s, bucket[s]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
