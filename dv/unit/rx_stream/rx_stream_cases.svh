// directed and random cases of the stream unit

int next_fresh = 0;
int clear_count_base = 0;
int touched[int];

// streams not used before, each once
function automatic int fresh_stream();
  int stream;
  stream = next_fresh;
  next_fresh = (next_fresh + 1) % S;
  touched[stream] = 1;
  return stream;
endfunction

task automatic wait_until_edge(longint at_edge);
  while (next_edge() < at_edge) @(negedge clk);
endtask

task automatic check_touched(string label);
  foreach (touched[stream]) check_row(stream, label);
endtask

task automatic read_expect(logic [21:0] addr, logic [31:0] expected, string label);
  logic [31:0] value;
  read_reg(addr, value);
  check(value == expected, $sformatf("%s: %06h read %08h, expected %08h", label, addr, value,
                                     expected));
endtask

task automatic check_status_clean(string label);
  read_expect(WIN_RX_BASE + R_STATUS, 0, {label, ": R_STATUS"});
  read_expect(WIN_RX_BASE + R_OVERFLOWS, 0, {label, ": R_OVERFLOWS"});
endtask

task automatic register_cases();
  logic [21:0] base;
  base = WIN_RX_STRM_BASE;

  // reset values and zeros before any snapshot
  read_expect(WIN_RX_BASE + R_STATUS, 0, "R_STATUS after reset");
  read_expect(WIN_RX_BASE + R_CLEAR_COUNT, 0, "R_CLEAR_COUNT after reset");
  read_expect(WIN_RX_BASE + R_OVERFLOWS, 0, "R_OVERFLOWS after reset");
  read_expect(WIN_RX_BASE + R_CLEAR, 0, "R_CLEAR reads zero");
  check_row(0, "row 0 after reset");
  check_row(S - 1, "last row after reset");
  write_reg(WIN_RX_BASE + R_STATUS, 32'hFFFF_FFFF);
  read_expect(WIN_RX_BASE + R_STATUS, 0, "R_STATUS after a write of ones");

  // refused accesses
  expect_error(1, base + RS_FRAMES, "write to a figure");
  expect_error(1, base + 22'((S - 1) * RX_STRM_STRIDE + RS_JITTER), "write to a figure");
  expect_error(1, base + 22'(3 * RX_STRM_STRIDE + 'h7C), "write to an unlisted offset");
  foreach (RX_FIG_OFFSET[f]) begin
    if (RX_FIG_WIDE[f]) expect_error(1, base + 22'(RX_FIG_OFFSET[f] + 4), "write to a high word");
  end
  for (int offset = 'h58; offset < 'h80; offset += 4)
    expect_error(0, base + 22'(5 * RX_STRM_STRIDE + offset), "unlisted figure offset");
  if (S * RX_STRM_STRIDE < WIN_RX_STRM_SIZE) begin
    expect_error(0, base + 22'(S * RX_STRM_STRIDE), "stream past the build");
    expect_error(0, base + 22'(4095 * RX_STRM_STRIDE + RS_BYTES + 4), "stream past the build");
    expect_error(1, base + 22'(S * RX_STRM_STRIDE), "stream past the build");
  end
  expect_error(1, WIN_RX_BASE + R_CLEAR_COUNT, "write to R_CLEAR_COUNT");
  expect_error(1, WIN_RX_BASE + R_OVERFLOWS, "write to R_OVERFLOWS");
  expect_error(0, WIN_RX_BASE + 'h810, "unlisted shared offset");
  expect_error(1, WIN_RX_BASE + 'h810, "unlisted shared offset");
  expect_error(0, WIN_RX_BASE + 'hFFC, "unlisted shared offset");
  for (int port = P; port < 8; port++)
    expect_error(0, WIN_RX_BASE + 22'(port * RX_PORT_STRIDE + R_CTRL),
                 "port past the build");
  read_expect(WIN_RX_BASE + R_CLEAR_COUNT, 0, "R_CLEAR_COUNT after refused writes");
endtask

// sequence and latency rules on one port, each case on a stream of its own
task automatic sequence_cases();
  int stream;
  logic [31:0] list[$];

  list = '{100, 101, 105, 103, 103, 50, 99, 100};
  stream = fresh_stream();
  foreach (list[i]) put(0, make_record(stream, list[i], 64 + i, i % 3 == 0));
  list.delete();
  stream = fresh_stream();
  for (int s = 0; s < 70; s++) list.push_back(s);
  list.push_back(6);
  list.push_back(5);
  foreach (list[i]) put(P > 1 ? 1 : 0, make_record(stream, list[i]));
  list = '{0, 64, 1, 0, 2, 63, 65, 1};
  stream = fresh_stream();
  foreach (list[i]) put(0, make_record(stream, list[i], 9000));
  list = '{10, 9, 12, 11, 8};
  stream = fresh_stream();
  foreach (list[i]) put(0, make_record(stream, list[i]));
  list = '{32'hFFFF_FFFE, 32'hFFFF_FFFF, 0, 2, 1, 32'h8000_0003, 32'h8000_0002, 32'hFFFF_FFFF,
           32'hFFFF_FFFE, 32'h7FFF_FFFF};
  stream = fresh_stream();
  foreach (list[i]) put(0, make_record(stream, list[i], 16383));

  // windows moved by more than 64 in one step, then holes at both ends
  list = '{1000, 1200, 1137, 1136, 1199, 1201, 1203, 1202};
  stream = fresh_stream();
  foreach (list[i]) put(0, make_record(stream, list[i]));

  // latency: invalid values ignored, minimum and maximum, jitter, sum past 2^32
  stream = fresh_stream();
  put(0, make_record(stream, 1, 100, 1, 0, 32'h1234_5678));
  put(0, make_record(stream, 2, 200, 0, 0, 32'hFFFF_FFFF));
  stream = fresh_stream();
  put(0, make_record(stream, 1, 64, 0, 0, 7));
  put(0, make_record(stream, 2, 64, 0, 1, 100));
  put(0, make_record(stream, 3, 64, 0, 1, 200));
  put(0, make_record(stream, 4, 64, 1, 0, 5));
  put(0, make_record(stream, 5, 64, 0, 1, 150));
  put(0, make_record(stream, 6, 64, 0, 1, 0));
  stream = fresh_stream();
  for (int i = 0; i < 40; i++) put(0, make_record(stream, i, 64, 0, 1, i % 2 ? 32'hFFFF_FFFF : 0));
  stream = fresh_stream();
  put(0, make_record(stream, 5, 64, 0, 1, 32'hFFFF_FFFF));
  put(0, make_record(stream, 5, 64, 0, 1, 32'hFFFF_FFFF));
  put(0, make_record(stream, 4, 64, 0, 1, 32'hFFFF_FFFE));
  settle();
  check_touched("sequence and latency cases");
endtask

// records of one stream from every port in one word, and in neighbouring words
task automatic forwarding_cases();
  longint base;
  int stream, other;
  int order[4];
  stream = fresh_stream();
  other = fresh_stream();
  drain();
  base = next_edge() + 20;
  for (int round = 0; round < 12; round++) begin
    for (int p = 0; p < P; p++) order[p] = p;
    if (round % 3 == 1) order.shuffle();
    for (int p = 0; p < P; p++) begin
      stg_rx_rec_t r;
      r = make_record(stream, 32'(round * P + order[p]), 64 + p, p == 2, round % 2,
                      32'(1000 * p + round));
      if (round == 7 && p == P - 1) r.stream = STREAM_W'(other);
      put_at(p, base + 9 * round, r);
    end
  end

  // a later number ending one word before an earlier one from a lower port
  stream = fresh_stream();
  base = base + 9 * 14;
  for (int i = 0; i < 8; i++) begin
    put_at(P - 1, base + 20 * i, make_record(stream, 32'(2 * i), 64, 0, 1, 32'(i)));
    put_at(0, base + 20 * i + (P > 1 ? 1 : 9),
           make_record(stream, 32'(2 * i + 1), 64, 0, 1, 32'(100 - i)));
  end
  settle();
  check_touched("forwarding");
endtask

// four ports on one bank at the shortest spacing, with reads of copied and uncopied rows
task automatic worst_case_rate(int records_per_port);
  longint start;
  int snapshots;
  traffic = '{gap_min: 9, gap_max: 9, hot: 48, parity: 0, spread: 0, same_stream: 0,
              same_stream_number: 0, valid_percent: 80};
  seq_mode = 1;
  for (int stream = 0; stream < 48 && stream < S; stream += 2) touched[stream] = 1;
  start = records_sent;
  traffic_on = 1;
  snapshots = 0;
  while (records_sent - start < longint'(records_per_port) * P) begin
    idle($urandom_range(200, 1500));
    snapshot();
    snapshots++;
    for (int i = 0; i < 3; i++) check_row(2 * $urandom_range(0, 23) % S, "row under full rate");
    check_row(S - 2, "uncopied row under full rate");
  end
  traffic_on = 0;
  settle();
  check_touched("worst-case rate");
  check_status_clean("worst-case rate");
  traffic = '{gap_min: 9, gap_max: 30, hot: 8, parity: -1, spread: 1, same_stream: 0,
              same_stream_number: 0, valid_percent: 75};
endtask

// the same stream from every port in one word at the shortest spacing
task automatic same_stream_rate(int rounds);
  traffic.same_stream = 1;
  traffic.same_stream_number = fresh_stream();
  traffic.gap_min = 9;
  traffic.gap_max = 9;
  seq_mode = 1;
  traffic_on = 1;
  idle(9 * rounds);
  traffic_on = 0;
  traffic.same_stream = 0;
  traffic.gap_max = 30;
  settle();
  check_touched("one stream from every port");
endtask

// records around a snapshot or clear write: every end word from 75 before to 12 after
task automatic cut_cases(bit use_clear);
  int streams_of[int];
  longint write_edge;
  for (int phase = 0; phase < 9; phase++) begin
    streams_of.delete();
    drain();
    write_edge = next_edge() + 400;
    for (int k = 0; k < 10; k++) begin
      int stream;
      stream = fresh_stream();
      streams_of[k] = stream;
      put_at(0, write_edge - 300 + 9 * k, make_record(stream, 1000, 64, 0, 1, 50));
    end
    for (int k = 0; k < 10; k++) begin
      int offset;
      offset = -75 + phase + 9 * k;
      for (int p = 0; p < P; p++)
        put_at(p, write_edge + offset + REC_LATENCY,
               make_record(streams_of[k], 32'(1002 + (p + k) % P), 64 + p, 0, 1, 32'(60 + p)));
    end
    wait_until_edge(write_edge - 1);
    if (use_clear) clear_all();
    else snapshot();
    check((use_clear ? model.clear_word : model.snapshot_word) == write_edge,
          "testbench: write missed its edge");
    drain();
    if (use_clear) begin
      foreach (streams_of[k]) put(k % P, make_record(streams_of[k], 1010, 100, 1, 1, 70));
      drain();
    end
    foreach (streams_of[k]) check_row(streams_of[k], use_clear ? "clear cut" : "snapshot cut");
    snapshot();
    foreach (streams_of[k]) check_row(streams_of[k], use_clear ? "after clear cut" :
                                      "after snapshot cut");
  end
endtask

// a clear restarts every stream: its next record is its first
task automatic first_after_clear();
  int stream;
  stream = fresh_stream();
  for (int i = 0; i < 5; i++) put(0, make_record(stream, 32'(1000 + i), 64, 0, 1, 10));
  settle();
  check_row(stream, "before clear");
  clear_all();
  read_expect(WIN_RX_BASE + R_CLEAR_COUNT, 1 + clear_count_base, "R_CLEAR_COUNT");
  check_row(stream, "zeros after clear");
  put(0, make_record(stream, 500, 64, 0, 1, 30));
  put(0, make_record(stream, 499, 64, 0, 1, 20));
  put(0, make_record(stream, 503, 64, 0, 1, 20));
  drain();
  check_row(stream, "zeros after clear until a snapshot");
  snapshot();
  check_row(stream, "first record after clear");
  foreach (touched[s]) check_row(s, "other rows after clear");
endtask

// low word then high word: the high word is held until a low-word read of another counter
task automatic hold_cases();
  int stream, other;
  logic [21:0] sum_low;
  logic [31:0] value;
  stream = fresh_stream();
  other = fresh_stream();
  sum_low = figure_addr(stream, RX_FIG_LAT_SUM);
  put(0, make_record(stream, 1, 64, 0, 1, 32'hFFFF_FFF0));
  put(0, make_record(other, 1, 64, 0, 1, 32'hFFFF_FFF0));
  settle();
  read_expect(sum_low, 32'hFFFF_FFF0, "hold: low");

  put(0, make_record(stream, 2, 64, 0, 1, 32'hFFFF_FFF0));
  put(0, make_record(stream, 3, 64, 0, 1, 32'hFFFF_FFF0));
  settle();
  read_expect(sum_low + 4, 0, "hold: high word held across a snapshot");
  read_expect(sum_low + 4, 0, "hold: high word read twice");
  read_expect(sum_low, 32'hFFFF_FFD0, "hold: new low");
  read_expect(sum_low + 4, 2, "hold: new high");

  read_reg(figure_addr(stream, RX_FIG_LAT_COUNT), value);
  put(0, make_record(stream, 4, 64, 0, 1, 32'hFFFF_FFF0));
  put(0, make_record(stream, 5, 64, 0, 1, 32'hFFFF_FFF0));
  settle();
  read_expect(sum_low + 4, 4, "hold: high word after another counter's low word");

  read_expect(sum_low, 32'hFFFF_FFB0, "hold: low");
  read_reg(figure_addr(other, RX_FIG_LAT_SUM), value);
  put(0, make_record(stream, 6, 64, 0, 1, 32'hFFFF_FFF0));
  settle();
  read_expect(sum_low + 4, 5, "hold: high word after another stream's low word");

  read_expect(sum_low, 32'hFFFF_FFA0, "hold: low");
  read_reg(WIN_RX_BASE + R_GOOD_FRAMES, value);
  put(0, make_record(stream, 7, 64, 0, 1, 32'hFFFF_FFF0));
  settle();
  read_expect(sum_low + 4, 6, "hold: high word after a port counter's low word");

  // a clear between the two reads leaves the held word
  read_expect(sum_low, 32'hFFFF_FF90, "hold: low");
  clear_all();
  clear_count_base++;
  read_expect(sum_low + 4, 6, "hold: high word held across a clear");
  read_expect(sum_low, 0, "hold: low after clear");
  read_expect(sum_low + 4, 0, "hold: high after clear");
endtask

// a core reset in mid-traffic, with a record and an access in the first cycle after it
task automatic reset_case();
  bit answered, error;
  logic [31:0] rdata;
  int wait_cycles;
  int stream;
  traffic_on = 1;
  seq_mode = 1;
  idle($urandom_range(300, 900));
  snapshot();
  idle($urandom_range(0, 40));
  rst_n = 1'b0;
  traffic_on = 0;
  model.reset(next_edge());
  for (int p = 0; p < P; p++) forced[p].delete();
  clear_count_base = 0;
  idle(4);

  // release, and present an access and a record at the first edge after it
  stream = fresh_stream();
  @(posedge clk);
  #1;
  rst_n = 1'b1;
  reset_release_edge = next_edge();
  reg_req.valid = 1'b1;
  reg_req.write = 1'b0;
  reg_req.addr = figure_addr(stream, RX_FIG_FRAMES);
  reg_req.wdata = 0;
  put_at(0, next_edge(), make_record(stream, 77, 64, 0, 1, 5));
  @(posedge clk);
  #1;
  check(last_send[0] == reset_release_edge, "testbench: record missed the first edge");
  reg_req = '0;
  wait_cycles = 1;
  while (!reg_rsp.valid && wait_cycles <= RESPONSE_LIMIT) begin
    @(negedge clk);
    wait_cycles++;
  end
  check(reg_rsp.valid && !reg_rsp.error && reg_rsp.rdata == 0,
        $sformatf("access in the first cycle after reset: valid %0d error %0d data %08h",
                  reg_rsp.valid, reg_rsp.error, reg_rsp.rdata));
  read_expect(WIN_RX_BASE + R_CLEAR_COUNT, 0, "R_CLEAR_COUNT after reset");
  foreach (touched[s]) check_row(s, "rows after reset");
  settle();
  check_row(stream, "record in the first cycle after reset");
  traffic_on = 1;
  idle(2000);
  traffic_on = 0;
  settle();
  check_touched("traffic after reset");
endtask

// random traffic with snapshots, clears and reads at random times
task automatic random_traffic(int rounds);
  seq_mode = 1;
  traffic = '{gap_min: 9, gap_max: 9 + $urandom_range(0, 20), hot: 4 + $urandom_range(0, 28),
              parity: -1, spread: 1, same_stream: 0, same_stream_number: 0,
              valid_percent: $urandom_range(0, 100)};
  for (int stream = 0; stream < traffic.hot; stream++) touched[stream] = 1;
  traffic_on = 1;
  for (int round = 0; round < rounds; round++) begin
    int stream;
    idle($urandom_range(1, 400));
    case ($urandom_range(0, 9))
      0: begin
        clear_all();
        clear_count_base++;
        idle(RX_CUT_BAND + 10);
      end
      1, 2, 3: snapshot();
      default: begin
        stream = $urandom_range(0, 1) ? $urandom_range(0, traffic.hot - 1) : $urandom_range(0, S - 1);
        check_row(stream, "random traffic");
      end
    endcase
  end
  traffic_on = 0;
  settle();
  check_touched("random traffic end");
  for (int i = 0; i < 16; i++) check_row($urandom_range(0, S - 1), "random row");
  read_expect(WIN_RX_BASE + R_CLEAR_COUNT, 32'(clear_count_base & 16'hFFFF), "R_CLEAR_COUNT");
  check_status_clean("random traffic");
endtask

task automatic run_cases();
  register_cases();
  $display("register cases done, %0d errors", errors);
  sequence_cases();
  $display("sequence cases done, %0d errors", errors);
  forwarding_cases();
  $display("forwarding cases done, %0d errors", errors);
  hold_cases();
  $display("hold cases done, %0d errors", errors);
  first_after_clear();
  clear_count_base++;
  $display("clear cases done, %0d errors", errors);
  cut_cases(0);
  cut_cases(1);
  clear_count_base += 9;
  $display("cut cases done, %0d errors", errors);
  same_stream_rate(300);
  worst_case_rate(2500);
  $display("rate cases done, %0d errors", errors);
  random_traffic(60);
  $display("random traffic done, %0d errors", errors);
  reset_case();
  $display("reset case done, %0d errors", errors);
  check_status_clean("end");
endtask
