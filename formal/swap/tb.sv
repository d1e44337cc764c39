module tb;

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned CYCLES = 100_000;
  localparam int unsigned LOOKAHEAD_NS = 4000;

  logic        clk;
  logic        rst_n;
  logic [19:0] time_init;
  logic [11:0] advance;
  logic        commit_choice;
  logic [23:0] change_ns;
  logic [21:0] base_ns;
  logic [12:0] cycle_choice;
  logic [1:0]  count_choice;
  logic        host_choice;
  logic        host_write;
  logic        host_word;
  logic        host_entry;
  logic [31:0] host_wdata;
  logic        req_ready;
  int          transfers;
  int          swaps;
  int          writes_left;
  logic [31:0] next_offset;

  fv_swap #(
    .ENTRIES(ENTRIES)
  ) u_harness (
    .clk(clk),
    .rst_n(rst_n),
    .time_init(time_init),
    .advance(advance),
    .commit_choice(commit_choice),
    .change_ns(change_ns),
    .base_ns(base_ns),
    .cycle_choice(cycle_choice),
    .count_choice(count_choice),
    .host_choice(host_choice),
    .host_write(host_write),
    .host_word(host_word),
    .host_entry(host_entry),
    .host_wdata(host_wdata),
    .req_ready(req_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.transfer) begin
      transfers <= transfers + 1;
    end
    if (rst_n && u_harness.swap) begin
      swaps <= swaps + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    time_init = 20'd5000;
    advance = '0;
    commit_choice = 1'b0;
    change_ns = '0;
    base_ns = '0;
    cycle_choice = 13'd1000;
    count_choice = '0;
    host_choice = 1'b0;
    host_write = 1'b0;
    host_word = 1'b0;
    host_entry = 1'b0;
    host_wdata = '0;
    req_ready = 1'b0;
    transfers = 0;
    swaps = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      advance = 12'($urandom_range(($urandom_range(9) == 0) ? 400 : 20));
      req_ready = ($urandom_range(3) != 0);
      commit_choice = 1'b0;
      host_choice = 1'b0;

      // write every entry of the administrative bank, sorted, then commit it
      if (!u_harness.pending && !u_harness.armed) begin
        if (writes_left == 0 && $urandom_range(99) == 0) begin
          writes_left = 2 * ENTRIES;
          cycle_choice = 13'($urandom_range(($urandom_range(3) == 0) ? 8191 : 2047, 1000));
          next_offset = 32'($urandom_range(300));
        end else if (writes_left > 0) begin
          host_choice = 1'b1;
          host_write = 1'b1;
          host_entry = 1'((2 * ENTRIES - writes_left) / 2);
          host_word = 1'(writes_left % 2);
          if (host_word) begin
            host_wdata = $urandom_range(4095);
          end else begin
            host_wdata = next_offset;
            next_offset = next_offset + 32'($urandom_range(($urandom_range(7) == 0) ? 2000 : 600));
          end
          writes_left--;
          if (writes_left == 0) begin
            @(negedge clk);
            host_choice = 1'b0;
            change_ns = 24'(u_harness.limit_ns + 26'($urandom_range(3000)));
            base_ns = 22'(change_ns - 24'($urandom_range(7 * int'(cycle_choice)) % int'(change_ns)));
            count_choice = 2'($urandom_range(ENTRIES));
            commit_choice = 1'b1;
          end
        end
      end

      // start over before the time base leaves its range
      if (u_harness.tl_ns > 26'd3_000_000) begin
        rst_n = 1'b0;
        writes_left = 0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    if (transfers < 1000 || swaps < 20) begin
      $error("%0d requests and %0d swaps checked", transfers, swaps);
    end
    $display("%0d requests and %0d swaps checked", transfers, swaps);
    $display("TEST PASSED");
    $finish;
  end

endmodule
