module fv_replay (
  input logic                                  clk,
  input logic                                  rst_n,
  // register bus and time
  input logic                                  reg_valid,
  input logic                                  reg_write,
  input logic [stg_pkg::REG_ADDR_W-1:0]        reg_addr,
  input logic [31:0]                           reg_wdata,
  input stg_pkg::stg_time_t                    tl,
  // time-triggered path of the two ports
  input logic [1:0]                            req_ready,
  input logic [1:0]                            taken,
  input logic [1:0]                            line_ready,
  input logic [1:0]                            launch_valid,
  // memory
  input logic                                  arready,
  input logic                                  rvalid,
  input logic [stg_pkg::RP_ID_W-1:0]           rid,
  input logic [stg_pkg::RP_DATA_W-1:0]         rdata,
  input logic [1:0]                            rresp,
  input logic                                  rlast,
  // beat to follow
  input logic                                  pick
);

  import stg_pkg::*;
  import stg_replay_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned ROWS = 8;
  localparam int unsigned BURST = 4;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned QUEUE_W = $clog2(ROWS);
  localparam int unsigned COUNT_W = QUEUE_W + 1;

  localparam stg_cfg_t CFG = '{
    ports: PORTS,
    streams: 512,
    entries: 1024,
    templates: 512,
    stage_bytes: 16384,
    be_slots: 8,
    ts_depth: 512,
    lookahead_ns: 4000,
    replay_buf_bytes: ROWS * RP_ROW_BYTES,
    replay_addr_w: 48,
    replay_burst: BURST
  };

  // The write path never looks at beat data, so the proof drives bit 0 of it and holds the others
  // at zero, which keeps 511 bits of every data register out of the model.
  logic [RP_DATA_W-1:0] beat_value;

`ifdef FORMAL
  assign beat_value = {{(RP_DATA_W - 1) {1'b0}}, rdata[0]};
`else
  assign beat_value = rdata;
