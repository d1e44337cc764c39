module tb;

  timeunit 1ns; timeprecision 1ps;

`ifdef AFIFO_RESET_ALONE
  localparam bit RESET_ALONE = 1'b1;
`else
  localparam bit RESET_ALONE = 1'b0;
`endif
  localparam realtime WATCHDOG = 2ms;

  logic [1:0] done;
  int errors[2];

  afifo_harness #(
    .ADDR_W(2),
    .RESET_ALONE(RESET_ALONE)
  ) u_depth4 (
    .done  (done[0]),
    .errors(errors[0])
  );

  afifo_harness #(
    .ADDR_W(3),
    .RESET_ALONE(RESET_ALONE)
  ) u_depth8 (
    .done  (done[1]),
    .errors(errors[1])
  );

  initial begin
    int total;
    fork
      wait (&done);
      begin
        #(WATCHDOG);
        $error("watchdog: %0t", $realtime);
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
