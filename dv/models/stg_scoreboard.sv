package stg_sb_pkg;

  import stg_pkg::*;
  import stg_dv_pkg::*;
  import stg_ref_pkg::*;

  class stg_scoreboard;
    stg_ref_model model;
    stg_timeline  timeline[MAX_PORTS];
    string        pcap_prefix;
    bit           strict_on_time;
    bit           expect_faults;
    bit           trace;

    int           errors;
    int           port_errors[MAX_PORTS];
    int           tt_frames[MAX_PORTS];
    int           be_frames[MAX_PORTS];
    int           late[MAX_PORTS];
    int           late_unforced[MAX_PORTS];
    int           cut[MAX_PORTS];
    longint       bytes_sent[MAX_PORTS];
    longint       first_word[MAX_PORTS];
    longint       last_word[MAX_PORTS];

    // wire state per port while frames are checked in arrival order
    int           deficit[MAX_PORTS];
    bit           prev_valid[MAX_PORTS];
    bit           prev_be[MAX_PORTS];
    int           prev_len[MAX_PORTS];
    longint       prev_start[MAX_PORTS];
    longint       prev_term[MAX_PORTS];
    bit           guard_valid[MAX_PORTS];
    fixed_t       guard_limit[MAX_PORTS];

    int           pcap_fd[MAX_PORTS];
    stg_frame     held[MAX_PORTS];
    int           last_stream;
    logic [31:0]  last_seq[int];

    function new(stg_ref_model model);
      this.model = model;
      for (int p = 0; p < MAX_PORTS; p++) begin
        timeline[p] = null;
        pcap_fd[p] = 0;
      end
      restart();
      trace = $test$plusargs("trace");
    endfunction

    function void restart_port(int port);
      deficit[port] = 0;
      prev_valid[port] = 0;
      guard_valid[port] = 0;
    endfunction

    // forget the wire history, as after a core reset
    function void restart();
      for (int p = 0; p < MAX_PORTS; p++) begin
        deficit[p] = 0;
        prev_valid[p] = 0;
        guard_valid[p] = 0;
      end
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
      for (int i = 0; i < count; i++) $fwrite(pcap_fd[port], "%c", data[i]);
    endfunction

    function void close_pcaps();
      for (int p = 0; p < MAX_PORTS; p++) if (pcap_fd[p] != 0) $fclose(pcap_fd[p]);
    endfunction

    function bit find_signature(const ref byte unsigned data[$], input int count, input fixed_t when,
                                output int offset, output int stream);
      int offsets[$];
      model.sig_offsets(offsets);
      foreach (offsets[i]) begin
        int o;
        logic [15:0] flags;
        o = offsets[i];
        if (o + SIG_BYTES > count) continue;
        flags = 16'(get_be(data, o + SIG_FLAGS_OFF, 2));
        if (flags[3:0] != SIG_MAGIC || flags[12:4] != 0) continue;
        stream = int'(get_be(data, o + SIG_STREAM_OFF, 2));
        if (model.sig_offset(stream, when) != o) continue;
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

    // one received frame: bytes include the fcs; start and term are absolute byte positions
    function void check_frame(int port, const ref byte unsigned raw[$], input longint start_word,
                              input longint term_byte);
      stg_frame exp;
      stg_time_t stamp;
      stg_time_t word_stamp;
      fixed_t arrival;
      int count;
      int sig_off;
      int stream;
      bit has_sig;
      bit be;
      bit late_flag;
      logic [15:0] flags;
      logic [31:0] fcs_seen;
      logic [31:0] fcs_calc;
      byte unsigned body[$];
      longint sched_word;
      longint free_word;
      int gap;

      count = raw.size() - 4;
      if (count < 56) begin
        fail(port, $sformatf("frame of %0d bytes at word %0d is too short", raw.size(), start_word));
        return;
      end
      if (first_word[port] == 0) first_word[port] = start_word;
      last_word[port] = start_word;
      arrival = timeline[port].time_of(start_word);
      word_stamp = from_fixed(word_time(arrival));
      body = raw[0:count-1];
      fcs_seen = {raw[count+3], raw[count+2], raw[count+1], raw[count]};
      fcs_calc = crc32_bytes(body, count);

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
      end else begin
        free_word = start_word;
      end

      has_sig = find_signature(body, count, arrival, sig_off, stream);
      flags = has_sig ? 16'(get_be(body, sig_off + SIG_FLAGS_OFF, 2)) : 16'h0;
      be = flags[SIG_FLAG_BE];
      late_flag = flags[SIG_FLAG_LATE];
      if (be) begin
        exp = model.next_be(stream, arrival);
        be_frames[port]++;
        guard_valid[port] = 1;
        guard_limit[port] = word_time(arrival) + ns_fixed((41 * ((raw.size() + 34) / 8) + 15) / 16);
      end else begin
        exp = next_tt(port);
        tt_frames[port]++;
      end
      bytes_sent[port] += raw.size();

      // a signature whose static fields are wrong is still read where the model puts it
      if (!has_sig && exp != null && exp.sig_off >= 0 && exp.sig_off + SIG_BYTES <= count) begin
        fail(port, $sformatf("%s: no signature found at offset %0d", exp.describe(), exp.sig_off));
        sig_off = exp.sig_off;
        stream = exp.stream;
        has_sig = 1;
        flags = 16'(get_be(body, sig_off + SIG_FLAGS_OFF, 2));
        late_flag = flags[SIG_FLAG_LATE];
      end

      if (has_sig) begin
        logic [31:0] sum;
        logic [15:0] comp;
        stamp.sec = SEC_W'(get_be(body, sig_off + SIG_TIME_OFF, 6));
        stamp.ns = NS_W'(get_be(body, sig_off + SIG_TIME_OFF + 6, 4));
        if (stamp != word_stamp) begin
          fail(port, $sformatf("stream %0d stamped %0d.%09d, its preamble word %0d has word time %0d.%09d",
                               stream, stamp.sec, stamp.ns, start_word, word_stamp.sec, word_stamp.ns));
        end
        sum = csum_add(0, body, sig_off + SIG_TIME_OFF, sig_off + SIG_TIME_OFF + 9);
        if (late_flag) sum += 32'h8000;
        comp = ~csum_fold(sum);
        if (16'(get_be(body, sig_off + SIG_COMP_OFF, 2)) != comp) begin
          fail(port, $sformatf("stream %0d compensation word %04x, expected %04x", stream,
                               16'(get_be(body, sig_off + SIG_COMP_OFF, 2)), comp));
        end

        // undo the egress patch
        put_be(body, sig_off + SIG_FLAGS_OFF, 64'(flags & 16'h7FFF), 2);
        put_be(body, sig_off + SIG_TIME_OFF, 0, 6);
        put_be(body, sig_off + SIG_TIME_OFF + 6, 0, 4);
        put_be(body, sig_off + SIG_COMP_OFF, 0, 2);
      end else begin
        stamp = word_stamp;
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
          fail(port, $sformatf("%s: fcs %08x, computed %08x", exp.describe(), fcs_seen, fcs_calc));
        end
        if (exp.len != raw.size()) begin
          fail(port, $sformatf("%s: received %0d bytes", exp.describe(), raw.size()));
        end else begin
          for (int i = 0; i < count; i++) begin
            if (body[i] != exp.data[i]) begin
              fail(port, $sformatf("%s: byte %0d is %02x, expected %02x", exp.describe(), i, body[i],
                                   exp.data[i]));
              break;
            end
          end
        end

        // launch word of a time-triggered frame
        if (!be) begin
          sched_word = timeline[port].word_of(exp.sched);
          if (start_word < sched_word) begin
            fail(port, $sformatf("%s: left in word %0d before its word %0d", exp.describe(), start_word,
                                 sched_word));
          end else if (start_word > sched_word) begin
            late[port]++;
            if (exp.sig_off >= 0 && !late_flag) begin
              fail(port, $sformatf("%s: left %0d words late without the late flag", exp.describe(),
                                   start_word - sched_word));
            end
            if (sched_word >= free_word || start_word != free_word) begin
              late_unforced[port]++;
              if (strict_on_time) begin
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
          if (guard_valid[port] && exp.sched < guard_limit[port]) begin
            fail(port, $sformatf("%s: background frame started inside the guard band", exp.describe()));
          end
          guard_valid[port] = 0;
        end
      end

      prev_valid[port] = 1;
      prev_be[port] = be;
      prev_len[port] = raw.size();
      prev_start[port] = start_word;
      prev_term[port] = term_byte;
    endfunction

    // drop the expected frames of a port that a time step flushed
    function void forget_expected(int port);
      held[port] = null;
    endfunction

    function stg_frame next_tt(int port);
      if (held[port] != null) begin
        next_tt = held[port];
        held[port] = null;
      end else begin
        next_tt = model.next_tt(port);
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
