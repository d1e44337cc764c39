module fv_guard #(
  parameter int unsigned SLOTS = 1
) (
  input logic                         clk,
  input logic                         rst_n,
  // time
  input logic [34:0]                  time_init,
  input logic [5:0]                   increment,
  input logic                         step_next,
  input logic signed [27:0]           step_ns,
  input logic [30:0]                  tt_ns,
  // slot registers and requests
  input logic                         cfg_write,
  input logic [stg_pkg::SLOT_W-1:0]   cfg_slot,
  input logic [1:0]                   cfg_word,
  input logic [31:0]                  cfg_wdata,
  input logic                         be_req_ready,
  input logic                         be_done_valid,
  input stg_pkg::stg_be_done_t        be_done,
  // next time-triggered bounds, in ns from the start of second zero
  input logic [3:0]                   next_valid,
  input logic [3:0][30:0]             next_ns,
  // background head and wire
  input logic                         be_head_valid,
  input logic [stg_pkg::LEN_W-1:0]    be_head_len,
  input logic [stg_pkg::SLOT_W-1:0]   be_head_slot,
  input logic                         wire_free,
  input logic                         start_choice,
  // a start that is not background, as the window maximum sees it
  input logic                         other_start,
  // calendar cycle, which sets the period of the window maximum
  input logic [stg_pkg::NS_W-1:0]     cal_cycle,
  // switch to another calendar, which restarts the window maximum like a change of cycle
  input logic                         cal_switch,
  // lane and stage with no background work, which ends a background flush
  input logic                         lane_be_idle,
  input logic                         stage_be_quiet
);

  import stg_pkg::*;

  localparam stg_cfg_t CFG = '{
    ports: 1,
    streams: 512,
    entries: 1024,
    templates: 512,
    stage_bytes: 16384,
    be_slots: SLOTS,
    ts_depth: 512,
    lookahead_ns: 4000,
    replay_buf_bytes: 32768,
    replay_addr_w: 48,
    replay_burst: 16
  };

  // increment bound, in sixteenths of a ns a word
  localparam int unsigned INC_MAX = 41;
  localparam int unsigned INC_MIN = 32;
  localparam int unsigned LOOKAHEAD_NS = 4000;

  function automatic stg_time_t to_time(logic [30:0] linear);
    stg_time_t t;
    t.sec = (linear >= 31'(NS_PER_SEC)) ? SEC_W'(1) : SEC_W'(0);
    t.ns = (linear >= 31'(NS_PER_SEC)) ? NS_W'(linear - 31'(NS_PER_SEC)) : NS_W'(linear);
    return t;
  endfunction

  // Time base: exact time in sixteenths of a ns, tl rounded up to a whole ns. A step moves the
  // time by step_ns from the next word on, which is the event word.
  logic [34:0]        exact;
  logic signed [36:0] exact_next;
  logic [30:0]        tl_ns;
  stg_time_t          tl;
  logic               stepped;

  assign tl_ns = 31'((exact + 35'd15) >> 4);
  assign tl = to_time(tl_ns);
  assign exact_next = 37'(exact) + 37'(increment) + (step_next ? 37'(step_ns) <<< 4 : 37'sd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exact <= time_init;
      stepped <= 1'b0;
    end else begin
      exact <= 35'(exact_next);
      stepped <= step_next;
    end
  end

  // start from reset, and keep every time below two seconds
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (32'(increment) >= INC_MIN && 32'(increment) <= INC_MAX);
      assume (exact < 35'h0_FFFF_0000);
      assume (exact_next >= 0 && exact_next < 37'sh0_FFFF_0000);
      for (int i = 0; i < 4; i++) begin
        assume (next_ns[i] < 31'h1000_0000);
      end
      assume (32'(be_head_len) >= LEN_RUNT && 32'(be_head_len) <= LEN_OVERSIZE);
    end
  end

  // One time-triggered frame at tt, any of them. Until its word comes, the first present
  // bound is at or below it, and with none present it lies past the lookahead. The bounds may
  // fall in any word. A step flushes the frame, and the next one tracked lies at least a
  // lookahead after tl of the event word, because nothing is emitted before the re-anchor point.
  logic [30:0] tt;
  logic        tt_pending;
  logic [30:0] first_ns;

  always_ff @(posedge clk) begin
    if (!rst_n || step_next) begin
      tt <= tt_ns;
    end
  end

  logic        first_valid;

  assign tt_pending = (31'((exact + 35'(increment) + 35'd15) >> 4) <= tt);

  always_comb begin
    first_valid = 1'b0;
    first_ns = '0;
    for (int i = 3; i >= 0; i--) begin
      if (next_valid[i]) begin
        first_valid = 1'b1;
        first_ns = next_ns[i];
      end
    end
    if (rst_n) begin
      assume (tt < 31'h0FFF_0000);
    end
    if (rst_n && tt_pending) begin
      assume (first_valid ? first_ns <= tt : 32'(tt) >= 32'(tl_ns) + LOOKAHEAD_NS);
    end
    if (rst_n && stepped) begin
      assume (32'(tt) >= 32'(tl_ns) + LOOKAHEAD_NS);
    end
  end

  stg_next_t [3:0] next;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      next[i].valid = next_valid[i];
      next[i].sched = to_time(next_ns[i]);
    end
  end

  logic                 be_req_valid;
  stg_be_req_t          be_req;
  logic [31:0]          cfg_rdata;
  logic                 mac_start_ok;
  logic                 be_grant;
  logic                 be_purge;
  logic [SLOTS-1:0]     be_admit;
  logic                 other_started;

  stg_bg_engine #(
    .CFG(CFG),
    .PORT(0)
  ) u_engine (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_write(cfg_write),
    .cfg_slot(cfg_slot),
    .cfg_word(cfg_word),
    .cfg_wdata(cfg_wdata),
    .cfg_rdata(cfg_rdata),
    .tl(tl),
    .be_req_valid(be_req_valid),
    .be_req(be_req),
    .be_req_ready(be_req_ready),
    .be_done_valid(be_done_valid),
    .be_done(be_done),
    .stage_next(next[0]),
    .lane_next(next[1]),
    .strm_next(next[2]),
    .cal_next(next[3]),
    .be_head_valid(be_head_valid),
    .be_head_len(be_head_len),
    .be_head_slot(be_head_slot),
    .mac_start_ok(mac_start_ok),
    .step_valid(stepped),
    .cal_cycle(cal_cycle),
    .cal_switch(cal_switch),
    .be_grant(be_grant),
    .be_purge(be_purge),
    .lane_be_idle(lane_be_idle),
    .stage_be_quiet(stage_be_quiet),
    // No job leaves a pool here, so background starts and flushes stay off the accounts. Other
    // starts give the window maximum its samples.
    .be_start(1'b0),
    .be_dropped(1'b0),
    .frame_start(other_started),
    .frame_len(be_head_len),
    .be_admit(be_admit),
    .be_take_valid(1'b0),
    .be_take('0)
  );

  // launch decision as in the sequencer: no background frame over a due time-triggered one
  logic        be_start;
  logic [11:0] busy_words;
  logic [11:0] frame_words;

  // preamble word, frame, and a gap of 12 bytes plus a deficit of up to 7, to a word boundary
  assign frame_words = 12'((8 + 32'(be_head_len) + 12 + 7 + 7) / 8);

  assign mac_start_ok = wire_free && busy_words == '0;
  assign be_start = be_head_valid && be_grant && mac_start_ok && tt_pending && start_choice;
  assign other_started = other_start && mac_start_ok && !be_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_words <= '0;
    end else if (be_start) begin
      busy_words <= frame_words - 1'b1;
    end else if (busy_words != '0) begin
      busy_words <= busy_words - 1'b1;
    end
  end

  // every word the background frame and its gap occupy comes before the time-triggered word
  logic budget_kept;

  assign budget_kept = 36'(exact) + 36'(INC_MAX) * 36'(busy_words) <= 36'(tt) * 36'd16;

  // the guard rule on the bound of the grant word, W(w) + ceil(41 N / 16) <= t
  localparam int unsigned MAX_FRAME_WORDS = (8 + LEN_OVERSIZE + 12 + 7 + 7) / 8;

  logic [11:0] rule_words;
  logic [31:0] rule_ns;
  logic        grant_in_rule;

  assign rule_words = 12'((32'(be_head_len) + 34) / 8);
  assign rule_ns = (32'(INC_MAX) * 32'(rule_words) + 15) / 16;
  // the bounds are registered in the engine, so the rule holds for the bound of the word before,
  // which is a lower bound of the frame tracked now, and no grant is given in an event word
  logic        first_valid_q;
  logic [30:0] first_ns_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      first_ns_q <= '0;
    end else begin
      first_valid_q <= first_valid;
      first_ns_q <= first_ns;
    end
  end

  assign grant_in_rule = !be_grant || (!stepped && (!first_valid_q ||
      32'(first_ns_q) >= 32'(tl_ns) + rule_ns));

  // A flush started from the head waits out the event word of a step and the word after it, as a
  // grant does. A flush that starts with no control write in the cycle before comes from the head.
  logic stepped_q;
  logic stepped_qq;
  logic grant_q;
  logic ctrl_write_q;
  logic purge_q;
  logic purge_start;
  logic idle_q;
  logic req_valid_q;
  logic req_taken_q;
  logic req_made;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepped_q <= 1'b0;
      stepped_qq <= 1'b0;
      grant_q <= 1'b0;
      ctrl_write_q <= 1'b0;
      purge_q <= 1'b0;
      idle_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_taken_q <= 1'b0;
    end else begin
      stepped_q <= stepped;
      stepped_qq <= stepped_q;
      grant_q <= be_grant;
      ctrl_write_q <= cfg_write && cfg_word == 2'(stg_regmap_pkg::B_CTRL >> 2);
      purge_q <= be_purge;
      idle_q <= lane_be_idle && stage_be_quiet;
      req_valid_q <= be_req_valid;
      req_taken_q <= be_req_valid && be_req_ready;
    end
  end

  assign purge_start = be_purge && !purge_q && !ctrl_write_q;
  assign req_made = be_req_valid && (!req_valid_q || req_taken_q);

  // proof properties
  always_comb begin
    if (rst_n && started) begin
      start_leaves_room : assert (!be_start
          || 36'(exact) + 36'(INC_MAX) * 36'(frame_words) <= 36'(tt) * 36'd16);
      room_kept : assert (busy_words == '0 || budget_kept);
      tt_word_free : assert (busy_words == '0 || tt_pending);
      busy_bounded : assert (32'(busy_words) < MAX_FRAME_WORDS);
      grant_before_next_tt : assert (grant_in_rule);
      drop_not_granted : assert (!(purge_start && grant_q));
      drop_outside_step : assert (!(purge_start && (stepped_q || stepped_qq)));
      purge_not_granted : assert (!(be_purge && be_grant));
      purge_no_request : assert (!(purge_q && req_made));
      purge_ends_idle : assert (!(purge_q && !be_purge) || idle_q);
    end
  end

`ifndef FORMAL
  start_leaves_room_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_start |-> 36'(exact) + 36'(INC_MAX) * 36'(frame_words) <= 36'(tt) * 36'd16);

  tt_word_free_sva :
  assert property (@(posedge clk) disable iff (!rst_n) busy_words != '0 |-> tt_pending && budget_kept);

  busy_bounded_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (busy_words != '0) [* MAX_FRAME_WORDS] |-> 1'b0);

  grant_before_next_tt_sva :
  assert property (@(posedge clk) disable iff (!rst_n) be_grant |-> grant_in_rule);

  drop_not_granted_sva :
  assert property (@(posedge clk) disable iff (!rst_n) purge_start |-> !grant_q);

  drop_outside_step_sva :
  assert property (@(posedge clk) disable iff (!rst_n) purge_start |-> !stepped_q && !stepped_qq);

  purge_not_granted_sva :
  assert property (@(posedge clk) disable iff (!rst_n) be_purge |-> !be_grant);

  purge_no_request_sva :
  assert property (@(posedge clk) disable iff (!rst_n) purge_q |-> !req_made);

  purge_ends_idle_sva :
  assert property (@(posedge clk) disable iff (!rst_n) purge_q && !be_purge |-> idle_q);
`endif

endmodule
