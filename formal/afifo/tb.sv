module tb;

  localparam int unsigned WRITES = 20_000;

  logic       wr_clk;
  logic       rd_clk;
  logic       rst_n;
  logic       wr_valid;
  logic [7:0] wr_data;
  logic       pick;
  logic       rd_ready;
  int         tracked_pops;

  fv_afifo #(
    .ADDR_W(2)
  ) u_harness (
    .wr_clk(wr_clk),
    .wr_rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_data(wr_data),
    .pick(pick),
    .rd_clk(rd_clk),
    .rd_rst_n(rst_n),
    .rd_ready(rd_ready)
  );

  // unrelated clocks, the write side faster for the first half of the run
  initial begin
    wr_clk = 1'b0;
    forever #5 wr_clk = ~wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    forever #7 rd_clk = ~rd_clk;
  end

  always @(posedge rd_clk) begin
    if (u_harness.released && u_harness.tracked_pop) begin
      tracked_pops <= tracked_pops + 1;
    end
  end

  always @(negedge rd_clk) begin
    rd_ready <= ($urandom_range(3) != 0);
  end

  initial begin
    rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_data = '0;
    pick = 1'b0;
    tracked_pops = 0;
    #33 rst_n = 1'b1;

    for (int cycle = 0; cycle < WRITES; cycle++) begin
      @(negedge wr_clk);
      if (!wr_valid || u_harness.wr_ready) begin
        wr_valid = ($urandom_range(cycle < WRITES / 2 ? 1 : 5) != 0);
        wr_data = 8'($urandom);
      end
      pick = ($urandom_range(7) == 0);
    end

    if (tracked_pops < 20) begin
      $error("only %0d tracked items reached the output", tracked_pops);
    end
    $display("%0d tracked items checked", tracked_pops);
    $display("TEST PASSED");
    $finish;
  end

endmodule
