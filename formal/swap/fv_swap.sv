module fv_swap #(
  parameter int unsigned ENTRIES = 2,
  parameter int unsigned PATIENCE = 16,
  localparam int unsigned INDEX_W = $clog2(ENTRIES),
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
  input logic                  clk,
  input logic                  rst_n,
  // time
  input logic [19:0]           time_init,
  input logic [11:0]           advance,
  // commit and administrative parameters
  input logic                  commit_choice,
  input logic [23:0]           change_ns,
  input logic [21:0]           base_ns,
  input logic [12:0]           cycle_choice,
  input logic [COUNT_W-1:0]    count_choice,
  // host bank access
  input logic                  host_choice,
  input logic                  host_write,
  input logic                  host_word,
  input logic [INDEX_W-1:0]    host_entry,
  input logic [31:0]           host_wdata,
  // request stage
  input logic                  req_ready
);

  import stg_pkg::*;

  localparam stg_cfg_t CFG = '{
    ports: 1,
    streams: 512,
    entries: ENTRIES,
    templates: 512,
    stage_bytes: 16384,
    be_slots: 8,
    ts_depth: 512,
    lookahead_ns: 4000,
    replay_buf_bytes: 32768,
    replay_addr_w: 48,
    replay_burst: 16
  };

  localparam int unsigned LOOKAHEAD_NS = 4000;
  localparam int unsigned T_W = 26;
  localparam int unsigned BOUNDARIES = 8;
  localparam int unsigned OFFSET_LIMIT = 4096;

  typedef logic [T_W-1:0] ns_t;

  function automatic stg_time_t as_time(ns_t value);
    stg_time_t t;
    t.sec = '0;
    t.ns = NS_W'(value);
    return t;
  endfunction

  // commits are limited to change times within BOUNDARIES cycles of the base
  function automatic ns_t first_boundary(ns_t from, ns_t origin, ns_t period);
    ns_t boundary;
    boundary = origin + ns_t'(BOUNDARIES - 1) * period;
    for (int k = BOUNDARIES - 2; k >= 0; k--) begin
      if (origin + ns_t'(k) * period >= from) begin
        boundary = origin + ns_t'(k) * period;
      end
    end
    return boundary;
  endfunction

  // time base, inside second zero
  ns_t tl_ns;
  ns_t limit_ns;

  assign limit_ns = tl_ns + ns_t'(LOOKAHEAD_NS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_ns <= ns_t'(time_init);
    end else begin
      tl_ns <= tl_ns + ns_t'(advance);
    end
  end

  // host side: one commit at a time, bank writes only while none is pending
  logic                    pending;
  logic                    commit_valid;
  logic                    host_valid;
  logic                    commit_done;
  logic                    admin_slot;
  logic [1:0][ENTRIES-1:0][31:0]       offset_copy;
  logic [1:0][ENTRIES-1:0][STREAM_W-1:0] stream_copy;
  logic                    armed;

  assign commit_valid = rst_n && commit_choice && !pending && !armed;
  assign host_valid = rst_n && host_choice && !commit_choice && !pending && !armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      admin_slot <= 1'b1;
    end else begin
      if (commit_valid) begin
        pending <= 1'b1;
      end else if (commit_done) begin
        pending <= 1'b0;
        admin_slot <= !admin_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_valid && host_write) begin
      if (host_word) begin
        stream_copy[admin_slot][host_entry] <= host_wdata[STREAM_W-1:0];
      end else begin
        offset_copy[admin_slot][host_entry] <= host_wdata;
      end
    end
  end

  // valid entries lead a sorted calendar, skipped ones follow
  function automatic logic [COUNT_W-1:0] used_entries(logic slot, logic [12:0] cycle,
                                                      logic [COUNT_W-1:0] count);
    logic [COUNT_W-1:0] used;
    used = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (COUNT_W'(i) < count && offset_copy[slot][i] < 32'(cycle)) begin
        used = COUNT_W'(i + 1);
      end
    end
    return used;
  endfunction

  stg_commit_t        commit;
  stg_time_t          tl;
  stg_time_t          limit_next;
  logic               running;
  logic               oper_bank;
  logic [1:0]         phase;
  stg_time_t          oper_base;
  logic [NS_W-1:0]    oper_cycle;
  logic [COUNT_W-1:0] oper_count;
  stg_time_t          swap_time;
  logic [31:0]        host_rdata;
  logic               req_valid;
  stg_tt_req_t        req;
  stg_next_t          next;
  logic               skip_evt;

  assign commit.valid = commit_valid;
  assign commit.change = as_time(ns_t'(change_ns));
  assign tl = as_time(tl_ns);
  assign limit_next = as_time(limit_ns + ns_t'(advance));

  stg_cal_engine #(
    .CFG(CFG)
  ) u_engine (
    .clk(clk),
    .rst_n(rst_n),
    .tl(tl),
    .limit_next(limit_next),
    .step('0),
    .rewind_done(1'b0),
    .commit(commit),
    .commit_done(commit_done),
    .admin_base(as_time(ns_t'(base_ns))),
    .admin_cycle(NS_W'(cycle_choice)),
    .admin_count(count_choice),
    .running(running),
    .oper_bank(oper_bank),
    .phase(phase),
    .oper_base(oper_base),
    .oper_cycle(oper_cycle),
    .oper_count(oper_count),
    .swap_time(swap_time),
    .cal_cycle(),
    .host_valid(host_valid),
    .host_write(host_write),
    .host_word(host_word),
    .host_entry(host_entry),
    .host_wdata(host_wdata),
    .host_rdata(host_rdata),
    .req_valid(req_valid),
    .req(req),
    .req_ready(req_ready),
    .next(next),
    .skip_evt(skip_evt)
  );

  // start from reset with the bank copies matching the banks
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (tl_ns < ns_t'(1 << (T_W - 1)));
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!started) begin
      for (int i = 0; i < ENTRIES; i++) begin
        assume (offset_copy[0][i] == u_engine.u_bank.g_bank[0].u_offset.g_flops.mem[i]);
        assume (offset_copy[1][i] == u_engine.u_bank.g_bank[1].u_offset.g_flops.mem[i]);
        assume (stream_copy[0][i] == u_engine.u_bank.g_bank[0].u_stream.g_flops.mem[i]);
        assume (stream_copy[1][i] == u_engine.u_bank.g_bank[1].u_stream.g_flops.mem[i]);
      end
    end
  end
`endif

  // commits as the host sends them: outside the lookahead, parameters in range, entries sorted.
  // offsets above the cycle are kept small so that the sums stay in second zero
  always_comb begin
    if (rst_n && commit_valid) begin
      assume (ns_t'(change_ns) >= limit_ns);
      assume (ns_t'(change_ns) <= ns_t'(base_ns) + ns_t'(BOUNDARIES - 1) * ns_t'(cycle_choice));
      assume (32'(cycle_choice) >= stg_regmap_pkg::CYCLE_NS_MIN);
      assume (32'(count_choice) <= ENTRIES);
      for (int i = 0; i < ENTRIES; i++) begin
        if (COUNT_W'(i) < count_choice) begin
          assume (offset_copy[admin_slot][i] < 32'(OFFSET_LIMIT));
        end
        if (i > 0 && COUNT_W'(i) < count_choice) begin
          assume (offset_copy[admin_slot][i-1] <= offset_copy[admin_slot][i]);
        end
      end
    end
  end

`ifdef REACH
  // The cover and pair tasks fix one stimulus in which two commits and the swap between them fit
  // in 24 steps. It only adds assumptions, so every cover trace is also a trace of the proof tasks.
  // The start time is fixed too, because with a free start each step past 13 took minutes.
  always_comb begin
    assume (time_init == 20'd1000);
    assume (advance == 12'd700);
    for (int i = 0; i < ENTRIES; i++) begin
      assume (offset_copy[0][i] == 32'(100 * i));
      assume (offset_copy[1][i] == 32'(100 * i));
    end
    if (started) begin
      assume (rst_n);
      assume (req_ready);
      assume (!host_choice);
    end
    if (commit_valid) begin
      assume (count_choice == COUNT_W'(ENTRIES));
      assume (cycle_choice == 13'd8191);
      assume (ns_t'(change_ns) == limit_ns);
      assume (base_ns == 22'(change_ns));
    end
  end
`endif

  // reference walk: the calendar in force, and the one armed with its swap instant
  logic               walk_running;
  logic               walk_slot;
  ns_t                walk_start;
  logic [INDEX_W-1:0] walk_index;
  logic [12:0]        walk_cycle;
  logic [COUNT_W-1:0] walk_count;
  logic               walk_new;
  logic               armed_slot;
  ns_t                armed_swap;
  ns_t                armed_change;
  logic [12:0]        armed_cycle;
  logic [COUNT_W-1:0] armed_count;
  ns_t                last_swap;

  logic               old_has;
  ns_t                old_sched;
  logic               swap;
  logic               view_running;
  logic               view_slot;
  ns_t                view_start;
  logic [INDEX_W-1:0] view_index;
  logic [12:0]        view_cycle;
  logic [COUNT_W-1:0] view_count;
  logic [COUNT_W-1:0] view_used;
  logic               view_has;
  ns_t                expect_sched;
  logic [STREAM_W-1:0] expect_stream;
  logic               transfer;

  assign old_has = walk_running && used_entries(walk_slot, walk_cycle, walk_count) != '0;
  assign old_sched = walk_start + ns_t'(offset_copy[walk_slot][walk_index]);
  assign swap = armed && (!old_has || old_sched >= armed_swap);

  always_comb begin
    if (swap) begin
      view_running = 1'b1;
      view_slot = armed_slot;
      view_start = armed_swap;
      view_index = '0;
      view_cycle = armed_cycle;
      view_count = armed_count;
    end else begin
      view_running = walk_running;
      view_slot = walk_slot;
      view_start = walk_start;
      view_index = walk_index;
      view_cycle = walk_cycle;
      view_count = walk_count;
    end
  end

  assign view_used = used_entries(view_slot, view_cycle, view_count);
  assign view_has = view_running && view_used != '0;
  assign expect_sched = view_start + ns_t'(offset_copy[view_slot][view_index]);
  assign expect_stream = stream_copy[view_slot][view_index];
  assign transfer = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_running <= 1'b0;
      walk_slot <= 1'b0;
      walk_start <= '0;
      walk_index <= '0;
      walk_cycle <= '0;
      walk_count <= '0;
      walk_new <= 1'b0;
      armed <= 1'b0;
      armed_slot <= 1'b0;
      armed_swap <= '0;
      armed_change <= '0;
      armed_cycle <= '0;
      armed_count <= '0;
      last_swap <= '0;
    end else begin
      walk_running <= view_running;
      walk_slot <= view_slot;
      walk_start <= view_start;
      walk_index <= view_index;
      walk_cycle <= view_cycle;
      walk_count <= view_count;
      if (swap) begin
        armed <= 1'b0;
        walk_new <= 1'b1;
        last_swap <= armed_swap;
      end
      if (transfer) begin
        walk_new <= 1'b0;
        if (COUNT_W'(view_index) + 1'b1 == view_used) begin
          walk_index <= '0;
          walk_start <= view_start + ns_t'(view_cycle);
        end else begin
          walk_index <= view_index + 1'b1;
        end
      end
      if (commit_valid) begin
        armed <= 1'b1;
        armed_slot <= admin_slot;
        armed_change <= ns_t'(change_ns);
        armed_swap <= first_boundary(ns_t'(change_ns), ns_t'(base_ns), ns_t'(cycle_choice));
        armed_cycle <= cycle_choice;
        armed_count <= count_choice;
      end
    end
  end

  // bounded progress: a due request with the stage ready appears within PATIENCE cycles. while
  // the swap instant is being found, entries at or after the change time are not due
  logic [4:0] starved;
  logic       due;

  assign due = view_has && expect_sched < limit_ns && !(phase == 2'd1 && expect_sched >= armed_change);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starved <= '0;
    end else if (due && req_ready && !transfer) begin
      starved <= starved + 5'(starved != '1);
    end else begin
      starved <= '0;
    end
  end

  logic first_of_new;
  logic old_taken;

  assign first_of_new = transfer && (swap || walk_new);

  // an old request was taken while a new calendar was armed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_taken <= 1'b0;
    end else if (commit_valid) begin
      old_taken <= 1'b0;
    end else if (transfer && armed && !swap) begin
      old_taken <= 1'b1;
    end
  end

  // proof properties
  always_comb begin
    if (rst_n && started) begin
      request_expected : assert (!transfer || view_has);
      request_in_order : assert (!transfer
          || (req.sched == as_time(expect_sched) && req.stream == expect_stream));
      old_before_swap : assert (!(transfer && armed && !swap) || req.sched.ns < NS_W'(armed_swap));
      new_from_swap : assert (!first_of_new || req.sched.ns >= NS_W'(swap ? armed_swap : last_swap));
      swap_instant : assert (phase != 2'd2 || swap_time == as_time(armed_swap) || !armed);
      request_in_time : assert (32'(starved) <= PATIENCE);
    end
  end

  // reach of the bounded proof
  always_comb begin
    if (rst_n && started) begin
      first_calendar : cover (first_of_new);
      swap_between_calendars : cover (first_of_new && old_taken);
    end
  end

`ifndef FORMAL
  // base of the armed commit
  ns_t armed_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_base <= '0;
    end else if (commit_valid) begin
      armed_base <= ns_t'(base_ns);
    end
  end

  // the first boundary B + k CT (k >= 0) at or after C
  function automatic logic is_swap_instant(stg_time_t instant, ns_t change, ns_t origin,
                                           logic [12:0] period);
    longint at;
    longint since_origin;
    at = longint'(instant.ns);
    since_origin = at - longint'(origin);
    return instant.sec == '0 && since_origin >= 0 && since_origin % longint'(period) == 0
        && at >= longint'(change)
        && (since_origin == 0 || at - longint'(period) < longint'(change));
  endfunction

  swap_instant_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase == stg_cal_pkg::PHASE_ARMED
    |-> is_swap_instant(swap_time, armed_change, armed_base, armed_cycle));

  request_in_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer |-> view_has && req.sched == as_time(expect_sched) && req.stream == expect_stream);

  old_before_swap_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer && armed && !swap |-> req.sched.ns < NS_W'(armed_swap));

  new_from_swap_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_of_new |-> req.sched.ns >= NS_W'(swap ? armed_swap : last_swap));

  request_in_time_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (due && req_ready && !transfer) [* PATIENCE + 1] |-> 1'b0);
`endif

endmodule
