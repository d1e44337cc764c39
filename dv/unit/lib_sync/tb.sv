module tb;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CYCLES = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 20_000;
  localparam logic [2:0] RESET_WORD = 3'b101;

  logic clk;
  logic rst_n;
  int   errors;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // data synchronizers, two and three stages
  logic [2:0] d_two;
  logic [2:0] q_two;
  logic d_three;
  logic q_three;
  logic [2:0] history_two[2];
  logic history_three[3];

  stg_sync #(
    .WIDTH(3),
    .STAGES(2),
    .RESET_VALUE(RESET_WORD)
  ) u_sync_two (
    .clk(clk),
    .rst_n(rst_n),
    .d(d_two),
    .q(q_two)
  );

  stg_sync #(
    .WIDTH(1),
    .STAGES(3),
    .RESET_VALUE(1'b1)
  ) u_sync_three (
    .clk(clk),
    .rst_n(rst_n),
    .d(d_three),
    .q(q_three)
  );

  task automatic check_sync(string when);
    checks++;
    if (q_two !== history_two[1]) begin
      fail($sformatf("stg_sync 2 stages %s: q %b, expected %b", when, q_two, history_two[1]));
    end
    if (q_three !== history_three[2]) begin
      fail($sformatf("stg_sync 3 stages %s: q %b, expected %b", when, q_three, history_three[2]));
    end
  endtask

  task automatic reset_history();
    history_two = '{RESET_WORD, RESET_WORD};
    history_three = '{1'b1, 1'b1, 1'b1};
  endtask

  // reset synchronizers, two and three stages
  logic reset_in;
  logic reset_out_two;
  logic reset_out_three;

  stg_reset_sync #(
    .STAGES(2)
  ) u_reset_two (
    .clk(clk),
    .rst_n_in(reset_in),
    .rst_n_out(reset_out_two)
  );

  stg_reset_sync #(
    .STAGES(3)
  ) u_reset_three (
    .clk(clk),
    .rst_n_in(reset_in),
    .rst_n_out(reset_out_three)
  );

  // assert away from the edges, release, and count the edges until each output follows
  task automatic reset_release(int unsigned glitch_after);
    #($urandom_range(8000, 1000) * 1ps);
    reset_in = 1'b0;
    #100ps;
    if (reset_out_two !== 1'b0 || reset_out_three !== 1'b0) begin
      fail("stg_reset_sync: output not asserted at once");
    end
    repeat ($urandom_range(4, 1)) @(posedge clk);
    #($urandom_range(8000, 1000) * 1ps);
    reset_in = 1'b1;
    for (int edge_count = 1; edge_count <= 4; edge_count++) begin
      @(posedge clk);
      #100ps;
      if (edge_count == int'(glitch_after)) begin
        reset_in = 1'b0;
        #100ps;
        if (reset_out_two !== 1'b0 || reset_out_three !== 1'b0) begin
          fail("stg_reset_sync: output not asserted by a new reset during release");
        end
        return;
      end
      if (reset_out_two !== (edge_count >= 2)) begin
        fail($sformatf("stg_reset_sync 2 stages: %b after %0d edges", reset_out_two, edge_count));
      end
      if (reset_out_three !== (edge_count >= 3)) begin
        fail($sformatf("stg_reset_sync 3 stages: %b after %0d edges", reset_out_three, edge_count));
      end
      checks++;
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rst_n = 1'b1;
    d_two = '0;
    d_three = 1'b0;
    reset_in = 1'b1;

    // both resets fall after time 0, since one held low from the start makes no edge
    #1ps;
    rst_n = 1'b0;
    reset_in = 1'b0;
    #1ps;
    reset_history();
    check_sync("in reset");

    // data synchronizers, with an asynchronous reset in mid-traffic
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      @(posedge clk);

      // shift one element at a time, as Verilator builds a pattern that reads its own target in place
      history_two[1] = history_two[0];
      history_two[0] = d_two;
      history_three[2] = history_three[1];
      history_three[1] = history_three[0];
      history_three[0] = d_three;
      #100ps;
      check_sync("after the edge");

      @(negedge clk);
      d_two = 3'($urandom);
      d_three = 1'($urandom);
      if (cycle % 1000 == 500) begin
        #($urandom_range(3000, 500) * 1ps);
        rst_n = 1'b0;
        #100ps;
        reset_history();
        check_sync("right after reset");
        @(negedge clk);
        check_sync("in reset");
        rst_n = 1'b1;
      end
    end

    // reset synchronizers, clean releases then releases cut short
    repeat (20) reset_release(0);
    for (int glitch = 1; glitch <= 2; glitch++) begin
      reset_release(glitch);
      reset_release(0);
    end

    if (checks < int'(CYCLES)) begin
      fail($sformatf("thin run, %0d checks", checks));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
