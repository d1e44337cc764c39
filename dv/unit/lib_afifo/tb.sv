module tb;

  timeunit 1ns; timeprecision 1ps;

`ifdef AFIFO_RESET_ALONE
  localparam bit RESET_ALONE = 1'b1;
`else
  localparam bit RESET_ALONE = 1'b0;
`endif
  localparam realtime WATCHDOG = 2ms;

  logic [3:0] done;
  int errors[4];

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

  // A write reset just after the read side has taken a new offer, at the clock periods and down
  // times of the two register crossing fifos in stg_host (host writes, then core writes).
  if (RESET_ALONE) begin : g_offer
    afifo_offer #(
      .WR_PERIOD  (10.0),
      .RD_PERIOD  (2.56),
      .DOWN_CYCLES(8)
    ) u_request (
      .done  (done[2]),
      .errors(errors[2])
    );

    afifo_offer #(
      .WR_PERIOD  (2.56),
      .RD_PERIOD  (10.0),
      .DOWN_CYCLES(24)
    ) u_response (
      .done  (done[3]),
      .errors(errors[3])
    );
  end else begin : g_no_offer
    assign done[3:2] = 2'b11;
    assign errors[2] = 0;
    assign errors[3] = 0;
  end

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
