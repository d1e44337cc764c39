module fv_stage_flush #(
  parameter int unsigned LINES = 8,
  localparam int unsigned ADDR_W = $clog2(LINES)
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        new_frame,
  input logic                        be_choice,
  input logic [stg_pkg::LEN_W-1:0]   len_choice,
  input logic                        write_choice,
  input logic                        push_choice,
  input logic [3:0]                  sched_choice,
  input logic                        start_ok_choice,
  input logic                        grant_choice,
  input logic                        purge_choice,
  input logic                        step_choice,
  input logic                        discard_choice,
  input logic                        discard_be_choice,
  input logic                        old_tt_choice,
  input logic                        stat_ready,
  input logic                        rewind_ready_choice,
  input logic                        pick
);

  import stg_pkg::*;

  localparam int unsigned WORDS_W = LEN_W - 2;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned EVENT_DEPTH = 2;

  function automatic stg_cfg_t small_cfg();
    stg_cfg_t cfg;
    cfg = STG_CFG_FULL;
    cfg.ports = 1;
    cfg.stage_bytes = LINES * LINE_DATA_W / 8;
    return cfg;
  endfunction

  localparam stg_cfg_t CFG = small_cfg();

  typedef enum logic [1:0] {
    LANE_IDLE  = 2'd0,
    LANE_ALLOC = 2'd1,
    LANE_WRITE = 2'd2,
    LANE_PUSH  = 2'd3
  } lane_state_e;

  // lines hold len - 4 bytes, the fcs is added at egress
  function automatic logic [ADDR_W:0] frame_lines(logic [LEN_W-1:0] len);
    return (ADDR_W + 1)'((32'(len) - 4 + 15) / 16);
  endfunction

  function automatic logic [WORDS_W-1:0] frame_words(logic [LEN_W-1:0] len);
    return WORDS_W'((32'(len) - 4 + 7) / 8);
  endfunction

  logic                alloc_valid;
  stg_alloc_t          alloc;
  logic                alloc_ready;
  logic [LINE_W-1:0]   alloc_start;
  logic                line_valid;
  stg_line_t           line;
  logic                rec_valid;
  stg_rec_t            rec;
  stg_time_t           tl;
  stg_time_t           tl_next;
  stg_step_t           step;
  logic                launch_valid;
  stg_launch_t         launch;
  logic                word_valid;
  logic [WIRE_W-1:0]   word;
  logic                mac_start_ok;
  stg_next_t           stage_next;
  logic                be_head_valid;
  logic [LEN_W-1:0]    be_head_len;
  logic [SLOT_W-1:0]   be_head_slot;
  logic                be_grant;
  logic                be_start;
  logic                be_purge;
  logic                be_dropped;
  logic                be_quiet;
  logic                frame_start;
  logic [LEN_W-1:0]    frame_len;
  logic                lane_flush_valid;
  stg_flush_evt_t      lane_flush;
  logic                lane_flush_ready;
  logic                flush_evt_valid;
  stg_flush_evt_t      flush_evt;
  logic                flush_evt_ready;
  logic                rewind_valid;
  stg_flush_evt_t      rewind;
  logic                rewind_ready;
  logic                rewind_done;
  logic                step_busy;
  logic                lane_old;

  stg_stage #(
    .CFG(CFG),
    .PORT(0),
    .REWIND_DEPTH(4)
  ) u_stage (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc(alloc),
    .alloc_ready(alloc_ready),
    .alloc_start(alloc_start),
    .line_valid(line_valid),
    .line(line),
    .rec_valid(rec_valid),
    .rec(rec),
    .tl(tl),
    .tl_next(tl_next),
    .step(step),
    .launch_valid(launch_valid),
    .launch(launch),
    .word_valid(word_valid),
    .word(word),
    .mac_start_ok(mac_start_ok),
    .stage_next(stage_next),
    .be_head_valid(be_head_valid),
    .be_head_len(be_head_len),
    .be_head_slot(be_head_slot),
    .be_grant(be_grant),
    .be_start(be_start),
    .be_purge(be_purge),
    .be_dropped(be_dropped),
    .be_quiet(be_quiet),
    .frame_start(frame_start),
    .frame_len(frame_len),
    .strm_old_tt(old_tt_choice),
    .lane_old_tt(lane_old),
    .lane_flush_valid(lane_flush_valid),
    .lane_flush(lane_flush),
    .lane_flush_ready(lane_flush_ready),
    .flush_evt_valid(flush_evt_valid),
    .flush_evt(flush_evt),
    .flush_evt_ready(flush_evt_ready),
    .rewind_valid(rewind_valid),
    .rewind(rewind),
    .rewind_ready(rewind_ready),
    .rewind_done(rewind_done),
    .step_busy(step_busy)
  );

  // start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // time, steps and the ends that take events
  logic [5:0]         now;
  logic [EPOCH_W-1:0] epoch_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      epoch_now <= '0;
    end else begin
      now <= now + 1'b1;
      if (step_choice) begin
        epoch_now <= epoch_now + 1'b1;
      end
    end
  end

  assign tl = '{sec: '0, ns: NS_W'(now)};
  assign tl_next = '{sec: '0, ns: NS_W'(now) + 1'b1};
  assign step.valid = step_choice;
  assign step.epoch = epoch_now + 1'b1;
  assign flush_evt_ready = stat_ready;
  assign rewind_ready = rewind_ready_choice;

  // The background unit starts a purge at any time, grants no start while it runs, and ends it
  // in the first cycle in which the lane holds no background work and the stage is quiet.
  logic lane_be_idle;
  logic purge_next;

  assign purge_next = be_purge ? !(lane_be_idle && be_quiet) : purge_choice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_purge <= 1'b0;
    end else begin
      be_purge <= purge_next;
    end
  end

  assign be_grant = grant_choice && !be_purge;

  // lane: one frame of either class at a time, lines in order, record last. Every line of a frame
  // holds the frame's tag in both halves, so every word on the wire names its frame. A
  // time-triggered frame carries the epoch in which it was started, and the lane reports it as old
  // while it builds it after a step.
  lane_state_e       lane_state;
  logic              lane_be;
  logic [EPOCH_W-1:0] frame_epoch;
  logic              alloc_clear;
  logic [LEN_W-1:0]  len;
  logic [ADDR_W-1:0] base;
  logic [ADDR_W:0]   written;
  logic [TAG_W-1:0]  tag;
  logic [TAG_W-1:0]  next_tag;

  assign alloc_valid = (lane_state == LANE_ALLOC) && alloc_clear;
  assign alloc.be = lane_be;
  assign alloc.lines = (LINE_W + 1)'(frame_lines(len));
  assign line_valid = (lane_state == LANE_WRITE) && write_choice && (written < frame_lines(len));
  assign line.be = lane_be;
  assign line.line = LINE_W'(base + ADDR_W'(written));
  assign line.data = {WIRE_W'(tag), WIRE_W'(tag)};
  assign rec_valid = (lane_state == LANE_PUSH) && push_choice;

  always_comb begin
    rec = '0;
    rec.be = lane_be;
    rec.start = LINE_W'(base);
    rec.len = len;
    rec.sched = '{sec: '0, ns: NS_W'(sched_choice)};
    rec.stream = STREAM_W'(tag);
    rec.seq = SEQ_W'(tag);
    rec.seq_state.seq = SEQ_W'(tag);
    rec.epoch = frame_epoch;
  end

  assign lane_old = (lane_state != LANE_IDLE) && !lane_be && (frame_epoch != epoch_now);

