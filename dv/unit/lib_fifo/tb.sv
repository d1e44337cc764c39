module tb;

  localparam int unsigned SHAPES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 20_000;

  logic clk;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fifo_harness #(
    .WIDTH(16),
    .DEPTH(1)
  ) u_depth1 (
    .clk(clk),
    .done(done[0]),
    .errors(errors[0])
  );
  fifo_harness #(
    .WIDTH(16),
    .DEPTH(2)
  ) u_depth2 (
    .clk(clk),
    .done(done[1]),
    .errors(errors[1])
  );
  fifo_harness #(
    .WIDTH(33),
    .DEPTH(5)
  ) u_depth5 (
    .clk(clk),
    .done(done[2]),
    .errors(errors[2])
  );
  fifo_harness #(
    .WIDTH(8),
    .DEPTH(8)
  ) u_depth8 (
    .clk(clk),
    .done(done[3]),
    .errors(errors[3])
  );

  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
        $finish;
      end
    join_any
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", total);
    end
    $finish;
  end

endmodule
