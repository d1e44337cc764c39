module fifo_harness #(
  parameter int unsigned WIDTH = 16,
  parameter int unsigned DEPTH = 4,
  parameter int unsigned CYCLES = 6000
) (
  input  logic clk,
  output logic done,
  output int   errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [WIDTH-1:0] value;
    logic             marker;
  } item_t;

  logic rst_n;
  logic flush;
  logic in_valid;
  logic in_ready;
  item_t in_data;
  logic out_valid;
  logic out_ready;
  item_t out_data;
  logic [COUNT_W-1:0] count;

  stg_fifo #(
    .T(item_t),
    .DEPTH(DEPTH)
  ) u_dut (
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

  item_t model[$];
  int pushes;
  int pops;
  int full_cycles;
  int empty_cycles;
  int flushes;

  task automatic expect_equal(string what, logic [63:0] actual, logic [63:0] wanted);
    if (actual !== wanted) begin
      errors++;
      $error("fifo depth %0d: %s is %0h, expected %0h", DEPTH, what, actual, wanted);
    end
  endtask

  // outputs against the queue, just before the edge
  task automatic check_outputs();
    expect_equal("count", 64'(count), 64'(model.size()));
    expect_equal("in_ready", 64'(in_ready), 64'(model.size() < DEPTH));
    expect_equal("out_valid", 64'(out_valid), 64'(model.size() != 0));
    if (model.size() != 0) begin
      expect_equal("out_data", 64'(out_data), 64'(model[0]));
    end
    if (model.size() == DEPTH) full_cycles++;
    if (model.size() == 0) empty_cycles++;
  endtask

  initial begin
    int push_percent;
    int pop_percent;

    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    empty_cycles = 0;
    flushes = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      // rates change every 200 cycles, so the fifo runs full and dry
      if (cycle % 200 == 0) begin
        push_percent = $urandom_range(95, 5);
        pop_percent = $urandom_range(95, 5);
      end

      @(negedge clk);
      flush = ($urandom_range(199) == 0);
      in_valid = ($urandom_range(99) < push_percent);
      in_data = item_t'({$urandom, $urandom});
      out_ready = ($urandom_range(99) < pop_percent);

      // reset in mid-traffic, once
      if (cycle == int'(CYCLES / 2)) begin
        rst_n = 1'b0;
        #1;
        model.delete();
        check_outputs();
        @(negedge clk);
        rst_n = 1'b1;
      end

      #1;
      check_outputs();

      @(posedge clk);
      if (flush) begin
        model.delete();
        flushes++;
      end else begin
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
        end
      end
    end

    @(negedge clk);
    in_valid = 1'b0;
    out_ready = 1'b0;
    flush = 1'b0;
    if (pops < int'(CYCLES / 8) || full_cycles == 0 || empty_cycles == 0 || flushes == 0) begin
      errors++;
      $error("fifo depth %0d: thin run, %0d pops, %0d full, %0d empty, %0d flushes", DEPTH, pops,
             full_cycles, empty_cycles, flushes);
    end
    done = 1'b1;
  end

endmodule
