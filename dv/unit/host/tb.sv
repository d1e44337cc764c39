module tb;
  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_dv_pkg::time_plus;
  import stg_dv_pkg::time_minus;

  localparam stg_cfg_t CFG = STG_CFG_FULL;
  localparam int P = CFG.ports;
  localparam int NUM_TARGETS = 2;
  localparam longint WATCHDOG_HOST_CYCLES = 400_000;
  localparam int MAX_IN_FLIGHT = 12;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [21:0] SILENT_ADDR = WIN_LIST_BASE + 22'h100;
  localparam logic [21:0] TARGET_ERROR_ADDR = WIN_BG_BASE + 22'h3FC;
  localparam logic [31:0] IRQ_ALL = 32'((64'd1 << IRQ_BITS) - 1);
  localparam time HOST_PERIOD = 1000;
  // the host side sees a core reset within three host cycles (Resets)
  localparam time CORE_RESET_SEEN = 3 * HOST_PERIOD;

  logic clk_host;
  logic rst_host_n;
  logic clk;
  logic rst_n;

  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [21:0] s_axi_awaddr;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [31:0] s_axi_wdata;
  logic [3:0] s_axi_wstrb;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [1:0] s_axi_bresp;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [21:0] s_axi_araddr;
  logic s_axi_rvalid;
  logic s_axi_rready;
  logic [31:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic irq;

  stg_reg_req_t reg_req;
  stg_reg_rsp_t [NUM_TARGETS-1:0] reg_rsp_in;
  stg_time_t tl;
  stg_time_t tl_next;
  stg_commit_t [P-1:0] cal_commit;
  logic [P-1:0] cal_commit_done;
  logic [P-1:0] cal_admin_ok;
  stg_commit_t strm_commit;
  logic strm_commit_done;
  logic [P-1:0] cal_pending;
  logic strm_pending;
  logic ts_event;
  logic [P-1:0] step_busy;
  logic [P-1:0] cal_admin_nonzero;
  logic [P-1:0] rp_active;
  logic [P-1:0] rp_done_evt;
  logic [P-1:0] rp_stopped_evt;
  logic [P-1:0] rp_error_evt;

  stg_host #(
    .CFG(CFG),
    .NUM_TARGETS(NUM_TARGETS)
  ) u_dut (
    .clk_host(clk_host),
    .rst_host_n(rst_host_n),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awprot(3'b000),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arprot(3'b000),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .irq(irq),
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp_in(reg_rsp_in),
    .tl(tl),
    .tl_next(tl_next),
    .cal_commit(cal_commit),
    .cal_commit_done(cal_commit_done),
    .cal_admin_ok(cal_admin_ok),
    .strm_commit(strm_commit),
    .strm_commit_done(strm_commit_done),
    .cal_pending(cal_pending),
    .strm_pending(strm_pending),
    .ts_event(ts_event),
    .step_busy(step_busy),
    .cal_admin_nonzero(cal_admin_nonzero),
    .rp_active(rp_active),
    .rp_done_evt(rp_done_evt),
    .rp_stopped_evt(rp_stopped_evt),
    .rp_error_evt(rp_error_evt)
  );

  int errors = 0;
  longint host_cycle = 0;

  // 100 MHz host and 390.625 MHz core, in units of 10 ps
  initial begin
    clk_host = 1'b0;
    forever #500 clk_host = !clk_host;
  end

  // the core clock starts at a phase drawn per seed, and drifts by 8 units a host cycle
  initial begin
    clk = 1'b0;
    #($urandom_range(1, 255));
    forever #128 clk = !clk;
  end

  always @(posedge clk_host) begin
    host_cycle <= host_cycle + 1;
    if (host_cycle > WATCHDOG_HOST_CYCLES) begin
      $error("watchdog: test did not finish");
      $finish;
    end
  end

  // transfers
  typedef struct {
    bit write;
    logic [21:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] exp_resp;
    logic [31:0] exp_data;
    bit bus;
    bit either;
    bit directed;
    bit done;
    bit aborted;
    bit pinned;
    time aw_at;
    time w_at;
    time ar_at;
    int on_bus;
    logic [1:0] resp;
    logic [31:0] rdata;
  } transfer_t;

  transfer_t tr[int];
  int next_id = 0;
  int sent_writes[$];
  int bus_writes_matched = 0;
  time core_reset_fell = 0;
  bit core_reset_before = 0;
  int window_slverr = 0;
  int window_after = 0;
  int either_slverr = 0;
  int aw_queue[$];
  int w_queue[$];
  int ar_queue[$];
  int b_expect[$];
  int r_expect[$];
  int in_flight = 0;
  int out_writes[logic [21:0]];
  int out_reads[logic [21:0]];
  logic [31:0] model[logic [21:0]];
  longint expected_bus = 0;
  int aw_gap = 0;
  int w_gap = 0;
  int ar_gap = 0;
  int backpressure = 3;

  function automatic logic [31:0] fresh_value(logic [21:0] addr);
    return {10'h2A5, addr} ^ 32'h5A00_0000;
  endfunction

  function automatic bit in_window(logic [21:0] addr, logic [21:0] base, logic [21:0] size);
    return (addr >= base) && (addr < base + size);
  endfunction

  function automatic bit unit_window(logic [21:0] addr);
    return in_window(addr, WIN_PTC_BASE, WIN_PTC_SIZE)
        || in_window(addr, WIN_CAL_CTRL_BASE, WIN_CAL_CTRL_SIZE)
        || in_window(addr, WIN_BG_BASE, WIN_BG_SIZE)
        || in_window(addr, WIN_STAT_PORT_BASE, WIN_STAT_PORT_SIZE)
        || in_window(addr, WIN_TS_BASE, WIN_TS_SIZE)
        || in_window(addr, WIN_STRM_CTRL_BASE, WIN_STRM_CTRL_SIZE)
        || in_window(addr, WIN_LAYOUT_BASE, WIN_LAYOUT_SIZE)
        || in_window(addr, WIN_MODDEF_BASE, WIN_MODDEF_SIZE)
        || in_window(addr, WIN_TMPL_BASE, WIN_TMPL_SIZE)
        || in_window(addr, WIN_DESC_BASE, WIN_DESC_SIZE)
        || in_window(addr, WIN_CAL_BANK_BASE, WIN_CAL_BANK_SIZE)
        || in_window(addr, WIN_STAT_STRM_BASE, WIN_STAT_STRM_SIZE)
        || in_window(addr, WIN_LIST_BASE, WIN_LIST_SIZE)
        || in_window(addr, WIN_RX_BASE, WIN_RX_SIZE)
        || in_window(addr, WIN_RX_STRM_BASE, WIN_RX_STRM_SIZE)
        || in_window(addr, WIN_REPLAY_BASE, WIN_REPLAY_SIZE);
  endfunction

  function automatic logic [31:0] model_value(logic [21:0] addr);
    if (model.exists(addr)) begin
      return model[addr];
    end
    return in_window(addr, WIN_GLOBAL_BASE, WIN_GLOBAL_SIZE) ? 32'd0 : fresh_value(addr);
  endfunction

  // expected outcome, from the register map and the model
  function automatic void classify(int id);
    transfer_t t;
    t = tr[id];
    t.exp_data = '0;
    t.bus = 0;
    if (t.addr[1:0] != 2'b00 || (t.write && t.strb != 4'hF)) begin
      t.exp_resp = SLVERR;
    end else if (in_window(t.addr, WIN_GLOBAL_BASE, WIN_GLOBAL_SIZE)) begin
      case (32'(t.addr))
        G_SCRATCH, G_IRQ_ENABLE: begin
          t.exp_resp = OKAY;
          if (t.write) begin
            model[t.addr] = (32'(t.addr) == G_IRQ_ENABLE) ? (t.data & IRQ_ALL) : t.data;
          end else begin
            t.exp_data = model_value(t.addr);
          end
        end
        G_ID: begin
          t.exp_resp = t.write ? SLVERR : OKAY;
          t.exp_data = t.write ? 32'd0 : ID_VALUE;
        end
        G_VERSION: begin
          t.exp_resp = t.write ? SLVERR : OKAY;
          t.exp_data = t.write ? 32'd0 : VERSION_VALUE;
        end
        G_CFG_SIZE: begin
          t.exp_resp = t.write ? SLVERR : OKAY;
          t.exp_data = t.write ? 32'd0 : {CFG.entries[15:0], CFG.streams[15:0]};
        end
        G_CFG_PORTS: begin
          t.exp_resp = t.write ? SLVERR : OKAY;
          t.exp_data = t.write ? 32'd0 : {CFG.ports[7:0], CFG.be_slots[7:0], CFG.templates[15:0]};
        end
        default: t.exp_resp = SLVERR;
      endcase
    end else if (unit_window(t.addr)) begin
      t.bus = 1;
      if (t.addr == SILENT_ADDR || t.addr == TARGET_ERROR_ADDR) begin
        t.exp_resp = SLVERR;
      end else begin
        t.exp_resp = OKAY;
        if (t.write) begin
          model[t.addr] = t.data;
        end else begin
          t.exp_data = model_value(t.addr);
        end
      end
    end else begin
      t.exp_resp = SLVERR;
    end
    tr[id] = t;
  endfunction

  function automatic int start(bit write, logic [21:0] addr, logic [31:0] data, logic [3:0] strb);
    int id;
    id = next_id++;
    tr[id] = '{write: write, addr: addr, data: data, strb: strb, default: '0};
    classify(id);
    in_flight++;
    if (write) begin
      aw_queue.push_back(id);
      w_queue.push_back(id);
      b_expect.push_back(id);
      if (tr[id].bus) begin
        sent_writes.push_back(id);
      end
      out_writes[addr] = out_writes.exists(addr) ? out_writes[addr] + 1 : 1;
    end else begin
      ar_queue.push_back(id);
      r_expect.push_back(id);
      out_reads[addr] = out_reads.exists(addr) ? out_reads[addr] + 1 : 1;
    end
    return id;
  endfunction

  function automatic time taken_at(transfer_t t);
    if (!t.write) begin
      return t.ar_at;
    end
    return t.aw_at > t.w_at ? t.aw_at : t.w_at;
  endfunction

  function automatic void finish_transfer(int id, logic [1:0] resp, logic [31:0] rdata);
    transfer_t t;
    bit ok;
    t = tr[id];
    t.done = 1;
    t.resp = resp;
    t.rdata = rdata;
    tr[id] = t;
    in_flight--;
    if (t.write) begin
      out_writes[t.addr]--;
    end else begin
      out_reads[t.addr]--;
    end

    // an access taken after a core reset asserts and before the host side has seen it completes
    // with SLVERR
    if (core_reset_before && taken_at(t) >= core_reset_fell && !t.pinned) begin
      if (taken_at(t) <= core_reset_fell + CORE_RESET_SEEN) begin
        t.exp_resp = SLVERR;
        t.exp_data = '0;
        t.either = 0;
        window_slverr++;
      end else begin
        window_after++;
      end
    end
    if (t.either && resp == SLVERR) begin
      either_slverr++;
    end

    if (t.pinned && t.on_bus != 0) begin
      $error("write %06h cut by a core reset reached the register bus", t.addr);
      errors++;
    end

    // a bus write answered OKAY reached the register bus exactly once
    if (t.write && t.bus && resp == OKAY && t.on_bus != 1) begin
      $error("write %06h of %08h answered OKAY after %0d register bus writes", t.addr, t.data,
             t.on_bus);
      errors++;
    end
    tr[id] = t;
    ok = (resp == t.exp_resp) && (t.write || rdata == t.exp_data);
    if (t.either && !ok) begin
      ok = (resp == SLVERR && (t.write || rdata == 0))
          || (!t.write && resp == OKAY && rdata == fresh_value(t.addr));
    end
    if (!ok && !t.directed) begin
      $error("%s %06h: resp %0d data %08h, expected resp %0d data %08h%s",
             t.write ? "write" : "read", t.addr, resp, rdata, t.exp_resp, t.exp_data,
             t.either ? " (or SLVERR)" : "");
      errors++;
    end
    if (!t.either && t.bus) begin
      expected_bus++;
    end
  endfunction

  // write address and data channels, independent of each other
  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      s_axi_awvalid <= 1'b0;
    end else begin
      bit busy;
      busy = s_axi_awvalid;
      if (s_axi_awvalid && s_axi_awready) begin
        int id;
        id = aw_queue.pop_front();
        tr[id].aw_at = $time;
        busy = 0;
        aw_gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 6) : 0;
      end
      if (!busy) begin
        if (aw_gap > 0) begin
          aw_gap--;
          s_axi_awvalid <= 1'b0;
        end else if (aw_queue.size() > 0) begin
          s_axi_awvalid <= 1'b1;
          s_axi_awaddr <= tr[aw_queue[0]].addr;
        end else begin
          s_axi_awvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      s_axi_wvalid <= 1'b0;
    end else begin
      bit busy;
      busy = s_axi_wvalid;
      if (s_axi_wvalid && s_axi_wready) begin
        int id;
        id = w_queue.pop_front();
        tr[id].w_at = $time;
        busy = 0;
        w_gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 8) : 0;
      end
      if (!busy) begin
        if (w_gap > 0) begin
          w_gap--;
          s_axi_wvalid <= 1'b0;
        end else if (w_queue.size() > 0) begin
          s_axi_wvalid <= 1'b1;
          s_axi_wdata <= tr[w_queue[0]].data;
          s_axi_wstrb <= tr[w_queue[0]].strb;
        end else begin
          s_axi_wvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      s_axi_arvalid <= 1'b0;
    end else begin
      bit busy;
      busy = s_axi_arvalid;
      if (s_axi_arvalid && s_axi_arready) begin
        int id;
        id = ar_queue.pop_front();
        tr[id].ar_at = $time;
        busy = 0;
        ar_gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 6) : 0;
      end
      if (!busy) begin
        if (ar_gap > 0) begin
          ar_gap--;
          s_axi_arvalid <= 1'b0;
        end else if (ar_queue.size() > 0) begin
          s_axi_arvalid <= 1'b1;
          s_axi_araddr <= tr[ar_queue[0]].addr;
        end else begin
          s_axi_arvalid <= 1'b0;
        end
      end
    end
  end

  // responses
  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      s_axi_bready <= 1'b0;
      s_axi_rready <= 1'b0;
    end else begin
      if (s_axi_bvalid && s_axi_bready) begin
        if (b_expect.size() == 0) begin
          $error("write response with no write outstanding");
          errors++;
        end else begin
          finish_transfer(b_expect.pop_front(), s_axi_bresp, '0);
        end
      end
      if (s_axi_rvalid && s_axi_rready) begin
        if (r_expect.size() == 0) begin
          $error("read response with no read outstanding");
          errors++;
        end else begin
          finish_transfer(r_expect.pop_front(), s_axi_rresp, s_axi_rdata);
        end
      end
      s_axi_bready <= $urandom_range(0, backpressure) != 0;
      s_axi_rready <= $urandom_range(0, backpressure) != 0;
    end
  end

  // the slave holds at most eight accesses taken and not yet answered
  longint aw_taken = 0;
  longint w_taken = 0;
  longint ar_taken = 0;
  longint answered = 0;
  longint most_taken = 0;
  longint held_accesses = 0;

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      aw_taken = 0;
      w_taken = 0;
      ar_taken = 0;
      answered = 0;
      held_accesses = 0;
    end else begin
      longint taken;
      aw_taken += s_axi_awvalid && s_axi_awready;
      w_taken += s_axi_wvalid && s_axi_wready;
      ar_taken += s_axi_arvalid && s_axi_arready;
      answered += (s_axi_bvalid && s_axi_bready) + (s_axi_rvalid && s_axi_rready);
      taken = (aw_taken < w_taken ? aw_taken : w_taken) + ar_taken - answered;
      held_accesses = taken;
      if (taken > most_taken) begin
        most_taken = taken;
      end
      if (taken > 8) begin
        $error("%0d accesses taken and not answered", taken);
        errors++;
      end
    end
  end

  // every register write on the bus is one that the host sent and that has not been seen yet
  function automatic void match_bus_write(logic [21:0] addr, logic [31:0] data);
    foreach (sent_writes[i]) begin
      int id;
      id = sent_writes[i];
      if (tr[id].addr == addr && tr[id].data == data) begin
        tr[id].on_bus++;
        bus_writes_matched++;
        sent_writes.delete(i);
        return;
      end
    end
    $error("register write %06h of %08h that the host did not send", addr, data);
    errors++;
  endfunction

  // register targets with random latency; target 1 holds the large windows. While hold_bus is
  // set, a target keeps its response until the flag falls and then answers on the next edge.
  int bus_requests = 0;
  logic [31:0] target_memory[logic [21:0]];
  bit hold_bus = 0;

  for (genvar t = 0; t < NUM_TARGETS; t++) begin : g_target
    int countdown;
    bit busy;
    stg_reg_req_t held;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_rsp_in[t] <= '0;
        busy = 0;
        if (t == 0) begin
          target_memory.delete();
        end
      end else begin
        reg_rsp_in[t] <= '0;
        if (reg_req.valid && ((reg_req.addr >= 22'h01_0000) == (t == 1))) begin
          if (busy) begin
            $error("target %0d got a request while one is open", t);
            errors++;
          end
          bus_requests++;
          held = reg_req;
          if (reg_req.write) begin
            match_bus_write(reg_req.addr, reg_req.wdata);
          end
          busy = held.addr != SILENT_ADDR;
          countdown = $urandom_range(0, 7) == 0 ? $urandom_range(20, 120) : $urandom_range(0, 12);
          if (hold_bus) begin
            countdown = 0;
          end
        end else if (busy) begin
          if (countdown == 0 && !hold_bus) begin
            busy = 0;
            reg_rsp_in[t].valid <= 1'b1;
            if (held.addr == TARGET_ERROR_ADDR) begin
              reg_rsp_in[t].error <= 1'b1;
            end else if (held.write) begin
              target_memory[held.addr] = held.wdata;
            end else begin
              reg_rsp_in[t].rdata <= target_memory.exists(held.addr) ? target_memory[held.addr]
                  : fresh_value(held.addr);
            end
          end else if (countdown != 0) begin
            countdown--;
          end
        end
      end
    end
  end

  // time source: runs at 3 ns a word or is held still
  bit time_run = 1;
  bit time_load = 0;
  stg_time_t time_load_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl <= '0;
      tl_next <= '{sec: 0, ns: 3};
    end else begin
      tl <= tl_next;
      if (time_load) begin
        tl_next <= time_load_value;
      end else if (time_run) begin
        tl_next <= time_plus(tl_next, 3);
      end
    end
  end

  // commit and interrupt monitors
  int strm_commits_seen = 0;
  stg_time_t strm_commit_last;
  int cal_commits_seen[P];
  stg_time_t cal_commit_last[P];

  always @(posedge clk) begin
    if (rst_n) begin
      if (strm_commit.valid) begin
        strm_commits_seen++;
        strm_commit_last = strm_commit.change;
      end
      for (int p = 0; p < P; p++) begin
        if (cal_commit[p].valid) begin
          cal_commits_seen[p]++;
          cal_commit_last[p] = cal_commit[p].change;
        end
      end
    end
  end

  task automatic host_cycles(int n);
    repeat (n) @(posedge clk_host);
    #1;
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (in_flight != 0 && guard < 20_000) begin
      host_cycles(1);
      guard++;
    end
    if (in_flight != 0) begin
      $error("%0d transfers never completed", in_flight);
      errors++;
    end
  endtask

  task automatic axi_write(logic [21:0] addr, logic [31:0] data, output logic [1:0] resp);
    int id;
    id = start(1, addr, data, 4'hF);
    tr[id].directed = 1;
    while (!tr[id].done) host_cycles(1);
    resp = tr[id].resp;
  endtask

  task automatic axi_read(logic [21:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int id;
    id = start(0, addr, 0, 4'hF);
    tr[id].directed = 1;
    while (!tr[id].done) host_cycles(1);
    data = tr[id].rdata;
    resp = tr[id].resp;
  endtask

  task automatic read_check(logic [21:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    logic [1:0] resp;
    axi_read(addr, data, resp);
    if (resp != OKAY || data !== expected) begin
      $error("%s: read %06h gave %08h resp %0d, expected %08h", what, addr, data, resp, expected);
      errors++;
    end
  endtask

  // random traffic over a pool of addresses
  logic [21:0] pool[$];
  logic [21:0] quiet_pool[$];

  task automatic random_traffic(int count, bit quiet);
    for (int i = 0; i < count; i++) begin
      logic [21:0] addr;
      bit write;
      logic [3:0] strb;
      int tries = 0;
      while (in_flight >= MAX_IN_FLIGHT) host_cycles(1);
      do begin
        addr = quiet ? quiet_pool[$urandom_range(0, quiet_pool.size() - 1)]
            : pool[$urandom_range(0, pool.size() - 1)];
        write = $urandom_range(0, 1);
        tries++;
      end while (((write && out_reads.exists(addr) && out_reads[addr] > 0)
          || (!write && out_writes.exists(addr) && out_writes[addr] > 0)) && tries < 50);
      if (tries >= 50) begin
        host_cycles(1);
        continue;
      end
      strb = (!quiet && $urandom_range(0, 15) == 0) ? 4'($urandom_range(0, 14)) : 4'hF;
      void'(start(write, addr, $urandom, strb));
      if ($urandom_range(0, 2) == 0) begin
        host_cycles($urandom_range(1, 4));
      end
    end
  endtask

  // model follows the targets and clears the globals after a reset
  task automatic resync_model(bit core_reset);
    model.delete();
    foreach (target_memory[addr]) begin
      model[addr] = target_memory[addr];
    end
    if (!core_reset) begin
      model[G_SCRATCH] = u_dut.u_core.scratch;
      model[G_IRQ_ENABLE] = 32'(u_dut.u_core.irq_enable);
    end
  endtask

  task automatic abandon_host_side();
    foreach (tr[id]) begin
      if (!tr[id].done) begin
        tr[id].done = 1;
        tr[id].aborted = 1;
      end
    end
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_expect.delete();
    r_expect.delete();
    out_writes.delete();
    out_reads.delete();
    in_flight = 0;
  endtask

  // a write and a read presented in the first host cycle after a reset ends
  task automatic first_cycle_access(output int write_id, output int read_id);
    logic [21:0] addr;
    // an address that random traffic never uses, so its order against that traffic is free
    addr = WIN_PTC_BASE + 22'h080 + 22'(4 * $urandom_range(0, 7));
    write_id = start(1, addr, $urandom, 4'hF);
    read_id = start(0, WIN_CAL_CTRL_BASE + 22'h010, 0, 4'hF);
    s_axi_awvalid = 1'b1;
    s_axi_awaddr = tr[write_id].addr;
    s_axi_wvalid = 1'b1;
    s_axi_wdata = tr[write_id].data;
    s_axi_wstrb = 4'hF;
    s_axi_arvalid = 1'b1;
    s_axi_araddr = tr[read_id].addr;
  endtask

  int first_cycle_ok = 0;

  task automatic check_first_cycle(int write_id, int read_id, string what);
    while (!tr[write_id].done || !tr[read_id].done) host_cycles(1);
    if (tr[write_id].resp != tr[write_id].exp_resp || tr[read_id].resp != tr[read_id].exp_resp)
        begin
      $error("%s: first-cycle access failed (write %0d, read %0d)", what, tr[write_id].resp,
             tr[read_id].resp);
      errors++;
    end
    first_cycle_ok += (tr[write_id].resp == OKAY) + (tr[read_id].resp == OKAY);
  endtask

  task automatic host_reset_test(int hold);
    int write_id;
    int read_id;
    fork
      random_traffic(40, 1);
    join_none
    host_cycles($urandom_range(5, 60));
    #($urandom_range(1, 900));
    rst_host_n = 1'b0;
    disable fork;
    abandon_host_side();
    host_cycles(hold);
    // the core must keep every bus request whole while the host is down
    @(posedge clk_host);
    #1;
    first_cycle_access(write_id, read_id);
    rst_host_n = 1'b1;
    check_first_cycle(write_id, read_id, "host reset");
    wait_idle();
    repeat (400) @(posedge clk);
    resync_model(0);
  endtask

  int core_resets = 0;
  int core_resets_with_traffic = 0;
  int core_resets_with_valid = 0;
  int held_over = 0;
  int cut_by_reset = 0;

  // At the core reset, an access not yet taken completes normally after the release, against the
  // cleared targets, unless it is taken before the host side has seen the reset. One taken and not
  // answered fails, unless the core answered it before its reset. A pinned access is one that the
  // core cannot have answered.
  task automatic classify_at_core_reset();
    bit waiting[int];
    foreach (aw_queue[i]) waiting[aw_queue[i]] = 1;
    foreach (w_queue[i]) waiting[w_queue[i]] = 1;
    foreach (ar_queue[i]) waiting[ar_queue[i]] = 1;
    foreach (tr[id]) begin
      if (tr[id].done) begin
        continue;
      end
      if (waiting.exists(id)) begin
        held_over++;
        if (!tr[id].write && tr[id].exp_resp == OKAY) begin
          tr[id].exp_data = fresh_value(tr[id].addr);
        end
      end else if (tr[id].pinned) begin
        cut_by_reset++;
        tr[id].exp_resp = SLVERR;
        tr[id].exp_data = '0;
      end else begin
        cut_by_reset++;
        tr[id].either = 1;
      end
    end
  endtask

  task automatic core_reset_test(int hold_core_cycles, bit presented);
    int write_id;
    int read_id;
    fork
      random_traffic(40, 1);
    join_none
    host_cycles($urandom_range(5, 60));
    disable fork;

    // either every transfer is taken by the slave, or the reset meets valids still waiting
    if (!presented) begin
      while (aw_queue.size() != 0 || w_queue.size() != 0 || ar_queue.size() != 0) host_cycles(1);
    end
    @(posedge clk);
    #($urandom_range(1, 200));
    // keep the reset off the host clock edges, where the channel models would race it
    if ($time % 500 == 0) begin
      #1;
    end
    rst_n = 1'b0;
    core_resets++;
    if (in_flight > 0) begin
      core_resets_with_traffic++;
    end
    if (s_axi_awvalid || s_axi_wvalid || s_axi_arvalid) begin
      core_resets_with_valid++;
    end
    classify_at_core_reset();

    repeat (hold_core_cycles) @(posedge clk);

    // release, with an access waiting in the first cycle when none is left over
    #1;
    if (!presented) begin
      first_cycle_access(write_id, read_id);
    end
    rst_n = 1'b1;
    if (!presented) begin
      check_first_cycle(write_id, read_id, "core reset");
    end
    wait_idle();
    resync_model(1);
  endtask

  // No ready while the host domain is in reset, on both host clock edges and just after the
  // reset asserts. The host side sees a core reset within three host cycles, and its ready signals
  // stay low from then until the crossing is back, at the least while the core is in reset.
  time host_reset_fell = 0;
  int ready_checks_at_fall = 0;
  int ready_checks_host_reset = 0;
  int ready_checks_at_edge = 0;

  function automatic void check_ready_low(string when);
    if ((s_axi_awready !== 1'b0) || (s_axi_wready !== 1'b0) || (s_axi_arready !== 1'b0)) begin
      $error("ready %0b%0b%0b %s, core reset %0b, host reset %0b", s_axi_awready, s_axi_wready,
             s_axi_arready, when, !rst_n, !rst_host_n);
      errors++;
    end
  endfunction

  always @(negedge rst_host_n) begin
    host_reset_fell = $time;
    #1;
    if (!rst_host_n) begin
      check_ready_low("just after the host reset asserted");
    end
  end

  int core_falls = 0;

  always @(negedge rst_n) begin
    if (rst_host_n) begin
      core_reset_fell = $time;
      core_reset_before = 1;
      core_falls++;
      #(CORE_RESET_SEEN);
      if (rst_host_n) begin
        check_ready_low("three host cycles after the core reset asserted");
        ready_checks_at_fall++;
      end else begin
        ready_checks_host_reset++;
      end
    end
  end

  // Checked a unit after each host clock edge, so that a host reset falling at the edge has acted,
  // and after the other events of that time, so that a reset falling then is already recorded.
  always @(clk_host) begin
    #1;
    #0;
    if ((!rst_host_n && $time > host_reset_fell)
        || (!rst_n && core_reset_before && $time >= core_reset_fell + CORE_RESET_SEEN)) begin
      check_ready_low("at a host clock edge in reset");
      ready_checks_at_edge += !rst_n && rst_host_n;
    end
  end

  // Host cycles from the later release until a ready signal rises. The limit is the
  // specification's and also covers the reset synchronizers and metastability, which this
  // testbench leaves out. A ready still high before the host side must have seen a core reset
  // belongs to the crossing from before that reset.
  localparam int READY_LIMIT = 17;
  time released_at = 0;
  bit ready_waiting = 0;
  int ready_wait = 0;
  int ready_releases = 0;
  int ready_measured = 0;
  int ready_cut = 0;
  int ready_full = 0;
  int ready_longest = 0;

  always @(posedge rst_n or posedge rst_host_n) begin
    if ($time > 0 && rst_n && rst_host_n) begin
      released_at = $time;
      ready_waiting = 1;
      ready_wait = 0;
      ready_releases++;
    end
  end

  always @(negedge rst_n or negedge rst_host_n) begin
    if (ready_waiting) begin
      ready_waiting = 0;
      ready_cut++;
    end
  end

  always @(posedge clk_host) begin
    time edge_at;
    edge_at = $time;
    #1;
    #0;
    if (ready_waiting && edge_at > released_at) begin
      ready_wait++;
      if ((s_axi_awready || s_axi_wready || s_axi_arready)
          && !(core_reset_before && $time < core_reset_fell + CORE_RESET_SEEN)) begin
        ready_measured++;
        if (ready_wait > ready_longest) begin
          ready_longest = ready_wait;
        end
        ready_waiting = 0;
      end else if (ready_wait >= READY_LIMIT) begin
        // eight accesses held keep every ready low whether or not the crossing is back
        if (held_accesses >= 8) begin
          ready_full++;
        end else begin
          $error("no ready %0d host cycles after the later release", ready_wait);
          errors++;
        end
        ready_waiting = 0;
      end
    end
  end

  // A core reset placed at offset units from a host clock edge. A bus read is held by its target
  // and a write waits behind it, so the core can answer neither, and a read is presented as the
  // reset asserts.
  int near_edge_core_resets = 0;
  int near_edge_host_resets = 0;
  int near_edge_bus_writes = 0;

  task automatic core_reset_near_edge(int offset, int hold_core_cycles);
    localparam logic [21:0] HeldAddr = WIN_PTC_BASE + 22'h10;
    int held_read;
    int queued_write;
    int write_id;
    int read_id;
    int waited;

    hold_bus = 1;
    held_read = start(0, HeldAddr, 0, 4'hF);
    tr[held_read].pinned = 1;
    waited = 0;
    while (!(reg_req.valid && reg_req.addr == HeldAddr) && waited < 10_000) begin
      @(negedge clk);
      waited++;
    end
    queued_write = start(1, WIN_CAL_CTRL_BASE + 22'h44, $urandom, 4'hF);
    tr[queued_write].pinned = 1;
    while (taken_at(tr[queued_write]) == 0 && waited < 10_000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 10_000) begin
      $error("near-edge core reset: accesses never reached the core");
      errors++;
    end
    void'(start(0, WIN_DESC_BASE + 22'h100, 0, 4'hF));

    @(posedge clk_host);
    #(1000 + offset);
    rst_n = 1'b0;
    near_edge_core_resets++;
    classify_at_core_reset();
    // a reset falling at a core clock edge is held past the next one, as its synchronizer would
    #1;
    repeat (hold_core_cycles) @(posedge clk);
    #1;
    hold_bus = 0;
    first_cycle_access(write_id, read_id);
    rst_n = 1'b1;
    check_first_cycle(write_id, read_id, "core reset near a host edge");
    wait_idle();
    resync_model(1);
  endtask

  // a host reset placed at offset units from a core clock edge, in traffic of bus accesses
  task automatic host_reset_near_edge(int offset, int hold);
    int write_id;
    int read_id;
    int bus_before;
    bus_before = bus_writes_matched;
    fork
      random_traffic(40, 1);
    join_none
    host_cycles($urandom_range(5, 40));
    @(posedge clk);
    #(256 + offset);
    rst_host_n = 1'b0;
    near_edge_host_resets++;
    disable fork;
    abandon_host_side();
    host_cycles(hold);
    @(posedge clk_host);
    #1;
    first_cycle_access(write_id, read_id);
    rst_host_n = 1'b1;
    check_first_cycle(write_id, read_id, "host reset near a core edge");
    wait_idle();
    repeat (400) @(posedge clk);
    near_edge_bus_writes += bus_writes_matched - bus_before;
    resync_model(0);
  endtask

  // Resets of both domains within a few host cycles of each other, in either order, each short, in
  // traffic of bus accesses. The host reset loses every access in flight.
  int both_resets = 0;

  task automatic both_resets_close(bit core_first, int gap);
    int write_id;
    int read_id;
    fork
      random_traffic(40, 1);
    join_none
    host_cycles($urandom_range(5, 30));
    @(posedge clk_host);
    #($urandom_range(1, 999));
    if (core_first) begin
      rst_n = 1'b0;
      #(gap);
      rst_host_n = 1'b0;
    end else begin
      rst_host_n = 1'b0;
      #(gap);
      rst_n = 1'b0;
    end
    both_resets++;
    disable fork;
    abandon_host_side();
    #1;
    repeat ($urandom_range(1, 3)) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk_host);
    #1;
    first_cycle_access(write_id, read_id);
    rst_host_n = 1'b1;
    check_first_cycle(write_id, read_id, "resets of both domains");
    wait_idle();
    repeat (400) @(posedge clk);
    resync_model(1);
  endtask

  // A second short reset of one domain just after the other domain's side of a crossing fifo has
  // taken the new offer of the first. That side then runs on an offer already withdrawn.
  int offer_resets = 0;
  int withdrawn_offer_runs = 0;
  bit offer_watch = 0;
  bit offer_watch_core = 0;

  always @(posedge clk_host) begin
    if (offer_watch && (offer_watch_core
        ? (u_dut.u_rsp_fifo.rd_state == 2'b11 && u_dut.u_rsp_fifo.wr_state == 2'b00)
        : (u_dut.u_req_fifo.rd_state == 2'b11 && u_dut.u_req_fifo.wr_state == 2'b00))) begin
      withdrawn_offer_runs++;
      offer_watch = 0;
    end
  end

  task automatic reset_after_offer(bit core);
    int write_id;
    int read_id;

    // first reset, with nothing in flight
    wait_idle();
    @(posedge clk_host);
    #1;
    if (core) begin
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #1;
      rst_n = 1'b1;
    end else begin
      rst_host_n = 1'b0;
      abandon_host_side();
      host_cycles(2);
      rst_host_n = 1'b1;
    end

    // the first synchronizer stage of the reading side takes the new offer
    if (core) begin
      while (u_dut.u_rsp_fifo.u_offer_to_rd.chain[0] !== 1'b1) @(posedge clk_host);
      #($urandom_range(1, 255));
    end else begin
      while (u_dut.u_req_fifo.u_offer_to_rd.chain[0] !== 1'b1) @(posedge clk);
      #($urandom_range(1, 127));
    end

    // second reset, with an access presented in the first cycle after it
    offer_watch_core = core;
    offer_watch = 1;
    if (core) begin
      rst_n = 1'b0;
      core_resets++;
      classify_at_core_reset();
      repeat (2) @(posedge clk);
    end else begin
      rst_host_n = 1'b0;
      abandon_host_side();
      @(posedge clk_host);
    end
    #1;
    first_cycle_access(write_id, read_id);
    if (core) begin
      rst_n = 1'b1;
    end else begin
      rst_host_n = 1'b1;
    end
    offer_resets++;
    check_first_cycle(write_id, read_id, core ? "core reset after an offer" :
                      "host reset after an offer");
    offer_watch = 0;
    wait_idle();
    repeat (400) @(posedge clk);
    resync_model(core);
  endtask

  // commit engine: change time against tl + lookahead with the clock held
  task automatic hold_time(stg_time_t value);
    @(negedge clk);
    time_run = 0;
    time_load = 1;
    time_load_value = value;
    @(negedge clk);
    time_load = 0;
    @(negedge clk);
  endtask

  task automatic write_ok(logic [21:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    if (resp != OKAY) begin
      $error("write %06h of %08h answered %0d", addr, data, resp);
      errors++;
    end
  endtask

  task automatic write_time(logic [21:0] base, stg_time_t value);
    write_ok(base + 22'(G_STRM_CHANGE_SEC_HI - G_STRM_CHANGE_SEC_HI), 32'(value.sec[47:32]));
    write_ok(base + 22'(G_STRM_CHANGE_SEC_LO - G_STRM_CHANGE_SEC_HI), value.sec[31:0]);
    write_ok(base + 22'(G_STRM_CHANGE_NS - G_STRM_CHANGE_SEC_HI), value.ns);
  endtask

  function automatic logic [31:0] status_word(logic [1:0] state, logic [2:0] reason, bit pending);
    return (32'(pending) << 8) | (32'(reason) << 4) | 32'(state);
  endfunction

  task automatic strm_commit_case(stg_time_t change, logic [1:0] state, logic [2:0] reason,
                                  bit pending_after, string what);
    int seen_before;
    seen_before = strm_commits_seen;
    write_time(22'(G_STRM_CHANGE_SEC_HI), change);
    write_ok(22'(G_STRM_COMMIT), 1);
    host_cycles(2);
    read_check(22'(G_STRM_STATUS), status_word(state, reason, pending_after), what);
    if (state == CS_PENDING) begin
      if (strm_commits_seen != seen_before + 1 || strm_commit_last != change) begin
        $error("%s: stream commit pulse missing or with the wrong time", what);
        errors++;
      end
    end else if (strm_commits_seen != seen_before) begin
      $error("%s: refused stream commit still pulsed", what);
      errors++;
    end
    if (strm_pending != pending_after) begin
      $error("%s: strm_pending %0d", what, strm_pending);
      errors++;
    end
  endtask

  task automatic cal_commit_case(int port, stg_time_t change, logic [1:0] state, logic [2:0] reason,
                                 bit pending_after, string what);
    int seen_before;
    logic [21:0] base;
    base = 22'(G_CAL_COMMIT_BASE + port * G_CAL_COMMIT_STRIDE);
    seen_before = cal_commits_seen[port];
    write_ok(base + 22'(G_CAL_CHANGE_SEC_HI), 32'(change.sec[47:32]));
    write_ok(base + 22'(G_CAL_CHANGE_SEC_LO), change.sec[31:0]);
    write_ok(base + 22'(G_CAL_CHANGE_NS), change.ns);
    write_ok(base + 22'(G_CAL_COMMIT), 1);
    host_cycles(2);
    read_check(base + 22'(G_CAL_STATUS), status_word(state, reason, pending_after), what);
    if (state == CS_PENDING) begin
      if (cal_commits_seen[port] != seen_before + 1 || cal_commit_last[port] != change) begin
        $error("%s: calendar commit pulse missing or with the wrong time", what);
        errors++;
      end
    end else if (cal_commits_seen[port] != seen_before) begin
      $error("%s: refused calendar commit still pulsed", what);
      errors++;
    end
    if (cal_pending[port] != pending_after) begin
      $error("%s: cal_pending %0d", what, cal_pending[port]);
      errors++;
    end
  endtask

  task automatic pulse_strm_done();
    @(negedge clk);
    strm_commit_done = 1'b1;
    @(negedge clk);
    strm_commit_done = 1'b0;
    host_cycles(2);
  endtask

  task automatic pulse_cal_done(int port);
    @(negedge clk);
    cal_commit_done[port] = 1'b1;
    @(negedge clk);
    cal_commit_done = '0;
    host_cycles(2);
  endtask

  task automatic irq_expect(logic [IRQ_BITS-1:0] status, bit line, string what);
    host_cycles(3);
    read_check(22'(G_IRQ_STATUS), 32'(status), what);
    if (irq != line) begin
      $error("%s: irq %0d, expected %0d", what, irq, line);
      errors++;
    end
  endtask

  // step done: set when the last busy port ends, kept over a clear that meets it
  task automatic step_irq_tests();
    logic [IRQ_BITS-1:0] done_bit;
    int waited;
    done_bit = IRQ_BITS'(1 << IRQ_STEP_DONE);
    irq_expect('0, 0, "no step interrupt before any step");

    @(negedge clk);
    step_busy = 4'b0101;
    repeat (3) @(negedge clk);
    step_busy[0] = 1'b0;
    repeat (2) @(negedge clk);
    step_busy[3] = 1'b1;
    repeat (2) @(negedge clk);
    step_busy[2] = 1'b0;
    irq_expect('0, 0, "one port still busy");
    @(negedge clk);
    step_busy[3] = 1'b0;
    irq_expect(done_bit, 1, "last port ended");
    @(negedge clk);
    step_busy[1] = 1'b1;
    repeat (4) @(negedge clk);
    step_busy[1] = 1'b0;
    irq_expect(done_bit, 1, "second sequence while the bit is set");
    write_ok(22'(G_IRQ_STATUS), 32'(done_bit));
    irq_expect('0, 0, "step done cleared");

    // a one-cycle sequence
    @(negedge clk);
    step_busy = 4'b1000;
    @(negedge clk);
    step_busy = '0;
    irq_expect(done_bit, 1, "one-cycle sequence");
    write_ok(22'(G_IRQ_STATUS), 32'(done_bit));
    irq_expect('0, 0, "cleared again");

    // the fall and a clearing write in the same core cycle
    @(negedge clk);
    step_busy = 4'b0010;
    fork
      write_ok(22'(G_IRQ_STATUS), 32'(done_bit));
      begin
        waited = 0;
        while (!(u_dut.u_core.local_write && 32'(u_dut.u_core.offset) == G_IRQ_STATUS)
               && waited < 10_000) begin
          @(negedge clk);
          waited++;
        end
        if (waited >= 10_000) begin
          $error("clearing write never reached the core");
          errors++;
        end
        step_busy = '0;
      end
    join
    irq_expect(done_bit, 1, "fall meets a clear");
    write_ok(22'(G_IRQ_STATUS), 32'(done_bit));
    irq_expect('0, 0, "step done cleared at the end");
  endtask

  // calendar commits against a replay of the same port
  task automatic replay_commit_tests();
    stg_time_t now;
    stg_time_t floor;
    stg_time_t past;
    logic [IRQ_BITS-1:0] irq_status;
    int seen_before;

    now = '{sec: 48'h0000_0003_0000, ns: 250_000_000};
    hold_time(now);
    floor = time_plus(now, CFG.lookahead_ns);
    past = time_minus(now, 1);
    cal_admin_ok = '1;
    write_ok(22'(G_IRQ_STATUS), IRQ_ALL);
    irq_status = '0;
    seen_before = cal_commits_seen.sum();
    for (int p = 0; p < P; p++) begin
      rp_active = '0;
      cal_admin_nonzero = '0;
      rp_active[p] = 1'b1;
      cal_admin_nonzero[p] = 1'b1;
      cal_commit_case(p, floor, CS_REFUSED, CR_REPLAY, 0, "calendar with entries while replaying");
      cal_commit_case(p, past, CS_REFUSED, CR_TIME, 0, "time ranks above the replay");
      cal_admin_ok[p] = 1'b0;
      cal_commit_case(p, floor, CS_REFUSED, CR_PARAM, 0, "parameters rank above the replay");
      cal_admin_ok[p] = 1'b1;

      // another port's replay or calendar does not count
      rp_active = ~(P'(1) << p);
      cal_admin_nonzero = '1;
      cal_commit_case(p, floor, CS_PENDING, CR_NONE, 1, "replay on the other ports only");
      rp_active[p] = 1'b1;
      cal_commit_case(p, floor, CS_REFUSED, CR_BUSY, 1, "busy ranks above the replay");
      pulse_cal_done(p);

      // an empty calendar may be committed beside a replay
      cal_admin_nonzero[p] = 1'b0;
      cal_commit_case(p, floor, CS_PENDING, CR_NONE, 1, "empty calendar while replaying");
      pulse_cal_done(p);

      // the refusal follows rp_active, which falls when the replay has ended
      rp_active[p] = 1'b0;
      cal_admin_nonzero[p] = 1'b1;
      cal_commit_case(p, floor, CS_PENDING, CR_NONE, 1, "calendar after the replay ended");
      pulse_cal_done(p);
      irq_status |= IRQ_BITS'((1 << (IRQ_CAL_DONE + p)) | (1 << (IRQ_CAL_REFUSED + p)));
    end
    rp_active = '0;
    cal_admin_nonzero = '0;
    irq_expect(irq_status, 1, "calendar interrupts beside replays");
    if (cal_commits_seen.sum() != seen_before + 3 * P) begin
      $error("replay commit cases: %0d calendar commit pulses, expected %0d",
             cal_commits_seen.sum() - seen_before, 3 * P);
      errors++;
    end
    write_ok(22'(G_IRQ_STATUS), IRQ_ALL);
    irq_expect('0, 0, "replay commit interrupts cleared");
    time_run = 1;
  endtask

  // one-cycle end event of a port's replay: 0 done, 1 stopped, 2 error
  task automatic pulse_replay_event(int port, int kind);
    @(negedge clk);
    rp_done_evt[port] = (kind == 0);
    rp_stopped_evt[port] = (kind == 1);
    rp_error_evt[port] = (kind == 2);
    @(negedge clk);
    rp_done_evt = '0;
    rp_stopped_evt = '0;
    rp_error_evt = '0;
  endtask

  function automatic logic [IRQ_BITS-1:0] replay_bit(int port, int kind);
    int base;
    base = (kind == 0) ? IRQ_RP_DONE : (kind == 1) ? IRQ_RP_STOPPED : IRQ_RP_ERROR;
    return IRQ_BITS'(1) << (base + port);
  endfunction

  // replay end events set their bits, each cleared alone, and an event meeting a clear stays set
  task automatic replay_irq_tests();
    logic [IRQ_BITS-1:0] all_bits;
    logic [IRQ_BITS-1:0] one;
    int waited;

    write_ok(22'(G_IRQ_ENABLE), IRQ_ALL);
    write_ok(22'(G_IRQ_STATUS), IRQ_ALL);
    irq_expect('0, 0, "no replay interrupt before any event");
    all_bits = '0;
    for (int p = 0; p < P; p++) begin
      for (int kind = 0; kind < 3; kind++) begin
        one = replay_bit(p, kind);
        pulse_replay_event(p, kind);
        all_bits |= one;
        irq_expect(all_bits, 1, $sformatf("replay event %0d of port %0d", kind, p));
      end
    end
    if (all_bits != IRQ_BITS'(32'hFF_F000)) begin
      $error("replay interrupt bits %06h, expected ff_f000", all_bits);
      errors++;
    end

    // each bit is cleared alone, and a disabled bit raises no line
    for (int p = 0; p < P; p++) begin
      for (int kind = 0; kind < 3; kind++) begin
        one = replay_bit(p, kind);
        @(negedge clk);
        rp_done_evt = '1;
        rp_stopped_evt = '1;
        rp_error_evt = '1;
        @(negedge clk);
        rp_done_evt = '0;
        rp_stopped_evt = '0;
        rp_error_evt = '0;
        irq_expect(all_bits, 1, "every replay event at once");
        write_ok(22'(G_IRQ_ENABLE), 32'(all_bits & ~one));
        write_ok(22'(G_IRQ_STATUS), 32'(~one));
        irq_expect(one, 0, $sformatf("only replay event %0d of port %0d, disabled", kind, p));
        write_ok(22'(G_IRQ_ENABLE), 32'(one));
        irq_expect(one, 1, $sformatf("only replay event %0d of port %0d, enabled", kind, p));
        write_ok(22'(G_IRQ_STATUS), 32'(one));
        irq_expect('0, 0, $sformatf("replay event %0d of port %0d cleared", kind, p));
      end
    end
    write_ok(22'(G_IRQ_ENABLE), IRQ_ALL);

    // the event in the cycle of the clearing write keeps its bit
    for (int p = 0; p < P; p++) begin
      for (int kind = 0; kind < 3; kind++) begin
        one = replay_bit(p, kind);
        pulse_replay_event(p, kind);
        irq_expect(one, 1, "replay bit set before the meeting clear");
        fork
          write_ok(22'(G_IRQ_STATUS), 32'(one));
          begin
            waited = 0;
            while (!(u_dut.u_core.local_write && 32'(u_dut.u_core.offset) == G_IRQ_STATUS)
                   && waited < 10_000) begin
              @(negedge clk);
              waited++;
            end
            if (waited >= 10_000) begin
              $error("clearing write never reached the core");
              errors++;
            end
            rp_done_evt[p] = (kind == 0);
            rp_stopped_evt[p] = (kind == 1);
            rp_error_evt[p] = (kind == 2);
            @(negedge clk);
            rp_done_evt = '0;
            rp_stopped_evt = '0;
            rp_error_evt = '0;
          end
        join
        irq_expect(one, 1, $sformatf("replay event %0d of port %0d meets a clear", kind, p));
        write_ok(22'(G_IRQ_STATUS), 32'(one));
        irq_expect('0, 0, "replay bit cleared after the meeting");
      end
    end

    // G_IRQ_ENABLE holds every bit of the status and no more
    write_ok(22'(G_IRQ_ENABLE), 32'hFFFF_FFFF);
    read_check(22'(G_IRQ_ENABLE), IRQ_ALL, "interrupt enable width");
    write_ok(22'(G_IRQ_ENABLE), IRQ_ALL);
  endtask

  task automatic commit_tests();
    stg_time_t now;
    stg_time_t floor;
    stg_time_t below;
    stg_time_t above;
    stg_time_t past;
    logic [1:0] resp;
    logic [IRQ_BITS-1:0] irq_status;

    // held at 999,998,000 ns so the floor carries into the next second
    now = '{sec: 48'h0000_0001_0002, ns: 999_998_000};
    hold_time(now);
    floor = time_plus(now, CFG.lookahead_ns);
    below = time_minus(floor, 1);
    above = time_plus(floor, 1);
    past = time_minus(now, 500_000_000);
    write_ok(22'(G_IRQ_STATUS), IRQ_ALL);
    write_ok(22'(G_IRQ_ENABLE), IRQ_ALL);

    strm_commit_case(below, CS_REFUSED, CR_TIME, 0, "stream one ns inside the lookahead");
    strm_commit_case(past, CS_REFUSED, CR_TIME, 0, "stream change time past");
    irq_status = IRQ_BITS'(1 << IRQ_STRM_REFUSED);
    irq_expect(irq_status, 1, "stream refused interrupt");
    strm_commit_case(floor, CS_PENDING, CR_NONE, 1, "stream exactly at tl + lookahead");
    strm_commit_case(above, CS_REFUSED, CR_BUSY, 1, "stream commit while pending");
    strm_commit_case(past, CS_REFUSED, CR_BUSY, 1, "busy ranks above a past time");
    pulse_strm_done();
    read_check(22'(G_STRM_STATUS), status_word(CS_DONE, CR_NONE, 0), "stream done");
    irq_status |= IRQ_BITS'(1 << IRQ_STRM_DONE);
    irq_expect(irq_status, 1, "stream done interrupt");
    strm_commit_case(above, CS_PENDING, CR_NONE, 1, "stream one ns above the floor");
    pulse_strm_done();

    for (int p = 0; p < P; p++) begin
      cal_admin_ok = '1;
      cal_commit_case(p, below, CS_REFUSED, CR_TIME, 0, "calendar inside the lookahead");
      cal_admin_ok[p] = 1'b0;
      cal_commit_case(p, floor, CS_REFUSED, CR_PARAM, 0, "calendar parameters out of range");
      cal_commit_case(p, past, CS_REFUSED, CR_TIME, 0, "time ranks above parameters");
      cal_admin_ok[p] = 1'b1;
      cal_commit_case(p, floor, CS_PENDING, CR_NONE, 1, "calendar exactly at the floor");
      cal_admin_ok[p] = 1'b0;
      cal_commit_case(p, above, CS_REFUSED, CR_BUSY, 1, "calendar commit while pending");
      cal_admin_ok[p] = 1'b1;
      pulse_cal_done(p);
      read_check(22'(G_CAL_COMMIT_BASE + p * G_CAL_COMMIT_STRIDE + G_CAL_STATUS),
                 status_word(CS_DONE, CR_NONE, 0), "calendar done");
      cal_commit_case(p, above, CS_PENDING, CR_NONE, 1, "calendar one ns above the floor");
      pulse_cal_done(p);
      irq_status |= IRQ_BITS'((1 << (IRQ_CAL_DONE + p)) | (1 << (IRQ_CAL_REFUSED + p)));
    end
    irq_expect(irq_status, 1, "calendar interrupts");

    // interrupt enable, write one to clear, and the timestamp level
    write_ok(22'(G_IRQ_ENABLE), 32'(1 << IRQ_TS));
    irq_expect(irq_status, 0, "disabled interrupts");
    @(negedge clk);
    ts_event = 1'b1;
    irq_expect(irq_status | IRQ_BITS'(1 << IRQ_TS), 1, "timestamp level");
    write_ok(22'(G_IRQ_STATUS), IRQ_ALL);
    irq_expect(IRQ_BITS'(1 << IRQ_TS), 1, "timestamp level survives a clear");
    @(negedge clk);
    ts_event = 1'b0;
    irq_expect('0, 0, "all clear");
    write_ok(22'(G_IRQ_ENABLE), IRQ_ALL);

    // unmapped and read-only global words
    axi_write(22'(G_CAL_COMMIT_BASE + P * G_CAL_COMMIT_STRIDE), 0, resp);
    if (resp != SLVERR) begin
      $error("calendar commit of a port past the configuration accepted");
      errors++;
    end
    axi_write(22'(G_STRM_STATUS), 0, resp);
    if (resp != SLVERR) begin
      $error("write to a status register accepted");
      errors++;
    end
    axi_write(22'(G_STRM_CHANGE_NS), 1_000_000_000, resp);
    if (resp != SLVERR) begin
      $error("change time of 10^9 ns accepted");
      errors++;
    end

    // a change time is checked in [29:0], and bits [31:30] are ignored on write and read as zero
    for (int p = -1; p < P; p++) begin
      logic [21:0] ns_addr;
      ns_addr = p < 0 ? 22'(G_STRM_CHANGE_NS)
          : 22'(G_CAL_COMMIT_BASE + p * G_CAL_COMMIT_STRIDE + G_CAL_CHANGE_NS);
      write_ok(ns_addr, 32'hC000_0000 | 32'd999_999_999);
      read_check(ns_addr, 32'd999_999_999, "change time with bits [31:30] set");
      write_ok(ns_addr, 32'h4000_0000 | 32'd7);
      read_check(ns_addr, 32'd7, "change time with bit 30 set");
      axi_write(ns_addr, 32'h8000_0000 | 32'd1_000_000_000, resp);
      if (resp != SLVERR) begin
        $error("change time of 10^9 ns with bit 31 set accepted at %06h", ns_addr);
        errors++;
      end
      read_check(ns_addr, 32'd7, "change time kept after a refused write");
    end
    if (cal_commits_seen.sum() != 2 * P || strm_commits_seen != 2) begin
      $error("commit pulses: %0d calendar, %0d stream", cal_commits_seen.sum(), strm_commits_seen);
      errors++;
    end
    time_run = 1;
  endtask

  // commit request against the completion of the pending commit of its kind
  longint core_cycle = 0;
  bit [2:0] orders_met[P+1];
  int order_count[longint];

  always @(posedge clk) begin
    core_cycle <= core_cycle + 1;
  end

  task automatic commit_meets_done(bit stream, int port, int delay, stg_time_t change);
    logic [21:0] commit_addr;
    logic [21:0] status_addr;
    logic [21:0] held_addr;
    logic [IRQ_BITS-1:0] done_bit;
    logic [IRQ_BITS-1:0] refused_bit;
    logic [31:0] status_expected;
    logic [IRQ_BITS-1:0] irq_expected;
    int read_id;
    int write_id;
    int pulses_before;
    int pulses;
    int waited;
    longint request_cycle;
    longint done_cycle;
    longint order;
    bit pending_after_request;
    bit pending_expected;
    bit pending_now;
    string what;

    if (stream) begin
      commit_addr = 22'(G_STRM_COMMIT);
      status_addr = 22'(G_STRM_STATUS);
      done_bit = IRQ_BITS'(1 << IRQ_STRM_DONE);
      refused_bit = IRQ_BITS'(1 << IRQ_STRM_REFUSED);
      strm_commit_case(change, CS_PENDING, CR_NONE, 1, "stream commit to be met");
    end else begin
      commit_addr = 22'(G_CAL_COMMIT_BASE + port * G_CAL_COMMIT_STRIDE + G_CAL_COMMIT);
      status_addr = 22'(G_CAL_COMMIT_BASE + port * G_CAL_COMMIT_STRIDE + G_CAL_STATUS);
      done_bit = IRQ_BITS'(1 << (IRQ_CAL_DONE + port));
      refused_bit = IRQ_BITS'(1 << (IRQ_CAL_REFUSED + port));
      cal_commit_case(port, change, CS_PENDING, CR_NONE, 1, "calendar commit to be met");
    end
    write_ok(22'(G_IRQ_STATUS), IRQ_ALL);
    pulses_before = stream ? strm_commits_seen : cal_commits_seen[port];

    // Park the engine on a held register read and queue the commit request behind it. The request
    // then waits at the core, and the release of the read fixes the cycle in which it is taken.
    held_addr = WIN_PTC_BASE + 22'h10;
    hold_bus = 1;
    read_id = start(0, held_addr, 0, 4'hF);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(reg_req.valid && reg_req.addr == held_addr) && waited < 10_000);
    write_id = start(1, commit_addr, 1, 4'hF);
    tr[write_id].directed = 1;
    while (!(u_dut.u_core.req_valid && u_dut.u_core.req_write
             && 22'(u_dut.u_core.req_addr) == commit_addr) && waited < 10_000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 10_000) begin
      $error("commit request never waited at the core");
      errors++;
    end

    // release, and raise the completion delay cycles later
    request_cycle = -1;
    done_cycle = -1;
    pending_after_request = 0;
    hold_bus = 0;
    for (int cycle = 0; cycle < delay + 12; cycle++) begin
      if (stream) begin
        strm_commit_done = (cycle == delay);
      end else begin
        cal_commit_done[port] = (cycle == delay);
      end
      if (cycle == delay) begin
        done_cycle = core_cycle + 1;
      end
      if (request_cycle >= 0 && core_cycle == request_cycle) begin
        pending_after_request = stream ? strm_pending : cal_pending[port];
      end
      if (u_dut.u_core.local_write && 22'(u_dut.u_core.offset) == commit_addr) begin
        request_cycle = core_cycle + 1;
      end
      @(negedge clk);
    end
    strm_commit_done = 1'b0;
    cal_commit_done = '0;
    while (!tr[write_id].done || !tr[read_id].done) host_cycles(1);
    if (tr[write_id].resp != OKAY) begin
      $error("commit request answered %0d", tr[write_id].resp);
      errors++;
    end
    if (request_cycle < 0) begin
      $error("commit request never reached the core");
      errors++;
      return;
    end

    // outcome by the order of the request and the completion
    order = done_cycle - request_cycle;
    what = $sformatf("%s commit, completion at offset %0d from the request",
                     stream ? "stream" : $sformatf("port %0d calendar", port), order);
    if (order == 0) begin
      status_expected = status_word(CS_REFUSED, CR_BUSY, 0);
      irq_expected = done_bit | refused_bit;
      pending_expected = 0;
    end else if (order > 0) begin
      status_expected = status_word(CS_DONE, CR_NONE, 0);
      irq_expected = done_bit | refused_bit;
      pending_expected = 1;
    end else begin
      status_expected = status_word(CS_PENDING, CR_NONE, 1);
      irq_expected = done_bit;
      pending_expected = 1;
    end
    if (order >= -1 && order <= 1) begin
      orders_met[stream ? P : port][order+1] = 1'b1;
    end
    order_count[order]++;

    read_check(status_addr, status_expected, what);
    irq_expect(irq_expected, 1, what);
    if (pending_after_request != pending_expected) begin
      $error("%s: pending %0d just after the request", what, pending_after_request);
      errors++;
    end
    pending_now = stream ? strm_pending : cal_pending[port];
    if (pending_now != (order < 0)) begin
      $error("%s: pending %0d at the end", what, pending_now);
      errors++;
    end
    if ((cal_pending & ~(P'(!stream) << port)) != '0 || (!stream && strm_pending)) begin
      $error("%s: other commits pending, calendar %b, stream %0d", what, cal_pending,
             strm_pending);
      errors++;
    end
    pulses = (stream ? strm_commits_seen : cal_commits_seen[port]) - pulses_before;
    if (pulses != (order < 0)) begin
      $error("%s: %0d commit pulses", what, pulses);
      errors++;
    end else if (order < 0 && (stream ? strm_commit_last : cal_commit_last[port]) != change) begin
      $error("%s: commit pulse with the wrong time", what);
      errors++;
    end

    // a refused request leaves the kind free for the next one
    if (order >= 0) begin
      if (stream) begin
        strm_commit_case(change, CS_PENDING, CR_NONE, 1, {what, ", next request"});
      end else begin
        cal_commit_case(port, change, CS_PENDING, CR_NONE, 1, {what, ", next request"});
      end
    end
    if (stream) begin
      pulse_strm_done();
    end else begin
      pulse_cal_done(port);
    end
    read_check(status_addr, status_word(CS_DONE, CR_NONE, 0), {what, ", done"});
  endtask

  task automatic commit_meets_done_tests();
    stg_time_t now;
    stg_time_t change;

    now = '{sec: 48'h0000_0002_0000, ns: 500_000_000};
    hold_time(now);
    change = time_plus(now, CFG.lookahead_ns + 1_000);
    cal_admin_ok = '1;
    write_ok(22'(G_IRQ_ENABLE), IRQ_ALL);
    for (int kind = 0; kind <= P; kind++) begin
      orders_met[kind] = '0;
      for (int delay = 0; delay <= 6; delay++) begin
        commit_meets_done(kind == P, kind, delay, change);
      end
      if (orders_met[kind] != 3'b111) begin
        $error("%s: request met the completion in orders %b of -1, 0 and +1 cycles",
               kind == P ? "stream" : $sformatf("port %0d calendar", kind), orders_met[kind]);
        errors++;
      end
    end
    write_ok(22'(G_IRQ_STATUS), IRQ_ALL);
    time_run = 1;
    foreach (order_count[order]) begin
      $display("commit request met by its completion at offset %0d: %0d cases", order,
               order_count[order]);
    end
  endtask

  initial begin
    longint bus_start;
    // resets fall after time zero so a random start state still sees the edge
    rst_host_n = 1'b1;
    rst_n = 1'b1;
    #1;
    rst_host_n = 1'b0;
    rst_n = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_awaddr = '0;
    s_axi_araddr = '0;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
    cal_commit_done = '0;
    cal_admin_ok = '1;
    strm_commit_done = 1'b0;
    ts_event = 1'b0;
    step_busy = '0;
    cal_admin_nonzero = '0;
    rp_active = '0;
    rp_done_evt = '0;
    rp_stopped_evt = '0;
    rp_error_evt = '0;
    for (int p = 0; p < P; p++) begin
      cal_commits_seen[p] = 0;
    end

    pool = '{WIN_PTC_BASE + 22'h10, WIN_PTC_BASE + 22'h14, WIN_CAL_CTRL_BASE + 22'h44,
             WIN_BG_BASE + 22'h3F8, TARGET_ERROR_ADDR, WIN_STAT_PORT_BASE + 22'h100,
             WIN_TS_BASE + 22'h08, WIN_STRM_CTRL_BASE + 22'h0C, WIN_LAYOUT_BASE + 22'h40,
             WIN_MODDEF_BASE + 22'h80, WIN_TMPL_BASE + 22'hFF00, WIN_DESC_BASE + 22'h100,
             WIN_CAL_BANK_BASE + 22'h3_FFF8, WIN_STAT_STRM_BASE + 22'h3_FFC0, SILENT_ADDR,
             22'(G_SCRATCH), 22'(G_IRQ_ENABLE), 22'(G_ID), 22'(G_CFG_SIZE), 22'(G_CFG_PORTS),
             22'h0FC, 22'h00_8000, 22'h00_2400, 22'h20_0000, 22'h3F_FFFC, WIN_PTC_BASE + 22'h2};
    quiet_pool = '{WIN_PTC_BASE + 22'h10, WIN_CAL_CTRL_BASE + 22'h44, WIN_BG_BASE + 22'h3F8,
                   WIN_TS_BASE + 22'h08, WIN_LAYOUT_BASE + 22'h40, WIN_DESC_BASE + 22'h100,
                   WIN_STAT_STRM_BASE + 22'h3_FFC0, WIN_PTC_BASE + 22'h44};

    #2000;
    rst_n = 1'b1;
    #3000;
    rst_host_n = 1'b1;
    host_cycles(4);

    // random traffic with every error case
    bus_start = bus_requests;
    expected_bus = 0;
    random_traffic(600, 0);
    wait_idle();
    repeat (20) @(posedge clk);
    if (bus_requests - bus_start != expected_bus) begin
      $error("%0d register bus requests, expected %0d", bus_requests - bus_start, expected_bus);
      errors++;
    end

    // back to back without gaps or backpressure
    backpressure = 1000;
    random_traffic(300, 1);
    wait_idle();
    backpressure = 3;

    commit_tests();
    commit_meets_done_tests();
    step_irq_tests();
    replay_commit_tests();
    replay_irq_tests();

    // each reset alone, in mid-traffic
    for (int i = 0; i < 4; i++) begin
      host_reset_test($urandom_range(1, 6));
      random_traffic(60, 0);
      wait_idle();
      core_reset_test(i == 0 ? 1 : $urandom_range(2, 100), i[0]);
      random_traffic(60, 0);
      wait_idle();
    end

    // core resets shorter than a host cycle
    for (int i = 0; i < 8; i++) begin
      core_reset_test($urandom_range(1, 3), i[0]);
    end

    // each reset close to an edge of the other clock, at a phase that moves on every time
    for (int i = 0; i < 3; i++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        core_reset_near_edge(offset, i == 0 ? 1 : $urandom_range(2, 40));
        host_reset_near_edge(offset, $urandom_range(1, 4));
        both_resets_close(offset[0], $urandom_range(1, 3000));
      end
    end

    // second resets during the handshake of the first
    for (int i = 0; i < 6; i++) begin
      reset_after_offer(i[0]);
      random_traffic(40, 0);
      wait_idle();
    end

    bus_start = bus_requests;
    expected_bus = 0;
    random_traffic(200, 0);
    wait_idle();
    repeat (20) @(posedge clk);
    if (bus_requests - bus_start != expected_bus) begin
      $error("%0d register bus requests after the resets, expected %0d",
             bus_requests - bus_start, expected_bus);
      errors++;
    end

    if (core_resets_with_traffic == 0) begin
      $error("no core reset met a transfer in flight");
      errors++;
    end
    if (core_resets_with_valid == 0 || held_over == 0 || cut_by_reset == 0) begin
      $error("core resets met %0d waiting valids, %0d untaken and %0d unanswered transfers",
             core_resets_with_valid, held_over, cut_by_reset);
      errors++;
    end
    if (ready_checks_at_fall + ready_checks_host_reset != core_falls
        || ready_checks_at_fall < core_resets + near_edge_core_resets
        || ready_checks_at_edge == 0) begin
      $error("ready checked at %0d of %0d core resets and at %0d host edges",
             ready_checks_at_fall, core_falls, ready_checks_at_edge);
      errors++;
    end
    if (window_slverr == 0 || window_after == 0 || either_slverr == 0 || first_cycle_ok == 0) begin
      $error("core resets: %0d accesses taken before and %0d after the host side saw them, %0d cut by SLVERR, %0d first-cycle accesses answered OKAY",
             window_slverr, window_after, either_slverr, first_cycle_ok);
      errors++;
    end
    if (offer_resets != 6 || withdrawn_offer_runs == 0) begin
      $error("%0d resets after an offer, %0d met a side running on a withdrawn offer",
             offer_resets, withdrawn_offer_runs);
      errors++;
    end
    if (ready_measured == 0 || ready_measured + ready_full + ready_cut != ready_releases) begin
      $error("%0d releases, ready measured after %0d, %0d cut by a reset, %0d with eight held",
             ready_releases, ready_measured, ready_cut, ready_full);
      errors++;
    end
    if (most_taken != 8) begin
      $error("at most %0d accesses were outstanding, the limit of 8 was never reached", most_taken);
      errors++;
    end
    $display("host: %0d transfers, %0d register bus requests, %0d core resets in traffic",
             next_id, bus_requests, core_resets_with_traffic);
    $display("core resets: %0d, %0d with valids waiting, %0d transfers taken after, %0d cut",
             core_resets, core_resets_with_valid, held_over, cut_by_reset);
    $display("ready checked low at %0d reset edges and %0d host edges", ready_checks_at_fall,
             ready_checks_at_edge);
    $display("core resets: %0d taken before the host side saw the reset, %0d after, %0d cut with SLVERR, %0d near a host edge",
             window_slverr, window_after, either_slverr, near_edge_core_resets);
    $display("host resets near a core edge: %0d, with %0d register writes on the bus",
             near_edge_host_resets, near_edge_bus_writes);
    $display("resets of both domains close together: %0d", both_resets);
    $display("ready within %0d host cycles of %0d releases, %0d cut, %0d with eight held",
             ready_longest, ready_measured, ready_cut, ready_full);
    $display("resets after an offer: %0d, %0d met a side running on a withdrawn offer",
             offer_resets, withdrawn_offer_runs);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
