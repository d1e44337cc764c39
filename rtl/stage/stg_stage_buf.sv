module stg_stage_buf #(
    parameter  int unsigned LINES  = 1024,
    localparam int unsigned ADDR_W = $clog2(LINES)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // space
    input  logic                                          alloc_valid,
    input  logic               [                ADDR_W:0] alloc_lines,
    output logic                                          alloc_ready,
    output logic               [              ADDR_W-1:0] alloc_start,
    // lines and records from the lane
    input  logic                                          line_valid,
    input  logic               [              ADDR_W-1:0] line_addr,
    input  logic               [stg_pkg::LINE_DATA_W-1:0] line_data,
    input  logic                                          rec_valid,
    input  stg_pkg::stg_rec_t                             rec,
    // head of the record queue
    output logic                                          head_valid,
    output stg_pkg::stg_rec_t                             head,
    output logic                                          head_primed,
    output logic                                          queue_valid,
    output stg_pkg::stg_time_t                            queue_sched,
    input  logic                                          start,
    input  logic                                          head_flush,
    output logic                                          empty,
    // frame words, one cycle after start
    output logic                                          word_valid,
    output logic               [     stg_pkg::WIRE_W-1:0] word
);

  import stg_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = LINES / BANKS;
  localparam int unsigned BANK_ADDR_W = ADDR_W - 1;
  localparam int unsigned WRITE_QUEUE = 4;
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PRIME_LINES = 2;
  localparam int unsigned MIN_FRAME_LINES = 4;
  localparam int unsigned REC_DEPTH = LINES / MIN_FRAME_LINES;
  localparam int unsigned REC_ADDR_W = $clog2(REC_DEPTH);
  localparam int unsigned PUSH_QUEUE = 2;
  localparam int unsigned WORDS_W = LEN_W - 2;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH + 1);

  typedef struct packed {
    logic [BANK_ADDR_W-1:0] addr;
    logic [LINE_DATA_W-1:0] data;
  } bank_write_t;

  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [LINE_DATA_W-1:0] data;
  } fetched_t;

  function automatic logic [ADDR_W:0] lines_of(logic [LEN_W-1:0] len);
    return (ADDR_W + 1)'((32'(len) + 11) >> 4);
  endfunction

  function automatic logic [WORDS_W-1:0] words_of(logic [LEN_W-1:0] len);
    return WORDS_W'((32'(len) + 3) >> 3);
  endfunction

  // space accounting
  logic                                   out_of_reset;
  logic        [                ADDR_W:0] free_lines;
  logic        [                ADDR_W:0] free_returned;
  logic        [              ADDR_W-1:0] write_ptr;
  logic                                   alloc_take;

  // banks
  logic        [               BANKS-1:0] wq_in_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the assertions
  logic        [               BANKS-1:0] wq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [               BANKS-1:0] wq_out_valid;
  bank_write_t                            wq_in;
  bank_write_t                            wq_out        [BANKS];
  logic        [               BANKS-1:0] bank_read;
  logic        [               BANKS-1:0] bank_en;
  logic        [         BANK_ADDR_W-1:0] bank_addr     [BANKS];
  logic        [         LINE_DATA_W-1:0] bank_rdata    [BANKS];

  // read engine
  logic        [              ADDR_W-1:0] read_ptr;
  logic        [                ADDR_W:0] readable;
  logic                                   read_want;
  logic                                   read_go;
  logic                                   fetch_valid;
  logic                                   fetch_bank;
  logic        [              ADDR_W-1:0] fetch_addr;
  fetched_t                               fetched;

  // prefetch, whose line tags, valid and ready are read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   pf_valid;
  logic                                   pf_ready;
  fetched_t                               pf_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   pf_pop;
  logic        [          PREFETCH_W-1:0] pf_count;

  // record queue
  logic                                   pq_valid;
  logic                                   pq_pop;
  stg_rec_t                               pq_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the assertions
  logic                                   pq_ready;
  logic        [$clog2(PUSH_QUEUE+1)-1:0] pq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            REC_ADDR_W:0] ram_count;
  logic        [          REC_ADDR_W-1:0] ram_wr;
  logic        [          REC_ADDR_W-1:0] ram_rd;
  logic                                   ram_read;
  logic                                   ram_write;
  logic                                   ram_read_q;
  stg_rec_t                               ram_rdata;
  logic                                   bypass;
  stg_time_t                              last_sched;
  logic        [             WORDS_W-1:0] head_words;
  logic        [                ADDR_W:0] head_lines;
  logic                                   head_free;

  // streaming
  logic                                   active;
  logic                                   half;
  logic        [             WORDS_W-1:0] words_left;
  logic        [                ADDR_W:0] active_lines;
  logic                                   go;
  logic        [                ADDR_W:0] active_in_pf;

  // lines of flushed frames still to be dropped or skipped
  logic        [                ADDR_W:0] drop_lines;
  logic        [                ADDR_W:0] ahead;
  logic        [              ADDR_W+1:0] stream_lines;
  logic                                   skip;
  logic        [                ADDR_W:0] skip_lines;
  logic                                   drop_pop;
  logic                                   frame_pop;

  // allocation
  assign alloc_ready = out_of_reset && (free_lines >= alloc_lines);
  assign alloc_start = write_ptr;
  assign alloc_take = alloc_valid && alloc_ready;

  // The lines given back are summed before the grant is known, because the grant comes late from
  // the lanes' requests.
  assign free_returned = free_lines + (ADDR_W + 1)'(read_go) + (skip ? skip_lines : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      free_lines <= (ADDR_W + 1)'(LINES);
      write_ptr <= '0;
    end else begin
      out_of_reset <= 1'b1;
      free_lines   <= alloc_take ? free_returned - alloc_lines : free_returned;
      if (alloc_take) begin
        write_ptr <= write_ptr + ADDR_W'(alloc_lines);
      end
    end
  end

  // bank write queues
  assign wq_in.addr = line_addr[ADDR_W-1:1];
  assign wq_in.data = line_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign wq_in_valid[b] = line_valid && (line_addr[0] == 1'(b));

    /* verilator lint_off PINCONNECTEMPTY */
    stg_fifo #(
        .T(bank_write_t),
        .DEPTH(WRITE_QUEUE)
    ) u_write_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (wq_in_valid[b]),
        .in_ready (wq_in_ready[b]),
        .in_data  (wq_in),
        .out_valid(wq_out_valid[b]),
        .out_ready(1'b1),
        .out_data (wq_out[b]),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // a queued write always wins the bank, so a read never sees a line older than its last write
    assign bank_read[b] = read_go && (read_ptr[0] == 1'(b));
    assign bank_en[b]   = wq_out_valid[b] || bank_read[b];
    assign bank_addr[b] = wq_out_valid[b] ? wq_out[b].addr : read_ptr[ADDR_W-1:1];

    stg_ram_sp #(
        .WIDTH(LINE_DATA_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (wq_out_valid[b]),
        .addr (bank_addr[b]),
        .wdata(wq_out[b].data),
        .rdata(bank_rdata[b])
    );
  end

  // read engine
  assign read_want = (readable != '0) && (32'(pf_count) + 32'(fetch_valid) < PREFETCH);
  assign read_go   = read_want && !wq_out_valid[read_ptr[0]] && !skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
      readable <= '0;
      fetch_valid <= 1'b0;
      fetch_bank <= 1'b0;
      fetch_addr <= '0;
    end else begin
      readable <= readable + (rec_valid ? lines_of(
          rec.len
      ) : '0) - (ADDR_W + 1)'(read_go) - (skip ? skip_lines : '0);
      fetch_valid <= read_go;
      if (read_go) begin
        read_ptr   <= read_ptr + 1'b1;
        fetch_bank <= read_ptr[0];
        fetch_addr <= read_ptr;
      end else if (skip) begin
        read_ptr <= read_ptr + ADDR_W'(skip_lines);
      end
    end
  end

  assign fetched.addr = fetch_addr;
  assign fetched.data = bank_rdata[fetch_bank];

  stg_fifo #(
      .T(fetched_t),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fetch_valid),
      .in_ready (pf_ready),
      .in_data  (fetched),
      .out_valid(pf_valid),
      .out_ready(pf_pop),
      .out_data (pf_out),
      .count    (pf_count)
  );

  // record queue
  stg_fifo #(
      .T(stg_rec_t),
      .DEPTH(PUSH_QUEUE)
  ) u_push_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rec_valid),
      .in_ready (pq_ready),
      .in_data  (rec),
      .out_valid(pq_valid),
      .out_ready(pq_pop),
      .out_data (pq_out),
      .count    (pq_count)
  );

  // The queue refills the head only once it is empty, which keeps the launch decision off the
  // record memory's enable. A flushed head is replaced at once, because the flush decision is
  // short.
  assign head_free = !head_valid || head_flush;
  assign ram_read = (ram_count != '0) && head_free && !ram_read_q;
  assign bypass = pq_valid && (ram_count == '0) && !ram_read_q && head_free;
  assign ram_write = pq_valid && !bypass && !ram_read && (32'(ram_count) < REC_DEPTH);
  assign pq_pop = bypass || ram_write;

  stg_ram_sp #(
      .WIDTH($bits(stg_rec_t)),
      .DEPTH(REC_DEPTH)
  ) u_records (
      .clk  (clk),
      .en   (ram_read || ram_write),
      .we   (ram_write),
      .addr (ram_read ? ram_rd : ram_wr),
      .wdata(pq_out),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count <= '0;
      ram_wr <= '0;
      ram_rd <= '0;
      ram_read_q <= 1'b0;
      head_valid <= 1'b0;
      head <= '0;
      head_words <= '0;
      head_lines <= '0;
      last_sched <= '0;
    end else begin
      ram_count  <= ram_count + (REC_ADDR_W + 1)'(ram_write) - (REC_ADDR_W + 1)'(ram_read);
      ram_read_q <= ram_read;
      if (ram_write) begin
        ram_wr <= ram_wr + 1'b1;
      end
      if (ram_read) begin
        ram_rd <= ram_rd + 1'b1;
      end
      if (ram_read_q) begin
        head_valid <= 1'b1;
        head <= ram_rdata;
        head_words <= words_of(ram_rdata.len);
        head_lines <= lines_of(ram_rdata.len);
        last_sched <= ram_rdata.sched;
      end else if (bypass) begin
        head_valid <= 1'b1;
        head <= pq_out;
        head_words <= words_of(pq_out.len);
        head_lines <= lines_of(pq_out.len);
        last_sched <= pq_out.sched;
      end else if (start || head_flush) begin
        head_valid <= 1'b0;
      end
    end
  end

  assign empty = !head_valid && !ram_read_q && (ram_count == '0) && !pq_valid;

  // records wait behind the head in build order, so the last head time is a safe lower bound
  always_comb begin
    queue_valid = 1'b1;
    if (head_valid) begin
      queue_sched = head.sched;
    end else if (ram_count != '0 || ram_read_q) begin
      queue_sched = last_sched;
    end else if (pq_valid) begin
      queue_sched = pq_out.sched;
    end else begin
      queue_valid = rec_valid;
      queue_sched = rec.sched;
    end
  end

  // head readiness
  assign active_in_pf = (active_lines > (ADDR_W + 1)'(pf_count)) ? (ADDR_W + 1)'(pf_count) :
      active_lines;
  assign head_primed = (drop_lines == '0) &&
      (((ADDR_W + 1)'(pf_count) - active_in_pf) >= (ADDR_W + 1)'(PRIME_LINES));

  // flushed lines
  // The lines after the active frame's own belong to flushed frames first. Those already read
  // are popped from the prefetch one a cycle once the active frame has taken its last line, and
  // those not yet read are skipped at once, as soon as the active frame has no unread line.
  assign ahead = (ADDR_W + 1)'(pf_count) + (ADDR_W + 1)'(fetch_valid);
  assign stream_lines = (ADDR_W + 2)'(active_lines) + (ADDR_W + 2)'(drop_lines);
  assign skip = (active_lines <= ahead) && (stream_lines > (ADDR_W + 2)'(ahead));
  assign skip_lines = (ADDR_W + 1)'(stream_lines - (ADDR_W + 2)'(ahead));
  assign drop_pop = (drop_lines != '0) && (active_lines == '0) && pf_valid && !start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_lines <= '0;
    end else begin
      drop_lines <= drop_lines + (head_flush ? head_lines : '0) - (skip ? skip_lines : '0) -
          (ADDR_W + 1)'(drop_pop);
    end
  end

  // word streaming
  // every frame has more than one word, so the start word never pops a line and half is low
  // between frames
  assign go = start || active;
  assign frame_pop = active && (half || words_left == WORDS_W'(1));
  assign pf_pop = frame_pop || drop_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      half <= 1'b0;
      words_left <= '0;
      active_lines <= '0;
      word_valid <= 1'b0;
    end else begin
      word_valid <= go;
      if (start) begin
        active <= 1'b1;
        half <= 1'b1;
        words_left <= head_words - 1'b1;
        active_lines <= head_lines;
      end else if (active) begin
        active <= (words_left > WORDS_W'(1));
        half <= !half && (words_left > WORDS_W'(1));
        words_left <= words_left - 1'b1;
        active_lines <= active_lines - (ADDR_W + 1)'(frame_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      word <= half ? pf_out.data[LINE_DATA_W-1:WIRE_W] : pf_out.data[WIRE_W-1:0];
    end
  end

`ifndef SYNTHESIS
  logic [ADDR_W-1:0] expect_line;
  logic [ADDR_W-1:0] frame_line;
  logic [ADDR_W-1:0] rec_line;
  logic [      31:0] pushed;
  logic [      31:0] launched;
  logic [      31:0] flushed;
  logic [      31:0] held;
  logic              line_flushed      [LINES];
  logic              skipped_unflushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_line <= '0;
      frame_line <= '0;
      rec_line <= '0;
      pushed <= '0;
      launched <= '0;
      flushed <= '0;
    end else begin
      if (start) begin
        expect_line <= head.start;
      end else if (frame_pop) begin
        expect_line <= expect_line + 1'b1;
      end
      if (start || head_flush) begin
        frame_line <= frame_line + ADDR_W'(lines_of(head.len));
      end
      if (start) begin
        launched <= launched + 1'b1;
      end
      if (head_flush) begin
        flushed <= flushed + 1'b1;
      end
      if (rec_valid) begin
        rec_line <= rec.start + ADDR_W'(lines_of(rec.len));
        pushed   <= pushed + 1'b1;
      end
    end
  end

  assign held = 32'(head_valid) + 32'(ram_read_q) + 32'(ram_count) + 32'(pq_count);

  // lines of flushed frames, marked until they are dropped or skipped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LINES; i++) begin
        line_flushed[i] <= 1'b0;
      end
      skipped_unflushed <= 1'b0;
    end else begin
      // a line dropped in the cycle in which a new flush marks the same place keeps the mark
      if (drop_pop) begin
        line_flushed[pf_out.addr] <= 1'b0;
      end
      if (head_flush) begin
        for (int i = 0; i < int'(head_lines); i++) begin
          line_flushed[ADDR_W'(32'(head.start)+i)] <= 1'b1;
        end
      end
      if (skip) begin
        for (int i = 0; i < int'(skip_lines); i++) begin
          line_flushed[ADDR_W'(32'(read_ptr)+i)] <= 1'b0;
          if (!line_flushed[ADDR_W'(32'(read_ptr)+i)]) begin
            skipped_unflushed <= 1'b1;
          end
        end
      end
    end
  end

  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  space_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_lines) <= LINES)
  else $error("stg_stage_buf: free count %0d above %0d", free_lines, LINES);

  write_in_reserved_space :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_valid |-> 32'(ADDR_W'(line_addr - read_ptr)) < LINES - 32'(free_lines))
  else $error("stg_stage_buf: line %0d written outside reserved space", line_addr);

  write_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (wq_in_valid & ~wq_in_ready) == '0)
  else $error("stg_stage_buf: bank write queue overflow");

  record_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> pq_ready)
  else $error("stg_stage_buf: record push queue overflow");

  record_in_build_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec.start == rec_line)
  else $error("stg_stage_buf: record starts at line %0d, %0d expected", rec.start, rec_line);

  record_frame_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |-> rec.len >= LEN_W'(LEN_RUNT) && rec.len <= LEN_W'(LEN_OVERSIZE))
  else $error("stg_stage_buf: record length %0d", rec.len);

  records_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) pushed == launched + flushed + held)
  else
    $error(
        "stg_stage_buf: %0d pushed, %0d launched, %0d flushed, %0d held",
        pushed,
        launched,
        flushed,
        held
    );

  flush_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_flush |-> head_valid && !start)
  else $error("stg_stage_buf: flush without a head");

  flushed_line_not_streamed :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pop |-> !line_flushed[pf_out.addr])
  else $error("stg_stage_buf: line %0d of a flushed frame streamed", pf_out.addr);

  only_flushed_lines_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) drop_pop |-> line_flushed[pf_out.addr])
  else $error("stg_stage_buf: line %0d dropped but not flushed", pf_out.addr);

  only_flushed_lines_skipped :
  assert property (@(posedge clk) disable iff (!rst_n) !skipped_unflushed)
  else $error("stg_stage_buf: a line was skipped that no flush had released");

  // lines already read are free, so only the unread ones count against the space
  drop_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(drop_lines) + 32'(free_lines) <= LINES + 32'(ahead))
  else $error("stg_stage_buf: %0d lines to drop, %0d free", drop_lines, free_lines);

  read_only_readable :
  assert property (@(posedge clk) disable iff (!rst_n) read_go |-> readable != '0)
  else $error("stg_stage_buf: line read before its record");

  lines_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pop |-> pf_out.addr == expect_line)
  else $error("stg_stage_buf: line %0d streamed, %0d expected", pf_out.addr, expect_line);

  launch_in_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> head.start == frame_line)
  else $error("stg_stage_buf: head at line %0d, %0d expected", head.start, frame_line);

  start_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> head_valid && head_primed && !active)
  else $error("stg_stage_buf: start without a primed head");

  start_on_low_half :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !half && head_words > WORDS_W'(1))
  else $error("stg_stage_buf: start in mid-line");

  never_starved :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> pf_valid)
  else $error("stg_stage_buf: data word missing in mid-frame");

  prefetch_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> pf_ready)
  else $error("stg_stage_buf: prefetch overflow");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
