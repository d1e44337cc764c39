module tb;

  localparam int unsigned SHAPES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 20_000;

  logic clk;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flops, depth tiling, width tiling, odd depth, one word
  ram_harness #(
    .WIDTH(42),
    .DEPTH(8192)
  ) u_calendar (
    .clk(clk),
    .done(done[0]),
    .errors(errors[0])
  );
  ram_harness #(
    .WIDTH(128),
    .DEPTH(512)
  ) u_staging (
    .clk(clk),
    .done(done[1]),
    .errors(errors[1])
  );
  ram_harness #(
    .WIDTH(13),
    .DEPTH(1000)
  ) u_odd (
    .clk(clk),
    .done(done[2]),
    .errors(errors[2])
  );
  ram_harness #(
    .WIDTH(70),
    .DEPTH(300)
  ) u_wide (
    .clk(clk),
    .done(done[3]),
    .errors(errors[3])
  );
  ram_harness #(
    .WIDTH(32),
    .DEPTH(64)
  ) u_small (
    .clk(clk),
    .done(done[4]),
    .errors(errors[4])
  );
  ram_harness #(
    .WIDTH(8),
    .DEPTH(1)
  ) u_single (
    .clk(clk),
    .done(done[5]),
    .errors(errors[5])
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
