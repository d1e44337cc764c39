module stg_host_axi #(
    parameter int unsigned ADDR_W = 22,
    parameter int unsigned DATA_W = 32,
    parameter int unsigned OUTSTANDING = 8
) (
    input logic clk_host,
    input logic rst_host_n,
    input logic link_up,

    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    input  logic [DATA_W-1:0] s_axi_wdata,
    input  logic [       3:0] s_axi_wstrb,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [       1:0] s_axi_bresp,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    input  logic [ADDR_W-1:0] s_axi_araddr,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,
    output logic [DATA_W-1:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,

    output logic              req_valid,
    input  logic              req_ready,
    output logic              req_write,
    output logic              req_strb_ok,
    output logic [ADDR_W-1:0] req_addr,
    output logic [DATA_W-1:0] req_wdata,

    input  logic              rsp_valid,
    output logic              rsp_ready,
    // the response kind is only compared with the oldest transfer by an assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              rsp_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              rsp_error,
    input  logic [DATA_W-1:0] rsp_rdata
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  logic                      aw_held;
  logic        [ ADDR_W-1:0] aw_addr;
  logic                      w_held;
  logic        [ DATA_W-1:0] w_data;
  logic                      w_strb_ok;
  logic                      ar_held;
  logic        [ ADDR_W-1:0] ar_addr;

  logic                      write_waiting;
  logic                      read_waiting;
  logic                      prefer_read;
  logic                      can_push;
  logic                      push_write;
  logic                      push_read;

  logic                      order_in_ready;
  logic                      order_valid;
  logic                      order_write;
  logic                      order_pop;
  logic        [COUNT_W-1:0] order_count;
  logic        [COUNT_W-1:0] dead;
  int unsigned               taken;
  logic                      room;
  logic                      room_to_pair;
  logic                      room_for_two;
  logic                      head_dead;
  logic                      load_b;
  logic                      load_r;

  // At most OUTSTANDING accesses are taken and not yet answered. A half write and a response
  // waiting on its channel each count as one, and a read leaves the last place to a write that
  // may be taken in the same cycle.
  assign taken = 32'(order_count) + 32'(aw_held || w_held) + 32'(ar_held) + 32'(s_axi_bvalid)
      + 32'(s_axi_rvalid);
  assign room = taken < OUTSTANDING;
  assign room_to_pair = taken <= OUTSTANDING;
  assign room_for_two = taken + 1 < OUTSTANDING;

  // address and data holding
  assign s_axi_awready = link_up && !aw_held && (w_held ? room_to_pair : room);
  assign s_axi_wready = link_up && !w_held && (aw_held ? room_to_pair : room);
  assign s_axi_arready = link_up && !ar_held && (aw_held || w_held ? room : room_for_two);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      aw_held <= 1'b0;
      aw_addr <= '0;
      w_held <= 1'b0;
      w_data <= '0;
      w_strb_ok <= 1'b0;
      ar_held <= 1'b0;
      ar_addr <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        aw_held <= 1'b1;
        aw_addr <= s_axi_awaddr;
      end else if (push_write) begin
        aw_held <= 1'b0;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_held <= 1'b1;
        w_data <= s_axi_wdata;
        w_strb_ok <= (s_axi_wstrb == 4'hF);
      end else if (push_write) begin
        w_held <= 1'b0;
      end
      if (s_axi_arvalid && s_axi_arready) begin
        ar_held <= 1'b1;
        ar_addr <= s_axi_araddr;
      end else if (push_read) begin
        ar_held <= 1'b0;
      end
    end
  end

  // request push, alternating between reads and writes. While the crossing is down, accesses
  // already taken are pushed into the order queue alone and answered SLVERR, so that none of
  // them reaches the core after its reset.
  assign write_waiting = aw_held && w_held;
  assign read_waiting = ar_held;
  assign can_push = order_in_ready && (req_ready || !link_up);
  assign push_write = can_push && write_waiting && (!read_waiting || !prefer_read);
  assign push_read = can_push && read_waiting && !push_write;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      prefer_read <= 1'b0;
    end else if (push_write || push_read) begin
      prefer_read <= push_write;
    end
  end

  assign req_valid = link_up && (push_write || push_read);
  assign req_write = push_write;
  assign req_strb_ok = push_write ? w_strb_ok : 1'b1;
  assign req_addr = push_write ? aw_addr : ar_addr;
  assign req_wdata = push_write ? w_data : '0;

  // order of accepted transfers
  stg_fifo #(
      .T(logic),
      .DEPTH(OUTSTANDING)
  ) u_order (
      .clk      (clk_host),
      .rst_n    (rst_host_n),
      .flush    (1'b0),
      .in_valid (push_write || push_read),
      .in_ready (order_in_ready),
      .in_data  (push_write),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_write),
      .count    (order_count)
  );

  // Transfers outstanding when the crossing went down complete with SLVERR. No response is taken
  // until it is up again, and by then both sides of the response fifo have been cleared.
  assign head_dead = !link_up || (dead != '0);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      dead <= '0;
    end else if (!link_up) begin
      dead <= order_count + COUNT_W'(push_write || push_read) - COUNT_W'(order_pop);
    end else if (order_pop && (dead != '0)) begin
      dead <= dead - 1'b1;
    end
  end

  // responses in order
  assign load_b = order_valid && order_write && (!s_axi_bvalid || s_axi_bready)
      && (head_dead || rsp_valid);
  assign load_r = order_valid && !order_write && (!s_axi_rvalid || s_axi_rready)
      && (head_dead || rsp_valid);
  assign order_pop = load_b || load_r;
  assign rsp_ready = order_pop && !head_dead;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      s_axi_bvalid <= 1'b0;
      s_axi_bresp  <= RESP_OKAY;
      s_axi_rvalid <= 1'b0;
      s_axi_rresp  <= RESP_OKAY;
      s_axi_rdata  <= '0;
    end else begin
      if (load_b) begin
        s_axi_bvalid <= 1'b1;
        s_axi_bresp  <= (head_dead || rsp_error) ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
      end
      if (load_r) begin
        s_axi_rvalid <= 1'b1;
        s_axi_rresp  <= (head_dead || rsp_error) ? RESP_SLVERR : RESP_OKAY;
        s_axi_rdata  <= head_dead ? '0 : rsp_rdata;
      end else if (s_axi_rready) begin
        s_axi_rvalid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  master_aw_held :
  assume property (@(posedge clk_host) disable iff (!rst_host_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ))
  else $error("stg_host_axi: awvalid dropped or awaddr changed before awready");

  master_w_held :
  assume property (@(posedge clk_host) disable iff (!rst_host_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb}
  ))
  else $error("stg_host_axi: wvalid dropped or wdata changed before wready");

  master_ar_held :
  assume property (@(posedge clk_host) disable iff (!rst_host_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ))
  else $error("stg_host_axi: arvalid dropped or araddr changed before arready");

  slave_b_held :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("stg_host_axi: bvalid dropped or bresp changed before bready");

  slave_r_held :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rdata, s_axi_rresp}
  ))
  else $error("stg_host_axi: rvalid dropped or rdata changed before rready");

  response_matches_order :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
    rsp_valid && rsp_ready |-> (rsp_write == order_write))
  else $error("stg_host_axi: response kind does not match the oldest transfer");

  dead_within_outstanding :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) dead <= order_count)
  else $error("stg_host_axi: more failed transfers than outstanding ones");

  taken_within_limit :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
    32'(order_count) + 32'(aw_held && w_held) + 32'(ar_held) + 32'(s_axi_bvalid) + 32'(s_axi_rvalid)
      <= OUTSTANDING)
  else $error("stg_host_axi: more than %0d accesses taken", OUTSTANDING);

  no_push_when_down :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) req_valid |-> link_up)
  else $error("stg_host_axi: request pushed while the crossing is down");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
