// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module tb;

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_dv_pkg::*;
  import stg_ref_pkg::*;
  import stg_sb_pkg::*;
  import stg_rx_ref_pkg::*;
  import stg_link_pkg::*;
  import stg_rx_source_pkg::*;

`ifdef STG_TB_NETLIST
  localparam stg_cfg_t CFG = STG_CFG_REDUCED;
`else
  localparam stg_cfg_t CFG = STG_CFG_FULL;
`endif
  localparam int PORTS = CFG.ports;
  localparam longint CORE_HALF_PS = 1280;
  localparam longint HOST_HALF_PS = 5000;

  // clocks, resets and the word count
  logic clk_core = 0;
  logic clk_host = 0;
  logic rst_core_n;
  logic rst_host_n = 0;
  longint word = 0;
  longint watchdog_words = 400_000;

  always #(CORE_HALF_PS) clk_core = ~clk_core;

  // The core reset falls from unknown at 1 ps, so the design's asynchronous resets act before the
  // first clock edge. Held low from time zero it would give no edge, and the outputs would stay
  // unknown until that edge, where the memory model checks them.
  initial #1 rst_core_n = 1'b0;

  initial begin
    #(1737);
    forever #(HOST_HALF_PS) clk_host = ~clk_host;
  end

  always @(posedge clk_core) word <= word + 1;

  // design
  logic        s_axi_awvalid;
  logic        s_axi_awready;
  logic [21:0] s_axi_awaddr;
  logic [2:0]  s_axi_awprot;
  logic        s_axi_wvalid;
  logic        s_axi_wready;
  logic [31:0] s_axi_wdata;
  logic [3:0]  s_axi_wstrb;
  logic        s_axi_bvalid;
  logic        s_axi_bready;
  logic [1:0]  s_axi_bresp;
  logic        s_axi_arvalid;
  logic        s_axi_arready;
  logic [21:0] s_axi_araddr;
  logic [2:0]  s_axi_arprot;
  logic        s_axi_rvalid;
  logic        s_axi_rready;
  logic [31:0] s_axi_rdata;
  logic [1:0]  s_axi_rresp;
  logic        irq;
  logic [CFG.ports-1:0][63:0] gmii_txd;
  logic [CFG.ports-1:0][7:0]  gmii_txc;
  logic [CFG.ports-1:0][63:0] gmii_rxd;
  logic [CFG.ports-1:0][7:0]  gmii_rxc;
  logic        pps_in;
  logic        pps_out;
  logic        m_axi_arvalid;
  logic        m_axi_arready;
  logic [CFG.replay_addr_w-1:0] m_axi_araddr;
  logic [RP_ID_W-1:0] m_axi_arid;
  logic [7:0]  m_axi_arlen;
  logic [2:0]  m_axi_arsize;
  logic [1:0]  m_axi_arburst;
  logic [3:0]  m_axi_arcache;
  logic [2:0]  m_axi_arprot;
  logic [3:0]  m_axi_arqos;
  logic        m_axi_rvalid;
  logic        m_axi_rready;
  logic [RP_DATA_W-1:0] m_axi_rdata;
  logic [RP_ID_W-1:0] m_axi_rid;
  logic [1:0]  m_axi_rresp;
  logic        m_axi_rlast;

`ifndef STG_TB_NO_DUT
  stg_top #(
    .CFG(CFG)
  ) dut (
    .clk_core     (clk_core),
    .rst_core_n   (rst_core_n),
    .clk_host     (clk_host),
    .rst_host_n   (rst_host_n),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awprot (s_axi_awprot),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arprot (s_axi_arprot),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .irq          (irq),
    .gmii_txd     (gmii_txd),
    .gmii_txc     (gmii_txc),
    .gmii_rxd     (gmii_rxd),
    .gmii_rxc     (gmii_rxc),
    .pps_in       (pps_in),
    .pps_out      (pps_out),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast)
  );
