  // checking pauses while a test must look at the frames itself first
  bit checking = 1;

  // counters may lag a frame by 1 us
  localparam longint STAT_DELAY_WORDS = 391;

  // register response time in the core
  localparam longint REG_RESPONSE_WORDS = 256;

  // configuration writes go to the design through the host and to the model
  logic [21:0] pending_addr[$];
  logic [31:0] pending_data[$];

  function automatic void cfg_write(int unsigned addr, logic [31:0] data);
    pending_addr.push_back(22'(addr));
    pending_data.push_back(data);
    model.write(22'(addr), data);
    if (loopback) loop_model.write(22'(addr), data);
  endfunction

  task automatic cfg_flush();
    if (!loopback && pending_addr.size() != 0) host.write_stream(pending_addr, pending_data);
    pending_addr.delete();
    pending_data.delete();
  endtask

  function automatic fixed_t after(fixed_t t, longint delta_ns);
    return (delta_ns < 0) ? t - ns_fixed(-delta_ns) : t + ns_fixed(delta_ns);
  endfunction

  function automatic fixed_t now();
    return gm.timeline.time_of(word);
  endfunction

  task automatic wait_until(fixed_t t);
    while (now() < t) @(posedge clk_core);
  endtask

  task automatic wait_ns(longint ns);
    repeat ((ns * 1000 + 2 * CORE_HALF_PS - 1) / (2 * CORE_HALF_PS)) @(posedge clk_core);
  endtask

  always @(negedge rst_core_n) gm.core_reset();

  task automatic reset_all();
    rst_core_n = 0;
    rst_host_n = 0;
    repeat (20) @(posedge clk_host);

    // releases come 1 ps after the edge, so the reset synchronizers never sample them changing
    #1ps rst_host_n = 1;
    @(posedge clk_core);
    #1ps rst_core_n = 1;
    repeat (10) @(posedge clk_host);
  endtask

  // bring the block up with its clock just below a whole second
  task automatic boot();
    stg_time_t start;
    reset_all();
    start.sec = 10;
    start.ns = 999_980_000;
    if (loopback) begin
      gm.anchor(word, to_fixed(start));
      return;
    end
    host.expect_read(22'(WIN_GLOBAL_BASE + G_ID), ID_VALUE);
    host.expect_read(22'(WIN_GLOBAL_BASE + G_VERSION), VERSION_VALUE);
    host.expect_read(22'(WIN_GLOBAL_BASE + G_CFG_PORTS), {8'(CFG.ports), 8'(CFG.be_slots), 16'(CFG.templates)});
    host.expect_read(22'(WIN_GLOBAL_BASE + G_CFG_SIZE), {16'(CFG.entries), 16'(CFG.streams)});
    gm.set_clock(start);
  endtask

  // descriptors
  typedef struct {
    int            stream;
    int            port;
    bit            be;
    bit            ts;
    int            tmpl;
    stg_len_mode_e len_mode;
    int            len_min;
    int            len_max;
    stg_pay_mode_e pay_mode;
    logic [31:0]   pay_word;
    fixed_t        start;
    fixed_t        stop;
    bit            disabled;
    stg_inj_e      inj;
    int            inj_n;
    int            inj_count;
  } stream_cfg_t;

  // templates: header bytes, layout and modifiers
  typedef struct {
    logic [2:0]  op;
    int          offset;
    int          width;
    logic [31:0] step;
    logic [31:0] min;
    logic [31:0] max;
    int          list_last;
  } mod_cfg_t;

  function automatic void ethernet_header(ref byte unsigned header[$], input int tmpl, input logic [15:0] type_field);
    header = '{8'h02, 8'h00, 8'h5E, 8'h10, 8'h00, 8'(tmpl), 8'h02, 8'h00, 8'h5E, 8'h20, 8'h00, 8'(tmpl),
               type_field[15:8], type_field[7:0]};
  endfunction

  // check every frame received so far, in arrival order per port
  longint frame_start[PORTS][$];
  longint frame_end[PORTS][$];
  int     frame_stream[PORTS][$];

  function automatic void check_received();
    for (int p = 0; p < PORTS; p++) begin
      while (rx_records[p].size() != 0) begin
        stg_rx_record r;
        r = rx_records[p].pop_front();
        sb.check_frame(p, r.data, r.start_word, r.term_byte);
        frame_start[p].push_back(r.start_word);
        frame_end[p].push_back(r.term_byte / 8);
        frame_stream[p].push_back(sb.last_stream);
      end
    end
  endfunction

  // frames of a port (or of one stream) that must and that may be counted at a read
  function automatic void counted_bounds(int port, int stream, longint issued, longint answered,
                                         output int lower, output int upper);
    lower = 0;
    upper = 0;
    for (int i = 0; i < frame_start[port].size(); i++) begin
      if (stream >= 0 && frame_stream[port][i] != stream) continue;
      if (frame_end[port][i] + STAT_DELAY_WORDS < issued) lower++;
      if (frame_start[port][i] <= answered) upper++;
    end
  endfunction

  task automatic read_counter(int unsigned addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] resp;
    host.read(22'(addr), low, resp);
    host.read(22'(addr + 4), high, resp);
    value = longint'({high, low});
  endtask

  // port counters are live, stream counters hold the latest snapshot
  task automatic check_counters(int ports, bit expect_no_late);
    longint issued;
    longint answered;
    longint counted;
    longint again;
    logic [31:0] snapshots;
    logic [1:0] resp;
    int lower;
    int upper;
    int stream;

    for (int p = 0; p < ports; p++) begin
      issued = word;
      read_counter(WIN_STAT_PORT_BASE + p * STAT_PORT_STRIDE + S_FRAMES, counted);
      answered = word;
      repeat (2000) @(posedge clk_core);
      check_received();
      counted_bounds(p, -1, issued, answered, lower, upper);
      expect_true(counted >= lower && counted <= upper,
                  $sformatf("port %0d frame counter %0d, %0d to %0d expected", p, counted, lower, upper));
      if (expect_no_late) begin
        read_counter(WIN_STAT_PORT_BASE + p * STAT_PORT_STRIDE + S_LATE, counted);
        expect_true(counted == 0, $sformatf("port %0d late counter %0d", p, counted));
      end
    end

    // one stream of port 0 through a snapshot
    if (frame_stream[0].size() == 0) return;
    stream = frame_stream[0][0];
    host.read(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT_STATUS), snapshots, resp);
    issued = word;
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    answered = word;
    host.expect_read(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT_STATUS), 32'(16'(snapshots + 1)), 32'hFFFF);
    read_counter(WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE + SS_FRAMES, counted);
    repeat (2000) @(posedge clk_core);
    check_received();
    counted_bounds(0, stream, issued, answered, lower, upper);
    expect_true(counted >= lower && counted <= upper,
                $sformatf("stream %0d snapshot frame counter %0d, %0d to %0d expected", stream, counted, lower,
                          upper));
    read_counter(WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE + SS_FRAMES, again);
    expect_true(again == counted, $sformatf("stream %0d snapshot counter moved from %0d to %0d without a snapshot",
                                            stream, counted, again));
  endtask

  // per-port counter read as one 64-bit value
  task automatic port_counter(int port, int unsigned offset, output longint value);
    read_counter(WIN_STAT_PORT_BASE + port * STAT_PORT_STRIDE + offset, value);
  endtask

  // a step under traffic with every check of the step sequence; the ports past the active ones must
  // flush nothing and stay silent
  int step_count = 0;

  task automatic step_under_traffic(longint offset_ns, int ports);
    step_count++;
    step_checked($sformatf("%s_step_%0d", test_name, step_count), offset_ns);
  endtask

  task automatic run_until(fixed_t t);
    while (now() < t) begin
      repeat (256) @(posedge clk_core);
      if (checking) check_received();
    end
  endtask

  function automatic void open_pcaps();
    for (int p = 0; p < PORTS; p++) sb.open_pcap(p, $sformatf("%s/%s_%0d_port%0d.pcap", out_dir, label, seed, p));
  endfunction

  function automatic int rx_errors();
    int total;
    total = 0;
    total += g_rx[0].rx.errors;
    // the one-port netlist build has no receivers past port 0 to name
`ifndef STG_TB_NETLIST
    if (PORTS > 1) total += g_rx[1].rx.errors;
    if (PORTS > 2) total += g_rx[2].rx.errors;
    if (PORTS > 3) total += g_rx[3].rx.errors;
`endif
    return total;
  endfunction

  function automatic void report_ports();
    for (int p = 0; p < PORTS; p++) begin
      $display("tb: port %0d time-triggered %0d background %0d late %0d unforced late %0d dropped %0d",
               p, sb.tt_frames[p], sb.be_frames[p], sb.late[p], sb.late_unforced[p], model.dropped[p]);
    end
  endfunction

  task automatic finish_test();
    int total;
    check_received();
    check_background_flushed_at_end();
    sb.close_pcaps();
    report_ports();
    total = failures + sb.errors + rx_errors() + host.errors + gm.errors + model.errors;
    if (sb.expect_faults) total = failures + rx_errors() + host.errors + gm.errors + model.errors;
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", total);
    $finish;
  endtask

  function automatic void expect_true(bit condition, string text);
    if (!condition) begin
      failures++;
      $error("check: %s", text);
    end
  endfunction

  // configuration scripts: one command a line, numbers in C notation, # starts a comment
  fixed_t script_horizon;

  task automatic run_script(string path);
    int fd;
    int line_number;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      expect_true(0, $sformatf("cannot open script %s", path));
      return;
    end
    script_horizon = '0;
    line_number = 0;
    while ($fgets(line, fd)) begin
      string command;
      string word2;
      string word3;
      string word4;
      string word5;
      int fields;
      bit ok;
      line_number++;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") begin
          line = line.substr(0, i - 1);
          break;
        end
      end
      command = "";
      word2 = "";
      word3 = "";
      word4 = "";
      word5 = "";
      fields = $sscanf(line, "%s %s %s %s %s", command, word2, word3, word4, word5);
      if (fields <= 0 || command == "") continue;
      script_command(command, word2, word3, word4, word5, ok);
      if (!ok) begin
        expect_true(0, $sformatf("%s:%0d: cannot parse '%s'", path, line_number, line));
      end
    end
    $fclose(fd);
    cfg_flush();
  endtask

  function automatic longint number(string text);
    longint value;
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X")) begin
      void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
    end else if (text.len() > 0 && text[0] == "-") begin
      void'($sscanf(text.substr(1, text.len() - 1), "%d", value));
      value = -value;
    end else begin
      void'($sscanf(text, "%d", value));
    end
    return value;
  endfunction

  task automatic script_command(string command, string a, string b, string c, string d, output bit ok);
    fixed_t swap;
    ok = 1;
    case (command)
      "write": begin
        if (c == "error") begin
          cfg_flush();
          host.write_ok(22'(number(a)), 32'(number(b)), 1);
        end else begin
          cfg_write(32'(number(a)), 32'(number(b)));
        end
      end
      "write_strb": begin
        logic [1:0] resp;
        cfg_flush();
        host.write(22'(number(a)), 32'(number(b)), resp, 4'(number(c)));
        expect_true(resp == 2'b10, $sformatf("write with strobes %s to %s answered %0d", c, a, resp));
      end
      "read": begin
        cfg_flush();
        if (b == "error") host.expect_read(22'(number(a)), '0, '0, 1);
        else host.expect_read(22'(number(a)), 32'(number(b)), c == "" ? '1 : 32'(number(c)));
      end
      "wait": begin
        cfg_flush();
        wait_ns(number(a));
      end
      "run": begin
        cfg_flush();
        script_horizon = now() + ns_fixed(number(a));
        run_until(script_horizon);
      end
      "commit": begin
        if (a == "streams") commit_streams(number(b), c == "refused");
        else if (a == "calendar") commit_calendar(int'(number(b)), number(c), d != "", 3'(number(d)), swap);
        else ok = 0;
      end
      default: ok = 0;
    endcase
  endtask

  // The longer configuration steps are class methods, which Verilator compiles once, where a module
  // task would be inlined at every call. The tasks after the class keep the names that the tests call.
  class env_steps;

    function automatic stream_cfg_t stream_default(int stream, int port, int tmpl, int len);
      stream_cfg_t s;
      s.stream = stream;
      s.port = port;
      s.be = 0;
      s.ts = 0;
      s.tmpl = tmpl;
      s.len_mode = LEN_FIXED;
      s.len_min = len;
      s.len_max = len;
      s.pay_mode = PAY_PRBS31;
      s.pay_word = 32'hA5C3_0F96;
      s.start = '0;
      s.stop = '0;
      s.disabled = 0;
      s.inj = INJ_NONE;
      s.inj_n = 1;
      s.inj_count = 0;
      return s;
    endfunction

    function automatic void cfg_time(int unsigned addr, fixed_t t);
      stg_time_t v;
      v = from_fixed(t);
      cfg_write(addr, 32'(v.sec[47:32]));
      cfg_write(addr + 4, v.sec[31:0]);
      cfg_write(addr + 8, v.ns);
    endfunction

    function automatic void write_stream_desc(stream_cfg_t s, bit mark = 1);
      int unsigned base;
      base = WIN_DESC_BASE + s.stream * DESC_STRIDE;
      cfg_write(base + D_CTRL, 32'(!s.disabled << D_CTRL_EN | s.be << D_CTRL_BE | s.port << D_CTRL_PORT_LSB |
                                   s.ts << D_CTRL_TS | s.tmpl << D_CTRL_TMPL_LSB));
      cfg_write(base + D_LEN_MODE, 32'(s.len_mode));
      cfg_write(base + D_LEN_MIN, 32'(s.len_min));
      cfg_write(base + D_LEN_MAX, 32'(s.len_max));
      cfg_write(base + D_PAY_MODE, 32'(s.pay_mode));
      cfg_write(base + D_PAY_WORD, s.pay_word);
      cfg_time(base + D_START_SEC_HI, s.start);
      cfg_time(base + D_STOP_SEC_HI, s.stop);
      cfg_write(base + D_INJ_CTRL, 32'(s.inj));
      cfg_write(base + D_INJ_N, 32'(s.inj_n));
      cfg_write(base + D_INJ_COUNT, 32'(s.inj_count));
      if (mark) cfg_write(WIN_STRM_CTRL_BASE + M_MARK_STREAM, 32'(s.stream));
    endfunction

    function automatic void write_template(int tmpl, const ref byte unsigned header[$], input int ipv4_off,
                                           input int udp_off, input int sig_off, input logic [3:0] flags,
                                           const ref mod_cfg_t mods[$], input bit mark = 1);
      for (int w = 0; w < 32; w++) begin
        logic [31:0] value;
        for (int b = 0; b < 4; b++) value[8*b+:8] = (4 * w + b < header.size()) ? header[4*w+b] : 8'h00;
        cfg_write(WIN_TMPL_BASE + tmpl * TMPL_STRIDE + 4 * w, value);
      end
      cfg_write(WIN_LAYOUT_BASE + tmpl * LAYOUT_STRIDE + L_LAYOUT,
                {8'(sig_off), 8'(udp_off), 8'(ipv4_off), 8'(header.size())});
      cfg_write(WIN_LAYOUT_BASE + tmpl * LAYOUT_STRIDE + L_FLAGS, 32'(flags));
      for (int k = 0; k < MODS; k++) begin
        mod_cfg_t m;
        int unsigned def;
        m = (k < mods.size()) ? mods[k] : '{op: MOD_NONE, offset: 0, width: 1, step: 0, min: 0, max: 0,
                                             list_last: 0};
        cfg_write(WIN_LAYOUT_BASE + tmpl * LAYOUT_STRIDE + L_MOD_POS + 4 * k,
                  32'((m.op != MOD_NONE) << L_MOD_POS_EN | (m.width - 1) << 8 | m.offset));
        def = WIN_MODDEF_BASE + tmpl * MODDEF_STRIDE + k * MODDEF_SLOT_STRIDE;
        cfg_write(def + F_OP, 32'(m.op) | 32'(m.list_last << F_OP_LIST_LSB));
        cfg_write(def + F_STEP, m.step);
        cfg_write(def + F_MIN, m.min);
        cfg_write(def + F_MAX, m.max);
        if (m.op == MOD_LIST) begin
          for (int i = 0; i < LIST_LEN; i++) begin
            cfg_write(WIN_LIST_BASE + tmpl * LIST_STRIDE + k * LIST_SLOT_STRIDE + 4 * i, 32'(8'h30 + 7 * i));
          end
        end
      end
      if (mark) cfg_write(WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE, 32'(tmpl));
    endfunction

    // layer 2 with the signature right after the type field
    function automatic void template_l2(int tmpl, const ref mod_cfg_t mods[$]);
      byte unsigned header[$];
      ethernet_header(header, tmpl, 16'h88B5);
      write_template(tmpl, header, 0, 0, 14, 4'(1 << L_FLAG_SIG), mods);
    endfunction

    // ipv4 and udp with the signature at the start of the udp payload
    function automatic void template_udp(int tmpl, const ref mod_cfg_t mods[$], input bit sig = 1, input bit mark = 1);
      byte unsigned header[$];
      byte unsigned ip[$];
      ethernet_header(header, tmpl, 16'h0800);
      ip = '{8'h45, 8'h00, 8'h00, 8'h00, 8'h12, 8'h34, 8'h40, 8'h00, 8'h40, 8'h11, 8'h00, 8'h00,
             8'd10, 8'd0, 8'd0, 8'(tmpl), 8'd10, 8'd1, 8'd0, 8'd2,
             8'h13, 8'h88, 8'h13, 8'h89, 8'h00, 8'h00, 8'h00, 8'h00};
      foreach (ip[i]) header.push_back(ip[i]);
      write_template(tmpl, header, 14, 34, 42,
                     4'(1 << L_FLAG_IPV4 | 1 << L_FLAG_UDP_LEN | 1 << L_FLAG_UDP_CSUM | sig << L_FLAG_SIG), mods, mark);
    endfunction

    function automatic void write_calendar(int port, fixed_t base, longint cycle_ns, const ref longint offset[$],
                                           const ref int stream[$]);
      int unsigned ctrl;
      ctrl = WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE;
      cfg_time(ctrl + C_ADMIN_BASE_SEC_HI, base);
      cfg_write(ctrl + C_ADMIN_CYCLE_NS, 32'(cycle_ns));
      cfg_write(ctrl + C_ADMIN_COUNT, 32'(offset.size()));
      foreach (offset[i]) begin
        cfg_write(WIN_CAL_BANK_BASE + port * CAL_BANK_STRIDE + i * CAL_ENTRY_STRIDE + E_OFFSET_NS, 32'(offset[i]));
        cfg_write(WIN_CAL_BANK_BASE + port * CAL_BANK_STRIDE + i * CAL_ENTRY_STRIDE + E_STREAM, 32'(stream[i]));
      end
    endfunction

    task automatic write_time_host(int unsigned addr, fixed_t t);
      stg_time_t v;
      v = from_fixed(t);
      host.write_ok(22'(addr), 32'(v.sec[47:32]));
      host.write_ok(22'(addr + 4), v.sec[31:0]);
      host.write_ok(22'(addr + 8), v.ns);
    endtask

    task automatic read_status(int unsigned addr, output logic [1:0] state, output logic [2:0] reason);
      logic [31:0] data;
      logic [1:0] resp;
      host.read(22'(addr), data, resp);
      state = data[1:0];
      reason = data[6:4];
    endtask

    // calendar commit; returns the swap instant the model expects
    task automatic commit_calendar(int port, longint delta_ns, bit expect_refused = 0,
                                   logic [2:0] reason_expected = CR_TIME, output fixed_t swap);
      int unsigned base;
      logic [1:0] state;
      logic [2:0] reason;
      logic [31:0] data;
      logic [1:0] resp;
      stg_time_t s_read;
      fixed_t change;
      cfg_flush();
      change = after(word_time(now()), delta_ns);
      swap = '0;
      if (loopback) begin
        swap = model.cal_commit(port, change);
        void'(loop_model.cal_commit(port, change));
        return;
      end
      base = WIN_GLOBAL_BASE + G_CAL_COMMIT_BASE + port * G_CAL_COMMIT_STRIDE;
      write_time_host(base + G_CAL_CHANGE_SEC_HI, change);
      host.write_ok(22'(base + G_CAL_COMMIT), 32'd1);
      read_status(base + G_CAL_STATUS, state, reason);
      if (expect_refused) begin
        if (state == CS_PENDING && reason == reason_expected) return;
        if (state != CS_REFUSED || reason != reason_expected) begin
          host.fail($sformatf("calendar commit of port %0d at %s: state %0d reason %0d, expected refusal %0d",
                              port, time_str(change), state, reason, reason_expected));
        end
        return;
      end
      if (state != CS_PENDING && state != CS_DONE) begin
        host.fail($sformatf("calendar commit of port %0d at %s: state %0d reason %0d", port, time_str(change),
                            state, reason));
        return;
      end
      swap = model.cal_commit(port, change);

      // swap instant as the engine computed it, once the commit phase is past computing
      for (int i = 0; i < 50; i++) begin
        host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + C_STATE), data, resp);
        if (data[5:4] != 2'd1) break;
      end
      if (data[5:4] == 2'd1) begin
        host.fail($sformatf("port %0d: swap instant never known, C_STATE %08x", port, data));
        return;
      end
      host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + C_SWAP_SEC_HI), data, resp);
      s_read.sec[47:32] = data[15:0];
      host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + C_SWAP_SEC_LO), data, resp);
      s_read.sec[31:0] = data;
      host.read(22'(WIN_CAL_CTRL_BASE + port * CAL_CTRL_STRIDE + C_SWAP_NS), data, resp);
      s_read.ns = data;
      if (to_fixed(s_read) != swap) begin
        host.fail($sformatf("port %0d: swap instant %s, expected %s", port, time_str(to_fixed(s_read)),
                            time_str(swap)));
      end
    endtask

    // change time relative to the time at the request, after pending writes are flushed
    task automatic commit_streams(longint delta_ns, bit expect_refused = 0, bit wait_done = 1);
      int unsigned base;
      logic [1:0] state;
      logic [2:0] reason;
      fixed_t change;
      cfg_flush();
      change = after(word_time(now()), delta_ns);
      if (loopback) begin
        model.strm_commit(change);
        loop_model.strm_commit(change);
        return;
      end
      base = WIN_GLOBAL_BASE;
      write_time_host(base + G_STRM_CHANGE_SEC_HI, change);
      host.write_ok(22'(base + G_STRM_COMMIT), 32'd1);
      read_status(base + G_STRM_STATUS, state, reason);
      if (expect_refused) begin
        if (state != CS_REFUSED && !(state == CS_PENDING && reason != CR_NONE)) begin
          host.fail($sformatf("stream commit at %s accepted, expected a refusal", time_str(change)));
        end
        return;
      end
      if (state != CS_PENDING && state != CS_DONE) begin
        host.fail($sformatf("stream commit at %s: state %0d reason %0d", time_str(change), state, reason));
        return;
      end
      model.strm_commit(change);
      if (!wait_done) return;
      wait_until(change);
      for (int i = 0; i < 200 && state != CS_DONE; i++) begin
        wait_ns(200);
        read_status(base + G_STRM_STATUS, state, reason);
      end
      if (state != CS_DONE) host.fail($sformatf("stream commit at %s never done", time_str(change)));
    endtask

  endclass

  env_steps steps = new;

  function automatic stream_cfg_t stream_default(int stream, int port, int tmpl, int len);
    return steps.stream_default(stream, port, tmpl, len);
  endfunction

  function automatic void cfg_time(int unsigned addr, fixed_t t);
    steps.cfg_time(addr, t);
  endfunction

  function automatic void write_stream_desc(stream_cfg_t s, bit mark = 1);
    steps.write_stream_desc(s, mark);
  endfunction

  function automatic void write_template(int tmpl, const ref byte unsigned header[$], input int ipv4_off,
                                         input int udp_off, input int sig_off, input logic [3:0] flags,
                                         const ref mod_cfg_t mods[$], input bit mark = 1);
    steps.write_template(tmpl, header, ipv4_off, udp_off, sig_off, flags, mods, mark);
  endfunction

  function automatic void template_l2(int tmpl, const ref mod_cfg_t mods[$]);
    steps.template_l2(tmpl, mods);
  endfunction

  function automatic void template_udp(int tmpl, const ref mod_cfg_t mods[$], input bit sig = 1, input bit mark = 1);
    steps.template_udp(tmpl, mods, sig, mark);
  endfunction

  function automatic void write_calendar(int port, fixed_t base, longint cycle_ns, const ref longint offset[$],
                                         const ref int stream[$]);
    steps.write_calendar(port, base, cycle_ns, offset, stream);
  endfunction

  task automatic write_time_host(int unsigned addr, fixed_t t);
    steps.write_time_host(addr, t);
  endtask

  task automatic read_status(int unsigned addr, output logic [1:0] state, output logic [2:0] reason);
    steps.read_status(addr, state, reason);
  endtask

  task automatic commit_calendar(int port, longint delta_ns, bit expect_refused = 0,
                                 logic [2:0] reason_expected = CR_TIME, output fixed_t swap);
    steps.commit_calendar(port, delta_ns, expect_refused, reason_expected, swap);
  endtask

  task automatic commit_streams(longint delta_ns, bit expect_refused = 0, bit wait_done = 1);
    steps.commit_streams(delta_ns, expect_refused, wait_done);
  endtask
