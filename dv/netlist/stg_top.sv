module stg_top #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_REDUCED
) (
    input  logic                       clk_core,
    input  logic                       rst_core_n,
    input  logic                       clk_host,
    input  logic                       rst_host_n,
    input  logic                       s_axi_awvalid,
    output logic                       s_axi_awready,
    input  logic [         21:0]       s_axi_awaddr,
    input  logic [          2:0]       s_axi_awprot,
    input  logic                       s_axi_wvalid,
    output logic                       s_axi_wready,
    input  logic [         31:0]       s_axi_wdata,
    input  logic [          3:0]       s_axi_wstrb,
    output logic                       s_axi_bvalid,
    input  logic                       s_axi_bready,
    output logic [          1:0]       s_axi_bresp,
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    input  logic [         21:0]       s_axi_araddr,
    input  logic [          2:0]       s_axi_arprot,
    output logic                       s_axi_rvalid,
    input  logic                       s_axi_rready,
    output logic [         31:0]       s_axi_rdata,
    output logic [          1:0]       s_axi_rresp,
    output logic                       irq,
    output logic [CFG.ports-1:0][63:0] gmii_txd,
    output logic [CFG.ports-1:0][ 7:0] gmii_txc,
    input  logic [CFG.ports-1:0][63:0] gmii_rxd,
    input  logic [CFG.ports-1:0][ 7:0] gmii_rxc,
    input  logic                       pps_in,
    output logic                       pps_out
);

  stg_top_reduced u_netlist (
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
      .pps_out(pps_out)
  );

  if (CFG != stg_pkg::STG_CFG_REDUCED) begin : g_config_check
    $error("the netlist holds the reduced build only");
  end

endmodule
