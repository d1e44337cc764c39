module stg_rx #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  req_t                                          reg_req,
    output rsp_t                                          reg_rsp,
    input  stg_pkg::stg_pin_t                             pin,
    input  stg_pkg::stg_step_mark_t                       step_mark,
    input  logic                    [CFG.ports-1:0][63:0] gmii_rxd,
    input  logic                    [CFG.ports-1:0][ 7:0] gmii_rxc
);

  import stg_rx_pkg::*;

  localparam int unsigned PORTS = CFG.ports;

  rsp_t        [PORTS-1:0] port_rsp;
  rsp_t                    stream_rsp;
  logic                    clear;
  logic        [PORTS-1:0] rec_valid;
  stg_rx_rec_t [PORTS-1:0] rec;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    stg_rx_port #(
        .CFG  (CFG),
        .PORT (port),
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_port (
        .clk      (clk),
        .rst_n    (rst_n),
        .reg_req  (reg_req),
        .reg_rsp  (port_rsp[port]),
        .pin      (pin),
        .step_mark(step_mark),
        .clear    (clear),
        .gmii_rxd (gmii_rxd[port]),
        .gmii_rxc (gmii_rxc[port]),
        .rec_valid(rec_valid[port]),
        .rec      (rec[port])
    );
  end

  stg_rx_stream #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_req  (reg_req),
      .reg_rsp  (stream_rsp),
      .clear    (clear),
      .rec_valid(rec_valid),
      .rec      (rec)
  );

  // each unit answers only its own addresses
  always_comb begin
    reg_rsp = stream_rsp;
    for (int port = 0; port < PORTS; port++) begin
      reg_rsp = reg_rsp | port_rsp[port];
    end
  end

endmodule