`else
  // loopback build without the design
  assign s_axi_awready = 1'b0;
  assign s_axi_wready = 1'b0;
  assign s_axi_bvalid = 1'b0;
  assign s_axi_bresp = 2'b00;
  assign s_axi_arready = 1'b0;
  assign s_axi_rvalid = 1'b0;
  assign s_axi_rdata = '0;
  assign s_axi_rresp = 2'b00;
  assign irq = 1'b0;
  assign pps_out = 1'b0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_araddr = '0;
  assign m_axi_arid = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;

  // the memory model wants read data taken in every cycle outside reset
  assign m_axi_rready = (rst_core_n === 1'b1);
  for (genvar p = 0; p < PORTS; p++) begin : g_idle
    assign gmii_txd[p] = {8{GMII_IDLE}};
    assign gmii_txc[p] = 8'hFF;
  end
`endif

  // models shared by the tests
  stg_ref_model  model = new(CFG);
  stg_ref_model  loop_model = new(CFG);
  stg_scoreboard sb = new(model);

  // outside devices
  stg_axi_host host (
    .clk    (clk_host),
    .rst_n  (rst_host_n),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .awaddr (s_axi_awaddr),
    .awprot (s_axi_awprot),
    .wvalid (s_axi_wvalid),
    .wready (s_axi_wready),
    .wdata  (s_axi_wdata),
    .wstrb  (s_axi_wstrb),
    .bvalid (s_axi_bvalid),
    .bready (s_axi_bready),
    .bresp  (s_axi_bresp),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .araddr (s_axi_araddr),
    .arprot (s_axi_arprot),
    .rvalid (s_axi_rvalid),
    .rready (s_axi_rready),
    .rdata  (s_axi_rdata),
    .rresp  (s_axi_rresp)
  );

  // capture memory, reset with the core domain
  stg_axi_mem #(
    .ADDR_W(CFG.replay_addr_w),
    .ID_W  (RP_ID_W),
    .PORTS (PORTS)
  ) mem (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast)
  );

  stg_gm_model gm (
    .clk    (clk_core),
    .word   (word),
    .pps_out(pps_out),
    .pps_in (pps_in)
  );

  stg_rx_record              rx_records[PORTS][$];
  stg_rx_record              rp_records[PORTS][$];
  longint                    rp_free_word[PORTS][$];
  bit                        rp_divert[PORTS];
  logic                      loopback = 0;
  logic                      rx_quiet = 0;
  logic [PORTS-1:0][63:0]    loop_txd;
  logic [PORTS-1:0][7:0]     loop_txc;
  logic [PORTS-1:0][63:0]    rx_txd;
  logic [PORTS-1:0][7:0]     rx_txc;

  for (genvar p = 0; p < PORTS; p++) begin : g_rx
    assign rx_txd[p] = loopback ? loop_txd[p] : gmii_txd[p];
    assign rx_txc[p] = loopback ? loop_txc[p] : gmii_txc[p];

    stg_rx_model #(
      .PORT(p)
    ) rx (
      .clk  (clk_core),
      .word (word),
      .quiet(rx_quiet || !rst_core_n),
      .txd  (rx_txd[p]),
      .txc  (rx_txc[p])
    );

    initial begin
      sb.timeline[p] = rx.timeline;
      gm.subscriber.push_back(rx.timeline);
    end

    always @(posedge clk_core) begin
      while (rx.frames.size() != 0) rp_route(p, rx.frames.pop_front());
    end
  end

  string         test_name;
  string         label;
  string         script_path;
  int            seed;
  string         out_dir;
  int            failures;

  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_targets.svh"
  `include "tb_stats.svh"
  `include "tb_review.svh"
  `include "tb_corner.svh"
  `include "tb_step.svh"
  `include "tb_copies.svh"
  `include "tb_random.svh"
  `include "tb_fixes.svh"
  `include "tb_regress.svh"
  `include "tb_background.svh"
  `include "tb_bg_hold.svh"
  `include "tb_bg_fill.svh"
  `include "tb_bg_numbers.svh"
  `include "tb_bg_windows.svh"
  `include "tb_rx.svh"
  `include "tb_rx_net.svh"
  `include "tb_replay.svh"
  `include "tb_replay_jumbo.svh"
  `include "tb_replay_step.svh"
  `include "tb_replay_errors.svh"

  // watchdog in core words, lifted by the tests that need longer
  always @(posedge clk_core) begin
    if (word > watchdog_words) begin
      $error("watchdog: test %s still running after %0d core cycles", test_name, word);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "self_crc";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = "build/verif";
    label = test_name;
    if ($value$plusargs("script=%s", script_path)) begin
      label = script_path;
      for (int i = script_path.len() - 1; i >= 0; i--) begin
        if (script_path[i] == "/") begin
          label = script_path.substr(i + 1, script_path.len() - 1);
          break;
        end
      end
      if (label.len() > 4 && label.substr(label.len() - 4, label.len() - 1) == ".txt") label = label.substr(0, label.len() - 5);
      label = {"script_", label};
    end
    void'($urandom(seed));
    $display("tb: test %s seed %0d", test_name, seed);
    #1;
    open_pcaps();
    run_test(test_name);
    finish_test();
  end

endmodule
