// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module tb;

  import stg_pkg::*;
  import stg_dv_pkg::*;
  import stg_capture_pkg::*;
  import stg_replay_ref_pkg::*;
  import stg_axi_mem_pkg::*;

  localparam int PORTS = 3;
  localparam int IDS = 4;
  localparam longint HALF_PS = 1280;
  localparam longint WATCHDOG_CYCLES = 400_000;

  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;

  always #(HALF_PS) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic         arvalid = 0;
  logic         arready;
  logic [47:0]  araddr = '0;
  logic [1:0]   arid = '0;
  logic [7:0]   arlen = '0;
  logic [2:0]   arsize = 3'd6;
  logic [1:0]   arburst = 2'd1;
  logic         rvalid;
  logic         rready_drive = 1;
  logic         rready;
  logic [511:0] rdata;
  logic [1:0]   rid;
  logic [1:0]   rresp;
  logic         rlast;

  assign rready = rready_drive && rst_n;

  stg_axi_mem #(
    .ADDR_W(48),
    .ID_W  (2),
    .PORTS (PORTS)
  ) mem (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(arvalid),
    .m_axi_arready(arready),
    .m_axi_araddr (araddr),
    .m_axi_arid   (arid),
    .m_axi_arlen  (arlen),
    .m_axi_arsize (arsize),
    .m_axi_arburst(arburst),
    .m_axi_arcache(4'h2),
    .m_axi_arprot (3'h0),
    .m_axi_arqos  (4'h0),
    .m_axi_rvalid (rvalid),
    .m_axi_rready (rready),
    .m_axi_rdata  (rdata),
    .m_axi_rid    (rid),
    .m_axi_rresp  (rresp),
    .m_axi_rlast  (rlast)
  );

  // drive 1 ps after the edge, sample in the step before it
  clocking cb @(posedge clk);
    default input #1step output #1ps;
    inout arvalid, rready_drive;
    output araddr, arid, arlen, arsize, arburst;
    input arready, rvalid, rready, rdata, rid, rresp, rlast, cycle;
  endclocking

  typedef struct {
    int              id;
    longint unsigned addr;
    int              beats;
    longint          accepted;
    longint          order;
  } request_t;

  typedef struct {
    int           id;
    logic [511:0] data;
    logic [1:0]   resp;
    bit           last;
    longint       at;
  } beat_t;

  int              errors;
  byte unsigned    shadow[longint unsigned];
  request_t        requests[$];
  beat_t           seen[$];
  longint          order_count;
  bit              collect = 1;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // beats as the master takes them
  always @(cb) begin
    if (collect && cb.rvalid && cb.rready) begin
      beat_t b;
      b.id = cb.rid;
      b.data = cb.rdata;
      b.resp = cb.rresp;
      b.last = cb.rlast;
      b.at = cb.cycle;
      seen.push_back(b);
    end
  end

  // the master's rready follows its reset, as the block's does
  longint ar_stalls;
  always @(cb) if (cb.arvalid === 1'b1 && !cb.arready) ar_stalls++;

  task automatic reset_pulse(int cycles);
    @(posedge clk);
    #1;
    rst_n = 0;
    cb.arvalid <= 0;
    repeat (cycles) @(cb);
    @(posedge clk);
    #1;
    rst_n = 1;
    repeat (2) @(cb);
  endtask

  function automatic void fill(longint unsigned addr, int count, int seed_value);
    byte unsigned data[$];
    logic [31:0] x;
    x = 32'(seed_value) | 32'h1;
    for (int i = 0; i < count; i++) begin
      x = xorshift32(x);
      data.push_back(8'(x));
      shadow[addr+longint'(i)] = 8'(x);
    end
    mem.write_bytes(addr, data);
  endfunction

  function automatic byte unsigned shadow_byte(longint unsigned addr);
    return shadow.exists(addr) ? shadow[addr] : 8'h00;
  endfunction

  // requests back to back, each held until taken
  task automatic request_batch(int ids[$], longint unsigned addrs[$], int lens[$]);
    request_t r;
    foreach (ids[i]) begin
      cb.arid <= 2'(ids[i]);
      cb.araddr <= 48'(addrs[i]);
      cb.arlen <= 8'(lens[i] - 1);
      cb.arvalid <= 1;
      do @(cb); while (!cb.arready);
      r.id = ids[i];
      r.addr = addrs[i];
      r.beats = lens[i];
      r.accepted = cb.cycle;
      r.order = order_count++;
      requests.push_back(r);
    end
    cb.arvalid <= 0;
  endtask

  task automatic request(int id, longint unsigned addr, int beats);
    int ids[$];
    longint unsigned addrs[$];
    int lens[$];
    ids.push_back(id);
    addrs.push_back(addr);
    lens.push_back(beats);
    request_batch(ids, addrs, lens);
  endtask

  task automatic wait_beats(int count, int limit = 20_000);
    int waited;
    waited = 0;
    while (seen.size() < count && waited < limit) begin
      @(cb);
      waited++;
    end
    if (seen.size() < count) fail($sformatf("%0d of %0d beats after %0d cycles", seen.size(), count, limit));
    repeat (4) @(cb);
  endtask

  // Every beat against the requests: data and last per id in request order, interleaving and
  // completion order counted on the side, and the response from the expected error ranges.
  function automatic void check_beats(longint unsigned err_first, longint unsigned err_last, logic [1:0] err_resp,
                                      output int interleaved, output int reordered);
    request_t per_id[IDS][$];
    int sent[IDS];
    int previous_id;
    bit open[IDS];
    longint unsigned beat_addr;
    logic [511:0] want;
    logic [1:0] want_resp;
    request_t r;
    interleaved = 0;
    reordered = 0;
    previous_id = -1;
    foreach (requests[i]) per_id[requests[i].id].push_back(requests[i]);
    foreach (sent[i]) sent[i] = 0;
    foreach (open[i]) open[i] = 0;
    foreach (seen[n]) begin
      beat_t b;
      b = seen[n];
      if (per_id[b.id].size() == 0) begin
        fail($sformatf("beat %0d of id %0d with no request outstanding", n, b.id));
        continue;
      end
      r = per_id[b.id][0];
      beat_addr = r.addr + longint'(sent[b.id]) * 64;
      for (int k = 0; k < 64; k++) want[8*k+:8] = shadow_byte(beat_addr + longint'(k));
      want_resp = (beat_addr >= err_first && beat_addr <= err_last) ? err_resp : 2'b00;
      if (b.data !== want) fail($sformatf("id %0d beat at %h: data differs", b.id, beat_addr));
      if (b.resp !== want_resp) begin
        fail($sformatf("id %0d beat at %h: resp %0d, expected %0d", b.id, beat_addr, b.resp, want_resp));
      end
      if (b.last !== (sent[b.id] + 1 == r.beats)) begin
        fail($sformatf("id %0d beat at %h: last %0b", b.id, beat_addr, b.last));
      end
      if (previous_id >= 0 && previous_id != b.id && open[previous_id]) interleaved++;
      previous_id = b.id;
      sent[b.id]++;
      open[b.id] = 1;
      if (sent[b.id] == r.beats) begin
        for (int i = 0; i < IDS; i++) begin
          if (i != b.id && per_id[i].size() != 0 && per_id[i][0].order < r.order) begin
            reordered++;
            break;
          end
        end
        void'(per_id[b.id].pop_front());
        sent[b.id] = 0;
        open[b.id] = 0;
      end
    end
    foreach (per_id[i]) if (per_id[i].size() != 0) begin
      fail($sformatf("id %0d: %0d bursts not answered", i, per_id[i].size()));
    end
  endfunction

  function automatic void start_case();
    requests.delete();
    seen.delete();
    order_count = 0;
    mem.clear_counters();
  endfunction

  // data, last and ids in order, no interleave, with exact fixed latency
  task automatic case_data_latency();
    int interleaved;
    int reordered;
    longint delta;
    start_case();
    mem.set_latency(20, 0);
    mem.set_stalls(0, 0);
    mem.set_interleave(0);
    fill(48'h1_0000, 4096, 11);
    fill(48'h1_1003, 70, 12);
    for (longint unsigned a = 48'h1_1000; a < 48'h1_1050; a++) begin
      if (mem.read_byte(a) != shadow_byte(a)) begin
        fail($sformatf("read_byte(%h) = %02x, expected %02x", a, mem.read_byte(a), shadow_byte(a)));
      end
    end
    for (int i = 0; i < 12; i++) begin
      int beats;
      longint unsigned addr;
      beats = 1 + i % 16;
      addr = 48'h1_0000 + longint'(i % 4) * 1024 + longint'(16 - beats) * 64;
      request(i % PORTS, addr, beats);
      wait_beats(seen.size() + beats);
      delta = seen[seen.size() - beats].at - requests[$].accepted;
      if (delta != 21) fail($sformatf("first beat %0d cycles after the request, expected 21", delta));
    end
    check_beats(1, 0, 0, interleaved, reordered);
    if (interleaved != 0 || reordered != 0) begin
      fail($sformatf("interleave off: %0d interleaved, %0d reordered", interleaved, reordered));
    end
    if (mem.bursts != 12 || mem.beats != seen.size()) begin
      fail($sformatf("counters: %0d bursts %0d beats", mem.bursts, mem.beats));
    end
    $display("case data_latency: %0d beats", seen.size());
  endtask

  // random latency within its range, and stalls on both channels
  task automatic case_random_stalls();
    int interleaved;
    int reordered;
    longint delta;
    longint low;
    longint high;
    longint r_gaps;
    longint stalls_before;
    start_case();
    mem.set_latency(8, 24);
    mem.set_stalls(40, 30);
    mem.set_interleave(0);
    stalls_before = ar_stalls;
    low = 1_000_000;
    high = 0;
    for (int i = 0; i < 40; i++) begin
      request(i % PORTS, 48'h1_0000 + longint'(i % 8) * 512, 1);
      wait_beats(seen.size() + 1);
      delta = seen[$].at - requests[$].accepted;
      if (delta < low) low = delta;
      if (delta > high) high = delta;
    end
    if (low < 9 || high > 33 + 200) fail($sformatf("latency %0d to %0d, expected from 9", low, high));
    if (high - low < 10) fail($sformatf("latency %0d to %0d shows no random part", low, high));
    if (ar_stalls - stalls_before < 10) begin
      fail($sformatf("arready low for %0d of 40 requests at 40 %%", ar_stalls - stalls_before));
    end

    // back-to-back bursts: gaps in rvalid while data is pending
    start_case();
    mem.set_latency(0, 0);
    begin
      int ids[$];
      longint unsigned addrs[$];
      int lens[$];
      for (int i = 0; i < 8; i++) begin
        ids.push_back(i % PORTS);
        addrs.push_back(48'h1_0000 + longint'(i % 4) * 1024);
        lens.push_back(16);
      end
      request_batch(ids, addrs, lens);
    end
    wait_beats(128);
    r_gaps = seen[$].at - seen[0].at + 1 - 128;
    if (r_gaps < 10) fail($sformatf("%0d rvalid gaps over 128 beats at 30 %%", r_gaps));
    check_beats(1, 0, 0, interleaved, reordered);
    mem.set_stalls(0, 0);
    $display("case random_stalls: latency %0d to %0d, %0d request waits, %0d beat gaps", low, high,
             ar_stalls - stalls_before, r_gaps);
  endtask

  // interleaved and out-of-order answers between ids, in order within one
  task automatic case_interleave();
    int interleaved;
    int reordered;
    start_case();
    mem.set_latency(4, 60);
    mem.set_interleave(1);
    begin
      int ids[$];
      longint unsigned addrs[$];
      int lens[$];
      for (int i = 0; i < 24; i++) begin
        ids.push_back(i % PORTS);
        addrs.push_back(48'h1_0000 + longint'(i % 4) * 1024);
        lens.push_back(16);
      end
      request_batch(ids, addrs, lens);
    end
    wait_beats(24 * 16);
    check_beats(1, 0, 0, interleaved, reordered);
    if (interleaved == 0) fail("no beat interleaved");
    if (reordered == 0) fail("no burst completed out of order");
    if (interleaved != mem.interleaved_beats || reordered != mem.reordered_bursts) begin
      fail($sformatf("model counts %0d interleaved %0d reordered, testbench %0d and %0d", mem.interleaved_beats,
                     mem.reordered_bursts, interleaved, reordered));
    end
    mem.set_interleave(0);
    $display("case interleave: %0d interleaved beats, %0d reordered bursts", interleaved, reordered);
  endtask

  // slverr and decerr at chosen beats, okay elsewhere and after clearing
  task automatic case_errors();
    int interleaved;
    int reordered;
    start_case();
    mem.set_latency(2, 0);
    mem.add_error(48'h1_0080, 48'h1_00FF, 2'b10);
    for (int i = 0; i < 3; i++) request(i, 48'h1_0000 + longint'(i) * 1024, 8);
    wait_beats(24);
    check_beats(48'h1_0080, 48'h1_00FF, 2'b10, interleaved, reordered);
    if (mem.error_beats != 2) fail($sformatf("%0d error beats, expected 2", mem.error_beats));

    start_case();
    mem.clear_errors();
    mem.add_error(48'h1_0440, 48'h1_0440, 2'b11);
    request(0, 48'h1_0400, 4);
    wait_beats(4);
    check_beats(48'h1_0440, 48'h1_0440, 2'b11, interleaved, reordered);

    start_case();
    mem.clear_errors();
    request(1, 48'h1_0400, 4);
    wait_beats(4);
    check_beats(1, 0, 0, interleaved, reordered);
    $display("case errors: done");
  endtask

  // one beat a cycle at 1 us latency with many bursts outstanding
  task automatic case_bandwidth();
    int interleaved;
    int reordered;
    longint first;
    longint span;
    start_case();
    mem.set_latency(391, 40);
    mem.set_interleave(1);
    fill(48'h4_0000, 32 * 1024, 5);
    begin
      int ids[$];
      longint unsigned addrs[$];
      int lens[$];
      for (int i = 0; i < 128; i++) begin
        ids.push_back(i % PORTS);
        addrs.push_back(48'h4_0000 + longint'(i % 32) * 1024);
        lens.push_back(16);
      end
      request_batch(ids, addrs, lens);
    end
    wait_beats(128 * 16, 40_000);
    first = seen[0].at;
    span = seen[$].at - first + 1;
    check_beats(1, 0, 0, interleaved, reordered);
    if (span > 2048 + 2048 / 20 + 40) fail($sformatf("2048 beats took %0d cycles", span));
    if (mem.max_outstanding < 24) fail($sformatf("at most %0d bursts outstanding", mem.max_outstanding));
    mem.set_interleave(0);
    $display("case bandwidth: 2048 beats in %0d cycles, %0d bursts outstanding at most", span, mem.max_outstanding);
  endtask

  // a core reset drops the bursts in flight
  task automatic case_reset();
    int interleaved;
    int reordered;
    int prior;
    start_case();
    mem.set_latency(50, 0);
    for (int i = 0; i < 4; i++) request(i % PORTS, 48'h1_0000 + longint'(i) * 1024, 16);
    prior = seen.size();
    reset_pulse(5);
    repeat (100) @(cb);
    if (seen.size() != prior) fail($sformatf("%0d beats after the reset", seen.size() - prior));
    if (mem.pending_bursts() != 0) fail($sformatf("%0d bursts pending after the reset", mem.pending_bursts()));
    start_case();
    request(2, 48'h1_0400, 2);
    wait_beats(2);
    check_beats(1, 0, 0, interleaved, reordered);
    $display("case reset: done");
  endtask

  // each protocol rule fires on its own bad request and is counted
  task automatic expect_rule(int rule, string name, int prior[]);
    if (mem.violations[rule] <= prior[rule]) fail($sformatf("rule %s did not fire", name));
  endtask

  task automatic case_protocol();
    int prior[];
    mem.set_latency(0, 0);
    mem.set_stalls(0, 0);
    mem.expect_violations = 1;
    prior = new[RULES];

    // request fields changed and withdrawn while refused
    foreach (prior[i]) prior[i] = mem.violations[i];
    mem.set_stalls(100, 0);
    repeat (2) @(cb);
    cb.araddr <= 48'h1_0000;
    cb.arlen <= 0;
    cb.arvalid <= 1;
    @(cb);
    cb.araddr <= 48'h1_0040;
    @(cb);
    @(cb);
    expect_rule(RULE_AR_STABLE, "ar stable (address)", prior);
    foreach (prior[i]) prior[i] = mem.violations[i];
    cb.arvalid <= 0;
    @(cb);
    @(cb);
    expect_rule(RULE_AR_STABLE, "ar stable (withdrawn)", prior);
    mem.set_stalls(0, 0);
    repeat (2) @(cb);

    // illegal fields, each taken by the memory and answered
    foreach (prior[i]) prior[i] = mem.violations[i];
    start_case();
    cb.arsize <= 3'd5;
    request(0, 48'h1_0000, 1);
    cb.arsize <= 3'd6;
    @(cb);
    @(cb);
    expect_rule(RULE_ARSIZE, "arsize", prior);

    foreach (prior[i]) prior[i] = mem.violations[i];
    cb.arburst <= 2'd2;
    request(0, 48'h1_0000, 1);
    cb.arburst <= 2'd1;
    @(cb);
    @(cb);
    expect_rule(RULE_ARBURST, "arburst", prior);

    foreach (prior[i]) prior[i] = mem.violations[i];
    request(0, 48'h1_0020, 1);
    @(cb);
    @(cb);
    expect_rule(RULE_ARADDR_ALIGN, "address alignment", prior);

    foreach (prior[i]) prior[i] = mem.violations[i];
    request(0, 48'h1_03C0, 2);
    @(cb);
    @(cb);
    expect_rule(RULE_1K_CROSS, "1 KB boundary", prior);

    foreach (prior[i]) prior[i] = mem.violations[i];
    request(0, 48'h1_0000, 17);
    @(cb);
    @(cb);
    expect_rule(RULE_ARLEN, "arlen", prior);

    foreach (prior[i]) prior[i] = mem.violations[i];
    request(3, 48'h1_0000, 1);
    @(cb);
    @(cb);
    expect_rule(RULE_ARID, "arid", prior);
    wait_beats(1 + 1 + 1 + 2 + 17 + 1);

    // rready dropped: the beat is held and the rule fires
    foreach (prior[i]) prior[i] = mem.violations[i];
    start_case();
    mem.set_latency(3, 0);
    cb.rready_drive <= 0;
    request(1, 48'h1_0400, 2);
    repeat (8) @(cb);
    if (!cb.rvalid) fail("no beat offered while rready was low");
    begin
      logic [511:0] held;
      logic [1:0] held_id;
      held = cb.rdata;
      held_id = cb.rid;
      repeat (3) begin
        @(cb);
        if (!cb.rvalid || cb.rdata !== held || cb.rid !== held_id) fail("beat not held while rready was low");
      end
    end
    cb.rready_drive <= 1;
    wait_beats(2);
    expect_rule(RULE_RREADY_HIGH, "rready high", prior);
    begin
      int interleaved;
      int reordered;
      check_beats(1, 0, 0, interleaved, reordered);
    end

    // unknown arvalid outside reset, which a two-state simulator cannot show
`ifndef VERILATOR
    foreach (prior[i]) prior[i] = mem.violations[i];
    mem.set_stalls(100, 0);
    cb.arvalid <= 1'bx;
    @(cb);
    @(cb);
    cb.arvalid <= 0;
    @(cb);
    expect_rule(RULE_UNKNOWN, "unknown arvalid", prior);
    mem.set_stalls(0, 0);
`else
    $display("case protocol: unknown arvalid not driven, the simulator has two states");
`endif

    // arvalid during reset
    foreach (prior[i]) prior[i] = mem.violations[i];
    @(posedge clk);
    #1;
    rst_n = 0;
    @(cb);
    cb.arvalid <= 1;
    @(cb);
    @(cb);
    cb.arvalid <= 0;
    @(cb);
    expect_rule(RULE_RESET_QUIET, "quiet in reset", prior);
    @(posedge clk);
    #1;
    rst_n = 1;
    repeat (2) @(cb);
    mem.expect_violations = 0;
    $display("case protocol: every rule fired");
  endtask

  // image bytes against the record format, typed from the specification
  task automatic case_image();
    stg_capture capture;
    stg_record_t r;
    byte unsigned bytes[$];
    byte unsigned header0[16] = '{8'h04, 8'h03, 8'h02, 8'h01, 8'h0D, 8'h0C, 8'h0B, 8'h0A, 8'h3D, 8'h00, 8'h8F, 8'h2B,
                                  8'hEF, 8'hBE, 8'hAD, 8'hDE};
    byte unsigned header1[16] = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h40, 8'h42, 8'h0F, 8'h00, 8'h80, 8'h25, 8'h02, 8'h00,
                                  8'h01, 8'h00, 8'h00, 8'h00};
    capture = new();
    r = capture.make_udp(61, 42, 32'h0102_0304, 32'h0A0B_0C0D, 1, 1, 32'hDEAD_BEEF);
    r.spare_flags = 8'h88;
    r.pad_fill = 8'hA5;
    r.sig_off = 43;
    capture.add(r);
    r = capture.make_udp(9600, NO_SIGNATURE, 0, 1_000_000, 1, 0, 1);
    capture.add(r);
    capture.image(bytes);
    if (capture.size() != 80 + 9616 || bytes.size() != 80 + 9616) begin
      fail($sformatf("image of %0d bytes, size %0d, expected %0d", bytes.size(), capture.size(), 80 + 9616));
    end
    for (int i = 0; i < 16; i++) if (bytes[i] != header0[i]) begin
      fail($sformatf("record 0 header byte %0d is %02x, expected %02x", i, bytes[i], header0[i]));
    end
    for (int i = 0; i < 57; i++) if (bytes[16+i] != capture.records[0].frame[i]) begin
      fail($sformatf("record 0 frame byte %0d", i));
    end
    for (int i = 73; i < 80; i++) if (bytes[i] != 8'hA5) fail($sformatf("record 0 pad byte %0d is %02x", i, bytes[i]));
    for (int i = 0; i < 16; i++) if (bytes[80+i] != header1[i]) begin
      fail($sformatf("record 1 header byte %0d is %02x, expected %02x", i, bytes[80+i], header1[i]));
    end
    for (int i = 0; i < 9596; i++) if (bytes[96+i] != capture.records[1].frame[i]) begin
      fail($sformatf("record 1 frame byte %0d", i));
      break;
    end

    // record sizes for every length
    for (int len = 60; len <= 9600; len++) begin
      int want;
      want = 16 + 16 * ((len - 4 + 15) / 16);
      if (record_bytes(len) != want) begin
        fail($sformatf("record of length %0d takes %0d bytes, expected %0d", len, record_bytes(len), want));
      end
    end

    // three 64-byte records: a size that is no multiple of 64
    capture.clear();
    capture.line_rate(3, 64);
    capture.image(bytes);
    if (bytes.size() != 240 || capture.size() != 240) begin
      fail($sformatf("three 64-byte records take %0d bytes", bytes.size()));
    end

    // format faults in place
    capture.corrupt_len(1, 59);
    capture.corrupt_ns(2, 1_000_000_000);
    capture.image(bytes);
    if (bytes[80+8] != 59 || bytes[80+9] != 0) fail("corrupted length not in place");
    if ({bytes[160+7], bytes[160+6], bytes[160+5], bytes[160+4]} != 32'd1_000_000_000) begin
      fail("corrupted ns not in place");
    end
    capture.truncate(16);
    capture.image(bytes);
    if (bytes.size() != 224) fail($sformatf("truncated image of %0d bytes", bytes.size()));
    $display("case image: done");
  endtask

  function automatic bit udp_ok(const ref byte unsigned frame[$]);
    logic [31:0] sum;
    int udp_len;
    udp_len = int'(get_be(frame, 38, 2));
    sum = csum_add(0, frame, 26, 33);
    sum += 32'h11 + 32'(udp_len);
    sum = csum_add(sum, frame, 34, 34 + udp_len - 1);
    return csum_fold(sum) == 16'hFFFF && csum_fold(csum_add(0, frame, 14, 33)) == 16'hFFFF;
  endfunction

  // frames of make_udp and of line_rate
  task automatic case_frames();
    stg_capture capture;
    stg_record_t r;
    longint previous;
    int tens;
    int elevens;
    int lens[5] = '{60, 64, 66, 1500, 9600};
    capture = new();
    foreach (lens[i]) begin
      int len;
      len = lens[i];
      r = capture.make_udp(len, (len >= 66) ? 42 : NO_SIGNATURE, 0, 0, 0, 0, 0, 7);
      if (r.frame.size() != len - 4) fail($sformatf("frame of length %0d has %0d bytes", len, r.frame.size()));
      if (!udp_ok(r.frame)) fail($sformatf("checksums of the %0d-byte frame do not verify", len));
      if (len >= 66 && (get_be(r.frame, 42, 2) != 16'h0005 || get_be(r.frame, 44, 2) != 7 ||
                        get_be(r.frame, 50, 6) != 0 ||
                        get_be(r.frame, 56, 4) != 0 || get_be(r.frame, 60, 2) != 0)) begin
        fail($sformatf("placeholder of the %0d-byte frame", len));
      end
    end

    capture.clear();
    capture.line_rate(200, 64);
    previous = -1;
    tens = 0;
    elevens = 0;
    foreach (capture.records[i]) begin
      longint rel;
      longint w;
      rel = rel_ns(capture.records[i].sec, capture.records[i].ns);
      w = rel * 100 / 256;
      if (rel * 100 - w * 256 < 28 || rel * 100 - w * 256 > 128) begin
        fail($sformatf("record %0d at %0d ns is not inside its word", i, rel));
      end
      if (previous >= 0) begin
        if (w - previous == 10) tens++;
        else if (w - previous == 11) elevens++;
        else fail($sformatf("records %0d and %0d are %0d words apart", i - 1, i, w - previous));
      end
      previous = w;
    end
    if (tens != 100 || elevens != 99) fail($sformatf("%0d gaps of 10 words and %0d of 11", tens, elevens));

    // random records: rising times, lengths in range, every flag, and a parse that finds them all
    begin
      stg_replay_ref ref_model;
      stg_timeline line;
      byte unsigned bytes[$];
      rp_expect_t list[$];
      int flags_seen[5];
      longint last_rel;
      longint unsigned total;
      capture.clear();
      capture.random(60, 77, 60, 9600);
      capture.image(bytes);
      total = 0;
      last_rel = 0;
      foreach (flags_seen[i]) flags_seen[i] = 0;
      foreach (capture.records[i]) begin
        stg_record_t q;
        q = capture.records[i];
        total += 16 + 16 * ((q.len - 4 + 15) / 16);
        if (rel_ns(q.sec, q.ns) < last_rel) fail($sformatf("random record %0d goes back in time", i));
        last_rel = rel_ns(q.sec, q.ns);
        if (q.len < 60 || q.len > 9600) fail($sformatf("random record %0d of length %0d", i, q.len));
        if (!udp_ok(q.frame)) fail($sformatf("random record %0d fails its checksums", i));
        flags_seen[0] += q.bad_fcs;
        flags_seen[1] += q.ts;
        flags_seen[2] += q.sig;
        flags_seen[3] += q.sig_off % 2;
        flags_seen[4] += (q.spare_flags != 0);
      end
      foreach (flags_seen[i]) if (flags_seen[i] == 0 || flags_seen[i] == 60) begin
        fail($sformatf("random flag %0d never varies", i));
      end
      if (bytes.size() != total || total % 16 != 0) begin
        fail($sformatf("random image of %0d bytes, records take %0d", bytes.size(), total));
      end
      line = new();
      line.add(0, '0, increment_for_ppb(0));
      ref_model = new(0, line);
      ref_model.arm(bytes, 48'h0, ns_fixed(100_000), 1, 0);
      ref_model.expected(list, 1000);
      if (list.size() != 60) fail($sformatf("%0d of 60 random records parsed", list.size()));
      foreach (list[i]) begin
        if (i >= capture.records.size()) break;
        if (list[i].len != capture.records[i].len || list[i].tag != capture.records[i].tag ||
            list[i].bad_fcs != capture.records[i].bad_fcs || list[i].ts != capture.records[i].ts ||
            list[i].sig != capture.records[i].sig || list[i].sig_off != (capture.records[i].sig_off & ~1) ||
            list[i].sched != ns_fixed(100_000 + rel_ns(capture.records[i].sec, capture.records[i].ns))) begin
          fail($sformatf("random record %0d parsed differently", i));
        end
      end
    end
    $display("case frames: done");
  endtask

  // expected list of a small capture: loops, a period shorter than the capture, errors, a stop
  task automatic case_ref_list();
    stg_capture capture;
    stg_replay_ref ref_model;
    stg_timeline line;
    rp_expect_t list[$];
    byte unsigned bytes[$];
    rp_state_e state;
    longint unsigned addr;
    longint want_ns[9] = '{10_000, 11_000, 12_500, 12_000, 13_000, 14_500, 14_000, 15_000, 16_500};
    int want_len[3] = '{64, 100, 60};
    capture = new();
    capture.add(capture.make_udp(64, 42, 0, 0, 1, 0, 100));
    capture.add(capture.make_udp(100, 42, 0, 1000, 0, 1, 101));
    capture.add(capture.make_udp(60, NO_SIGNATURE, 0, 2500, 0, 0, 102));
    capture.image(bytes);
    line = new();
    line.add(0, '0, increment_for_ppb(0));
    ref_model = new(1, line);
    ref_model.arm(bytes, 48'h2000, ns_fixed(10_000), 3, 2000);
    ref_model.expected(list, 100);
    if (list.size() != 9) fail($sformatf("%0d frames expected, 9 wanted", list.size()));
    foreach (list[i]) begin
      if (i >= 9) break;
      if (list[i].sched != ns_fixed(want_ns[i]) || list[i].loop != i / 3 || list[i].index != i % 3 ||
          list[i].len != want_len[i%3] || list[i].tag != 100 + i % 3) begin
        fail($sformatf("expected frame %0d: loop %0d record %0d at %s length %0d tag %0d", i, list[i].loop,
                       list[i].index, time_str(list[i].sched), list[i].len, list[i].tag));
      end
    end
    if (!list[0].ts || list[0].bad_fcs || !list[1].bad_fcs || list[2].sig || list[0].sig_off != 42) begin
      fail("flags of the expected frames");
    end
    if (ref_model.end_position(state, addr) != 9 || state != RP_DONE) fail("end of three loops");

    // a bad length in record 1: record 0 only, from the first loop
    capture.corrupt_len(1, 9601);
    capture.image(bytes);
    ref_model.arm(bytes, 48'h2000, ns_fixed(10_000), 3, 2000);
    ref_model.expected(list, 100);
    if (list.size() != 1 || ref_model.end_position(state, addr) != 1 || state != RP_FORMAT_ERROR ||
        addr != 48'h2000 + 80) begin
      fail($sformatf("length error: %0d frames, state %0d at %h", list.size(), state, addr));
    end

    // nanoseconds out of range in record 2
    capture.corrupt_index.delete();
    capture.corrupt_len_value.delete();
    capture.corrupt_ns_value.delete();
    capture.corrupt_ns(2, 1_000_000_000);
    capture.image(bytes);
    ref_model.arm(bytes, 48'h2000, ns_fixed(10_000), 3, 2000);
    ref_model.expected(list, 100);
    if (list.size() != 2 || ref_model.end_position(state, addr) != 2 || state != RP_FORMAT_ERROR ||
        addr != 48'h2000 + 192) begin
      fail($sformatf("ns error: %0d frames, state %0d at %h", list.size(), state, addr));
    end

    // a record past the end of the capture
    capture.corrupt_index.delete();
    capture.corrupt_len_value.delete();
    capture.corrupt_ns_value.delete();
    capture.truncate(16);
    capture.image(bytes);
    ref_model.arm(bytes, 48'h2000, ns_fixed(10_000), 3, 2000);
    ref_model.expected(list, 100);
    if (list.size() != 2 || ref_model.end_position(state, addr) != 2 || state != RP_FORMAT_ERROR ||
        addr != 48'h2000 + 192) begin
      fail($sformatf("truncation: %0d frames, state %0d at %h", list.size(), state, addr));
    end
    capture.truncate(0);

    // a bus error in the beat at 0x2040, from the second loop: records 0 and 1 hold bytes of it
    capture.image(bytes);
    ref_model.arm(bytes, 48'h2000, ns_fixed(10_000), 3, 2000);
    ref_model.add_bus_error(48'h2040, 48'h207F, 1);
    if (ref_model.end_position(state, addr) != 3 || state != RP_BUS_ERROR || addr != 48'h2040) begin
      fail($sformatf("bus error: ends at %0d, state %0d at %h", ref_model.end_position(state, addr), state, addr));
    end

    // endless loops and a stop: emission stops by the lookahead from the word the stop reached
    ref_model.arm(bytes, 48'h2000, ns_fixed(10_000), 0, 2000);
    // word 1000 ends near 2,563 ns, so no record is below 6,563 ns
    ref_model.stop(1000, 1000);
    if (ref_model.stop_last != 0) fail($sformatf("stop prior the start allows %0d records", ref_model.stop_last));
    // Words 3000 to 3100 put the limit between 11,680 and 11,939 ns, so records 0 and 1 are emitted
    // whatever the word, and record 2 at 12,500 ns never.
    ref_model.stop(3000, 3100);
    if (ref_model.stop_first != 2 || ref_model.stop_last != 2) begin
      fail($sformatf("stop window %0d to %0d records, expected 2", ref_model.stop_first, ref_model.stop_last));
    end

    // A limit near 12,474 to 12,707 ns reaches record 2 of loop 0 at 12,500 ns and record 0 of loop 1
    // at 12,000 ns, which cannot leave before record 2.
    ref_model.stop(3310, 3400);
    if (ref_model.stop_first != 2 || ref_model.stop_last != 4) begin
      fail($sformatf("stop window %0d to %0d records, expected 2 to 4", ref_model.stop_first, ref_model.stop_last));
    end
    $display("case ref_list: done");
  endtask

  // frames fed to the checker: on time, late, wrong, and the end registers
  task automatic case_ref_check();
    stg_capture capture;
    stg_replay_ref ref_model;
    stg_timeline line;
    rp_expect_t x;
    byte unsigned bytes[$];
    byte unsigned frame[$];
    longint w;
    int prior;
    capture = new();
    capture.add(capture.make_udp(128, 42, 0, 0, 1, 0, 500));
    capture.add(capture.make_udp(128, 50, 0, 30, 1, 0, 501));
    capture.add(capture.make_udp(66, 42, 0, 100, 0, 1, 502));
    capture.image(bytes);
    line = new();
    line.add(0, '0, increment_for_ppb(0));
    ref_model = new(0, line);
    ref_model.quiet = 1;
    ref_model.arm(bytes, 48'h0, ns_fixed(64_000), 2, 6400);

    // record 0 on time in the word that contains 64,000 ns (word 25,000)
    void'(ref_model.expect_at(0, x));
    w = line.word_of(x.sched);
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
    if (!udp_ok(frame)) fail("patched frame fails its udp checksum");
    ref_model.check_frame(frame, w);
    if (ref_model.errors != 0) fail("on-time frame refused");

    // record 1 at 64,030 ns leaves three words late, with the late bit
    void'(ref_model.expect_at(1, x));
    w = line.word_of(x.sched) + 3;
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 1, 0, frame);
    if (!udp_ok(frame)) fail("late patched frame fails its udp checksum");
    ref_model.check_frame(frame, w);
    if (ref_model.errors != 0 || ref_model.late != 1) fail("late frame refused or not counted");

    // record 2 sent without the late bit although it is late
    void'(ref_model.expect_at(2, x));
    w = line.word_of(x.sched) + 1;
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
    prior = ref_model.errors;
    ref_model.check_frame(frame, w);
    if (ref_model.errors == prior) fail("late frame without the late bit accepted");

    // loop 1 record 0 early by one word
    void'(ref_model.expect_at(3, x));
    w = line.word_of(x.sched) - 1;
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
    prior = ref_model.errors;
    ref_model.check_frame(frame, w);
    if (ref_model.errors == prior) fail("early frame accepted");

    // loop 1 record 1 with a payload byte changed
    void'(ref_model.expect_at(4, x));
    w = line.word_of(x.sched);
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
    frame[70] ^= 8'h01;
    prior = ref_model.errors;
    ref_model.check_frame(frame, w);
    if (ref_model.errors == prior) fail("changed byte accepted");

    // loop 1 record 2 with a good fcs where the record asks for a bad one
    void'(ref_model.expect_at(5, x));
    w = line.word_of(x.sched);
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
    frame[frame.size()-1] ^= 8'hFF;
    frame[frame.size()-2] ^= 8'hFF;
    frame[frame.size()-3] ^= 8'hFF;
    frame[frame.size()-4] ^= 8'hFF;
    prior = ref_model.errors;
    ref_model.check_frame(frame, w);
    if (ref_model.errors == prior) fail("good fcs accepted on a bad-fcs record");

    // a seventh frame is past the end
    prior = ref_model.errors;
    ref_model.check_frame(frame, w + 100);
    if (ref_model.errors == prior) fail("frame past the end accepted");

    // end registers: right, then one counter wrong
    prior = ref_model.errors;
    ref_model.ts_expected.delete();
    ref_model.check_end(RP_DONE, 2, 0, 6, 2 * (128 + 128 + 66), ref_model.late, 0);
    if (ref_model.errors != prior) fail("right end registers refused");
    ref_model.check_end(RP_DONE, 2, 0, 5, 2 * (128 + 128 + 66), ref_model.late, 0);
    if (ref_model.errors == prior) fail("wrong frame count accepted");
    $display("case ref_check: done");
  endtask

  // a forward step: one record flushed, the next moved to the re-anchor point with the rest after it
  task automatic case_ref_step();
    stg_capture capture;
    stg_replay_ref ref_model;
    stg_timeline line;
    rp_expect_t x;
    byte unsigned bytes[$];
    byte unsigned frame[$];
    longint w;
    longint event_word;
    int prior;
    fixed_t moved;
    capture = new();
    for (int i = 0; i < 5; i++) capture.add(capture.make_udp(200, 42, 0, 1000 * i, 0, 0, i));
    capture.image(bytes);
    line = new();
    line.add(0, '0, increment_for_ppb(0));
    ref_model = new(2, line);
    ref_model.quiet = 1;
    ref_model.arm(bytes, 48'h1000, ns_fixed(64_000), 1, 0);
    for (int g = 0; g < 2; g++) begin
      void'(ref_model.expect_at(g, x));
      w = line.word_of(x.sched);
      ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
      ref_model.check_frame(frame, w);
    end

    // +10 us at 65,100 ns: records 2 to 4 were emitted, record 2 is flushed
    event_word = line.word_of(ns_fixed(65_100));
    line.add(event_word, line.time_of(event_word) + ns_fixed(10_000), increment_for_ppb(0), 4'd1);
    ref_model.step(event_word);

    // record 3 restarts 1,000 cycles after the event, on the re-anchor point
    moved = line.time_of(event_word + 1000) + ns_fixed(4000);
    moved = ((moved + NS_ONE - 1) >> 32) << 32;
    void'(ref_model.expect_at(3, x));
    w = line.word_of(moved);
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 1, frame);
    ref_model.check_frame(frame, w);
    if (ref_model.errors != 0 || ref_model.flushed != 1) begin
      fail($sformatf("step restart: %0d errors, %0d flushed", ref_model.errors, ref_model.flushed));
    end

    // record 4 keeps its 1,000 ns after record 3
    void'(ref_model.expect_at(4, x));
    w = line.word_of(moved + ns_fixed(1000));
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 1, frame);
    ref_model.check_frame(frame, w);
    if (ref_model.errors != 0) fail("record after the re-anchored one refused");
    ref_model.check_end(RP_DONE, 1, 0, 4, 4 * 200, 0, 1);
    if (ref_model.errors != 0) fail("end registers after the step refused");

    // the same replay with the restarted record a word before the earliest re-anchor point
    ref_model.arm(bytes, 48'h1000, ns_fixed(64_000), 1, 0);
    line.clear();
    line.add(0, '0, increment_for_ppb(0));
    for (int g = 0; g < 2; g++) begin
      void'(ref_model.expect_at(g, x));
      w = line.word_of(x.sched);
      ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
      ref_model.check_frame(frame, w);
    end
    line.add(event_word, line.time_of(event_word) + ns_fixed(10_000), increment_for_ppb(0), 4'd1);
    ref_model.step(event_word);
    void'(ref_model.expect_at(3, x));
    w = line.word_of(line.time_of(event_word) + ns_fixed(4000)) - 1;
    ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 1, 1, frame);
    prior = ref_model.errors;
    ref_model.check_frame(frame, w);
    if (ref_model.errors == prior) fail("restart before the re-anchor point accepted");
    $display("case ref_step: done");
  endtask

  // end registers after a bus error and after a stop
  task automatic case_ref_end();
    stg_capture capture;
    stg_replay_ref ref_model;
    stg_timeline line;
    rp_expect_t x;
    byte unsigned bytes[$];
    byte unsigned frame[$];
    longint w;
    int prior;
    capture = new();
    for (int i = 0; i < 3; i++) capture.add(capture.make_udp(100, 42, 0, 500 * i, 0, 0, i));
    capture.image(bytes);
    line = new();
    line.add(0, '0, increment_for_ppb(0));
    ref_model = new(3, line);
    ref_model.quiet = 1;

    // Records take 112 bytes, so the beat at 0x80C0 holds the end of record 1 and the start of
    // record 2. From loop 1 on it fails, and loop 0 and record 0 of loop 1 are sent.
    ref_model.arm(bytes, 48'h8000, ns_fixed(64_000), 4, 6400);
    ref_model.add_bus_error(48'h80C0, 48'h80FF, 1);
    for (int g = 0; g < 4; g++) begin
      void'(ref_model.expect_at(g, x));
      w = line.word_of(x.sched);
      ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
      ref_model.check_frame(frame, w);
    end
    ref_model.check_end(RP_BUS_ERROR, 1, 48'h80C0, 4, 400, 0, 0);
    if (ref_model.errors != 0) fail("bus error end refused");
    ref_model.check_end(RP_DONE, 1, 48'h80C0, 4, 400, 0, 0);
    if (ref_model.errors == 0) fail("done accepted after a bus error");
    prior = ref_model.errors;
    ref_model.check_end(RP_BUS_ERROR, 1, 48'h8000, 4, 400, 0, 0);
    if (ref_model.errors == prior) fail("wrong bus error address accepted");

    // Endless loops every 1,500 ns, stopped between 66,000 and 66,100 ns: records below 69,800 ns
    // are due (positions 0 to 11), and position 12 at 70,000 ns may still be emitted.
    ref_model.errors = 0;
    ref_model.arm(bytes, 48'h8000, ns_fixed(64_000), 0, 1500);
    for (int g = 0; g < 2; g++) begin
      void'(ref_model.expect_at(g, x));
      w = line.word_of(x.sched);
      ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
      ref_model.check_frame(frame, w);
    end
    ref_model.stop(line.word_of(ns_fixed(66_000)), line.word_of(ns_fixed(66_100)));
    prior = ref_model.errors;
    ref_model.check_end(RP_STOPPED, 0, 0, 2, 200, 0, 0);
    if (ref_model.errors == prior) fail("stop accepted with due records missing");
    for (longint g = 2; g < ref_model.stop_last; g++) begin
      void'(ref_model.expect_at(g, x));
      w = line.word_of(x.sched);
      ref_model.frame_bytes(x, from_fixed(word_time(line.time_of(w))), 0, 0, frame);
      ref_model.check_frame(frame, w);
    end
    prior = ref_model.errors;
    ref_model.check_end(RP_STOPPED, ref_model.stop_last / 3, 0, ref_model.stop_last, 100 * ref_model.stop_last, 0, 0);
    if (ref_model.errors != prior) fail("stopped end refused");
    if (ref_model.stop_first != 12 || ref_model.stop_last != 13) begin
      fail($sformatf("stop window %0d to %0d, expected 12 to 13", ref_model.stop_first, ref_model.stop_last));
    end
    $display("case ref_end: done");
  endtask

  initial begin
    int total;
    mem.set_seed($urandom);
    reset_pulse(3);
    fork
      begin
        case_data_latency();
        case_random_stalls();
        case_interleave();
        case_errors();
        case_bandwidth();
        case_reset();
        case_protocol();
        case_image();
        case_frames();
        case_ref_list();
        case_ref_check();
        case_ref_step();
        case_ref_end();
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail($sformatf("watchdog: %0d cycles", WATCHDOG_CYCLES));
      end
    join_any
    total = errors + mem.unexpected_violations;
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", total);
    end
    $finish;
  end

endmodule
