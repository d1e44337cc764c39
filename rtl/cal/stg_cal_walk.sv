module stg_cal_walk
  import stg_pkg::*;
  import stg_cal_pkg::*;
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

    // swap control
    input logic                    running,
    input logic      [        1:0] phase,
    input stg_time_t               swap_time,
    input logic      [   NS_W-1:0] run_cycle,
    input logic      [COUNT_W-1:0] run_count,
    input logic      [INDEX_W-1:0] last_index,
    input stg_time_t               block_time,
    input logic                    block_fresh,
    input logic                    hold,
    input logic                    switch_now,
    input logic                    reanchor_done,
    input stg_time_t               anchor_result,
    input logic                    point_ok,
    input stg_time_t               point,

    // operational bank
    output logic                read_en,
    output logic [ INDEX_W-1:0] read_index,
    input  logic [    NS_W-1:0] read_offset,
    input  logic [STREAM_W-1:0] read_stream,

    // head of the walk
    output logic      head_valid,
    output stg_time_t head_sched,
    output logic      head_before_block,
    output logic      head_due,
    output logic      emit,
    output logic      fifo_in_ready,

    // requests
    output logic        req_valid,
    output stg_tt_req_t req,
    input  logic        req_ready,
    output stg_next_t   next,
    output logic        skip_evt
);

  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);

  // hold and bound
  logic                          blocked;
  logic                          bound_live;
  logic                          step_seen;

  // walk state
  logic        [    INDEX_W-1:0] index;
  stg_time_t                     cycle_start;
  time_sum_t                     next_start_sum;
  stg_time_t                     next_start;
  logic        [            1:0] next_start_age;
  stg_time_t                     last_sched;
  logic                          last_moved;
  order_t                        last_order;
  logic        [    EPOCH_W-1:0] epoch;

  // pipeline: ram output, operand, sum, normalized time, head
  logic                          read_valid;
  stg_time_t                     read_start;
  logic                          op_valid;
  stg_time_t                     op_start;
  logic        [       NS_W-1:0] op_delta;
  logic        [   STREAM_W-1:0] op_stream;
  logic                          op_skip;
  logic                          sum_valid;
  time_sum_t                     sum;
  logic        [   STREAM_W-1:0] sum_stream;
  logic                          sum_skip;
  logic                          norm_valid;
  stg_time_t                     norm_sched;
  logic        [   STREAM_W-1:0] norm_stream;
  logic                          norm_skip;
  logic        [   STREAM_W-1:0] head_stream;
  logic                          head_skip;

  // head flags, formed a cycle ahead for both a new head and a waiting one
  logic                          head_moved;
  order_t                        due_moved;
  order_t                        due_stayed;
  order_t                        block_moved;
  order_t                        block_stayed;
  logic                          head_held;
  logic                          skip_take;
  logic                          advance;
  logic                          wrap;
  logic                          issue;

  // request fifo
  stg_tt_req_t                   push_req;
  logic        [REQ_COUNT_W-1:0] fifo_count;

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
  assign emit = head_valid && !head_skip && head_due && !head_held && fifo_in_ready && !hold;
  assign skip_take = head_valid && head_skip && head_due && !head_held && !hold;
  assign advance = !head_valid || emit || skip_take;

  assign wrap = (index == last_index);
  assign issue = running && run_count != '0 && !switch_now && advance && !hold
              && (!wrap || next_start_age == 2'd2);

  assign read_en = issue;
  assign read_index = index;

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
      op_stream <= read_stream;
      op_skip <= (read_offset >= run_cycle);
      op_delta <= (read_offset >= run_cycle) ? run_cycle : read_offset;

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
  assign push_req.replay = 1'b0;
  assign push_req.rp     = '0;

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

  logic unused_count;
  assign unused_count = ^fifo_count;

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
  else $error("stg_cal_walk: push into a full request fifo");

  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready && !fifo_flush |=> req_valid && $stable(
      req
  ))
  else $error("stg_cal_walk: request changed before it was taken");

  sched_non_decreasing :
  assert property (@(posedge clk) disable iff (!rst_n) emit && pushed_any |-> !time_lt(
      head_sched, last_pushed
  ))
  else $error("stg_cal_walk: scheduled time went backwards");

  old_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n) emit && phase == PHASE_ARMED |-> time_lt(
      head_sched, swap_time
  ))
  else $error("stg_cal_walk: old entry at or after the swap instant");

  new_not_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n) emit && phase == PHASE_LOCKED |-> !time_lt(
      head_sched, swap_time
  ))
  else $error("stg_cal_walk: new entry before the swap instant");

  emit_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> time_lt(head_sched, limit))
  else $error("stg_cal_walk: entry emitted outside the lookahead");

  due_flag_exact :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_due == time_lt(
      head_sched, limit
  ))
  else $error("stg_cal_walk: head due flag differs from its compare");

  block_flag_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !block_fresh |-> head_before_block == time_lt(
      head_sched, block_time
  ))
  else $error("stg_cal_walk: head block flag differs from its compare");

  head_waits_while_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_fresh |-> !emit && !skip_take && !(switch_now && head_valid))
  else $error("stg_cal_walk: head decided on a block flag formed before the block time");

  nothing_before_point :
  assert property (@(posedge clk) disable iff (!rst_n) (emit || skip_take) && point_ok |-> !time_lt(
      head_sched, point
  ))
  else $error("stg_cal_walk: entry before the re-anchor point");

  bound_below_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold && !step.valid && next.valid && point_ok |-> !time_lt(
      point, next.sched
  ))
  else $error("stg_cal_walk: next bound after the re-anchor point while held");

  nothing_out_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !emit && !skip_take && !issue)
  else $error("stg_cal_walk: activity during a re-anchor");
`endif

endmodule
