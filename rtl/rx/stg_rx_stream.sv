module stg_rx_stream #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  req_t                                    reg_req,
    output rsp_t                                    reg_rsp,
    output logic                                    clear,
    input  logic                    [CFG.ports-1:0] rec_valid,
    input  stg_rx_pkg::stg_rx_rec_t [CFG.ports-1:0] rec
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_rx_pkg::*;

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned BANKS = 2;
  localparam int unsigned ROWS = CFG.streams / BANKS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned STREAM_BITS = ROW_ADDR_W + 1;
  localparam int unsigned WORD_W = 4;

  // Each port sends a bank at most one record in nine cycles and the bank takes one in two, so
  // a record waits at most eight cycles and a queue never holds more than one. The second entry
  // is margin.
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // receive stream window
  localparam int unsigned STREAM_OFFSET_W = $clog2(WIN_RX_STRM_SIZE);
  localparam int unsigned FIGURE_OFFSET_W = 7;
  localparam logic [FIGURE_OFFSET_W-1:0] FIGURE_END = 7'h58;
  localparam logic [WORD_W-1:0] WORD_LAT_BOUNDS = 4'd7;

  // receive window, per-port counters and the shared registers
  localparam int unsigned RX_OFFSET_W = $clog2(WIN_RX_SIZE);
  localparam logic [RX_OFFSET_W-1:0] SHARED_BASE = RX_OFFSET_W'(R_CLEAR);
  localparam int unsigned PORT_OFFSET_W = $clog2(RX_PORT_STRIDE);
  localparam logic [PORT_OFFSET_W-1:0] PORT_COUNTER_FIRST = PORT_OFFSET_W'(R_GOOD_FRAMES);
  localparam logic [PORT_OFFSET_W-1:0] PORT_COUNTER_END = PORT_OFFSET_W'(R_NO_LATENCY + 8);

  localparam int unsigned CLEAR_COUNT_W = 16;
  localparam int unsigned OVERFLOWS_W = 32;
  localparam int unsigned WAIT_W = 8;

  // arrival tags and bank slots
  logic [RX_TAG_W-1:0] now;
  logic                phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now   <= '0;
      phase <= 1'b0;
    end else begin
      now   <= now + 1'b1;
      phase <= !phase;
    end
  end

  // port queues, one per port and bank
  logic           [BANKS-1:0][PORTS-1:0]                    queue_push;
  logic           [BANKS-1:0][PORTS-1:0]                    queue_ready;
  logic           [BANKS-1:0][PORTS-1:0]                    head_valid;
  stg_rx_queued_t [BANKS-1:0][PORTS-1:0]                    head;
  logic           [BANKS-1:0][PORTS-1:0]                    pop;
  // the queue counts are read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [BANKS-1:0][PORTS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [PORTS-1:0]                               lost_record;
  logic           [      2:0]                               lost_count;
  logic           [      2:0]                               lost_counted;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_queue
    for (genvar port = 0; port < PORTS; port++) begin : g_port_queue
      stg_rx_queued_t entry;

      assign queue_push[bank][port] = rec_valid[port] && (rec[port].stream[0] == 1'(bank));
      assign entry.rec = rec[port];
      assign entry.tag = now;

      stg_fifo #(
          .T    (stg_rx_queued_t),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (1'b0),
          .in_valid (queue_push[bank][port]),
          .in_ready (queue_ready[bank][port]),
          .in_data  (entry),
          .out_valid(head_valid[bank][port]),
          .out_ready(pop[bank][port]),
          .out_data (head[bank][port]),
          .count    (queue_count[bank][port])
      );
    end
  end

  always_comb begin
    lost_count = '0;
    for (int port = 0; port < PORTS; port++) begin
      lost_record[port] = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (queue_push[bank][port] && !queue_ready[bank][port]) begin
          lost_record[port] = 1'b1;
        end
      end
      lost_count = lost_count + 3'(lost_record[port]);
    end
  end

  // the overflow count takes the losses a cycle late, off the queue path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_counted <= '0;
    end else begin
      lost_counted <= lost_count;
    end
  end

  // register decode
  logic                       in_stream;
  logic [STREAM_OFFSET_W-1:0] stream_offset;
  logic [       STREAM_W-1:0] stream_index;
  logic [FIGURE_OFFSET_W-1:0] figure_offset;
  logic [         WORD_W-1:0] figure_word;
  logic                       figure_high;
  logic                       figure_pair;
  logic                       in_rx;
  logic [    RX_OFFSET_W-1:0] rx_offset;
  logic                       in_shared;
  logic                       in_absent_port;
  logic                       port_low_read;
  logic                       snapshot;

  assign in_stream = reg_req.valid && (reg_req.addr >= WIN_RX_STRM_BASE)
      && (reg_req.addr < WIN_RX_STRM_BASE + WIN_RX_STRM_SIZE);
  assign stream_offset = reg_req.addr[STREAM_OFFSET_W-1:0];
  assign stream_index = STREAM_W'(stream_offset[STREAM_OFFSET_W-1:FIGURE_OFFSET_W]);
  assign figure_offset = stream_offset[FIGURE_OFFSET_W-1:0];
  assign figure_word = figure_offset[FIGURE_OFFSET_W-1:3];
  assign figure_high = figure_offset[2];
  assign figure_pair = (figure_word != WORD_LAT_BOUNDS);

  assign in_rx = reg_req.valid && (reg_req.addr >= WIN_RX_BASE)
      && (reg_req.addr < WIN_RX_BASE + WIN_RX_SIZE);
  assign rx_offset = reg_req.addr[RX_OFFSET_W-1:0];
  assign in_shared = in_rx && (rx_offset >= SHARED_BASE);
  assign in_absent_port = in_rx && !in_shared
      && (32'(rx_offset[RX_OFFSET_W-2:PORT_OFFSET_W]) >= PORTS);

  // a low-word read of a per-port counter ends the hold of a stream figure's high word
  assign port_low_read = in_rx && !in_shared && !reg_req.write && !rx_offset[2]
      && (32'(rx_offset[RX_OFFSET_W-2:PORT_OFFSET_W]) < PORTS) && (rx_offset[PORT_OFFSET_W-1:0] >= PORT_COUNTER_FIRST)
      && (rx_offset[PORT_OFFSET_W-1:0] < PORT_COUNTER_END);

  assign snapshot = reg_req.valid && reg_req.write
      && (reg_req.addr == WIN_STAT_PORT_BASE + REG_ADDR_W'(S_SNAPSHOT));
  assign clear = in_shared && reg_req.write && (rx_offset == RX_OFFSET_W'(R_CLEAR));

  // banks
  logic                                      read_pending;
  logic                                      read_issued;
  logic [ STREAM_BITS-1:0]                   read_stream;
  logic [      WORD_W-1:0]                   read_word;
  logic                                      read_high;
  logic                                      read_pair;
  logic [  REG_ADDR_W-1:0]                   read_addr;
  logic [      WAIT_W-1:0]                   read_wait;
  logic [       BANKS-1:0]                   read_taken;
  logic [       BANKS-1:0]                   read_done;
  logic [       BANKS-1:0][RX_COUNTER_W-1:0] read_value;
  logic [RX_COUNTER_W-1:0]                   read_result;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    stg_rx_stream_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .slot      (phase == 1'(bank)),
        .now       (now),
        .head_valid(head_valid[bank]),
        .head      (head[bank]),
        .pop       (pop[bank]),
        .snapshot  (snapshot),
        .clear     (clear),
        .read_valid(read_pending && !read_issued && (read_stream[0] == 1'(bank))),
        .read_row  (read_stream[ROW_ADDR_W:1]),
        .read_word (read_word),
        .read_taken(read_taken[bank]),
        .read_done (read_done[bank]),
        .read_value(read_value[bank])
    );
  end

  assign read_result = read_done[1] ? read_value[1] : read_value[0];

  // shared registers
  logic                     overflow;
  logic [CLEAR_COUNT_W-1:0] clear_count;
  logic [  OVERFLOWS_W-1:0] overflows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      clear_count <= '0;
      overflows <= '0;
    end else begin
      if (in_shared && reg_req.write && (rx_offset == RX_OFFSET_W'(R_STATUS))
          && reg_req.wdata[R_STATUS_OVERFLOW]) begin
        overflow <= 1'b0;
      end
      if (lost_counted != '0) begin
        overflow <= 1'b1;
      end
      if (clear) begin
        clear_count <= clear_count + 1'b1;
        overflows   <= OVERFLOWS_W'(lost_counted);
      end else begin
        overflows <= overflows + OVERFLOWS_W'(lost_counted);
      end
    end
  end

  // answers
  logic                  now_valid;
  logic                  now_error;
  logic [REG_DATA_W-1:0] now_rdata;
  logic                  stream_wait;
  logic [REG_DATA_W-1:0] high_latch;
  logic [REG_ADDR_W-1:0] high_addr;
  logic                  high_valid;

  always_comb begin
    now_valid   = 1'b0;
    now_error   = 1'b0;
    now_rdata   = '0;
    stream_wait = 1'b0;
    if (in_stream) begin
      if (reg_req.write || (32'(stream_index) >= CFG.streams) || (figure_offset >= FIGURE_END))
          begin
        now_valid = 1'b1;
        now_error = 1'b1;
      end else if (figure_high && figure_pair && high_valid && (reg_req.addr == high_addr)) begin
        now_valid = 1'b1;
        now_rdata = high_latch;
      end else begin
        stream_wait = 1'b1;
      end
    end else if (in_absent_port) begin
      now_valid = 1'b1;
      now_error = 1'b1;
    end else if (in_shared) begin
      now_valid = 1'b1;
      case (32'(rx_offset))
        R_CLEAR:  now_rdata = '0;
        R_STATUS: now_rdata = REG_DATA_W'(overflow) << R_STATUS_OVERFLOW;
        R_CLEAR_COUNT: begin
          now_rdata = REG_DATA_W'(clear_count);
          now_error = reg_req.write;
        end
        R_OVERFLOWS: begin
          now_rdata = REG_DATA_W'(overflows);
          now_error = reg_req.write;
        end
        default:  now_error = 1'b1;
      endcase
      if (now_error || reg_req.write) begin
        now_rdata = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
      read_pending <= 1'b0;
      read_issued <= 1'b0;
      read_stream <= '0;
      read_word <= '0;
      read_high <= 1'b0;
      read_pair <= 1'b0;
      read_addr <= '0;
      read_wait <= '0;
      high_latch <= '0;
      high_addr <= '0;
      high_valid <= 1'b0;
    end else begin
      reg_rsp <= '0;
      if (port_low_read) begin
        high_valid <= 1'b0;
      end

      if (now_valid) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.error <= now_error;
        reg_rsp.rdata <= now_rdata;
      end else if (stream_wait) begin
        read_pending <= 1'b1;
        read_issued <= 1'b0;
        read_stream <= stream_index[STREAM_BITS-1:0];
        read_word <= figure_word;
        read_high <= figure_high;
        read_pair <= figure_pair;
        read_addr <= reg_req.addr;
        read_wait <= '0;
      end

      if (read_pending) begin
        read_wait <= read_wait + 1'b1;
      end
      if (|read_taken) begin
        read_issued <= 1'b1;
      end
      if (read_pending && (|read_done)) begin
        read_pending <= 1'b0;
        read_issued <= 1'b0;
        reg_rsp.valid <= 1'b1;
        reg_rsp.rdata <= read_high ? read_result[RX_COUNTER_W-1:REG_DATA_W]
            : read_result[REG_DATA_W-1:0];
        if (!read_high && read_pair) begin
          high_latch <= read_result[RX_COUNTER_W-1:REG_DATA_W];
          high_addr  <= read_addr + REG_ADDR_W'(4);
          high_valid <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned REC_SPACING = 9;
  localparam int unsigned WAIT_MAX = 8;

  logic [BANKS-1:0][PORTS-1:0][RX_TAG_W-1:0] head_age;

  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    queue_never_overflows :
    assert property (@(posedge clk) disable iff (!rst_n) !lost_record[port])
    else $error("stg_rx_stream: record of port %0d lost to a full queue", port);

    record_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[port] |=> !rec_valid[port] [* (REC_SPACING - 1)])
    else
      $error("stg_rx_stream: port %0d sent records less than %0d cycles apart", port, REC_SPACING);

    record_stream_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[port] |-> (32'(rec[port].stream) < CFG.streams))
    else $error("stg_rx_stream: record stream %0d out of range", rec[port].stream);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
      assign head_age[bank][port] = now - head[bank][port].tag;

      queue_holds_one :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count[bank][port]) <= 1)
      else $error("stg_rx_stream: queue of port %0d bank %0d holds two records", port, bank);

      // a record is picked within the wait bound and issued in the next cycle, so it is applied
      // before a write that reaches the core 64 cycles after its frame ended
      record_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[bank][port] |-> (32'(head_age[bank][port]) <= WAIT_MAX))
      else
        $error("stg_rx_stream: record of port %0d waited %0d cycles", port, head_age[bank][port]);
    end
  end

  cycle_rule_bound :
  assert property (@(posedge clk) 1'b1 |-> (RX_REC_LATENCY + WAIT_MAX + 2 < 64))
  else $error("stg_rx_stream: record latency breaks the snapshot cycle rule");

  response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |=> !reg_rsp.valid)
  else $error("stg_rx_stream: response longer than one cycle");

  response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_rsp.valid |-> (reg_rsp == '0))
  else $error("stg_rx_stream: response not zero while idle");

  request_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_pending |-> !(in_stream || in_shared || in_absent_port))
  else $error("stg_rx_stream: second request while a read is in flight");

  read_answered_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_pending |-> (32'(read_wait) < REG_TIMEOUT / 4))
  else $error("stg_rx_stream: stream read waited %0d cycles", read_wait);

  one_bank_answers :
  assert property (@(posedge clk) disable iff (!rst_n) !(&read_done))
  else $error("stg_rx_stream: both banks answered");

  answer_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (|read_done) |-> read_pending)
  else $error("stg_rx_stream: bank answered a read nobody made");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
