module stg_cal_swap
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
    input logic      step_valid,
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
    output stg_time_t               change,

    // head of the walk
    input logic      head_valid,
    input stg_time_t head_sched,
    input logic      head_before_block,

    // calendar being walked and its limits
    output logic      [   NS_W-1:0] run_cycle,
    output logic      [COUNT_W-1:0] run_count,
    output logic      [INDEX_W-1:0] last_index,
    output stg_time_t               block_time,
    output logic                    block_fresh,
    output logic                    hold,
    output logic                    switch_now,
    output logic                    reanchor_done,
    output stg_time_t               anchor_result,
    output logic                    point_ok,
    output stg_time_t               point
);

  localparam logic [1:0] OWNER_NONE = 2'd0;
  localparam logic [1:0] OWNER_COMMIT = 2'd1;
  localparam logic [1:0] OWNER_STEP = 2'd2;

  localparam logic [1:0] REANCHOR_IDLE = 2'd0;
  localparam logic [1:0] REANCHOR_WAIT = 2'd1;
  localparam logic [1:0] REANCHOR_RUN = 2'd2;
  localparam logic [1:0] REANCHOR_REWIND = 2'd3;

  // swap control
  stg_time_t               pend_base;
  logic      [   NS_W-1:0] pend_cycle;
  logic      [COUNT_W-1:0] pend_count;
  logic                    anchor_busy;
  logic                    anchor_done;
  logic                    anchor_start;
  stg_time_t               anchor_point;
  stg_time_t               anchor_base;
  logic      [   NS_W-1:0] anchor_cycle;
  logic      [        1:0] anchor_owner;
  logic                    commit_anchor_go;

  // calendar being walked
  stg_time_t               run_base;

  // calendar retired by the last swap, kept until commit done
  logic                    prev_running;
  stg_time_t               prev_base;
  logic      [   NS_W-1:0] prev_cycle;
  logic      [COUNT_W-1:0] prev_count;
  logic      [INDEX_W-1:0] prev_last_index;

  // operational registers as the host reads them
  logic                    reveal_wait;
  stg_time_t               reveal_sched;
  logic                    reveal_reached;
  logic                    reveal_held;

  // re-anchor after a time step
  logic      [        1:0] reanchor;
  logic                    rewind_end;
  logic                    rewind_seen;
  logic                    point_settled;
  order_t                  point_order;
  logic                    step_anchor_go;
  logic                    step_switch;
  logic                    step_skip_anchor;
  logic                    walk_restarted;

  assign hold = (reanchor != REANCHOR_IDLE) || step_valid;

  // the old walk ends at its first entry at or after the swap instant
  assign switch_now = (phase == PHASE_ARMED) && !hold
                   && (!running || run_count == '0
                       || (head_valid && !block_fresh && !head_before_block));

  // one anchor unit for commits and steps, a step waits behind a commit
  assign commit_anchor_go = (phase == PHASE_ANCHOR) && (anchor_owner == OWNER_NONE);
  assign step_switch = (phase == PHASE_ARMED) && !earlier(point_order);
  assign step_skip_anchor = !step_switch && (!running || run_count == '0);
  assign step_anchor_go = (reanchor == REANCHOR_WAIT) && point_settled && !block_fresh
                       && !step_valid && (phase != PHASE_ANCHOR) && (anchor_owner == OWNER_NONE);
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
      if (step_valid || reveal_reached) begin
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
      if (step_valid && phase == PHASE_LOCKED) begin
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
      if (step_valid) begin
        point_ok <= 1'b0;
      end else if (rewind_seen) begin
        point <= limit_next;
        point_ok <= 1'b1;
      end

      // The swap test of the point is registered, so it is used from the cycle after the point.
      point_settled <= point_ok && !step_valid && !rewind_seen;
      point_order   <= order(point, swap_time);

      // A step restarts the sequence from any state. The result of an anchor run it interrupts is
      // dropped, and the unit stays owned until that run ends.
      if (step_valid) begin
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
  assign rewind_end = rewind_done && (reanchor == REANCHOR_REWIND) && !step_valid;

  assign reanchor_done = (reanchor == REANCHOR_RUN) && anchor_done && (anchor_owner == OWNER_STEP)
                      && !step_valid;

  // A swap made at a re-anchor is done when the walk restarts, not while the anchor unit runs.
  assign walk_restarted = !step_valid && ((reanchor == REANCHOR_IDLE) || reanchor_done);

  // host view
  assign reveal_reached = reveal_wait && earlier(order(reveal_sched, limit_next));

  // the old calendar also stays in view from a swap at a re-anchor until the walk restarts
  assign reveal_held = (reveal_wait && !reveal_reached)
                    || (phase == PHASE_LOCKED && reanchor == REANCHOR_RUN);
  assign oper_base = reveal_held ? prev_base : run_base;
  assign oper_cycle = reveal_held ? prev_cycle : run_cycle;
  assign oper_count = reveal_held ? prev_count : run_count;

  logic unused_busy;
  assign unused_busy = anchor_busy;

`ifndef SYNTHESIS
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
      view_held  <= (reanchor != REANCHOR_IDLE) && !step_valid;
      view_base  <= oper_base;
      view_cycle <= oper_cycle;
      view_count <= oper_count;
    end
  end

  block_time_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phase != PHASE_ANCHOR || block_time == change)
    && (phase != PHASE_ARMED || block_time == swap_time))
  else $error("stg_cal_swap: block time differs from the change time or swap instant");

  swap_flag_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    point_settled && !block_fresh && phase == PHASE_ARMED
    |-> step_switch == !time_lt(
      point, swap_time
  ))
  else $error("stg_cal_swap: registered swap test of the point differs from its compare");

  commit_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> phase == PHASE_IDLE)
  else $error("stg_cal_swap: commit while a commit is in progress");

  commit_params_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit.valid |-> 32'(admin_count) <= CFG.entries
                  && admin_cycle >= NS_W'(stg_regmap_pkg::CYCLE_NS_MIN)
                  && admin_cycle <= NS_W'(stg_regmap_pkg::CYCLE_NS_MAX)
                  && admin_base.ns < NS_PER_SEC)
  else $error("stg_cal_swap: commit with parameters out of range");

  anchor_result_owned :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_done |-> anchor_owner != OWNER_NONE)
  else $error("stg_cal_swap: anchor result with no owner");

  commit_anchor_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    anchor_done && anchor_owner == OWNER_COMMIT |-> phase == PHASE_ANCHOR)
  else $error("stg_cal_swap: commit anchor result outside the anchor phase");

  rewind_end_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    rewind_done && !step_valid |-> reanchor == REANCHOR_REWIND)
  else $error("stg_cal_swap: rewind end with no step sequence waiting for it");

  old_view_ends_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
    reveal_wait && phase == PHASE_LOCKED |-> !time_lt(
      reveal_sched, swap_time
  ))
  else $error("stg_cal_swap: operational registers held for an entry before the swap instant");

  done_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> reanchor == REANCHOR_IDLE)
  else $error("stg_cal_swap: commit done before the walk restarted");

  oper_view_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    view_held && reanchor != REANCHOR_IDLE
    |-> oper_base == view_base && oper_cycle == view_cycle && oper_count == view_count)
  else $error("stg_cal_swap: operational view changed while the walk waits to restart");
`endif

endmodule
