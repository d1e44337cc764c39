module stg_replay #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input req_t reg_req,
    output rsp_t reg_rsp,
    input stg_pkg::stg_time_t tl,
    input stg_pkg::stg_step_t step,
    input logic [CFG.ports-1:0] rewind_done,
    input logic [CFG.ports-1:0] cal_oper_nonzero,
    input logic [CFG.ports-1:0] cal_pending,
    output logic [CFG.ports-1:0] rp_active,
    output logic [CFG.ports-1:0] rp_req_valid,
    output stg_pkg::stg_tt_req_t [CFG.ports-1:0] rp_req,
    input logic [CFG.ports-1:0] rp_req_ready,
    output stg_pkg::stg_next_t [CFG.ports-1:0] rp_next,
    input logic [CFG.ports-1:0] rp_taken,
    output logic [CFG.ports-1:0] rp_line_valid,
    output logic [CFG.ports-1:0][stg_pkg::LINE_DATA_W-1:0] rp_line_data,
    output logic [CFG.ports-1:0] rp_line_last,
    input logic [CFG.ports-1:0] rp_line_ready,
    input logic [CFG.ports-1:0] launch_evt_valid,
    input stg_pkg::stg_launch_evt_t [CFG.ports-1:0] launch_evt,
    input logic [CFG.ports-1:0] flush_evt_valid,
    input stg_pkg::stg_flush_evt_t [CFG.ports-1:0] flush_evt,
    input logic [CFG.ports-1:0] flush_evt_ready,
    output logic [CFG.ports-1:0] rp_done_evt,
    output logic [CFG.ports-1:0] rp_stopped_evt,
    output logic [CFG.ports-1:0] rp_error_evt,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [CFG.replay_addr_w-1:0] m_axi_araddr,
    output logic [stg_pkg::RP_ID_W-1:0] m_axi_arid,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [stg_pkg::RP_DATA_W-1:0] m_axi_rdata,
    input logic [stg_pkg::RP_ID_W-1:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam int unsigned OFFSET_W = $clog2(32'(WIN_REPLAY_SIZE));
  localparam int unsigned PORT_SEL_W = $clog2(MAX_PORTS);
  localparam int unsigned STRIDE_W = $clog2(REPLAY_PORT_STRIDE);
  localparam logic [NS_W-1:0] LOOKAHEAD_NS = NS_W'(CFG.lookahead_ns);
  localparam logic [2:0] SIZE_64 = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [11:0] ATTR_RESET = 12'h002;
  localparam logic [11:0] ATTR_MASK = 12'hF7F;

  // lookahead limit TL + 4,000 ns, a register behind tl
  stg_time_t limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit <= '0;
    end else begin
      limit <= lookahead_limit(tl, LOOKAHEAD_NS);
    end
  end

  // register window: decode, the port answers a cycle later, then the response
  logic                  in_window;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bus is word aligned, so the byte bits carry nothing
  logic [  OFFSET_W-1:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  shared_sel;
  logic [PORT_SEL_W-1:0] port_sel;
  logic                  cfg_valid_q;
  logic                  cfg_write_q;
  logic [           7:0] cfg_offset_q;
  logic [          31:0] cfg_wdata_q;
  logic [PORT_SEL_W-1:0] cfg_port_q;
  logic                  cfg_shared_q;
  logic                  cfg_bad_q;
  logic [ CFG.ports-1:0] port_cfg_valid;
  logic [ CFG.ports-1:0] port_rsp_valid;
  logic [ CFG.ports-1:0] port_rsp_error;
  logic [          31:0] port_rsp_rdata  [CFG.ports];
  logic                  other_rsp_valid;
  logic                  other_rsp_error;
  logic [          31:0] other_rsp_rdata;
  logic [          11:0] axi_attr;

  assign in_window = reg_req.valid && (reg_req.addr >= WIN_REPLAY_BASE)
                  && (reg_req.addr < WIN_REPLAY_BASE + WIN_REPLAY_SIZE);
  assign offset = OFFSET_W'(reg_req.addr - WIN_REPLAY_BASE);
  assign shared_sel = offset[OFFSET_W-1];
  assign port_sel = offset[STRIDE_W+:PORT_SEL_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_valid_q  <= 1'b0;
      cfg_write_q  <= 1'b0;
      cfg_offset_q <= '0;
      cfg_wdata_q  <= '0;
      cfg_port_q   <= '0;
      cfg_shared_q <= 1'b0;
      cfg_bad_q    <= 1'b0;
    end else begin
      cfg_valid_q <= in_window;
      cfg_write_q <= reg_req.write;
      cfg_offset_q <= offset[7:0];
      cfg_wdata_q <= reg_req.wdata;
      cfg_port_q <= port_sel;
      cfg_shared_q <= shared_sel;
      cfg_bad_q    <= shared_sel ? (offset != OFFSET_W'(RP_AXI_ATTR))
                               : (offset[OFFSET_W-2] || (32'(port_sel) >= CFG.ports));
    end
  end

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      port_cfg_valid[p] = cfg_valid_q && !cfg_shared_q && !cfg_bad_q && (32'(cfg_port_q) == p);
    end
  end

  // shared attribute register and the refusals of the decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_attr        <= ATTR_RESET;
      other_rsp_valid <= 1'b0;
      other_rsp_error <= 1'b0;
      other_rsp_rdata <= '0;
    end else begin
      other_rsp_valid <= cfg_valid_q && (cfg_shared_q || cfg_bad_q);
      other_rsp_error <= cfg_valid_q && cfg_bad_q;
      other_rsp_rdata <= '0;
      if (cfg_valid_q && cfg_shared_q && !cfg_bad_q) begin
        if (cfg_write_q) begin
          axi_attr <= cfg_wdata_q[11:0] & ATTR_MASK;
        end else begin
          other_rsp_rdata <= 32'(axi_attr);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp <= '0;
      if (other_rsp_valid) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.error <= other_rsp_error;
        reg_rsp.rdata <= other_rsp_rdata;
      end
      for (int p = 0; p < CFG.ports; p++) begin
        if (port_rsp_valid[p]) begin
          reg_rsp.valid <= 1'b1;
          reg_rsp.error <= port_rsp_error[p];
          reg_rsp.rdata <= port_rsp_rdata[p];
        end
      end
    end
  end

  // read address: one request a cycle, round robin over the ports that want one
  logic [             CFG.ports-1:0]                             ar_want;
  logic [             CFG.ports-1:0][stg_pkg::RP_ADDR_W_MAX-1:0] ar_addr;
  logic [             CFG.ports-1:0][                       7:0] ar_len;
  logic [             CFG.ports-1:0]                             ar_grant;
  logic [            PORT_SEL_W-1:0]                             ar_next;
  logic                                                          ar_free;
  logic                                                          ar_pick_valid;
  logic [            PORT_SEL_W-1:0]                             ar_pick;
  logic [stg_pkg::RP_ADDR_W_MAX-1:0]                             araddr_full;

  assign ar_free = !m_axi_arvalid || m_axi_arready;

  always_comb begin
    int unsigned index;
    ar_pick_valid = 1'b0;
    ar_pick = '0;
    for (int i = CFG.ports - 1; i >= 0; i--) begin
      index = 32'(ar_next) + 32'(i);
      if (index >= CFG.ports) begin
        index = index - CFG.ports;
      end
      if (ar_want[index]) begin
        ar_pick_valid = 1'b1;
        ar_pick = PORT_SEL_W'(index);
      end
    end
    for (int p = 0; p < CFG.ports; p++) begin
      ar_grant[p] = ar_free && ar_pick_valid && (32'(ar_pick) == p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      araddr_full   <= '0;
      m_axi_arid    <= '0;
      m_axi_arlen   <= '0;
      m_axi_arcache <= '0;
      m_axi_arprot  <= '0;
      m_axi_arqos   <= '0;
      ar_next       <= '0;
    end else if (ar_free) begin
      m_axi_arvalid <= ar_pick_valid;
      if (ar_pick_valid) begin
        araddr_full   <= ar_addr[ar_pick];
        m_axi_arid    <= RP_ID_W'(ar_pick);
        m_axi_arlen   <= ar_len[ar_pick];
        m_axi_arcache <= axi_attr[RP_AXI_CACHE_LSB+:4];
        m_axi_arprot  <= axi_attr[RP_AXI_PROT_LSB+:3];
        m_axi_arqos   <= axi_attr[RP_AXI_QOS_LSB+:4];
        ar_next       <= (32'(ar_pick) == CFG.ports - 1) ? '0 : ar_pick + 1'b1;
      end
    end
  end

  assign m_axi_araddr  = araddr_full[CFG.replay_addr_w-1:0];
  assign m_axi_arsize  = SIZE_64;
  assign m_axi_arburst = BURST_INCR;

  // read data: every beat is taken, registered, then written to its port's next row
  logic [CFG.ports-1:0] beat_valid;
  logic                 beat_error;
  logic [RP_DATA_W-1:0] beat_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= '0;
      beat_error <= 1'b0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        beat_valid[p] <= m_axi_rvalid && (32'(m_axi_rid) == p);
      end
      beat_error <= m_axi_rresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      beat_data <= m_axi_rdata;
    end
  end

  // Ready is the reset register itself, so it is high from the first cycle after reset. A flop
  // set behind that register would rise a cycle late.
  assign m_axi_rready = rst_n;

  // ports
  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    stg_replay_port #(
        .CFG(CFG)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_valid       (port_cfg_valid[p]),
        .cfg_write       (cfg_write_q),
        .cfg_offset      (cfg_offset_q),
        .cfg_wdata       (cfg_wdata_q),
        .cfg_rsp_valid   (port_rsp_valid[p]),
        .cfg_rsp_error   (port_rsp_error[p]),
        .cfg_rsp_rdata   (port_rsp_rdata[p]),
        .limit           (limit),
        .step            (step),
        .rewind_done     (rewind_done[p]),
        .cal_oper_nonzero(cal_oper_nonzero[p]),
        .cal_pending     (cal_pending[p]),
        .active          (rp_active[p]),
        .req_valid       (rp_req_valid[p]),
        .req             (rp_req[p]),
        .req_ready       (rp_req_ready[p]),
        .next            (rp_next[p]),
        .taken           (rp_taken[p]),
        .line_valid      (rp_line_valid[p]),
        .line_data       (rp_line_data[p]),
        .line_last       (rp_line_last[p]),
        .line_ready      (rp_line_ready[p]),
        .launch_valid    (launch_evt_valid[p]),
        .launch_evt      (launch_evt[p]),
        .flush_valid     (flush_evt_valid[p]),
        .flush_evt       (flush_evt[p]),
        .flush_ready     (flush_evt_ready[p]),
        .done_evt        (rp_done_evt[p]),
        .stopped_evt     (rp_stopped_evt[p]),
        .error_evt       (rp_error_evt[p]),
        .ar_want         (ar_want[p]),
        .ar_addr         (ar_addr[p]),
        .ar_len          (ar_len[p]),
        .ar_grant        (ar_grant[p]),
        .beat_valid      (beat_valid[p]),
        .beat_error      (beat_error),
        .beat_data       (beat_data)
    );
  end

  logic unused_signals;
  assign unused_signals = ^{m_axi_rlast, m_axi_rresp[0], araddr_full};

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arid, m_axi_arlen, m_axi_arcache, m_axi_arprot, m_axi_arqos}
  ))
  else $error("stg_replay: read address changed before it was accepted");

  ar_within_1k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (32'(m_axi_araddr[9:6]) + 32'(m_axi_arlen) < 16) && m_axi_araddr[5:0] == '0
                      && 32'(m_axi_arlen) < CFG.replay_burst)
  else
    $error("stg_replay: burst of %0d beats at 0x%0h crosses 1 KB", m_axi_arlen + 1, m_axi_araddr);

  beat_for_a_port :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> 32'(m_axi_rid) < CFG.ports)
  else $error("stg_replay: beat with ID %0d, which no port requests", m_axi_rid);

  // a port that keeps its request waits for at most one grant to each other port
  int unsigned passed[CFG.ports];

  for (genvar p = 0; p < CFG.ports; p++) begin : g_fair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed[p] <= 0;
      end else if (!ar_want[p] || ar_grant[p]) begin
        passed[p] <= 0;
      end else if (ar_grant != '0) begin
        passed[p] <= passed[p] + 1;
      end
    end

    round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) passed[p] < CFG.ports)
    else $error("stg_replay: port %0d passed over %0d times", p, passed[p]);
  end

  // The arm checks are formed from the registers a cycle ahead, so an arm in the cycle after a
  // parameter write would be checked against the old value. The host leaves that cycle free.
  request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |=> !reg_req.valid)
  else $error("stg_replay: register requests in consecutive cycles");

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ar_grant))
  else $error("stg_replay: two read address grants in one cycle");

  one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({other_rsp_valid, port_rsp_valid}))
  else $error("stg_replay: two register responses in one cycle");

  ports_fit :
  assert property (@(posedge clk) CFG.ports <= MAX_PORTS && CFG.replay_addr_w <= RP_ADDR_W_MAX
                   && CFG.replay_burst <= 16 && CFG.replay_buf_bytes <= stg_replay_pkg::RP_BUF_BYTES_MAX)
  else $error("stg_replay: configuration out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
