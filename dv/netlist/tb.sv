module tb;

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam stg_cfg_t CFG = STG_CFG_REDUCED;
  localparam int unsigned RESET_CYCLES = 40;
  localparam int unsigned SETTLE_CYCLES = 2000;
  localparam int unsigned AXI_TIMEOUT = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  localparam logic [31:0] ID_EXPECTED = 32'h5354_4731;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic clk_core = 1'b0;
  logic clk_host = 1'b0;
  logic rst_core_n = 1'b0;
  logic rst_host_n = 1'b0;

  logic s_axi_awvalid = 1'b0;
  logic s_axi_awready;
  logic [21:0] s_axi_awaddr;
  logic [2:0] s_axi_awprot;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_wready;
  logic [31:0] s_axi_wdata;
  logic [3:0] s_axi_wstrb;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b0;
  logic [1:0] s_axi_bresp;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_arready;
  logic [21:0] s_axi_araddr;
  logic [2:0] s_axi_arprot;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b0;
  logic [31:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic irq;
  logic [CFG.ports-1:0][63:0] gmii_txd;
  logic [CFG.ports-1:0][7:0] gmii_txc;
  logic [CFG.ports-1:0][63:0] gmii_rxd = '0;
  logic [CFG.ports-1:0][7:0] gmii_rxc = '0;
  logic pps_in = 1'b0;
  logic pps_out;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [CFG.replay_addr_w-1:0] m_axi_araddr;
  logic [RP_ID_W-1:0] m_axi_arid;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  logic [RP_DATA_W-1:0] m_axi_rdata = '0;
  logic [RP_ID_W-1:0] m_axi_rid = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;

  int unsigned errors = 0;
  int unsigned core_cycles = 0;
  bit check_reset_values = 1'b0;
  bit check_known = 1'b0;
  bit axi_busy = 1'b0;

  always #1280 clk_core = ~clk_core;

  initial begin
    #3217;
    forever #5000 clk_host = ~clk_host;
  end

  always @(posedge clk_core) core_cycles <= core_cycles + 1;

  stg_top_reduced dut (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .irq(irq),
      .gmii_txd(gmii_txd),
      .gmii_txc(gmii_txc),
      .gmii_rxd(gmii_rxd),
      .gmii_rxc(gmii_rxc),
      .pps_in(pps_in),
      .pps_out(pps_out),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arid(m_axi_arid),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rid(m_axi_rid),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // the receive pins carry arbitrary known characters, which no state of the port may turn into x
  always @(posedge clk_core) begin
    for (int port = 0; port < CFG.ports; port++) begin
      gmii_rxd[port] <= {$urandom, $urandom};
      gmii_rxc[port] <= 8'($urandom);
    end
  end

  // The replay memory takes no read and returns no beat, as no replay is armed. Its address
  // ready and idle read data lines carry arbitrary known values.
  always @(posedge clk_core) begin
    m_axi_arready <= 1'($urandom);
    m_axi_rdata <= {16{$urandom}};
    m_axi_rid <= RP_ID_W'($urandom);
    m_axi_rresp <= 2'($urandom);
    m_axi_rlast <= 1'($urandom);
  end

  // idle payload lines carry arbitrary known values, never x
  always @(posedge clk_host) begin
    if (!axi_busy) begin
      s_axi_awaddr <= 22'($urandom);
      s_axi_awprot <= 3'($urandom);
      s_axi_wdata  <= $urandom;
      s_axi_wstrb  <= 4'($urandom);
      s_axi_araddr <= 22'($urandom);
      s_axi_arprot <= 3'($urandom);
    end
  end

  // output checks, sampled away from the clock edges
  always @(negedge clk_core) begin
    if (check_known && $isunknown({gmii_txc, gmii_txd, pps_out})) begin
      errors++;
      $error("core outputs unknown in cycle %0d: txc %h txd %h pps_out %b", core_cycles, gmii_txc,
             gmii_txd, pps_out);
    end
    if (check_known && $isunknown({m_axi_arvalid, m_axi_rready})) begin
      errors++;
      $error("replay memory handshake unknown in cycle %0d: arvalid %b rready %b", core_cycles,
             m_axi_arvalid, m_axi_rready);
    end
    if (check_known && m_axi_arvalid && $isunknown(
            {m_axi_araddr, m_axi_arid, m_axi_arlen, m_axi_arsize, m_axi_arburst}
        )) begin
      errors++;
      $error("read request fields unknown while arvalid");
    end
    if (check_reset_values && (m_axi_arvalid || m_axi_rready)) begin
      errors++;
      $error("replay memory port active in reset: arvalid %b rready %b", m_axi_arvalid,
             m_axi_rready);
    end
    if (check_known && !check_reset_values && core_cycles > RESET_CYCLES + SETTLE_CYCLES / 2 &&
        (m_axi_arvalid || !m_axi_rready)) begin
      errors++;
      $error("replay memory port: arvalid %b rready %b with no replay armed", m_axi_arvalid,
             m_axi_rready);
    end
    if (check_reset_values && (gmii_txc != '1 || gmii_txd != {(8 * CFG.ports) {GMII_IDLE}})) begin
      errors++;
      $error("port not idle in reset: txc %h txd %h", gmii_txc, gmii_txd);
    end
  end

  always @(negedge clk_host) begin
    if (check_known && $isunknown(
            {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, irq}
        )) begin
      errors++;
      $error("host outputs unknown: awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
             s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, irq);
    end
    if (check_known && s_axi_bvalid && $isunknown(s_axi_bresp)) begin
      errors++;
      $error("bresp unknown while bvalid");
    end
    if (check_known && s_axi_rvalid && $isunknown({s_axi_rresp, s_axi_rdata})) begin
      errors++;
      $error("read response unknown while rvalid: %h %h", s_axi_rresp, s_axi_rdata);
    end
    if (check_reset_values && {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid,
                               s_axi_rvalid, irq} != '0) begin
      errors++;
      $error("host port active in reset");
    end
  end

  initial begin
    #(longint'(WATCHDOG_CYCLES) * 2560);
    $error("watchdog: %0d core cycles", WATCHDOG_CYCLES);
    $finish;
  end

  task automatic axi_write(input logic [21:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned waited;
    axi_busy = 1'b1;
    @(posedge clk_host);
    s_axi_awvalid <= 1'b1;
    s_axi_awaddr  <= addr;
    s_axi_awprot  <= '0;
    s_axi_wvalid  <= 1'b1;
    s_axi_wdata   <= data;
    s_axi_wstrb   <= 4'hF;
    s_axi_bready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_host);
      if (s_axi_awready) s_axi_awvalid <= 1'b0;
      if (s_axi_wready) s_axi_wvalid <= 1'b0;
      waited++;
    end while ((s_axi_awvalid && !s_axi_awready || s_axi_wvalid && !s_axi_wready) &&
               waited < AXI_TIMEOUT);
    s_axi_awvalid <= 1'b0;
    s_axi_wvalid  <= 1'b0;
    while (!s_axi_bvalid && waited < AXI_TIMEOUT) begin
      @(posedge clk_host);
      waited++;
    end
    if (waited >= AXI_TIMEOUT) begin
      errors++;
      $error("write to %h timed out", addr);
    end
    resp = s_axi_bresp;
    @(posedge clk_host);
    s_axi_bready <= 1'b0;
    axi_busy = 1'b0;
  endtask

  task automatic axi_read(input logic [21:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int unsigned waited;
    axi_busy = 1'b1;
    @(posedge clk_host);
    s_axi_arvalid <= 1'b1;
    s_axi_araddr  <= addr;
    s_axi_arprot  <= '0;
    s_axi_rready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_host);
      waited++;
    end while (!s_axi_arready && waited < AXI_TIMEOUT);
    s_axi_arvalid <= 1'b0;
    while (!s_axi_rvalid && waited < AXI_TIMEOUT) begin
      @(posedge clk_host);
      waited++;
    end
    if (waited >= AXI_TIMEOUT) begin
      errors++;
      $error("read of %h timed out", addr);
    end
    data = s_axi_rdata;
    resp = s_axi_rresp;
    @(posedge clk_host);
    s_axi_rready <= 1'b0;
    axi_busy = 1'b0;
  endtask

  task automatic expect_read(input logic [21:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== RESP_OKAY || data !== expected) begin
      errors++;
      $error("read %h: %h resp %b, expected %h resp OKAY", addr, data, resp, expected);
    end
  endtask

  initial begin
    logic [ 1:0] resp;
    logic [31:0] scratch;

    // from x, both resets held
    repeat (8) @(posedge clk_core);
    check_known = 1'b1;
    check_reset_values = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk_core);

    // releases off the clock edges and apart
    check_reset_values = 1'b0;
    #411 rst_host_n = 1'b1;
    #1733 rst_core_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk_core);

    // global registers through the crossing
    expect_read(22'(G_ID), ID_EXPECTED);
    expect_read(22'(G_CFG_SIZE), {CFG.entries[15:0], CFG.streams[15:0]});
    expect_read(22'(G_CFG_PORTS), {CFG.ports[7:0], CFG.be_slots[7:0], CFG.templates[15:0]});
    scratch = $urandom;
    axi_write(22'(G_SCRATCH), scratch, resp);
    if (resp !== RESP_OKAY) begin
      errors++;
      $error("scratch write resp %b", resp);
    end
    expect_read(22'(G_SCRATCH), scratch);
    repeat (100) @(posedge clk_core);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