`ifdef FORMAL
  assign alloc_clear = 1'b1;
`else
  // The simulation twin keeps the lane off places whose old copy still waits in a prefetch. The
  // buffers' own line marks keep one bit a place, so a skip over such a place clears the mark of
  // the old copy and the drop of that copy is then reported. Such a request is always granted at
  // once, so it never has to be held.
  assign alloc_clear = lane_be ?
      32'(u_stage.u_be.free_lines) >= 32'(frame_lines(len)) + 32'(u_stage.u_be.ahead) :
      32'(u_stage.u_tt.free_lines) >= 32'(frame_lines(len)) + 32'(u_stage.u_tt.ahead);
`endif

  always_comb begin
    if (lane_state == LANE_IDLE && new_frame) begin
      assume (32'(len_choice) >= LEN_RUNT && 32'(len_choice) <= 16 * LINES + 4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_state <= LANE_IDLE;
      lane_be <= 1'b0;
      frame_epoch <= '0;
      len <= LEN_W'(LEN_MIN);
      base <= '0;
      written <= '0;
      tag <= '0;
      next_tag <= TAG_W'(1);
    end else begin
      case (lane_state)
        LANE_IDLE: begin
          // a background job that had not asked for lines before the purge is discarded instead
          if (new_frame && !(be_choice && be_purge)) begin
            lane_be <= be_choice;
            frame_epoch <= epoch_now;
            len <= len_choice;
            tag <= next_tag;
            next_tag <= (next_tag == '1) ? TAG_W'(1) : next_tag + 1'b1;
            lane_state <= LANE_ALLOC;
          end
        end
        LANE_ALLOC: begin
          if (alloc_valid && alloc_ready) begin
            base <= ADDR_W'(alloc_start);
            written <= '0;
            lane_state <= LANE_WRITE;
          end
        end
        LANE_WRITE: begin
          if (line_valid) begin
            written <= written + 1'b1;
          end
          if (written == frame_lines(len)) begin
            lane_state <= LANE_PUSH;
          end
        end
        default: begin
          if (rec_valid) begin
            lane_state <= LANE_IDLE;
          end
        end
      endcase
    end
  end

  // lane discards, of stream 0, which no built frame carries, background ones only while purging
  logic lane_flush_be;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_flush_valid <= 1'b0;
      lane_flush_be <= 1'b0;
    end else if (lane_flush_valid) begin
      lane_flush_valid <= !lane_flush_ready;
    end else begin
      lane_flush_valid <= discard_choice;
      lane_flush_be <= discard_be_choice && be_purge && purge_next;
    end
  end

  always_comb begin
    lane_flush = '0;
    lane_flush.len = LEN_W'(LEN_MIN);
    lane_flush.be = lane_flush_be;
  end

  assign lane_be_idle = !((lane_state != LANE_IDLE) && lane_be) &&
      !(lane_flush_valid && lane_flush_be);

  // mac: a frame starts once the previous one has streamed its words
  logic [WORDS_W-1:0] words_left;

  assign mac_start_ok = start_ok_choice && words_left <= WORDS_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left <= '0;
    end else if (frame_start) begin
      words_left <= frame_words(frame_len);
    end else if (word_valid) begin
      words_left <= words_left - 1'b1;
    end
  end

  // One background frame, picked when its record is pushed, is followed to the wire or to its
  // flush. Once flushed, no word with its tag may reach the wire and exactly one event with its
  // row and the background bit must come out, until the tag comes round again.
  typedef enum logic [1:0] {
    WATCH_IDLE    = 2'd0,
    WATCH_HELD    = 2'd1,
    WATCH_FLUSHED = 2'd2
  } watch_state_e;

  watch_state_e      watch;
  logic [TAG_W-1:0]  watch_tag;
  logic [LEN_W-1:0]  watch_len;
  logic              watch_at_head;
  logic              watch_dropped;
  logic              watch_event_out;
  logic [1:0]        watch_events;
  logic [1:0]        watch_queued;
  logic              watch_word;
  logic              tag_reused;
  stg_seq_state_t    watch_row;
  logic              be_flush_seen;

  assign watch_at_head = be_head_valid && (u_stage.be_head.stream == STREAM_W'(watch_tag));
  assign watch_dropped = (watch == WATCH_HELD) && watch_at_head && be_dropped;
  assign watch_event_out = (watch != WATCH_IDLE) && flush_evt_valid && flush_evt_ready && flush_evt.be
                        && (flush_evt.stream == STREAM_W'(watch_tag));
  assign watch_word = (watch == WATCH_FLUSHED) && word_valid && (word == WIRE_W'(watch_tag));
  assign tag_reused = (lane_state == LANE_IDLE) && new_frame && (next_tag == watch_tag);

  always_comb begin
    watch_row = '0;
    watch_row.seq = SEQ_W'(watch_tag);
  end

  always_comb begin
    watch_queued = '0;
    for (int i = 0; i < EVENT_DEPTH; i++) begin
      if (i < int'(u_stage.u_events.count)) begin
        if (u_stage.u_events.mem[1'(32'(u_stage.u_events.rd_ptr) + i)].be
            && u_stage.u_events.mem[1'(32'(u_stage.u_events.rd_ptr) + i)].stream
               == STREAM_W'(watch_tag)) begin
          watch_queued = watch_queued + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch <= WATCH_IDLE;
      watch_tag <= '0;
      watch_len <= '0;
      watch_events <= '0;
      be_flush_seen <= 1'b0;
    end else begin
      if (be_dropped) begin
        be_flush_seen <= 1'b1;
      end
      if (watch_event_out) begin
        watch_events <= watch_events + 1'b1;
      end
      case (watch)
        WATCH_IDLE: begin
          if (rec_valid && lane_be && pick) begin
            watch <= WATCH_HELD;
            watch_tag <= tag;
            watch_len <= len;
            watch_events <= '0;
          end
        end
        WATCH_HELD: begin
          if (tag_reused || (watch_at_head && be_start)) begin
            watch <= WATCH_IDLE;
          end else if (watch_dropped) begin
            watch <= WATCH_FLUSHED;
          end
        end
        default: begin
          if (tag_reused) begin
            watch <= WATCH_IDLE;
          end
        end
      endcase
    end
  end

  // flushes of the three kinds against the events sent and queued
  logic [COUNT_W-1:0] flushes;
  logic [COUNT_W-1:0] events;
  logic               lane_taken;

  assign lane_taken = lane_flush_valid && lane_flush_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushes <= '0;
      events <= '0;
    end else begin
      flushes <= flushes + COUNT_W'(u_stage.head_flush) + COUNT_W'(lane_taken)
               + COUNT_W'(be_dropped);
      events <= events + COUNT_W'(flush_evt_valid && flush_evt_ready);
    end
  end

  // proof properties
  always_comb begin
    if (rst_n && started) begin
      dropped_words_never_sent : assert (!watch_word);
      dropped_head_one_event : assert (
        (watch != WATCH_HELD || (watch_events == '0 && watch_queued == '0))
        && (watch != WATCH_FLUSHED || 32'(watch_events) + 32'(watch_queued) == 1));
      dropped_event_row : assert (!watch_event_out
        || (watch == WATCH_FLUSHED && flush_evt.len == watch_len && !flush_evt.replay
            && flush_evt.seq_state == watch_row));
      one_event_per_flush : assert (flushes == events + COUNT_W'(u_stage.u_events.count));
      drop_only_when_purging : assert (!be_dropped || be_purge);
      no_start_while_purging : assert (!(be_start && be_purge));
      drop_waits_for_flushes : assert (!(be_dropped && (u_stage.head_flush || lane_taken)));
      dropped_event_rewound : assert (!watch_event_out || u_stage.rewind_push);
      quiet_means_empty : assert (!be_quiet || (u_stage.u_be.empty && u_stage.u_events.count == '0
                                                && u_stage.u_rewind.empty && watch != WATCH_HELD));
    end
  end

  // reach of the bounded proof
  always_comb begin
    if (rst_n && started) begin
      watched_dropped : cover (watch == WATCH_FLUSHED);
      watched_event_sent : cover (watch_event_out);
      start_after_drop : cover (be_start && be_flush_seen);
      drop_waits_for_tt : cover (be_purge && be_head_valid && u_stage.be_primed && u_stage.head_flush);
      drop_waits_for_lane : cover (be_purge && be_head_valid && u_stage.be_primed && lane_taken);
      purge_ended : cover (be_purge && lane_be_idle && be_quiet && be_flush_seen);
    end
  end

`ifndef FORMAL
  dropped_words_never_sent_sva :
  assert property (@(posedge clk) disable iff (!rst_n) !watch_word);

  dropped_head_one_event_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (watch == WATCH_HELD |-> watch_events == '0 && watch_queued == '0)
    and (watch == WATCH_FLUSHED |-> 32'(watch_events) + 32'(watch_queued) == 1));

  dropped_event_row_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    watch_event_out |-> watch == WATCH_FLUSHED && flush_evt.len == watch_len && !flush_evt.replay
                        && flush_evt.seq_state == watch_row);

  one_event_per_flush_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    flushes == events + COUNT_W'(u_stage.u_events.count));

  drop_rules_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_dropped |-> be_purge && !be_start && !u_stage.head_flush && !lane_taken);

  no_start_while_purging_sva :
  assert property (@(posedge clk) disable iff (!rst_n) !(be_start && be_purge));

  dropped_event_rewound_sva :
  assert property (@(posedge clk) disable iff (!rst_n) watch_event_out |-> u_stage.rewind_push);

  quiet_means_empty_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_quiet |-> u_stage.u_be.empty && u_stage.u_events.count == '0 && u_stage.u_rewind.empty
                 && watch != WATCH_HELD);
`endif

endmodule
