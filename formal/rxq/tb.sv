module tb;

  import stg_pkg::*;
  import stg_rx_pkg::*;

  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned PORTS = 4;
  localparam int unsigned SPACING = 9;
  localparam logic [SEQ_W-1:0] MARK_FIRST = '1;
  localparam logic [SEQ_W-1:0] MARK_SECOND = {{(SEQ_W - 1){1'b1}}, 1'b0};

  logic                    clk;
  logic                    rst_n;
  logic        [PORTS-1:0] rec_valid;
  stg_rx_rec_t [PORTS-1:0] rec;
  logic                    host_read;
  logic        [2:0]       host_stream;
  logic        [3:0]       host_word;

  int                      gap           [PORTS];
  int                      followed      [2];
  int                      ordered_pairs;
  int                      records;
  int                      reads;
  int                      full_windows;

  fv_rxq u_harness (
    .clk(clk),
    .rst_n(rst_n),
    .rec_valid(rec_valid),
    .rec(rec),
    .host_read(host_read),
    .host_stream(host_stream),
    .host_word(host_word)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // tallies
  always @(posedge clk) begin
    if (rst_n) begin
      for (int follow = 0; follow < 2; follow++) begin
        if (u_harness.issued[follow]) begin
          followed[follow] <= followed[follow] + 1;
        end
      end
      if (u_harness.issued[1] && u_harness.bank_of[0] == u_harness.bank_of[1]) begin
        ordered_pairs <= ordered_pairs + 1;
      end
      if (|u_harness.u_dut.read_taken) begin
        reads <= reads + 1;
      end
      if (&u_harness.recent[0] && u_harness.u_dut.queue_push[0][0]) begin
        full_windows <= full_windows + 1;
      end
    end
  end

  function automatic stg_rx_rec_t random_rec(logic [2:0] stream);
    stg_rx_rec_t value;
    value.stream = STREAM_W'(stream);
    value.seq = $urandom();
    if (value.seq == MARK_FIRST || value.seq == MARK_SECOND) begin
      value.seq = '0;
    end
    value.len = RX_LEN_W'($urandom());
    value.late = 1'($urandom());
    value.lat_valid = 1'($urandom());
    value.latency = $urandom();
    return value;
  endfunction

  initial begin
    int   load;
    int   parity;
    logic arm_first;
    logic arm_second;
    int   first_port;

    rst_n = 1'b0;
    rec_valid = '0;
    rec = '0;
    host_read = 1'b0;
    host_stream = '0;
    host_word = '0;
    followed = '{0, 0};
    ordered_pairs = 0;
    records = 0;
    reads = 0;
    full_windows = 0;
    for (int port = 0; port < PORTS; port++) begin
      gap[port] = SPACING;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // phases of full rate on one bank, full rate on both and light random load
      load = (cycle / 2000) % 3;
      parity = $urandom_range(1);

      rec_valid = '0;
      for (int port = 0; port < PORTS; port++) begin
        gap[port]++;
        if (gap[port] >= SPACING && (load != 2 || $urandom_range(7) == 0)) begin
          rec_valid[port] = 1'b1;
          rec[port] = random_rec(3'($urandom_range(7)));
          if (load == 0) begin
            rec[port].stream[0] = 1'(parity);
          end
          gap[port] = 0;
          records++;
        end
      end

      // followed records, the first only while both are idle
      arm_first = 1'b0;
      arm_second = 1'b0;
      first_port = PORTS;
      if (!u_harness.waiting[0] && !u_harness.waiting[1] && $urandom_range(3) == 0) begin
        for (int port = 0; port < PORTS; port++) begin
          if (rec_valid[port] && !arm_first) begin
            rec[port].seq = MARK_FIRST;
            arm_first = 1'b1;
            first_port = port;
          end
        end
      end
      if (!u_harness.waiting[1] && (u_harness.waiting[0] || arm_first)) begin
        for (int port = PORTS - 1; port >= 0; port--) begin
          if (rec_valid[port] && (!arm_first || port > first_port) && !arm_second
              && rec[port].seq != MARK_FIRST && $urandom_range(1) == 0) begin
            rec[port].seq = MARK_SECOND;
            arm_second = 1'b1;
          end
        end
      end

      // host reads, one in flight
      host_read = 1'b0;
      if (!u_harness.host_busy && !u_harness.u_dut.read_pending && $urandom_range(5) == 0) begin
        host_read = 1'b1;
        host_stream = 3'($urandom_range(7));
        host_word = 4'($urandom_range(10));
      end
    end

    @(negedge clk);
    rec_valid = '0;
    host_read = 1'b0;
    repeat (40) @(negedge clk);

    if (followed[0] < 500 || followed[1] < 200 || ordered_pairs < 100 || reads < 500
        || full_windows < 100) begin
      $error("too few cases: %0d and %0d followed, %0d pairs on one bank, %0d reads, %0d windows",
             followed[0], followed[1], ordered_pairs, reads, full_windows);
    end
    $display("%0d records, %0d and %0d followed, %0d pairs on one bank, %0d reads, %0d full windows",
             records, followed[0], followed[1], ordered_pairs, reads, full_windows);
    $display("TEST PASSED");
    $finish;
  end

endmodule