`endif

  stg_reg_req_t                              reg_req;
  stg_reg_rsp_t                              reg_rsp;
  stg_step_t                                 step;
  logic            [PORTS-1:0]               active;
  logic            [PORTS-1:0]               req_valid;
  stg_tt_req_t     [PORTS-1:0]               req;
  stg_next_t       [PORTS-1:0]               next;
  logic            [PORTS-1:0]               line_valid;
  logic            [PORTS-1:0][LINE_DATA_W-1:0] line_data;
  logic            [PORTS-1:0]               line_last;
  stg_launch_evt_t [PORTS-1:0]               launch_evt;
  stg_flush_evt_t  [PORTS-1:0]               flush_evt;
  logic            [PORTS-1:0]               done_evt;
  logic            [PORTS-1:0]               stopped_evt;
  logic            [PORTS-1:0]               error_evt;
  logic                                      arvalid;
  logic            [CFG.replay_addr_w-1:0]   araddr;
  logic            [RP_ID_W-1:0]             arid;
  logic            [7:0]                     arlen;
  logic            [2:0]                     arsize;
  logic            [1:0]                     arburst;
  logic            [3:0]                     arcache;
  logic            [2:0]                     arprot;
  logic            [3:0]                     arqos;
  logic                                      rready;

  assign reg_req.valid = reg_valid;
  assign reg_req.write = reg_write;
  assign reg_req.addr = reg_addr;
  assign reg_req.wdata = reg_wdata;
  assign step = '0;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      launch_evt[port] = '0;
      launch_evt[port].replay = 1'b1;
      flush_evt[port] = '0;
    end
  end

  stg_replay #(
    .CFG(CFG)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .tl(tl),
    .step(step),
    .rewind_done('0),
    .cal_oper_nonzero('0),
    .cal_pending('0),
    .rp_active(active),
    .rp_req_valid(req_valid),
    .rp_req(req),
    .rp_req_ready(req_ready),
    .rp_next(next),
    .rp_taken(taken),
    .rp_line_valid(line_valid),
    .rp_line_data(line_data),
    .rp_line_last(line_last),
    .rp_line_ready(line_ready),
    .launch_evt_valid(launch_valid),
    .launch_evt(launch_evt),
    .flush_evt_valid('0),
    .flush_evt(flush_evt),
    .flush_evt_ready('1),
    .rp_done_evt(done_evt),
    .rp_stopped_evt(stopped_evt),
    .rp_error_evt(error_evt),
    .m_axi_arvalid(arvalid),
    .m_axi_arready(arready),
    .m_axi_araddr(araddr),
    .m_axi_arid(arid),
    .m_axi_arlen(arlen),
    .m_axi_arsize(arsize),
    .m_axi_arburst(arburst),
    .m_axi_arcache(arcache),
    .m_axi_arprot(arprot),
    .m_axi_arqos(arqos),
    .m_axi_rvalid(rvalid),
    .m_axi_rready(rready),
    .m_axi_rdata(beat_value),
    .m_axi_rid(rid),
    .m_axi_rresp(rresp),
    .m_axi_rlast(rlast)
  );

  // what the proof reads inside each port
  logic    [PORTS-1:0]            start;
  rp_row_t [PORTS-1:0]            free_row;
  rp_row_t [PORTS-1:0]            written_row;
  rp_row_t [PORTS-1:0]            alloc_row;
  logic    [PORTS-1:0]            write_en;
  logic    [PORTS-1:0][1:0]       bank_we;
  logic    [PORTS-1:0][1:0][ROW_W-2:0] bank_addr;
  logic    [PORTS-1:0][RP_DATA_W-1:0] bank_wdata;
  logic    [PORTS-1:0]            loop_wrapped;
  logic    [PORTS-1:0]            busy;
  logic    [PORTS-1:0]            ended;
  logic    [PORTS-1:0]            fetching;
  logic    [PORTS-1:0]            fetch_shape;

  for (genvar port = 0; port < PORTS; port++) begin : g_view
    assign start[port] = u_dut.g_port[port].u_port.start;
    assign free_row[port] = u_dut.g_port[port].u_port.free_row;
    assign written_row[port] = u_dut.g_port[port].u_port.written_row;
    assign alloc_row[port] = u_dut.g_port[port].u_port.u_fetch.alloc_row;
    assign write_en[port] = u_dut.g_port[port].u_port.u_buf.write_en;
    assign bank_we[port] = u_dut.g_port[port].u_port.u_buf.bank_we;
    assign bank_addr[port] = u_dut.g_port[port].u_port.u_buf.bank_addr;
    assign bank_wdata[port] = u_dut.g_port[port].u_port.u_buf.write_data;
    assign loop_wrapped[port] = u_dut.g_port[port].u_port.u_fetch.fetch_loop != '0;
    assign busy[port] = u_dut.g_port[port].u_port.busy;
    assign ended[port] = u_dut.g_port[port].u_port.ended;
    assign fetching[port] = u_dut.g_port[port].u_port.u_fetch.active;
    // a fetch that runs has rows left in its loop and a loop of at least one row
    assign fetch_shape[port] = !u_dut.g_port[port].u_port.u_fetch.active
        || u_dut.g_port[port].u_port.u_fetch.fetch_left != '0
           && u_dut.g_port[port].u_port.u_fetch.fetch_left
              <= u_dut.g_port[port].u_port.u_fetch.loop_rows;
  end

  // start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Memory model: the bursts of each ID in the order they were accepted, as lengths. Beats of
  // one ID come in that order, and beats of the two IDs may interleave in any way.
  logic                                  ar_taken;
  logic                                  r_taken;
  logic [PORTS-1:0][ROWS-1:0][4:0]       burst_len;
  logic [PORTS-1:0][ROWS-1:0][3:0]       burst_order;
  logic [PORTS-1:0][QUEUE_W-1:0]         queue_head;
  logic [PORTS-1:0][QUEUE_W-1:0]         queue_tail;
  logic [PORTS-1:0][COUNT_W-1:0]         queue_count;
  logic [PORTS-1:0][4:0]                 beat_in_burst;
  logic [3:0]                            ar_order;
  logic [PORTS-1:0][4:0]                 head_len;
  logic [PORTS-1:0][3:0]                 head_order;
  logic                                  last_beat;

  assign ar_taken = arvalid && arready;
  assign r_taken = rvalid && rready;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      head_len[port] = burst_len[port][queue_head[port]];
      head_order[port] = burst_order[port][queue_head[port]];
    end
    last_beat = (32'(rid) < PORTS) && (beat_in_burst[1'(rid)] + 1'b1 == head_len[1'(rid)]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_len <= '0;
      burst_order <= '0;
      queue_head <= '0;
      queue_tail <= '0;
      queue_count <= '0;
      beat_in_burst <= '0;
      ar_order <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (ar_taken && 32'(arid) == port) begin
          burst_len[port][queue_tail[port]] <= 5'(arlen) + 1'b1;
          burst_order[port][queue_tail[port]] <= ar_order;
          queue_tail[port] <= queue_tail[port] + 1'b1;
        end
        if (r_taken && 32'(rid) == port) begin
          if (last_beat) begin
            beat_in_burst[port] <= '0;
            queue_head[port] <= queue_head[port] + 1'b1;
          end else begin
            beat_in_burst[port] <= beat_in_burst[port] + 1'b1;
          end
        end
        queue_count[port] <= queue_count[port]
                             + COUNT_W'(ar_taken && 32'(arid) == port)
                             - COUNT_W'(r_taken && 32'(rid) == port && last_beat);
      end
      if (ar_taken) begin
        ar_order <= ar_order + 1'b1;
      end
    end
  end

  // Rows of each port since its latest start: asked on the address channel, the burst waiting
  // there included, and beats taken on the read channel.
  rp_row_t [PORTS-1:0] accepted;
  rp_row_t [PORTS-1:0] asked;
  rp_row_t [PORTS-1:0] delivered;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      asked[port] = accepted[port]
                    + ((arvalid && 32'(arid) == port) ? RP_ROWC_W'(arlen) + 1'b1 : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
      delivered <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (start[port]) begin
          accepted[port] <= '0;
          delivered[port] <= '0;
        end else begin
          if (ar_taken && 32'(arid) == port) begin
            accepted[port] <= accepted[port] + RP_ROWC_W'(arlen) + 1'b1;
          end
          if (r_taken && 32'(rid) == port) begin
            delivered[port] <= delivered[port] + 1'b1;
          end
        end
      end
    end
  end

  // every beat taken, with the row it must land in
  logic                 beat_q;
  logic [RP_ID_W-1:0]   beat_id_q;
  rp_row_t              beat_index_q;
  logic [RP_DATA_W-1:0] beat_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
      beat_id_q <= '0;
      beat_index_q <= '0;
    end else begin
      beat_q <= r_taken;
      beat_id_q <= rid;
      beat_index_q <= delivered[1'(rid)];
    end
  end

  always_ff @(posedge clk) begin
    beat_data_q <= beat_value;
  end

  // One beat, picked when it is taken, is followed until its row is freed or its port starts
  // again. The pick is free, so the proof covers every beat.
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_TAKEN,
    TRACK_HELD
  } track_e;

  track_e                 track;
  logic                   track_port;
  rp_row_t                track_index;
  logic [RP_DATA_W-1:0]   track_data;
  logic                   pick_now;
  logic                   track_freed;

  assign pick_now = pick && r_taken && track == TRACK_IDLE && 32'(rid) < PORTS;
  assign track_freed = row_before(track_index, free_row[track_port]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track <= TRACK_IDLE;
      track_port <= 1'b0;
      track_index <= '0;
    end else begin
      case (track)
        TRACK_IDLE: begin
          if (pick_now) begin
            track <= TRACK_TAKEN;
            track_port <= 1'(rid);
            track_index <= delivered[1'(rid)];
          end
        end
        TRACK_TAKEN: begin
          track <= TRACK_HELD;
        end
        default: begin
          if (start[track_port] || track_freed) begin
            track <= TRACK_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pick_now) begin
      track_data <= beat_value;
    end
  end

  // The memory model's rules and the free row of the line reader are assumed in the proof only.
  // In simulation the testbench meets the first by construction and the real line reader
  // drives the second, and the stimulus checks below confirm both at each edge.
  rp_row_t [PORTS-1:0] free_before;
  logic    [PORTS-1:0] start_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_before <= '0;
      start_before <= '0;
    end else begin
      free_before <= free_row;
      start_before <= start;
    end
  end

  // The host has one request in flight, so requests reach the unit at least four cycles apart.
  // The proof allows any two requests that are not in consecutive cycles, which is enough for
  // the arm checks, formed a cycle ahead, to see the parameters written before the arm.
  logic reg_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_before <= 1'b0;
    end else begin
      reg_before <= reg_valid;
    end
  end

  logic [PORTS-1:0] free_rule;
  logic             beat_rule;
  logic             reg_rule;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      free_rule[port] = start_before[port] ? free_row[port] == '0
                        : !row_before(free_row[port], free_before[port])
                          && !row_before(written_row[port], free_row[port]);
    end
    beat_rule = !rvalid || (32'(rid) < PORTS && queue_count[1'(rid)] != '0 && rlast == last_beat);
    reg_rule = !(reg_valid && reg_before);
  end

`ifdef FORMAL
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (beat_rule);
    assume (reg_rule);
    assume (&free_rule);
    // only the followed beat carries data, and one nonzero value stands for every value
    assume (rdata[0] == pick_now);
  end
