module stg_cal_engine
  import stg_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    localparam int unsigned INDEX_W = (CFG.entries > 1) ? $clog2(CFG.entries) : 1,
    localparam int unsigned COUNT_W = $clog2(CFG.entries + 1)
) (
    input logic      clk,
    input logic      rst_n,
    input stg_time_t tl,
    input stg_time_t limit_next,
    input stg_step_t step,
    input logic      rewind_done,

    // commit
    input  stg_commit_t               commit,
    output logic                      commit_done,
    input  stg_time_t                 admin_base,
    input  logic        [   NS_W-1:0] admin_cycle,
    input  logic        [COUNT_W-1:0] admin_count,

    // status
    output logic                    running,
    output logic                    oper_bank,
    output logic      [        1:0] phase,
    output stg_time_t               oper_base,
    output logic      [   NS_W-1:0] oper_cycle,
    output logic      [COUNT_W-1:0] oper_count,
    output stg_time_t               swap_time,

    // host access to the administrative bank
    input  logic               host_valid,
    input  logic               host_write,
    input  logic               host_word,
    input  logic [INDEX_W-1:0] host_entry,
    input  logic [       31:0] host_wdata,
    output logic [       31:0] host_rdata,

    // requests
    output logic        req_valid,
    output stg_tt_req_t req,
    input  logic        req_ready,
    output stg_next_t   next,
    output logic        skip_evt
);

  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_ANCHOR = 2'd1;
  localparam logic [1:0] PHASE_ARMED = 2'd2;
  localparam logic [1:0] PHASE_LOCKED = 2'd3;

  localparam logic [1:0] OWNER_NONE = 2'd0;
  localparam logic [1:0] OWNER_COMMIT = 2'd1;
  localparam logic [1:0] OWNER_STEP = 2'd2;

  localparam logic [1:0] REANCHOR_IDLE = 2'd0;
  localparam logic [1:0] REANCHOR_WAIT = 2'd1;
  localparam logic [1:0] REANCHOR_RUN = 2'd2;
  localparam logic [1:0] REANCHOR_REWIND = 2'd3;

  localparam int unsigned NS_LOW_W = NS_W / 2;
  localparam int unsigned NS_HIGH_W = NS_W - NS_LOW_W;
  localparam int unsigned SEC_LOW_W = SEC_W / 2;
  localparam int unsigned SEC_HIGH_W = SEC_W - SEC_LOW_W;
  localparam logic [NS_W:0] MINUS_SEC = -{1'b0, NS_PER_SEC};

  // A time plus a delta below one second, over two stages so that the second has no carry chain.
  // time_sum adds the low halves of start + delta and of start + delta - 10^9, the high halves for
  // every carry the low halves can give, and each half of the seconds plus one. time_pick selects
  // by the carries, and takes the second sum when it is not negative. The adds are kept out of
  // time_pick because synthesis merged them with the select into one slow carry chain.
  typedef struct packed {
    logic [SEC_HIGH_W-1:0]     sec_high;
    logic [SEC_LOW_W-1:0]      sec_low;
    logic [SEC_HIGH_W-1:0]     sec_high_inc;
    logic [SEC_LOW_W-1:0]      sec_low_inc;
    logic                      sec_low_full;
    logic [1:0][NS_HIGH_W-1:0] ns_high;
    logic [2:0][NS_HIGH_W:0]   wrap_high;
    logic [NS_LOW_W:0]         ns_low;
    logic [NS_LOW_W+1:0]       wrap_low;
  } time_sum_t;

  function automatic time_sum_t time_sum(stg_time_t start, logic [NS_W-1:0] delta);
    time_sum_t               sum;
    logic      [NS_HIGH_W:0] high;
    high = {1'b0, start.ns[NS_W-1:NS_LOW_W]} + {1'b0, delta[NS_W-1:NS_LOW_W]};
    sum.sec_high = start.sec[SEC_W-1:SEC_LOW_W];
    sum.sec_low = start.sec[SEC_LOW_W-1:0];
    sum.sec_high_inc = start.sec[SEC_W-1:SEC_LOW_W] + 1'b1;
    sum.sec_low_inc = start.sec[SEC_LOW_W-1:0] + 1'b1;
    sum.sec_low_full = &start.sec[SEC_LOW_W-1:0];
    for (int carry = 0; carry < 2; carry++) begin
      sum.ns_high[carry] = high[NS_HIGH_W-1:0] + NS_HIGH_W'(carry);
    end
    for (int carry = 0; carry < 3; carry++) begin
      sum.wrap_high[carry] = high + MINUS_SEC[NS_W:NS_LOW_W] + (NS_HIGH_W + 1)'(carry);
    end
    sum.ns_low = {1'b0, start.ns[NS_LOW_W-1:0]} + {1'b0, delta[NS_LOW_W-1:0]};
    sum.wrap_low = {2'b0, start.ns[NS_LOW_W-1:0]} + {2'b0, delta[NS_LOW_W-1:0]}
                 + {2'b0, MINUS_SEC[NS_LOW_W-1:0]};
    return sum;
  endfunction

  function automatic stg_time_t time_pick(time_sum_t sum);
    logic      [NS_HIGH_W-1:0] ns_high;
    logic      [  NS_HIGH_W:0] wrap_high;
    stg_time_t                 t;
    ns_high = sum.ns_high[sum.ns_low[NS_LOW_W]];
    wrap_high = sum.wrap_low[NS_LOW_W+1] ? sum.wrap_high[2] : sum.wrap_high[sum.wrap_low[NS_LOW_W]];
    if (wrap_high[NS_HIGH_W]) begin
      t.sec = {sum.sec_high, sum.sec_low};
      t.ns  = {ns_high, sum.ns_low[NS_LOW_W-1:0]};
    end else begin
      t.sec = {sum.sec_low_full ? sum.sec_high_inc : sum.sec_high, sum.sec_low_inc};
      t.ns  = {wrap_high[NS_HIGH_W-1:0], sum.wrap_low[NS_LOW_W-1:0]};
    end
    return t;
  endfunction

  // Order of two times, compared in four parts side by side. Where it is registered, the parts
  // are kept and joined after the register, so no compare is longer than half a field.
  typedef struct packed {
    logic sec_high_lt;
    logic sec_high_eq;
    logic sec_low_lt;
    logic sec_low_eq;
    logic ns_high_lt;
    logic ns_high_eq;
    logic ns_low_lt;
  } order_t;

  function automatic order_t order(stg_time_t a, stg_time_t b);
    order_t o;
    o.sec_high_lt = (a.sec[SEC_W-1:SEC_LOW_W] < b.sec[SEC_W-1:SEC_LOW_W]);
    o.sec_high_eq = (a.sec[SEC_W-1:SEC_LOW_W] == b.sec[SEC_W-1:SEC_LOW_W]);
    o.sec_low_lt  = (a.sec[SEC_LOW_W-1:0] < b.sec[SEC_LOW_W-1:0]);
    o.sec_low_eq  = (a.sec[SEC_LOW_W-1:0] == b.sec[SEC_LOW_W-1:0]);
    o.ns_high_lt  = (a.ns[NS_W-1:NS_LOW_W] < b.ns[NS_W-1:NS_LOW_W]);
    o.ns_high_eq  = (a.ns[NS_W-1:NS_LOW_W] == b.ns[NS_W-1:NS_LOW_W]);
    o.ns_low_lt   = (a.ns[NS_LOW_W-1:0] < b.ns[NS_LOW_W-1:0]);
    return o;
  endfunction

  function automatic logic earlier(order_t o);
    return o.sec_high_lt
        || (o.sec_high_eq && (o.sec_low_lt
        || (o.sec_low_eq && (o.ns_high_lt || (o.ns_high_eq && o.ns_low_lt)))));
  endfunction

  // swap control
  stg_time_t                                   change;
  stg_time_t                                   block_time;
  logic                                        block_fresh;
  logic                                        blocked;
  stg_time_t                                   pend_base;
  logic        [       NS_W-1:0]               pend_cycle;
  logic        [    COUNT_W-1:0]               pend_count;
  logic                                        anchor_busy;
  logic                                        anchor_done;
  stg_time_t                                   anchor_result;
  logic                                        anchor_start;
  stg_time_t                                   anchor_point;
  stg_time_t                                   anchor_base;
  logic        [       NS_W-1:0]               anchor_cycle;
  logic        [            1:0]               anchor_owner;
  logic                                        commit_anchor_go;
  logic                                        switch_now;

  // calendar being walked
  stg_time_t                                   run_base;
  logic        [       NS_W-1:0]               run_cycle;
  logic        [    COUNT_W-1:0]               run_count;

  // calendar retired by the last swap, kept until commit done
  logic                                        prev_running;
  stg_time_t                                   prev_base;
  logic        [       NS_W-1:0]               prev_cycle;
  logic        [    COUNT_W-1:0]               prev_count;
  logic        [    INDEX_W-1:0]               prev_last_index;

  // operational registers as the host reads them
  logic                                        reveal_wait;
  stg_time_t                                   reveal_sched;
  logic                                        reveal_reached;
  logic                                        reveal_held;

  // re-anchor after a time step
  logic        [            1:0]               reanchor;
  logic                                        step_seen;
  logic                                        rewind_end;
  logic                                        rewind_seen;
  logic                                        bound_live;
  logic                                        point_ok;
  logic                                        point_settled;
  order_t                                      point_order;
  stg_time_t                                   point;
  logic                                        hold;
  logic                                        step_anchor_go;
  logic                                        step_switch;
  logic                                        step_skip_anchor;
  logic                                        reanchor_done;
  logic                                        walk_restarted;

  // walk state
  logic        [    INDEX_W-1:0]               index;
  logic        [    INDEX_W-1:0]               last_index;
  stg_time_t                                   cycle_start;
  time_sum_t                                   next_start_sum;
  stg_time_t                                   next_start;
  logic        [            1:0]               next_start_age;
  stg_time_t                                   last_sched;
  logic                                        last_moved;
  order_t                                      last_order;
  logic        [    EPOCH_W-1:0]               epoch;

  // pipeline: ram output, operand, sum, normalized time, head
  logic                                        read_valid;
  stg_time_t                                   read_start;
  logic                                        op_valid;
  stg_time_t                                   op_start;
  logic        [       NS_W-1:0]               op_delta;
  logic        [   STREAM_W-1:0]               op_stream;
  logic                                        op_skip;
  logic                                        sum_valid;
  time_sum_t                                   sum;
  logic        [   STREAM_W-1:0]               sum_stream;
  logic                                        sum_skip;
  logic                                        norm_valid;
  stg_time_t                                   norm_sched;
  logic        [   STREAM_W-1:0]               norm_stream;
  logic                                        norm_skip;
  logic                                        head_valid;
  stg_time_t                                   head_sched;
  logic        [   STREAM_W-1:0]               head_stream;
  logic                                        head_skip;

  // head flags, formed a cycle ahead for both a new head and a waiting one
  logic                                        head_moved;
  order_t                                      due_moved;
  order_t                                      due_stayed;
  order_t                                      block_moved;
  order_t                                      block_stayed;
  logic                                        head_due;
  logic                                        head_before_block;
  logic                                        head_held;
  logic                                        emit;
  logic                                        skip_take;
  logic                                        advance;
  logic                                        wrap;
  logic                                        issue;

  // request fifo
  logic                                        fifo_in_ready;
  stg_tt_req_t                                 push_req;
  logic        [REQ_COUNT_W-1:0]               fifo_count;

  // banks
  logic        [            1:0]               offset_en;
  logic        [            1:0]               offset_we;
  logic        [            1:0]               stream_en;
  logic        [            1:0]               stream_we;
  logic        [            1:0][ INDEX_W-1:0] bank_addr;
  logic        [            1:0][    NS_W-1:0] offset_rdata;
  logic        [            1:0][STREAM_W-1:0] stream_rdata;
  logic                                        host_bank_q;
  logic                                        host_word_q;

  // The head flags are compared against the limit and block time of the next cycle. A new head
  // and a waiting one each have their own register, because synthesis turned a select between
  // the two compares into one compare behind an operand select on the advance path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_moved <= 1'b0;
      due_moved <= '0;
      due_stayed <= '0;
      block_moved <= '0;
      block_stayed <= '0;
    end else begin
      head_moved <= advance;
      due_moved <= order(norm_sched, limit_next);
      due_stayed <= order(head_sched, limit_next);
      block_moved <= order(norm_sched, block_time);
      block_stayed <= order(head_sched, block_time);
    end
  end

  // head decisions
  assign head_due = earlier(head_moved ? due_moved : due_stayed);
  assign head_before_block = earlier(head_moved ? block_moved : block_stayed);

  // The block time is the change time while anchoring and the swap instant once armed. For the
  // cycle after it is loaded the head flag is stale, so the head waits.
  assign blocked = (phase == PHASE_ANCHOR) || (phase == PHASE_ARMED);
  assign head_held = blocked && (block_fresh || !head_before_block);
  assign hold = (reanchor != REANCHOR_IDLE) || step.valid;
  assign emit = head_valid && !head_skip && head_due && !head_held && fifo_in_ready && !hold;
  assign skip_take = head_valid && head_skip && head_due && !head_held && !hold;
  assign advance = !head_valid || emit || skip_take;

  // the old walk ends at its first entry at or after the swap instant
  assign switch_now = (phase == PHASE_ARMED) && !hold
                   && (!running || run_count == '0
                       || (head_valid && !block_fresh && !head_before_block));

  assign wrap = (index == last_index);
  assign issue = running && run_count != '0 && !switch_now && advance && !hold
              && (!wrap || next_start_age == 2'd2);

  // one anchor unit for commits and steps, a step waits behind a commit
  assign commit_anchor_go = (phase == PHASE_ANCHOR) && (anchor_owner == OWNER_NONE);
  assign step_switch = (phase == PHASE_ARMED) && !earlier(point_order);
  assign step_skip_anchor = !step_switch && (!running || run_count == '0);
  assign step_anchor_go = (reanchor == REANCHOR_WAIT) && point_settled && !block_fresh
                       && !step.valid && (phase != PHASE_ANCHOR) && (anchor_owner == OWNER_NONE);
  assign anchor_start = commit_anchor_go || (step_anchor_go && !step_skip_anchor);

  always_comb begin
    if (commit_anchor_go) begin
      anchor_point = change;
      anchor_base  = pend_base;
      anchor_cycle = pend_cycle;
    end else if (step_switch) begin
      anchor_point = point;
      anchor_base  = swap_time;
      anchor_cycle = pend_cycle;
    end else begin
      anchor_point = point;
      anchor_base  = run_base;
      anchor_cycle = run_cycle;
    end
  end

  // bank ports: the engine owns the operational bank, the host the other one
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic engine_side;
    assign engine_side  = (oper_bank == 1'(b));
    assign offset_en[b] = engine_side ? issue : host_valid && (!host_write || !host_word);
    assign offset_we[b] = !engine_side && host_write;
    assign stream_en[b] = engine_side ? issue : host_valid && (!host_write || host_word);
    assign stream_we[b] = !engine_side && host_write;
    assign bank_addr[b] = engine_side ? index : host_entry;

    stg_ram_sp #(
        .WIDTH(NS_W),
        .DEPTH(CFG.entries)
    ) u_offset (
        .clk  (clk),
        .en   (offset_en[b]),
        .we   (offset_we[b]),
        .addr (bank_addr[b]),
        .wdata(host_wdata),
        .rdata(offset_rdata[b])
    );

    stg_ram_sp #(
        .WIDTH(STREAM_W),
        .DEPTH(CFG.entries)
    ) u_stream (
        .clk  (clk),
        .en   (stream_en[b]),
        .we   (stream_we[b]),
        .addr (bank_addr[b]),
        .wdata(host_wdata[STREAM_W-1:0]),
        .rdata(stream_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_bank_q <= 1'b0;
      host_word_q <= 1'b0;
    end else if (host_valid) begin
      host_bank_q <= !oper_bank;
      host_word_q <= host_word;
    end
  end

  assign host_rdata = host_word_q ? 32'(stream_rdata[host_bank_q]) : offset_rdata[host_bank_q];

  // anchor unit
  stg_cal_anchor u_anchor (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (anchor_start),
      .point   (anchor_point),
      .base    (anchor_base),
      .cycle_ns(anchor_cycle),
      .busy    (anchor_busy),
      .done    (anchor_done),
      .result  (anchor_result)
  );

  // commit, swap, restore and re-anchor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      change <= '0;
      block_time <= '0;
      block_fresh <= 1'b0;
      swap_time <= '0;
      pend_base <= '0;
      pend_cycle <= '0;
      pend_count <= '0;
      running <= 1'b0;
      oper_bank <= 1'b0;
      run_base <= '0;
      run_cycle <= '0;
      run_count <= '0;
      last_index <= '0;
      prev_running <= 1'b0;
      prev_base <= '0;
      prev_cycle <= '0;
      prev_count <= '0;
      prev_last_index <= '0;
      anchor_owner <= OWNER_NONE;
      reanchor <= REANCHOR_IDLE;
      rewind_seen <= 1'b0;
      reveal_wait <= 1'b0;
      reveal_sched <= '0;
      point_ok <= 1'b0;
      point_settled <= 1'b0;
      point_order <= '0;
      point <= '0;
      commit_done <= 1'b0;
    end else begin
      commit_done <= 1'b0;
      block_fresh <= 1'b0;

      // anchor ownership
      if (anchor_start) begin
        anchor_owner <= commit_anchor_go ? OWNER_COMMIT : OWNER_STEP;
      end else if (anchor_done) begin
        anchor_owner <= OWNER_NONE;
      end

      case (phase)
        PHASE_IDLE: begin
          if (commit.valid) begin
            change <= commit.change;
            block_time <= commit.change;
            block_fresh <= 1'b1;
            pend_base <= admin_base;
            pend_cycle <= admin_cycle;
            pend_count <= admin_count;
            phase <= PHASE_ANCHOR;
          end
        end

        PHASE_ANCHOR: begin
          if (anchor_done && anchor_owner == OWNER_COMMIT) begin
            swap_time <= anchor_result;
            block_time <= anchor_result;
            block_fresh <= 1'b1;
            phase <= PHASE_ARMED;
          end
        end

        PHASE_LOCKED: begin
          if (earlier(order(swap_time, tl)) && walk_restarted) begin
            commit_done <= 1'b1;
            phase <= PHASE_IDLE;
          end
        end

        default: ;
      endcase

      // C_OPER_* keep the old calendar until the lookahead reaches the entry that ended its walk
      if (step.valid || reveal_reached) begin
        reveal_wait <= 1'b0;
      end

      // swap, at the old walk's end or at a re-anchor past the swap instant
      if (switch_now || (step_anchor_go && step_switch)) begin
        reveal_wait <= switch_now && running && run_count != '0;
        reveal_sched <= head_sched;
        prev_running <= running;
        prev_base <= run_base;
        prev_cycle <= run_cycle;
        prev_count <= run_count;
        prev_last_index <= last_index;
        running <= 1'b1;
        oper_bank <= !oper_bank;
        run_base <= pend_base;
        run_cycle <= pend_cycle;
        run_count <= pend_count;
        last_index <= INDEX_W'(pend_count - 1'b1);
        phase <= PHASE_LOCKED;
      end

      // a step before the swap instant has passed brings the old calendar back
      if (step.valid && phase == PHASE_LOCKED) begin
        running <= prev_running;
        oper_bank <= !oper_bank;
        run_base <= prev_base;
        run_cycle <= prev_cycle;
        run_count <= prev_count;
        last_index <= prev_last_index;
        phase <= PHASE_ARMED;
      end

      // re-anchor point: tl + lookahead in the word in which the rewind ends
      rewind_seen <= rewind_end;
      if (step.valid) begin
        point_ok <= 1'b0;
      end else if (rewind_seen) begin
        point <= limit_next;
        point_ok <= 1'b1;
      end

      // The swap test of the point is registered, so it is used from the cycle after the point.
      point_settled <= point_ok && !step.valid && !rewind_seen;
      point_order   <= order(point, swap_time);

      // A step restarts the sequence from any state. The result of an anchor run it interrupts is
      // dropped, and the unit stays owned until that run ends.
      if (step.valid) begin
        reanchor <= REANCHOR_REWIND;
      end else begin
        case (reanchor)
          REANCHOR_REWIND: begin
            if (rewind_end) begin
              reanchor <= REANCHOR_WAIT;
            end
          end

          REANCHOR_WAIT: begin
            if (step_anchor_go) begin
              reanchor <= step_skip_anchor ? REANCHOR_IDLE : REANCHOR_RUN;
            end
          end

          REANCHOR_RUN: begin
            if (anchor_done && anchor_owner == OWNER_STEP) begin
              reanchor <= REANCHOR_IDLE;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // a rewind end in the word of a new step belongs to the sequence that step restarts
  assign rewind_end = rewind_done && (reanchor == REANCHOR_REWIND) && !step.valid;

  assign reanchor_done = (reanchor == REANCHOR_RUN) && anchor_done && (anchor_owner == OWNER_STEP)
                      && !step.valid;

  // A swap made at a re-anchor is done when the walk restarts, not while the anchor unit runs.
  assign walk_restarted = !step.valid && ((reanchor == REANCHOR_IDLE) || reanchor_done);

  // walk position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
      cycle_start <= '0;
      next_start_age <= '0;
    end else if (switch_now) begin
      index <= '0;
      cycle_start <= swap_time;
      next_start_age <= '0;
    end else if (reanchor_done) begin
      index <= '0;
      cycle_start <= anchor_result;
      next_start_age <= '0;
    end else begin
      if (issue) begin
        if (wrap) begin
          index <= '0;
          cycle_start <= next_start;
          next_start_age <= '0;
        end else begin
          index <= index + 1'b1;
        end
      end
      if (next_start_age != 2'd2 && !(issue && wrap)) begin
        next_start_age <= next_start_age + 1'b1;
      end
    end
  end

  // next cycle start, two stages behind cycle_start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_start_sum <= '0;
      next_start <= '0;
    end else begin
      next_start_sum <= time_sum(cycle_start, run_cycle);
      next_start <= time_pick(next_start_sum);
    end
  end

  // entry pipeline, held as a whole while the head waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_start <= '0;
      op_valid <= 1'b0;
      op_start <= '0;
      op_delta <= '0;
      op_stream <= '0;
      op_skip <= 1'b0;
      sum_valid <= 1'b0;
      sum <= '0;
      sum_stream <= '0;
      sum_skip <= 1'b0;
      norm_valid <= 1'b0;
      norm_sched <= '0;
      norm_stream <= '0;
      norm_skip <= 1'b0;
      head_valid <= 1'b0;
      head_sched <= '0;
      head_stream <= '0;
      head_skip <= 1'b0;
    end else if (switch_now || step.valid) begin
      read_valid <= 1'b0;
      op_valid   <= 1'b0;
      sum_valid  <= 1'b0;
      norm_valid <= 1'b0;
      head_valid <= 1'b0;
    end else if (advance) begin
      read_valid <= issue;
      read_start <= cycle_start;

      // skipped entries travel with the next cycle start as their time
      op_valid <= read_valid;
      op_start <= read_start;
      op_stream <= stream_rdata[oper_bank];
      op_skip <= (offset_rdata[oper_bank] >= run_cycle);
      op_delta <= (offset_rdata[oper_bank] >= run_cycle) ? run_cycle : offset_rdata[oper_bank];

      sum_valid <= op_valid;
      sum <= time_sum(op_start, op_delta);
      sum_stream <= op_stream;
      sum_skip <= op_skip;

      norm_valid <= sum_valid;
      norm_sched <= time_pick(sum);
      norm_stream <= sum_stream;
      norm_skip <= sum_skip;

      head_valid <= norm_valid;
      head_sched <= norm_sched;
      head_stream <= norm_stream;
      head_skip <= norm_skip;
    end
  end

  // lower bound for the next request, one cycle behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sched <= '0;
      last_moved <= 1'b0;
      last_order <= '0;
      epoch <= '0;
      skip_evt <= 1'b0;
    end else begin
      skip_evt   <= skip_take;
      last_moved <= switch_now || reanchor_done || emit || skip_take;
      last_order <= order(last_sched, block_time);
      if (switch_now) begin
        last_sched <= swap_time;
      end else if (reanchor_done) begin
        last_sched <= anchor_result;
      end else if (emit || skip_take) begin
        last_sched <= head_sched;
      end
      if (step.valid) begin
        epoch <= step.epoch;
      end
    end
  end

  stg_next_t bound;
  stg_time_t bound_candidate;
  logic      candidate_before_block;
  logic      bound_known;

  // The bound is decided on registered flags. For the cycle after the block time or last_sched is
  // loaded the flag is stale and the bound keeps its value, which is at or below the new bound. The
  // exception is a commit with the head past the change time, where the bound stays at the head a
  // cycle longer. Nothing at or after the change time is emitted before the anchor unit finishes.
  assign bound_known = !block_fresh && (head_valid || !last_moved);

  always_comb begin
    bound_candidate = head_valid ? head_sched : last_sched;
    candidate_before_block = head_valid ? head_before_block : earlier(last_order);
  end

  assign bound_live = (running && run_count != '0) || phase != PHASE_IDLE;

  // While held, the bound is tl + lookahead of two words back until the point is known, and
  // the point after. limit_next still holds the old time line in the word of the step, so tl
  // itself stands in for that word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound <= '0;
    end else if (hold) begin
      bound.valid <= bound_live;
      if (step.valid) begin
        bound.sched <= tl;
      end else if (point_ok) begin
        bound.sched <= point;
      end else begin
        bound.sched <= limit_next;
      end
    end else if (bound_known) begin
      if (running && run_count != '0 && !(blocked && !candidate_before_block)) begin
        bound.valid <= 1'b1;
        bound.sched <= bound_candidate;
      end else begin
        bound.valid <= blocked;
        bound.sched <= block_time;
      end
    end
  end

  // request fifo, emptied by a step. The flush is held a second cycle because the fifo's stall
  // check samples its disable term late and would flag a one-cycle flush of a stalled head.
  logic fifo_flush;
  assign fifo_flush = step.valid || step_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_seen <= 1'b0;
    end else begin
      step_seen <= step.valid;
    end
  end

  assign push_req.stream = head_stream;
  assign push_req.sched  = head_sched;
  assign push_req.epoch  = epoch;

  stg_fifo #(
      .T(stg_tt_req_t),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (emit),
      .in_ready (fifo_in_ready),
      .in_data  (push_req),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req),
      .count    (fifo_count)
  );

  // the fifo head is stale in the word of a step, and tl is a lower bound of any later request
  always_comb begin
    if (step.valid) begin
      next.valid = bound_live;
      next.sched = tl;
    end else if (req_valid) begin
      next.valid = 1'b1;
      next.sched = req.sched;
    end else begin
      next = bound;
    end
  end

  // host view
  assign reveal_reached = reveal_wait && earlier(order(reveal_sched, limit_next));

  // the old calendar also stays in view from a swap at a re-anchor until the walk restarts
  assign reveal_held = (reveal_wait && !reveal_reached)
                    || (phase == PHASE_LOCKED && reanchor == REANCHOR_RUN);
  assign oper_base = reveal_held ? prev_base : run_base;
  assign oper_cycle = reveal_held ? prev_cycle : run_cycle;
  assign oper_count = reveal_held ? prev_count : run_count;

  logic unused_inputs;
  assign unused_inputs = ^{anchor_busy, fifo_count};

`ifndef SYNTHESIS
  // lookahead limit of the current cycle, which the head flags stand for
  stg_time_t limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit <= '0;
    end else begin
      limit <= limit_next;
    end
  end

  // operational view of the last cycle, and whether that cycle waited for a re-anchor
  logic                    view_held;
  stg_time_t               view_base;
  logic      [   NS_W-1:0] view_cycle;
  logic      [COUNT_W-1:0] view_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_held  <= 1'b0;
      view_base  <= '0;
      view_cycle <= '0;
      view_count <= '0;
    end else begin
      view_held  <= (reanchor != REANCHOR_IDLE) && !step.valid;
      view_base  <= oper_base;
      view_cycle <= oper_cycle;
      view_count <= oper_count;
    end
  end

  stg_time_t last_pushed;
  logic      pushed_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pushed <= '0;
      pushed_any  <= 1'b0;
    end else if (step.valid) begin
      pushed_any <= 1'b0;
    end else if (emit) begin
      last_pushed <= head_sched;
      pushed_any  <= 1'b1;
    end
  end

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> fifo_in_ready)
  else $error("stg_cal_engine: push into a full request fifo");

  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready && !fifo_flush |=> req_valid && $stable(
      req
  ))
  else $error("stg_cal_engine: request changed before it was taken");

  sched_non_decreasing :
  assert property (@(posedge clk) disable iff (!rst_n) emit && pushed_any |-> !time_lt(
      head_sched, last_pushed
  ))
  else $error("stg_cal_engine: scheduled time went backwards");

  old_before_change :
  assert property (@(posedge clk) disable iff (!rst_n) emit && phase == PHASE_ANCHOR |-> time_lt(
      head_sched, change
  ))
  else $error("stg_cal_engine: old entry at or after the change time while anchoring");

  old_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n) emit && phase == PHASE_ARMED |-> time_lt(
      head_sched, swap_time
  ))
  else $error("stg_cal_engine: old entry at or after the swap instant");

  new_not_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n) emit && phase == PHASE_LOCKED |-> !time_lt(
      head_sched, swap_time
  ))
  else $error("stg_cal_engine: new entry before the swap instant");

  emit_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> time_lt(head_sched, limit))
  else $error("stg_cal_engine: entry emitted outside the lookahead");

  due_flag_exact :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_due == time_lt(
      head_sched, limit
  ))
  else $error("stg_cal_engine: head due flag differs from its compare");

  block_flag_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !block_fresh |-> head_before_block == time_lt(
      head_sched, block_time
  ))
  else $error("stg_cal_engine: head block flag differs from its compare");

  head_waits_while_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_fresh |-> !emit && !skip_take && !(switch_now && head_valid))
  else $error("stg_cal_engine: head decided on a block flag formed before the block time");

  block_time_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phase != PHASE_ANCHOR || block_time == change)
    && (phase != PHASE_ARMED || block_time == swap_time))
  else $error("stg_cal_engine: block time differs from the change time or swap instant");

  swap_flag_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    point_settled && !block_fresh && phase == PHASE_ARMED
    |-> step_switch == !time_lt(
      point, swap_time
  ))
  else $error("stg_cal_engine: registered swap test of the point differs from its compare");

  commit_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> phase == PHASE_IDLE)
  else $error("stg_cal_engine: commit while a commit is in progress");

  commit_params_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit.valid |-> 32'(admin_count) <= CFG.entries
                  && admin_cycle >= NS_W'(stg_regmap_pkg::CYCLE_NS_MIN)
                  && admin_cycle <= NS_W'(stg_regmap_pkg::CYCLE_NS_MAX)
                  && admin_base.ns < NS_PER_SEC)
  else $error("stg_cal_engine: commit with parameters out of range");

  anchor_result_owned :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_done |-> anchor_owner != OWNER_NONE)
  else $error("stg_cal_engine: anchor result with no owner");

  commit_anchor_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    anchor_done && anchor_owner == OWNER_COMMIT |-> phase == PHASE_ANCHOR)
  else $error("stg_cal_engine: commit anchor result outside the anchor phase");

  rewind_end_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    rewind_done && !step.valid |-> reanchor == REANCHOR_REWIND)
  else $error("stg_cal_engine: rewind end with no step sequence waiting for it");

  nothing_before_point :
  assert property (@(posedge clk) disable iff (!rst_n) (emit || skip_take) && point_ok |-> !time_lt(
      head_sched, point
  ))
  else $error("stg_cal_engine: entry before the re-anchor point");

  bound_below_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold && !step.valid && next.valid && point_ok |-> !time_lt(
      point, next.sched
  ))
  else $error("stg_cal_engine: next bound after the re-anchor point while held");

  old_view_ends_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
    reveal_wait && phase == PHASE_LOCKED |-> !time_lt(
      reveal_sched, swap_time
  ))
  else $error("stg_cal_engine: operational registers held for an entry before the swap instant");

  done_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> reanchor == REANCHOR_IDLE)
  else $error("stg_cal_engine: commit done before the walk restarted");

  oper_view_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    view_held && reanchor != REANCHOR_IDLE
    |-> oper_base == view_base && oper_cycle == view_cycle && oper_count == view_count)
  else $error("stg_cal_engine: operational view changed while the walk waits to restart");

  nothing_out_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !emit && !skip_take && !issue)
  else $error("stg_cal_engine: activity during a re-anchor");

  host_off_operational_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_valid |-> !(offset_en[oper_bank] && offset_we[oper_bank])
                && !(stream_en[oper_bank] && stream_we[oper_bank]))
  else $error("stg_cal_engine: host access reached the operational bank");
`endif

endmodule
