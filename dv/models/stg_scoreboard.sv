// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_sb_pkg;

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_dv_pkg::*;
  import stg_ref_pkg::*;

  // background slot as programmed, for the pacing checks
  typedef struct {
    bit     en;
    bit     gap_mode;
    int     stream;
    longint rate;
    longint depth;
    int     gap_min;
    int     gap_max;
    int     max_len;
    longint enable_word;
    longint bytes;
    longint gap_word;
    int     gap_bytes;
    longint settled_word;
  } slot_cfg_t;

  // timestamp entry expected from a sent frame
  typedef struct {
    int          stream;
    logic [31:0] seq;
    stg_time_t   launch;
    bit          late;
  } ts_entry_t;

  // calendar entries searched for frames of one stream that another port built first
  localparam int AHEAD_SEARCH = 20_000;

  // A window is the time from the word the wire frees to the next time-triggered launch in sight,
  // in ns, saturating as the port's window maximum does.
  typedef struct {
    longint word;
    int     ns;
  } window_t;

  localparam int WINDOW_SATURATED = 8_191;

  // The window maximum holds a window for a period of ceil(13 x cycle / 32) core cycles of the
  // port's calendar, or 1,625 with none. Words are allowed on either side of a window for the
  // registers between the wire and the flush, and the threshold allows for rounding and for up to
  // four words by which the port can see the wire free later than the testbench.
  localparam longint WINDOW_PERIOD_IDLE = 1_625;
  localparam longint WINDOW_MARGIN_WORDS = 16;
  localparam int     WINDOW_TOLERANCE_NS = 12;
  localparam int     FLUSH_MARGIN_NS = 8;

  // guard band duration of a frame of length len, in ns
  function automatic int guard_ns(int len);
    return (41 * ((len + 34) / 8) + 15) / 16;
  endfunction

  class stg_scoreboard;
    stg_ref_model model;
    stg_timeline  timeline[MAX_PORTS];
    string        pcap_prefix;
    bit           strict_on_time;
    bit           lenient_port[MAX_PORTS];

    // frames of one stream that another port or class may have built first, and the window of numbers
    // a stream that changed port or class can show out of order
    int           ahead_max;
    bit           expect_faults;
    bit           trace;

    int           errors;
    int           port_errors[MAX_PORTS];
    int           tt_frames[MAX_PORTS];
    int           be_frames[MAX_PORTS];
    int           late[MAX_PORTS];
    int           late_flagged[MAX_PORTS];
    int           late_unforced[MAX_PORTS];
    int           exact[MAX_PORTS];
    int           cut[MAX_PORTS];
    longint       bytes_sent[MAX_PORTS];
    longint       wire_words[MAX_PORTS];
    int           seen_bad_fcs[MAX_PORTS];
    int           seen_runt[MAX_PORTS];
    int           seen_oversize[MAX_PORTS];
    int           seen_skip[MAX_PORTS];
    longint       first_word[MAX_PORTS];
    longint       last_word[MAX_PORTS];

    // per-stream totals of frames sent
    longint       stream_frames[int];
    longint       stream_bytes[int];
    longint       stream_late[int];
    longint       stream_be_frames[int];
    ts_entry_t    ts_log[MAX_PORTS][$];

    // wire state per port while frames are checked in arrival order
    int           deficit[MAX_PORTS];
    bit           prev_valid[MAX_PORTS];
    bit           prev_be[MAX_PORTS];
    int           prev_len[MAX_PORTS];
    longint       prev_start[MAX_PORTS];
    longint       prev_term[MAX_PORTS];
    bit           guard_valid[MAX_PORTS];
    fixed_t       guard_limit[MAX_PORTS];

    slot_cfg_t    slot[MAX_PORTS][8];
    int           gap_checked[MAX_PORTS];
    int           bucket_checked[MAX_PORTS];

    bit           capture_stream[int];
    stg_frame     captured[$];

    int           pcap_fd[MAX_PORTS];
    stg_frame     held[MAX_PORTS];
    int           last_stream;
    logic [31:0]  last_seq[int];

    // sequence numbers carried on the wire, and numbers taken by frames without a readable signature
    logic [31:0]  wire_seq[int];
    int           wire_unread[int];
    int           seq_checked;

    // streams seen on more than one port or in both classes, and the numbers they have yet to show
    int           wire_port[int];
    bit           wire_be[int];
    bit           wire_moved[int];
    bit           wire_missing[int][logic [31:0]];

    // highest number each stream has carried on the wire, and numbers a step made gaps
    logic [31:0]  launch_mark[int];
    bit           wire_gap[int][logic [31:0]];

    // Builds of background streams taken by background flushes, as the build state of the frames
    // sent shows them, per port and stream. Frames that are built alike whatever was taken before
    // them add what could have been taken to a per-stream allowance instead.
    int           be_flushed[MAX_PORTS];
    longint       be_flushed_stream[int];
    longint       be_flush_unseen[int];
    longint       be_last_start[int];

    // last word a slot of each port was given another stream
    longint       slot_renamed_word[MAX_PORTS];

    // frames flushed by time steps, per port, as the step checks counted them
    longint       step_flushed[MAX_PORTS];

    // windows seen on each port, in word order; none while a step runs or a replay uses the port
    window_t      windows[MAX_PORTS][$];
    bit           window_blind[MAX_PORTS];
    bit           window_paused[MAX_PORTS];

    function new(stg_ref_model model);
      this.model = model;
      ahead_max = model.staged_frames_max;
      for (int p = 0; p < MAX_PORTS; p++) begin
        timeline[p] = null;
        pcap_fd[p] = 0;
        lenient_port[p] = 0;
        for (int k = 0; k < 8; k++) slot[p][k].en = 0;
      end
      restart();
      trace = $test$plusargs("trace");
    endfunction

    function void restart_port(int port);
      deficit[port] = 0;
      prev_valid[port] = 0;
      guard_valid[port] = 0;
      window_paused[port] = 0;
    endfunction

    // forget the wire history, as after a core reset
    function void restart();
      for (int p = 0; p < MAX_PORTS; p++) begin
        restart_port(p);
        held[p] = null;
        for (int k = 0; k < 8; k++) begin
          slot[p][k].en = 0;
          slot[p][k].enable_word = 0;
        end
        be_flushed[p] = 0;
        slot_renamed_word[p] = -1;
        step_flushed[p] = 0;
        windows[p].delete();
        window_blind[p] = 0;
      end
      be_flushed_stream.delete();
      be_flush_unseen.delete();
      be_last_start.delete();
      wire_seq.delete();
      wire_unread.delete();
      wire_port.delete();
      wire_be.delete();
      wire_moved.delete();
      wire_missing.delete();
      launch_mark.delete();
      wire_gap.delete();
    endfunction

    function void set_slot(int port, int k, slot_cfg_t cfg);
      if (slot[port][k].en && slot[port][k].stream != cfg.stream) slot_renamed_word[port] = cfg.enable_word;
      slot[port][k] = cfg;
      slot[port][k].bytes = 0;
      slot[port][k].gap_word = cfg.enable_word;
      slot[port][k].gap_bytes = 0;
      slot[port][k].settled_word = cfg.enable_word;
    endfunction

    // A slot write restarts the gap count in the word it reaches the core, which lies between the
    // word it was issued and the word its response came back. Frames that start in that interval
    // are neither checked nor counted from, so the check never depends on where the write landed.
    function void slot_written(int port, int k, longint issued, longint answered);
      slot[port][k].gap_word = issued;
      slot[port][k].gap_bytes = 0;
      slot[port][k].settled_word = answered;
    endfunction

    // a loopback run with planted faults counts them without failing the simulation
    function void fail(int port, string text);
      errors++;
      port_errors[port]++;
      if (expect_faults) $display("port %0d: caught: %s", port, text);
      else $error("port %0d: %s", port, text);
    endfunction

    function void open_pcap(int port, string path);
      pcap_fd[port] = $fopen(path, "wb");
      if (pcap_fd[port] == 0) begin
        fail(port, $sformatf("cannot open %s", path));
        return;
      end
      put32(pcap_fd[port], 32'hA1B2_3C4D);
      put16(pcap_fd[port], 16'd2);
      put16(pcap_fd[port], 16'd4);
      put32(pcap_fd[port], 32'd0);
      put32(pcap_fd[port], 32'd0);
      put32(pcap_fd[port], 32'd65535);
      put32(pcap_fd[port], 32'd1);
    endfunction

    static function void put16(int fd, logic [15:0] v);
      $fwrite(fd, "%c%c", v[7:0], v[15:8]);
    endfunction

    static function void put32(int fd, logic [31:0] v);
      $fwrite(fd, "%c%c%c%c", v[7:0], v[15:8], v[23:16], v[31:24]);
    endfunction

    // records hold the frame without its fcs
    function void write_pcap(int port, stg_time_t stamp, const ref byte unsigned data[$], input int count);
      if (pcap_fd[port] == 0) return;
      put32(pcap_fd[port], stamp.sec[31:0]);
      put32(pcap_fd[port], stamp.ns);
      put32(pcap_fd[port], 32'(count));
      put32(pcap_fd[port], 32'(count));

      // eight bytes a call, because each call costs far more than its bytes
      for (int i = 0; i + 8 <= count; i += 8) begin
        $fwrite(pcap_fd[port], "%c%c%c%c%c%c%c%c", data[i], data[i+1], data[i+2], data[i+3], data[i+4], data[i+5],
                data[i+6], data[i+7]);
      end
      for (int i = count - count % 8; i < count; i++) $fwrite(pcap_fd[port], "%c", data[i]);
    endfunction

    function void close_pcaps();
      for (int p = 0; p < MAX_PORTS; p++) begin
        if (pcap_fd[p] != 0) $fclose(pcap_fd[p]);
        pcap_fd[p] = 0;
      end
    endfunction

    // a background signature: magic, the background flag and a background stream of the port
    function bit find_be_signature(int port, const ref byte unsigned data[$], input int count,
                                   output int offset, output int stream);
      int offsets[$];
      model.sig_offsets(offsets);
      foreach (offsets[i]) begin
        int o;
        logic [15:0] flags;
        o = offsets[i];
        if (o + SIG_BYTES > count) continue;
        flags = 16'(get_be(data, o + SIG_FLAGS_OFF, 2));
        if (flags[3:0] != SIG_MAGIC || flags[12:8] != 0 || !flags[SIG_FLAG_BE]) continue;
        stream = int'(get_be(data, o + SIG_STREAM_OFF, 2));
        if (!model.sig_offset_possible(stream, o, 1)) continue;
        offset = o;
        return 1;
      end
      return 0;
    endfunction

    // smallest gap after a frame that keeps the start in lane 0
    static function int min_gap(int len, int deficit, bit be);
      int gap;
      gap = deficit + (be ? 12 : 5);
      while ((8 + len + gap) % 8 != 0) gap++;
      return gap;
    endfunction

    // bytes before the egress patch, or the received bytes when the frame has no signature
    static function void unpatch(ref byte unsigned body[$], input int sig_off);
      logic [15:0] flags;
      if (sig_off < 0 || sig_off + SIG_BYTES > body.size()) return;
      flags = 16'(get_be(body, sig_off + SIG_FLAGS_OFF, 2));
      put_be(body, sig_off + SIG_FLAGS_OFF, 64'(flags & 16'h7F0F), 2);
      put_be(body, sig_off + SIG_TIME_OFF, 0, 6);
      put_be(body, sig_off + SIG_TIME_OFF + 6, 0, 4);
      put_be(body, sig_off + SIG_COMP_OFF, 0, 2);
    endfunction

    static function int first_difference(const ref byte unsigned body[$], const ref byte unsigned expected[$]);
      if (body.size() != expected.size()) return -2;
      foreach (body[i]) if (body[i] != expected[i]) return i;
      return -1;
    endfunction

    function int slot_of(int port, int stream);
      for (int k = 0; k < 8; k++) if (slot[port][k].en && slot[port][k].stream == stream) return k;
      return -1;
    endfunction

    function stg_frame match_option(const ref stg_frame options[$], const ref byte unsigned plain[$], input int size);
      foreach (options[i]) begin
        if (options[i].len == size && first_difference(plain, options[i].data) < 0) return options[i];
      end
      return null;
    endfunction

    // frames a stream built before the one received: background frames of an older copy on any
    // port, else time-triggered frames still to come on the other ports
    function int build_ahead(int stream, int version, int count, int skip_port);
      build_ahead = model.hold_background(stream, version, count);
      for (int p = 0; p < model.ports && build_ahead < count; p++) begin
        if (p != skip_port) build_ahead += model.build_ahead(p, stream, count - build_ahead, AHEAD_SEARCH);
      end
      if (trace) $display("trace: stream %0d: %0d of %0d frames built ahead", stream, build_ahead, count);
    endfunction

    // one received frame: bytes include the fcs; start and term are absolute byte positions
    function void check_frame(int port, const ref byte unsigned raw[$], input longint start_word,
                              input longint term_byte);
      stg_frame exp;
      stg_frame options[$];
      stg_time_t stamp;
      stg_time_t word_stamp;
      fixed_t arrival;
      int count;
      int sig_off;
      int stream;
      bit has_sig;
      bit cut_sig;
      bit be;
      bit late_flag;
      bit stamp_ok;
      logic [15:0] flags;
      logic [3:0] epoch;
      logic [31:0] fcs_seen;
      logic [31:0] fcs_calc;
      byte unsigned body[$];
      byte unsigned plain[$];
      longint sched_word;
      longint free_word;
      int gap;
      int diff;

      count = raw.size() - 4;
      if (count < 56) begin
        fail(port, $sformatf("frame of %0d bytes at word %0d is too short", raw.size(), start_word));
        return;
      end
      if (first_word[port] == 0) first_word[port] = start_word;
      last_word[port] = start_word;
      arrival = timeline[port].time_of(start_word);
      word_stamp = from_fixed(word_time(arrival));
      epoch = timeline[port].epoch_of(start_word);
      body = raw[0:count-1];
      fcs_seen = {raw[count+3], raw[count+2], raw[count+1], raw[count]};
      fcs_calc = stg_dv_pkg::crc32_bytes(body, count);

      // gap and deficit idle count
      if (prev_valid[port]) begin
        int allowed;
        gap = int'(start_word * 8 - prev_term[port]);
        allowed = min_gap(prev_len[port], deficit[port], prev_be[port]);
        if (gap < allowed) begin
          fail(port, $sformatf("gap of %0d bytes before word %0d, %0d allowed after a %0d-byte %s frame",
                               gap, start_word, allowed, prev_len[port],
                               prev_be[port] ? "background" : "time-triggered"));
        end
        free_word = prev_start[port] + (8 + prev_len[port] + allowed) / 8;
        deficit[port] = deficit[port] + 12 - gap;
        if (deficit[port] < 0) deficit[port] = 0;
        note_window(port, free_word);
      end else begin
        free_word = start_word;
      end

      // class: a background signature, otherwise the next time-triggered frame of the port
      be = find_be_signature(port, body, count, sig_off, stream);
      has_sig = be;
      cut_sig = 0;
      exp = null;
      if (be) begin
        int k;
        model.be_options(stream, arrival, options);
        plain = body;
        unpatch(plain, sig_off);
        exp = match_option(options, plain, raw.size());
        if (exp == null && options.size() != 0) begin
          logic [31:0] ahead;
          ahead = 32'(get_be(body, sig_off + SIG_SEQ_OFF, 4)) - options[0].seq;
          model.checkpoint(stream);
          if (ahead >= 1 && ahead <= ahead_max && build_ahead(stream, options[0].version, int'(ahead), -1) != 0) begin
            model.be_options(stream, arrival, options);
            exp = match_option(options, plain, raw.size());
            if (exp == null) begin
              model.rollback(stream);
              model.be_options(stream, arrival, options);
            end
          end
        end
        if (exp != null) begin
          unseen_flush(port, stream, exp, start_word);
        end else if (options.size() != 0) begin
          exp = after_flush(port, stream, arrival, plain, raw.size(), start_word);
        end
        if (exp == null && options.size() != 0) exp = options[0];
        if (exp != null) model.accept_be(exp);
        be_last_start[stream] = start_word;
        be_frames[port]++;
        guard_valid[port] = 1;
        guard_limit[port] = word_time(arrival) + ns_fixed(guard_ns(raw.size()));

        // pacing of the slot
        k = slot_of(port, stream);
        if (k >= 0) begin
          longint allowance;
          slot[port][k].bytes += raw.size();
          allowance = slot[port][k].depth + slot[port][k].rate * ((start_word - slot[port][k].enable_word) / 64 + 1) +
                      2 * slot[port][k].max_len;
          if (!slot[port][k].gap_mode) begin
            bucket_checked[port]++;
            if (slot[port][k].bytes > allowance) begin
              fail(port, $sformatf("slot %0d sent %0d bytes by word %0d, its bucket allows %0d", k,
                                   slot[port][k].bytes, start_word, allowance));
            end
          end else if (start_word >= slot[port][k].settled_word) begin
            longint due;

            // every word since the slot's own previous start counts, whoever used the wire
            due = (slot[port][k].gap_bytes + slot[port][k].gap_min + 7) / 8;
            gap_checked[port]++;
            if (start_word - slot[port][k].gap_word < due) begin
              fail(port, $sformatf("slot %0d frame in word %0d, %0d words after word %0d, %0d due with gap minimum %0d bytes",
                                   k, start_word, start_word - slot[port][k].gap_word, slot[port][k].gap_word, due,
                                   slot[port][k].gap_min));
            end
            slot[port][k].gap_word = start_word;
            slot[port][k].gap_bytes = raw.size() + 20;
          end
        end
      end else begin
        exp = next_tt(port);
        tt_frames[port]++;
        if (exp != null && exp.sig_off >= 0 && exp.sig_off + SIG_BYTES <= count) begin
          sig_off = exp.sig_off;
          flags = 16'(get_be(body, sig_off + SIG_FLAGS_OFF, 2));
          stream = int'(get_be(body, sig_off + SIG_STREAM_OFF, 2));
          has_sig = 1;
          if (flags[3:0] != SIG_MAGIC || flags[12:8] != 0 || stream != exp.stream) begin
            fail(port, $sformatf("%s: no signature at offset %0d (flags %04x stream %0d)", exp.describe(), sig_off,
                                 flags, stream));
          end else begin
            logic [31:0] ahead;
            ahead = 32'(get_be(body, sig_off + SIG_SEQ_OFF, 4)) - exp.seq;
            if (ahead >= 1 && ahead <= ahead_max) begin
              fixed_t entry;
              entry = exp.entry_sched;
              model.unbuild(exp);
              void'(build_ahead(exp.stream, exp.version, int'(ahead), port));
              exp = model.build_again(exp);
              exp.entry_sched = entry;
            end
          end
        end else if (exp != null && exp.sig_off >= 0 && exp.sig_off < count) begin
          cut_sig = 1;
        end
      end
      bytes_sent[port] += raw.size();
      wire_words[port] += (8 + raw.size() + 12) / 8;

      stamp_ok = 0;
      late_flag = 0;
      if (has_sig) begin
        logic [31:0] sum;
        logic [15:0] comp;
        flags = 16'(get_be(body, sig_off + SIG_FLAGS_OFF, 2));
        late_flag = flags[SIG_FLAG_LATE];
        if (flags[7:4] != epoch) begin
          fail(port, $sformatf("stream %0d carries epoch %0d, its preamble word %0d is in epoch %0d", stream,
                               flags[7:4], start_word, epoch));
        end
        stamp.sec = SEC_W'(get_be(body, sig_off + SIG_TIME_OFF, 6));
        stamp.ns = NS_W'(get_be(body, sig_off + SIG_TIME_OFF + 6, 4));
        stamp_ok = (stamp == word_stamp);
        if (!stamp_ok) begin
          fail(port, $sformatf("stream %0d stamped %0d.%09d, its preamble word %0d has word time %0d.%09d",
                               stream, stamp.sec, stamp.ns, start_word, word_stamp.sec, word_stamp.ns));
        end
        sum = csum_add(0, body, sig_off + SIG_TIME_OFF, sig_off + SIG_TIME_OFF + 9);
        if (late_flag) sum += 32'h8000;
        sum += 32'(epoch) << 4;
        comp = ~csum_fold(sum);
        if (16'(get_be(body, sig_off + SIG_COMP_OFF, 2)) != comp) begin
          fail(port, $sformatf("stream %0d compensation word %04x, expected %04x", stream,
                               16'(get_be(body, sig_off + SIG_COMP_OFF, 2)), comp));
        end
        if (be && late_flag) fail(port, $sformatf("background frame of stream %0d flagged late", stream));
        unpatch(body, sig_off);
      end else begin
        stamp = word_stamp;
        if (cut_sig) late_flag = strip_cut_signature(port, exp, body, word_stamp, start_word, epoch);
      end
      write_pcap(port, stamp, raw, count);
      if (trace) begin
        $display("trace: port %0d word %0d time %s len %0d expected %s", port, start_word, time_str(arrival),
                 raw.size(), exp == null ? "none" : exp.describe());
      end

      last_stream = (exp == null) ? -1 : exp.stream;
      if (exp != null) last_seq[exp.stream] = exp.seq;
      if (exp == null) begin
        fail(port, $sformatf("unexpected %s frame of %0d bytes at word %0d", be ? "background" : "time-triggered",
                             raw.size(), start_word));
      end else begin
        if (exp.bad_fcs ? fcs_seen != ~fcs_calc : fcs_seen != fcs_calc) begin
          fail(port, $sformatf("%s: fcs %08x, computed %08x%s", exp.describe(), fcs_seen, fcs_calc,
                               exp.bad_fcs ? " (inverted expected)" : ""));
        end
        if (exp.len != raw.size()) begin
          fail(port, $sformatf("%s: received %0d bytes", exp.describe(), raw.size()));
        end else begin
          diff = first_difference(body, exp.data);
          if (diff >= 0) begin
            int differing;
            differing = 0;
            foreach (body[i]) if (body[i] != exp.data[i]) differing++;
            fail(port, $sformatf("%s: byte %0d is %02x, expected %02x (%0d bytes differ%s)", exp.describe(), diff,
                                 body[diff], exp.data[diff], differing,
                                 has_sig ? $sformatf(", sequence %0d carried", get_be(body, sig_off + SIG_SEQ_OFF, 4)) : ""));
          end
        end
        if (capture_stream.exists(exp.stream)) begin
          stg_frame c;
          c = new();
          c.port = port;
          c.stream = exp.stream;
          c.seq = exp.seq;
          c.sched = exp.sched;
          c.len = raw.size();
          c.data = body;
          c.be = be;
          c.version = exp.version;
          c.start_word = start_word;
          c.fcs_inverted = (fcs_seen == ~fcs_calc);
          captured.push_back(c);
        end
        check_sequence(port, exp, has_sig, has_sig ? 32'(get_be(body, sig_off + SIG_SEQ_OFF, 4)) : 32'h0);
        begin
          logic [31:0] number;
          number = has_sig ? 32'(get_be(body, sig_off + SIG_SEQ_OFF, 4)) : exp.seq;
          if (!launch_mark.exists(exp.stream) || stg_ref_model::seq_above(number, launch_mark[exp.stream])) begin
            launch_mark[exp.stream] = number;
          end
        end
        if (exp.bad_fcs && fcs_seen == ~fcs_calc) seen_bad_fcs[port]++;
        if (raw.size() == LEN_RUNT && exp.len == LEN_RUNT) seen_runt[port]++;
        if (raw.size() == LEN_OVERSIZE && exp.len == LEN_OVERSIZE) seen_oversize[port]++;
        if (exp.seq != exp.seq_before) seen_skip[port]++;
        if (!stream_frames.exists(exp.stream)) begin
          stream_frames[exp.stream] = 0;
          stream_bytes[exp.stream] = 0;
          stream_late[exp.stream] = 0;
        end
        stream_frames[exp.stream]++;
        stream_bytes[exp.stream] += raw.size();
        if (be) stream_be_frames[exp.stream] = (stream_be_frames.exists(exp.stream) ? stream_be_frames[exp.stream] : 0) + 1;

        // launch word of a time-triggered frame
        if (!be) begin
          sched_word = sched_word_of(port, exp.sched, start_word);
          if (start_word < sched_word) begin
            fail(port, $sformatf("%s: left in word %0d before its word %0d", exp.describe(), start_word,
                                 sched_word));
          end else if (start_word > sched_word) begin
            late[port]++;
            stream_late[exp.stream]++;
            if (exp.sig_off >= 0 && exp.sig_off < count && !late_flag) begin
              fail(port, $sformatf("%s: left %0d words late without the late flag", exp.describe(),
                                   start_word - sched_word));
            end
            if (sched_word >= free_word || start_word != free_word) begin
              late_unforced[port]++;
              if (strict_on_time && !lenient_port[port]) begin
                fail(port, $sformatf("%s: left in word %0d, scheduled word %0d, wire free at %0d",
                                     exp.describe(), start_word, sched_word, free_word));
              end
            end
            if (prev_valid[port] && prev_be[port]) begin
              fail(port, $sformatf("%s: late behind a background frame", exp.describe()));
            end
          end else if (late_flag) begin
            fail(port, $sformatf("%s: on time but flagged late", exp.describe()));
          end
          if (late_flag) late_flagged[port]++;
          if (!late_flag && start_word == sched_word && (exp.sig_off < 0 || stamp_ok)) exact[port]++;
          if (guard_valid[port] && exp.sched < guard_limit[port]) begin
            fail(port, $sformatf("%s: background frame started inside the guard band", exp.describe()));
          end
          guard_valid[port] = 0;
        end
        if (exp.ts_flag) ts_log[port].push_back('{stream: exp.stream, seq: exp.seq, launch: word_stamp,
                                                   late: !be && start_word > sched_word_of(port, exp.sched, start_word)});
      end

      prev_valid[port] = 1;
      prev_be[port] = be;
      prev_len[port] = raw.size();
      prev_start[port] = start_word;
      prev_term[port] = term_byte;
    endfunction

    // word that contains a scheduled time, taken from the segments that had begun by the frame's start:
    // after a backward step a time occurs twice, and a frame sent before the step keeps its old word
    function longint sched_word_of(int port, fixed_t t, longint start_word);
      stg_timeline line;
      line = timeline[port];
      for (int i = line.seg_word.size() - 1; i >= 0; i--) begin
        if (line.seg_word[i] > start_word || line.seg_time[i] > t) continue;
        sched_word_of = line.seg_word[i] + longint'((t - line.seg_time[i]) / line.seg_inc[i]);
        if (i + 1 < line.seg_word.size() && sched_word_of >= line.seg_word[i+1]) sched_word_of = line.seg_word[i+1] - 1;
        return sched_word_of;
      end
      return -1;
    endfunction

    // each stream starts at zero after a core reset and rises by one a frame, by two where a skip is
    // injected; flushed frames give their numbers back, so a time step leaves no gap
    function void check_sequence(int port, stg_frame exp, bit readable, logic [31:0] carried);
      int taken;
      taken = (exp.seq != exp.seq_before) ? 2 : 1;
      if (!wire_seq.exists(exp.stream)) begin
        wire_seq[exp.stream] = 32'hFFFF_FFFF;
        wire_unread[exp.stream] = 0;
      end
      if (!readable) begin
        wire_unread[exp.stream] += taken;
        return;
      end
      seq_checked++;
      if (wire_port.exists(exp.stream) && (wire_port[exp.stream] != port || wire_be[exp.stream] != exp.be)) begin
        wire_moved[exp.stream] = 1;
      end

      // the first frame of a stream on the wire can follow older frames still held in staging
      if (model.held_state.exists(exp.stream)) wire_moved[exp.stream] = 1;
      wire_port[exp.stream] = port;
      wire_be[exp.stream] = exp.be;
      if (wire_moved.exists(exp.stream)) begin
        moved_sequence(port, exp.stream, taken, carried);
        return;
      end
      if (carried - wire_seq[exp.stream] != 32'(wire_unread[exp.stream] + taken +
                                                gaps_between(exp.stream, wire_seq[exp.stream], carried))) begin
        fail(port, $sformatf("stream %0d carries sequence %0d after %0d, a rise of %0d expected", exp.stream, carried,
                             wire_seq[exp.stream], wire_unread[exp.stream] + taken));
      end
      wire_seq[exp.stream] = carried;
      wire_unread[exp.stream] = 0;
    endfunction

    // A stream that has moved to another port or class can show its numbers out of order while
    // frames of the old copy leave late or wait in background staging. Each number must still come
    // once, and none may be left missing.
    function void moved_sequence(int port, int stream, int taken, logic [31:0] carried);
      logic [31:0] rise;
      logic [31:0] lost[$];
      if (taken == 2 && wire_missing.exists(stream) && wire_missing[stream].exists(carried - 1)) begin
        wire_missing[stream].delete(carried - 1);
      end
      rise = carried - wire_seq[stream];
      if (rise >= 1 && rise <= ahead_max) begin
        for (logic [31:0] k = wire_seq[stream] + 1; k != carried; k++) begin
          if (wire_gap.exists(stream) && wire_gap[stream].exists(k)) wire_gap[stream].delete(k);
          else wire_missing[stream][k] = 1;
        end
        if (taken == 2 && wire_missing.exists(stream)) wire_missing[stream].delete(carried - 1);
        wire_seq[stream] = carried;
      end else if (wire_missing.exists(stream) && wire_missing[stream].exists(carried)) begin
        wire_missing[stream].delete(carried);
      end else begin
        fail(port, $sformatf("stream %0d carries sequence %0d, already sent or far from %0d", stream, carried,
                             wire_seq[stream]));
      end
      wire_unread[stream] = 0;

      // a number passed by more than the window is lost
      if (wire_missing.exists(stream)) begin
        bit missing[logic [31:0]];
        missing = wire_missing[stream];
        foreach (missing[k]) if (wire_seq[stream] - k > ahead_max) lost.push_back(k);
      end
      foreach (lost[i]) begin
        fail(port, $sformatf("stream %0d never sent sequence %0d, now at %0d", stream, lost[i], wire_seq[stream]));
        wire_missing[stream].delete(lost[i]);
      end
    endfunction

    // numbers of moved streams never sent
    function void check_sequence_end();
      foreach (wire_missing[stream]) begin
        bit missing[logic [31:0]];
        missing = wire_missing[stream];
        foreach (missing[k]) fail(wire_port[stream], $sformatf("stream %0d never sent sequence %0d", stream, k));
      end
    endfunction

    // A signature cut by the end of the frame carries only its sent bytes of the egress patch, and its
    // compensation word comes from the whole launch time. Check those bytes against the word time
    // of the preamble word, then clear them as for a whole signature; returns the late flag sent.
    function bit strip_cut_signature(int port, stg_frame exp, ref byte unsigned body[$], input stg_time_t stamp,
                                     input longint start_word, input logic [3:0] epoch);
      byte unsigned patched[$];
      logic [15:0] flags;
      logic [31:0] sum;
      bit late;
      late = start_word > sched_word_of(port, exp.sched, start_word);
      patched = exp.data;
      flags = 16'(get_be(patched, exp.sig_off + SIG_FLAGS_OFF, 2));
      flags[SIG_FLAG_LATE] = late;
      flags[7:4] = epoch;
      put_be(patched, exp.sig_off + SIG_FLAGS_OFF, 64'(flags), 2);
      put_be(patched, exp.sig_off + SIG_TIME_OFF, 64'(stamp.sec), 6);
      put_be(patched, exp.sig_off + SIG_TIME_OFF + 6, 64'(stamp.ns), 4);
      sum = 32'(stamp.sec[47:32]) + 32'(stamp.sec[31:16]) + 32'(stamp.sec[15:0]) + 32'(stamp.ns[31:16]) +
            32'(stamp.ns[15:0]) + (late ? 32'h8000 : 32'h0) + (32'(epoch) << 4);
      put_be(patched, exp.sig_off + SIG_COMP_OFF, 64'(~csum_fold(sum)), 2);
      for (int i = exp.sig_off; i < body.size() && i < exp.sig_off + SIG_BYTES; i++) begin
        if (body[i] != patched[i]) begin
          fail(port, $sformatf("%s: cut signature byte %0d is %02x, expected %02x", exp.describe(), i - exp.sig_off,
                               body[i], patched[i]));
          break;
        end
      end
      strip_cut_signature = body[exp.sig_off][7];
      put_be(body, exp.sig_off + SIG_FLAGS_OFF, get_be(body, exp.sig_off + SIG_FLAGS_OFF, 2) & 64'h7F0F, 2);
      put_be(body, exp.sig_off + SIG_TIME_OFF, 0, 6);
      put_be(body, exp.sig_off + SIG_TIME_OFF + 6, 0, 4);
      put_be(body, exp.sig_off + SIG_COMP_OFF, 0, 2);
    endfunction

    // drop the expected frames of a port that a time step flushed
    function void forget_expected(int port);
      held[port] = null;
    endfunction

    // frames a step flushed: their build state stays, their sequence rows rewind
    function void flushed(int port, int count);
      model.flush(port, count, held[port], launch_mark);
      held[port] = null;
      step_flushed[port] += count;
      window_paused[port] = 1;
      while (model.gaps.size() != 0) begin
        stg_ref_pkg::gap_t g;
        g = model.gaps.pop_front();
        if (wire_missing.exists(g.stream) && wire_missing[g.stream].exists(g.seq)) wire_missing[g.stream].delete(g.seq);
        else wire_gap[g.stream][g.seq] = 1;
      end
    endfunction

    // gaps between the last number a stream sent and the one it carries now, taken off the list
    function int gaps_between(int stream, logic [31:0] last, logic [31:0] carried);
      logic [31:0] found[$];
      bit numbers[logic [31:0]];
      if (!wire_gap.exists(stream)) return 0;
      numbers = wire_gap[stream];
      foreach (numbers[k]) if (k - last != 0 && carried - k != 0 && k - last < carried - last) found.push_back(k);
      foreach (found[i]) wire_gap[stream].delete(found[i]);
      return found.size();
    endfunction

    function stg_frame next_tt(int port);
      if (held[port] != null) begin
        next_tt = held[port];
        held[port] = null;
      end else begin
        next_tt = model.next_tt(port);
      end
    endfunction

    // The window from the word the wire freed after the previous frame. The next calendar entry in
    // sight bounds it, dropped entries included, and with no entry left it saturates.
    function void note_window(int port, longint free_word);
      stg_cal_engine probe;
      fixed_t next;
      fixed_t freed;
      fixed_t sched;
      int stream;
      if (window_blind[port] || window_paused[port] || timeline[port] == null) return;
      next = '0;
      if (held[port] != null) begin
        next = (held[port].entry_sched != 0) ? held[port].entry_sched : held[port].sched;
      end else begin
        probe = model.engine[port].copy();
        if (probe.next(stream, sched)) next = sched;
      end
      freed = word_time(timeline[port].time_of(free_word));
      if (next != 0 && next <= freed) return;
      windows[port].push_back('{word: free_word,
                                ns: (next == 0 || ((next - freed) >> 32) > WINDOW_SATURATED) ? WINDOW_SATURATED :
                                    int'((next - freed) >> 32)});
    endfunction

    // shortest period of the window maximum the port can have run with
    function longint window_period(int port);
      window_period = WINDOW_PERIOD_IDLE;
      foreach (model.engine[port].history[i]) begin
        stg_cal c;
        c = model.engine[port].history[i].cal;
        if (c == null || c.cycle_ns <= 0) continue;
        if ((13 * c.cycle_ns + 31) / 32 < window_period) window_period = (13 * c.cycle_ns + 31) / 32;
      end
    endfunction

    // Whether the window maximum can have been below a threshold in some word from first to last.
    // A window at or above it holds the maximum there for a period after its word, and from
    // idle_from on, when not negative, the wire stayed free with no entry in sight.
    function bit window_below(int port, int threshold, longint first, longint last, longint idle_from);
      longint period;
      longint reach;
      period = window_period(port);
      reach = first;
      for (int i = 0; i < windows[port].size(); i++) begin
        if (idle_from >= 0 && reach >= idle_from + WINDOW_MARGIN_WORDS) return 0;
        if (windows[port][i].ns < threshold || windows[port][i].word + period - WINDOW_MARGIN_WORDS < reach) continue;
        if (windows[port][i].word + WINDOW_MARGIN_WORDS > reach) return 1;
        reach = windows[port][i].word + period - WINDOW_MARGIN_WORDS + 1;
        if (reach > last) return 0;
      end
      return !(idle_from >= 0 && reach >= idle_from + WINDOW_MARGIN_WORDS);
    endfunction

    // longest background frame that a copy of any stream can have built for a port
    function int port_len_max(int port);
      port_len_max = LEN_RUNT;
      foreach (model.desc_hist[stream]) begin
        for (int i = 0; i < model.desc_hist[stream].size(); i++) begin
          stg_desc d;
          d = model.desc_hist[stream][i].desc;
          if (!d.be() || d.port() != port) continue;
          if (d.len_min() > port_len_max) port_len_max = d.len_min();
          if (d.len_max() > port_len_max) port_len_max = d.len_max();
          if (d.inj_kind() == INJ_OVERSIZE) port_len_max = LEN_OVERSIZE;
        end
      end
    endfunction

    // Whether a background flush of a port can have started from word first to word last. One
    // starts from the head only while the window maximum is below the guard band duration of the
    // head frame plus 2 ns, which the longest frame of the port bounds, or when a slot of the port
    // is disabled or given another stream.
    function bit flush_possible(int port, longint first, longint last, longint idle_from);
      if (window_blind[port] || slot_renamed_word[port] >= first - WINDOW_MARGIN_WORDS) return 1;
      for (int k = 0; k < 8; k++) if (slot[port][k].enable_word != 0 && !slot[port][k].en) return 1;
      return window_below(port, guard_ns(port_len_max(port)) + FLUSH_MARGIN_NS + WINDOW_TOLERANCE_NS,
                          first - WINDOW_MARGIN_WORDS, last, idle_from);
    endfunction

    // A background frame that the model's state does not explain can follow builds of its stream
    // taken by background flushes since its previous frame, which it shows by its build state and
    // by carrying the next number all the same.
    function stg_frame after_flush(int port, int stream, fixed_t arrival, const ref byte unsigned plain[$],
                                   input int size, input longint start_word);
      stg_frame exp;
      longint first;
      exp = model.be_after_flush(stream, arrival, plain, size);
      if (exp == null) return null;
      first = be_last_start.exists(stream) ? be_last_start[stream] : 0;
      foreach (exp.lost_ports[i]) be_flushed[exp.lost_ports[i]]++;
      be_flushed_stream[stream] = (be_flushed_stream.exists(stream) ? be_flushed_stream[stream] : 0) +
                                  exp.lost_ports.size();
      if (trace) begin
        $display("trace: port %0d stream %0d sequence %0d follows %0d builds flushed between words %0d and %0d", port,
                 stream, exp.seq, exp.lost_ports.size(), first, start_word);
      end
      foreach (exp.lost_ports[i]) begin
        if (flush_possible(exp.lost_ports[i], first, start_word, -1)) continue;
        fail(port, $sformatf({"stream %0d sequence %0d follows %0d builds flushed between words %0d and %0d, where no ",
                              "background flush of port %0d could start"}, stream, exp.seq, exp.lost_ports.size(),
                             first, start_word, exp.lost_ports[i]));
        break;
      end
      return exp;
    endfunction

    // A frame of a copy that builds every frame alike shows no build taken before it. Where a
    // flush could have started since the stream's previous frame, the frames that a staging
    // buffer and the pool hold go to the stream's allowance.
    function void unseen_flush(int port, int stream, stg_frame exp, longint start_word);
      longint first;
      if (exp.old_copy || !model.copy_fixed(stream, exp.copy_key)) return;
      first = be_last_start.exists(stream) ? be_last_start[stream] : 0;
      if (!flush_possible(port, first, start_word, -1)) return;
      be_flush_unseen[stream] = (be_flush_unseen.exists(stream) ? be_flush_unseen[stream] : 0) +
                                ((model.lost_bytes_max / exp.len < model.staged_frames_max) ?
                                 model.lost_bytes_max / exp.len : model.staged_frames_max);
    endfunction

    // ports that background copies of a stream have named
    function void be_ports(int stream, ref bit ports[int]);
      ports.delete();
      if (!model.desc_hist.exists(stream)) return;
      for (int i = 0; i < model.desc_hist[stream].size(); i++) begin
        if (model.desc_hist[stream][i].desc.be()) ports[model.desc_hist[stream][i].desc.port()] = 1;
      end
    endfunction

    // Builds of a background stream flushed after its last frame sent, which no frame shows. There
    // are none when no flush of its ports can have started from that start to now. Otherwise one
    // flush takes at most the port's pool and the shortest frames that admission lets wait,
    // 4,000 ns of them.
    function longint be_tail_max(int stream, longint now_word);
      bit ports[int];
      int len_min;
      longint first;
      bit possible;
      be_ports(stream, ports);
      if (ports.size() == 0) return 0;
      len_min = LEN_MAX;
      for (int i = 0; i < model.desc_hist[stream].size(); i++) begin
        stg_desc d;
        d = model.desc_hist[stream][i].desc;
        if (!d.be()) continue;
        if (d.len_min() < len_min) len_min = d.len_min();
        if (d.inj_kind() == INJ_RUNT) len_min = LEN_RUNT;
      end
      if (len_min < LEN_RUNT) len_min = LEN_RUNT;
      first = be_last_start.exists(stream) ? be_last_start[stream] : 0;
      possible = 0;
      foreach (ports[p]) begin
        longint idle_from;
        idle_from = -1;
        if (prev_valid[p] && held[p] == null) begin
          stg_cal_engine probe;
          int named;
          fixed_t sched;
          probe = model.engine[p].copy();
          if (!probe.next(named, sched)) begin
            idle_from = prev_start[p] + (8 + prev_len[p] + min_gap(prev_len[p], deficit[p], prev_be[p])) / 8;
          end
        end
        if (flush_possible(p, first, now_word, idle_from)) possible = 1;
      end
      if (!possible) return 0;
      return BE_POOL_JOBS + (4_000 - 14) / guard_ns(len_min);
    endfunction

    // background builds of a stream flushed since the core reset, at least and at most
    function void be_flush_range(int stream, longint now_word, output longint low, output longint high);
      low = be_flushed_stream.exists(stream) ? be_flushed_stream[stream] : 0;
      high = low + (be_flush_unseen.exists(stream) ? be_flush_unseen[stream] : 0) + be_tail_max(stream, now_word);
    endfunction

    // the same for the background frames of a port
    function void be_port_flush_range(int port, longint now_word, output longint low, output longint high);
      low = be_flushed[port];
      high = low;
      foreach (model.desc_hist[stream]) begin
        bit ports[int];
        longint stream_low;
        longint stream_high;
        be_ports(stream, ports);
        if (!ports.exists(port)) continue;
        be_flush_range(stream, now_word, stream_low, stream_high);
        high += stream_high - (be_flushed_stream.exists(stream) ? be_flushed_stream[stream] : 0);
      end
    endfunction

    // every time-triggered frame scheduled before the horizon must have been seen
    function int check_missing(int port, fixed_t horizon);
      stg_frame exp;
      int missing;
      missing = 0;
      forever begin
        exp = next_tt(port);
        if (exp == null) break;
        if (exp.sched >= horizon) begin
          held[port] = exp;
          break;
        end
        missing++;
        if (missing <= 4) fail(port, $sformatf("%s: never received", exp.describe()));
      end
      if (missing > 4) fail(port, $sformatf("%0d more frames never received", missing - 4));
      return missing;
    endfunction
  endclass

endpackage
