module miter_replay_emit #(
    parameter  int unsigned PEND_DEPTH = 16,
    localparam int unsigned PEND_W     = $clog2(PEND_DEPTH + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start,
    input stg_pkg::stg_time_t              start_time,
    input stg_pkg::stg_time_t              limit,
    input stg_pkg::stg_step_t              step,
    input logic                            rewind_done,
    input logic                            ended,
    input logic                            end_now,
    input logic                            item_valid,
    input stg_replay_pkg::rp_item_t        item,
    input stg_replay_pkg::rp_row_t         written_row,
    input logic                            error_valid,
    input stg_replay_pkg::rp_row_t         error_row,
    input logic                            req_ready,
    input logic                            taken
);

  import stg_pkg::*;
  import stg_replay_pkg::*;

  typedef struct packed {
    logic                 reemit_idle;
    logic                 item_ready;
    logic                 parse_flush;
    logic                 parse_load;
    rp_resume_t           parse_place;
    logic                 parse_anchor;
    logic                 anchor_valid;
    logic                 anchor_move;
    stg_time_t            anchor_start;
    logic                 req_valid;
    stg_tt_req_t          req;
    stg_next_t            next;
    logic                 copy_valid;
    rp_copy_t             copy;
    logic                 emit;
    logic                 emit_last;
    logic                 error_take;
    rp_item_kind_e        error_kind;
    logic [RP_OFF_W-1:0]  error_offset;
    logic                 discard_valid;
    logic [PEND_W-1:0]    discard_count;
    logic [RP_LOOP_W-1:0] loops_done;
  } outputs_t;

  outputs_t ref_out;
  outputs_t mut_out;

  stg_replay_emit #(
      .PEND_DEPTH(PEND_DEPTH)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_time   (start_time),
      .limit        (limit),
      .step         (step),
      .rewind_done  (rewind_done),
      .ended        (ended),
      .end_now      (end_now),
      .reemit_idle  (ref_out.reemit_idle),
      .item_valid   (item_valid),
      .item         (item),
      .item_ready   (ref_out.item_ready),
      .parse_flush  (ref_out.parse_flush),
      .parse_load   (ref_out.parse_load),
      .parse_place  (ref_out.parse_place),
      .parse_anchor (ref_out.parse_anchor),
      .anchor_valid (ref_out.anchor_valid),
      .anchor_move  (ref_out.anchor_move),
      .anchor_start (ref_out.anchor_start),
      .written_row  (written_row),
      .error_valid  (error_valid),
      .error_row    (error_row),
      .req_valid    (ref_out.req_valid),
      .req          (ref_out.req),
      .req_ready    (req_ready),
      .next         (ref_out.next),
      .taken        (taken),
      .copy_valid   (ref_out.copy_valid),
      .copy         (ref_out.copy),
      .emit         (ref_out.emit),
      .emit_last    (ref_out.emit_last),
      .error_take   (ref_out.error_take),
      .error_kind   (ref_out.error_kind),
      .error_offset (ref_out.error_offset),
      .discard_valid(ref_out.discard_valid),
      .discard_count(ref_out.discard_count),
      .loops_done   (ref_out.loops_done)
  );

  stg_replay_emit_mutant #(
      .PEND_DEPTH(PEND_DEPTH)
  ) u_mut (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_time   (start_time),
      .limit        (limit),
      .step         (step),
      .rewind_done  (rewind_done),
      .ended        (ended),
      .end_now      (end_now),
      .reemit_idle  (mut_out.reemit_idle),
      .item_valid   (item_valid),
      .item         (item),
      .item_ready   (mut_out.item_ready),
      .parse_flush  (mut_out.parse_flush),
      .parse_load   (mut_out.parse_load),
      .parse_place  (mut_out.parse_place),
      .parse_anchor (mut_out.parse_anchor),
      .anchor_valid (mut_out.anchor_valid),
      .anchor_move  (mut_out.anchor_move),
      .anchor_start (mut_out.anchor_start),
      .written_row  (written_row),
      .error_valid  (error_valid),
      .error_row    (error_row),
      .req_valid    (mut_out.req_valid),
      .req          (mut_out.req),
      .req_ready    (req_ready),
      .next         (mut_out.next),
      .taken        (taken),
      .copy_valid   (mut_out.copy_valid),
      .copy         (mut_out.copy),
      .emit         (mut_out.emit),
      .emit_last    (mut_out.emit_last),
      .error_take   (mut_out.error_take),
      .error_kind   (mut_out.error_kind),
      .error_offset (mut_out.error_offset),
      .discard_valid(mut_out.discard_valid),
      .discard_count(mut_out.discard_count),
      .loops_done   (mut_out.loops_done)
  );

  // start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The fifo storage has no reset in either copy, so both copies start from the same contents.
  // This picks, for every start of the mutated copy, the start of the original that matches it.
  logic memories_equal;

  always_comb begin
    memories_equal = 1'b1;
    for (int index = 0; index < 2; index++) begin
      memories_equal &= u_ref.u_req_fifo.mem[index] == u_mut.u_req_fifo.mem[index];
    end
    for (int index = 0; index < PEND_DEPTH; index++) begin
      memories_equal &= u_ref.u_pend_fifo.mem[index] == u_mut.u_pend_fifo.mem[index];
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (memories_equal);
    end
  end

  // hold_sched is loaded once a record or error enters the hold stage, or by a re-anchor
  logic loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (!start && !u_ref.parse_flush
        && ((u_ref.hold_free && u_ref.norm_valid)
            || (u_ref.anchor_phase == 2'd2 && u_ref.anchor_below))) begin
      loaded <= 1'b1;
    end
  end

  // Only hold_sched differs before its first load, and with it hold_due and anchor_below, which
  // are computed from it in every cycle. These relations strengthen the induction.
  logic rest_equal;
  logic hold_related;

  always_comb begin
    rest_equal = u_ref.sum_valid == u_mut.sum_valid
              && u_ref.sum_item == u_mut.sum_item
              && u_ref.sum_ns == u_mut.sum_ns
              && u_ref.sum_sec == u_mut.sum_sec
              && u_ref.norm_valid == u_mut.norm_valid
              && u_ref.norm_item == u_mut.norm_item
              && u_ref.norm_sched == u_mut.norm_sched
              && u_ref.hold_valid == u_mut.hold_valid
              && u_ref.hold_item == u_mut.hold_item
              && u_ref.hold_fresh == u_mut.hold_fresh
              && u_ref.anchor_phase == u_mut.anchor_phase
              && u_ref.anchor_ns_ge == u_mut.anchor_ns_ge
              && u_ref.anchor_ns_plain == u_mut.anchor_ns_plain
              && u_ref.anchor_ns_wrap == u_mut.anchor_ns_wrap
              && u_ref.anchor_sec_plain == u_mut.anchor_sec_plain
              && u_ref.anchor_sec_borrow == u_mut.anchor_sec_borrow
              && u_ref.restart == u_mut.restart
              && u_ref.reanchor == u_mut.reanchor
              && u_ref.resume == u_mut.resume
              && u_ref.budget == u_mut.budget
              && u_ref.budget_keep == u_mut.budget_keep
              && u_ref.epoch == u_mut.epoch
              && u_ref.step_seen == u_mut.step_seen
              && u_ref.loops_done == u_mut.loops_done
              && u_ref.u_req_fifo.wr_ptr == u_mut.u_req_fifo.wr_ptr
              && u_ref.u_req_fifo.rd_ptr == u_mut.u_req_fifo.rd_ptr
              && u_ref.u_req_fifo.count == u_mut.u_req_fifo.count
              && u_ref.u_pend_fifo.wr_ptr == u_mut.u_pend_fifo.wr_ptr
              && u_ref.u_pend_fifo.rd_ptr == u_mut.u_pend_fifo.rd_ptr
              && u_ref.u_pend_fifo.count == u_mut.u_pend_fifo.count
              && 32'(u_ref.u_pend_fifo.count) <= PEND_DEPTH
              && 32'(u_ref.u_req_fifo.count) <= 2
              && memories_equal;
    hold_related = (loaded ? u_ref.hold_sched == u_mut.hold_sched
                           : !u_ref.hold_valid && !u_ref.hold_fresh && u_ref.anchor_phase == 2'd0)
                && (!u_ref.hold_valid || u_ref.hold_fresh || u_ref.hold_due == u_mut.hold_due)
                && (u_ref.anchor_phase != 2'd2 || u_ref.anchor_below == u_mut.anchor_below);
  end

  // anchor_move is compared while anchor_valid, the only cycle in which it is read
  outputs_t ref_seen;
  outputs_t mut_seen;

  always_comb begin
    ref_seen = ref_out;
    mut_seen = mut_out;
    if (!ref_out.anchor_valid) begin
      ref_seen.anchor_move = 1'b0;
      mut_seen.anchor_move = 1'b0;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      outputs_equal : assert (ref_seen == mut_seen);
    end
    if (started) begin
      state_equal : assert (rest_equal);
      hold_follows : assert (hold_related);
    end
  end

endmodule
