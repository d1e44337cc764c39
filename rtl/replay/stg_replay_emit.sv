module stg_replay_emit
  import stg_pkg::*;
  import stg_replay_pkg::*;
#(
    parameter  int unsigned PEND_DEPTH = 32,
    localparam int unsigned PEND_W     = $clog2(PEND_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic      start,
    input stg_time_t start_time,
    input stg_time_t limit,
    input stg_step_t step,
    input logic      rewind_done,

    // end of emission, from the port state
    input  logic ended,
    input  logic end_now,
    output logic reemit_idle,

    // parser
    input  logic       item_valid,
    input  rp_item_t   item,
    output logic       item_ready,
    output logic       parse_flush,
    output logic       parse_load,
    output rp_resume_t parse_place,
    output logic       parse_anchor,
    output logic       anchor_valid,
    output logic       anchor_move,
    output stg_time_t  anchor_start,

    // buffer fill and the first bus error
    input rp_row_t written_row,
    input logic    error_valid,
    input rp_row_t error_row,

    // requests into the tt path
    output logic        req_valid,
    output stg_tt_req_t req,
    input  logic        req_ready,
    output stg_next_t   next,

    // records taken by the lane
    input  logic     taken,
    output logic     copy_valid,
    output rp_copy_t copy,

    // events to the port state
    output logic                          emit,
    output logic                          emit_last,
    output logic                          error_take,
    output rp_item_kind_e                 error_kind,
    output logic          [ RP_OFF_W-1:0] error_offset,
    output logic                          discard_valid,
    output logic          [   PEND_W-1:0] discard_count,
    output logic          [RP_LOOP_W-1:0] loops_done
);

  localparam int unsigned REQ_DEPTH = 2;

  typedef enum logic [1:0] {
    RESTART_IDLE  = 2'd0,
    RESTART_WAIT  = 2'd1,
    RESTART_LIMIT = 2'd2,
    RESTART_LOAD  = 2'd3
  } restart_state_e;

  restart_state_e                           restart;
  logic                                     capture;
  stg_time_t                                reanchor;
  rp_resume_t                               resume;
  logic           [             PEND_W-1:0] budget;
  logic                                     budget_keep;
  logic           [            EPOCH_W-1:0] epoch;
  logic                                     step_seen;
  logic                                     allow;

  // pipeline: sum, normalize, hold
  logic                                     sum_valid;
  rp_item_t                                 sum_item;
  logic           [                 NS_W:0] sum_ns;
  logic           [              SEC_W-1:0] sum_sec;
  logic                                     norm_valid;
  rp_item_t                                 norm_item;
  stg_time_t                                norm_sched;
  logic                                     hold_valid;
  rp_item_t                                 hold_item;
  stg_time_t                                hold_sched;
  logic                                     hold_fresh;
  logic                                     hold_due;
  logic           [                    1:0] anchor_phase;
  logic                                     anchor_below;
  logic                                     anchor_ns_ge;
  logic           [               NS_W-1:0] anchor_ns_plain;
  logic           [               NS_W-1:0] anchor_ns_wrap;
  logic           [              SEC_W-1:0] anchor_sec_plain;
  logic           [              SEC_W-1:0] anchor_sec_borrow;

  logic                                     hold_free;
  logic                                     hold_load;
  logic                                     norm_free;
  logic                                     norm_load;
  logic                                     sum_free;
  logic                                     hold_record;
  logic                                     hold_whole;
  logic                                     hold_bus_hit;
  logic                                     hold_error;
  logic                                     hold_leave;

  // output fifo and pending queue
  logic                                     req_in_ready;
  stg_tt_req_t                              push_req;
  logic                                     req_flush;
  logic                                     pend_in_ready;
  logic                                     pend_valid;
  rp_pend_t                                 pend_head;
  rp_pend_t                                 pend_push;
  logic           [             PEND_W-1:0] pend_count;
  logic                                     pend_flush;
  logic           [$clog2(REQ_DEPTH+1)-1:0] req_count;

  assign allow = (restart == RESTART_IDLE) && !step.valid && !end_now && (!ended || budget != '0);
  assign reemit_idle = (restart == RESTART_IDLE) && (budget == '0);

  // stage flow
  assign hold_free = !hold_valid || hold_leave;
  assign hold_load = norm_valid && hold_free;
  assign norm_free = !norm_valid || hold_load;
  assign norm_load = sum_valid && norm_free;
  assign sum_free = !sum_valid || norm_load;
  assign item_ready = sum_free && !parse_flush;

  // hold stage checks
  assign hold_record = hold_valid && (hold_item.kind == RP_ITEM_RECORD);
  assign hold_whole = !row_before(written_row, hold_item.end_row);
  assign hold_bus_hit = error_valid && row_before(error_row, hold_item.end_row);
  assign hold_error = hold_valid && (!hold_record || hold_bus_hit) && !ended
                   && (restart == RESTART_IDLE) && !step.valid && !end_now;
  assign emit = hold_record && allow && (anchor_phase == 2'd0) && !hold_fresh && hold_due
             && hold_whole && !hold_bus_hit && req_in_ready && pend_in_ready;
  assign hold_leave = emit || hold_error;
  assign emit_last = emit && hold_item.loop_end && hold_item.last_loop;

  assign error_take = hold_error;
  assign error_kind = hold_record ? RP_ITEM_BUS : hold_item.kind;
  assign error_offset = hold_item.place.offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid  <= 1'b0;
      sum_item   <= '0;
      sum_ns     <= '0;
      sum_sec    <= '0;
      norm_valid <= 1'b0;
      norm_item  <= '0;
      norm_sched <= '0;
      hold_valid <= 1'b0;
      hold_item  <= '0;
      hold_sched <= '0;
      hold_fresh <= 1'b0;
      hold_due   <= 1'b0;
    end else if (start || parse_flush) begin
      sum_valid  <= 1'b0;
      norm_valid <= 1'b0;
      hold_valid <= 1'b0;
      hold_fresh <= 1'b0;
      hold_due   <= 1'b0;
    end else begin
      // loop start plus relative time, the carry applied in the next stage
      if (sum_free) begin
        sum_valid <= item_valid;
        if (item_valid) begin
          sum_item <= item;
          sum_ns   <= {1'b0, item.place.start.ns} + {1'b0, item.rel_ns};
          sum_sec  <= wide_add(item.place.start.sec, item.rel_sec, 1'b0);
        end
      end

      if (norm_free) begin
        norm_valid <= sum_valid;
        if (sum_valid) begin
          norm_item <= sum_item;
          if (sum_ns >= {1'b0, NS_PER_SEC}) begin
            norm_sched.ns  <= NS_W'(sum_ns - {1'b0, NS_PER_SEC});
            norm_sched.sec <= sec_inc(sum_sec);
          end else begin
            norm_sched.ns  <= sum_ns[NS_W-1:0];
            norm_sched.sec <= sum_sec;
          end
        end
      end

      // the compare with the lookahead limit is a registered stage of its own
      hold_due   <= time_lt(hold_sched, limit);
      hold_fresh <= hold_load;
      if (hold_free) begin
        hold_valid <= norm_valid;
        if (norm_valid) begin
          hold_item  <= norm_item;
          hold_sched <= norm_sched;
        end
      end
      // The moved loop start goes with the record, so a later restart at it or after it keeps
      // the move.
      if (anchor_phase == 2'd2 && anchor_below) begin
        hold_sched <= reanchor;
        hold_item.place.start <= anchor_start;
        hold_fresh <= 1'b1;
      end
    end
  end

  // The first record after a restart is scheduled at max(L + r, R), and its loop start moves to
  // R - r when L + r is below R.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_phase      <= 2'd0;
      anchor_below      <= 1'b0;
      anchor_ns_ge      <= 1'b0;
      anchor_ns_plain   <= '0;
      anchor_ns_wrap    <= '0;
      anchor_sec_plain  <= '0;
      anchor_sec_borrow <= '0;
    end else if (start || parse_flush) begin
      anchor_phase <= 2'd0;
    end else begin
      if (hold_load && norm_item.anchor && norm_item.kind == RP_ITEM_RECORD) begin
        anchor_phase <= 2'd1;
      end else if (anchor_phase == 2'd1) begin
        anchor_phase <= 2'd2;
      end else if (anchor_phase == 2'd2) begin
        anchor_phase <= 2'd0;
      end
      anchor_below      <= time_lt(hold_sched, reanchor);
      anchor_ns_ge      <= reanchor.ns >= hold_item.rel_ns;
      anchor_ns_plain   <= reanchor.ns - hold_item.rel_ns;
      anchor_ns_wrap    <= reanchor.ns + NS_PER_SEC - hold_item.rel_ns;
      anchor_sec_plain  <= wide_sub(reanchor.sec, hold_item.rel_sec, 1'b0);
      anchor_sec_borrow <= wide_sub(reanchor.sec, hold_item.rel_sec, 1'b1);
    end
  end

  assign anchor_valid = (anchor_phase == 2'd2);
  assign anchor_move = anchor_below;
  assign anchor_start.ns = anchor_ns_ge ? anchor_ns_plain : anchor_ns_wrap;
  assign anchor_start.sec = anchor_ns_ge ? anchor_sec_plain : anchor_sec_borrow;

  // requests, emptied by a step and held a second cycle as the calendar does
  assign req_flush = step.valid || step_seen;

  always_comb begin
    push_req = '0;
    push_req.sched = hold_sched;
    push_req.epoch = epoch;
    push_req.replay = 1'b1;
    push_req.rp = hold_item.attr;
  end

  stg_fifo #(
      .T    (stg_tt_req_t),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (req_flush || start),
      .in_valid (emit),
      .in_ready (req_in_ready),
      .in_data  (push_req),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req),
      .count    (req_count)
  );

  // emitted records not yet taken by the lane, for the restart after a step
  assign pend_push.place = hold_item.place;
  assign pend_push.next_pos = hold_item.next_pos;
  assign pend_push.len = hold_item.attr.len;
  assign pend_flush = start || capture;

  stg_fifo #(
      .T    (rp_pend_t),
      .DEPTH(PEND_DEPTH)
  ) u_pend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (pend_flush),
      .in_valid (emit),
      .in_ready (pend_in_ready),
      .in_data  (pend_push),
      .out_valid(pend_valid),
      .out_ready(taken),
      .out_data (pend_head),
      .count    (pend_count)
  );

  assign copy_valid = taken;
  assign copy.pos = pend_head.place.pos;
  assign copy.next_pos = pend_head.next_pos;
  assign copy.len = pend_head.len;

  // The pending queue is kept until the rewind has ended, because a job that asked for lines before
  // the step can still be granted them and take the queue's head during the sequence. It is read
  // in the cycle after rewind_done, when the lane holds no replay job that could take it.
  assign capture = (restart == RESTART_LIMIT);
  assign discard_valid = capture;
  assign discard_count = pend_count;

  // restart after a step
  // an arm during a step sequence of the port starts afresh and ends that sequence
  assign parse_flush = !start && (step.valid || (restart != RESTART_IDLE && restart != RESTART_LOAD));
  assign parse_load = start || (restart == RESTART_LOAD);
  assign parse_anchor = !start;

  always_comb begin
    if (start) begin
      parse_place = '0;
      parse_place.place.start = start_time;
    end else begin
      parse_place = resume;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart     <= RESTART_IDLE;
      reanchor    <= '0;
      resume      <= '0;
      budget      <= '0;
      budget_keep <= 1'b0;
      epoch       <= '0;
      step_seen   <= 1'b0;
      loops_done  <= '0;
    end else begin
      step_seen <= step.valid;
      if (step.valid) begin
        epoch <= step.epoch;
      end

      if (start) begin
        restart            <= RESTART_IDLE;
        resume             <= '0;
        resume.place.start <= start_time;
        budget             <= '0;
        budget_keep        <= 1'b0;
        loops_done         <= '0;
      end else begin
        if (emit) begin
          resume.place.pos <= hold_item.next_pos;
          resume.place.offset <= hold_item.next_offset;
          resume.place.loop <= hold_item.place.loop;
          resume.place.start <= hold_item.place.start;
          resume.next_loop <= hold_item.loop_end;
          if (hold_item.loop_end) begin
            loops_done <= hold_item.place.loop + 1'b1;
          end
          if (ended) begin
            budget <= budget - 1'b1;
          end
        end

        // A step before the moved record is emitted restarts at that record with the move.
        if (anchor_valid && anchor_move && !step.valid) begin
          resume.place <= hold_item.place;
          resume.place.start <= anchor_start;
          resume.next_loop <= 1'b0;
        end

        // A step in the capture cycle still takes the restart point, and its own rewind end then
        // finds the queue empty.
        if (capture) begin
          if (pend_valid) begin
            resume.place <= pend_head.place;
            resume.next_loop <= 1'b0;
          end
          budget <= budget_keep ? budget + pend_count : '0;
        end

        if (step.valid) begin
          restart <= RESTART_WAIT;
          // Only a replay that had ended before the event word sends its discarded records again.
          // A stop needs an armed or running replay, so one inside the sequence leaves this clear.
          if (restart == RESTART_IDLE) begin
            budget_keep <= ended;
          end
        end else begin
          case (restart)
            RESTART_WAIT: begin
              if (rewind_done) begin
                restart <= RESTART_LIMIT;
              end
            end

            RESTART_LIMIT: begin
              reanchor <= limit;
              restart  <= RESTART_LOAD;
            end

            RESTART_LOAD: begin
              loops_done <= resume.place.loop + RP_LOOP_W'(resume.next_loop);
              restart    <= RESTART_IDLE;
            end

            default: ;
          endcase
        end
      end
    end
  end

  // guard band: the head of the request fifo, else the next record, unknown while not parsed
  always_comb begin
    next = '0;
    if (restart != RESTART_IDLE || step.valid) begin
      next.valid = !ended || budget != '0 || budget_keep;
      next.sched = '0;
    end else if (req_valid) begin
      next.valid = 1'b1;
      next.sched = req.sched;
    end else if (!ended || budget != '0) begin
      next.valid = 1'b1;
      if (hold_record && anchor_phase == 2'd0 && !hold_fresh) begin
        next.sched = hold_sched;
      end
    end
  end

  logic unused_signals;
  assign unused_signals = ^{req_count, hold_item.anchor};

`ifndef SYNTHESIS
  // Model of the records emitted and not yet taken, kept apart from the queue and its gating. It
  // gives the place where each emission must follow on, and the last record before the end.
  typedef struct packed {
    logic [RP_OFF_W-1:0]  offset;
    logic [RP_LOOP_W-1:0] loop;
  } model_place_t;

  model_place_t                model_pend       [$];
  int unsigned                 model_count;
  model_place_t                model_next;
  model_place_t                model_last;
  model_place_t                emitted_place;
  rp_row_t                     emitted_last_row;
  logic         [   LEN_W-1:0] emitted_lines;
  logic         [RP_OFF_W-1:0] emitted_bytes;

  assign emitted_place.offset = hold_item.place.offset;
  assign emitted_place.loop = hold_item.place.loop;
  assign emitted_lines = (hold_item.attr.len + LEN_W'(11)) >> 4;
  assign emitted_bytes = RP_OFF_W'(RP_SLOT_BYTES) * (RP_OFF_W'(1) + RP_OFF_W'(emitted_lines));
  assign emitted_last_row = RP_ROWC_W'((hold_item.place.pos + RP_SLOTC_W'(emitted_lines)) >> 2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || start) begin
      model_pend.delete();
      model_next <= '0;
      model_last <= '0;
    end else begin
      if (taken && model_pend.size() != 0) begin
        void'(model_pend.pop_front());
      end
      if (emit) begin
        model_pend.push_back(emitted_place);
        if (!ended) begin
          model_last <= emitted_place;
        end
        if (hold_item.loop_end) begin
          model_next.offset <= '0;
          model_next.loop   <= emitted_place.loop + 1'b1;
        end else begin
          model_next.offset <= emitted_place.offset + emitted_bytes;
          model_next.loop   <= emitted_place.loop;
        end
      end
      if (capture) begin
        if (model_pend.size() != 0) begin
          model_next <= model_pend[0];
        end
        model_pend.delete();
      end
    end
    model_count <= model_pend.size();
  end

  /* verilator lint_off SYNCASYNCNET */
  pend_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_count <= PEND_DEPTH && 32'(pend_count) == model_count)
  else
    $error(
        "stg_replay_emit: %0d records pending, queue counts %0d of %0d",
        model_count,
        pend_count,
        PEND_DEPTH
    );

  taken_is_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken |-> model_count != 0 && !capture
              && (restart == RESTART_IDLE || restart == RESTART_WAIT))
  else $error("stg_replay_emit: record taken that was not emitted or was discarded");

  emitted_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> emitted_place == model_next)
  else
    $error(
        "stg_replay_emit: record at offset %0h of loop %0d emitted, %0h of loop %0d next",
        emitted_place.offset,
        emitted_place.loop,
        model_next.offset,
        model_next.loop
    );

  emitted_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> time_lt(hold_sched, limit))
  else $error("stg_replay_emit: record emitted at or past the lookahead limit");

  emitted_whole :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> row_before(
      emitted_last_row, written_row
  ) && !(error_valid && !row_before(
      emitted_last_row, error_row
  )))
  else $error("stg_replay_emit: record emitted before all its rows were written without error");

  reemitted_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit && ended |-> emitted_place.loop < model_last.loop
                      || (emitted_place.loop == model_last.loop
                          && emitted_place.offset <= model_last.offset))
  else $error("stg_replay_emit: record after the last one before the end emitted again");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
