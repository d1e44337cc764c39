module stg_stat #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // write data is not used: every write in these windows is a command or is refused
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                                     reg_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output rsp_t                                     reg_rsp,
    input  logic                     [CFG.ports-1:0] launch_evt_valid,
    input  stg_pkg::stg_launch_evt_t [CFG.ports-1:0] launch_evt,
    input  logic                     [CFG.ports-1:0] flush_evt_valid,
    input  stg_pkg::stg_flush_evt_t  [CFG.ports-1:0] flush_evt,
    output logic                     [CFG.ports-1:0] flush_evt_ready,
    input  logic                     [CFG.ports-1:0] skip_evt,
    input  logic                     [CFG.ports-1:0] drop_evt,
    output logic                                     ts_event
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_stat_pkg::*;

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned PORT_SELECT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned LAUNCH_ROW_W = 3 * COUNTER_W;
  localparam int unsigned HALF_W = COUNTER_W / 2;
  localparam int unsigned PORT_COUNTERS = 12;
  localparam int unsigned PORT_COUNTER_SELECT_W = $clog2(PORT_COUNTERS);
  localparam int unsigned LAUNCH_DEPTH = 4;
  localparam int unsigned TS_STAGE_DEPTH = 2;
  localparam int unsigned FLUSH_DEPTH = CFG.stage_bytes / 64 + 16;
  localparam int unsigned TS_COUNT_W = $clog2(CFG.ts_depth + 1);
  localparam int unsigned PORT_OFFSET_W = 11;
  localparam int unsigned STRM_OFFSET_W = 18;
  localparam int unsigned STRM_WORD_W = 6;

  localparam int unsigned C_FRAMES = S_FRAMES / 8;
  localparam int unsigned C_BYTES = S_BYTES / 8;
  localparam int unsigned C_LATE = S_LATE / 8;
  localparam int unsigned C_FLUSHED = S_FLUSHED / 8;
  localparam int unsigned C_BE_FRAMES = S_BE_FRAMES / 8;
  localparam int unsigned C_SKIPPED = S_SKIPPED / 8;
  localparam int unsigned C_DROPPED = S_DROPPED / 8;
  localparam int unsigned C_TS_OVERFLOW = S_TS_OVERFLOW / 8;
  localparam int unsigned C_RP_FRAMES = S_RP_FRAMES / 8;
  localparam int unsigned C_RP_BYTES = S_RP_BYTES / 8;
  localparam int unsigned C_RP_LATE = S_RP_LATE / 8;
  localparam int unsigned C_RP_FLUSHED = S_RP_FLUSHED / 8;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [LEN_W-1:0]    len;
    logic                late;
  } launch_item_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    stg_time_t           launch;
    logic                late;
    logic                replay;
  } ts_item_t;

  typedef enum logic [1:0] {
    HOST_IDLE = 2'd0,
    HOST_STRM = 2'd1,
    HOST_TS   = 2'd2
  } host_state_e;

  // launch and timestamp queues, sized never to fill; their ready is only checked by assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORTS-1:0] launch_in_ready;
  logic [PORTS-1:0] ts_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_of_reset;
  logic [PORTS-1:0] flush_in_ready;
  logic [PORTS-1:0] flush_accept;
  logic [PORTS-1:0] launch_out_valid;
  logic [PORTS-1:0] launch_pop;
  launch_item_t [PORTS-1:0] launch_in;
  launch_item_t [PORTS-1:0] launch_out;
  logic [PORTS-1:0] flush_out_valid;
  logic [PORTS-1:0] flush_pop;
  logic [PORTS-1:0][STREAM_W-1:0] flush_out;
  logic [PORTS-1:0] ts_in_valid;
  logic [PORTS-1:0] ts_out_valid;
  logic [PORTS-1:0] ts_pop;
  ts_item_t [PORTS-1:0] ts_in;
  ts_item_t [PORTS-1:0] ts_out;

  // queue fill levels are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORTS-1:0][$clog2(LAUNCH_DEPTH+1)-1:0] launch_count;
  logic [PORTS-1:0][$clog2(FLUSH_DEPTH+1)-1:0] flush_count;
  logic [PORTS-1:0][$clog2(TS_STAGE_DEPTH+1)-1:0] ts_stage_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // per-port counters
  logic [PORTS-1:0][PORT_COUNTERS-1:0][COUNTER_W-1:0] port_count;
  logic [PORTS-1:0][PORT_COUNTERS-1:0] counter_add;
  logic [PORTS-1:0][PORT_COUNTERS-1:0][SEGMENT_W-1:0] counter_amount;
  logic [PORTS-1:0] launch_seen;
  launch_item_t [PORTS-1:0] launch_seen_item;
  logic [PORTS-1:0] launch_seen_be;
  logic [PORTS-1:0] launch_seen_replay;
  logic [PORTS-1:0] launch_keep;
  logic [PORTS-1:0] flush_seen;
  logic [PORTS-1:0] flush_seen_replay;
  logic [PORTS-1:0] flush_keep;
  logic [PORTS-1:0] skip_seen;
  logic [PORTS-1:0] drop_seen;
  logic [PORTS-1:0] overflow_seen;

  // update pipelines, one per stream parity, issuing on alternate cycles
  logic active_bank;
  logic [PORTS-1:0] launch_match;
  logic [PORTS-1:0] flush_match;
  logic [1:0] launch_read_done;
  logic [1:0][LAUNCH_ROW_W-1:0] launch_read_row;
  logic [1:0][PORTS-1:0] flush_read_done;
  logic [1:0][PORTS-1:0][COUNTER_W-1:0] flush_read_row;
  logic flush_rows_done;
  logic [MAX_PORTS-1:0][COUNTER_W-1:0] flush_rows;
  logic flush_pair_valid;
  logic [1:0][HALF_W:0] flush_pair_low;
  logic [1:0][HALF_W-1:0] flush_pair_high;
  logic flush_sum_valid;
  logic [HALF_W:0] flush_sum_low;
  logic [HALF_W-1:0] flush_sum_high;
  logic [1:0] flush_sum_carry;
  logic flush_total_valid;
  logic [COUNTER_W-1:0] flush_total;
  logic read_flushed;
  logic launch_issue_valid;
  logic launch_issue_read;
  logic [STREAM_W-1:0] launch_issue_stream;
  logic [LEN_W-1:0] launch_issue_len;
  logic launch_issue_late;
  logic flush_read_issue;
  logic [PORTS-1:0] flush_issue_valid;
  logic flush_issue_read;
  logic [PORTS-1:0][STREAM_W-1:0] flush_issue_stream;
  logic [PORT_W-1:0] launch_turn;
  logic [PORT_W-1:0] ts_turn;
  logic launch_any;
  logic [PORT_W-1:0] launch_pick;
  logic ts_any;
  logic [PORT_W-1:0] ts_pick;
  logic snapshot;
  logic read_done;

  // timestamp fifo
  logic ts_push_valid;
  logic ts_push_ready;
  logic ts_overflow;
  logic ts_fifo_pop;
  logic ts_settled;
  logic [TS_COUNT_W-1:0] ts_count;
  logic ts_head_valid;
  logic [PORT_W-1:0] ts_head_port;
  logic [STREAM_W-1:0] ts_head_stream;
  logic [SEQ_W-1:0] ts_head_seq;
  stg_time_t ts_head_launch;
  logic ts_head_late;
  logic ts_head_replay;

  // register interface
  host_state_e host_state;
  logic in_port;
  logic in_ts;
  logic in_strm;
  logic [PORT_OFFSET_W-1:0] port_offset;
  logic [7:0] ts_offset;
  logic ts_write;
  logic ts_held_write;
  logic [7:0] ts_held_offset;
  logic [REG_ADDR_W-1:0] strm_read_addr;
  logic [STRM_OFFSET_W-1:0] strm_offset;
  logic [STREAM_W-1:0] strm_stream;
  logic [STRM_WORD_W-1:0] strm_word;
  logic [2:0] port_index;
  logic [PORT_SELECT_W-1:0] port_select;
  logic [PORT_COUNTER_SELECT_W-1:0] port_counter;
  logic port_high;
  logic now_valid;
  logic now_error;
  logic [REG_DATA_W-1:0] now_rdata;
  logic [REG_DATA_W-1:0] ts_rdata;
  logic ts_error;
  logic strm_wait;
  logic ts_wait;
  logic strm_read_pending;
  logic strm_read_issued;
  logic [STREAM_W-1:0] strm_read_stream;
  logic [2:0] strm_read_word;
  logic [REG_DATA_W-1:0] high_latch;
  logic [REG_ADDR_W-1:0] high_addr;
  logic high_valid;
  logic [15:0] snapshot_count;
  logic [COUNTER_W-1:0] read_counter;

  // per-port event queues
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign launch_in[p] = '{
            stream: launch_evt[p].stream,
            len: launch_evt[p].len,
            late: launch_evt[p].late
        };

    stg_fifo #(
        .T(launch_item_t),
        .DEPTH(LAUNCH_DEPTH)
    ) u_launch_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (launch_keep[p]),
        .in_ready (launch_in_ready[p]),
        .in_data  (launch_in[p]),
        .out_valid(launch_out_valid[p]),
        .out_ready(launch_pop[p]),
        .out_data (launch_out[p]),
        .count    (launch_count[p])
    );

    stg_fifo #(
        .T(logic [STREAM_W-1:0]),
        .DEPTH(FLUSH_DEPTH)
    ) u_flush_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (flush_keep[p]),
        .in_ready (flush_in_ready[p]),
        .in_data  (flush_evt[p].stream),
        .out_valid(flush_out_valid[p]),
        .out_ready(flush_pop[p]),
        .out_data (flush_out[p]),
        .count    (flush_count[p])
    );

    assign flush_evt_ready[p] = out_of_reset && flush_in_ready[p];
    assign flush_accept[p] = flush_evt_valid[p] && flush_evt_ready[p];

    // replay frames count per port only
    assign launch_keep[p] = launch_evt_valid[p] && !launch_evt[p].replay;
    assign flush_keep[p] = flush_accept[p] && !flush_evt[p].replay;

    assign ts_in_valid[p] = launch_evt_valid[p] && launch_evt[p].ts_flag;
    assign ts_in[p] = '{
            stream: launch_evt[p].stream,
            seq: launch_evt[p].seq,
            launch: launch_evt[p].launch,
            late: launch_evt[p].late,
            replay: launch_evt[p].replay
        };

    stg_fifo #(
        .T(ts_item_t),
        .DEPTH(TS_STAGE_DEPTH)
    ) u_ts_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (ts_in_valid[p]),
        .in_ready (ts_in_ready[p]),
        .in_data  (ts_in[p]),
        .out_valid(ts_out_valid[p]),
        .out_ready(ts_pop[p]),
        .out_data (ts_out[p]),
        .count    (ts_stage_count[p])
    );
  end

  // The flush queues refuse events until the first edge after reset, so that none is taken while
  // the counters behind them are still held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // per-port counters, one cycle behind the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_seen <= '0;
      launch_seen_item <= '0;
      launch_seen_be <= '0;
      launch_seen_replay <= '0;
      flush_seen <= '0;
      flush_seen_replay <= '0;
      skip_seen <= '0;
      drop_seen <= '0;
      overflow_seen <= '0;
    end else begin
      launch_seen <= launch_evt_valid;
      for (int p = 0; p < PORTS; p++) begin
        launch_seen_item[p] <= launch_in[p];
        launch_seen_be[p] <= launch_evt[p].be;
        launch_seen_replay[p] <= launch_evt[p].replay;
        flush_seen_replay[p] <= flush_evt[p].replay;
        overflow_seen[p] <= ts_overflow && (32'(ts_pick) == p);
      end
      flush_seen <= flush_accept;
      skip_seen  <= skip_evt;
      drop_seen  <= drop_evt;
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      counter_add[p] = '0;
      counter_amount[p] = '0;
      counter_add[p][C_FRAMES] = launch_seen[p];
      counter_amount[p][C_FRAMES] = SEGMENT_W'(1);
      counter_add[p][C_BYTES] = launch_seen[p];
      counter_amount[p][C_BYTES] = SEGMENT_W'(launch_seen_item[p].len);
      counter_add[p][C_LATE] = launch_seen[p];
      counter_amount[p][C_LATE] = SEGMENT_W'(launch_seen_item[p].late);
      counter_add[p][C_BE_FRAMES] = launch_seen[p];
      counter_amount[p][C_BE_FRAMES] = SEGMENT_W'(launch_seen_be[p]);
      counter_add[p][C_FLUSHED] = flush_seen[p];
      counter_amount[p][C_FLUSHED] = SEGMENT_W'(1);
      counter_add[p][C_SKIPPED] = skip_seen[p];
      counter_amount[p][C_SKIPPED] = SEGMENT_W'(1);
      counter_add[p][C_DROPPED] = drop_seen[p];
      counter_amount[p][C_DROPPED] = SEGMENT_W'(1);
      counter_add[p][C_TS_OVERFLOW] = overflow_seen[p];
      counter_amount[p][C_TS_OVERFLOW] = SEGMENT_W'(1);
      counter_add[p][C_RP_FRAMES] = launch_seen[p] && launch_seen_replay[p];
      counter_amount[p][C_RP_FRAMES] = SEGMENT_W'(1);
      counter_add[p][C_RP_BYTES] = launch_seen[p] && launch_seen_replay[p];
      counter_amount[p][C_RP_BYTES] = SEGMENT_W'(launch_seen_item[p].len);
      counter_add[p][C_RP_LATE] = launch_seen[p] && launch_seen_replay[p];
      counter_amount[p][C_RP_LATE] = SEGMENT_W'(launch_seen_item[p].late);
      counter_add[p][C_RP_FLUSHED] = flush_seen[p] && flush_seen_replay[p];
      counter_amount[p][C_RP_FLUSHED] = SEGMENT_W'(1);
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_count
    for (genvar c = 0; c < PORT_COUNTERS; c++) begin : g_counter
      stg_counter64 #(
          .AMOUNT_W(SEGMENT_W)
      ) u_counter (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (1'b0),
          .add   (counter_add[p][c]),
          .amount(counter_amount[p][c]),
          .value (port_count[p][c])
      );
    end
  end

  // round-robin picks: the valid port at the least distance after the last one served
  function automatic logic [PORT_W:0] pick_after(logic [PORTS-1:0] valid, logic [PORT_W-1:0] last);
    logic        [PORT_W:0] result;
    int unsigned            best;
    result = '0;
    best   = PORTS;
    for (int p = 0; p < PORTS; p++) begin
      int unsigned distance;
      distance = (p > 32'(last)) ? p - 32'(last) - 1 : p + PORTS - 32'(last) - 1;
      if (valid[p] && (distance < best)) begin
        best   = distance;
        result = {1'b1, PORT_W'(p)};
      end
    end
    return result;
  endfunction

  // bank 0 reads on even cycles and bank 1 on odd ones, each writing in the other
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else begin
      active_bank <= !active_bank;
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      launch_match[p] = launch_out_valid[p] && (launch_out[p].stream[0] == active_bank);
      flush_match[p] = flush_out_valid[p] && (flush_out[p][0] == active_bank);
      flush_issue_stream[p] = flush_read_issue ? strm_read_stream : flush_out[p];
    end
  end

  assign {launch_any, launch_pick} = pick_after(launch_match, launch_turn);
  assign {ts_any, ts_pick} = pick_after(ts_out_valid, ts_turn);

  // issue, a host read ahead of events
  assign read_flushed = (strm_read_word[2:1] == 2'(C_FLUSHED));

  always_comb begin
    launch_issue_valid = 1'b0;
    launch_issue_read = 1'b0;
    launch_issue_stream = '0;
    launch_issue_len = '0;
    launch_issue_late = 1'b0;
    launch_pop = '0;
    if (strm_read_pending && !strm_read_issued && !read_flushed
        && (strm_read_stream[0] == active_bank)) begin
      launch_issue_valid  = 1'b1;
      launch_issue_read   = 1'b1;
      launch_issue_stream = strm_read_stream;
    end else if (launch_any) begin
      launch_issue_valid = 1'b1;
      launch_issue_stream = launch_out[launch_pick].stream;
      launch_issue_len = launch_out[launch_pick].len;
      launch_issue_late = launch_out[launch_pick].late;
      launch_pop[launch_pick] = 1'b1;
    end
  end

  // Flush counters are kept per port, so that every port drains its queue on its own. A read
  // goes to all ports in the same slot and its rows are summed.
  assign flush_read_issue = strm_read_pending && !strm_read_issued && read_flushed
      && (strm_read_stream[0] == active_bank);
  assign flush_issue_read = flush_read_issue;
  assign flush_issue_valid = flush_read_issue ? '1 : flush_match;
  assign flush_pop = flush_read_issue ? '0 : flush_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_turn <= PORT_W'(PORTS - 1);
      ts_turn <= PORT_W'(PORTS - 1);
    end else begin
      if (launch_pop != '0) begin
        launch_turn <= launch_pick;
      end
      if (ts_pop != '0) begin
        ts_turn <= ts_pick;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    stg_stat_strm #(
        .CFG  (CFG),
        .FLUSH(1'b0)
    ) u_launch (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot        (active_bank == 1'(b)),
        .issue_valid (launch_issue_valid),
        .issue_read  (launch_issue_read),
        .issue_stream(launch_issue_stream),
        .issue_len   (launch_issue_len),
        .issue_late  (launch_issue_late),
        .snapshot    (snapshot),
        .read_done   (launch_read_done[b]),
        .read_row    (launch_read_row[b])
    );

    for (genvar p = 0; p < PORTS; p++) begin : g_flush
      stg_stat_strm #(
          .CFG  (CFG),
          .FLUSH(1'b1)
      ) u_flush (
          .clk         (clk),
          .rst_n       (rst_n),
          .slot        (active_bank == 1'(b)),
          .issue_valid (flush_issue_valid[p]),
          .issue_read  (flush_issue_read),
          .issue_stream(flush_issue_stream[p]),
          .issue_len   ('0),
          .issue_late  (1'b0),
          .snapshot    (snapshot),
          .read_done   (flush_read_done[b][p]),
          .read_row    (flush_read_row[b][p])
      );
    end
  end

  // flush read sum, in halves of 32 bits over three stages
  assign flush_rows_done = |flush_read_done;

  always_comb begin
    flush_rows = '0;
    for (int p = 0; p < PORTS; p++) begin
      flush_rows[p] = strm_read_stream[0] ? flush_read_row[1][p] : flush_read_row[0][p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pair_valid <= 1'b0;
      flush_pair_low <= '0;
      flush_pair_high <= '0;
      flush_sum_valid <= 1'b0;
      flush_sum_low <= '0;
      flush_sum_high <= '0;
      flush_sum_carry <= '0;
      flush_total_valid <= 1'b0;
      flush_total <= '0;
    end else begin
      flush_pair_valid <= flush_rows_done;
      if (flush_rows_done) begin
        for (int k = 0; k < 2; k++) begin
          flush_pair_low[k] <= (HALF_W + 1)'(flush_rows[2*k][HALF_W-1:0])
              + (HALF_W + 1)'(flush_rows[2*k+1][HALF_W-1:0]);
          flush_pair_high[k] <= flush_rows[2*k][COUNTER_W-1:HALF_W]
              + flush_rows[2*k+1][COUNTER_W-1:HALF_W];
        end
      end

      flush_sum_valid <= flush_pair_valid;
      if (flush_pair_valid) begin
        flush_sum_low <= (HALF_W + 1)'(flush_pair_low[0][HALF_W-1:0])
            + (HALF_W + 1)'(flush_pair_low[1][HALF_W-1:0]);
        flush_sum_high <= flush_pair_high[0] + flush_pair_high[1];
        flush_sum_carry <= 2'(flush_pair_low[0][HALF_W]) + 2'(flush_pair_low[1][HALF_W]);
      end

      flush_total_valid <= flush_sum_valid;
      if (flush_sum_valid) begin
        flush_total[HALF_W-1:0] <= flush_sum_low[HALF_W-1:0];
        flush_total[COUNTER_W-1:HALF_W] <= flush_sum_high + HALF_W'(flush_sum_carry)
            + HALF_W'(flush_sum_low[HALF_W]);
      end
    end
  end

  assign read_done = |{launch_read_done, flush_total_valid};

  // timestamp fifo, one port a cycle
  assign ts_push_valid = ts_any;

  always_comb begin
    ts_pop = '0;
    ts_pop[ts_pick] = ts_any && ts_push_ready;
  end

  stg_stat_ts #(
      .CFG(CFG)
  ) u_ts (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (ts_push_valid),
      .push_ready (ts_push_ready),
      .push_port  (ts_pick),
      .push_stream(ts_out[ts_pick].stream),
      .push_seq   (ts_out[ts_pick].seq),
      .push_launch(ts_out[ts_pick].launch),
      .push_late  (ts_out[ts_pick].late),
      .push_replay(ts_out[ts_pick].replay),
      .overflow   (ts_overflow),
      .pop        (ts_fifo_pop),
      .settled    (ts_settled),
      .count      (ts_count),
      .head_valid (ts_head_valid),
      .head_port  (ts_head_port),
      .head_stream(ts_head_stream),
      .head_seq   (ts_head_seq),
      .head_launch(ts_head_launch),
      .head_late  (ts_head_late),
      .head_replay(ts_head_replay)
  );

  assign ts_event = (ts_count != '0);

  // register decode
  assign in_port = reg_req.valid && (reg_req.addr >= WIN_STAT_PORT_BASE)
      && (reg_req.addr < WIN_STAT_PORT_BASE + WIN_STAT_PORT_SIZE);
  assign in_ts = reg_req.valid && (reg_req.addr >= WIN_TS_BASE)
      && (reg_req.addr < WIN_TS_BASE + WIN_TS_SIZE);
  assign in_strm = reg_req.valid && (reg_req.addr >= WIN_STAT_STRM_BASE)
      && (reg_req.addr < WIN_STAT_STRM_BASE + WIN_STAT_STRM_SIZE);
  assign port_offset = reg_req.addr[PORT_OFFSET_W-1:0];
  assign strm_offset = reg_req.addr[STRM_OFFSET_W-1:0];
  assign strm_stream = strm_offset[STRM_OFFSET_W-1:STRM_WORD_W];
  assign strm_word = strm_offset[STRM_WORD_W-1:0];
  assign port_index = port_offset[10:8];
  assign port_select = (32'(port_index) < PORTS) ? PORT_SELECT_W'(port_index) : '0;
  assign port_counter = port_offset[3+:PORT_COUNTER_SELECT_W];
  assign port_high = port_offset[2];

  always_comb begin
    logic [REG_DATA_W-1:0] head_word;
    ts_error  = ts_write;
    head_word = '0;
    case (32'(ts_offset))
      T_STATUS: head_word = 32'(ts_count);
      T_POP: ts_error = ts_write && !ts_head_valid;
      T_ID: begin
        head_word[T_ID_LATE] = ts_head_late;
        head_word[T_ID_REPLAY] = ts_head_replay;
        head_word[T_ID_PORT_LSB+:PORT_W] = ts_head_port;
        head_word[STREAM_W-1:0] = ts_head_stream;
      end
      T_SEQ: head_word = ts_head_seq;
      T_SEC_HI: head_word = 32'(ts_head_launch.sec[SEC_W-1:32]);
      T_SEC_LO: head_word = ts_head_launch.sec[31:0];
      T_NS: head_word = ts_head_launch.ns;
      default: ts_error = 1'b1;
    endcase

    // head registers read zero when the fifo is empty
    if (ts_error || (!ts_head_valid && (32'(ts_offset) != T_STATUS))) begin
      head_word = '0;
    end
    ts_rdata = head_word;
  end
  assign ts_write  = (host_state == HOST_TS) ? ts_held_write : reg_req.write;
  assign ts_offset = (host_state == HOST_TS) ? ts_held_offset : reg_req.addr[7:0];

  // requests answered from flops in the next cycle
  always_comb begin
    now_valid = 1'b0;
    now_error = 1'b0;
    now_rdata = '0;
    strm_wait = 1'b0;
    ts_wait   = 1'b0;
    if (in_port) begin
      now_valid = 1'b1;
      if (32'(port_offset) == S_SNAPSHOT) begin
        now_error = 1'b0;
      end else if (32'(port_offset) == S_SNAPSHOT_STATUS) begin
        now_rdata = 32'(snapshot_count);
        now_error = reg_req.write;
      end else if ((32'(port_index) >= PORTS) || (port_offset[7:0] >= 8'(8 * PORT_COUNTERS))) begin
        now_error = 1'b1;
      end else if (reg_req.write) begin
        now_error = 1'b1;
      end else if (port_high && high_valid && (reg_req.addr == high_addr)) begin
        now_rdata = high_latch;
      end else begin
        now_rdata = port_high ? port_count[port_select][port_counter][63:32]
            : port_count[port_select][port_counter][31:0];
      end
    end else if (in_ts) begin
      if (!ts_settled) begin
        ts_wait = 1'b1;
      end else begin
        now_valid = 1'b1;
        now_error = ts_error;
        now_rdata = ts_rdata;
      end
    end else if (in_strm) begin
      if (reg_req.write || (32'(strm_stream) >= CFG.streams) || (strm_word >= 6'h20)) begin
        now_valid = 1'b1;
        now_error = 1'b1;
      end else if (strm_word[2] && high_valid && (reg_req.addr == high_addr)) begin
        now_valid = 1'b1;
        now_rdata = high_latch;
      end else begin
        strm_wait = 1'b1;
      end
    end
  end

  assign snapshot = in_port && reg_req.write && (32'(port_offset) == S_SNAPSHOT);
  assign ts_fifo_pop = ts_write && (32'(ts_offset) == T_POP) && !ts_error
      && ((in_ts && ts_settled && (host_state == HOST_IDLE))
      || ((host_state == HOST_TS) && ts_settled));

  always_comb begin
    logic [LAUNCH_ROW_W-1:0] launch_row;
    launch_row = launch_read_done[1] ? launch_read_row[1] : launch_read_row[0];
    if (flush_total_valid) begin
      read_counter = flush_total;
    end else begin
      case (strm_read_word[2:1])
        2'(C_BYTES): read_counter = launch_row[COUNTER_W*C_BYTES+:COUNTER_W];
        2'(C_LATE): read_counter = launch_row[COUNTER_W*C_LATE+:COUNTER_W];
        default: read_counter = launch_row[COUNTER_W*C_FRAMES+:COUNTER_W];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state <= HOST_IDLE;
      reg_rsp <= '0;
      strm_read_pending <= 1'b0;
      strm_read_issued <= 1'b0;
      strm_read_stream <= '0;
      strm_read_word <= '0;
      high_latch <= '0;
      high_addr <= '0;
      high_valid <= 1'b0;
      snapshot_count <= '0;
      strm_read_addr <= '0;
      ts_held_write <= 1'b0;
      ts_held_offset <= '0;
    end else begin
      reg_rsp <= '0;
      if (snapshot) begin
        snapshot_count <= snapshot_count + 1'b1;
      end
      if ((launch_issue_valid && launch_issue_read) || flush_read_issue) begin
        strm_read_issued <= 1'b1;
      end

      // low-word reads latch the high word for the read that follows
      if (now_valid && !now_error && !reg_req.write && in_port && !port_high
          && (port_offset < PORT_OFFSET_W'(S_SNAPSHOT))) begin
        high_latch <= port_count[port_select][port_counter][63:32];
        high_addr  <= reg_req.addr + REG_ADDR_W'(4);
        high_valid <= 1'b1;
      end

      case (host_state)
        HOST_IDLE: begin
          if (now_valid) begin
            reg_rsp.valid <= 1'b1;
            reg_rsp.error <= now_error;
            reg_rsp.rdata <= now_error ? '0 : now_rdata;
          end else if (strm_wait) begin
            strm_read_pending <= 1'b1;
            strm_read_issued <= 1'b0;
            strm_read_stream <= strm_stream;
            strm_read_word <= strm_word[4:2];
            strm_read_addr <= reg_req.addr;
            host_state <= HOST_STRM;
          end else if (ts_wait) begin
            ts_held_write <= reg_req.write;
            ts_held_offset <= reg_req.addr[7:0];
            host_state <= HOST_TS;
          end
        end
        HOST_STRM: begin
          if (read_done && strm_read_issued) begin
            strm_read_pending <= 1'b0;
            strm_read_issued <= 1'b0;
            reg_rsp.valid <= 1'b1;
            reg_rsp.rdata <= strm_read_word[0] ? read_counter[63:32] : read_counter[31:0];
            if (!strm_read_word[0]) begin
              high_latch <= read_counter[63:32];
              high_addr  <= strm_read_addr + REG_ADDR_W'(4);
              high_valid <= 1'b1;
            end
            host_state <= HOST_IDLE;
          end
        end
        HOST_TS: begin
          if (ts_settled) begin
            reg_rsp.valid <= 1'b1;
            reg_rsp.error <= ts_error;
            reg_rsp.rdata <= ts_error ? '0 : ts_rdata;
            host_state <= HOST_IDLE;
          end
        end
        default: begin
          host_state <= HOST_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < PORTS; p++) begin : g_check
    launch_absorbed :
    assert property (@(posedge clk) disable iff (!rst_n) launch_evt_valid[p] |-> launch_in_ready[p])
    else $error("stg_stat: launch event of port %0d lost", p);

    timestamp_absorbed :
    assert property (@(posedge clk) disable iff (!rst_n) ts_in_valid[p] |-> ts_in_ready[p])
    else $error("stg_stat: timestamp of port %0d lost", p);

    launch_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
      launch_evt_valid[p] |=> !launch_evt_valid[p] [* 7])
    else $error("stg_stat: port %0d launched twice within eight cycles", p);

    replay_launch_bare :
    assert property (@(posedge clk) disable iff (!rst_n)
      launch_evt_valid[p] && launch_evt[p].replay |-> (launch_evt[p].stream == '0) && !launch_evt[p].be)
    else $error("stg_stat: replay launch of port %0d with a stream or the background flag", p);

    replay_flush_bare :
    assert property (@(posedge clk) disable iff (!rst_n)
      flush_evt_valid[p] && flush_evt[p].replay |-> (flush_evt[p].stream == '0))
    else $error("stg_stat: replay flush of port %0d with a stream", p);

    launch_stream_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      launch_evt_valid[p] |-> (32'(launch_evt[p].stream) < CFG.streams))
    else $error("stg_stat: launch event stream out of range");
  end

  response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |=> !reg_rsp.valid)
  else $error("stg_stat: response longer than one cycle");

  response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_rsp.valid |-> (reg_rsp == '0))
  else $error("stg_stat: response not zero while idle");

  issue_in_its_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!launch_issue_valid || (launch_issue_stream[0] == active_bank)))
  else $error("stg_stat: stream issued in the other bank's slot");

  for (genvar p = 0; p < PORTS; p++) begin : g_flush_check
    flush_in_its_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      flush_issue_valid[p] |-> (flush_issue_stream[p][0] == active_bank))
    else $error("stg_stat: flush of port %0d issued in the other bank's slot", p);

    flush_ready_until_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && !flush_evt_ready[p] |-> (32'(flush_count[p]) == FLUSH_DEPTH))
    else $error("stg_stat: flush queue of port %0d refused an event while not full", p);

    flush_held_while_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
      flush_evt_valid[p] && !flush_evt_ready[p] |=> flush_evt_valid[p] && $stable(
        flush_evt[p]
    ))
    else $error("stg_stat: flush event of port %0d withdrawn before it was taken", p);
  end

  flush_read_sum_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush_total_valid |-> !(|launch_read_done))
  else $error("stg_stat: flush and launch reads completed together");

  request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_state != HOST_IDLE) |-> !(in_port || in_ts || in_strm))
  else $error("stg_stat: second request while one is in flight");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
