module tb;

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned ROWS = 8;
  localparam int unsigned ROUNDS = 40;
  localparam int unsigned ROUND_CYCLES = 20_000;
  localparam longint NS_PER_S = 1_000_000_000;
  localparam longint NS_PER_CYCLE = 8;

  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    longint ready;
  } burst_t;

  logic                      clk;
  logic                      rst_n;
  logic                      reg_valid;
  logic                      reg_write;
  logic [REG_ADDR_W-1:0]     reg_addr;
  logic [31:0]               reg_wdata;
  stg_time_t                 tl;
  logic [PORTS-1:0]          req_ready;
  logic [PORTS-1:0]          taken;
  logic [PORTS-1:0]          line_ready;
  logic [PORTS-1:0]          launch_valid;
  logic                      arready;
  logic                      rvalid;
  logic [RP_ID_W-1:0]        rid;
  logic [RP_DATA_W-1:0]      rdata;
  logic [1:0]                rresp;
  logic                      rlast;
  logic                      pick;

  fv_replay u_harness (
    .clk(clk),
    .rst_n(rst_n),
    .reg_valid(reg_valid),
    .reg_write(reg_write),
    .reg_addr(reg_addr),
    .reg_wdata(reg_wdata),
    .tl(tl),
    .req_ready(req_ready),
    .taken(taken),
    .line_ready(line_ready),
    .launch_valid(launch_valid),
    .arready(arready),
    .rvalid(rvalid),
    .rid(rid),
    .rdata(rdata),
    .rresp(rresp),
    .rlast(rlast),
    .pick(pick)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // time base, fast so that loops pass quickly
  longint now;

  always @(posedge clk) begin
    now <= now + NS_PER_CYCLE;
  end

  assign tl.sec = SEC_W'(now / NS_PER_S);
  assign tl.ns = NS_W'(now % NS_PER_S);

  // memory: bytes of the captures, and the bursts of each ID in order
  byte unsigned mem             [longint];
  burst_t       bursts          [PORTS][$];
  int           error_per_mille;
  int           latency_max;
  int           beats;

  function automatic logic [RP_DATA_W-1:0] row_data(longint addr);
    logic [RP_DATA_W-1:0] data;
    for (int i = 0; i < RP_DATA_W / 8; i++) begin
      data[8*i+:8] = mem.exists(addr + i) ? mem[addr+i] : 8'($urandom);
    end
    return data;
  endfunction

  always @(posedge clk) begin
    int     ready_ids[$];
    int     id;
    longint cycle;

    cycle = now / NS_PER_CYCLE;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        bursts[p].delete();
      end
    end else begin
      if (u_harness.arvalid && arready) begin
        bursts[u_harness.arid].push_back('{
          addr: longint'(u_harness.araddr),
          beats: int'(u_harness.arlen) + 1,
          sent: 0,
          ready: cycle + longint'($urandom_range(1, latency_max))
        });
      end
      arready <= ($urandom_range(0, 3) != 0);

      if (rvalid && u_harness.rready) begin
        beats++;
        bursts[rid][0].sent++;
        if (bursts[rid][0].sent == bursts[rid][0].beats) begin
          void'(bursts[rid].pop_front());
        end
      end

      // any ready ID in any cycle, so the beats of the two IDs interleave freely
      ready_ids.delete();
      for (int p = 0; p < PORTS; p++) begin
        if (bursts[p].size() != 0 && bursts[p][0].ready <= cycle) begin
          ready_ids.push_back(p);
        end
      end
      rvalid <= 1'b0;
      if (ready_ids.size() != 0 && $urandom_range(0, 4) != 0) begin
        id = ready_ids[$urandom_range(0, ready_ids.size() - 1)];
        rvalid <= 1'b1;
        rid <= RP_ID_W'(id);
        rdata <= row_data(bursts[id][0].addr + 64 * bursts[id][0].sent);
        rlast <= (bursts[id][0].sent + 1 == bursts[id][0].beats);
        rresp <= ($urandom_range(0, 999) < error_per_mille) ? 2'd2 : 2'd0;
      end
    end
  end

  // time-triggered path: requests, records taken for copying, lines and launches
  int pending [PORTS];
  int copying [PORTS];

  always @(posedge clk) begin
    pick <= ($urandom_range(0, 5) == 0);
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        pending[p] = 0;
        copying[p] = 0;
        req_ready[p] <= 1'b0;
        taken[p] <= 1'b0;
        line_ready[p] <= 1'b0;
        launch_valid[p] <= 1'b0;
      end else begin
        if (u_harness.req_valid[p] && req_ready[p]) begin
          pending[p]++;
        end
        launch_valid[p] <= 1'b0;
        if (u_harness.line_valid[p] && line_ready[p] && u_harness.line_last[p]) begin
          copying[p]--;
          launch_valid[p] <= 1'b1;
        end
        taken[p] <= 1'b0;
        if (pending[p] != 0 && copying[p] < 2 && $urandom_range(0, 3) == 0) begin
          pending[p]--;
          copying[p]++;
          taken[p] <= 1'b1;
        end
        req_ready[p] <= ($urandom_range(0, 2) != 0);
        line_ready[p] <= ($urandom_range(0, 3) != 0);
      end
    end
  end

  // tallies of what the proof's covers are about
  int followed;
  int freed;
  int interleaved;
  int overtaken;
  int full;
  int wrapped;
  int loop_wraps;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.pick_now) followed++;
      if (u_harness.track == u_harness.TRACK_HELD && u_harness.track_freed) freed++;
      if (u_harness.interleaved) interleaved++;
      if (u_harness.overtaken) overtaken++;
      if (|u_harness.full) full++;
      if (u_harness.wrapped) wrapped++;
      if (u_harness.beat_q && |u_harness.loop_wrapped) loop_wraps++;
    end
  end

  // register access, one request in flight
  task automatic reg_access(int addr, int unsigned wdata);
    @(negedge clk);
    reg_valid = 1'b1;
    reg_write = 1'b1;
    reg_addr = REG_ADDR_W'(addr);
    reg_wdata = wdata;
    @(negedge clk);
    reg_valid = 1'b0;
    while (!u_harness.reg_rsp.valid) @(negedge clk);
    repeat ($urandom_range(1, 3)) @(negedge clk);
  endtask

  function automatic int rp_addr(int p, int offset);
    return int'(WIN_REPLAY_BASE) + int'(REPLAY_PORT_STRIDE) * p + offset;
  endfunction

  // a capture of valid records, 60 to 200 bytes long and 50 to 150 ns apart
  task automatic write_capture(int p, longint base, output longint size, output longint span);
    longint addr;
    longint rel;
    int     records;
    int     len;
    int     bytes;

    addr = base;
    rel = 0;
    records = $urandom_range(2, 14);
    for (int r = 0; r < records; r++) begin
      len = $urandom_range(60, 200);
      bytes = 16 + 16 * ((len - 4 + 15) / 16);
      for (int k = 0; k < 4; k++) mem[addr+k] = 8'(0);
      for (int k = 0; k < 4; k++) mem[addr+4+k] = 8'(rel >> (8 * k));
      mem[addr+8] = 8'(len);
      mem[addr+9] = 8'(len >> 8);
      for (int k = 10; k < bytes; k++) mem[addr+k] = 8'($urandom);
      mem[addr+10] = 8'(0);
      addr += bytes;
      rel += $urandom_range(50, 150);
    end
    size = addr - base;
    span = rel;
  endtask

  task automatic arm_port(int p, longint start);
    longint base;
    longint size;
    longint span;
    int     loops;

    base = 64 * (longint'(p) * 4096 + $urandom_range(0, 3000));
    write_capture(p, base, size, span);
    loops = $urandom_range(1, 4);
    reg_access(rp_addr(p, RP_BASE_LO), 32'(base));
    reg_access(rp_addr(p, RP_BASE_HI), 0);
    reg_access(rp_addr(p, RP_SIZE), 32'(size));
    reg_access(rp_addr(p, RP_START_SEC_HI), 0);
    reg_access(rp_addr(p, RP_START_SEC_LO), 32'(start / NS_PER_S));
    reg_access(rp_addr(p, RP_START_NS), 32'(start % NS_PER_S));
    reg_access(rp_addr(p, RP_LOOPS), 32'(loops));
    reg_access(rp_addr(p, RP_PERIOD_SEC), 0);
    reg_access(rp_addr(p, RP_PERIOD_NS), 32'(span + 100));
    reg_access(rp_addr(p, RP_CTRL), 1);
  endtask

  function automatic logic ended(int p);
    logic [2:0] state;
    state = (p == 0) ? u_harness.u_dut.g_port[0].u_port.state
                     : u_harness.u_dut.g_port[1].u_port.state;
    return state >= RPS_DONE;
  endfunction

  initial begin
    int     cycles;
    longint start;

    rst_n = 1'b0;
    reg_valid = 1'b0;
    reg_write = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    now = 0;
    error_per_mille = 0;
    latency_max = 8;
    beats = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int round = 0; round < ROUNDS; round++) begin
      // one round in four has bus errors, and one in four stops a port early
      // and the memory is slow in every other round, so that both IDs have bursts outstanding
      error_per_mille = (round % 4 == 3) ? 5 : 0;
      latency_max = (round % 2 == 0) ? 60 : 8;
      start = now + 6000;
      arm_port(0, start + $urandom_range(0, 300));
      arm_port(1, start + $urandom_range(0, 300));
      if (round % 4 == 1) begin
        repeat ($urandom_range(100, 600)) @(negedge clk);
        reg_access(rp_addr($urandom_range(0, 1), RP_CTRL), 2);
      end
      cycles = 0;
      while (!(ended(0) && ended(1)) && cycles < ROUND_CYCLES) begin
        @(negedge clk);
        cycles++;
      end
      if (!(ended(0) && ended(1))) begin
        $error("round %0d: replay did not end in %0d cycles", round, ROUND_CYCLES);
      end
    end

    repeat (20) @(negedge clk);
    if (followed < 200 || freed < 100 || interleaved < 50 || overtaken < 10 || full < 50
        || wrapped < 20 || loop_wraps < 10) begin
      $error("too few cases: %0d followed, %0d freed, %0d interleaved, %0d overtaken, %0d full, %0d wrapped, %0d loop wraps",
             followed, freed, interleaved, overtaken, full, wrapped, loop_wraps);
    end
    $display("%0d beats, %0d followed, %0d freed, %0d interleaved, %0d bursts overtaken, %0d full, %0d wrapped, %0d loop wraps",
             beats, followed, freed, interleaved, overtaken, full, wrapped, loop_wraps);
    $display("TEST PASSED");
    $finish;
  end

endmodule
