module fv_fifo #(
  parameter int unsigned DEPTH = 3,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic       clk,
  input logic       rst_n,
  input logic       flush,
  input logic       in_valid,
  input logic [7:0] in_data,
  input logic       out_ready,
  input logic       pick
);

  logic               in_ready;
  logic               out_valid;
  logic [7:0]         out_data;
  logic [COUNT_W-1:0] count;

  stg_fifo #(
    .T(logic [7:0]),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
  );

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // occupancy model
  logic [COUNT_W-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (flush) begin
      held <= '0;
    end else begin
      held <= held + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // one item, picked at its push, is followed to its pop. ahead counts the items in front of it
  logic               tracking;
  logic [7:0]         tracked;
  logic [COUNT_W-1:0] ahead;
  logic               tracked_pop;

  assign tracked_pop = tracking && pop && ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked <= '0;
      ahead <= '0;
    end else if (flush) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (pop) begin
        tracking <= (ahead != '0);
        ahead <= ahead - 1'b1;
      end
    end else if (push && pick) begin
      tracking <= 1'b1;
      tracked <= in_data;
      ahead <= held - COUNT_W'(pop);
    end
  end

  // proof properties
  always_comb begin
    if (rst_n && started) begin
      count_matches : assert (count == held);
      valid_when_held : assert (out_valid == (held != '0));
      ready_when_room : assert (in_ready == (32'(held) < DEPTH));
      tracked_inside : assert (!tracking || ahead < held);
      tracked_in_order : assert (!tracked_pop || out_data == tracked);
    end
  end

`ifndef FORMAL
  count_matches_sva :
  assert property (@(posedge clk) disable iff (!rst_n) count == held);

  flags_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid == (held != '0) && in_ready == (32'(held) < DEPTH));

  tracked_inside_sva :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < held);

  tracked_in_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_pop |-> out_data == tracked);
`endif

endmodule
