module stg_cal_engine
  import stg_pkg::*;
#(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
  localparam int unsigned INDEX_W = (CFG.entries > 1) ? $clog2(CFG.entries) : 1,
  localparam int unsigned COUNT_W = $clog2(CFG.entries + 1)
) (
  input  logic                clk,
  input  logic                rst_n,
  input  stg_time_t           tl,
  input  stg_time_t           limit,
  input  stg_step_t           step,

  // commit
  input  stg_commit_t         commit,
  output logic                commit_done,
  input  stg_time_t           admin_base,
  input  logic [NS_W-1:0]     admin_cycle,
  input  logic [COUNT_W-1:0]  admin_count,

  // status
  output logic                running,
  output logic                oper_bank,
  output logic [1:0]          phase,
  output stg_time_t           oper_base,
  output logic [NS_W-1:0]     oper_cycle,
  output logic [COUNT_W-1:0]  oper_count,
  output stg_time_t           swap_time,

  // host access to the administrative bank
  input  logic                host_valid,
  input  logic                host_write,
  input  logic                host_word,
  input  logic [INDEX_W-1:0]  host_entry,
  input  logic [31:0]         host_wdata,
  output logic [31:0]         host_rdata,

  // requests
  output logic                req_valid,
  output stg_tt_req_t         req,
  input  logic                req_ready,
  output stg_next_t           next,
  output logic                skip_evt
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

  function automatic stg_time_t normalize(logic [NS_W:0] sum, logic [SEC_W-1:0] sec);
    stg_time_t t;
    if (sum >= {1'b0, NS_PER_SEC}) begin
      t.ns = NS_W'(sum - {1'b0, NS_PER_SEC});
      t.sec = sec + 1'b1;
    end else begin
      t.ns = sum[NS_W-1:0];
      t.sec = sec;
    end
    return t;
  endfunction

  // swap control
  stg_time_t change;
  stg_time_t pend_base;
  logic [NS_W-1:0] pend_cycle;
  logic [COUNT_W-1:0] pend_count;
  logic anchor_busy;
  logic anchor_done;
  stg_time_t anchor_result;
  logic anchor_start;
  stg_time_t anchor_point;
  stg_time_t anchor_base;
  logic [NS_W-1:0] anchor_cycle;
  logic [1:0] anchor_owner;
  logic commit_anchor_go;
  logic switch_now;

  // calendar retired by the last swap, kept until commit done
  logic prev_running;
  stg_time_t prev_base;
  logic [NS_W-1:0] prev_cycle;
  logic [COUNT_W-1:0] prev_count;
  logic [INDEX_W-1:0] prev_last_index;

  // re-anchor after a time step
  logic [1:0] reanchor;
  logic reanchor_again;
  logic [1:0] step_delay;
  logic point_ok;
  stg_time_t point;
  logic hold;
  logic step_anchor_go;
  logic step_switch;
  logic step_skip_anchor;

  // walk state
  logic [INDEX_W-1:0] index;
  logic [INDEX_W-1:0] last_index;
  stg_time_t cycle_start;
  logic [NS_W:0] next_start_sum;
  logic [SEC_W-1:0] next_start_sec;
  stg_time_t next_start;
  logic [1:0] next_start_age;
  stg_time_t last_sched;
  logic [EPOCH_W-1:0] epoch;

  // pipeline: ram output, operand, sum, head
  logic read_valid;
  stg_time_t read_start;
  logic op_valid;
  stg_time_t op_start;
  logic [NS_W-1:0] op_delta;
  logic [STREAM_W-1:0] op_stream;
  logic op_skip;
  logic sum_valid;
  logic [NS_W:0] sum_ns;
  logic [SEC_W-1:0] sum_sec;
  logic [STREAM_W-1:0] sum_stream;
  logic sum_skip;
  logic head_valid;
  stg_time_t head_sched;
  logic [STREAM_W-1:0] head_stream;
  logic head_skip;

  logic head_due;
  logic head_before_change;
  logic head_before_swap;
  logic head_held;
  logic emit;
  logic skip_take;
  logic advance;
  logic wrap;
  logic issue;

  // request fifo
  logic fifo_in_ready;
  stg_tt_req_t push_req;
  logic [REQ_COUNT_W-1:0] fifo_count;

  // banks
  logic [1:0] offset_en;
  logic [1:0] offset_we;
  logic [1:0] stream_en;
  logic [1:0] stream_we;
  logic [1:0][INDEX_W-1:0] bank_addr;
  logic [1:0][NS_W-1:0] offset_rdata;
  logic [1:0][STREAM_W-1:0] stream_rdata;
  logic host_bank_q;
  logic host_word_q;

  // head decisions
  assign head_due = time_lt(head_sched, limit);
  assign head_before_change = time_lt(head_sched, change);
  assign head_before_swap = time_lt(head_sched, swap_time);
  assign head_held = (phase == PHASE_ANCHOR && !head_before_change)
                  || (phase == PHASE_ARMED && !head_before_swap);
  assign hold = (reanchor != REANCHOR_IDLE) || step.valid;
  assign emit = head_valid && !head_skip && head_due && !head_held && fifo_in_ready && !hold;
  assign skip_take = head_valid && head_skip && head_due && !head_held && !hold;
  assign advance = !head_valid || emit || skip_take;

  // the old walk ends at its first entry at or after the swap instant
  assign switch_now = (phase == PHASE_ARMED) && !hold
                   && (!running || oper_count == '0 || (head_valid && !head_before_swap));

  assign wrap = (index == last_index);
  assign issue = running && oper_count != '0 && !switch_now && advance && !hold
              && (!wrap || next_start_age == 2'd2);

  // one anchor unit for commits and steps, a step waits behind a commit
  assign commit_anchor_go = (phase == PHASE_ANCHOR) && (anchor_owner == OWNER_NONE);
  assign step_switch = (phase == PHASE_ARMED) && !time_lt(point, swap_time);
  assign step_skip_anchor = !step_switch && (!running || oper_count == '0);
  assign step_anchor_go = (reanchor == REANCHOR_WAIT) && point_ok && !step.valid
                       && (phase != PHASE_ANCHOR) && (anchor_owner == OWNER_NONE);
  assign anchor_start = commit_anchor_go || (step_anchor_go && !step_skip_anchor);

  always_comb begin
    if (commit_anchor_go) begin
      anchor_point = change;
      anchor_base = pend_base;
      anchor_cycle = pend_cycle;
    end else if (step_switch) begin
      anchor_point = point;
      anchor_base = swap_time;
      anchor_cycle = pend_cycle;
    end else begin
      anchor_point = point;
      anchor_base = oper_base;
      anchor_cycle = oper_cycle;
    end
  end

  // bank ports: the engine owns the operational bank, the host the other one
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic engine_side;
    assign engine_side = (oper_bank == 1'(b));
    assign offset_en[b] = engine_side ? issue : host_valid && (!host_write || !host_word);
    assign offset_we[b] = !engine_side && host_write;
    assign stream_en[b] = engine_side ? issue : host_valid && (!host_write || host_word);
    assign stream_we[b] = !engine_side && host_write;
    assign bank_addr[b] = engine_side ? index : host_entry;

    stg_ram_sp #(
      .WIDTH(NS_W),
      .DEPTH(CFG.entries)
    ) u_offset (
      .clk(clk),
      .en(offset_en[b]),
      .we(offset_we[b]),
      .addr(bank_addr[b]),
      .wdata(host_wdata),
      .rdata(offset_rdata[b])
    );

    stg_ram_sp #(
      .WIDTH(STREAM_W),
      .DEPTH(CFG.entries)
    ) u_stream (
      .clk(clk),
      .en(stream_en[b]),
      .we(stream_we[b]),
      .addr(bank_addr[b]),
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
    .clk(clk),
    .rst_n(rst_n),
    .start(anchor_start),
    .point(anchor_point),
    .base(anchor_base),
    .cycle_ns(anchor_cycle),
    .busy(anchor_busy),
    .done(anchor_done),
    .result(anchor_result)
  );

  // commit, swap, restore and re-anchor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      change <= '0;
      swap_time <= '0;
      pend_base <= '0;
      pend_cycle <= '0;
      pend_count <= '0;
      running <= 1'b0;
      oper_bank <= 1'b0;
      oper_base <= '0;
      oper_cycle <= '0;
      oper_count <= '0;
      last_index <= '0;
      prev_running <= 1'b0;
      prev_base <= '0;
      prev_cycle <= '0;
      prev_count <= '0;
      prev_last_index <= '0;
      anchor_owner <= OWNER_NONE;
      reanchor <= REANCHOR_IDLE;
      reanchor_again <= 1'b0;
      step_delay <= '0;
      point_ok <= 1'b0;
      point <= '0;
      commit_done <= 1'b0;
    end else begin
      commit_done <= 1'b0;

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
            pend_base <= admin_base;
            pend_cycle <= admin_cycle;
            pend_count <= admin_count;
            phase <= PHASE_ANCHOR;
          end
        end

        PHASE_ANCHOR: begin
          if (anchor_done && anchor_owner == OWNER_COMMIT) begin
            swap_time <= anchor_result;
            phase <= PHASE_ARMED;
          end
        end

        PHASE_LOCKED: begin
          if (time_lt(swap_time, tl) && !step.valid) begin
            commit_done <= 1'b1;
            phase <= PHASE_IDLE;
          end
        end

        default: ;
      endcase

      // swap, at the old walk's end or at a re-anchor past the swap instant
      if (switch_now || (step_anchor_go && step_switch)) begin
        prev_running <= running;
        prev_base <= oper_base;
        prev_cycle <= oper_cycle;
        prev_count <= oper_count;
        prev_last_index <= last_index;
        running <= 1'b1;
        oper_bank <= !oper_bank;
        oper_base <= pend_base;
        oper_cycle <= pend_cycle;
        oper_count <= pend_count;
        last_index <= INDEX_W'(pend_count - 1'b1);
        phase <= PHASE_LOCKED;
      end

      // a step before the swap instant has passed brings the old calendar back
      if (step.valid && phase == PHASE_LOCKED) begin
        running <= prev_running;
        oper_bank <= !oper_bank;
        oper_base <= prev_base;
        oper_cycle <= prev_cycle;
        oper_count <= prev_count;
        last_index <= prev_last_index;
        phase <= PHASE_ARMED;
      end

      // re-anchor point: tl + lookahead in the word of the step
      step_delay <= {step_delay[0], step.valid};
      if (step.valid) begin
        point_ok <= 1'b0;
      end else if (step_delay[1]) begin
        point <= limit;
        point_ok <= 1'b1;
      end

      case (reanchor)
        REANCHOR_IDLE: begin
          if (step.valid) begin
            reanchor <= REANCHOR_WAIT;
          end
        end

        REANCHOR_WAIT: begin
          if (step_anchor_go) begin
            reanchor <= step_skip_anchor ? REANCHOR_IDLE : REANCHOR_RUN;
          end
        end

        REANCHOR_RUN: begin
          if (step.valid) begin
            reanchor_again <= 1'b1;
          end
          if (anchor_done && anchor_owner == OWNER_STEP) begin
            reanchor_again <= 1'b0;
            reanchor <= (reanchor_again || step.valid) ? REANCHOR_WAIT : REANCHOR_IDLE;
          end
        end

        default: reanchor <= REANCHOR_IDLE;
      endcase
    end
  end

  logic reanchor_done;
  assign reanchor_done = (reanchor == REANCHOR_RUN) && anchor_done && (anchor_owner == OWNER_STEP)
                      && !reanchor_again && !step.valid;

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
      next_start_sec <= '0;
      next_start <= '0;
    end else begin
      next_start_sum <= {1'b0, cycle_start.ns} + {1'b0, oper_cycle};
      next_start_sec <= cycle_start.sec;
      next_start <= normalize(next_start_sum, next_start_sec);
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
      sum_ns <= '0;
      sum_sec <= '0;
      sum_stream <= '0;
      sum_skip <= 1'b0;
      head_valid <= 1'b0;
      head_sched <= '0;
      head_stream <= '0;
      head_skip <= 1'b0;
    end else if (switch_now || step.valid) begin
      read_valid <= 1'b0;
      op_valid <= 1'b0;
      sum_valid <= 1'b0;
      head_valid <= 1'b0;
    end else if (advance) begin
      read_valid <= issue;
      read_start <= cycle_start;

      // skipped entries travel with the next cycle start as their time
      op_valid <= read_valid;
      op_start <= read_start;
      op_stream <= stream_rdata[oper_bank];
      op_skip <= (offset_rdata[oper_bank] >= oper_cycle);
      op_delta <= (offset_rdata[oper_bank] >= oper_cycle) ? oper_cycle : offset_rdata[oper_bank];

      sum_valid <= op_valid;
      sum_ns <= {1'b0, op_start.ns} + {1'b0, op_delta};
      sum_sec <= op_start.sec;
      sum_stream <= op_stream;
      sum_skip <= op_skip;

      head_valid <= sum_valid;
      head_sched <= normalize(sum_ns, sum_sec);
      head_stream <= sum_stream;
      head_skip <= sum_skip;
    end
  end

  // lower bound for the next request, one cycle behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sched <= '0;
      epoch <= '0;
      skip_evt <= 1'b0;
    end else begin
      skip_evt <= skip_take;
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
  logic bound_blocked;
  stg_time_t bound_block_time;

  always_comb begin
    bound_candidate = head_valid ? head_sched : last_sched;
    bound_block_time = (phase == PHASE_ANCHOR) ? change : swap_time;
    bound_blocked = (phase == PHASE_ANCHOR || phase == PHASE_ARMED);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound <= '0;
    end else if (hold) begin
      bound.valid <= (running && oper_count != '0) || phase != PHASE_IDLE;
      bound.sched <= point_ok ? point : limit;
    end else begin
      if (running && oper_count != '0
          && !(bound_blocked && time_lt(bound_block_time, bound_candidate))) begin
        bound.valid <= 1'b1;
        bound.sched <= bound_candidate;
      end else begin
        bound.valid <= bound_blocked;
        bound.sched <= bound_block_time;
      end
    end
  end

  // request fifo, emptied by a step. The flush is held a second cycle because the fifo's stall
  // check samples its disable term late and would flag a one-cycle flush of a stalled head.
  logic fifo_flush;
  assign fifo_flush = step.valid || step_delay[0];

  assign push_req.stream = head_stream;
  assign push_req.sched = head_sched;
  assign push_req.epoch = epoch;

  stg_fifo #(
    .T(stg_tt_req_t),
    .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .flush(fifo_flush),
    .in_valid(emit),
    .in_ready(fifo_in_ready),
    .in_data(push_req),
    .out_valid(req_valid),
    .out_ready(req_ready),
    .out_data(req),
    .count(fifo_count)
  );

  always_comb begin
    if (req_valid) begin
      next.valid = 1'b1;
      next.sched = req.sched;
    end else begin
      next = bound;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{anchor_busy, fifo_count};

`ifndef SYNTHESIS
  stg_time_t last_pushed;
  logic pushed_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pushed <= '0;
      pushed_any <= 1'b0;
    end else if (step.valid) begin
      pushed_any <= 1'b0;
    end else if (emit) begin
      last_pushed <= head_sched;
      pushed_any <= 1'b1;
    end
  end

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> fifo_in_ready)
  else $error("stg_cal_engine: push into a full request fifo");

  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready && !fifo_flush |=> req_valid && $stable(req))
  else $error("stg_cal_engine: request changed before it was taken");

  sched_non_decreasing :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit && pushed_any |-> !time_lt(head_sched, last_pushed))
  else $error("stg_cal_engine: scheduled time went backwards");

  old_before_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit && phase == PHASE_ANCHOR |-> time_lt(head_sched, change))
  else $error("stg_cal_engine: old entry at or after the change time while anchoring");

  old_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit && phase == PHASE_ARMED |-> time_lt(head_sched, swap_time))
  else $error("stg_cal_engine: old entry at or after the swap instant");

  new_not_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit && phase == PHASE_LOCKED |-> !time_lt(head_sched, swap_time))
  else $error("stg_cal_engine: new entry before the swap instant");

  emit_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> time_lt(head_sched, limit))
  else $error("stg_cal_engine: entry emitted outside the lookahead");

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
