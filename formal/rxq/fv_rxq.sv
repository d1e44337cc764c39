module fv_rxq (
  input logic                                clk,
  input logic                                rst_n,
  input logic                    [3:0]       rec_valid,
  input stg_rx_pkg::stg_rx_rec_t [3:0]       rec,
  input logic                                host_read,
  input logic                    [2:0]       host_stream,
  input logic                    [3:0]       host_word
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_rx_pkg::*;

  localparam stg_cfg_t CFG = '{
    ports: 4,
    streams: 8,
    entries: 1024,
    templates: 512,
    stage_bytes: 16384,
    be_slots: 8,
    ts_depth: 512,
    lookahead_ns: 4000,
    replay_buf_bytes: 32768,
    replay_addr_w: 48,
    replay_burst: 16
  };

  localparam int unsigned PORTS = 4;
  localparam int unsigned BANKS = 2;
  localparam int unsigned SPACING = 9;
  localparam int unsigned WAIT_MAX = 8;
  localparam int unsigned ISSUE_MAX = WAIT_MAX + 1;
  localparam int unsigned FIGURE_WORDS = 11;

  // two sequence numbers mark the followed records and no other record carries them
  localparam logic [SEQ_W-1:0] MARK_FIRST = '1;
  localparam logic [SEQ_W-1:0] MARK_SECOND = {{(SEQ_W - 1){1'b1}}, 1'b0};

  stg_reg_req_t reg_req;
  stg_reg_rsp_t reg_rsp;
  logic         clear;

  assign reg_req.valid = host_read;
  assign reg_req.write = 1'b0;
  assign reg_req.addr = WIN_RX_STRM_BASE + REG_ADDR_W'({host_stream, host_word, 3'b000});
  assign reg_req.wdata = '0;

  stg_rx_stream #(
    .CFG(CFG)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .clear(clear),
    .rec_valid(rec_valid),
    .rec(rec)
  );

  // start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // record spacing per port, saturating at the shortest gap
  logic [PORTS-1:0][3:0] gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        gap[port] <= 4'(SPACING - 1);
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (rec_valid[port]) begin
          gap[port] <= '0;
        end else if (32'(gap[port]) < SPACING - 1) begin
          gap[port] <= gap[port] + 1'b1;
        end
      end
    end
  end

  // host reads, one in flight
  logic host_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy <= 1'b0;
    end else if (host_read) begin
      host_busy <= 1'b1;
    end else if (u_dut.read_pending && (|u_dut.read_done)) begin
      host_busy <= 1'b0;
    end
  end

  // bank view
  logic [BANKS-1:0]            issue_record;
  logic [BANKS-1:0]            popped;
  logic [BANKS-1:0][SEQ_W-1:0] issue_seq;
  stg_rx_rec_t [BANKS-1:0]     issue_rec;

  assign issue_record[0] = u_dut.g_bank[0].u_bank.issue && !u_dut.g_bank[0].u_bank.issue_op.read;
  assign issue_record[1] = u_dut.g_bank[1].u_bank.issue && !u_dut.g_bank[1].u_bank.issue_op.read;
  assign issue_rec[0] = u_dut.g_bank[0].u_bank.issue_op.rec;
  assign issue_rec[1] = u_dut.g_bank[1].u_bank.issue_op.rec;
  assign issue_seq[0] = issue_rec[0].seq;
  assign issue_seq[1] = issue_rec[1].seq;

  // an issued record reaches the write register of its bank three cycles later
  logic [2:0][BANKS-1:0] issued_before;
  logic [BANKS-1:0]      writing;

  assign writing[0] = u_dut.g_bank[0].u_bank.write_pending;
  assign writing[1] = u_dut.g_bank[1].u_bank.write_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped <= '0;
      issued_before <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        popped[bank] <= |u_dut.pop[bank];
      end
      issued_before <= {issued_before[1:0], issue_record};
    end
  end

  // Two followed records, each marked by its sequence number. The first is armed only while the
  // second is idle, and the second only after the first or in the same cycle on a higher port,
  // so the first always comes first in end-word then port order. A mark can fall on any record,
  // so the two stand for every pair.
  logic [1:0]              arm;
  logic [1:0][1:0]         arm_port;
  logic [1:0]              waiting;
  logic [1:0]              same_cycle;
  logic [1:0][3:0]         waited;
  logic [1:0][1:0]         port_of;
  stg_rx_rec_t [1:0]       tracked;
  logic [1:0]              bank_of;
  logic [1:0][BANKS-1:0]   issue_mark;
  logic [1:0]              issued;
  logic [1:0][SEQ_W-1:0]   mark;

  assign mark[0] = MARK_FIRST;
  assign mark[1] = MARK_SECOND;

  always_comb begin
    for (int follow = 0; follow < 2; follow++) begin
      arm[follow] = 1'b0;
      arm_port[follow] = '0;
      for (int port = 0; port < PORTS; port++) begin
        if (rec_valid[port] && rec[port].seq == mark[follow]) begin
          arm[follow] = 1'b1;
          arm_port[follow] = 2'(port);
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        issue_mark[follow][bank] = issue_record[bank] && issue_seq[bank] == mark[follow];
      end
      issued[follow] = |issue_mark[follow];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
      same_cycle <= '0;
      waited <= '0;
      port_of <= '0;
      tracked <= '0;
      bank_of <= '0;
    end else begin
      for (int follow = 0; follow < 2; follow++) begin
        if (arm[follow]) begin
          waiting[follow] <= 1'b1;
          waited[follow] <= 4'd1;
          port_of[follow] <= arm_port[follow];
          tracked[follow] <= rec[arm_port[follow]];
          bank_of[follow] <= rec[arm_port[follow]].stream[0];
        end else if (issued[follow]) begin
          waiting[follow] <= 1'b0;
        end else if (waiting[follow] && waited[follow] != '1) begin
          waited[follow] <= waited[follow] + 1'b1;
        end
      end
      if (arm[1]) begin
        same_cycle[1] <= arm[0];
      end
    end
  end

  // The input constraints are assumed in the proof only. In simulation an immediate assumption
  // would also see the inputs between clock edges, so the twin's stimulus meets them by
  // construction and the stimulus checks below confirm them at each edge.
`ifdef FORMAL
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    for (int port = 0; port < PORTS; port++) begin
      if (rec_valid[port]) begin
        assume (32'(gap[port]) == SPACING - 1);
        assume (32'(rec[port].stream) < CFG.streams);
      end
`ifdef FORMAL
      // The queues and the banks never look at a record's fields other than its stream, so
      // the proof gives them values only in the followed records, to keep the solver off free
      // data that no property can see.
      if (rec[port].seq != MARK_FIRST && rec[port].seq != MARK_SECOND) begin
        assume (rec[port].seq == '0 && rec[port].len == '0 && !rec[port].late
                && !rec[port].lat_valid && rec[port].latency == '0);
      end
`endif
      for (int other = 0; other < port; other++) begin
        if (rec_valid[port] && rec_valid[other]) begin
          assume (rec[port].seq != rec[other].seq || (rec[port].seq != MARK_FIRST
                                                      && rec[port].seq != MARK_SECOND));
        end
      end
    end
    if (arm[0]) begin
      assume (!waiting[0] && !waiting[1] && (!arm[1] || arm_port[0] < arm_port[1]));
    end
    if (arm[1]) begin
      assume (!waiting[1] && (waiting[0] || arm[0]));
    end
    if (host_read) begin
      assume (!host_busy && !u_dut.read_pending && 32'(host_word) < FIGURE_WORDS);
    end
  end
`endif

  // queue pointers, one record of a port in flight, and where each followed record is
  logic [BANKS-1:0][PORTS-1:0]           pointers_agree;
  logic [BANKS-1:0][PORTS-1:0][3:0]      age;
  logic [1:0][BANKS-1:0][PORTS-1:0]      mark_held;
  logic [1:0][BANKS-1:0]                 mark_issuing;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_view
    for (genvar port = 0; port < PORTS; port++) begin : g_port_view
      assign pointers_agree[bank][port] = u_dut.g_bank_queue[bank].g_port_queue[port].u_queue.wr_ptr
          == (u_dut.g_bank_queue[bank].g_port_queue[port].u_queue.rd_ptr
              ^ u_dut.queue_count[bank][port][0]);
      assign age[bank][port] = 4'(RX_TAG_W'(u_dut.now - u_dut.head[bank][port].tag));
      for (genvar follow = 0; follow < 2; follow++) begin : g_follow_view
        assign mark_held[follow][bank][port] = u_dut.head_valid[bank][port]
            && u_dut.head[bank][port].rec.seq == mark[follow];
      end
    end
  end

  always_comb begin
    for (int follow = 0; follow < 2; follow++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        mark_issuing[follow][bank] = (u_dut.phase == 1'(bank))
            && (bank == 0 ? u_dut.g_bank[0].u_bank.issue_op.valid
                          && !u_dut.g_bank[0].u_bank.issue_op.read
                          : u_dut.g_bank[1].u_bank.issue_op.valid
                          && !u_dut.g_bank[1].u_bank.issue_op.read)
            && issue_seq[bank] == mark[follow];
      end
    end
  end

  logic pointers_ok;
  logic spacing_ok;
  logic issue_ok;
  logic [1:0] located;
  logic pair_ok;

  always_comb begin
    pointers_ok = &pointers_agree;
    spacing_ok = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      if (u_dut.head_valid[0][port] && u_dut.head_valid[1][port]) begin
        spacing_ok = 1'b0;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (u_dut.head_valid[bank][port] && age[bank][port] != gap[port] + 1'b1) begin
          spacing_ok = 1'b0;
        end
      end
    end
    issue_ok = !(u_dut.phase && u_dut.g_bank[0].u_bank.issue_op.valid)
               && !(!u_dut.phase && u_dut.g_bank[1].u_bank.issue_op.valid);
    for (int follow = 0; follow < 2; follow++) begin
      if (!waiting[follow]) begin
        located[follow] = (mark_held[follow] == '0) && (mark_issuing[follow] == '0);
      end else if (mark_issuing[follow] != '0) begin
        located[follow] = (mark_held[follow] == '0)
            && (mark_issuing[follow] == (BANKS'(1) << bank_of[follow]))
            && issue_rec[bank_of[follow]] == tracked[follow];
      end else begin
        located[follow] = (mark_held[follow][bank_of[follow]] == (PORTS'(1) << port_of[follow]))
            && (mark_held[follow][!bank_of[follow]] == '0)
            && u_dut.head[bank_of[follow]][port_of[follow]].rec == tracked[follow]
            && age[bank_of[follow]][port_of[follow]] == waited[follow];
      end
    end
    pair_ok = !(waiting[0] && waiting[1])
              || waited[0] > waited[1]
              || waited[0] == waited[1] && port_of[0] < port_of[1];
  end

  // proof properties
  logic no_overflow;
  logic one_held;
  logic wait_bounded;
  logic pick_issued;
  logic issue_written;
  logic [1:0] once;
  logic [1:0] intact;
  logic [1:0] in_time;
  logic in_order;

  always_comb begin
    no_overflow = 1'b1;
    one_held = 1'b1;
    wait_bounded = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (u_dut.queue_push[bank][port] && !u_dut.queue_ready[bank][port]) begin
          no_overflow = 1'b0;
        end
        if (32'(u_dut.queue_count[bank][port]) > 1) begin
          one_held = 1'b0;
        end
        if (u_dut.head_valid[bank][port]
            && 32'(RX_TAG_W'(u_dut.now - u_dut.head[bank][port].tag)) > WAIT_MAX) begin
          wait_bounded = 1'b0;
        end
      end
    end
    pick_issued = (issue_record == popped);
    issue_written = (writing == issued_before[2]);
    for (int follow = 0; follow < 2; follow++) begin
      once[follow] = !issued[follow] || waiting[follow];
      intact[follow] = !issued[follow] || issue_mark[follow][bank_of[follow]]
                       && issue_rec[bank_of[follow]] == tracked[follow];
      in_time[follow] = !waiting[follow] || 32'(waited[follow]) <= ISSUE_MAX;
    end
    in_order = !(issued[1] && waiting[0] && bank_of[0] == bank_of[1]);
  end

  always_comb begin
    if (rst_n && started) begin
      queue_no_overflow : assert (no_overflow);
      queue_holds_one : assert (one_held);
      head_wait_bounded : assert (wait_bounded);
      pick_then_issue : assert (pick_issued);
      issue_then_write : assert (issue_written);
      issued_once_first : assert (once[0]);
      issued_once_second : assert (once[1]);
      issued_intact_first : assert (intact[0]);
      issued_intact_second : assert (intact[1]);
      issued_in_time_first : assert (in_time[0]);
      issued_in_time_second : assert (in_time[1]);
      issued_in_order : assert (in_order);
      queue_pointers_agree : assert (pointers_ok);
      queue_ages_spaced : assert (spacing_ok);
      issue_in_slot : assert (issue_ok);
      followed_located_first : assert (located[0]);
      followed_located_second : assert (located[1]);
      followed_pair_ordered : assert (pair_ok);
    end
  end

  // reach
  logic [BANKS-1:0][PORTS-1:0][3:0] since_push;
  logic [BANKS-1:0][PORTS-1:0]      recent;
  logic [BANKS-1:0]                 popped_before;
  logic                             spread;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_before <= '0;
    end else begin
      popped_before <= popped;
    end
  end

  // records of all four ports for bank 0 in four different cycles of one window
  assign spread = u_dut.queue_push[0][0] && 32'(since_push[0][1]) < SPACING - 1
                  && 32'(since_push[0][2]) < SPACING - 1 && 32'(since_push[0][3]) < SPACING - 1
                  && since_push[0][1] != since_push[0][2] && since_push[0][1] != since_push[0][3]
                  && since_push[0][2] != since_push[0][3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_push <= '1;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int port = 0; port < PORTS; port++) begin
          if (u_dut.queue_push[bank][port]) begin
            since_push[bank][port] <= '0;
          end else if (since_push[bank][port] != '1) begin
            since_push[bank][port] <= since_push[bank][port] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < PORTS; port++) begin
        recent[bank][port] = u_dut.queue_push[bank][port]
                             || 32'(since_push[bank][port]) < SPACING - 1;
      end
    end
  end

  always_comb begin
    if (rst_n && started) begin
      four_ports_at_once : cover (&rec_valid);
      four_on_one_bank : cover (&recent[0] && u_dut.queue_push[0][0]);
      four_on_one_bank_spread : cover (spread);
      longest_wait : cover (issued[0] && 32'(waited[0]) == ISSUE_MAX);
      same_cycle_same_bank : cover (issued[1] && same_cycle[1] && bank_of[0] == bank_of[1]);
      host_read_free_slot : cover (|u_dut.read_taken);
      host_read_after_record : cover (u_dut.read_taken[0] && popped_before[0]);
      later_same_bank : cover (issued[1] && !same_cycle[1] && bank_of[0] == bank_of[1]);
    end
  end

`ifndef FORMAL
  stimulus_spaced_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_valid & ~{gap[3] == 4'(SPACING - 1), gap[2] == 4'(SPACING - 1),
                   gap[1] == 4'(SPACING - 1), gap[0] == 4'(SPACING - 1)}) == '0);

  stimulus_followed_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!arm[0] || !waiting[0] && !waiting[1] && (!arm[1] || arm_port[0] < arm_port[1]))
    && (!arm[1] || !waiting[1] && (waiting[0] || arm[0])));

  stimulus_host_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_read |-> !host_busy && !u_dut.read_pending && 32'(host_word) < FIGURE_WORDS);

  queue_no_overflow_sva :
  assert property (@(posedge clk) disable iff (!rst_n) no_overflow);

  queue_holds_one_sva :
  assert property (@(posedge clk) disable iff (!rst_n) one_held);

  head_wait_bounded_sva :
  assert property (@(posedge clk) disable iff (!rst_n) wait_bounded);

  pick_then_issue_sva :
  assert property (@(posedge clk) disable iff (!rst_n) pick_issued);

  issue_then_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n) issue_written);

  issued_once_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &once);

  issued_intact_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &intact);

  issued_in_time_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &in_time);

  issued_in_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n) in_order);

  queue_state_sva :
  assert property (@(posedge clk) disable iff (!rst_n) pointers_ok && spacing_ok && issue_ok);

  followed_located_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &located && pair_ok);
`endif

endmodule
