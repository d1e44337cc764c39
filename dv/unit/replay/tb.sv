module tb;

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam stg_cfg_t CFG = STG_CFG_FULL;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned WATCHDOG = 500_000;
  localparam longint PS_PER_CYCLE = 2560;
  localparam longint NS_PER_S = 1_000_000_000;
  localparam longint LOOKAHEAD = 4000;

  typedef struct {
    longint       rel;
    int           len;
    int           flags;
    int           sig_off;
    int unsigned  tag;
    byte unsigned data[$];
  } record_t;

  // one emitted record in the testbench's copy of the tt path
  typedef struct {
    longint index;
    longint sched;
    int     lines_done;
    int     taken_at;
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  stg_reg_req_t reg_req = '0;
  stg_reg_rsp_t reg_rsp;
  stg_time_t tl;
  stg_step_t step = '0;
  logic [P-1:0] rewind_done = '0;
  logic [P-1:0] cal_oper_nonzero = '0;
  logic [P-1:0] cal_pending = '0;
  logic [P-1:0] rp_active;
  logic [P-1:0] rp_req_valid;
  stg_tt_req_t [P-1:0] rp_req;
  logic [P-1:0] rp_req_ready = '0;
  stg_next_t [P-1:0] rp_next;
  logic [P-1:0] rp_taken = '0;
  logic [P-1:0] rp_line_valid;
  logic [P-1:0][LINE_DATA_W-1:0] rp_line_data;
  logic [P-1:0] rp_line_last;
  logic [P-1:0] rp_line_ready = '0;
  logic [P-1:0] launch_evt_valid = '0;
  stg_launch_evt_t [P-1:0] launch_evt = '0;
  logic [P-1:0] flush_evt_valid = '0;
  stg_flush_evt_t [P-1:0] flush_evt = '0;
  logic [P-1:0] flush_evt_ready = '1;
  logic [P-1:0] rp_done_evt;
  logic [P-1:0] rp_stopped_evt;
  logic [P-1:0] rp_error_evt;

  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [CFG.replay_addr_w-1:0] m_axi_araddr;
  logic [RP_ID_W-1:0] m_axi_arid;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  logic [RP_DATA_W-1:0] m_axi_rdata = '0;
  logic [RP_ID_W-1:0] m_axi_rid = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;

  stg_replay #(
    .CFG(CFG)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .tl(tl),
    .step(step),
    .rewind_done(rewind_done),
    .cal_oper_nonzero(cal_oper_nonzero),
    .cal_pending(cal_pending),
    .rp_active(rp_active),
    .rp_req_valid(rp_req_valid),
    .rp_req(rp_req),
    .rp_req_ready(rp_req_ready),
    .rp_next(rp_next),
    .rp_taken(rp_taken),
    .rp_line_valid(rp_line_valid),
    .rp_line_data(rp_line_data),
    .rp_line_last(rp_line_last),
    .rp_line_ready(rp_line_ready),
    .launch_evt_valid(launch_evt_valid),
    .launch_evt(launch_evt),
    .flush_evt_valid(flush_evt_valid),
    .flush_evt(flush_evt),
    .flush_evt_ready(flush_evt_ready),
    .rp_done_evt(rp_done_evt),
    .rp_stopped_evt(rp_stopped_evt),
    .rp_error_evt(rp_error_evt),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arid(m_axi_arid),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arqos(m_axi_arqos),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rid(m_axi_rid),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast)
  );

  always #2 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  // start 60 us before a second so that the first test crosses it
  longint now_ps = 64'd4_999_940_000_000;

  function automatic stg_time_t to_time(longint total_ns);
    stg_time_t t;
    t.sec = SEC_W'(total_ns / NS_PER_S);
    t.ns = NS_W'(total_ns % NS_PER_S);
    return t;
  endfunction

  function automatic longint from_time(stg_time_t t);
    return longint'(t.sec) * NS_PER_S + longint'(t.ns);
  endfunction

  function automatic longint now_ns();
    return now_ps / 1000;
  endfunction

  // time line, stepped by the test
  longint step_delta_ps = 0;
  logic step_now = 1'b0;
  int unsigned epoch = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (step_now) begin
      now_ps = now_ps + PS_PER_CYCLE + step_delta_ps;
      epoch = epoch + 1;
      step.valid <= 1'b1;
      step.epoch <= EPOCH_W'(epoch);
      step_now <= 1'b0;
    end else begin
      now_ps = now_ps + PS_PER_CYCLE;
      step.valid <= 1'b0;
    end
    tl <= to_time(now_ps / 1000);
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  // memory responder
  byte unsigned mem[longint];
  logic [1:0] bad_beat[longint];
  int ar_ready_pct = 70;
  int r_valid_pct = 80;
  int lat_fixed = 40;
  int lat_random = 60;

  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    int     ready_at;
    int     order;
  } burst_t;

  burst_t bursts[P][$];
  int burst_order = 0;
  int last_rid = -1;
  bit last_open = 1'b0;
  int interleaves = 0;
  int reorders = 0;
  int beats_total = 0;
  int ar_count[P];
  longint attr_seen = -1;

  function automatic byte unsigned mem_byte(longint a);
    return mem.exists(a) ? mem[a] : 8'(a * 7 + 3);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < P; p++) bursts[p].delete();
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      last_rid = -1;
      last_open = 1'b0;
    end else begin
      // address channel
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        if (m_axi_arsize != 3'd6 || m_axi_arburst != 2'd1 || m_axi_arlen > 8'd15
            || m_axi_araddr[5:0] != 0 || (m_axi_araddr[9:6] + m_axi_arlen) > 15) begin
          $error("bad burst addr %0h len %0d size %0d burst %0d", m_axi_araddr, m_axi_arlen,
                 m_axi_arsize, m_axi_arburst);
          errors++;
        end
        if (m_axi_arid >= P) begin
          $error("read of port %0d", m_axi_arid);
          errors++;
        end
        attr_seen = {m_axi_arqos, 1'b0, m_axi_arprot, m_axi_arcache};
        b.addr = m_axi_araddr;
        b.beats = m_axi_arlen + 1;
        b.sent = 0;
        b.ready_at = cycle + lat_fixed + $urandom_range(0, lat_random);
        b.order = burst_order++;
        bursts[m_axi_arid].push_back(b);
        ar_count[m_axi_arid]++;
      end
      m_axi_arready <= ($urandom_range(0, 99) < ar_ready_pct);

      // data channel: a random port among those with a burst due
      if (m_axi_rvalid && !m_axi_rready) begin
        $error("rready low outside reset");
        errors++;
      end
      m_axi_rvalid <= 1'b0;
      if ($urandom_range(0, 99) < r_valid_pct) begin
        int candidates[$];
        candidates.delete();
        for (int p = 0; p < P; p++) begin
          if (bursts[p].size() != 0 && bursts[p][0].ready_at <= cycle) candidates.push_back(p);
        end
        if (candidates.size() != 0) begin
          int id;
          longint addr;
          logic [RP_DATA_W-1:0] data;
          burst_t head;
          id = candidates[$urandom_range(0, candidates.size() - 1)];
          head = bursts[id][0];
          addr = head.addr + 64 * head.sent;
          // the data of a failed beat is undefined, so the responder sends noise
          for (int k = 0; k < 64; k++) begin
            data[8*k+:8] = bad_beat.exists(addr) ? 8'($urandom) : mem_byte(addr + k);
          end
          if (last_open && last_rid != id) interleaves++;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= RP_ID_W'(id);
          m_axi_rdata <= data;
          m_axi_rresp <= bad_beat.exists(addr) ? bad_beat[addr] : 2'd0;
          head.sent++;
          bursts[id][0] = head;
          beats_total++;
          last_rid = id;
          if (head.sent == head.beats) begin
            m_axi_rlast <= 1'b1;
            for (int p = 0; p < P; p++) begin
              if (p != id && bursts[p].size() != 0 && bursts[p][0].order < head.order) reorders++;
            end
            void'(bursts[id].pop_front());
            last_open = 1'b0;
          end else begin
            m_axi_rlast <= 1'b0;
            last_open = 1'b1;
          end
        end
      end
    end
  end

  // captures and the expected replay of each port
  record_t cap[P][$];
  longint cap_base[P];
  longint cap_size[P];
  int cap_offset[P][$];
  longint rp_start[P];
  longint rp_period[P];
  int rp_loops[P];
  longint shift[P];
  longint exp_next[P];
  longint exp_end[P];
  longint emitted[P];
  longint launched[P];
  longint flushed[P];
  longint lines_total[P];
  int late_margin[P];
  bit check_margin[P];
  item_t path_q[P][$];
  item_t copy_q[P][$];
  int launch_wait[P][$];
  int take_pct[P];
  int line_pct[P];
  int req_pct[P];
  int done_seen[P];
  int stopped_seen[P];
  int error_seen[P];
  bit path_hold = 1'b0;
  bit take_forced[P];
  int next_known = 0;
  int copy_lag_max = 0;
  bit next_skip[P];
  int next_unknown = 0;
  bit flush_now[P];
  int launch_delay[P];
  int checked_total = 0;
  int launched_total = 0;
  int flushed_total = 0;

  function automatic int record_bytes(int len);
    return 16 + 16 * ((len - 4 + 15) / 16);
  endfunction

  function automatic record_t make_record(longint rel, int len);
    record_t r;
    r.rel = rel;
    r.len = len;
    r.flags = $urandom_range(0, 7);
    r.sig_off = 2 * $urandom_range(0, 127);
    r.tag = $urandom;
    for (int i = 0; i < len - 4; i++) r.data.push_back(8'($urandom));
    return r;
  endfunction

  // writes the capture of port p to memory; a length of 0 in bad_len leaves the records valid
  task automatic write_capture(int p, longint base);
    longint a;
    cap_base[p] = base;
    cap_offset[p].delete();
    a = base;
    for (int i = 0; i < cap[p].size(); i++) begin
      record_t r;
      longint sec;
      longint ns;
      r = cap[p][i];
      cap_offset[p].push_back(int'(a - base));
      sec = r.rel / NS_PER_S;
      ns = r.rel % NS_PER_S;
      for (int k = 0; k < 4; k++) mem[a+k] = 8'(sec >> (8 * k));
      for (int k = 0; k < 4; k++) mem[a+4+k] = 8'(ns >> (8 * k));
      mem[a+8] = 8'(r.len);
      mem[a+9] = 8'(r.len >> 8);
      mem[a+10] = 8'(r.flags);
      mem[a+11] = 8'(r.sig_off);
      for (int k = 0; k < 4; k++) mem[a+12+k] = 8'(r.tag >> (8 * k));
      for (int k = 0; k < record_bytes(r.len) - 16; k++) begin
        mem[a+16+k] = (k < r.data.size()) ? r.data[k] : 8'($urandom);
      end
      a = a + record_bytes(r.len);
    end
    cap_size[p] = a - base;
  endtask

  function automatic longint exp_sched(int p, longint n);
    longint k;
    longint i;
    k = n / cap[p].size();
    i = n % cap[p].size();
    return rp_start[p] + k * rp_period[p] + cap[p][i].rel + shift[p];
  endfunction

  // the tt path and the lane of each port
  for (genvar gp = 0; gp < P; gp++) begin : g_lane
    always @(posedge clk) begin
      if (!rst_n) begin
        path_q[gp].delete();
        copy_q[gp].delete();
        launch_wait[gp].delete();
        rp_req_ready[gp] <= 1'b0;
        rp_taken[gp] <= 1'b0;
        rp_line_ready[gp] <= 1'b0;
        launch_evt_valid[gp] <= 1'b0;
        flush_evt_valid[gp] <= 1'b0;
      end else begin
        rp_taken[gp] <= 1'b0;
        launch_evt_valid[gp] <= 1'b0;
        flush_evt_valid[gp] <= 1'b0;

        // requests, checked against the model in emission order
        if (rp_req_valid[gp] && rp_req_ready[gp]) begin
          item_t it;
          record_t r;
          longint sched;
          int i;
          sched = from_time(rp_req[gp].sched);
          if (rp_req[gp].sched.ns >= NS_PER_S) begin
            $error("port %0d: time %0d.%0d not normalized", gp, rp_req[gp].sched.sec,
                   rp_req[gp].sched.ns);
            errors++;
          end
          if (exp_end[gp] >= 0 && exp_next[gp] >= exp_end[gp]) begin
            $error("port %0d: record %0d emitted past the end %0d", gp, exp_next[gp], exp_end[gp]);
            errors++;
          end
          i = int'(exp_next[gp] % cap[gp].size());
          r = cap[gp][i];
          if (sched != exp_sched(gp, exp_next[gp]) || !rp_req[gp].replay
              || rp_req[gp].rp.len != r.len || rp_req[gp].rp.tag != r.tag
              || rp_req[gp].rp.bad_fcs != r.flags[0] || rp_req[gp].rp.ts_flag != r.flags[1]
              || rp_req[gp].rp.sig_en != r.flags[2] || rp_req[gp].rp.sig_off != r.sig_off
              || rp_req[gp].epoch != EPOCH_W'(epoch) || rp_req[gp].stream != 0) begin
            $error("port %0d record %0d: sched %0d len %0d tag %0h epoch %0d, expected %0d %0d %0h %0d",
                   gp, exp_next[gp], sched, rp_req[gp].rp.len, rp_req[gp].rp.tag,
                   rp_req[gp].epoch, exp_sched(gp, exp_next[gp]), r.len, r.tag, epoch);
            errors++;
          end
          if (check_margin[gp] && sched - now_ns() < late_margin[gp]) begin
            $error("port %0d record %0d: emitted %0d ns before its time", gp, exp_next[gp],
                   sched - now_ns());
            errors++;
          end
          it.index = exp_next[gp];
          it.sched = sched;
          it.lines_done = 0;
          path_q[gp].push_back(it);
          checked_total++;
          exp_next[gp]++;
          emitted[gp]++;
        end
        rp_req_ready[gp] <= ($urandom_range(0, 99) < req_pct[gp]);

        // the request fifo head is never ahead of the lookahead
        if (rp_req_valid[gp] && from_time(rp_req[gp].sched) >= now_ns() + LOOKAHEAD + 3) begin
          $error("port %0d: request at %0d beyond the lookahead at %0d", gp,
                 from_time(rp_req[gp].sched), now_ns());
          errors++;
        end

        // guard band: the request head, else the next record or unknown, never later
        if (rp_active[gp] && !path_hold && !step.valid && !next_skip[gp]) begin
          if (rp_req_valid[gp]) begin
            if (!rp_next[gp].valid || rp_next[gp].sched != rp_req[gp].sched) begin
              $error("port %0d: next time %0d, request at %0d", gp, from_time(rp_next[gp].sched),
                     from_time(rp_req[gp].sched));
              errors++;
            end
          end else if (exp_end[gp] < 0 || exp_next[gp] < exp_end[gp]) begin
            if (!rp_next[gp].valid || (rp_next[gp].sched != '0
                && from_time(rp_next[gp].sched) != exp_sched(gp, exp_next[gp]))) begin
              $error("port %0d: next time %0d valid %0d, next record at %0d", gp,
                     from_time(rp_next[gp].sched), rp_next[gp].valid, exp_sched(gp, exp_next[gp]));
              errors++;
            end
            if (rp_next[gp].sched == '0) next_unknown++;
            else next_known++;
          end
        end else if (!rp_active[gp] && rp_next[gp].valid) begin
          $error("port %0d: next time valid while idle", gp);
          errors++;
        end

        // take the oldest emitted record, or the one a review case hands to the lane
        if (take_forced[gp] && !rp_taken[gp] && path_q[gp].size() != 0) begin
          item_t head;
          rp_taken[gp] <= 1'b1;
          head = path_q[gp].pop_front();
          head.taken_at = cycle;
          copy_q[gp].push_back(head);
          take_forced[gp] = 1'b0;
        end else if (!path_hold && !step.valid && !rp_taken[gp] && path_q[gp].size() != 0
            && copy_q[gp].size() < 2 && $urandom_range(0, 99) < take_pct[gp]) begin
          item_t head;
          rp_taken[gp] <= 1'b1;
          head = path_q[gp].pop_front();
          head.taken_at = cycle;
          copy_q[gp].push_back(head);
        end

        // lines of the taken records
        if (rp_line_valid[gp] && rp_line_ready[gp]) begin
          if (copy_q[gp].size() == 0) begin
            $error("port %0d: line with no record taken", gp);
            errors++;
          end else begin
            record_t r;
            item_t head;
            int n;
            int lines;
            int count;
            head = copy_q[gp][0];
            count = cap[gp].size();
            n = int'(head.index % longint'(count));
            r = cap[gp][n];
            n = copy_q[gp][0].lines_done;
            lines = (r.len - 4 + 15) / 16;
            for (int k = 0; k < 16; k++) begin
              if (16 * n + k < r.len - 4 && rp_line_data[gp][8*k+:8] != r.data[16*n+k]) begin
                $error("port %0d record %0d line %0d byte %0d: %0h, expected %0h", gp,
                       copy_q[gp][0].index, n, k, rp_line_data[gp][8*k+:8], r.data[16*n+k]);
                errors++;
                break;
              end
            end
            if (rp_line_last[gp] != (n == lines - 1)) begin
              $error("port %0d record %0d: last flag %0d on line %0d of %0d", gp,
                     copy_q[gp][0].index, rp_line_last[gp], n, lines);
              errors++;
            end
            lines_total[gp]++;
            begin
              item_t head;
              head = copy_q[gp][0];
              head.lines_done++;
              copy_q[gp][0] = head;
            end
            if (n == lines - 1) begin
              if (cycle - copy_q[gp][0].taken_at > copy_lag_max) begin
                copy_lag_max = cycle - copy_q[gp][0].taken_at;
              end
              void'(copy_q[gp].pop_front());
              launch_wait[gp].push_back(cycle + $urandom_range(1, launch_delay[gp]));
            end
          end
        end
        rp_line_ready[gp] <= ($urandom_range(0, 99) < line_pct[gp]);

        // launches, one a cycle, or flushes at a step
        if (flush_now[gp] && launch_wait[gp].size() != 0) begin
          void'(launch_wait[gp].pop_front());
          flush_evt_valid[gp] <= 1'b1;
          flush_evt[gp] <= '0;
          flush_evt[gp].replay <= 1'b1;
          flushed[gp]++;
          flushed_total++;
        end else if (launch_wait[gp].size() != 0 && launch_wait[gp][0] <= cycle) begin
          void'(launch_wait[gp].pop_front());
          launch_evt_valid[gp] <= 1'b1;
          launch_evt[gp] <= '0;
          launch_evt[gp].replay <= 1'b1;
          launched[gp]++;
          launched_total++;
        end

        if (rp_done_evt[gp]) done_seen[gp]++;
        if (rp_stopped_evt[gp]) stopped_seen[gp]++;
        if (rp_error_evt[gp]) error_seen[gp]++;
      end
    end
  end

  // a beat write and a lane read in one cycle
  int meet_cycles = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.g_port[0].u_port.u_buf.write_en && dut.g_port[0].u_port.u_buf.line_grant)
        meet_cycles++;
      if (dut.g_port[1].u_port.u_buf.write_en && dut.g_port[1].u_port.u_buf.line_grant)
        meet_cycles++;
      if (dut.g_port[2].u_port.u_buf.write_en && dut.g_port[2].u_port.u_buf.line_grant)
        meet_cycles++;
      if (dut.g_port[3].u_port.u_buf.write_en && dut.g_port[3].u_port.u_buf.line_grant)
        meet_cycles++;
    end
  end

  // register access
  task automatic reg_access(bit write, int addr, int unsigned wdata,
                            output logic [REG_DATA_W-1:0] rdata, output bit error);
    @(posedge clk);
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr <= REG_ADDR_W'(addr);
    reg_req.wdata <= wdata;
    @(posedge clk);
    reg_req <= '0;
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      if (reg_rsp.valid) begin
        rdata = reg_rsp.rdata;
        error = reg_rsp.error;
        return;
      end
    end
    $error("no response at %0h", addr);
    errors++;
    error = 1'b1;
    rdata = '0;
  endtask

  task automatic reg_write(int addr, int unsigned wdata, bit expect_error = 1'b0);
    int unsigned rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error != expect_error) begin
      $error("write %0h at %0h answered error %0d", wdata, addr, error);
      errors++;
    end
  endtask

  task automatic reg_read(int addr, output int unsigned rdata, input bit expect_error = 1'b0);
    bit error;
    reg_access(1'b0, addr, 0, rdata, error);
    if (error != expect_error) begin
      $error("read at %0h answered error %0d", addr, error);
      errors++;
    end
  endtask

  function automatic int rp_addr(int p, int offset);
    return int'(WIN_REPLAY_BASE) + p * REPLAY_PORT_STRIDE + offset;
  endfunction

  task automatic expect_reg(int addr, int unsigned value, string what);
    int unsigned rdata;
    reg_read(addr, rdata);
    if (rdata != value) begin
      $error("%s: read %0h, expected %0h", what, rdata, value);
      errors++;
    end
  endtask

  // A register without reset reads X, so the compare keeps all four states.
  task automatic expect_reset_value(int addr, logic [REG_DATA_W-1:0] value, string what);
    logic [REG_DATA_W-1:0] rdata;
    bit error;
    reg_access(1'b0, addr, 0, rdata, error);
    if (error || rdata !== value) begin
      $error("%s after reset: read %0h, error %0d, expected %0h", what, rdata, error, value);
      errors++;
    end
  endtask

  task automatic program_port(int p, longint base, longint size, longint start, int loops,
                         longint period);
    reg_write(rp_addr(p, RP_BASE_LO), int'(base));
    reg_write(rp_addr(p, RP_BASE_HI), int'(base >> 32));
    reg_write(rp_addr(p, RP_SIZE), int'(size));
    reg_write(rp_addr(p, RP_START_SEC_HI), int'((start / NS_PER_S) >> 32));
    reg_write(rp_addr(p, RP_START_SEC_LO), int'(start / NS_PER_S));
    reg_write(rp_addr(p, RP_START_NS), int'(start % NS_PER_S));
    reg_write(rp_addr(p, RP_LOOPS), loops);
    reg_write(rp_addr(p, RP_PERIOD_SEC), int'(period / NS_PER_S));
    reg_write(rp_addr(p, RP_PERIOD_NS), int'(period % NS_PER_S));
  endtask

  // sets up the model of port p and arms it
  task automatic arm(int p, longint base, longint start, int loops, longint period);
    write_capture(p, base);
    rp_start[p] = start;
    rp_period[p] = period;
    rp_loops[p] = loops;
    shift[p] = 0;
    exp_next[p] = 0;
    exp_end[p] = (loops == 0) ? -1 : longint'(loops) * cap[p].size();
    emitted[p] = 0;
    launched[p] = 0;
    flushed[p] = 0;
    done_seen[p] = 0;
    stopped_seen[p] = 0;
    error_seen[p] = 0;
    program_port(p, base, cap_size[p], start, loops, period);
    reg_write(rp_addr(p, RP_CTRL), 1);
    expect_reg(rp_addr(p, RP_STATE), RPS_ARMED, "state after arm");
  endtask

  task automatic wait_state(int p, logic [2:0] state, int limit_cycles);
    int unsigned rdata;
    for (int i = 0; i < limit_cycles / 64; i++) begin
      repeat (50) @(posedge clk);
      reg_read(rp_addr(p, RP_STATE), rdata);
      if (rdata == state) return;
    end
    $error("port %0d: state %0d, expected %0d", p, rdata, state);
    errors++;
  endtask

  // every emitted record was taken, copied and launched, and the outcome event came once
  task automatic check_end(int p, int final_state, longint expected_emitted);
    int unsigned rdata;
    reg_read(rp_addr(p, RP_STATE), rdata);
    if (rdata != final_state) begin
      $error("port %0d: final state %0d, expected %0d", p, rdata, final_state);
      errors++;
    end
    if (expected_emitted >= 0 && exp_next[p] != expected_emitted) begin
      $error("port %0d: %0d records emitted, expected %0d", p, exp_next[p], expected_emitted);
      errors++;
    end
    if (path_q[p].size() != 0 || copy_q[p].size() != 0 || launch_wait[p].size() != 0) begin
      $error("port %0d: replay ended with records in the path", p);
      errors++;
    end
    if (rp_active[p] || rp_req_valid[p] || rp_line_valid[p]) begin
      $error("port %0d: active outputs after the end", p);
      errors++;
    end
    if ((done_seen[p] + stopped_seen[p] + error_seen[p]) != 1
        || (final_state == RPS_DONE && done_seen[p] != 1)
        || (final_state == RPS_STOPPED && stopped_seen[p] != 1)
        || (final_state >= RPS_FORMAT_ERROR && error_seen[p] != 1)) begin
      $error("port %0d: events done %0d stopped %0d error %0d", p, done_seen[p],
             stopped_seen[p], error_seen[p]);
      errors++;
    end
  endtask

  task automatic set_lane(int p, int req, int take, int line);
    req_pct[p] = req;
    take_pct[p] = take;
    line_pct[p] = line;
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    mem.delete();
    bad_beat.delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // line-rate spacing: preamble, gap and frame at 25 Gb/s, in whole ns
  function automatic longint wire_ns(int len);
    return ((len + 20) * 8 + 24) / 25;
  endfunction

  // tests
  task automatic test_reset_values();
    $display("register values after reset");
    for (int p = 0; p < P; p++) begin
      expect_reset_value(rp_addr(p, RP_BASE_LO), 0, $sformatf("port %0d RP_BASE_LO", p));
      expect_reset_value(rp_addr(p, RP_BASE_HI), 0, $sformatf("port %0d RP_BASE_HI", p));
      expect_reset_value(rp_addr(p, RP_SIZE), 0, $sformatf("port %0d RP_SIZE", p));
      expect_reset_value(rp_addr(p, RP_START_SEC_HI), 0, $sformatf("port %0d RP_START_SEC_HI", p));
      expect_reset_value(rp_addr(p, RP_START_SEC_LO), 0, $sformatf("port %0d RP_START_SEC_LO", p));
      expect_reset_value(rp_addr(p, RP_START_NS), 0, $sformatf("port %0d RP_START_NS", p));
      expect_reset_value(rp_addr(p, RP_LOOPS), 0, $sformatf("port %0d RP_LOOPS", p));
      expect_reset_value(rp_addr(p, RP_PERIOD_SEC), 0, $sformatf("port %0d RP_PERIOD_SEC", p));
      expect_reset_value(rp_addr(p, RP_PERIOD_NS), 0, $sformatf("port %0d RP_PERIOD_NS", p));
      expect_reset_value(rp_addr(p, RP_STATE), 0, $sformatf("port %0d RP_STATE", p));
      expect_reset_value(rp_addr(p, RP_REFUSAL), 0, $sformatf("port %0d RP_REFUSAL", p));
      expect_reset_value(rp_addr(p, RP_ERR_ADDR_LO), 0, $sformatf("port %0d RP_ERR_ADDR_LO", p));
      expect_reset_value(rp_addr(p, RP_ERR_ADDR_HI), 0, $sformatf("port %0d RP_ERR_ADDR_HI", p));
      expect_reset_value(rp_addr(p, RP_LOOPS_DONE), 0, $sformatf("port %0d RP_LOOPS_DONE", p));
    end
    expect_reset_value(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'h002, "RP_AXI_ATTR");
  endtask

  task automatic test_registers();
    int unsigned rdata;
    longint start;
    $display("registers and refusals");
    expect_reg(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'h002, "attributes after reset");
    reg_write(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'hFFFF_FFFF);
    expect_reg(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'hF7F, "attributes written");
    reg_write(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'h0000_0532);
    reg_write(rp_addr(0, RP_STATE), 1, 1'b1);
    reg_write(rp_addr(0, RP_LOOPS_DONE), 1, 1'b1);
    reg_read(rp_addr(0, 16'h3C), rdata, 1'b1);
    reg_read(int'(WIN_REPLAY_BASE) + 16'h804, rdata, 1'b1);
    reg_read(int'(WIN_REPLAY_BASE) + 16'h400, rdata, 1'b1);
    expect_reg(rp_addr(1, RP_STATE), RPS_IDLE, "state after reset");

    cap[1].delete();
    for (int i = 0; i < 4; i++) cap[1].push_back(make_record(1000 * i, 64 + 40 * i));
    write_capture(1, 64'h1_0000);
    start = now_ns() + 50_000;

    // parameter: size 0, period ns, loops with no period, start ns
    program_port(1, cap_base[1], 0, start, 1, 0);
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_PARAM, "size 0");
    program_port(1, cap_base[1], cap_size[1], start, 2, 0);
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_PARAM, "two loops and no period");
    reg_write(rp_addr(1, RP_PERIOD_NS), 1_000_000_000);
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_PARAM, "period ns");
    program_port(1, 64'hFFFF_FFFF_FF00, 512, start, 1, 0);
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_PARAM, "capture past 2^48");

    // calendar, then time
    program_port(1, cap_base[1], cap_size[1], start, 1, 0);
    cal_oper_nonzero[1] = 1'b1;
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_CALENDAR, "calendar entries");
    cal_oper_nonzero[1] = 1'b0;
    cal_pending[1] = 1'b1;
    reg_write(rp_addr(1, RP_START_SEC_LO), 0);
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_CALENDAR, "calendar before time");
    cal_pending[1] = 1'b0;
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_TIME, "start in the past");
    program_port(1, cap_base[1], cap_size[1], now_ns() + 3_000, 1, 0);
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_TIME, "start inside the lookahead");
    expect_reg(rp_addr(1, RP_STATE), RPS_IDLE, "state after refusals");

    // accepted arm, then busy refusals and locked parameters
    set_lane(1, 100, 100, 100);
    arm(1, 64'h1_0000, now_ns() + 40_000, 1, 0);
    if (attr_seen != -1 && attr_seen != 'h532) begin
      $error("read attributes %0h, expected 532", attr_seen);
      errors++;
    end
    reg_write(rp_addr(1, RP_CTRL), 1, 1'b1);
    expect_reg(rp_addr(1, RP_REFUSAL), RPR_BUSY, "second arm");
    reg_write(rp_addr(1, RP_SIZE), 64, 1'b1);
    expect_reg(rp_addr(1, RP_SIZE), 32'(cap_size[1]), "size kept while armed");
    reg_write(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'h002);
    wait_state(1, RPS_DONE, 200_000);
    check_end(1, RPS_DONE, 4);
    expect_reg(rp_addr(1, RP_LOOPS_DONE), 1, "loops done");
    reg_write(rp_addr(1, RP_CTRL), 2);
    expect_reg(rp_addr(1, RP_STATE), RPS_DONE, "stop after done");
  endtask

  // loop starts and record times whose nanoseconds add up to exactly one second
  task automatic test_carry();
    $display("second boundary");
    cap[0].delete();
    for (int i = 0; i < 4; i++) cap[0].push_back(make_record(250 * i, 64 + 100 * i));
    set_lane(0, 100, 100, 100);
    arm(0, 64'h2_0000, 64'd4_999_999_500, 3, 500);
    wait_state(0, RPS_DONE, 100_000);
    check_end(0, RPS_DONE, 12);
    expect_reg(rp_addr(0, RP_LOOPS_DONE), 3, "loops done");
  endtask

  // four ports, mixed lengths at line rate, loops, memory stalls and interleaving
  task automatic test_traffic(int loops);
    longint start;
    $display("four ports, %0d loops", loops);
    start = now_ns() + 60_000;
    for (int p = 0; p < P; p++) begin
      longint rel;
      int count;
      cap[p].delete();
      rel = 0;
      count = 20 + 5 * p;
      for (int i = 0; i < count; i++) begin
        int len;
        case ($urandom_range(0, 5))
          0: len = 60;
          1: len = 9600;
          2: len = $urandom_range(60, 200);
          default: len = $urandom_range(60, 9600);
        endcase
        cap[p].push_back(make_record(rel, len));
        rel = rel + wire_ns(len) + $urandom_range(0, 40);
      end
      set_lane(p, 90, 70, 90);
      check_margin[p] = 1'b1;
      late_margin[p] = 1;
    end
    for (int p = 0; p < P; p++) begin
      longint span;
      span = cap[p][$].rel + wire_ns(cap[p][$].len);
      arm(p, 64'h10_0000 * (p + 1) + 64 * p, start, loops, span);
    end
    for (int p = 0; p < P; p++) begin
      wait_state(p, RPS_DONE, 2_000_000);
      check_end(p, RPS_DONE, longint'(loops) * cap[p].size());
      expect_reg(rp_addr(p, RP_LOOPS_DONE), loops, "loops done");
      check_margin[p] = 1'b0;
    end
  endtask

  // three 64-byte records looped twice, and a 60-byte one, sizes not a multiple of 64
  task automatic test_rows();
    longint start;
    $display("captures ending inside a row");
    start = now_ns() + 30_000;
    cap[2].delete();
    for (int i = 0; i < 3; i++) cap[2].push_back(make_record(200 * i, 64));
    cap[3].delete();
    cap[3].push_back(make_record(0, 60));
    cap[3].push_back(make_record(300, 61));
    cap[3].push_back(make_record(600, 93));
    set_lane(2, 100, 100, 100);
    set_lane(3, 60, 40, 50);
    arm(2, 64'h40_0000, start, 2, 1000);
    arm(3, 64'h50_0040, start, 5, 1000);
    if (cap_size[2] != 240) begin
      $error("capture of three 64-byte records is %0d bytes", cap_size[2]);
      errors++;
    end
    wait_state(2, RPS_DONE, 200_000);
    wait_state(3, RPS_DONE, 200_000);
    check_end(2, RPS_DONE, 6);
    check_end(3, RPS_DONE, 15);
  endtask

  // stop in mid-replay of an endless replay, then a stop of an armed one
  task automatic test_stop();
    longint start;
    int unsigned rdata;
    $display("stop");
    start = now_ns() + 20_000;
    cap[0].delete();
    for (int i = 0; i < 8; i++) cap[0].push_back(make_record(100 * i, $urandom_range(60, 1500)));
    set_lane(0, 90, 80, 90);
    arm(0, 64'h60_0000, start, 0, 900);
    while (exp_next[0] < 30) @(posedge clk);
    // the testbench learns the last record emitted only after the stop
    next_skip[0] = 1'b1;
    reg_write(rp_addr(0, RP_CTRL), 2);
    repeat (40) @(posedge clk);
    exp_end[0] = exp_next[0];
    next_skip[0] = 1'b0;
    wait_state(0, RPS_STOPPED, 200_000);
    check_end(0, RPS_STOPPED, -1);
    expect_reg(rp_addr(0, RP_LOOPS_DONE), 32'(exp_next[0] / 8), "loops done at the stop");

    arm(0, 64'h60_0000, now_ns() + 1_000_000, 1, 0);
    next_skip[0] = 1'b1;
    reg_write(rp_addr(0, RP_CTRL), 2);
    exp_end[0] = 0;
    next_skip[0] = 1'b0;
    wait_state(0, RPS_STOPPED, 20_000);
    check_end(0, RPS_STOPPED, 0);

    // arm and stop in one write: the arm is taken first and the stop ends it
    write_capture(0, 64'h60_0000);
    rp_start[0] = now_ns() + 50_000;
    exp_next[0] = 0;
    exp_end[0] = 0;
    done_seen[0] = 0;
    stopped_seen[0] = 0;
    error_seen[0] = 0;
    program_port(0, cap_base[0], cap_size[0], rp_start[0], 1, 0);
    next_skip[0] = 1'b1;
    reg_write(rp_addr(0, RP_CTRL), 3);
    next_skip[0] = 1'b0;
    wait_state(0, RPS_STOPPED, 20_000);
    check_end(0, RPS_STOPPED, 0);
    reg_read(rp_addr(0, RP_STATE), rdata);
  endtask

  // format errors: length below 60, nanoseconds of 10^9 or more, a record running past the end,
  // and a length above 9,600
  task automatic test_format(int kind);
    longint start;
    int bad;
    $display("format error %0d", kind);
    start = now_ns() + 20_000;
    cap[1].delete();
    for (int i = 0; i < 7; i++) begin
      // the two records after a length of 9,601 are long, so its 9,616 bytes end inside the capture
      cap[1].push_back(make_record(150 * i, (kind == 3 && i > 4) ? 9600 : $urandom_range(60, 700)));
    end
    bad = 4;
    set_lane(1, 80, 80, 80);
    write_capture(1, 64'h70_0000);
    case (kind)
      0: mem[cap_base[1] + cap_offset[1][bad] + 8] = 8'd59;
      1: mem[cap_base[1] + cap_offset[1][bad] + 7] = 8'h3C;
      2: bad = 6;
      default: mem[cap_base[1] + cap_offset[1][bad] + 8] = 8'(9601);
    endcase
    if (kind == 0 || kind == 3) begin
      mem[cap_base[1] + cap_offset[1][bad] + 9] = (kind == 3) ? 8'(9601 >> 8) : 8'd0;
    end
    if (kind == 3 && cap_offset[1][bad] + record_bytes(9601) > cap_size[1]) begin
      $error("a record of 9,601 bytes at %0d runs past the capture of %0d bytes", cap_offset[1][bad],
             cap_size[1]);
      errors++;
    end
    rp_start[1] = start;
    rp_period[1] = 2000;
    rp_loops[1] = 2;
    shift[1] = 0;
    exp_next[1] = 0;
    exp_end[1] = bad;
    done_seen[1] = 0;
    stopped_seen[1] = 0;
    error_seen[1] = 0;
    // the last record runs 16 bytes past the size given
    program_port(1, cap_base[1], (kind == 2) ? cap_size[1] - 16 : cap_size[1], start, 2, 2000);
    reg_write(rp_addr(1, RP_CTRL), 1);
    wait_state(1, RPS_FORMAT_ERROR, 200_000);
    check_end(1, RPS_FORMAT_ERROR, bad);
    expect_reg(rp_addr(1, RP_ERR_ADDR_LO), 32'(cap_base[1] + cap_offset[1][bad]), "error address");
    expect_reg(rp_addr(1, RP_ERR_ADDR_HI), 32'((cap_base[1] + cap_offset[1][bad]) >> 32),
               "error address high");
  endtask

  // a bus error on a beat inside a record's frame bytes, on the beat of its header, or on a beat
  // that starts with its header and holds no byte of the record before
  task automatic test_bus(int kind);
    longint start;
    longint beat;
    int first;
    int target;
    case (kind)
      0: $display("bus error on a data beat");
      1: $display("bus error on a header beat");
      default: $display("bus error on a beat that starts with a header");
    endcase
    start = now_ns() + 20_000;
    // four records of 80 bytes put the header of record 4 at 320, a multiple of 64
    target = (kind == 2) ? 4 : 5;
    cap[2].delete();
    for (int i = 0; i < 9; i++) begin
      int len;
      if (i == target) len = 1000;
      else if (kind == 2 && i < target) len = 64;
      else len = $urandom_range(60, 400);
      cap[2].push_back(make_record(120 * i, len));
    end
    set_lane(2, 70, 70, 70);
    bad_beat.delete();
    write_capture(2, 64'h1_2345_8000);
    if (kind != 0) beat = (cap_base[2] + cap_offset[2][target]) & ~longint'(63);
    else beat = (cap_base[2] + cap_offset[2][target] + 16 + 256) & ~longint'(63);
    if (kind == 2 && beat != cap_base[2] + cap_offset[2][target]) begin
      $error("header of record %0d at %0h does not start its beat", target,
             cap_base[2] + cap_offset[2][target]);
      errors++;
    end
    bad_beat[beat] = 2'($urandom_range(2, 3));
    first = 0;
    while (cap_offset[2][first] + record_bytes(cap[2][first].len) <= beat - cap_base[2]) first++;
    arm(2, 64'h1_2345_8000, start, 3, 3000);
    exp_end[2] = first;
    wait_state(2, RPS_BUS_ERROR, 200_000);
    check_end(2, RPS_BUS_ERROR, first);
    expect_reg(rp_addr(2, RP_ERR_ADDR_LO), 32'(beat), "bus error address");
    expect_reg(rp_addr(2, RP_ERR_ADDR_HI), 32'(beat >> 32), "bus error address high");
  endtask

  // time steps: records emitted and not taken are sent again from the oldest one
  int discarded_total = 0;
  int moved_total = 0;

  task automatic step_port(int p, longint delta_ns, int rewind_cycles, bit stop_inside = 1'b0);
    longint oldest;
    longint reanchor;
    longint s0;
    // the testbench's path drops what was not taken, and flushes what was taken and not sent
    @(posedge clk);
    path_hold = 1'b1;
    step_delta_ps = delta_ns * 1000;
    step_now <= 1'b1;
    repeat (3) @(posedge clk);
    oldest = (path_q[p].size() != 0) ? path_q[p][0].index : exp_next[p];
    discarded_total += exp_next[p] - oldest;
    path_q[p].delete();
    exp_next[p] = oldest;
    while (copy_q[p].size() != 0) @(posedge clk);
    flush_now[p] = 1'b1;
    while (launch_wait[p].size() != 0) @(posedge clk);
    flush_now[p] = 1'b0;
    // a stop inside the step sequence sends none of the discarded records again
    if (stop_inside) begin
      next_skip[p] = 1'b1;
      reg_write(rp_addr(p, RP_CTRL), 2);
      exp_end[p] = oldest;
    end
    repeat (rewind_cycles) @(posedge clk);
    rewind_done <= '1;
    // the restart point is the word time in the cycle of rewind_done plus the lookahead
    @(negedge clk);
    reanchor = from_time(tl) + LOOKAHEAD;
    @(posedge clk);
    rewind_done <= '0;
    next_skip[p] = 1'b0;
    s0 = exp_sched(p, oldest);
    if (exp_end[p] < 0 || oldest < exp_end[p]) begin
      if (s0 < reanchor) begin
        shift[p] = shift[p] + reanchor - s0;
        moved_total++;
      end
    end
    path_hold = 1'b0;
  endtask

  task automatic test_step(bit stopped_first);
    longint start;
    $display("time steps%s", stopped_first ? " after a stop" : "");
    start = now_ns() + 20_000;
    cap[3].delete();
    for (int i = 0; i < 12; i++) cap[3].push_back(make_record(2000 * i, $urandom_range(60, 300)));
    set_lane(3, 100, 3, 100);
    launch_delay[3] = 3000;
    arm(3, 64'h90_0000, start, 3, 30_000);
    while (exp_next[3] < 5) @(posedge clk);
    if (stopped_first) begin
      // the lane takes nothing, so the step discards records emitted before the stop
      set_lane(3, 100, 0, 100);
      while (path_q[3].size() == 0) @(posedge clk);
      next_skip[3] = 1'b1;
      reg_write(rp_addr(3, RP_CTRL), 2);
      repeat (20) @(posedge clk);
      exp_end[3] = exp_next[3];
      next_skip[3] = 1'b0;
    end
    // a backward step keeps every time, a forward one moves the stale records
    step_port(3, -300, 30);
    if (stopped_first) begin
      if (exp_next[3] >= exp_end[3]) begin
        $error("the step after the stop discarded no record to send again");
        errors++;
      end
      set_lane(3, 100, 3, 100);
    end
    while (exp_next[3] < 9 && (exp_end[3] < 0 || exp_next[3] < exp_end[3])) @(posedge clk);
    step_port(3, 500_000, 50);
    set_lane(3, 100, 80, 100);
    launch_delay[3] = 30;
    if (stopped_first) begin
      wait_state(3, RPS_STOPPED, 400_000);
      check_end(3, RPS_STOPPED, exp_end[3]);
    end else begin
      wait_state(3, RPS_DONE, 800_000);
      check_end(3, RPS_DONE, 36);
    end
  endtask

  // a stop between a step's event word and the end of the port's rewind
  task automatic test_step_stop();
    $display("stop inside a step sequence");
    cap[2].delete();
    for (int i = 0; i < 8; i++) cap[2].push_back(make_record(1500 * i, $urandom_range(60, 800)));
    set_lane(2, 100, 5, 100);
    arm(2, 64'hF8_0000, now_ns() + 20_000, 0, 12_000);
    while (exp_next[2] < 6) @(posedge clk);
    step_port(2, 1_000, 40, 1'b1);
    set_lane(2, 100, 100, 100);
    wait_state(2, RPS_STOPPED, 100_000);
    check_end(2, RPS_STOPPED, exp_end[2]);
  endtask

  // a step past the start of an armed replay moves its first record to R; a backward step keeps S
  task automatic test_step_armed();
    $display("time steps while armed");
    cap[0].delete();
    for (int i = 0; i < 5; i++) cap[0].push_back(make_record(700 * i, $urandom_range(60, 500)));
    set_lane(0, 100, 100, 100);
    arm(0, 64'hF0_0000, now_ns() + 30_000, 2, 5000);
    step_port(0, -2_000, 20);
    if (shift[0] != 0) begin
      $error("a backward step moved an armed replay");
      errors++;
    end
    step_port(0, 80_000, 20);
    if (shift[0] == 0) begin
      $error("a step past the start left the armed replay in the past");
      errors++;
    end
    wait_state(0, RPS_DONE, 200_000);
    check_end(0, RPS_DONE, 10);
  endtask

  // core reset in mid-replay with the memory reset with it, and an access in the first cycle after
  task automatic test_reset();
    int unsigned rdata;
    longint start;
    $display("reset in mid-replay");
    start = now_ns() + 10_000;
    for (int p = 0; p < 2; p++) begin
      cap[p].delete();
      for (int i = 0; i < 10; i++) cap[p].push_back(make_record(300 * i, $urandom_range(60, 3000)));
      set_lane(p, 90, 90, 90);
      arm(p, 64'hA0_0000 + 64'h1_0000 * p, start, 0, 3200);
    end
    while (exp_next[0] < 15 || exp_next[1] < 15) @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (m_axi_arvalid || m_axi_rready || rp_active != '0 || rp_req_valid != '0
        || rp_line_valid != '0 || reg_rsp.valid) begin
      $error("outputs not cleared by reset");
      errors++;
    end
    // the time line's epoch starts again at zero with the core domain
    epoch = 0;
    rst_n <= 1'b1;
    reg_req.valid <= 1'b1;
    reg_req.write <= 1'b0;
    reg_req.addr <= REG_ADDR_W'(rp_addr(0, RP_STATE));
    @(posedge clk);
    reg_req <= '0;
    rdata = 32'hFFFF_FFFF;
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      if (reg_rsp.valid) begin
        rdata = reg_rsp.rdata;
        break;
      end
    end
    if (rdata != RPS_IDLE) begin
      $error("state %0h read in the first cycle after reset", rdata);
      errors++;
    end
    expect_reg(rp_addr(0, RP_BASE_LO), 0, "base cleared by reset");
    expect_reg(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'h002, "attributes after reset");
    for (int p = 0; p < 2; p++) begin
      exp_end[p] = -1;
      cap[p].delete();
      for (int i = 0; i < 5; i++) cap[p].push_back(make_record(400 * i, $urandom_range(60, 1000)));
      arm(p, 64'hC0_0000 + 64'h1_0000 * p, now_ns() + 10_000, 2, 3000);
    end
    for (int p = 0; p < 2; p++) begin
      wait_state(p, RPS_DONE, 200_000);
      check_end(p, RPS_DONE, 10);
    end
  endtask

  // four ports of 64-byte frames at line rate, 10 and 11 words apart, from a memory with 1 us
  // latency: every record is emitted at least 2 us ahead of its time
  task automatic test_line_rate();
    longint start;
    $display("line rate, 64-byte frames");
    lat_fixed = 390;
    lat_random = 40;
    start = now_ns() + 20_000;
    for (int p = 0; p < P; p++) begin
      longint rel;
      cap[p].delete();
      rel = 0;
      for (int i = 0; i < 150; i++) begin
        cap[p].push_back(make_record(rel, 64));
        rel = rel + ((i % 2 == 0) ? 26 : 29);
      end
      set_lane(p, 100, 100, 100);
      check_margin[p] = 1'b1;
      late_margin[p] = 2000;
    end
    for (int p = 0; p < P; p++) begin
      arm(p, 64'h200_0000 + 64'h10_0000 * p, start, 3, cap[p][$].rel + 26);
    end
    copy_lag_max = 0;
    for (int p = 0; p < P; p++) begin
      wait_state(p, RPS_DONE, 200_000);
      check_end(p, RPS_DONE, 450);
      check_margin[p] = 1'b0;
    end
    // the four lines of a frame leave within 20 cycles of the take, two frame times at line rate
    $display("longest copy of a 64-byte frame after it was taken: %0d cycles", copy_lag_max);
    if (copy_lag_max > 20) begin
      $error("a 64-byte frame took %0d cycles to copy", copy_lag_max);
      errors++;
    end
    lat_fixed = 40;
    lat_random = 60;
  endtask

  // a memory slower than the lookahead: headers arrive before the rest of their records, and
  // records are emitted late, once whole
  task automatic test_slow_memory();
    longint start;
    int late;
    $display("slow memory");
    lat_fixed = 1500;
    lat_random = 600;
    start = now_ns() + 4_500;
    cap[1].delete();
    for (int i = 0; i < 6; i++) cap[1].push_back(make_record(3100 * i, (i % 2 == 0) ? 9600 : 1500));
    set_lane(1, 100, 100, 100);
    late = 0;
    arm(1, 64'h1_0000_0000, start, 2, 20_000);
    while (exp_next[1] < 12) begin
      @(posedge clk);
      if (rp_req_valid[1] && rp_req_ready[1] && from_time(rp_req[1].sched) < now_ns()) late++;
    end
    wait_state(1, RPS_DONE, 200_000);
    check_end(1, RPS_DONE, 12);
    lat_fixed = 40;
    lat_random = 60;
    $display("%0d of 12 records emitted after their time", late);
    if (late == 0) begin
      $error("slow memory made no record late");
      errors++;
    end
  endtask

  // every port wants a burst in most cycles while the address channel is slow, and the ports
  // take turns
  task automatic test_arbiter();
    longint start;
    int share[P];
    $display("read address arbitration");
    start = now_ns() + 10_000;
    ar_ready_pct = 10;
    for (int p = 0; p < P; p++) begin
      cap[p].delete();
      cap[p].push_back(make_record(0, 60));
      cap[p].push_back(make_record(100, 60));
      set_lane(p, 100, 100, 100);
      arm(p, 64'hE0_0000 + 64'h1_0000 * p, start, 0, 1000);
    end
    for (int p = 0; p < P; p++) ar_count[p] = 0;
    repeat (1000) @(posedge clk);
    // attribute writes while a request waits for arready
    reg_write(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'h0000_0F7F);
    repeat (500) @(posedge clk);
    if (attr_seen != 'hF7F) begin
      $error("read attributes %0h after the write of F7F", attr_seen);
      errors++;
    end
    reg_write(int'(WIN_REPLAY_BASE) + RP_AXI_ATTR, 32'h0000_0002);
    repeat (1500) @(posedge clk);
    for (int p = 0; p < P; p++) share[p] = ar_count[p];
    ar_ready_pct = 70;
    for (int p = 0; p < P; p++) begin
      next_skip[p] = 1'b1;
      reg_write(rp_addr(p, RP_CTRL), 2);
    end
    repeat (40) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      exp_end[p] = exp_next[p];
      next_skip[p] = 1'b0;
    end
    for (int p = 0; p < P; p++) begin
      wait_state(p, RPS_STOPPED, 100_000);
      check_end(p, RPS_STOPPED, -1);
    end
    $display("bursts requested by port: %0d %0d %0d %0d", share[0], share[1], share[2], share[3]);
    for (int p = 0; p < P; p++) begin
      if (4 * share[p] < share.sum() - P) begin
        $error("port %0d got %0d of %0d bursts", p, share[p], share.sum());
        errors++;
      end
    end
  endtask

`include "review_cases.svh"

  initial begin
    for (int p = 0; p < P; p++) begin
      exp_end[p] = -1;
      check_margin[p] = 1'b0;
      flush_now[p] = 1'b0;
      next_skip[p] = 1'b0;
      launch_delay[p] = 30;
      set_lane(p, 100, 100, 100);
    end
    do_reset();
    review_rready_after_reset();
    test_reset_values();
    test_carry();
    test_registers();
    test_traffic(3);
    test_rows();
    test_stop();
    for (int k = 0; k < 4; k++) test_format(k);
    for (int k = 0; k < 3; k++) test_bus(k);
    test_step(1'b0);
    test_step(1'b1);
    test_step_armed();
    test_step_stop();
    review_take_in_sequence(5, 40);
    review_take_in_sequence(0, 1);
    review_take_in_sequence(1, 2);
    review_take_in_sequence(12, 1);
    for (int k = 0; k < 20; k++) review_error_address_window(k);
    test_reset();
    test_arbiter();
    test_slow_memory();
    test_line_rate();

    $display("beats %0d, interleaved %0d, reordered bursts %0d, write and read in one cycle %0d",
             beats_total, interleaves, reorders, meet_cycles);
    $display("records checked %0d, lines %0d, launched %0d, flushed %0d",
             checked_total, lines_total.sum(), launched_total, flushed_total);
    $display("next time known %0d cycles, unknown %0d cycles", next_known, next_unknown);
    $display("steps: %0d records discarded, %0d restarts moved the loop start", discarded_total,
             moved_total);
    if (interleaves == 0 || reorders == 0 || meet_cycles == 0 || discarded_total == 0
        || moved_total == 0 || flushed_total == 0 || next_known == 0 || next_unknown == 0) begin
      $error("interleaving, reorder, a write meeting a read, or a step case not exercised");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
