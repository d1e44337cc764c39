  // receive wires: idle, the transmit pins of the same port, the link model or the receive-only source
  localparam int RX_IDLE = 0;
  localparam int RX_STRAIGHT = 1;
  localparam int RX_LINK = 2;
  localparam int RX_SOURCE = 3;

  // records reach the figures this many cycles after their end word at most, with margin
  localparam longint RX_SETTLE_WORDS = 400;

  // The reference takes each word this many cycles late, because the time line learns of a set or
  // step only once the event latch has been read back. Port settings therefore reach the reference
  // through rx_setting_due at the word their write was answered, and run_rx_test fails a test that
  // ends before the reference has taken the last busy word of every port.
  localparam longint RX_FEED_LAG = 2_048;

  int                rx_mode[PORTS];
  logic [63:0]       rx_drive_d[PORTS];
  logic [7:0]        rx_drive_c[PORTS];
  stg_rx_clock       rx_clock;
  stg_link_model     link[PORTS];
  stg_rx_source      source[PORTS];
  stg_rx_ref         rx_ref;

  initial begin
    rx_clock = new(gm.timeline);
    rx_ref = new(PORTS, CFG.streams);
    for (int p = 0; p < PORTS; p++) begin
      rx_mode[p] = RX_IDLE;
      rx_drive_d[p] = {8{GMII_IDLE}};
      rx_drive_c[p] = 8'hFF;
      link[p] = new(p, rx_clock, 1);
      link[p].streams = CFG.streams;
      source[p] = new(p, link[p].channel, rx_clock, 1);
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_rx_wire
    assign gmii_rxd[p] = (rx_mode[p] == RX_STRAIGHT) ? gmii_txd[p] : rx_drive_d[p];
    assign gmii_rxc[p] = (rx_mode[p] == RX_STRAIGHT) ? gmii_txc[p] : rx_drive_c[p];
  end

  // measured figures of the frames the reference decoded
  longint rx_seen_frames[PORTS];
  longint rx_seen_records[PORTS];
  longint rx_seen_counter[PORTS][RX_COUNTERS];
  longint rx_lat_min[PORTS];
  longint rx_lat_max[PORTS];
  longint rx_lat_valid[PORTS];
  longint rx_lane4[PORTS];
  longint rx_short_gap[PORTS];
  longint rx_last_end[PORTS];

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      rx_lat_min[p] = -1;
      rx_lat_max[p] = -1;
      rx_last_end[p] = -1;
    end
  end

  // the wire as the design samples it, and the next word to drive
  clocking rx_cb @(posedge clk_core);
    default input #1step;
    input word, rst_core_n, gmii_txd, gmii_txc, gmii_rxd, gmii_rxc;
  endclocking

  typedef struct {
    longint      at;
    logic [63:0] d;
    logic [7:0]  c;
  } rx_pin_word_t;

  rx_pin_word_t rx_pending[PORTS][$];
  longint       rx_fed_word = -1;
  longint       rx_taken_word[PORTS];
  longint       rx_busy_word[PORTS];

  // port register writes, due in the reference from the word the write was answered
  typedef struct {
    longint      issued;
    longint      at;
    int unsigned offset;
    logic [31:0] data;
  } rx_setting_t;

  rx_setting_t rx_setting_due[PORTS][$];
  rx_setting_t rx_setting_windows[PORTS][$];
  bit          rx_self_on = 0;

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      rx_taken_word[p] = -1;
      rx_busy_word[p] = -1;
    end
  end

  always @(rx_cb) begin
    for (int p = 0; p < PORTS; p++) begin
      logic [63:0] d;
      logic [7:0] c;
      if (rx_cb.rst_core_n === 1'b1) begin
        rx_pending[p].push_back('{at: rx_cb.word, d: rx_cb.gmii_rxd[p], c: rx_cb.gmii_rxc[p]});
        if (rx_cb.gmii_rxc[p] !== 8'hFF || rx_cb.gmii_rxd[p] !== {8{GMII_IDLE}}) rx_busy_word[p] = rx_cb.word;
      end
      while (rx_pending[p].size() != 0 && rx_pending[p][0].at <= rx_cb.word - RX_FEED_LAG) begin
        rx_pin_word_t v;
        v = rx_pending[p].pop_front();
        rx_feed(p, v.at, v.d, v.c);
      end
      d = {8{GMII_IDLE}};
      c = 8'hFF;
      link[p].channel.now_word = rx_cb.word;
      case (rx_mode[p])
        RX_LINK: link[p].tick(rx_cb.word, rx_cb.gmii_txd[p], rx_cb.gmii_txc[p], d, c);
        RX_SOURCE: link[p].channel.word_at(rx_cb.word + 1, d, c);
        default: ;
      endcase
      rx_drive_d[p] <= d;
      rx_drive_c[p] <= c;
    end
    rx_fed_word = rx_cb.word - RX_FEED_LAG;
  end

  // a core reset drops the words not yet taken
  function automatic void rx_core_reset();
    for (int p = 0; p < PORTS; p++) begin
      while (rx_pending[p].size() != 0) begin
        rx_pin_word_t v;
        v = rx_pending[p].pop_front();
        rx_feed(p, v.at, v.d, v.c);
      end
    end
    rx_ref.reset(word);
    for (int p = 0; p < PORTS; p++) rx_setting_due[p].delete();
  endfunction

  task automatic rx_catch_up(longint target_word);
    while (rx_fed_word < target_word) @(posedge clk_core);
  endtask

  function automatic void rx_feed(int p, longint w, logic [63:0] d, logic [7:0] c);
    stg_rx_frame ended[$];
    stg_step_mark_t marks;
    longint at;
    fixed_t old_time;
    fixed_t new_time;
    rx_taken_word[p] = w;
    while (rx_setting_due[p].size() != 0 && rx_setting_due[p][0].at <= w) rx_apply_setting(p, rx_setting_due[p].pop_front());
    if (!rx_clock.line.anchored()) return;
    if ($isunknown({d, c})) begin
      failures++;
      $error("rx port %0d word %0d: unknown value on the receive pins", p, w);
      return;
    end

    // the pin time and step marks are worked out only for a word the decoder takes
    if (!rx_ref.decoder[p].takes_word(d, c)) return;
    void'(rx_clock.latest_jump(w, at, old_time, new_time));
    marks.old_time = from_fixed(old_time);
    marks.new_time = from_fixed(new_time);
    rx_ref.push_word(p, w, d, c, from_fixed(rx_clock.arrival(w)), int'(rx_clock.epoch_of(w)), marks, ended);
    foreach (ended[i]) begin
      stg_rx_frame f;
      f = ended[i];
      rx_seen_frames[p]++;
      rx_seen_counter[p][f.counter]++;
      if (f.counter == RX_CNT_GOOD_FRAMES && !f.signature) rx_seen_counter[p][RX_CNT_NO_SIGNATURE]++;
      if (f.no_latency) rx_seen_counter[p][RX_CNT_NO_LATENCY]++;
      if (f.start_lane == 4) rx_lane4[p]++;
      if (rx_last_end[p] == f.start_word) rx_short_gap[p]++;
      rx_last_end[p] = f.end_word;
      if (!f.has_record) continue;
      rx_seen_records[p]++;
      if (rx_self_on) rx_self_check(p, f);
      if (!f.rec.lat_valid) continue;
      rx_lat_valid[p]++;
      if (rx_lat_min[p] < 0 || longint'(f.rec.latency) < rx_lat_min[p]) rx_lat_min[p] = f.rec.latency;
      if (longint'(f.rec.latency) > rx_lat_max[p]) rx_lat_max[p] = f.rec.latency;
    end
  endfunction

  // latencies made up by the self-check, in wire order per port
  longint rx_self_expect[PORTS][$];
  int     rx_self_records;

  function automatic void rx_self_check(int p, stg_rx_frame f);
    longint latency;
    rx_self_records++;
    if (rx_self_expect[p].size() == 0) begin
      failures++;
      $error("rx self-check: port %0d decoded a record that was never made: %s", p, f.describe());
      return;
    end
    latency = rx_self_expect[p].pop_front();
    if (!f.rec.lat_valid || longint'(f.rec.latency) != latency) begin
      failures++;
      $error("rx self-check: port %0d latency %0d valid %0d, made with %0d", p, f.rec.latency, f.rec.lat_valid,
             latency);
    end
  endfunction

  // port registers, mirrored into the reference at the word the write was answered
  task automatic rx_write_port(int p, int unsigned offset, logic [31:0] data, bit expect_error = 0);
    longint issued;
    issued = word;
    host.write_ok(22'(WIN_RX_BASE + p * RX_PORT_STRIDE + offset), data, expect_error);
    if (expect_error) return;
    rx_setting_due[p].push_back('{issued: issued, at: word, offset: offset, data: data});
  endtask

  function automatic bit rx_same_settings(stg_rx_settings_t a, stg_rx_settings_t b);
    if (a.en != b.en || a.max_len != b.max_len || a.lat_max != b.lat_max) return 0;
    for (int k = 0; k < 4; k++) if (a.sig_en[k] != b.sig_en[k] || a.sig_off[k] != b.sig_off[k]) return 0;
    return 1;
  endfunction

  // a changed setting leaves a window in which a frame may take the old or the new value
  function automatic void rx_apply_setting(int p, rx_setting_t setting);
    stg_rx_settings_t previous;
    previous = rx_ref.decoder[p].settings;
    case (setting.offset)
      R_CTRL: rx_ref.decoder[p].settings.en = setting.data[R_CTRL_EN];
      R_SIG_OFF0, R_SIG_OFF1, R_SIG_OFF2, R_SIG_OFF3: begin
        int k;
        k = (setting.offset - R_SIG_OFF0) / 4;
        rx_ref.decoder[p].settings.sig_off[k] = setting.data[7:0];
        rx_ref.decoder[p].settings.sig_en[k] = setting.data[R_SIG_OFF_EN];
      end
      R_MAX_LEN: rx_ref.decoder[p].settings.max_len = setting.data[13:0];
      R_LAT_MAX: rx_ref.decoder[p].settings.lat_max = setting.data;
      default: ;
    endcase
    if (!rx_same_settings(rx_ref.decoder[p].settings, previous)) rx_setting_windows[p].push_back(setting);
  endfunction

  // frames on the wire must keep the word that takes their settings out of every write window
  function automatic void rx_check_windows(int p);
    foreach (link[p].channel.log[i]) begin
      longint taken;
      taken = link[p].channel.log[i].start_word + (link[p].channel.log[i].start_lane == 4);
      for (int j = 0; j < rx_setting_windows[p].size(); j++) begin
        if (taken >= rx_setting_windows[p][j].issued && taken <= rx_setting_windows[p][j].at) begin
          failures++;
          $error("rx port %0d: frame starting in word %0d takes its settings while offset 0x%02x is written in words %0d to %0d",
                 p, link[p].channel.log[i].start_word, rx_setting_windows[p][j].offset, rx_setting_windows[p][j].issued,
                 rx_setting_windows[p][j].at);
        end
      end
    end
  endfunction

  // candidates 0 and 1 at the signature offsets of the layer 2 and udp templates
  task automatic rx_enable(int p, int off0 = 14, int off1 = 42, int off2 = -1, int off3 = -1);
    int offsets[4];
    offsets = '{off0, off1, off2, off3};
    for (int k = 0; k < 4; k++) begin
      rx_write_port(p, R_SIG_OFF0 + 4 * k, offsets[k] < 0 ? 32'h0 : 32'(offsets[k] | 1 << R_SIG_OFF_EN));
    end
    rx_write_port(p, R_CTRL, 32'(1 << R_CTRL_EN));
  endtask

  // the write reaches the core between these two words
  longint rx_clear_issued = -1;
  longint rx_clear_answered = -1;
  longint rx_snap_issued = -1;
  longint rx_snap_answered = -1;
  int     rx_clears;
  int     rx_snapshots;

  task automatic rx_clear();
    longint issued;
    issued = word;
    host.write_ok(22'(WIN_RX_BASE + R_CLEAR), 32'd1);
    rx_clear_issued = issued;
    rx_clear_answered = word;
    rx_ref.clear(word);
    rx_clears++;
  endtask

  task automatic rx_snapshot();
    longint issued;
    issued = word;
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    rx_snap_issued = issued;
    rx_snap_answered = word;
    rx_ref.snapshot(word);
    rx_snapshots++;
  endtask

  task automatic rx_read_word(int unsigned addr, output logic [31:0] data);
    logic [1:0] resp;
    host.read(22'(addr), data, resp);
    if (resp != 2'b00) begin
      failures++;
      $error("rx read of 0x%06x answered %0d", addr, resp);
    end
  endtask

  task automatic rx_read_wide(int unsigned addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    rx_read_word(addr, low);
    rx_read_word(addr + 4, high);
    value = {high, low};
  endtask

  // a row read through the snapshot, figures outside the mask read as zero
  task automatic rx_read_row(int stream, bit mask[RX_FIGURES], output stg_rx_ref_row_t value);
    foreach (value[f]) begin
      logic [31:0] low;
      value[f] = 0;
      if (!mask[f]) continue;
      if (RX_FIG_WIDE[f]) rx_read_wide(WIN_RX_STRM_BASE + stream * RX_STRM_STRIDE + RX_FIG_OFFSET[f], value[f]);
      else begin
        rx_read_word(WIN_RX_STRM_BASE + stream * RX_STRM_STRIDE + RX_FIG_OFFSET[f], low);
        value[f] = low;
      end
    end
  endtask

  // every cut that the snapshot and the clear allow, with the write anywhere between its handshake and
  // its response
  function automatic bit rx_row_allowed(int stream, stg_rx_ref_row_t value, bit mask[RX_FIGURES], output string why);
    int clear_low;
    int clear_high;
    int snap_low;
    int snap_high;
    bit zero;
    why = "";
    if (!rx_ref.snapped || (rx_ref.cleared && !rx_ref.snapshot_after_clear)) begin
      zero = 1;
      foreach (value[f]) if (value[f] != 0) zero = 0;
      if (!zero) why = $sformatf("stream %0d read%s, expected zeros", stream, row_text(value));
      return zero;
    end
    clear_low = rx_ref.cleared ? rx_ref.records_to(stream, rx_clear_issued - RX_CUT_BAND) : 0;
    clear_high = rx_ref.cleared ? rx_ref.records_to(stream, rx_clear_answered) : 0;
    snap_low = rx_ref.records_to(stream, rx_snap_issued - RX_CUT_BAND);
    snap_high = rx_ref.records_to(stream, rx_snap_answered);
    for (int first = clear_low; first <= clear_high; first++) begin
      for (int last = (snap_low > first ? snap_low : first); last <= snap_high; last++) begin
        stg_rx_ref_row_t expected;
        stg_rx_figures figures;
        bit same;
        figures = rx_ref.figures_between(stream, first, last);
        figures.row(expected);
        same = 1;
        foreach (expected[f]) if (mask[f] && expected[f] != value[f]) same = 0;
        if (same) return 1;
        if (why == "") begin
          foreach (expected[f]) if (!mask[f]) expected[f] = 0;
          why = $sformatf("stream %0d read%s, expected%s", stream, row_text(value), row_text(expected));
        end
      end
    end
    if (snap_high > snap_low || clear_high > clear_low) why = $sformatf("%s, %0d cuts tried", why,
                                                                         (clear_high - clear_low + 1) * (snap_high - snap_low + 1));
    return 0;
  endfunction

  int rx_rows_checked;
  int rx_figures_checked;

  task automatic rx_check_row(int stream, bit full = 1);
    bit mask[RX_FIGURES];
    stg_rx_ref_row_t value;
    string why;
    foreach (mask[f]) mask[f] = full || f == RX_FIG_FRAMES;
    rx_read_row(stream, mask, value);
    rx_catch_up(rx_snap_answered > rx_clear_answered ? rx_snap_answered : rx_clear_answered);
    rx_rows_checked++;
    foreach (mask[f]) if (mask[f]) rx_figures_checked++;
    if (!rx_row_allowed(stream, value, mask, why)) begin
      failures++;
      $error("rx figures: %s", why);
    end
  endtask

  longint rx_read_good[PORTS];

  task automatic rx_check_port(int p);
    longint issued[RX_COUNTERS];
    longint answered[RX_COUNTERS];
    longint unsigned value[RX_COUNTERS];
    for (int counter = 0; counter < RX_COUNTERS; counter++) begin
      issued[counter] = word;
      rx_read_wide(WIN_RX_BASE + p * RX_PORT_STRIDE + R_GOOD_FRAMES + 8 * counter, value[counter]);
      answered[counter] = word;
    end
    rx_catch_up(word);
    rx_read_good[p] = value[RX_CNT_GOOD_FRAMES];
    for (int counter = 0; counter < RX_COUNTERS; counter++) begin
      string why;
      if (!rx_counter_allowed(p, counter, issued[counter], answered[counter], value[counter], why)) begin
        failures++;
        $error("rx counters: %s", why);
      end
    end
  endtask

  // streams with records since the latest reset
  function automatic void rx_streams_used(ref int streams[$]);
    streams.delete();
    foreach (rx_ref.history[s]) streams.push_back(s);
  endfunction

  // a snapshot once the wire is quiet, then the counters of every port and the rows of the streams
  // used: all figures of up to full_rows streams spread over the list, and the frame count of the rest
  task automatic rx_check_all(int full_rows = 1_000_000, bit snapshot = 1);
    int streams[$];
    int stride;
    repeat (RX_SETTLE_WORDS) @(posedge clk_core);
    rx_catch_up(word);
    for (int p = 0; p < PORTS; p++) rx_check_port(p);
    if (snapshot) rx_snapshot();
    rx_streams_used(streams);
    stride = (streams.size() + full_rows - 1) / full_rows;
    if (stride < 1) stride = 1;
    foreach (streams[i]) rx_check_row(streams[i], i % stride == 0);
    $display("tb: rx checked %0d rows, %0d figures, %0d streams with records", rx_rows_checked, rx_figures_checked,
             streams.size());
  endtask

  // every frame the wire delivered was decoded once; frames still on the wire may or may not be
  task automatic rx_check_delivered(int p);
    int lower;
    int upper;
    lower = 0;
    upper = 0;
    foreach (link[p].channel.log[i]) begin
      if (link[p].channel.log[i].end_word < rx_fed_word - 2) lower++;
      if (link[p].channel.log[i].start_word <= rx_fed_word) upper++;
    end
    expect_true(rx_seen_frames[p] >= lower && rx_seen_frames[p] <= upper,
                $sformatf("port %0d: wire delivered %0d to %0d frames, reference decoded %0d", p, lower, upper,
                          rx_seen_frames[p]));
  endtask

  // gaps from a terminate to the next start, in bytes, by the length of the frame before
  function automatic void rx_check_gaps(int p, string name);
    int histogram[int][int];
    int shortest;
    shortest = 1_000_000;
    for (int i = 1; i < link[p].channel.log.size(); i++) begin
      stg_link_frame before_gap;
      stg_link_frame after_gap;
      int len;
      int gap;
      before_gap = link[p].channel.log[i-1];
      after_gap = link[p].channel.log[i];
      if (before_gap.term_pos < 0 || after_gap.start_pos < 0) continue;
      len = before_gap.data.size();
      gap = int'(after_gap.start_pos - before_gap.term_pos);
      if (!histogram.exists(len) || !histogram[len].exists(gap)) histogram[len][gap] = 0;
      histogram[len][gap] = histogram[len][gap] + 1;
      if (gap < shortest) shortest = gap;
    end
    foreach (histogram[len]) begin
      string text;
      int counts[int];
      text = "";
      counts = histogram[len];
      foreach (counts[gap]) text = {text, $sformatf(" %0d:%0d", gap, counts[gap])};
      $display("FIGURE %s_gaps port %0d after %0d bytes, gap:count%s", name, p, len, text);
    end
    expect_true(shortest == 5, $sformatf("port %0d: shortest gap %0d bytes, 5 expected", p, shortest));
  endfunction

  function automatic void rx_report(string name);
    for (int p = 0; p < PORTS; p++) begin
      string impairments;
      impairments = "";
      for (int i = 0; i < IMP_COUNT; i++) impairments = {impairments, $sformatf(" %0d", link[p].applied[i])};
      $display("FIGURE %s port %0d frames %0d good %0d records %0d fcs %0d runt %0d oversize %0d code %0d preamble %0d no_signature %0d no_latency %0d",
               name, p, rx_seen_frames[p], rx_seen_counter[p][RX_CNT_GOOD_FRAMES], rx_seen_records[p],
               rx_seen_counter[p][RX_CNT_FCS_ERRORS], rx_seen_counter[p][RX_CNT_RUNTS],
               rx_seen_counter[p][RX_CNT_OVERSIZE], rx_seen_counter[p][RX_CNT_CODE_ERRORS],
               rx_seen_counter[p][RX_CNT_PREAMBLE_ERRORS], rx_seen_counter[p][RX_CNT_NO_SIGNATURE],
               rx_seen_counter[p][RX_CNT_NO_LATENCY]);
      $display("FIGURE %s_latency port %0d valid %0d min %0d ns max %0d ns lane4_starts %0d short_gaps %0d impairments%s",
               name, p, rx_lat_valid[p], rx_lat_min[p], rx_lat_max[p], rx_lane4[p], rx_short_gap[p], impairments);
    end
    $display("FIGURE %s_reads rows %0d figures %0d snapshots %0d clears %0d", name, rx_rows_checked, rx_figures_checked,
             rx_snapshots, rx_clears);
  endfunction

  // keep a source a few dozen words ahead of the wire
  task automatic rx_source_wait(int p, int words = 40);
    while (source[p].ahead() > words) @(posedge clk_core);
  endtask

  // idle calendars, every transmitted frame checked, so that the receive wires can come to rest
  task automatic rx_stop_traffic(int ports);
    fixed_t swap;
    fixed_t latest;
    latest = '0;
    for (int p = 0; p < ports; p++) begin
      stop_calendar(p, swap);
      if (swap > latest) latest = swap;
    end
    run_until(latest + ns_fixed(10_000));
    check_received();
    for (int p = 0; p < ports; p++) void'(sb.check_missing(p, latest + ns_fixed(1_000_000)));
  endtask

  task automatic rx_wait_quiet();
    for (int p = 0; p < PORTS; p++) begin
      while (link[p].channel.last_word >= word || link[p].held != null) @(posedge clk_core);
    end
    repeat (RX_SETTLE_WORDS) @(posedge clk_core);
    rx_catch_up(word);
  endtask

  // every port analyzing, candidates at the two template offsets
  task automatic rx_boot(int ports = PORTS);
    boot();
    for (int p = 0; p < ports; p++) rx_enable(p);
  endtask

  // next sequence number of each made-up stream
  logic [31:0] rx_next_seq[int];

  function automatic logic [31:0] rx_take_seq(int stream);
    if (!rx_next_seq.exists(stream)) rx_next_seq[stream] = 0;
    rx_take_seq = rx_next_seq[stream];
    rx_next_seq[stream]++;
  endfunction

  // overflow must never be seen
  task automatic rx_check_overflow();
    host.expect_read(22'(WIN_RX_BASE + R_STATUS), 32'h0);
    host.expect_read(22'(WIN_RX_BASE + R_OVERFLOWS), 32'h0);
  endtask

  // testbench self-check without host accesses: made-up frames through the reference's decoder
  // give back the stream, number, latency and counter they were made with
  task automatic test_rx_self();
    int expected_records;
    int expected_runts;
    int expected_fcs;
    loopback = 1;
    rx_self_on = 1;
    boot();
    for (int p = 0; p < PORTS; p++) begin
      rx_ref.decoder[p].settings.en = 1;
      rx_ref.decoder[p].settings.sig_en[1] = 1;
      rx_ref.decoder[p].settings.sig_off[1] = 14;
      rx_mode[p] = RX_SOURCE;
    end
    expected_records = 0;
    expected_runts = 0;
    expected_fcs = 0;
    for (int i = 0; i < 400; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        stg_link_frame f;
        int kind;
        kind = source[p].draw(10);
        rx_source_wait(p);
        if (kind == 0) begin
          byte unsigned data[$];
          source[p].random_frame(data, 60);
          seal_frame(data);
          void'(source[p].send_bytes(data, -1, 1 + source[p].draw(5)));
          expected_runts++;
        end else if (kind == 1) begin
          byte unsigned data[$];
          source[p].random_frame(data, 64 + source[p].draw(64));
          seal_frame(data);
          data[20] ^= 8'h01;
          void'(source[p].send_bytes(data, 4, 1));
          expected_fcs++;
        end else begin
          longint latency;
          latency = source[p].draw(5) == 0 ? 0 : longint'(source[p].draw(900_000));
          f = source[p].send(64 + source[p].draw(200), 14, p * 8 + i % 8, 32'(i), latency, 0,
                             source[p].draw(2) * 4, 1 + source[p].draw(8));
          rx_self_expect[p].push_back(latency);
          expected_records++;
        end
      end
    end
    repeat (200) @(posedge clk_core);
    rx_catch_up(word);
    for (int p = 0; p < PORTS; p++) begin
      rx_check_delivered(p);
      expect_true(rx_self_expect[p].size() == 0, $sformatf("port %0d: %0d records never decoded", p,
                                                             rx_self_expect[p].size()));
    end
    expect_true(rx_self_records == expected_records, $sformatf("%0d records decoded, %0d made", rx_self_records,
                                                               expected_records));
    expect_true(rx_seen_counter[0][RX_CNT_RUNTS] + rx_seen_counter[1][RX_CNT_RUNTS] + rx_seen_counter[2][RX_CNT_RUNTS]
                + rx_seen_counter[3][RX_CNT_RUNTS] == expected_runts, "runt count");
    expect_true(rx_seen_counter[0][RX_CNT_FCS_ERRORS] + rx_seen_counter[1][RX_CNT_FCS_ERRORS]
                + rx_seen_counter[2][RX_CNT_FCS_ERRORS] + rx_seen_counter[3][RX_CNT_FCS_ERRORS] == expected_fcs,
                "fcs error count");
    rx_report("rx_self");
  endtask



  // target: four ports of 64-byte frames from all streams at the shortest gap, starts in lanes 0 and 4
  task automatic test_rx_source_rate();
    int rounds;
    longint first_word;
    longint last_word;
    rounds = $test$plusargs("long") ? 8 : 2;
    watchdog_words = 200_000 + longint'(rounds) * CFG.streams * 11 + 2_000_000;
    rx_boot();
    for (int p = 0; p < PORTS; p++) rx_mode[p] = RX_SOURCE;
    first_word = word;
    for (int i = 0; i < rounds * CFG.streams; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        int stream;
        int lane;
        stream = (i + p * CFG.streams / PORTS) % CFG.streams;
        lane = (i % 7 == 3) ? 4 * ((i / 7) % 2) : -1;
        rx_source_wait(p);

        // 67 bytes end in lane 3 or 7, the only ends from which a start comes five bytes later
        void'(source[p].send((i + p) % 2 == 0 ? 64 : 67, 14, stream, rx_take_seq(stream), 100 + source[p].draw(20_000),
                             i % 5 == 0, lane));
      end
    end
    last_word = link[0].channel.last_word;
    rx_wait_quiet();
    rx_check_all(256);
    rx_check_overflow();
    for (int p = 0; p < PORTS; p++) begin
      rx_check_delivered(p);
      expect_true(rx_read_good[p] == longint'(rounds) * CFG.streams, $sformatf("port %0d analyzed %0d good frames of %0d", p,
                                                                          rx_read_good[p], rounds * CFG.streams));
      expect_true(rx_seen_records[p] == longint'(rounds) * CFG.streams, $sformatf("port %0d: %0d records", p,
                                                                             rx_seen_records[p]));
      expect_true(rx_lane4[p] > 0, $sformatf("port %0d: no start in lane 4", p));
      rx_check_gaps(p, "rx_source_rate");
    end
    $display("FIGURE rx_source_rate words_per_frame %0.3f frames_per_port %0d",
             real'(last_word - first_word) / real'(rounds * CFG.streams), rounds * CFG.streams);
    rx_report("rx_source_rate");
  endtask

  // target: the generator at line rate wired straight back on ports 0 and 1, through a delay line
  // of k words on ports 2 and 3
  task automatic test_rx_line_rate();
    mod_cfg_t none[$];
    fixed_t swap;
    longint cycle_ns;
    int frames_per_cycle;
    frames_per_cycle = 1100;
    cycle_ns = 2688 * frames_per_cycle / 100;
    watchdog_words = 3_000_000;
    sb.strict_on_time = 1;
    rx_boot();
    rx_mode[0] = RX_STRAIGHT;
    if (PORTS > 1) rx_mode[1] = RX_STRAIGHT;
    for (int p = 2; p < PORTS; p++) begin
      link[p].delay_words = (p == 2) ? 37 : 1_200;
      rx_mode[p] = RX_LINK;
    end
    template_l2(0, none);
    for (int s = 0; s < CFG.streams; s++) begin
      stream_cfg_t d;
      d = stream_default(s, s / (CFG.streams / PORTS), 0, 64);
      d.pay_mode = PAY_FIXED;
      write_stream_desc(d);
    end
    cfg_flush();
    for (int p = 0; p < PORTS; p++) begin
      longint offset[$];
      int stream[$];
      for (int j = 0; j < frames_per_cycle; j++) begin
        longint w;
        w = (21 * j) / 2;
        offset.push_back((w * 256) / 100 + 1);
        stream.push_back(p * (CFG.streams / PORTS) + j % (CFG.streams / PORTS));
      end
      write_calendar(p, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
    end
    start_traffic(PORTS, swap);
    run_until(swap + ns_fixed(cycle_ns + 3_000));
    rx_stop_traffic(PORTS);
    rx_wait_quiet();
    rx_check_all(128);
    rx_check_overflow();
    for (int p = 0; p < PORTS; p++) begin
      if (rx_mode[p] == RX_LINK) rx_check_delivered(p);
      expect_true(rx_seen_records[p] >= frames_per_cycle, $sformatf("port %0d: %0d records", p, rx_seen_records[p]));
      if (rx_mode[p] == RX_STRAIGHT) begin
        expect_true(rx_lat_min[p] == 0 && rx_lat_max[p] == 0, $sformatf("port %0d wired straight: latency %0d to %0d ns",
                                                                       p, rx_lat_min[p], rx_lat_max[p]));
      end
    end
    rx_check_straight_rows(0);
    rx_report("rx_line_rate");
  endtask

  // rows of the streams of a straight port read zero latency and zero jitter
  task automatic rx_check_straight_rows(int p);
    int streams[$];
    int checked;
    rx_streams_used(streams);
    checked = 0;
    foreach (streams[i]) begin
      bit mask[RX_FIGURES];
      stg_rx_ref_row_t value;
      if (streams[i] / (CFG.streams / PORTS) != p || checked >= 16) continue;
      foreach (mask[f]) mask[f] = f == RX_FIG_LAT_MAX || f == RX_FIG_LAT_SUM || f == RX_FIG_JITTER || f == RX_FIG_LAT_COUNT;
      rx_read_row(streams[i], mask, value);
      expect_true(value[RX_FIG_LAT_MAX] == 0 && value[RX_FIG_LAT_SUM] == 0 && value[RX_FIG_JITTER] == 0 &&
                  value[RX_FIG_LAT_COUNT] > 0, $sformatf("stream %0d on a straight wire:%s", streams[i], row_text(value)));
      checked++;
    end
  endtask

  // target: generator traffic through the link model with every impairment, two steps, snapshots and
  // a clear under traffic
  task automatic test_rx_impaired();
    mod_cfg_t none[$];
    fixed_t swap;
    longint cycle_ns;
    int entries;
    int target;
    int cycles;
    int phase;
    target = $test$plusargs("long") ? 20_000 : 1_500;
    entries = 128;
    cycle_ns = 12_800;
    cycles = (target + entries - 1) / entries + 2;
    watchdog_words = 400_000 + longint'(cycles) * cycle_ns * 100 / 256 * 2;
    sb.strict_on_time = 1;
    rx_boot();
    template_l2(0, none);
    template_udp(1, none);
    for (int p = 0; p < PORTS; p++) begin
      longint offset[$];
      int stream[$];
      for (int i = 0; i < 16; i++) begin
        stream_cfg_t s;
        s = stream_default(p * 64 + i, p, i % 2, 64);
        s.pay_mode = (i % 3 == 0) ? PAY_PRBS31 : PAY_INCR;
        s.len_mode = (i % 3 == 0) ? LEN_FIXED : (i % 3 == 1) ? LEN_INCR : LEN_RAND;
        s.len_min = (i % 2 == 0) ? 64 : 82;
        s.len_max = s.len_min + 60;
        write_stream_desc(s);
      end
      spread_offsets(entries, cycle_ns, 100, offset);
      for (int j = 0; j < entries; j++) stream.push_back(p * 64 + j % 16);
      write_calendar(p, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
      link[p].delay_words = 150;
      link[p].delay_random = 40;
      link[p].all_impairments(60);
      link[p].set_impairment(IMP_OVERSIZE, 40);
      link[p].false_offset = 14;
      rx_mode[p] = RX_LINK;
    end
    start_traffic(PORTS, swap);

    // snapshots with reads under traffic, a clear, and two steps
    for (phase = 0; phase < 10; phase++) begin
      int streams[$];
      run_until(now() + ns_fixed(longint'(cycles) * cycle_ns / 10));
      if (phase == 3) step_under_traffic(1_234_567, PORTS);
      if (phase == 6) step_under_traffic(-40_013, PORTS);
      if (phase == 5) rx_clear();
      rx_snapshot();
      rx_streams_used(streams);
      for (int i = 0; i < 4 && streams.size() != 0; i++) rx_check_row(streams[$urandom_range(streams.size() - 1)]);
      rx_check_port($urandom_range(PORTS - 1));
    end
    rx_stop_traffic(PORTS);
    rx_wait_quiet();
    rx_check_all();
    rx_check_overflow();
    for (int p = 0; p < PORTS; p++) begin
      rx_check_delivered(p);
      for (int i = 0; i < IMP_COUNT; i++) expect_true(link[p].applied[i] > 0, $sformatf("port %0d: impairment %0d never applied",
                                                                                       p, i));
      expect_true(rx_seen_counter[p][RX_CNT_NO_LATENCY] > 0, $sformatf("port %0d: no frame across a step", p));
      expect_true(link[p].tx_frames >= target, $sformatf("port %0d: %0d frames through the link, %0d expected", p,
                                                         link[p].tx_frames, target));
      $display("FIGURE rx_impaired_link port %0d transmitted %0d on the wire %0d", p, link[p].tx_frames,
               link[p].channel.log.size());
    end
    rx_report("rx_impaired");
  endtask

  // review RX1: good frames whose candidates hold signatures that fail only the time check
  task automatic test_rx_false_signature();
    fixed_t arrival;
    int false_only;
    longint lat_max;
    lat_max = 1_000_000;
    rx_boot(1);
    rx_enable(0, 14, 36, 60, 100);
    rx_write_port(0, R_LAT_MAX, 32'(lat_max));
    rx_mode[0] = RX_SOURCE;
    false_only = 0;
    for (int i = 0; i < 3_000; i++) begin
      byte unsigned data[$];
      longint pos;
      int len;
      int kind;
      rx_source_wait(0);
      len = 140 + source[0].draw(200);
      pos = source[0].position(-1, 5);
      arrival = rx_clock.arrival(pos / 8);
      source[0].random_frame(data, len);
      kind = i % 6;
      for (int k = 0; k < 2; k++) begin
        fixed_t launch;
        case ((i / 6 + k) % 5)
          0: launch = arrival + NS_ONE;
          1: launch = arrival - ns_fixed(lat_max + 1);
          2: launch = arrival + ns_fixed(longint'(6 + source[0].draw(90)) * 1_000_000_000);
          3: launch = arrival - ns_fixed(longint'(7 + source[0].draw(3)) * 1_000_000_000 + source[0].draw(999_999_999));
          default: launch = arrival - ns_fixed(longint'(2 + source[0].draw(3)) * 1_000_000_000);
        endcase
        stamp_signature(data, k == 0 ? 14 : 36, source[0].draw(CFG.streams), 32'(source[0].draw(1 << 30)), launch,
                        rx_clock.epoch_of(pos / 8), source[0].draw(2));
      end

      // a true signature above the false ones, at the latency limit in some frames
      if (kind >= 3) stamp_signature(data, kind == 5 ? 100 : 60, 9, rx_take_seq(9),
                                     arrival - ns_fixed(kind == 4 ? lat_max : source[0].draw(900_000)),
                                     rx_clock.epoch_of(pos / 8), 0);
      else false_only++;
      seal_frame(data);
      void'(source[0].channel.place("false signature", data, pos));
    end
    rx_wait_quiet();
    rx_check_all();
    rx_check_delivered(0);
    expect_true(rx_seen_counter[0][RX_CNT_NO_SIGNATURE] == false_only,
                $sformatf("reference: %0d frames without a signature, %0d made", rx_seen_counter[0][RX_CNT_NO_SIGNATURE],
                          false_only));
    expect_true(rx_seen_records[0] == 3_000 - false_only, $sformatf("reference: %0d records", rx_seen_records[0]));
    rx_report("rx_false_signature");
  endtask

  // review RX2: snapshot, an update that copies, then a clear; later records after the next snapshot
  task automatic test_rx_clear_copy();
    rx_boot(1);
    rx_mode[0] = RX_SOURCE;
    for (int i = 0; i < 100; i++) begin
      rx_source_wait(0);
      void'(source[0].send(64 + i % 8, 14, 6, rx_take_seq(6), 500 + i));
      if (i % 4 == 0) void'(source[0].send(80, 14, 8, rx_take_seq(8), 700));
    end
    rx_wait_quiet();
    rx_snapshot();
    for (int s = 6; s <= 8; s++) rx_check_row(s);

    // one record of stream 6 copies its row, then the clear
    void'(source[0].send(64, 14, 6, rx_take_seq(6), 900));
    rx_wait_quiet();
    rx_clear();
    for (int s = 6; s <= 8; s++) rx_check_row(s);
    rx_check_port(0);
    rx_snapshot();
    for (int s = 6; s <= 8; s++) rx_check_row(s);

    // records after the clear start the streams afresh
    for (int i = 0; i < 5; i++) void'(source[0].send(66, 14, 6, rx_take_seq(6), 300 + 10 * i));
    void'(source[0].send(70, 14, 7, 32'd1000, 333));
    rx_wait_quiet();
    for (int s = 6; s <= 8; s++) rx_check_row(s);
    rx_snapshot();
    rx_check_all();
    rx_report("rx_clear_copy");
  endtask

  // review RX3: consecutive numbers of one stream ending in consecutive words on different ports while
  // another port loads the same bank
  task automatic test_rx_order();
    rx_boot();
    for (int p = 0; p < PORTS; p++) rx_mode[p] = RX_SOURCE;
    for (int i = 0; i < 400; i++) begin
      longint base;
      base = 0;
      for (int p = 0; p < PORTS; p++) begin
        rx_source_wait(p);
        if (source[p].position(0, 5) > base) base = source[p].position(0, 5);
      end
      base = base / 8 + 2;

      // end words c, c + 1, c + 1 and c on ports 2, 1, 3 and 0; same-word ends apply in port order
      for (int pass = 0; pass < 3; pass++) begin
        for (int p = 0; p < PORTS; p++) begin
          longint start;
          int offset;
          offset = (p == 2 || p == 0) ? 0 : 1;
          if (i % 3 == 2) offset = (p * 7 + i) % 3;
          if (offset != pass) continue;
          start = base + offset;
          if (p == 0) void'(source[p].send_at(8 * start, 64, 14, 10 + 2 * (i % 3), rx_take_seq(10 + 2 * (i % 3)),
                                              word_time(now()), rx_clock.epoch_of(start), 0));
          else rx_send_order(p, start);
        end
      end
    end
    rx_wait_quiet();
    rx_check_all();
    begin
      bit mask[RX_FIGURES];
      stg_rx_ref_row_t value;
      foreach (mask[f]) mask[f] = 1;
      rx_read_row(8, mask, value);
      expect_true(value[RX_FIG_FRAMES] == 3 * 400 && value[RX_FIG_LOST] == 0 && value[RX_FIG_REORDERED] == 0 &&
                  value[RX_FIG_DUPLICATE] == 0 && value[RX_FIG_BEYOND] == 0,
                  $sformatf("stream 8 sent in end-word order reads%s", row_text(value)));
    end
    rx_report("rx_order");
  endtask

  // frames of stream 8 take their numbers in end-word order, so no reorder is real
  task automatic rx_send_order(int p, longint start);
    fixed_t launch;
    launch = rx_clock.arrival(start) - ns_fixed(200);
    void'(source[p].send_at(8 * start, 64, 14, 8, rx_take_seq(8), launch, rx_clock.epoch_of(start), 0));
  endtask

  // a figure read past a bound, to show the bits above it
  task automatic rx_expect_above(int stream, int figure, longint unsigned bound);
    bit mask[RX_FIGURES];
    stg_rx_ref_row_t value;
    foreach (mask[f]) mask[f] = f == figure;
    rx_read_row(stream, mask, value);
    expect_true(value[figure] > bound, $sformatf("stream %0d figure 0x%02x reads %0d, above %0d expected", stream,
                                                 RX_FIG_OFFSET[figure], value[figure], bound));
  endtask

  // review RX4: 64-bit figures, read through the high words
  task automatic test_rx_wide();
    rx_boot(1);
    rx_write_port(0, R_LAT_MAX, 32'hFFFF_FFFF);
    rx_mode[0] = RX_SOURCE;

    // lost passes 2^32 after three jumps of 2^31 - 1
    void'(source[0].send(64, 14, 20, 32'd0, 100));
    for (int i = 1; i <= 3; i++) void'(source[0].send(64, 14, 20, 32'(i) * 32'h8000_0000, 100));

    // latency sum passes 2^32 and the jitter its low 32 bits
    for (int i = 0; i < 12; i++) begin
      rx_source_wait(0);
      void'(source[0].send(64, 14, 21, rx_take_seq(21), i % 2 == 0 ? 64'd4_200_000_000 : 64'd1_000));
    end
    rx_wait_quiet();
    rx_snapshot();
    rx_check_row(20);
    rx_check_row(21);
    rx_expect_above(20, RX_FIG_LOST, 64'd1 << 32);
    rx_expect_above(21, RX_FIG_LAT_SUM, 64'd1 << 32);
    rx_expect_above(21, RX_FIG_JITTER, 64'd1 << 32);

    // reads of RS_LAT_MIN and RS_LAT_MAX keep the high word held by the latest low-word read
    begin
      bit mask[RX_FIGURES];
      stg_rx_ref_row_t held;
      stg_rx_ref_row_t moved;
      logic [31:0] low;
      logic [31:0] high;
      foreach (mask[f]) mask[f] = f == RX_FIG_LAT_SUM;
      rx_read_row(21, mask, held);
      rx_read_word(WIN_RX_STRM_BASE + 21 * RX_STRM_STRIDE + RX_FIG_OFFSET[RX_FIG_LAT_SUM], low);
      for (int i = 0; i < 4; i++) void'(source[0].send(64, 14, 21, rx_take_seq(21), 64'd4_200_000_000));
      rx_wait_quiet();
      rx_snapshot();
      rx_read_word(WIN_RX_STRM_BASE + 21 * RX_STRM_STRIDE + RX_FIG_OFFSET[RX_FIG_LAT_MIN], high);
      rx_read_word(WIN_RX_STRM_BASE + 21 * RX_STRM_STRIDE + RX_FIG_OFFSET[RX_FIG_LAT_MAX], high);
      rx_read_word(WIN_RX_STRM_BASE + 21 * RX_STRM_STRIDE + RX_FIG_OFFSET[RX_FIG_LAT_SUM] + 4, high);
      rx_check_row(21);
      rx_read_row(21, mask, moved);
      expect_true(moved[RX_FIG_LAT_SUM][63:32] != held[RX_FIG_LAT_SUM][63:32] && high == held[RX_FIG_LAT_SUM][63:32],
                  $sformatf("latency sum high word read %0d after the low word and two 32-bit reads, held %0d, now %0d", high,
                            held[RX_FIG_LAT_SUM][63:32], moved[RX_FIG_LAT_SUM][63:32]));
    end
    rx_check_all();
    rx_report("rx_wide");
  endtask

  // review RX5: seconds differences of 5 and 6 with the largest latency limit
  task automatic test_rx_seconds();
    rx_boot(1);
    rx_write_port(0, R_LAT_MAX, 32'hFFFF_FFFF);
    rx_mode[0] = RX_SOURCE;
    for (int i = 0; i < 40; i++) begin
      longint pos;
      fixed_t arrival;
      stg_time_t a;
      stg_time_t x;
      rx_source_wait(0);
      pos = source[0].position(-1, 5);
      arrival = rx_clock.arrival(pos / 8);
      a = from_fixed(arrival);
      x = a;
      case (i % 4)
        0: begin
          // 4.201 s across five second boundaries
          x.sec = a.sec - 5;
          x.ns = a.ns + 799_000_000;
        end
        1: begin
          // seconds apart 6, below 2^32 ns only if taken modulo
          x.sec = a.sec - 6;
          x.ns = 999_999_999;
        end
        2: begin
          // seconds apart 5 and just past the 32-bit limit
          x.sec = a.sec - 5;
          x.ns = a.ns + 705_032_704 - 1;
        end
        default: begin
          // seconds apart 5 at the 32-bit limit
          x.sec = a.sec - 5;
          x.ns = a.ns + 705_032_705;
        end
      endcase
      if (x.ns >= 1_000_000_000) begin
        x.sec += 1;
        x.ns -= 1_000_000_000;
      end
      void'(source[0].send_at(pos, 64, 14, 30 + i % 4, rx_take_seq(30 + i % 4), to_fixed(x), rx_clock.epoch_of(pos / 8), 0));
    end
    rx_wait_quiet();
    rx_check_all();
    expect_true(rx_seen_records[0] > 0 && rx_seen_counter[0][RX_CNT_NO_SIGNATURE] > 0,
                $sformatf("reference: %0d records and %0d refused", rx_seen_records[0], rx_seen_counter[0][RX_CNT_NO_SIGNATURE]));
    rx_report("rx_seconds");
  endtask

  // a core reset in the middle of frames, with a write in the first cycle after it
  task automatic test_rx_reset_mid();
    byte unsigned data[$];
    rx_boot();
    for (int p = 0; p < PORTS; p++) rx_mode[p] = RX_SOURCE;
    for (int i = 0; i < 200; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        rx_source_wait(p);
        void'(source[p].send(64 + source[p].draw(300), 14, p, rx_take_seq(p), 1_000));
      end
    end

    // a long frame on every port spans the reset and its release
    for (int p = 0; p < PORTS; p++) begin
      rx_source_wait(p, 2);
      source[p].random_frame(data, 9_000);
      seal_frame(data);
      void'(source[p].send_bytes(data));
    end
    repeat (300) @(posedge clk_core);
    rx_quiet = 1;
    @(posedge clk_core);
    #1ps rst_core_n = 0;
    rx_core_reset();
    repeat (30) @(posedge clk_core);
    #1ps rst_core_n = 1;

    // the port enabled in the first cycle ignores the rest of the long frame
    first_cycle_write(22'(WIN_RX_BASE + R_CTRL), 32'(1 << R_CTRL_EN));
    rx_ref.decoder[0].settings.en = 1;
    host.expect_read(22'(WIN_RX_BASE + R_SIG_OFF0), 32'h0);
    for (int p = 0; p < PORTS; p++) begin
      source[p].random_frame(data, 100);
      seal_frame(data);
      void'(source[p].send_bytes(data));
    end
    rx_wait_quiet();
    for (int p = 0; p < PORTS; p++) rx_check_port(p);
    rx_check_row(0);
    rx_quiet = 0;
    for (int p = 0; p < PORTS; p++) rx_records[p].delete();
    model.core_reset();
    sb.restart();

    // the clock restarted at zero: set it again and measure afresh
    gm.set_clock('{sec: 20, ns: 999_980_000});
    for (int p = 0; p < PORTS; p++) rx_enable(p);
    for (int i = 0; i < 100; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        rx_source_wait(p);
        void'(source[p].send(64 + source[p].draw(100), 42, p, rx_take_seq(p), 2_000, 0, -1));
        void'(source[p].send(64, 14, p + 4, rx_take_seq(p + 4), 3_000));
      end
    end
    rx_wait_quiet();
    rx_check_all();
    rx_report("rx_reset_mid");
  endtask

  // snapshots and a clear meeting records of the same stream from four ports
  task automatic test_rx_snapshot_meets();
    rx_boot();
    for (int p = 0; p < PORTS; p++) rx_mode[p] = RX_SOURCE;
    fork
      for (int i = 0; i < 3_000; i++) begin
        for (int p = 0; p < PORTS; p++) begin
          rx_source_wait(p);
          void'(source[p].send(64, 14, 5, rx_take_seq(5), 100 + source[p].draw(500), 0, -1));
        end
      end
      for (int i = 0; i < 12; i++) begin
        stg_rx_ref_row_t first;
        stg_rx_ref_row_t again;
        bit mask[RX_FIGURES];
        repeat (500 + $urandom_range(800)) @(posedge clk_core);
        if (i == 6) rx_clear();
        rx_snapshot();
        foreach (mask[f]) mask[f] = 1;
        rx_check_row(5);
        rx_read_row(5, mask, first);
        rx_read_row(5, mask, again);
        expect_true(first == again, $sformatf("stream 5 moved without a snapshot:%s then%s", row_text(first),
                                              row_text(again)));
      end
    join
    rx_wait_quiet();
    rx_check_all();
    rx_report("rx_snapshot_meets");
  endtask

  // sequence numbers across 2^32, with a reorder and a duplicate across the wrap
  task automatic test_rx_seq_wrap();
    logic [31:0] order[$];
    rx_boot(1);
    rx_mode[0] = RX_SOURCE;
    order = '{32'hFFFF_FFF0, 32'hFFFF_FFF1, 32'hFFFF_FFF3, 32'hFFFF_FFFE, 32'h0000_0001, 32'hFFFF_FFFF, 32'h0000_0000,
              32'h0000_0000, 32'hFFFF_FFF2, 32'h0000_0002, 32'hFFFF_FF00, 32'h0000_0003};
    foreach (order[i]) void'(source[0].send(64, 14, 12, order[i], 100));
    for (int i = 0; i < 200; i++) begin
      rx_source_wait(0);
      void'(source[0].send(64, 14, 13, 32'hFFFF_FFA0 + 32'(i), 100));
    end
    rx_wait_quiet();
    rx_check_all();
    rx_report("rx_seq_wrap");
  endtask

  // two steps under traffic: frames launched before a step and received after it
  task automatic test_rx_steps();
    longint event_at;
    watchdog_words = 800_000;
    rx_boot(2);
    for (int p = 0; p < 2; p++) rx_mode[p] = RX_SOURCE;
    for (int step = 0; step < 2; step++) begin
      fork
        begin
          for (int i = 0; i < 300; i++) begin
            for (int p = 0; p < 2; p++) begin
              rx_source_wait(p, 400);
              void'(source[p].send(64 + source[p].draw(64), 14, 40 + p, rx_take_seq(40 + p), 200 + source[p].draw(2_000)));
            end
          end
        end
        begin
          repeat (1_500) @(posedge clk_core);
          gm.step(step == 0 ? 1_234_567 : -40_013, event_at);
          expect_true(event_at >= 0, "step not found on the time line");
        end
      join

      // launched on the old time line before the step word, received after it, and two epochs back
      for (int i = 0; i < 40; i++) begin
        longint at;
        fixed_t old_time;
        fixed_t new_time;
        logic [3:0] epoch;
        rx_source_wait(0);
        void'(rx_clock.latest_jump(word, at, old_time, new_time));
        epoch = rx_clock.epoch_of(word);
        void'(source[0].send_launch(80, 14, 42, rx_take_seq(42), old_time - ns_fixed(source[0].draw(3_000)),
                                    epoch - 4'(1 + i % 2 * 1), 0));
      end
    end
    rx_wait_quiet();
    rx_check_all();
    for (int p = 0; p < 2; p++) expect_true(rx_seen_counter[p][RX_CNT_NO_LATENCY] > 0, $sformatf("port %0d: no frame across a step", p));
    rx_report("rx_steps");
  endtask

  // the generator's injected faults arriving at the analyzer
  task automatic test_rx_injected();
    mod_cfg_t none[$];
    stream_cfg_t s[5];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    watchdog_words = 600_000;
    sb.strict_on_time = 1;
    rx_boot(1);
    rx_mode[0] = RX_STRAIGHT;
    template_l2(0, none);
    template_udp(1, none);
    s[0] = stream_default(0, 0, 0, 64);
    s[0].inj = INJ_BAD_FCS;
    s[0].inj_n = 3;
    s[1] = stream_default(1, 0, 0, 100);
    s[1].inj = INJ_RUNT;
    s[1].inj_n = 4;
    s[2] = stream_default(2, 0, 1, 200);
    s[2].inj = INJ_OVERSIZE;
    s[2].inj_n = 5;
    s[3] = stream_default(3, 0, 1, 128);
    s[3].inj = INJ_SKIP_SEQ;
    s[3].inj_n = 2;
    s[4] = stream_default(4, 0, 0, 80);
    foreach (s[i]) write_stream_desc(s[i]);
    offset = '{1_000, 3_000, 5_000, 12_000, 14_000};
    stream = '{0, 1, 2, 3, 4};
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), 20_000, offset, stream);
    start_traffic(1, swap);
    run_until(swap + ns_fixed(400_000));
    rx_stop_traffic(1);
    rx_wait_quiet();
    rx_check_all();
    check_received();
    expect_true(rx_seen_counter[0][RX_CNT_FCS_ERRORS] == sb.seen_bad_fcs[0],
                $sformatf("reference %0d fcs errors, transmit side %0d", rx_seen_counter[0][RX_CNT_FCS_ERRORS], sb.seen_bad_fcs[0]));
    expect_true(rx_seen_counter[0][RX_CNT_RUNTS] == sb.seen_runt[0],
                $sformatf("reference %0d runts, transmit side %0d", rx_seen_counter[0][RX_CNT_RUNTS], sb.seen_runt[0]));
    expect_true(rx_seen_counter[0][RX_CNT_OVERSIZE] == sb.seen_oversize[0],
                $sformatf("reference %0d oversize, transmit side %0d", rx_seen_counter[0][RX_CNT_OVERSIZE], sb.seen_oversize[0]));
    expect_true(sb.seen_bad_fcs[0] >= 2 && sb.seen_runt[0] >= 2 && sb.seen_oversize[0] >= 2 && sb.seen_skip[0] >= 2,
                "too few injected frames to judge");
    rx_report("rx_injected");
  endtask

  // a good frame with a signature of stream 50 at a byte position of port 0
  function automatic stg_link_frame rx_good_at(longint pos, int len);
    return source[0].send_at(pos, len, 14, 50, rx_take_seq(50), rx_clock.arrival(pos / 8) - ns_fixed(700),
                             rx_clock.epoch_of(pos / 8), 0);
  endfunction

  // frame bytes of a given length with a good fcs
  function automatic void rx_body(ref byte unsigned data[$], input int len);
    source[0].random_frame(data, len);
    seal_frame(data);
  endfunction

  // a free word start a few words past everything placed on port 0
  function automatic longint rx_next_word_start();
    longint pos;
    pos = source[0].position(0, 5);
    return (pos + 7) / 8 * 8 + 16;
  endfunction

  // the rules of the frame limit, of cut frames and of the port settings, case by case
  task automatic test_rx_rules();
    byte unsigned data[$];
    stg_link_frame f;
    longint pos;
    longint issued;
    int records;
    int oversize;
    int code_errors;
    int ignored_starts;
    watchdog_words = 600_000;
    rx_boot(1);
    rx_mode[0] = RX_SOURCE;
    records = 0;
    oversize = 0;
    code_errors = 0;
    ignored_starts = 0;

    // limit, then the dropped control character in lanes 0 to 3, then a start in lane 4 of that word
    for (int c = 0; c < 4; c++) begin
      int len;
      int start_lane;
      longint dropped;
      rx_source_wait(0);
      pos = rx_next_word_start();
      start_lane = (c == 2) ? 4 : 0;
      pos += start_lane;
      len = (c == 0) ? LINK_FRAME_LIMIT + 26 : (c == 1) ? LINK_FRAME_LIMIT : (c == 2) ? LINK_FRAME_LIMIT + 21 :
            LINK_FRAME_LIMIT + 40;
      rx_body(data, len);
      if (c == 3) begin
        // an error character in lane 3 is the dropped one
        f = source[0].channel.place("limit then error", data, pos, LINK_FRAME_LIMIT + 35, GMII_ERROR);
      end else begin
        f = source[0].channel.place("limit", data, pos);
      end
      dropped = f.term_pos;
      expect_true(dropped % 8 < 4, $sformatf("rules: dropped character in lane %0d", dropped % 8));
      oversize++;
      void'(rx_good_at(dropped / 8 * 8 + 4, 64 + 8 * c));
      records++;
      void'(rx_good_at(rx_next_word_start(), 90));
      records++;
    end

    // a start in lane 0 right after the limit is the dropped character, so its frame is ignored
    rx_source_wait(0);
    pos = rx_next_word_start();
    rx_body(data, LINK_FRAME_LIMIT);
    f = source[0].channel.place("limit", data, pos);
    oversize++;
    void'(rx_good_at(f.term_pos, 100));
    ignored_starts++;
    void'(rx_good_at(rx_next_word_start(), 100));
    records++;

    // a cut in lanes 0 to 3 by error, idle or start hides a start in lane 4 of the same word
    for (int c = 0; c < 3; c++) begin
      logic [7:0] cut_char;
      int cut_at;
      rx_source_wait(0);
      pos = rx_next_word_start();
      cut_char = (c == 0) ? GMII_ERROR : (c == 1) ? GMII_IDLE : GMII_START;
      cut_at = (c == 0) ? 82 : (c == 1) ? 41 : 120;
      rx_body(data, 200);
      f = source[0].channel.place("cut", data, pos, cut_at, cut_char);
      expect_true(f.term_pos % 8 < 4, $sformatf("rules: cut in lane %0d", f.term_pos % 8));
      code_errors++;
      void'(rx_good_at(f.term_pos / 8 * 8 + 4, 70));
      ignored_starts++;
      void'(rx_good_at(rx_next_word_start(), 70));
      records++;
    end

    // a terminate in lane 3 lets the start in lane 4 through
    rx_source_wait(0);
    pos = rx_next_word_start();
    f = rx_good_at(pos, 67);
    void'(rx_good_at(f.term_pos / 8 * 8 + 4, 67));
    records += 2;
    rx_wait_quiet();
    expect_true(rx_seen_counter[0][RX_CNT_OVERSIZE] == oversize && rx_seen_counter[0][RX_CNT_CODE_ERRORS] == code_errors &&
                rx_seen_records[0] == records && rx_seen_frames[0] == records + oversize + code_errors,
                $sformatf("rules: reference decoded %0d frames, %0d records, %0d oversize, %0d code errors, made %0d, %0d, %0d and %0d ignored",
                          rx_seen_frames[0], rx_seen_records[0], rx_seen_counter[0][RX_CNT_OVERSIZE],
                          rx_seen_counter[0][RX_CNT_CODE_ERRORS], records, oversize, code_errors, ignored_starts));
    rx_check_all();

    // bits [31:14] of R_MAX_LEN are ignored, bits [13:0] must lie in range
    rx_write_port(0, R_MAX_LEN, 32'hFFFF_C000 | 32'd100);
    host.expect_read(22'(WIN_RX_BASE + R_MAX_LEN), 32'd100);
    rx_write_port(0, R_MAX_LEN, 32'h8000_0000 | 32'd63, 1);
    rx_write_port(0, R_MAX_LEN, 32'h0001_0000, 1);
    host.expect_read(22'(WIN_RX_BASE + R_MAX_LEN), 32'd100);
    repeat (20) @(posedge clk_core);
    for (int i = 0; i < 4; i++) begin
      rx_source_wait(0);
      void'(rx_good_at(rx_next_word_start(), i == 0 ? 100 : i == 1 ? 101 : i == 2 ? 64 : 160));
    end
    rx_wait_quiet();
    rx_write_port(0, R_MAX_LEN, 32'hFFFF_FFFF);
    host.expect_read(22'(WIN_RX_BASE + R_MAX_LEN), 32'd16_383);
    repeat (20) @(posedge clk_core);
    void'(rx_good_at(rx_next_word_start(), 16_383));
    void'(rx_good_at(rx_next_word_start(), 9_300));
    rx_wait_quiet();
    expect_true(rx_seen_counter[0][RX_CNT_OVERSIZE] == oversize + 2,
                $sformatf("rules: %0d oversize after the length writes, %0d expected", rx_seen_counter[0][RX_CNT_OVERSIZE],
                          oversize + 2));

    // EN cleared while a long frame arrives: that frame counts, the next ones do not
    records = rx_seen_records[0];
    f = rx_good_at(rx_next_word_start(), 9_000);
    while (source[0].channel.now_word < f.start_word + 20) @(posedge clk_core);
    rx_write_port(0, R_CTRL, 32'h0);
    expect_true(word < f.end_word, "rules: the write to R_CTRL outlasted the long frame");
    for (int i = 0; i < 10; i++) begin
      rx_source_wait(0);
      void'(rx_good_at(rx_next_word_start(), 64 + i));
    end

    // EN set while a long frame arrives: that frame is ignored, the next ones count
    f = rx_good_at(rx_next_word_start(), 9_000);
    while (source[0].channel.now_word < f.start_word + 20) @(posedge clk_core);
    rx_write_port(0, R_CTRL, 32'(1 << R_CTRL_EN));
    expect_true(word < f.end_word, "rules: the write to R_CTRL outlasted the long frame");
    for (int i = 0; i < 10; i++) begin
      rx_source_wait(0);
      void'(rx_good_at(rx_next_word_start(), 64 + i));
    end
    rx_wait_quiet();
    expect_true(rx_seen_records[0] == records + 11, $sformatf("rules: %0d records around the EN writes, 11 expected",
                                                              rx_seen_records[0] - records));

    // ports past the build answer SLVERR
    if (PORTS < 8) begin
      host.expect_read(22'(WIN_RX_BASE + PORTS * RX_PORT_STRIDE + R_CTRL), 32'h0, '1, 1);
      host.expect_read(22'(WIN_RX_BASE + PORTS * RX_PORT_STRIDE + R_GOOD_FRAMES), 32'h0, '1, 1);
      host.write_ok(22'(WIN_RX_BASE + 7 * RX_PORT_STRIDE + R_MAX_LEN), 32'd100, 1);
    end
    rx_check_all();
    rx_report("rx_rules");
  endtask

  task automatic run_rx_test(string name);
    fork
`ifndef STG_TB_SKIP_rx_self
      if (chosen(name, "rx_self")) test_rx_self();
`endif
`ifndef STG_TB_SKIP_rx_source_rate
      if (chosen(name, "rx_source_rate")) test_rx_source_rate();
`endif
`ifndef STG_TB_SKIP_rx_line_rate
      if (chosen(name, "rx_line_rate")) test_rx_line_rate();
`endif
`ifndef STG_TB_SKIP_rx_impaired
      if (chosen(name, "rx_impaired")) test_rx_impaired();
`endif
`ifndef STG_TB_SKIP_rx_false_signature
      if (chosen(name, "rx_false_signature")) test_rx_false_signature();
`endif
`ifndef STG_TB_SKIP_rx_clear_copy
      if (chosen(name, "rx_clear_copy")) test_rx_clear_copy();
`endif
`ifndef STG_TB_SKIP_rx_order
      if (chosen(name, "rx_order")) test_rx_order();
`endif
`ifndef STG_TB_SKIP_rx_wide
      if (chosen(name, "rx_wide")) test_rx_wide();
`endif
`ifndef STG_TB_SKIP_rx_seconds
      if (chosen(name, "rx_seconds")) test_rx_seconds();
`endif
`ifndef STG_TB_SKIP_rx_reset_mid
      if (chosen(name, "rx_reset_mid")) test_rx_reset_mid();
`endif
`ifndef STG_TB_SKIP_rx_snapshot_meets
      if (chosen(name, "rx_snapshot_meets")) test_rx_snapshot_meets();
`endif
`ifndef STG_TB_SKIP_rx_seq_wrap
      if (chosen(name, "rx_seq_wrap")) test_rx_seq_wrap();
`endif
`ifndef STG_TB_SKIP_rx_steps
      if (chosen(name, "rx_steps")) test_rx_steps();
`endif
`ifndef STG_TB_SKIP_rx_injected
      if (chosen(name, "rx_injected")) test_rx_injected();
`endif
`ifndef STG_TB_SKIP_rx_rules
      if (chosen(name, "rx_rules")) test_rx_rules();
`endif
    join
    if (!test_found) run_rx_net_test(name);
    if (test_found) rx_check_consumed();
  endtask

  // no test ends with busy words at the pins that the reference has not taken
  function automatic void rx_check_consumed();
    for (int p = 0; p < PORTS; p++) begin
      rx_check_windows(p);
      if (rx_busy_word[p] > rx_taken_word[p]) begin
        failures++;
        $error("rx port %0d: the test ended with word %0d busy at the pins and the reference at word %0d", p,
               rx_busy_word[p], rx_taken_word[p]);
      end
    end
    $display("tb: rx reference took every busy word, last busy words %0d %0d %0d %0d", rx_busy_word[0],
             rx_busy_word[1 % PORTS], rx_busy_word[2 % PORTS], rx_busy_word[3 % PORTS]);
  endfunction

  // counter check compiled once, as the configuration steps
  class rx_checks;

    // live per-port counter against every prefix that a read between these words allows
    function automatic bit rx_counter_allowed(int p, int counter, longint issued, longint answered,
                                              longint unsigned value, output string why);
      int clear_low;
      int clear_high;
      int read_low;
      int read_high;
      longint unsigned sums[$];
      longint unsigned total;
      clear_low = 0;
      clear_high = 0;
      read_low = 0;
      read_high = 0;
      for (int i = 0; i < rx_ref.outcomes[p].size(); i++) begin
        longint end_word;
        end_word = rx_ref.outcomes[p][i].end_word;
        if (rx_ref.cleared && end_word <= rx_clear_issued - RX_CUT_BAND) clear_low = i + 1;
        if (rx_ref.cleared && end_word <= rx_clear_answered) clear_high = i + 1;
        if (end_word <= issued - RX_CUT_BAND) read_low = i + 1;
        if (end_word <= answered) read_high = i + 1;
      end
      total = 0;
      sums.push_back(0);
      for (int i = 0; i < rx_ref.outcomes[p].size(); i++) begin
        total += rx_ref.outcomes[p][i].delta[counter];
        sums.push_back(total);
      end
      for (int first = clear_low; first <= clear_high; first++) begin
        for (int last = (read_low > first ? read_low : first); last <= read_high; last++) begin
          if (sums[last] - sums[first] == value) return 1;
        end
      end
      why = $sformatf("port %0d counter 0x%02x read %0d, expected %0d to %0d", p, R_GOOD_FRAMES + 8 * counter, value,
                      sums[read_low] - sums[clear_high], sums[read_high] - sums[clear_low]);
      return 0;
    endfunction

  endclass

  rx_checks rx_check = new;

  function automatic bit rx_counter_allowed(int p, int counter, longint issued, longint answered,
                                            longint unsigned value, output string why);
    return rx_check.rx_counter_allowed(p, counter, issued, answered, value, why);
  endfunction
