module stg_host #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t,
    parameter int unsigned NUM_TARGETS = 1
) (
    input logic clk_host,
    input logic rst_host_n,

    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [21:0] s_axi_awaddr,
    // protection types are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [21:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic        irq,

    input  logic                                   clk,
    input  logic                                   rst_n,
    output req_t                                   reg_req,
    input  rsp_t                 [NUM_TARGETS-1:0] reg_rsp_in,
    // tl is only checked against tl_next, which the change-time floor is built from
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_pkg::stg_time_t                     tl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stg_pkg::stg_time_t                     tl_next,
    output stg_pkg::stg_commit_t [  CFG.ports-1:0] cal_commit,
    input  logic                 [  CFG.ports-1:0] cal_commit_done,
    input  logic                 [  CFG.ports-1:0] cal_admin_ok,
    input  logic                 [  CFG.ports-1:0] cal_admin_nonzero,
    input  logic                 [  CFG.ports-1:0] rp_active,
    output stg_pkg::stg_commit_t                   strm_commit,
    input  logic                                   strm_commit_done,
    output logic                 [  CFG.ports-1:0] cal_pending,
    output logic                                   strm_pending,
    input  logic                                   ts_event,
    input  logic                 [  CFG.ports-1:0] step_busy,
    input  logic                 [  CFG.ports-1:0] rp_done_evt,
    input  logic                 [  CFG.ports-1:0] rp_stopped_evt,
    input  logic                 [  CFG.ports-1:0] rp_error_evt
);

  import stg_pkg::*;

  localparam int unsigned FIFO_ADDR_W = 2;
  // Each fifo's write side stays down for four read and three write clock periods, at 10 ns for
  // the host and 2.56 ns for the core, with margin.
  localparam int unsigned REQ_DOWN_CYCLES = 8;
  localparam int unsigned RSP_DOWN_CYCLES = 24;
  localparam int unsigned OUTSTANDING = 8;
  localparam int unsigned REQ_W = 2 + REG_ADDR_W + REG_DATA_W;
  localparam int unsigned RSP_W = 2 + REG_DATA_W;

  logic                  req_host_up;
  logic                  req_core_up;
  logic                  rsp_core_up;
  logic                  rsp_host_up;
  logic                  link_up;
  logic                  host_up_at_core;
  logic                  irq_core;

  logic                  host_req_valid;
  logic                  host_req_ready;
  logic                  host_req_write;
  logic                  host_req_strb_ok;
  logic [REG_ADDR_W-1:0] host_req_addr;
  logic [REG_DATA_W-1:0] host_req_wdata;
  logic                  host_rsp_valid;
  logic                  host_rsp_ready;
  logic                  host_rsp_write;
  logic                  host_rsp_error;
  logic [REG_DATA_W-1:0] host_rsp_rdata;

  logic                  core_req_valid;
  logic                  core_req_ready;
  logic                  core_req_write;
  logic                  core_req_strb_ok;
  logic [REG_ADDR_W-1:0] core_req_addr;
  logic [REG_DATA_W-1:0] core_req_wdata;
  logic                  core_rsp_valid;
  logic                  core_rsp_ready;
  logic                  core_rsp_write;
  logic                  core_rsp_error;
  logic [REG_DATA_W-1:0] core_rsp_rdata;

  // Each side of the crossing is reset by its own domain alone, and a reset of either domain
  // takes both fifos down on both sides through their handshakes. The host side is up when both of
  // its fifo sides are, and so is the core side.
  assign link_up = req_host_up && rsp_host_up;
  assign host_up_at_core = req_core_up && rsp_core_up;

  // host side
  stg_host_axi #(
      .ADDR_W(REG_ADDR_W),
      .DATA_W(REG_DATA_W),
      .OUTSTANDING(OUTSTANDING)
  ) u_axi (
      .clk_host     (clk_host),
      .rst_host_n   (rst_host_n),
      .link_up      (link_up),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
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
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .req_valid    (host_req_valid),
      .req_ready    (host_req_ready),
      .req_write    (host_req_write),
      .req_strb_ok  (host_req_strb_ok),
      .req_addr     (host_req_addr),
      .req_wdata    (host_req_wdata),
      .rsp_valid    (host_rsp_valid),
      .rsp_ready    (host_rsp_ready),
      .rsp_write    (host_rsp_write),
      .rsp_error    (host_rsp_error),
      .rsp_rdata    (host_rsp_rdata)
  );

  // crossing fifos
  stg_afifo #(
      .WIDTH      (REQ_W),
      .ADDR_W     (FIFO_ADDR_W),
      .DOWN_CYCLES(REQ_DOWN_CYCLES)
  ) u_req_fifo (
      .wr_clk  (clk_host),
      .wr_rst_n(rst_host_n),
      .wr_valid(host_req_valid),
      .wr_ready(host_req_ready),
      .wr_data ({host_req_write, host_req_strb_ok, host_req_addr, host_req_wdata}),
      .wr_up   (req_host_up),
      .rd_clk  (clk),
      .rd_rst_n(rst_n),
      .rd_valid(core_req_valid),
      .rd_ready(core_req_ready),
      .rd_data ({core_req_write, core_req_strb_ok, core_req_addr, core_req_wdata}),
      .rd_up   (req_core_up)
  );

  stg_afifo #(
      .WIDTH      (RSP_W),
      .ADDR_W     (FIFO_ADDR_W),
      .DOWN_CYCLES(RSP_DOWN_CYCLES)
  ) u_rsp_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(core_rsp_valid),
      .wr_ready(core_rsp_ready),
      .wr_data ({core_rsp_write, core_rsp_error, core_rsp_rdata}),
      .wr_up   (rsp_core_up),
      .rd_clk  (clk_host),
      .rd_rst_n(rst_host_n),
      .rd_valid(host_rsp_valid),
      .rd_ready(host_rsp_ready),
      .rd_data ({host_rsp_write, host_rsp_error, host_rsp_rdata}),
      .rd_up   (rsp_host_up)
  );

  // core side
  stg_host_core #(
      .CFG(CFG),
      .req_t(req_t),
      .rsp_t(rsp_t),
      .NUM_TARGETS(NUM_TARGETS)
  ) u_core (
      .clk              (clk),
      .rst_n            (rst_n),
      .host_up          (host_up_at_core),
      .req_valid        (core_req_valid),
      .req_ready        (core_req_ready),
      .req_write        (core_req_write),
      .req_strb_ok      (core_req_strb_ok),
      .req_addr         (core_req_addr),
      .req_wdata        (core_req_wdata),
      .rsp_valid        (core_rsp_valid),
      .rsp_ready        (core_rsp_ready),
      .rsp_write        (core_rsp_write),
      .rsp_error        (core_rsp_error),
      .rsp_rdata        (core_rsp_rdata),
      .reg_req          (reg_req),
      .reg_rsp_in       (reg_rsp_in),
      .tl_next          (tl_next),
      .cal_commit       (cal_commit),
      .cal_commit_done  (cal_commit_done),
      .cal_admin_ok     (cal_admin_ok),
      .cal_admin_nonzero(cal_admin_nonzero),
      .rp_active        (rp_active),
      .strm_commit      (strm_commit),
      .strm_commit_done (strm_commit_done),
      .cal_pending      (cal_pending),
      .strm_pending     (strm_pending),
      .ts_event         (ts_event),
      .step_busy        (step_busy),
      .rp_done_evt      (rp_done_evt),
      .rp_stopped_evt   (rp_stopped_evt),
      .rp_error_evt     (rp_error_evt),
      .irq_core         (irq_core)
  );

  // interrupt to the host domain
  stg_sync #(
      .WIDTH(1)
  ) u_irq_sync (
      .clk  (clk_host),
      .rst_n(rst_host_n),
      .d    (irq_core),
      .q    (irq)
  );

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  // the host side sees a core reset through synchronizers, within three host cycles
  no_ready_in_core_reset :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
    !rst_n [* 4] |-> !(s_axi_awready || s_axi_wready || s_axi_arready))
  else $error("stg_host: ready still high three host cycles into a core reset");

  no_ready_while_down :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
    !link_up |-> !(s_axi_awready || s_axi_wready || s_axi_arready))
  else $error("stg_host: ready raised while the crossing is down");

  no_request_while_host_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_host_n [* 4] |-> !host_up_at_core)
  else $error("stg_host: core side still up four core cycles into a host reset");

  floor_is_current_word :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (tl == $past(tl_next)))
  else $error("stg_host: tl does not follow tl_next, the change-time floor is off");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
