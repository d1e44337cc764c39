module tb;

  localparam int unsigned CYCLES = 20_000;

  logic       clk;
  logic       rst_n;
  logic       flush;
  logic       in_valid;
  logic [7:0] in_data;
  logic       out_ready;
  logic       pick;
  int         tracked_pops;

  fv_fifo #(
    .DEPTH(3)
  ) u_harness (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_data(in_data),
    .out_ready(out_ready),
    .pick(pick)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.tracked_pop) begin
      tracked_pops <= tracked_pops + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    pick = 1'b0;
    tracked_pops = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (!in_valid || u_harness.in_ready) begin
        in_valid = ($urandom_range(3) != 0);
        in_data = 8'($urandom);
      end
      out_ready = ($urandom_range(cycle % 1000 < 500 ? 1 : 4) != 0);
      flush = ($urandom_range(499) == 0);
      pick = ($urandom_range(3) == 0);
      if (cycle % 5000 == 4999) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    if (tracked_pops < 100) begin
      $error("only %0d tracked items reached the output", tracked_pops);
    end
    $display("%0d tracked items checked", tracked_pops);
    $display("TEST PASSED");
    $finish;
  end

endmodule
