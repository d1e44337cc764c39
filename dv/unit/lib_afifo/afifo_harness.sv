module afifo_harness #(
  parameter int unsigned ADDR_W = 2,
  parameter bit RESET_ALONE = 1'b0,
  parameter int unsigned ITEMS = 3000
) (
  output logic done,
  output int   errors
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WIDTH = 32;
  // the clock periods are at most six times apart
  localparam int unsigned DOWN_CYCLES = 4 * 6 + 3 + 5;
  localparam int unsigned SETTLE_CYCLES = 12 + DOWN_CYCLES;
  localparam int SHORT_RESETS = 24;
  // a reset shorter than the crossing latency is seen by the other side only after its release,
  // and the handshake then crosses five times
  localparam int unsigned SHORT_SETTLE_CYCLES = 24 + DOWN_CYCLES;

  logic wr_clk;
  logic wr_rst_n;
  logic wr_valid;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic wr_up;
  logic rd_clk;
  logic rd_rst_n;
  logic rd_valid;
  logic rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic rd_up;

  stg_afifo #(
    .WIDTH      (WIDTH),
    .ADDR_W     (ADDR_W),
    .DOWN_CYCLES(DOWN_CYCLES)
  ) u_dut (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .wr_up   (wr_up),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .rd_up   (rd_up)
  );

  realtime wr_period;
  realtime rd_period;
  realtime settled_from;
  int write_percent;
  int read_percent;
  bit writing;
  bit draining;
  int unsigned next_tag;
  int unsigned last_tag;
  bit any_received;
  int received_count;
  int full_seen;
  int empty_seen;
  int resets;
  bit must_arrive[int unsigned];
  bit received[int unsigned];

  // tag in the upper half, its complement below, so a torn or stale word shows
  function automatic logic [WIDTH-1:0] word_of(int unsigned tag);
    return {tag[15:0], ~tag[15:0]};
  endfunction

  function automatic bit settled();
    return wr_rst_n && rd_rst_n && ($realtime >= settled_from);
  endfunction

  // clocks with unrelated periods and phases
  initial begin
    wr_period = 1.0ns * $urandom_range(12000, 2000) / 1000.0;
    rd_period = 1.0ns * $urandom_range(12000, 2000) / 1000.0;
    wr_clk = 1'b0;
    rd_clk = 1'b0;
    fork
      forever #(wr_period / 2) wr_clk = ~wr_clk;
      begin
        #(1.0ns * $urandom_range(5000) / 1000.0);
        forever #(rd_period / 2) rd_clk = ~rd_clk;
      end
    join_none
  end

  // write side, a writer that is reset with its own side
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      // a side offers transfers only while up, and is up once both resets have settled
      if ((wr_ready && !wr_up) || (settled() && !wr_up)) begin
        errors++;
        $error("afifo %0d: write side up %0b with ready %0b", ADDR_W, wr_up, wr_ready);
      end
      if (wr_valid && wr_ready) begin
        must_arrive[next_tag] = settled();
        next_tag++;
      end else if (wr_valid && settled()) begin
        full_seen++;
      end
      if (!wr_valid || wr_ready) begin
        wr_valid <= writing && ($urandom_range(99) < write_percent);
        wr_data <= word_of(next_tag);
      end
    end
  end

  // no port offers a transfer while its own side is in reset
  if (RESET_ALONE) begin : g_ready_in_reset
    always @(posedge wr_clk) begin
      if (!wr_rst_n && wr_ready) begin
        errors++;
        $error("afifo %0d: wr_ready high while the write side is in reset", ADDR_W);
      end
    end
  end

  // read side
  always @(posedge rd_clk) begin
    if ((rd_valid && !rd_up) || (settled() && !rd_up)) begin
      errors++;
      $error("afifo %0d: read side up %0b with valid %0b", ADDR_W, rd_up, rd_valid);
    end
    if (rd_valid && rd_ready) begin
      int unsigned tag;
      tag = 32'(rd_data[WIDTH-1:16]);
      if (!rd_rst_n) begin
        errors++;
        $error("afifo %0d: read while the read side is in reset", ADDR_W);
      end
      if (rd_data !== word_of(tag)) begin
        errors++;
        $error("afifo %0d: corrupt word %h", ADDR_W, rd_data);
      end else if (!must_arrive.exists(tag)) begin
        errors++;
        $error("afifo %0d: item %0d was never written", ADDR_W, tag);
      end else if (any_received && tag <= last_tag) begin
        errors++;
        $error("afifo %0d: item %0d after item %0d, repeated or out of order", ADDR_W, tag,
               last_tag);
      end
      received[tag] = 1'b1;
      last_tag = tag;
      any_received = 1'b1;
      received_count++;
    end else if (settled() && !rd_valid) begin
      empty_seen++;
    end
    rd_ready <= draining || ($urandom_range(99) < read_percent);
  end

  // Items still in the fifo when a reset is asserted may be lost.
  task automatic reset_pending();
    foreach (must_arrive[tag]) begin
      if (!received.exists(tag)) begin
        must_arrive[tag] = 1'b0;
      end
    end
  endtask

  task automatic pulse_reset(bit write_side, bit read_side);
    realtime slow;
    slow = (wr_period > rd_period) ? wr_period : rd_period;
    #(slow * $urandom_range(100) / 10.0);

    // each side enters reset just after an edge of its own clock, so no edge samples it changing
    if (write_side) begin
      @(posedge wr_clk);
      #1ps;
      reset_pending();
      wr_rst_n = 1'b0;
    end
    if (read_side) begin
      @(posedge rd_clk);
      #1ps;
      reset_pending();
      rd_rst_n = 1'b0;
    end
    resets++;
    #(slow * $urandom_range(10, 3));
    // releases come from reset synchronizers, just after an edge of their own clock
    if (write_side) begin
      @(posedge wr_clk);
      #1ps wr_rst_n = 1'b1;
    end
    if (read_side) begin
      @(posedge rd_clk);
      #1ps rd_rst_n = 1'b1;
    end
    settled_from = $realtime + SETTLE_CYCLES * slow;
  endtask

  // One side alone enters reset anywhere in a cycle of its own clock, and so anywhere against the
  // other clock, and leaves it after one to three of its own edges.
  task automatic short_reset(bit write_side);
    realtime period;
    period = write_side ? wr_period : rd_period;
    if (write_side) begin
      @(posedge wr_clk);
    end else begin
      @(posedge rd_clk);
    end
    #(period * $urandom_range(999) / 1000.0);
    reset_pending();
    if (write_side) begin
      wr_rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge wr_clk);
      #1ps wr_rst_n = 1'b1;
    end else begin
      rd_rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge rd_clk);
      #1ps rd_rst_n = 1'b1;
    end
    resets++;
    settled_from = $realtime + SHORT_SETTLE_CYCLES * ((wr_period > rd_period) ? wr_period : rd_period);
  endtask

  initial begin
    realtime slow;
    done = 1'b0;
    errors = 0;
    next_tag = 0;
    last_tag = 0;
    any_received = 1'b0;
    received_count = 0;
    full_seen = 0;
    empty_seen = 0;
    resets = 0;
    writing = 1'b0;
    draining = 1'b0;
    write_percent = 50;
    read_percent = 50;
    wr_valid = 1'b0;
    wr_data = '0;
    rd_ready = 1'b0;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    settled_from = 0;
    #1ps;
    slow = (wr_period > rd_period) ? wr_period : rd_period;
    #(slow * 4);
    @(posedge wr_clk);
    #1ps wr_rst_n = 1'b1;
    @(posedge rd_clk);
    #1ps rd_rst_n = 1'b1;
    settled_from = $realtime + SETTLE_CYCLES * slow;
    writing = 1'b1;

    // rate phases, with resets between some of them
    for (int phase = 0; phase < 12; phase++) begin
      write_percent = $urandom_range(100, 10);
      read_percent = $urandom_range(100, 10);
      while (next_tag < (phase + 1) * ITEMS / 12) begin
        @(posedge wr_clk);
      end
      case (phase)
        3: pulse_reset(1'b1, !RESET_ALONE);
        5: pulse_reset(!RESET_ALONE, 1'b1);
        7: pulse_reset(1'b1, !RESET_ALONE);
        9: pulse_reset(!RESET_ALONE, 1'b1);
        default: ;
      endcase
      if (RESET_ALONE && phase == 10) begin
        for (int i = 0; i < SHORT_RESETS; i++) begin
          short_reset(i[0]);
          #((wr_period + rd_period) * $urandom_range(20));
        end
      end
    end

    // drain
    writing = 1'b0;
    draining = 1'b1;
    #(slow * 200);
    foreach (must_arrive[tag]) begin
      if (must_arrive[tag] && !received.exists(tag)) begin
        errors++;
        $error("afifo %0d: item %0d lost", ADDR_W, tag);
      end
    end
    if (received_count < int'(ITEMS / 2) || full_seen == 0 || empty_seen == 0 || resets != 4 + (RESET_ALONE ? SHORT_RESETS : 0)) begin
      errors++;
      $error("afifo %0d: thin run, %0d received, %0d full, %0d empty, %0d resets", ADDR_W,
             received_count, full_seen, empty_seen, resets);
    end
    $display("afifo %0d: write period %0.3f ns, read period %0.3f ns, %0d items received", ADDR_W,
             wr_period, rd_period, received_count);
    done = 1'b1;
  end

endmodule
