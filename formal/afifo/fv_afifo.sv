module fv_afifo_pointers #(
  parameter int unsigned ADDR_W = 2
) (
  input logic            wr_clk,
  input logic            rd_clk,
  input logic            wr_rst_n,
  input logic            rd_rst_n,
  input logic            wr_run,
  input logic            wr_down,
  input logic            rd_run,
  input logic            rd_wait,
  input logic            rd_clear,
  input logic [ADDR_W:0] wr_bin,
  input logic [ADDR_W:0] wr_gray,
  input logic [ADDR_W:0] rd_bin,
  input logic [ADDR_W:0] rd_gray,
  input logic [ADDR_W:0] wr_gray_at_rd,
  input logic [ADDR_W:0] rd_gray_at_wr
);

  localparam int unsigned DEPTH = 1 << ADDR_W;

  function automatic logic [ADDR_W:0] from_gray(logic [ADDR_W:0] gray);
    logic [ADDR_W:0] value;
    value[ADDR_W] = gray[ADDR_W];
    for (int i = int'(ADDR_W) - 1; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  function automatic logic [ADDR_W:0] to_gray(logic [ADDR_W:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [ADDR_W:0] distance(logic [ADDR_W:0] from, logic [ADDR_W:0] to);
    return to - from;
  endfunction

  // pointer values one edge back, in each pointer's own domain, and whether the side was past
  // its clear at that edge
  logic [ADDR_W:0] wr_gray_last;
  logic [ADDR_W:0] rd_gray_last;
  logic            wr_seen;
  logic            rd_seen;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_gray_last <= '0;
      wr_seen <= 1'b0;
    end else begin
      wr_gray_last <= wr_gray;
      wr_seen <= !wr_down;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_gray_last <= '0;
      rd_seen <= 1'b0;
    end else begin
      rd_gray_last <= rd_gray;
      rd_seen <= !rd_wait && !rd_clear;
    end
  end

  logic [ADDR_W:0] wr_view;
  logic [ADDR_W:0] rd_view;
  logic [ADDR_W:0] occupancy;
  logic            active;

  assign wr_view = from_gray(wr_gray_at_rd);
  assign rd_view = from_gray(rd_gray_at_wr);
  assign occupancy = distance(rd_bin, wr_bin);
  assign active = wr_rst_n && rd_rst_n && wr_run && rd_run;

  // proof properties
  always_comb begin
    if (wr_rst_n && wr_seen) begin
      write_gray_step : assert ($countones(wr_gray ^ wr_gray_last) <= 1);
    end
    if (rd_rst_n && rd_seen) begin
      read_gray_step : assert ($countones(rd_gray ^ rd_gray_last) <= 1);
    end
    if (active) begin
      write_gray_follows : assert (wr_gray == to_gray(wr_bin)
                                   || wr_gray == to_gray(wr_bin - 1'b1));
      read_gray_follows : assert (rd_gray == to_gray(rd_bin) || rd_gray == to_gray(rd_bin - 1'b1));
      occupancy_in_range : assert (32'(occupancy) <= DEPTH);
      read_view_not_ahead : assert (distance(rd_bin, wr_view) <= occupancy);
      write_view_not_ahead : assert (distance(rd_view, rd_bin) <= distance(rd_view, wr_bin)
                                     && 32'(distance(rd_view, wr_bin)) <= DEPTH);
    end
  end

`ifndef FORMAL
  write_gray_step_sva :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_seen |-> $countones(wr_gray ^ wr_gray_last) <= 1);

  read_gray_step_sva :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_seen |-> $countones(rd_gray ^ rd_gray_last) <= 1);

  read_view_sva :
  assert property (@(posedge rd_clk) disable iff (!active)
    32'(occupancy) <= DEPTH && distance(rd_bin, wr_view) <= occupancy);

  write_view_sva :
  assert property (@(posedge wr_clk) disable iff (!active)
    distance(rd_view, rd_bin) <= distance(rd_view, wr_bin) && 32'(distance(rd_view, wr_bin)) <= DEPTH);
`endif

endmodule

bind stg_afifo fv_afifo_pointers #(
  .ADDR_W(ADDR_W)
) u_pointers (
  .wr_clk(wr_clk),
  .rd_clk(rd_clk),
  .wr_rst_n(wr_rst_n),
  .rd_rst_n(rd_rst_n),
  .wr_run(wr_state == WR_RUN),
  .wr_down(wr_state == WR_DOWN),
  .rd_run(rd_state == RD_RUN),
  .rd_wait(rd_state == RD_WAIT),
  .rd_clear(rd_clear),
  .wr_bin(wr_bin),
  .wr_gray(wr_gray),
  .rd_bin(rd_bin),
  .rd_gray(rd_gray),
  .wr_gray_at_rd(wr_gray_at_rd),
  .rd_gray_at_wr(rd_gray_at_wr)
);

module fv_afifo #(
  parameter int unsigned ADDR_W = 2
) (
  input logic       wr_clk,
  input logic       wr_rst_n,
  input logic       wr_valid,
  input logic [7:0] wr_data,
  input logic       pick,
  input logic       rd_clk,
  input logic       rd_rst_n,
  input logic       rd_ready
);

  localparam int unsigned DEPTH = 1 << ADDR_W;
  localparam int unsigned COUNT_W = ADDR_W + 3;

  logic       wr_ready;
  logic       wr_up;
  logic       rd_valid;
  logic [7:0] rd_data;
  logic       rd_up;

  // With one reset of both sides the read side has never run, so no down time is needed.
  stg_afifo #(
    .WIDTH(8),
    .ADDR_W(ADDR_W),
    .DOWN_CYCLES(1)
  ) u_afifo (
    .wr_clk(wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data(wr_data),
    .wr_up(wr_up),
    .rd_clk(rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data(rd_data),
    .rd_up(rd_up)
  );

  logic push;
  logic pop;

  assign push = wr_valid && wr_ready;
  assign pop = rd_valid && rd_ready;

  // both sides are reset together at the start and never again
  logic started = 1'b0;
  logic released = 1'b0;

  always_ff @(posedge wr_clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge wr_rst_n) begin
    released <= 1'b1;
  end

  always_comb begin
    assume (wr_rst_n == rd_rst_n);
    if (!started) begin
      assume (!wr_rst_n);
    end
    if (released) begin
      assume (wr_rst_n);
    end
  end

  // transfer counts, one per domain
  logic [COUNT_W-1:0] pushed;
  logic [COUNT_W-1:0] popped;
  logic [COUNT_W-1:0] held;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      pushed <= '0;
    end else begin
      pushed <= pushed + COUNT_W'(push);
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      popped <= '0;
    end else begin
      popped <= popped + COUNT_W'(pop);
    end
  end

  assign held = pushed - popped;

  // one item picked at its push and followed to its pop, then another
  logic               tracking;
  logic [7:0]         tracked;
  logic [COUNT_W-1:0] tracked_index;
  logic               tracked_pop;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      tracking <= 1'b0;
      tracked <= '0;
      tracked_index <= '0;
    end else if (!tracking && push && pick) begin
      tracking <= 1'b1;
      tracked <= wr_data;
      tracked_index <= pushed;
    end else if (tracking && COUNT_W'(popped - tracked_index - 1'b1) <= COUNT_W'(DEPTH)) begin
      tracking <= 1'b0;
    end
  end

  assign tracked_pop = tracking && pop && popped == tracked_index;

  // proof properties
  always_comb begin
    if (released) begin
      no_overflow : assert (32'(held) <= DEPTH);
      no_underflow : assert (!rd_valid || held != '0);
      tracked_in_order : assert (!tracked_pop || rd_data == tracked);
      write_only_when_up : assert (!wr_ready || wr_up);
      read_only_when_up : assert (!rd_valid || rd_up);
    end
  end

`ifndef FORMAL
  no_overflow_sva :
  assert property (@(posedge wr_clk) disable iff (!released) 32'(held) <= DEPTH);

  no_underflow_sva :
  assert property (@(posedge rd_clk) disable iff (!released) rd_valid |-> held != '0);

  tracked_in_order_sva :
  assert property (@(posedge rd_clk) disable iff (!released) tracked_pop |-> rd_data == tracked);
`endif

endmodule
