module tb;
  timeunit 1ns;
  timeprecision 1ps;
  import stg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_CASES = 1500;
  localparam int unsigned LATENCY_LIMIT = 110;
  localparam int unsigned EARLY_LATENCY = 4;
  localparam logic [127:0] NS_PER_SEC_WIDE = 128'd1_000_000_000;

  logic clk;
  logic rst_n;
  logic start;
  stg_time_t point;
  stg_time_t base;
  logic [NS_W-1:0] cycle_ns;
  logic busy;
  logic done;
  stg_time_t result;

  int errors;
  int cases;
  int max_latency;
  int rollovers;
  int on_boundary;
  int base_after;
  int early;

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  stg_cal_anchor u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .point(point),
    .base(base),
    .cycle_ns(cycle_ns),
    .busy(busy),
    .done(done),
    .result(result)
  );

  function automatic logic [127:0] to_linear(stg_time_t t);
    return 128'(t.sec) * NS_PER_SEC_WIDE + 128'(t.ns);
  endfunction

  function automatic stg_time_t from_linear(logic [127:0] value);
    stg_time_t t;
    t.sec = SEC_W'(value / NS_PER_SEC_WIDE);
    t.ns = NS_W'(value % NS_PER_SEC_WIDE);
    return t;
  endfunction

  // first boundary base + k * cycle (k >= 0) at or after the point
  function automatic stg_time_t expected_swap(stg_time_t p, stg_time_t b, logic [NS_W-1:0] cycle);
    logic [127:0] lp;
    logic [127:0] lb;
    logic [127:0] rem;
    lp = to_linear(p);
    lb = to_linear(b);
    if (lp <= lb) begin
      return b;
    end
    rem = (lp - lb) % 128'(cycle);
    if (rem == 0) begin
      return p;
    end
    return from_linear(lp + 128'(cycle) - rem);
  endfunction

  function automatic stg_time_t random_time(logic [SEC_W-1:0] sec_limit);
    stg_time_t t;
    t.sec = SEC_W'({$urandom, $urandom}) % sec_limit;
    t.ns = $urandom % 32'd1_000_000_000;
    return t;
  endfunction

  function automatic logic [NS_W-1:0] random_cycle();
    int unsigned decade;
    logic [NS_W-1:0] low;
    decade = $urandom % 6;
    case ($urandom % 6)
      0: return 32'd1_000;
      1: return 32'd1_000_000_000;
      2: return 32'd999_999_999;
      default: begin
        low = 32'd1_000;
        repeat (decade) low = low * 10;
        return low + ($urandom % (low * 9 + 1));
      end
    endcase
  endfunction

  task automatic run_case(stg_time_t p, stg_time_t b, logic [NS_W-1:0] cycle);
    stg_time_t want;
    int latency;
    want = expected_swap(p, b, cycle);
    @(negedge clk);
    point = p;
    base = b;
    cycle_ns = cycle;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    point = '0;
    base = '0;
    cycle_ns = 32'd1_000;
    latency = 1;
    while (!done) begin
      @(negedge clk);
      latency++;
      if (latency > int'(LATENCY_LIMIT)) begin
        $error("case %0d: no result after %0d cycles", cases, latency);
        errors++;
        return;
      end
    end
    if (latency > max_latency) max_latency = latency;

    // a point that is not after the base takes the short path
    if (to_linear(p) <= to_linear(b)) begin
      early++;
      if (latency > int'(EARLY_LATENCY)) begin
        $error("case %0d: point %0d.%09d not after base %0d.%09d answered after %0d cycles", cases,
               p.sec, p.ns, b.sec, b.ns, latency);
        errors++;
      end
    end
    if (result !== want) begin
      $error("case %0d: point %0d.%09d base %0d.%09d cycle %0d: got %0d.%09d want %0d.%09d", cases,
             p.sec, p.ns, b.sec, b.ns, cycle, result.sec, result.ns, want.sec, want.ns);
      errors++;
    end
    if (want.sec != p.sec) rollovers++;
    cases++;
  endtask

  task automatic boundary_cases(stg_time_t b, logic [NS_W-1:0] cycle, logic [31:0] k);
    logic [127:0] edge_linear;
    edge_linear = to_linear(b) + 128'(k) * 128'(cycle);
    run_case(from_linear(edge_linear), b, cycle);
    on_boundary++;
    run_case(from_linear(edge_linear + 1), b, cycle);
    run_case(from_linear(edge_linear - 1), b, cycle);
    run_case(from_linear(edge_linear + 128'(cycle) - 1), b, cycle);
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
        $finish;
      end
    join_none
  end

  initial begin
    stg_time_t p;
    stg_time_t b;
    logic [NS_W-1:0] cycle;
    errors = 0;
    cases = 0;
    max_latency = 0;
    rollovers = 0;
    on_boundary = 0;
    base_after = 0;
    early = 0;
    rst_n = 1'b0;
    start = 1'b0;
    point = '0;
    base = '0;
    cycle_ns = 32'd1_000;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // fixed corners
    run_case('{sec: 48'd10, ns: 32'd0}, '{sec: 48'd10, ns: 32'd0}, 32'd1_000);
    run_case('{sec: 48'd10, ns: 32'd1}, '{sec: 48'd10, ns: 32'd0}, 32'd1_000);
    run_case('{sec: 48'd9, ns: 32'd999_999_999}, '{sec: 48'd10, ns: 32'd0}, 32'd1_000);
    run_case('{sec: 48'd10, ns: 32'd999_999_999}, '{sec: 48'd10, ns: 32'd0}, 32'd1_000_000_000);
    run_case('{sec: 48'd11, ns: 32'd0}, '{sec: 48'd10, ns: 32'd0}, 32'd1_000_000_000);
    run_case('{sec: 48'd11, ns: 32'd1}, '{sec: 48'd10, ns: 32'd0}, 32'd1_000_000_000);
    run_case('{sec: 48'd10, ns: 32'd999_999_500}, '{sec: 48'd3, ns: 32'd700}, 32'd1_000);
    run_case('{sec: 48'hFFFF_0000_0000, ns: 32'd999_999_999}, '{sec: 48'd0, ns: 32'd0},
             32'd999_999_937);
    run_case('{sec: 48'h7FFF_FFFF_FFFE, ns: 32'd999_999_999}, '{sec: 48'd1, ns: 32'd1},
             32'd1_000);
    run_case('{sec: 48'd5, ns: 32'd0}, '{sec: 48'h7FFF_FFFF_FFFE, ns: 32'd0}, 32'd12_345);

    // point equal to the base
    run_case('{sec: 48'd10, ns: 32'd500}, '{sec: 48'd10, ns: 32'd500}, 32'd1_000);
    run_case('{sec: 48'hFFFF_FFFF_FFFF, ns: 32'd999_999_999},
             '{sec: 48'hFFFF_FFFF_FFFF, ns: 32'd999_999_999}, 32'd999_999_999);
    repeat (20) begin
      b = random_time(48'hFFFF_FFFF_FFFF);
      run_case(b, b, random_cycle());
    end

    // on, just after and just before a boundary, across second rollovers
    repeat (60) begin
      cycle = random_cycle();
      b = random_time(48'hFFFF_FFFF);
      boundary_cases(b, cycle, $urandom % 5_000_000 + 1);
    end

    // base after the change time
    repeat (40) begin
      b = random_time(48'hFFFF_FFFF_FFF0);
      p = b;
      p.sec = p.sec - ($urandom % 3);
      p.ns = (p.sec == b.sec) ? ((b.ns > 0) ? $urandom % b.ns : 0) : $urandom % 32'd1_000_000_000;
      run_case(p, b, random_cycle());
      base_after++;
    end

    // point a fraction of a second past a rollover
    repeat (200) begin
      cycle = random_cycle();
      b = random_time(48'h1_0000);
      p = b;
      p.sec = b.sec + ($urandom % 4);
      p.ns = 32'd1_000_000_000 - 1 - ($urandom % 5_000);
      if (($urandom % 2) == 1) p.ns = $urandom % 5_000;
      run_case(p, b, cycle);
    end

    // random, near and far
    repeat (RANDOM_CASES) begin
      cycle = random_cycle();
      if (($urandom % 3) == 0) begin
        b = random_time(48'hFFFF_FFFF_FFFF);
        p = random_time(48'hFFFF_FFFF_FFFF);
      end else begin
        b = random_time(48'hFFFF_FFFF);
        p = b;
        p.sec = b.sec + ($urandom % 3);
        p.ns = $urandom % 32'd1_000_000_000;
      end
      run_case(p, b, cycle);
    end

    $display(
      "cases %0d, on boundary %0d, base after point %0d, point not after base %0d, result in a later second %0d, max latency %0d cycles",
      cases, on_boundary, base_after, early, rollovers, max_latency);
    if (rollovers == 0 || on_boundary == 0 || early == 0) begin
      $error("corner classes not reached");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
