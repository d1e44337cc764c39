module fv_stage #(
  parameter int unsigned LINES = 8,
  parameter int unsigned SETTLE = 12,
  localparam int unsigned ADDR_W = $clog2(LINES)
) (
  input logic                            clk,
  input logic                            rst_n,
  input logic                            new_frame,
  input logic [stg_pkg::LEN_W-1:0]       len_choice,
  input logic                            write_choice,
  input logic [ADDR_W-1:0]               offset_choice,
  input logic [stg_pkg::LINE_DATA_W-1:0] data_choice,
  input logic                            push_choice,
  input stg_pkg::stg_rec_t               rec_choice,
  input logic                            start_choice,
  input logic                            flush_choice,
  input logic                            pick
);

  import stg_pkg::*;

  localparam int unsigned WORDS_W = LEN_W - 2;
  localparam int unsigned COUNT_W = 4;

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

  logic                   alloc_valid;
  logic [ADDR_W:0]        alloc_lines;
  logic                   alloc_ready;
  logic [ADDR_W-1:0]      alloc_start;
  logic                   line_valid;
  logic [LINE_DATA_W-1:0] line_data;
  logic [ADDR_W-1:0]      line_addr;
  logic                   rec_valid;
  stg_rec_t               rec;
  logic                   head_valid;
  stg_rec_t               head;
  logic                   head_primed;
  logic                   queue_valid;
  stg_time_t              queue_sched;
  logic                   start;
  logic                   head_flush;
  logic                   word_valid;
  logic [WIRE_W-1:0]      word;

  stg_stage_buf #(
    .LINES(LINES)
  ) u_buf (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_lines(alloc_lines),
    .alloc_ready(alloc_ready),
    .alloc_start(alloc_start),
    .line_valid(line_valid),
    .line_addr(line_addr),
    .line_data(line_data),
    .rec_valid(rec_valid),
    .rec(rec),
    .head_valid(head_valid),
    .head(head),
    .head_primed(head_primed),
    .queue_valid(queue_valid),
    .queue_sched(queue_sched),
    .start(start),
    .head_flush(head_flush),
    .word_valid(word_valid),
    .word(word)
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

  // lane: one frame at a time, every reserved line written once in any order, record last
  lane_state_e      lane_state;
  logic [LEN_W-1:0] len;
  logic [ADDR_W-1:0] base;
  logic [LINES-1:0] written;
  logic [LINES-1:0] frame_mask;
  logic             all_written;

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      frame_mask[i] = (32'(i) < 32'(frame_lines(len)));
    end
  end

  assign all_written = (written == frame_mask);
  assign alloc_valid = (lane_state == LANE_ALLOC);
  assign alloc_lines = frame_lines(len);
  assign line_valid = (lane_state == LANE_WRITE) && write_choice && !all_written
                   && frame_mask[offset_choice] && !written[offset_choice];
  assign line_addr = base + offset_choice;
  assign rec_valid = (lane_state == LANE_PUSH) && push_choice;

  always_comb begin
    rec = rec_choice;
    rec.start = LINE_W'(base);
    rec.len = len;
  end

  always_comb begin
    if (lane_state == LANE_IDLE && new_frame) begin
      assume (32'(len_choice) >= LEN_RUNT && 32'(len_choice) <= 16 * LINES + 4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_state <= LANE_IDLE;
      len <= LEN_W'(LEN_MIN);
      base <= '0;
      written <= '0;
    end else begin
      case (lane_state)
        LANE_IDLE: begin
          if (new_frame) begin
            len <= len_choice;
            lane_state <= LANE_ALLOC;
          end
        end
        LANE_ALLOC: begin
          if (alloc_ready) begin
            base <= alloc_start;
            written <= '0;
            lane_state <= LANE_WRITE;
          end
        end
        LANE_WRITE: begin
          if (line_valid) begin
            written[offset_choice] <= 1'b1;
          end
          if (all_written) begin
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

  // egress: a head starts once the previous frame has streamed its words, and any head, primed
  // or not, can be flushed in any cycle in which it does not start
  logic [WORDS_W-1:0] words_left;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] stored;

  assign start = head_valid && head_primed && start_choice && !flush_choice
              && words_left <= WORDS_W'(1);
  assign head_flush = head_valid && flush_choice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left <= '0;
      held <= '0;
    end else begin
      if (start) begin
        words_left <= frame_words(head.len);
      end else if (word_valid) begin
        words_left <= words_left - 1'b1;
      end
      held <= held + COUNT_W'(rec_valid) - COUNT_W'(start) - COUNT_W'(head_flush);
    end
  end

  // records the buffer holds, for pushed = launched + flushed + held
  assign stored = COUNT_W'(u_buf.head_valid) + COUNT_W'(u_buf.ram_read_q)
               + COUNT_W'(u_buf.ram_count) + COUNT_W'(u_buf.pq_count);

  // One line, picked when it is written, is followed with its frame's record to the wire. The
  // line of a followed frame that is flushed must not reach the wire until its place is written
  // again.
  typedef enum logic [2:0] {
    TRACK_IDLE    = 3'd0,
    TRACK_BUILD   = 3'd1,
    TRACK_HELD    = 3'd2,
    TRACK_WIRE    = 3'd3,
    TRACK_FLUSHED = 3'd4
  } track_state_e;

  track_state_e          track;
  logic [ADDR_W-1:0]     track_offset;
  logic [ADDR_W-1:0]     track_addr;
  logic [LINE_DATA_W-1:0] track_data;
  stg_rec_t              track_rec;
  logic [COUNT_W-1:0]    ahead;
  logic [WORDS_W-1:0]    word_index;
  logic                  track_start;
  logic                  track_leaves;
  logic                  track_done;
  logic                  flush_seen;
  logic                  after_flush;
  logic                  low_word;
  logic                  high_word;
  logic                  flushed_word;
  logic                  other_word;

  assign track_start = (track == TRACK_HELD) && start && ahead == '0;
  assign track_leaves = (track == TRACK_HELD) && (start || head_flush) && ahead == '0;
  assign track_done = (track == TRACK_WIRE) && word_valid
                   && word_index == frame_words(track_rec.len) - 1'b1;

  // only the picked line carries data, the others are written as zero. the buffer never looks at
  // line data, so following one nonzero line covers every value
  assign line_data = (track == TRACK_IDLE && pick) ? data_choice : '0;
  assign low_word = (track == TRACK_WIRE) && word_valid && word_index == WORDS_W'(2 * track_offset);
  assign high_word = (track == TRACK_WIRE) && word_valid
                  && word_index == WORDS_W'(2 * track_offset + 1);
  assign other_word = (track == TRACK_WIRE) && word_valid && !low_word && !high_word;
  assign flushed_word = (track == TRACK_FLUSHED) && word_valid
                     && (word == track_data[WIRE_W-1:0]
                         || word == track_data[LINE_DATA_W-1:WIRE_W]);

  // The proof fixes the followed line to two distinct nonzero halves, which is enough because the
  // buffer never looks at data, and keeps the solver off 128 free bits a step.
  always_comb begin
    if (track == TRACK_IDLE && pick) begin
      assume (data_choice[WIRE_W-1:0] != '0 && data_choice[LINE_DATA_W-1:WIRE_W] != '0);
`ifdef FORMAL
      assume (data_choice == {WIRE_W'(2), WIRE_W'(1)});
`endif
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track <= TRACK_IDLE;
      track_offset <= '0;
      track_addr <= '0;
      track_data <= '0;
      track_rec <= '0;
      ahead <= '0;
      word_index <= '0;
      flush_seen <= 1'b0;
      after_flush <= 1'b0;
    end else begin
      if (head_flush) begin
        flush_seen <= 1'b1;
      end
      case (track)
        TRACK_IDLE: begin
          if (line_valid && pick) begin
            track <= TRACK_BUILD;
            track_offset <= offset_choice;
            track_addr <= line_addr;
            track_data <= data_choice;
          end
        end
        TRACK_BUILD: begin
          if (rec_valid) begin
            track <= TRACK_HELD;
            track_rec <= rec;
            ahead <= held - COUNT_W'(start) - COUNT_W'(head_flush);
          end
        end
        TRACK_HELD: begin
          if (start || head_flush) begin
            ahead <= ahead - 1'b1;
          end
          if (track_leaves) begin
            track <= start ? TRACK_WIRE : TRACK_FLUSHED;
            word_index <= '0;
            after_flush <= flush_seen;
          end
        end
        TRACK_WIRE: begin
          if (word_valid) begin
            word_index <= word_index + 1'b1;
            if (track_done) begin
              track <= TRACK_IDLE;
            end
          end
        end
        default: begin
          if (line_valid && line_addr == track_addr) begin
            track <= TRACK_IDLE;
          end
        end
      endcase
    end
  end

  // bounded progress: a held frame with an idle wire is primed at the head within SETTLE cycles
  // of the last flush
  logic [4:0] waiting;
  logic       stalled;

  assign stalled = held != '0 && words_left == '0 && !(head_valid && head_primed) && !head_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
    end else if (stalled) begin
      waiting <= waiting + 5'(waiting != '1);
    end else begin
      waiting <= '0;
    end
  end

  // proof properties
  always_comb begin
    if (rst_n && started) begin
      frames_bounded : assert (32'(held) <= LINES / 4);
      tracked_still_held : assert (track != TRACK_HELD || ahead < held);
      records_conserved : assert (held == stored);
      record_in_order : assert (!track_leaves || head == track_rec);
      flushed_line_not_streamed : assert (!flushed_word);
      line_low_word : assert (!low_word || word == track_data[WIRE_W-1:0]);
      line_high_word : assert (!high_word || word == track_data[LINE_DATA_W-1:WIRE_W]);
      line_not_repeated : assert (!other_word || word == '0);
      no_word_between_frames : assert (!word_valid || words_left != '0);
      head_in_time : assert (32'(waiting) <= SETTLE);
    end
  end

  // Invariants of the buffer, meant to strengthen a proof by induction. The lines from the
  // prefetch head on are the rest of the active frame, then the lines still to drop, then the
  // frames of the queued records, then the frame the lane is building.
  localparam int unsigned QUEUE_SLOTS = 2;
  localparam int unsigned PREFETCH_LINES = 4;

  logic [ADDR_W-1:0]  stream_ptr;
  logic [ADDR_W+2:0]  queued_lines;
  logic [ADDR_W-1:0]  queue_end;
  logic [ADDR_W:0]    lane_lines;
  stg_rec_t           queued [QUEUE_SLOTS];
  logic [2:0]         stored_slots;
  logic               queue_chained;
  logic               queue_lengths;
  logic               tracked_queued;
  logic               lines_in_place;
  logic               fetch_in_place;

  function automatic stg_rec_t queue_slot(int unsigned slot);
    int unsigned position;
    position = slot;
    if (u_buf.head_valid) begin
      if (position == 0) begin
        return u_buf.head;
      end
      position--;
    end
    if (u_buf.ram_read_q) begin
      if (position == 0) begin
        return u_buf.ram_rdata;
      end
      position--;
    end
    if (position < 32'(u_buf.ram_count)) begin
      return u_buf.u_records.g_flops.mem[1'(32'(u_buf.ram_rd) + position)];
    end
    position -= 32'(u_buf.ram_count);
    return u_buf.u_push_queue.mem[1'(32'(u_buf.u_push_queue.rd_ptr) + position)];
  endfunction

  // the line a place holds now, with a queued bank write applied
  function automatic logic [LINE_DATA_W-1:0] line_held(logic [ADDR_W-1:0] place);
    logic [LINE_DATA_W-1:0] held_data;
    if (place[0]) begin
      held_data = u_buf.g_bank[1].u_bank.g_flops.mem[place[ADDR_W-1:1]];
      if (u_buf.g_bank[1].u_write_queue.count != '0
          && u_buf.g_bank[1].u_write_queue.mem[u_buf.g_bank[1].u_write_queue.rd_ptr].addr
             == place[ADDR_W-1:1]) begin
        held_data = u_buf.g_bank[1].u_write_queue.mem[u_buf.g_bank[1].u_write_queue.rd_ptr].data;
      end
    end else begin
      held_data = u_buf.g_bank[0].u_bank.g_flops.mem[place[ADDR_W-1:1]];
      if (u_buf.g_bank[0].u_write_queue.count != '0
          && u_buf.g_bank[0].u_write_queue.mem[u_buf.g_bank[0].u_write_queue.rd_ptr].addr
             == place[ADDR_W-1:1]) begin
        held_data = u_buf.g_bank[0].u_write_queue.mem[u_buf.g_bank[0].u_write_queue.rd_ptr].data;
      end
    end
    return held_data;
  endfunction

  // only the followed line carries data, found by its distance from the prefetch head, because
  // its place can already hold a line of a later frame
  int tracked_distance;

  always_comb begin
    tracked_distance = -1;
    if (track == TRACK_HELD) begin
      tracked_distance = int'(u_buf.active_lines) + int'(u_buf.drop_lines) + int'(track_offset);
      if (ahead != '0) begin
        tracked_distance += int'(frame_lines(queued[0].len));
      end
    end else if (track == TRACK_WIRE) begin
      tracked_distance = int'(track_offset) + int'(u_buf.active_lines)
                       - int'(frame_lines(track_rec.len));
    end
  end

  assign stream_ptr = u_buf.read_ptr - ADDR_W'(u_buf.ahead);
  assign stored_slots = 3'(stored);
  assign lane_lines = (lane_state == LANE_WRITE || lane_state == LANE_PUSH) ? frame_lines(len) : '0;

  always_comb begin
    for (int slot = 0; slot < QUEUE_SLOTS; slot++) begin
      queued[slot] = queue_slot(slot);
    end
  end

  always_comb begin
    logic [ADDR_W-1:0] next_start;
    next_start = stream_ptr + ADDR_W'(u_buf.active_lines) + ADDR_W'(u_buf.drop_lines);
    queue_chained = 1'b1;
    queue_lengths = 1'b1;
    queued_lines = '0;
    for (int slot = 0; slot < QUEUE_SLOTS; slot++) begin
      if (slot < int'(stored_slots)) begin
        queue_chained &= (ADDR_W'(queued[slot].start) == next_start);
        queue_lengths &= (32'(queued[slot].len) >= LEN_RUNT && 32'(queued[slot].len) <= 16 * LINES + 4);
        next_start = next_start + ADDR_W'(frame_lines(queued[slot].len));
        queued_lines = queued_lines + (ADDR_W + 3)'(frame_lines(queued[slot].len));
      end
    end
    queue_end = next_start;
  end

  assign tracked_queued = (track != TRACK_HELD)
                       || (ahead < COUNT_W'(QUEUE_SLOTS) && queued[ahead[0]] == track_rec);

  // Every place of the active frame and of the queued frames holds its line, in the prefetch, in
  // the fetch stage or in its bank, and so does every place the lane has written. A skip leaves a
  // gap behind the lines in flight, so those are placed by their own tags.
  logic [ADDR_W-1:0] active_ptr;

  assign active_ptr = ADDR_W'(track_rec.start) + ADDR_W'(frame_lines(track_rec.len))
                    - ADDR_W'(u_buf.active_lines);

  always_comb begin
    lines_in_place = 1'b1;
    for (int distance = 0; distance < LINES + PREFETCH_LINES; distance++) begin
      logic [ADDR_W-1:0]      place;
      logic [LINE_DATA_W-1:0] data;
      logic [LINE_DATA_W-1:0] expected;
      logic                   active_place;
      logic                   queued_place;
      active_place = (distance < int'(u_buf.active_lines));
      queued_place = (distance >= int'(u_buf.active_lines) + int'(u_buf.drop_lines))
                  && (distance < int'(u_buf.active_lines) + int'(u_buf.drop_lines) + int'(queued_lines));
      if (distance < int'(u_buf.pf_count)) begin
        place = u_buf.u_prefetch.mem[2'(32'(u_buf.u_prefetch.rd_ptr) + distance)].addr;
        data = u_buf.u_prefetch.mem[2'(32'(u_buf.u_prefetch.rd_ptr) + distance)].data;
      end else if (u_buf.fetch_valid && distance == int'(u_buf.pf_count)) begin
        place = u_buf.fetch_addr;
        data = u_buf.bank_rdata[u_buf.fetch_bank];
      end else begin
        place = stream_ptr + ADDR_W'(distance);
        data = line_held(place);
      end
      expected = (distance == tracked_distance) ? track_data : '0;
      if (active_place) begin
        lines_in_place &= (data == expected)
                       && (track != TRACK_WIRE || place == active_ptr + ADDR_W'(distance));
      end
      if (queued_place) begin
        lines_in_place &= (data == expected)
                       && (place == stream_ptr + ADDR_W'(distance));
      end
    end
    for (int i = 0; i < LINES; i++) begin
      if (lane_lines != '0 && written[i]) begin
        lines_in_place &= (line_held(base + ADDR_W'(i))
                           == ((track == TRACK_BUILD && i == int'(track_offset)) ? track_data : '0));
      end
    end
  end

  always_comb begin
    fetch_in_place = 1'b1;
    if (u_buf.fetch_valid) begin
      fetch_in_place = (u_buf.fetch_addr == u_buf.read_ptr - 1'b1)
                       && (u_buf.fetch_bank == u_buf.fetch_addr[0]);
    end
  end

  logic inv_space;
  logic inv_queues;
  logic inv_records;
  logic inv_lane;
  logic inv_streaming;
  logic inv_tracked;
  logic inv_lines;
  logic inv_words;

  always_comb begin
    inv_space = (32'(u_buf.free_lines) <= LINES)
             && (ADDR_W'(u_buf.write_ptr - u_buf.read_ptr) == ADDR_W'(LINES - 32'(u_buf.free_lines)))
             && (32'(u_buf.readable) + 32'(lane_lines) == LINES - 32'(u_buf.free_lines))
             && (32'(u_buf.readable) + 32'(u_buf.ahead)
                 == 32'(u_buf.active_lines) + 32'(u_buf.drop_lines) + 32'(queued_lines))
             && (u_buf.out_of_reset || (u_buf.free_lines == (ADDR_W + 1)'(LINES) && held == '0));
    inv_queues = (32'(u_buf.ram_count) <= 2)
              && (u_buf.ram_wr == u_buf.ram_rd + u_buf.ram_count[0])
              && (32'(u_buf.u_push_queue.count) <= 2)
              && (u_buf.u_push_queue.wr_ptr == u_buf.u_push_queue.rd_ptr + u_buf.u_push_queue.count[0])
              && (32'(u_buf.pf_count) <= PREFETCH_LINES)
              && (u_buf.u_prefetch.wr_ptr == u_buf.u_prefetch.rd_ptr + 2'(u_buf.pf_count))
              && (32'(u_buf.pf_count) + 32'(u_buf.fetch_valid) <= PREFETCH_LINES)
              && (u_buf.g_bank[0].u_write_queue.count <= 1)
              && (u_buf.g_bank[1].u_write_queue.count <= 1)
              && (u_buf.g_bank[0].u_write_queue.count == '0 || u_buf.g_bank[1].u_write_queue.count == '0)
              && (u_buf.g_bank[0].u_write_queue.wr_ptr
                  == u_buf.g_bank[0].u_write_queue.rd_ptr + 2'(u_buf.g_bank[0].u_write_queue.count))
              && (u_buf.g_bank[1].u_write_queue.wr_ptr
                  == u_buf.g_bank[1].u_write_queue.rd_ptr + 2'(u_buf.g_bank[1].u_write_queue.count))
              && fetch_in_place;
    inv_records = (32'(stored) <= QUEUE_SLOTS)
               && queue_chained
               && queue_lengths
               && (!u_buf.head_valid || (u_buf.head_words == frame_words(u_buf.head.len)
                                          && u_buf.head_lines == frame_lines(u_buf.head.len)))
               && ((lane_lines != '0) ? (queue_end == base && u_buf.write_ptr == base + ADDR_W'(lane_lines))
                                      : (queue_end == u_buf.write_ptr));
    inv_lane = (lane_state == LANE_IDLE || (32'(len) >= LEN_RUNT && 32'(len) <= 16 * LINES + 4))
            && (lane_lines == '0 || (written & ~frame_mask) == '0)
            && (lane_state != LANE_PUSH || all_written);
    inv_streaming = (u_buf.active
                     ? (u_buf.words_left != '0
                        && u_buf.pf_count != '0
                        && 32'(u_buf.active_lines) == (32'(u_buf.words_left) + 1 + 32'(u_buf.half)) / 2
                        && words_left == u_buf.words_left + 1'b1
                        && u_buf.word_valid)
                     : (u_buf.active_lines == '0 && !u_buf.half && u_buf.words_left == '0
                        && words_left == WORDS_W'(u_buf.word_valid)));
    inv_tracked = (track <= TRACK_FLUSHED)
               && tracked_queued
               && (track == TRACK_IDLE || (track_data[WIRE_W-1:0] != '0
                                           && track_data[LINE_DATA_W-1:WIRE_W] != '0))
               && (track != TRACK_BUILD || (lane_lines != '0 && written[track_offset]
                                            && track_addr == base + track_offset
                                            && 32'(track_offset) < 32'(frame_lines(len))))
               && (track == TRACK_IDLE || track == TRACK_BUILD
                   || (track_addr == ADDR_W'(track_rec.start) + track_offset
                       && 32'(track_offset) < 32'(frame_lines(track_rec.len))
                       && 32'(track_rec.len) >= LEN_RUNT && 32'(track_rec.len) <= 16 * LINES + 4))
               && (track != TRACK_WIRE
                   || (u_buf.word_valid
                       && 32'(word_index) + 32'(u_buf.words_left) + 1 == 32'(frame_words(track_rec.len))
                       && (!u_buf.active || u_buf.half == !word_index[0])));
    inv_lines = lines_in_place;
    inv_words = !u_buf.word_valid || track == TRACK_WIRE || u_buf.word == '0;
  end

  always_comb begin
    if (rst_n && started) begin
      space_counted : assert (inv_space);
      queues_in_step : assert (inv_queues);
      records_chained : assert (inv_records);
      lane_consistent : assert (inv_lane);
      streaming_counted : assert (inv_streaming);
      tracked_in_place : assert (inv_tracked);
      lines_held : assert (inv_lines);
      words_zero : assert (inv_words);
    end
  end

  // reach of the bounded proof
  always_comb begin
    if (rst_n && started) begin
      frame_through : cover (track_done);
      frame_flushed : cover (track == TRACK_FLUSHED);
      frame_through_after_flush : cover (track_done && after_flush);
      flushed_line_dropped : cover (u_buf.drop_pop);
      flushed_line_skipped : cover (u_buf.skip);
    end
  end

`ifndef FORMAL
  frames_bounded_sva :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= LINES / 4);

  tracked_still_held_sva :
  assert property (@(posedge clk) disable iff (!rst_n) track == TRACK_HELD |-> ahead < held);

  records_conserved_sva :
  assert property (@(posedge clk) disable iff (!rst_n) held == stored);

  record_in_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n) track_leaves |-> head == track_rec);

  flushed_line_not_streamed_sva :
  assert property (@(posedge clk) disable iff (!rst_n) !flushed_word);

  line_words_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (low_word |-> word == track_data[WIRE_W-1:0])
    and (high_word |-> word == track_data[LINE_DATA_W-1:WIRE_W]));

  line_not_repeated_sva :
  assert property (@(posedge clk) disable iff (!rst_n) other_word |-> word == '0);

  no_word_between_frames_sva :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> words_left != '0);

  buffer_invariants_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_space && inv_queues && inv_records && inv_lane && inv_streaming && inv_tracked
    && inv_lines && inv_words);

  head_in_time_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    stalled [* SETTLE] |=> !stalled);
`endif

endmodule
