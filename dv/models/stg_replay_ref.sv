// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_replay_ref_pkg;

  import stg_pkg::*;
  import stg_dv_pkg::*;
  import stg_capture_pkg::*;

  localparam longint LOOKAHEAD_NS = 4000;
  localparam longint STEP_CYCLES_MAX = 2000;

  typedef enum int {
    RP_IDLE = 0,
    RP_ARMED = 1,
    RP_RUNNING = 2,
    RP_DRAINING = 3,
    RP_DONE = 4,
    RP_STOPPED = 5,
    RP_FORMAT_ERROR = 6,
    RP_BUS_ERROR = 7
  } rp_state_e;

  // one record as the model parses it from the image
  typedef struct {
    longint unsigned addr;
    longint unsigned bytes;
    longint          rel_ns;
    int              len;
    bit              bad_fcs;
    bit              ts;
    bit              sig;
    int              sig_off;
    logic [31:0]     tag;
  } rp_record_t;

  // one expected emission: loop, record and scheduled time before any step shift
  typedef struct {
    longint      position;
    longint      loop;
    int          index;
    fixed_t      sched;
    int          len;
    bit          bad_fcs;
    bit          ts;
    bit          sig;
    int          sig_off;
    logic [31:0] tag;
  } rp_expect_t;

  typedef struct {
    logic [31:0] tag;
    stg_time_t   launch;
    bit          late;
  } rp_ts_entry_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    longint          from_loop;
  } rp_bus_error_t;

  class stg_replay_ref;
    int           port;
    stg_timeline  timeline;
    bit           quiet;
    int           errors;

    // replay as armed
    byte unsigned    image[$];
    longint unsigned base;
    longint unsigned size;
    fixed_t          start;
    longint          loops;
    longint          period_ns;
    rp_record_t      recs[$];
    rp_bus_error_t   bus_errors[$];

    // first format error in the capture, or -1
    int              format_index;
    longint unsigned format_addr;

    // end of emission without a stop, found again only when the capture or its errors change
    bit              end_known;
    longint          end_last;
    rp_state_e       end_state;
    longint unsigned end_addr;

    // observed progress: positions sent or flushed, and the shift interval of the step rule in ns
    longint          next_position;
    longint          shift_lo;
    longint          shift_hi;
    longint          sent;
    longint          sent_bytes;
    longint          late;
    longint          flushed;
    longint          step_words[$];
    longint          last_start_word;
    rp_ts_entry_t    ts_expected[$];

    // Stop window in positions, -1 when no stop. A record due less than the slack before the stop
    // may or may not have been emitted, and a slow memory needs a larger slack.
    longint          stop_first;
    longint          stop_last;
    longint          stop_slack_ns = 200;

    // Words in which the stop was written and answered. A stop that may fall in a step sequence
    // loses the lower bound of its window, and one surely at or after the event word also bounds
    // the records of the restart by the time it reached the core.
    longint          stop_issued;
    longint          stop_reached;
    bit              stop_in_step;
    bit              stop_limit_on;
    fixed_t          stop_limit;

    function new(int port_index, stg_timeline line);
      port = port_index;
      timeline = line;
      reset();
    endfunction

    function void fail(string text);
      errors++;
      if (quiet) $display("replay ref port %0d: expected mismatch: %s", port, text);
      else $error("replay ref port %0d: %s", port, text);
    endfunction

    // a core reset: every port idle, nothing expected
    function void reset();
      image.delete();
      recs.delete();
      bus_errors.delete();
      end_known = 0;
      base = 0;
      size = 0;
      start = '0;
      loops = 0;
      period_ns = 0;
      format_index = -1;
      format_addr = 0;
      clear_progress();
    endfunction

    function void clear_progress();
      next_position = 0;
      shift_lo = 0;
      shift_hi = 0;
      sent = 0;
      sent_bytes = 0;
      late = 0;
      flushed = 0;
      step_words.delete();
      last_start_word = -1;
      ts_expected.delete();
      stop_first = -1;
      stop_last = -1;
      stop_issued = -1;
      stop_reached = -1;
      stop_in_step = 0;
      stop_limit_on = 0;
      stop_limit = '0;
    endfunction

    function logic [31:0] image_le(longint unsigned offset, int width);
      logic [31:0] value;
      value = '0;
      for (int i = width - 1; i >= 0; i--) begin
        value = (value << 8) | ((offset + i < image.size()) ? 32'(image[offset+i]) : 32'h0);
      end
      return value;
    endfunction

    // parse the image as the block reads it from base up to base + size
    function void parse();
      longint unsigned offset;
      rp_record_t r;
      logic [31:0] sec;
      logic [31:0] ns;
      logic [7:0] flags;
      recs.delete();
      format_index = -1;
      end_known = 0;
      offset = 0;
      while (offset < size) begin
        sec = image_le(offset, 4);
        ns = image_le(offset + 4, 4);
        r.len = int'(image_le(offset + 8, 2));
        flags = 8'(image_le(offset + 10, 1));
        r.sig_off = int'(image_le(offset + 11, 1)) & ~1;
        r.tag = image_le(offset + 12, 4);
        r.bad_fcs = flags[REC_FLAG_BAD_FCS];
        r.ts = flags[REC_FLAG_TS];
        r.sig = flags[REC_FLAG_SIG];
        r.addr = base + offset;
        r.rel_ns = longint'(sec) * longint'(NS_IN_SEC) + longint'(ns);
        if (offset + REC_HDR_BYTES > size || r.len < int'(REC_LEN_MIN) || r.len > int'(REC_LEN_MAX) ||
            ns >= NS_IN_SEC) begin
          format_index = recs.size();
          format_addr = base + offset;
          return;
        end
        r.bytes = record_bytes(r.len);
        if (offset + r.bytes > size) begin
          format_index = recs.size();
          format_addr = base + offset;
          return;
        end
        recs.push_back(r);
        offset += r.bytes;
      end
    endfunction

    // the replay as the host arms it; size 0 takes the whole image
    function void arm(const ref byte unsigned capture[$], input longint unsigned base_addr, fixed_t start_time,
                      longint loop_count, longint period, longint unsigned capture_size = 0);
      image = capture;
      base = base_addr;
      size = (capture_size == 0) ? capture.size() : capture_size;
      start = start_time;
      loops = loop_count;
      period_ns = period;
      bus_errors.delete();
      end_known = 0;
      clear_progress();
      parse();
    endfunction

    // beats in [first, last] answer an error, from a given loop on
    function void add_bus_error(longint unsigned first, longint unsigned last, longint from_loop = 0);
      rp_bus_error_t e;
      e.first = first;
      e.last = last;
      e.from_loop = from_loop;
      bus_errors.push_back(e);
      end_known = 0;
    endfunction

    function int records_per_loop();
      return (format_index >= 0) ? format_index : recs.size();
    endfunction

    // first record holding a byte of an error beat, its beat address and its loop
    function bit bus_error_at(output longint position, output longint unsigned beat_addr);
      longint best;
      longint unsigned best_addr;
      longint unsigned first_beat;
      longint unsigned last_beat;
      longint limit;
      best = -1;
      best_addr = 0;
      limit = (format_index >= 0) ? format_index + 1 : recs.size();
      foreach (bus_errors[e]) begin
        for (int i = 0; i < limit; i++) begin
          longint unsigned rec_addr;
          longint unsigned rec_end;
          if (i < recs.size()) begin
            rec_addr = recs[i].addr;
            rec_end = recs[i].addr + recs[i].bytes;
          end else begin
            rec_addr = format_addr;
            rec_end = format_addr + REC_HDR_BYTES;
          end
          first_beat = rec_addr & ~64'h3F;
          last_beat = (rec_end - 1) & ~64'h3F;
          for (longint unsigned b = first_beat; b <= last_beat; b += 64) begin
            if (b >= (bus_errors[e].first & ~64'h3F) && b <= bus_errors[e].last) begin
              longint p;
              p = bus_errors[e].from_loop * longint'(recs.size()) + i;
              if (best < 0 || p < best) begin
                best = p;
                best_addr = b;
              end
              break;
            end
          end
        end
      end
      position = best;
      beat_addr = best_addr;
      return best >= 0;
    endfunction

    // The position where emission ends without a stop, -1 for never, and the end state. A format
    // error is found in the first loop. When a bus error beat and a format error meet in one record
    // the model takes the format error, which the specification leaves open.
    function longint end_position(output rp_state_e state, output longint unsigned err_addr);
      longint natural;
      longint bus_position;
      longint unsigned bus_addr;
      if (end_known) begin
        state = end_state;
        err_addr = end_addr;
        return end_last;
      end
      natural = (loops == 0) ? -1 : loops * longint'(recs.size());
      state = RP_DONE;
      err_addr = 0;
      if (format_index >= 0) begin
        natural = format_index;
        state = RP_FORMAT_ERROR;
        err_addr = format_addr;
      end
      if (bus_error_at(bus_position, bus_addr) && (natural < 0 || bus_position < natural)) begin
        natural = bus_position;
        state = RP_BUS_ERROR;
        err_addr = bus_addr;
      end
      end_known = 1;
      end_last = natural;
      end_state = state;
      end_addr = err_addr;
      return natural;
    endfunction

    // A format error ends the first loop, so only records before it exist, in one loop.
    function bit expect_at(longint position, output rp_expect_t x);
      int count;
      rp_record_t r;
      count = recs.size();
      if (count == 0) return 0;
      if (format_index >= 0 && position >= format_index) return 0;
      if (loops != 0 && position >= loops * longint'(count)) return 0;
      x.position = position;
      x.loop = position / count;
      x.index = int'(position % count);
      r = recs[x.index];
      x.sched = start + ns_fixed(x.loop * period_ns) + ns_fixed(r.rel_ns);
      x.len = r.len;
      x.bad_fcs = r.bad_fcs;
      x.ts = r.ts;
      x.sig = r.sig;
      x.sig_off = r.sig_off;
      x.tag = r.tag;
      return 1;
    endfunction

    // expected emissions in order, up to a count, before any step shift
    function void expected(ref rp_expect_t list[$], input longint max_count);
      rp_state_e state;
      longint unsigned addr;
      longint last;
      rp_expect_t x;
      list.delete();
      last = end_position(state, addr);
      for (longint g = 0; g < max_count && (last < 0 || g < last); g++) begin
        if (!expect_at(g, x)) break;
        list.push_back(x);
      end
    endfunction

    // frame bytes as sent: the record's bytes, the signature patch and the fcs
    function void frame_bytes(const ref rp_expect_t x, input stg_time_t stamp, bit is_late, logic [3:0] epoch,
                              ref byte unsigned data[$]);
      longint unsigned offset;
      int body;
      logic [15:0] flags;
      logic [31:0] fcs;
      data.delete();
      body = x.len - 4;
      offset = recs[x.index].addr - base + REC_HDR_BYTES;
      for (int i = 0; i < body; i++) data.push_back(image[offset+i]);
      if (x.sig) begin
        flags = 16'(get_be(data, x.sig_off, 2));
        if (x.sig_off + 1 >= body) flags = 16'h0;
        flags[SIG_FLAG_LATE] = is_late;
        flags[7:4] = epoch;
        put_be(data, x.sig_off, 64'(flags), 2);
        put_be(data, x.sig_off + 8, 64'(stamp.sec), 6);
        put_be(data, x.sig_off + 14, 64'(stamp.ns), 4);
        put_be(data, x.sig_off + 18, 64'(signature_compensation(stamp, is_late, epoch)), 2);
      end
      fcs = stg_dv_pkg::crc32_bytes(data, body);
      if (x.bad_fcs) fcs = ~fcs;
      for (int i = 0; i < 4; i++) data.push_back(8'(fcs >> (8 * i)));
    endfunction

    // exact time of a word and of the next, from the segment in force at the word
    function fixed_t word_start(longint w);
      return timeline.time_of(w);
    endfunction

    function fixed_t word_end(longint w);
      return timeline.time_of(w) + timeline.inc_at(w);
    endfunction

    // end of the times a word contains: the last word before a forward step contains every time
    // the step jumps over
    function fixed_t word_limit(longint w);
      fixed_t next;
      next = timeline.time_of(w + 1);
      return (next > word_end(w)) ? next : word_end(w);
    endfunction

    // a step: the event word of the set or step, as the grandmaster applied it
    function void step(longint event_word);
      step_words.push_back(event_word);
    endfunction

    // a stop written between two core words; emission ended at a word in that window
    function void stop(longint issued_word, longint reached_word);
      rp_expect_t x;
      fixed_t earliest;
      fixed_t latest;
      bit due;
      earliest = word_start(issued_word) + ns_fixed(LOOKAHEAD_NS);
      latest = word_end(reached_word) + ns_fixed(LOOKAHEAD_NS);
      stop_first = next_position;
      stop_last = next_position;
      stop_issued = issued_word;
      stop_reached = reached_word;
      due = 1;

      // records leave in order, so a record that was not yet due holds back every later one
      for (longint g = next_position; expect_at(g, x); g++) begin
        if (x.sched + ns_fixed(shift_lo) < latest) stop_last = g + 1;
        else break;
        if (x.sched + ns_fixed(shift_hi) + ns_fixed(stop_slack_ns) >= earliest) due = 0;
        if (due) stop_first = g + 1;
      end
    endfunction

    // the stop may have reached the core in the event word or during the sequence of this step
    function bit stop_meets_step(longint event_word);
      return stop_issued >= 0 && stop_reached >= event_word && stop_issued <= event_word + STEP_CYCLES_MAX;
    endfunction

    // positions emitted before an event word at the latest: sent, flushed, or discarded
    function longint emitted_before_event(longint event_word);
      rp_expect_t x;
      fixed_t t_old;
      longint g;
      t_old = word_end(event_word - 1);
      for (g = next_position; expect_at(g, x); g++) begin
        if (x.sched + ns_fixed(shift_lo) >= t_old + ns_fixed(LOOKAHEAD_NS)) break;
      end
      return g;
    endfunction

    // Apply the steps whose event word lies before this frame: records between the last frame
    // sent and this one were flushed, and the step rule moves the loop start by R - (L + r) when
    // that is positive, with R between the event word and the longest step sequence.
    function void apply_steps(longint start_word, const ref byte unsigned body[$]);
      rp_expect_t x;
      fixed_t t_old;
      fixed_t r_lo;
      fixed_t r_hi;
      fixed_t y;
      longint most;
      longint found;
      longint ew;
      byte unsigned plain[$];
      while (step_words.size() != 0 && step_words[0] < start_word) begin
        ew = step_words.pop_front();
        t_old = word_end(ew - 1);
        if (stop_meets_step(ew)) stop_in_step = 1;
        if (stop_meets_step(ew) && stop_issued >= ew) begin
          stop_limit_on = 1;
          stop_limit = word_end(stop_reached) + ns_fixed(LOOKAHEAD_NS);
        end
        r_lo = word_start(ew) + ns_fixed(LOOKAHEAD_NS);
        r_hi = word_start(ew + STEP_CYCLES_MAX) + ns_fixed(LOOKAHEAD_NS) + NS_ONE * 3;

        // at most every record emitted before the event could have been flushed
        most = 0;
        for (longint g = next_position; expect_at(g, x); g++) begin
          if (x.sched + ns_fixed(shift_lo) >= t_old + ns_fixed(LOOKAHEAD_NS)) break;
          most++;
        end
        found = -1;
        for (longint f = 0; f <= most; f++) begin
          if (!expect_at(next_position + f, x)) break;
          if (same_record(x, body)) begin
            found = f;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("frame at word %0d after the step at word %0d matches no record among the next %0d",
                         start_word, ew, most + 1));
          found = 0;
        end
        flushed += found;
        next_position += found;
        if (!expect_at(next_position, x)) return;

        // An armed replay that has emitted nothing takes the same rule as a running one, with its
        // first record as the oldest record not copied.
        y = x.sched;
        if (r_lo > y + ns_fixed(shift_lo)) shift_lo = longint'((r_lo - y) >> 32);
        if (r_hi > y + ns_fixed(shift_hi)) shift_hi = longint'((r_hi - y) >> 32);
      end
    endfunction

    // record bytes against a received body, the signature's patched fields left out
    function bit same_record(const ref rp_expect_t x, const ref byte unsigned body[$]);
      longint unsigned offset;
      offset = recs[x.index].addr - base + REC_HDR_BYTES;
      if (body.size() != x.len - 4) return 0;
      foreach (body[i]) begin
        if (x.sig && i >= x.sig_off && i < x.sig_off + SIG_BYTES && i != x.sig_off + 1 &&
            !(i >= x.sig_off + 2 && i < x.sig_off + 8)) continue;
        if (x.sig && i == x.sig_off + 1) begin
          if ((body[i] & 8'h0F) != (image[offset+i] & 8'h0F)) return 0;
          continue;
        end
        if (body[i] != image[offset+i]) return 0;
      end
      return 1;
    endfunction

    // one frame seen on the port, fcs included, and the word of its preamble
    function void check_frame(const ref byte unsigned raw[$], input longint start_word);
      rp_expect_t x;
      rp_state_e final_state;
      longint unsigned final_addr;
      longint last;
      byte unsigned body[$];
      byte unsigned want[$];
      fixed_t w_start;
      fixed_t w_end;
      fixed_t lo;
      fixed_t hi;
      stg_time_t stamp;
      logic [3:0] epoch;
      bit is_late;
      bit flag_seen;
      bit flag_late;
      int count;

      count = raw.size() - 4;
      if (count < 1) begin
        fail($sformatf("frame of %0d bytes at word %0d", raw.size(), start_word));
        return;
      end
      body = raw[0:count-1];
      apply_steps(start_word, body);

      last = end_position(final_state, final_addr);
      if (stop_last >= 0 && (last < 0 || stop_last < last)) last = stop_last;
      if ((last >= 0 && next_position >= last) || !expect_at(next_position, x)) begin
        fail($sformatf("frame of %0d bytes at word %0d after the end of the replay (%0d sent, %0d flushed)",
                       raw.size(), start_word, sent, flushed));
        return;
      end
      if (start_word <= last_start_word) begin
        fail($sformatf("frame at word %0d not after word %0d", start_word, last_start_word));
      end
      last_start_word = start_word;

      // its word, with the step shift narrowed by what the frame shows
      w_start = word_start(start_word);
      w_end = word_limit(start_word);
      stamp = from_fixed(word_time(w_start));
      epoch = timeline.epoch_of(start_word);
      lo = x.sched + ns_fixed(shift_lo);
      hi = x.sched + ns_fixed(shift_hi);
      flag_seen = x.sig && x.sig_off + 1 < count;
      flag_late = flag_seen ? body[x.sig_off][7] : 0;
      if (lo >= w_end) begin
        fail($sformatf("loop %0d record %0d scheduled at %s left early at word %0d (%s)", x.loop, x.index,
                       time_str(lo), start_word, time_str(w_start)));
        is_late = 0;
      end else if (hi < w_start) begin
        is_late = 1;
      end else if (lo >= w_start) begin
        is_late = 0;
        if (hi >= w_end) shift_hi = longint'((w_end - x.sched - 1) >> 32);
      end else if (flag_seen ? flag_late : (hi < w_end)) begin
        is_late = flag_seen ? 1 : 0;
        if (is_late) shift_hi = longint'((w_start - x.sched - 1) >> 32);
        else shift_lo = longint'((w_start - x.sched + NS_ONE - 1) >> 32);
      end else begin
        is_late = 0;
        shift_lo = longint'((w_start - x.sched + NS_ONE - 1) >> 32);
        if (hi >= w_end) shift_hi = longint'((w_end - x.sched - 1) >> 32);
      end

      if (shift_lo > shift_hi) begin
        fail($sformatf("loop %0d record %0d at word %0d: no loop start shift fits the frames seen", x.loop, x.index,
                       start_word));
        shift_hi = shift_lo;
      end

      // a stop in the event word or later ends the restart at the records emitted before it
      if (stop_limit_on && x.sched + ns_fixed(shift_lo) >= stop_limit) begin
        fail($sformatf("loop %0d record %0d scheduled at %s left at word %0d, emitted after the stop at word %0d",
                       x.loop, x.index, time_str(x.sched + ns_fixed(shift_lo)), start_word, stop_reached));
      end

      // bytes, patch and fcs
      frame_bytes(x, stamp, is_late, epoch, want);
      if (want.size() != raw.size()) begin
        fail($sformatf("loop %0d record %0d: %0d bytes, expected %0d", x.loop, x.index, raw.size(), want.size()));
      end else begin
        foreach (want[i]) begin
          if (want[i] != raw[i]) begin
            fail($sformatf("loop %0d record %0d at word %0d: byte %0d is %02x, expected %02x%s", x.loop, x.index,
                           start_word, i, raw[i], want[i], (i >= count) ? " (fcs)" : ""));
            break;
          end
        end
      end

      sent++;
      sent_bytes += x.len;
      if (is_late) late++;
      if (x.ts) begin
        rp_ts_entry_t e;
        e.tag = x.tag;
        e.launch = stamp;
        e.late = is_late;
        ts_expected.push_back(e);
      end
      next_position++;
    endfunction

    // a popped timestamp entry of a replay frame against the next one expected
    function void check_ts(logic [31:0] t_id, logic [31:0] t_seq, stg_time_t launch);
      rp_ts_entry_t e;
      if (ts_expected.size() == 0) begin
        fail($sformatf("timestamp entry tag %08x with none expected", t_seq));
        return;
      end
      e = ts_expected.pop_front();
      if (t_id[11:0] != 0 || t_id[17:16] != 2'(port) || !t_id[30] || t_id[31] != e.late || t_seq != e.tag ||
          launch != e.launch) begin
        fail($sformatf("timestamp entry id %08x seq %08x at %0d.%09d, expected port %0d tag %08x late %0d at %0d.%09d",
                       t_id, t_seq, launch.sec, launch.ns, port, e.tag, e.late, e.launch.sec, e.launch.ns));
      end
    endfunction

    // Final registers and counters once the replay has ended. Records emitted and never sent are
    // flushed only by a step that no later frame showed.
    function void check_end(int state, longint loops_done, longint unsigned err_addr, longint frames, longint bytes,
                            longint late_frames, longint flushed_frames);
      rp_state_e want;
      longint unsigned want_addr;
      longint last;
      longint per_loop;
      longint emitted_lo;
      longint emitted_hi;
      longint done_lo;
      longint done_hi;
      bit step_after;
      step_after = step_words.size() != 0;
      foreach (step_words[i]) if (stop_meets_step(step_words[i])) stop_in_step = 1;
      last = end_position(want, want_addr);
      if (stop_last >= 0 && (last < 0 || stop_first < last) &&
          (last < 0 || stop_last < last || state == RP_STOPPED)) begin
        want = RP_STOPPED;
        want_addr = 0;
        emitted_lo = step_after ? next_position : stop_first;
        emitted_hi = (last >= 0 && last < stop_last) ? last : stop_last;

        // no frame after a step whose sequence the stop met: nothing emitted after its event was sent
        foreach (step_words[i]) begin
          if (stop_meets_step(step_words[i]) && stop_issued >= step_words[i] &&
              emitted_before_event(step_words[i]) < emitted_hi) begin
            emitted_hi = emitted_before_event(step_words[i]);
          end
        end
        if (stop_in_step) emitted_lo = next_position;
        if (emitted_hi < next_position) emitted_hi = next_position;
      end else begin
        emitted_lo = (last < 0) ? next_position : last;
        emitted_hi = emitted_lo;
      end
      if (next_position < emitted_lo && !step_after) begin
        fail($sformatf("%0d records sent or flushed, expected at least %0d", next_position, emitted_lo));
      end
      if (last < 0 && want != RP_STOPPED) fail("the replay sends until stopped and no stop was given");
      per_loop = (recs.size() == 0) ? 1 : recs.size();
      done_lo = (format_index >= 0) ? 0 : emitted_lo / per_loop;
      done_hi = (format_index >= 0) ? 0 : emitted_hi / per_loop;
      if (state != int'(want)) fail($sformatf("state %0d, expected %0d (%s)", state, int'(want), want.name()));
      if (want_addr != err_addr) fail($sformatf("error address %h, expected %h", err_addr, want_addr));
      if (loops_done < done_lo || loops_done > done_hi) begin
        fail($sformatf("%0d loops done, expected %0d to %0d", loops_done, done_lo, done_hi));
      end
      if (frames != sent) fail($sformatf("%0d replay frames counted, %0d sent", frames, sent));
      if (bytes != sent_bytes) fail($sformatf("%0d replay bytes counted, %0d sent", bytes, sent_bytes));
      if (late_frames != late) fail($sformatf("%0d late replay frames counted, %0d sent late", late_frames, late));
      if (!step_after && flushed_frames != flushed) begin
        fail($sformatf("%0d replay frames flushed, %0d expected", flushed_frames, flushed));
      end
      // Without a stop every record up to the end is sent or flushed, and a record discarded by the
      // step would have been sent after it, so the records no frame showed were all flushed.
      if (step_after && want != RP_STOPPED && flushed_frames != flushed + emitted_hi - next_position) begin
        fail($sformatf("%0d replay frames flushed, %0d expected", flushed_frames,
                       flushed + emitted_hi - next_position));
      end
      if (step_after && want == RP_STOPPED &&
          (flushed_frames < flushed || flushed_frames > flushed + emitted_hi - next_position)) begin
        fail($sformatf("%0d replay frames flushed, expected %0d to %0d", flushed_frames, flushed,
                       flushed + emitted_hi - next_position));
      end
      if (ts_expected.size() != 0) fail($sformatf("%0d timestamp entries not seen", ts_expected.size()));
    endfunction
  endclass

endpackage
