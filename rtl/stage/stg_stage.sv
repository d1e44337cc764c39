// the port number only labels the assertions
/* verilator lint_off UNUSEDPARAM */
module stg_stage #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter int unsigned PORT = 0,
    parameter int unsigned REWIND_DEPTH = 512
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                                          clk,
    input  logic                                          rst_n,
    // space, lines and records from the lane
    input  logic                                          alloc_valid,
    input  stg_pkg::stg_alloc_t                           alloc,
    output logic                                          alloc_ready,
    output logic                    [stg_pkg::LINE_W-1:0] alloc_start,
    input  logic                                          line_valid,
    input  stg_pkg::stg_line_t                            line,
    input  logic                                          rec_valid,
    input  stg_pkg::stg_rec_t                             rec,
    // time
    input  stg_pkg::stg_time_t                            tl,
    input  stg_pkg::stg_time_t                            tl_next,
    input  stg_pkg::stg_step_t                            step,
    // launch and words to the mac
    output logic                                          launch_valid,
    output stg_pkg::stg_launch_t                          launch,
    output logic                                          word_valid,
    output logic                    [stg_pkg::WIRE_W-1:0] word,
    input  logic                                          mac_start_ok,
    // guard band
    output stg_pkg::stg_next_t                            stage_next,
    output logic                                          be_head_valid,
    output logic                    [ stg_pkg::LEN_W-1:0] be_head_len,
    output logic                    [stg_pkg::SLOT_W-1:0] be_head_slot,
    input  logic                                          be_grant,
    output logic                                          be_start,
    input  logic                                          be_purge,
    output logic                                          be_dropped,
    output logic                                          be_quiet,
    output logic                                          frame_start,
    output logic                    [ stg_pkg::LEN_W-1:0] frame_len,
    // step sequence
    input  logic                                          strm_old_tt,
    input  logic                                          lane_old_tt,
    input  logic                                          lane_flush_valid,
    input  stg_pkg::stg_flush_evt_t                       lane_flush,
    output logic                                          lane_flush_ready,
    output logic                                          flush_evt_valid,
    output stg_pkg::stg_flush_evt_t                       flush_evt,
    input  logic                                          flush_evt_ready,
    output logic                                          rewind_valid,
    output stg_pkg::stg_flush_evt_t                       rewind,
    input  logic                                          rewind_ready,
    output logic                                          tt_rewinds_queued,
    output logic                                          rewind_done,
    output logic                                          step_busy
);

  import stg_pkg::*;

  localparam int unsigned LINES = CFG.stage_bytes / (LINE_DATA_W / 8);
  localparam int unsigned EVENT_DEPTH = 2;
  localparam int unsigned RECORDS_W = LINE_W;

  logic                                       tt_alloc_ready;
  logic                                       be_alloc_ready;
  logic           [               LINE_W-1:0] tt_alloc_start;
  logic           [               LINE_W-1:0] be_alloc_start;

  logic                                       tt_head_valid;
  stg_rec_t                                   tt_head;
  logic                                       tt_primed;
  logic                                       tt_queue_valid;
  stg_time_t                                  tt_queue_sched;
  logic                                       tt_start;
  logic                                       tt_word_valid;
  logic           [               WIRE_W-1:0] tt_word;

  logic                                       be_valid;
  stg_rec_t                                   be_head;
  logic                                       be_primed;
  logic                                       be_flush;
  logic                                       be_empty;
  logic                                       be_word_valid;
  logic           [               WIRE_W-1:0] be_word;

  logic                                       tt_due;
  logic                                       tt_late;

  // step sequence
  logic           [              EPOCH_W-1:0] epoch_cur;
  logic                                       head_old;
  logic                                       rec_tt;
  logic                                       rec_old;
  logic                                       head_flush;
  logic                                       tt_started;
  logic           [            RECORDS_W-1:0] tt_records;
  logic           [            RECORDS_W-1:0] old_records;
  logic                                       busy;
  logic                                       done;
  logic                                       sequence_end;
  logic                                       out_of_reset;

  // flush events
  logic                                       event_in_valid;
  logic                                       event_in_ready;
  stg_flush_evt_t                             event_in;
  logic                                       event_valid;
  stg_flush_evt_t                             event_out;
  logic                                       event_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the assertions
  logic           [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       rewind_full;
  logic                                       rewind_push;
  logic                                       rewind_empty;

  // tt buffer
  /* verilator lint_off PINCONNECTEMPTY */
  stg_stage_buf #(
      .LINES(LINES)
  ) u_tt (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid && !alloc.be),
      .alloc_lines(alloc.lines),
      .alloc_ready(tt_alloc_ready),
      .alloc_start(tt_alloc_start),
      .line_valid (line_valid && !line.be),
      .line_addr  (line.line),
      .line_data  (line.data),
      .rec_valid  (rec_valid && !rec.be),
      .rec        (rec),
      .head_valid (tt_head_valid),
      .head       (tt_head),
      .head_primed(tt_primed),
      .queue_valid(tt_queue_valid),
      .queue_sched(tt_queue_sched),
      .start      (tt_start),
      .head_flush (head_flush),
      .empty      (),
      .word_valid (tt_word_valid),
      .word       (tt_word)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // be buffer
  /* verilator lint_off PINCONNECTEMPTY */
  stg_stage_buf #(
      .LINES(LINES)
  ) u_be (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid && alloc.be),
      .alloc_lines(alloc.lines),
      .alloc_ready(be_alloc_ready),
      .alloc_start(be_alloc_start),
      .line_valid (line_valid && line.be),
      .line_addr  (line.line),
      .line_data  (line.data),
      .rec_valid  (rec_valid && rec.be),
      .rec        (rec),
      .head_valid (be_valid),
      .head       (be_head),
      .head_primed(be_primed),
      .queue_valid(),
      .queue_sched(),
      .start      (be_start),
      .head_flush (be_flush),
      .empty      (be_empty),
      .word_valid (be_word_valid),
      .word       (be_word)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign alloc_ready = alloc.be ? be_alloc_ready : tt_alloc_ready;
  assign alloc_start = alloc.be ? be_alloc_start : tt_alloc_start;

  // epoch tracking, in which every tt item counts as old in the event word itself
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_cur <= '0;
    end else if (step.valid) begin
      epoch_cur <= step.epoch;
    end
  end

  assign head_old = step.valid || (tt_head.epoch != epoch_cur);
  assign rec_tt   = rec_valid && !rec.be;
  assign rec_old  = rec_tt && (step.valid || (rec.epoch != epoch_cur));

  // launch decision for the word at tl
  assign tt_due   = tt_head_valid && !head_old && time_lt(tt_head.sched, tl_next);
  assign tt_late  = time_lt(tt_head.sched, tl);
  assign tt_start = tt_due && tt_primed && mac_start_ok;
  assign be_start = !tt_due && be_valid && be_primed && mac_start_ok && be_grant && !be_purge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
    end else begin
      launch_valid <= tt_start || be_start;
    end
  end

  always_ff @(posedge clk) begin
    if (tt_start || be_start) begin
      launch.rec <= tt_due ? tt_head : be_head;
      launch.launch <= tl;
      launch.late <= tt_due && tt_late;
    end
  end

  assign word_valid = tt_word_valid || be_word_valid;
  assign word = tt_word_valid ? tt_word : be_word;

  // guard band inputs
  // Old records always sit ahead of new ones, so one old record hides the whole queue. The bound
  // is registered to keep the record queue read off the grant path. A record pushed into an empty
  // queue is shown from the cycle in which the lane stops covering it, and a launched head is
  // shown one cycle longer, which only holds a background frame back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_next <= '0;
    end else begin
      stage_next.valid <= tt_queue_valid && (old_records == '0) && !rec_old && !step.valid;
      stage_next.sched <= tt_queue_sched;
    end
  end

  assign be_head_valid = be_valid;
  assign be_head_len   = be_head.len;
  assign be_head_slot  = be_head.slot;

  // starts of either class, for the admission's view of the wire
  assign frame_start   = tt_start || be_start;
  assign frame_len     = tt_due ? tt_head.len : be_head.len;

  // record counts
  // A launch is taken off the count one cycle late, which keeps the launch decision off the
  // adders. No launch starts in the event word, so the copy made there is exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_started  <= 1'b0;
      tt_records  <= '0;
      old_records <= '0;
    end else begin
      tt_started <= tt_start;
      tt_records <= tt_records + RECORDS_W'(rec_tt) - RECORDS_W'(tt_started) -
          RECORDS_W'(head_flush);
      if (step.valid) begin
        old_records <= tt_records + RECORDS_W'(rec_tt) - RECORDS_W'(tt_started) -
            RECORDS_W'(head_flush);
      end else begin
        old_records <= old_records + RECORDS_W'(rec_old) - RECORDS_W'(head_flush);
      end
    end
  end

  // flush merge
  // A lane discard goes first because the lane stalls until it is taken. A background flush goes
  // last. The purge level comes from a register in the engine, so the guard band compare that
  // starts it stays off the record memory enable that a flush drives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign lane_flush_ready = out_of_reset && event_in_ready;
  assign head_flush = tt_head_valid && head_old && event_in_ready && !lane_flush_valid;
  assign be_flush = be_purge && be_valid && be_primed && event_in_ready && out_of_reset &&
      !lane_flush_valid && !(tt_head_valid && head_old) && !step_busy && !step.valid;
  assign be_dropped = be_flush;
  assign event_in_valid = (lane_flush_valid && out_of_reset) || head_flush || be_flush;

  always_comb begin
    if (lane_flush_valid) begin
      event_in = lane_flush;
    end else if (tt_head_valid && head_old) begin
      event_in.stream = tt_head.stream;
      event_in.len = tt_head.len;
      event_in.seq_state = tt_head.seq_state;
      event_in.replay = tt_head.replay;
      event_in.be = 1'b0;
    end else begin
      event_in.stream = be_head.stream;
      event_in.len = be_head.len;
      event_in.seq_state = be_head.seq_state;
      event_in.replay = 1'b0;
      event_in.be = 1'b1;
    end
  end

  stg_fifo #(
      .T(stg_flush_evt_t),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (event_in_valid),
      .in_ready (event_in_ready),
      .in_data  (event_in),
      .out_valid(event_valid),
      .out_ready(event_pop),
      .out_data (event_out),
      .count    (event_count)
  );

  // Each event goes to the statistics and the rewind queue in the same cycle. A replay frame has
  // no stream state to rewind, so it is kept out of the queue.
  assign flush_evt_valid = event_valid && !rewind_full;
  assign flush_evt = event_out;
  assign event_pop = flush_evt_valid && flush_evt_ready;
  assign rewind_push = event_pop && !event_out.replay;

  stg_stage_rewind #(
      .DEPTH(REWIND_DEPTH)
  ) u_rewind (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rewind_push),
      .push      (event_out),
      .full      (rewind_full),
      .out_valid (rewind_valid),
      .out       (rewind),
      .out_ready (rewind_ready),
      .empty     (rewind_empty),
      .tt_queued (tt_rewinds_queued)
  );

  // background quiet
  // The flag is registered from the state of the cycle before, so whatever enters the buffer or
  // the event queue in that cycle clears it too. Its upstream holder, the lane, lets go in the
  // same edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_quiet <= 1'b0;
    end else begin
      be_quiet <= be_empty && !(rec_valid && rec.be) && !event_valid && !event_in_valid &&
          rewind_empty;
    end
  end

  // sequence state
  // The end is decided from this cycle's inputs and shown one cycle later, and a step in that
  // cycle withholds it, so the calendar never sees rewind_done together with a new event word.
  assign sequence_end = busy && !step.valid && !strm_old_tt && !lane_old_tt && !lane_flush_valid &&
      (old_records == '0) && !rec_old && !event_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      busy <= step.valid || (busy && !sequence_end);
      done <= sequence_end;
    end
  end

  assign rewind_done = done && !step.valid;
  assign step_busy   = busy || done;

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  port_in_range :
  assert property (@(posedge clk) PORT < CFG.ports)
  else $error("stg_stage: PORT %0d outside the build", PORT);

  // a smaller buffer of a power of two lines takes the line numbers modulo its size
  buffer_lines_fit :
  assert property (@(posedge clk) LINES <= (1 << LINE_W) && $onehot(LINES))
  else $error("stg_stage: %0d lines per buffer, line field holds %0d", LINES, 1 << LINE_W);

  one_buffer_streams :
  assert property (@(posedge clk) disable iff (!rst_n) !(tt_word_valid && be_word_valid))
  else $error("stg_stage: both buffers stream at once");

  one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(tt_start && be_start))
  else $error("stg_stage: two frames started in one word");

  be_not_over_due_tt :
  assert property (@(posedge clk) disable iff (!rst_n) be_start |-> !tt_due)
  else $error("stg_stage: background frame started over a due frame");

  logic       launched_on_time;
  logic       within_word;
  logic       alloc_waits;
  logic       alloc_kept;
  stg_alloc_t alloc_last;

  always_ff @(posedge clk) alloc_last <= alloc;

  assign alloc_waits = alloc_valid && !alloc_ready;
  // a time-triggered request may replace a waiting background one, never the reverse
  assign alloc_kept = alloc_valid && ((alloc == alloc_last) || (!alloc.be && alloc_last.be));
  assign launched_on_time = launch_valid && !launch.rec.be && !launch.late;
  assign within_word = time_ge(launch.rec.sched, launch.launch);

  alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_waits |=> alloc_kept)
  else $error("stg_stage: space request changed before it was granted");

  late_only_when_past :
  assert property (@(posedge clk) disable iff (!rst_n) launched_on_time |-> within_word)
  else $error("stg_stage: on-time launch before its scheduled word");

  // step sequence
  localparam int unsigned STEP_BOUND = 2000;

  logic [31:0] sequence_cycles;
  logic [31:0] flushes_taken;
  logic [31:0] events_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_cycles <= '0;
      flushes_taken <= '0;
      events_sent <= '0;
    end else begin
      if (step.valid) begin
        sequence_cycles <= 32'd1;
      end else if (busy) begin
        sequence_cycles <= sequence_cycles + 1'b1;
      end
      flushes_taken <= flushes_taken + 32'(head_flush) + 32'(lane_flush_valid && lane_flush_ready) +
          32'(be_flush);
      events_sent <= events_sent + 32'(event_pop);
    end
  end

  sequence_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) step_busy |-> sequence_cycles <= STEP_BOUND)
  else
    $error(
        "stg_stage: step sequence still running %0d cycles after its event word", sequence_cycles
    );

  no_old_launch :
  assert property (@(posedge clk) disable iff (!rst_n) tt_start |-> !(step_busy && head_old))
  else $error("stg_stage: old frame launched during the step sequence");

  no_start_in_event_word :
  assert property (@(posedge clk) disable iff (!rst_n) step.valid |-> !tt_start)
  else $error("stg_stage: time-triggered frame started in the event word");

  flush_only_old :
  assert property (@(posedge clk) disable iff (!rst_n) head_flush |-> tt_head_valid && head_old)
  else $error("stg_stage: new frame flushed");

  one_event_per_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    flushes_taken == events_sent + 32'(event_count))
  else
    $error(
        "stg_stage: %0d flushes, %0d events sent, %0d queued",
        flushes_taken,
        events_sent,
        event_count
    );

  old_records_counted :
  assert property (@(posedge clk) disable iff (!rst_n) old_records <= tt_records)
  else $error("stg_stage: %0d old records of %0d", old_records, tt_records);

  old_record_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) rec_old |-> busy || step.valid)
  else $error("stg_stage: old record pushed outside a step sequence");

  rewind_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_done |-> !busy ##1 !rewind_done)
  else $error("stg_stage: rewind_done longer than one cycle");

  flush_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_evt_valid && !flush_evt_ready |=> flush_evt_valid && $stable(
      flush_evt
  ))
  else $error("stg_stage: flush event changed while stalled");

  no_replay_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_valid |-> !rewind.replay)
  else $error("stg_stage: rewind sent for a replay frame");

  // background flush
  no_grant_while_purging :
  assert property (@(posedge clk) disable iff (!rst_n) be_purge |-> !be_grant)
  else $error("stg_stage: background start granted while the port purges");

  be_events_while_purging :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_in_valid && event_in_ready && event_in.be |-> be_purge)
  else $error("stg_stage: background flush event outside a purge");

  be_quiet_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_quiet |-> be_empty && !event_valid && rewind_empty)
  else $error("stg_stage: background quiet while a record, event or rewind is held");

  be_flush_outside_step :
  assert property (@(posedge clk) disable iff (!rst_n) be_flush |-> !step_busy && !step.valid)
  else $error("stg_stage: background head flushed during a step sequence");

  be_flush_not_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(be_flush && be_start))
  else $error("stg_stage: background head flushed and started in one cycle");

  be_flush_only_primed :
  assert property (@(posedge clk) disable iff (!rst_n) be_flush |-> be_valid && be_primed)
  else $error("stg_stage: background head flushed before it was primed");

  one_flush_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {head_flush, lane_flush_valid && lane_flush_ready, be_flush}
  ))
  else $error("stg_stage: two flushes taken in one cycle");

  background_rewound :
  assert property (@(posedge clk) disable iff (!rst_n) event_pop && event_out.be |-> rewind_push)
  else $error("stg_stage: background flush event left out of the rewind queue");

  background_event_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_evt_valid && flush_evt.be |-> !flush_evt.replay)
  else $error("stg_stage: background flush event with the replay bit");

  lane_be_discard_while_purging :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_flush_valid && lane_flush.be |-> be_purge)
  else $error("stg_stage: lane discarded a background job outside a purge");

  lane_discard_not_replay :
  assert property (@(posedge clk) disable iff (!rst_n) lane_flush_valid |-> !lane_flush.replay)
  else $error("stg_stage: lane reported a discarded replay job as flushed");

  lane_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_flush_valid && !lane_flush_ready |=> lane_flush_valid && $stable(
      lane_flush
  ))
  else $error("stg_stage: lane discard changed while stalled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
