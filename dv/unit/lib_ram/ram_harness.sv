module ram_harness #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  parameter int unsigned CYCLES = 3000
) (
  input  logic clk,
  output logic done,
  output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned POOL = 40;
  localparam int unsigned RANDOM_W = ((WIDTH + 31) / 32) * 32;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  stg_ram_sp #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk(clk),
    .en(en),
    .we(we),
    .addr(addr),
    .wdata(wdata),
    .rdata(rdata)
  );

  logic [WIDTH-1:0] model[int unsigned];
  logic [ADDR_W-1:0] pool[POOL];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  int reads_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [RANDOM_W-1:0] wide;
    for (int i = 0; i < RANDOM_W / 32; i++) begin
      wide[i*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  task automatic check_output(string when);
    if (expected_known && rdata !== expected) begin
      errors++;
      $error("ram %0dx%0d: %s rdata %h, expected %h", WIDTH, DEPTH, when, rdata, expected);
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    expected_known = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // address pool spread over every tile row, both ends included
    for (int i = 0; i < POOL; i++) begin
      pool[i] = ADDR_W'($urandom_range(DEPTH - 1));
    end
    pool[0] = '0;
    pool[1] = ADDR_W'(DEPTH - 1);

    repeat (CYCLES) begin
      @(negedge clk);
      en = ($urandom_range(99) < 75);
      we = ($urandom_range(99) < 45);
      addr = pool[$urandom_range(POOL-1)];
      wdata = random_word();

      // registered read: nothing moves before the edge
      #1;
      check_output("before the edge");

      @(posedge clk);
      if (en && we) begin
        model[addr] = wdata;
      end else if (en) begin
        expected_known = model.exists(addr);
        if (expected_known) begin
          expected = model[addr];
          reads_checked++;
        end
      end
      #1;
      check_output("after the edge");
    end

    @(negedge clk);
    en = 1'b0;
    if (reads_checked < int'(CYCLES / 8)) begin
      errors++;
      $error("ram %0dx%0d: only %0d reads checked", WIDTH, DEPTH, reads_checked);
    end
    done = 1'b1;
  end

endmodule