`endif

  // properties
  // beats still owed by the memory model, summed over its bursts
  rp_row_t [PORTS-1:0] queued;
  logic    [PORTS-1:0] queue_shape;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      queued[port] = '0;
      queue_shape[port] = 32'(queue_count[port]) <= ROWS
                          && queue_tail[port] == QUEUE_W'(queue_head[port] + queue_count[port])
                          && (queue_count[port] != '0 || beat_in_burst[port] == '0);
      for (int place = 0; place < ROWS; place++) begin
        if (place < 32'(queue_count[port])) begin
          queued[port] = queued[port] + RP_ROWC_W'(burst_len[port][QUEUE_W'(queue_head[port] + place)]);
          if (burst_len[port][QUEUE_W'(queue_head[port] + place)] == '0
              || 32'(burst_len[port][QUEUE_W'(queue_head[port] + place)]) > BURST) begin
            queue_shape[port] = 1'b0;
          end
        end
      end
      queued[port] = queued[port] - RP_ROWC_W'(beat_in_burst[port]);
    end
  end

  logic [PORTS-1:0] space_ok;
  logic [PORTS-1:0] owed_queued;
  logic [PORTS-1:0] idle_quiet;
  logic             ar_shape;
  logic [PORTS-1:0] asked_counted;
  logic [PORTS-1:0] delivered_counted;
  logic [PORTS-1:0] bursts_owed;
  logic [PORTS-1:0] start_quiet;
  logic [PORTS-1:0] written_once;
  logic             in_place;
  logic             data_kept;
  logic             tracked_intact;
  logic             tracked_held;
  rp_row_t [PORTS-1:0] owed;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      space_ok[port] = 32'(RP_ROWC_W'(asked[port] - free_row[port])) <= ROWS
                       && RP_ROWC_W'(written_row[port] - free_row[port])
                          <= RP_ROWC_W'(asked[port] - free_row[port]);
      asked_counted[port] = alloc_row[port] == asked[port];
      delivered_counted[port] = RP_ROWC_W'(written_row[port] + write_en[port]) == delivered[port];
      owed[port] = accepted[port] - delivered[port];
      bursts_owed[port] = (queue_count[port] == '0) == (owed[port] == '0)
                          && 32'(queue_count[port]) <= ROWS
                          && (queue_count[port] == '0 || beat_in_burst[port] < head_len[port]);
      start_quiet[port] = !start[port] || (asked[port] == delivered[port] && !write_en[port]);
      owed_queued[port] = owed[port] == queued[port] && queue_shape[port];
      idle_quiet[port] = busy[port] || asked[port] == delivered[port] && !write_en[port]
                                       && (ended[port] || !fetching[port]);
      written_once[port] = (bank_we[port] != '0) == (beat_q && 32'(beat_id_q) == port)
                           && bank_we[port] != '1;
    end
    ar_shape = (!arvalid || 32'(arid) < PORTS && 32'(arlen) < BURST)
               && 32'(u_dut.ar_next) < PORTS && (!u_dut.cfg_valid_q || reg_before);
    in_place = !beat_q || bank_we[1'(beat_id_q)][beat_index_q[0]]
               && bank_addr[1'(beat_id_q)][beat_index_q[0]] == beat_index_q[ROW_W-1:1]
               && bank_wdata[1'(beat_id_q)] == beat_data_q;
    tracked_intact = track != TRACK_TAKEN || bank_wdata[track_port] == track_data;
    data_kept = track != TRACK_HELD || start[track_port] || track_freed
                || !(bank_we[track_port][track_index[0]]
                     && bank_addr[track_port][track_index[0]] == track_index[ROW_W-1:1]);
    tracked_held = track != TRACK_HELD || start[track_port]
                   || row_before(track_index, written_row[track_port]);
  end

  always_comb begin
    if (rst_n && started) begin
      space_never_exceeded : assert (&space_ok);
      beat_written_once : assert (&written_once);
      beat_in_place : assert (in_place);
      tracked_beat_intact : assert (tracked_intact);
      tracked_row_kept : assert (data_kept);
      tracked_row_written : assert (tracked_held);
      rows_asked_counted : assert (&asked_counted);
      rows_delivered_counted : assert (&delivered_counted);
      bursts_match_rows : assert (&bursts_owed);
      start_when_quiet : assert (&start_quiet);
      owed_in_bursts : assert (&owed_queued);
      quiet_when_idle : assert (&idle_quiet);
      fetch_in_loop : assert (&fetch_shape);
      burst_in_range : assert (ar_shape);
    end
  end

  // reach
  logic interleaved;
  logic overtaken;
  logic [PORTS-1:0] full;
  logic wrapped;

  always_comb begin
    interleaved = r_taken && 32'(rid) == 1 && queue_count[0] != '0 && beat_in_burst[0] != '0;
    overtaken = r_taken && 32'(rid) == 1 && last_beat && queue_count[0] != '0
                && 4'(head_order[1] - head_order[0]) < 4'(ar_order - head_order[0]);
    for (int port = 0; port < PORTS; port++) begin
      full[port] = 32'(RP_ROWC_W'(alloc_row[port] - free_row[port])) == ROWS;
    end
    wrapped = beat_q && 32'(beat_index_q) == ROWS;
  end

  always_comb begin
    if (rst_n && started) begin
      beats_interleaved : cover (interleaved);
      burst_overtaken : cover (overtaken);
      both_ports_reading : cover (queue_count[0] != '0 && queue_count[1] != '0);
      buffer_full : cover (full[0]);
      buffer_full_both : cover (&full);
      row_wrapped : cover (wrapped);
      loop_wrapped_row : cover (beat_q && loop_wrapped[0]);
      tracked_freed : cover (track == TRACK_HELD && track_freed && !start[track_port]);
    end
  end

`ifndef FORMAL
  stimulus_beat_sva :
  assert property (@(posedge clk) disable iff (!rst_n) beat_rule);

  stimulus_reg_sva :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rule);

  stimulus_free_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &free_rule);

  space_never_exceeded_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &space_ok);

  beat_written_once_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &written_once);

  beat_in_place_sva :
  assert property (@(posedge clk) disable iff (!rst_n) in_place);

  tracked_beat_intact_sva :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_intact);

  tracked_row_kept_sva :
  assert property (@(posedge clk) disable iff (!rst_n) data_kept);

  tracked_row_written_sva :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_held);

  rows_counted_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &asked_counted && &delivered_counted);

  bursts_match_rows_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &bursts_owed);

  start_when_quiet_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &start_quiet);

  owed_in_bursts_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &owed_queued);

  quiet_when_idle_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &idle_quiet);

  fetch_in_loop_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &fetch_shape);

  burst_in_range_sva :
  assert property (@(posedge clk) disable iff (!rst_n) ar_shape);
`endif

endmodule
