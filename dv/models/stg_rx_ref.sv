// testbench arithmetic mixes int, longint and packed fields on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_rx_ref_pkg;

  import stg_pkg::*;
  import stg_rx_pkg::*;

  // Usage. A testbench keeps one stg_rx_ref for the build and, per receive port, feeds every
  // word at the receive pins to ref.decoder[p].push_word() with the word number, the pin time and
  // epoch of that word and the latest step marks. Frames that end in the word are returned and
  // counted. Per-stream records reach the figures through apply_record(), which a testbench that
  // drives records directly calls itself. Word numbers are core cycles on one count, and clear()
  // and snapshot() take the cycle in which the write reaches the core. Reads are checked against
  // every outcome that the cut rule allows with row_allowed() and port_counter_allowed().

  // per-port counters, in register order from R_GOOD_FRAMES
  localparam int RX_COUNTERS = 9;
  localparam int RX_CNT_GOOD_FRAMES = 0;
  localparam int RX_CNT_GOOD_BYTES = 1;
  localparam int RX_CNT_FCS_ERRORS = 2;
  localparam int RX_CNT_RUNTS = 3;
  localparam int RX_CNT_OVERSIZE = 4;
  localparam int RX_CNT_CODE_ERRORS = 5;
  localparam int RX_CNT_PREAMBLE_ERRORS = 6;
  localparam int RX_CNT_NO_SIGNATURE = 7;
  localparam int RX_CNT_NO_LATENCY = 8;

  // per-stream figures, in register order from RS_FRAMES
  localparam int RX_FIGURES = 12;
  localparam int RX_FIG_FRAMES = 0;
  localparam int RX_FIG_BYTES = 1;
  localparam int RX_FIG_LATE = 2;
  localparam int RX_FIG_LOST = 3;
  localparam int RX_FIG_REORDERED = 4;
  localparam int RX_FIG_DUPLICATE = 5;
  localparam int RX_FIG_BEYOND = 6;
  localparam int RX_FIG_LAT_MIN = 7;
  localparam int RX_FIG_LAT_MAX = 8;
  localparam int RX_FIG_LAT_SUM = 9;
  localparam int RX_FIG_LAT_COUNT = 10;
  localparam int RX_FIG_JITTER = 11;

  localparam int RX_FIG_OFFSET[RX_FIGURES] = '{
      'h00, 'h08, 'h10, 'h18, 'h20, 'h28, 'h30, 'h38, 'h3C, 'h40, 'h48, 'h50
  };
  localparam bit RX_FIG_WIDE[RX_FIGURES] = '{1, 1, 1, 1, 1, 1, 1, 0, 0, 1, 1, 1};

  // frames on the wire never exceed this many bytes
  localparam int RX_FRAME_LIMIT = 16384;

  // cycles between a frame's end word and a write that it is surely before
  localparam int RX_CUT_BAND = 64;

  typedef longint unsigned stg_rx_ref_row_t[RX_FIGURES];
  typedef longint unsigned stg_rx_ref_counts_t[RX_COUNTERS];

  // figure index of a register offset in a stream's row, -1 when none
  function automatic int figure_at(int offset, output bit high);
    high = 0;
    for (int f = 0; f < RX_FIGURES; f++) begin
      if (offset == RX_FIG_OFFSET[f]) return f;
      if (RX_FIG_WIDE[f] && offset == RX_FIG_OFFSET[f] + 4) begin
        high = 1;
        return f;
      end
    end
    return -1;
  endfunction

  // port registers taken at a frame's start character
  typedef struct {
    bit              en;
    bit              sig_en[RX_CANDIDATES];
    int unsigned     sig_off[RX_CANDIDATES];
    int unsigned     max_len;
    longint unsigned lat_max;
  } stg_rx_settings_t;

  function automatic stg_rx_settings_t settings_reset();
    stg_rx_settings_t s;
    s.en = 0;
    foreach (s.sig_en[k]) begin
      s.sig_en[k]  = 0;
      s.sig_off[k] = 0;
    end
    s.max_len = 9216;
    s.lat_max = 999_999_999;
    return s;
  endfunction

  // b - a in ns, or -1 when out of range: seconds apart must be 0 to 5
  function automatic longint time_diff(stg_time_t later, stg_time_t earlier);
    longint seconds;
    longint value;
    if (later.sec < earlier.sec || later.sec - earlier.sec > 5) return -1;
    seconds = later.sec - earlier.sec;
    value = seconds * 1_000_000_000 + longint'(later.ns) - longint'(earlier.ns);
    return value < 0 ? -1 : value;
  endfunction

  function automatic bit in_latency(longint value, longint unsigned lat_max);
    return value >= 0 && longint'(value) <= longint'(lat_max);
  endfunction

  // frame bytes from destination address through fcs, with the fcs appended; the crc is the
  // testbench's own, not the design package's
  function automatic void append_fcs(ref byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = stg_dv_pkg::crc32_bytes(bytes, bytes.size());
    for (int i = 0; i < 4; i++) bytes.push_back(crc[8*i+:8]);
  endfunction

  // a signature as the egress writes it, placed at offset of bytes
  function automatic void put_signature(ref byte unsigned bytes[$], input int offset,
                                        input int stream, input logic [31:0] seq,
                                        input stg_time_t launch, input bit late,
                                        input logic [3:0] epoch);
    logic [159:0] sig;
    logic [15:0] flags;
    flags = 16'h0005 | (16'(epoch) << 4) | (late ? 16'h8000 : 16'h0000);
    sig = {flags, 16'(stream), seq, launch.sec, launch.ns,
           stg_dv_pkg::signature_compensation(launch, late, epoch)};
    for (int i = 0; i < 20; i++) begin
      if (offset + i < bytes.size()) bytes[offset+i] = sig[159-8*i-:8];
    end
  endfunction

  class stg_rx_frame;
    int               port;
    longint           start_word;
    int               start_lane;
    longint           end_word;
    byte unsigned     bytes[$];
    bit               preamble_bad;
    bit               in_preamble;
    bit               cut;
    bit               at_limit;
    logic [7:0]       end_char;
    stg_time_t        arrival;
    int               epoch;
    stg_step_mark_t   marks;
    stg_rx_settings_t settings;

    // outcome
    int               counter;
    bit               signature;
    int               candidate;
    bit               no_latency;
    bit               has_record;
    stg_rx_rec_t      rec;

    function int len();
      return bytes.size();
    endfunction

    function string describe();
      return $sformatf("port %0d start %0d lane %0d end %0d L %0d counter %0d sig %0d rec %0d",
                       port, start_word, start_lane, end_word, bytes.size(), counter, signature,
                       has_record);
    endfunction
  endclass

  // frame analysis of one port's receive characters
  class stg_rx_decoder;
    int               port;
    int               streams;
    stg_rx_settings_t settings;

    typedef enum {
      IDLE,
      PREAMBLE,
      BODY,
      SKIP
    } state_e;
    state_e      state;
    int          preamble_count;
    stg_rx_frame current;

    function new(int port, int streams);
      this.port = port;
      this.streams = streams;
      settings = settings_reset();
      reset();
    endfunction

    // a core reset returns to idle, dropping a frame in progress; the registers reset too
    function void reset();
      state = IDLE;
      current = null;
      settings = settings_reset();
    endfunction

    // one signature candidate against every check
    function bit candidate_passes(stg_rx_frame f, int offset, output stg_rx_rec_t rec,
                                  output bit latency_valid);
      logic [159:0] sig;
      logic [15:0] flags;
      logic [15:0] stream;
      stg_time_t launch;
      logic [3:0] e;
      logic [3:0] arrival_epoch;
      longint diff;
      rec = '0;
      latency_valid = 0;
      if (offset + 20 > f.len() - 4) return 0;
      for (int i = 0; i < 20; i++) sig[159-8*i-:8] = f.bytes[offset+i];
      flags = sig[159:144];
      stream = sig[143:128];
      launch.sec = sig[95:48];
      launch.ns = sig[47:16];
      if (flags[3:0] != 4'h5 || flags[12:8] != 0) return 0;
      if (stream >= streams) return 0;
      if (launch.ns >= NS_PER_SEC) return 0;
      e = flags[7:4];
      if (sig[15:0] != stg_dv_pkg::signature_compensation(launch, flags[15], e)) return 0;
      arrival_epoch = 4'(f.epoch);
      if (e == arrival_epoch) begin
        diff = time_diff(f.arrival, launch);
        if (!in_latency(diff, f.settings.lat_max)) return 0;
        latency_valid = 1;
      end else if (e == 4'(arrival_epoch - 1)) begin
        if (!in_latency(time_diff(f.marks.old_time, launch), f.settings.lat_max)) return 0;
        if (!in_latency(time_diff(f.arrival, f.marks.new_time), f.settings.lat_max)) return 0;
        diff = 0;
      end else begin
        return 0;
      end
      rec.stream = STREAM_W'(stream);
      rec.seq = sig[127:96];
      rec.len = RX_LEN_W'(f.len());
      rec.late = flags[15];
      rec.lat_valid = latency_valid;
      rec.latency = latency_valid ? 32'(diff) : '0;
      return 1;
    endfunction

    // the first counter that applies, then the signature of a good frame
    function void classify(stg_rx_frame f);
      logic [31:0] crc;
      int length;
      length = f.len();
      f.signature = 0;
      f.has_record = 0;
      f.no_latency = 0;
      f.candidate = -1;
      if (f.preamble_bad || f.in_preamble) f.counter = RX_CNT_PREAMBLE_ERRORS;
      else if (f.cut && f.end_char != GMII_TERM) f.counter = RX_CNT_CODE_ERRORS;
      else if (f.at_limit || length > f.settings.max_len) f.counter = RX_CNT_OVERSIZE;
      else if (length < 64) f.counter = RX_CNT_RUNTS;
      else begin
        crc = stg_dv_pkg::crc32_bytes(f.bytes, length - 4);
        if ({f.bytes[length-1], f.bytes[length-2], f.bytes[length-3], f.bytes[length-4]} != crc)
          f.counter = RX_CNT_FCS_ERRORS;
        else f.counter = RX_CNT_GOOD_FRAMES;
      end
      if (f.counter != RX_CNT_GOOD_FRAMES) return;

      for (int k = 0; k < RX_CANDIDATES; k++) begin
        stg_rx_rec_t rec;
        bit latency_valid;
        if (f.settings.sig_en[k] && candidate_passes(f, f.settings.sig_off[k], rec, latency_valid))
        begin
          f.signature = 1;
          f.candidate = k;
          f.has_record = 1;
          f.rec = rec;
          f.no_latency = !latency_valid;
          break;
        end
      end
    endfunction

    function stg_rx_frame finish(longint word, bit cut, logic [7:0] end_char, bit at_limit);
      stg_rx_frame f;
      f = current;
      current = null;
      f.end_word = word;
      f.cut = cut;
      f.end_char = end_char;
      f.at_limit = at_limit;
      f.in_preamble = state == PREAMBLE;
      classify(f);
      return f;
    endfunction

    // an idle decoder has nothing to do in a word without a start character in lane 0 or 4
    function bit takes_word(logic [63:0] data, logic [7:0] ctrl);
      return state != IDLE || (settings.en && ((ctrl[0] && data[7:0] == GMII_START)
                                               || (ctrl[4] && data[39:32] == GMII_START)));
    endfunction

    // one word at the receive pins; returns the frames that ended in it
    function void push_word(longint word, logic [63:0] data, logic [7:0] ctrl,
                            stg_time_t word_time, int epoch, stg_step_mark_t marks,
                            ref stg_rx_frame ended[$]);
      bit ended_here;
      bit terminate_low;

      if (!takes_word(data, ctrl)) return;
      ended_here = 0;
      terminate_low = 0;
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] char_value;
        bit control;
        char_value = data[8*lane+:8];
        control = ctrl[lane];
        case (state)
          IDLE: begin
            if (control && char_value == GMII_START && (lane == 0 || lane == 4)
                && (!ended_here || (lane == 4 && terminate_low)) && settings.en) begin
              current = new();
              current.port = port;
              current.start_word = word;
              current.start_lane = lane;
              current.arrival = word_time;
              current.epoch = epoch;
              current.marks = marks;
              current.settings = settings;
              preamble_count = 0;
              state = PREAMBLE;
            end
          end
          PREAMBLE: begin
            if (control) begin
              ended.push_back(finish(word, 1, char_value, 0));
              ended_here = 1;
              terminate_low = char_value == GMII_TERM && lane < 4;
              state = IDLE;
            end else begin
              if (char_value != (preamble_count < 6 ? GMII_PREAMBLE : GMII_SFD))
                current.preamble_bad = 1;
              preamble_count++;
              if (preamble_count == 7) state = BODY;
            end
          end
          BODY: begin
            if (control) begin
              ended.push_back(finish(word, 1, char_value, 0));
              ended_here = 1;
              terminate_low = char_value == GMII_TERM && lane < 4;
              state = IDLE;
            end else begin
              current.bytes.push_back(char_value);
              if (current.bytes.size() == RX_FRAME_LIMIT) begin
                ended.push_back(finish(word, 0, 8'h00, 1));
                ended_here = 1;
                terminate_low = 0;
                state = SKIP;
              end
            end
          end
          SKIP: begin
            // the control character that would have ended the frame starts nothing
            if (control) state = IDLE;
          end
        endcase
      end
    endfunction
  endclass

  // one stream's figures and hidden state
  class stg_rx_figures;
    longint unsigned frames, bytes, late, lost, reordered, duplicate, beyond;
    logic [31:0]     lat_min, lat_max;
    longint unsigned lat_sum, lat_count;
    logic [35:0]     jitter;

    bit              seen;
    logic [31:0]     next;
    logic [63:0]     window;
    int              count;
    logic [31:0]     previous_latency;

    function new();
      clear();
    endfunction

    function void clear();
      frames = 0;
      bytes = 0;
      late = 0;
      lost = 0;
      reordered = 0;
      duplicate = 0;
      beyond = 0;
      lat_min = 0;
      lat_max = 0;
      lat_sum = 0;
      lat_count = 0;
      jitter = 0;
      seen = 0;
      next = 0;
      window = 0;
      count = 0;
      previous_latency = 0;
    endfunction

    function stg_rx_figures copy();
      stg_rx_figures c;
      c = new();
      c.frames = frames;
      c.bytes = bytes;
      c.late = late;
      c.lost = lost;
      c.reordered = reordered;
      c.duplicate = duplicate;
      c.beyond = beyond;
      c.lat_min = lat_min;
      c.lat_max = lat_max;
      c.lat_sum = lat_sum;
      c.lat_count = lat_count;
      c.jitter = jitter;
      c.seen = seen;
      c.next = next;
      c.window = window;
      c.count = count;
      c.previous_latency = previous_latency;
      return c;
    endfunction

    function void apply(stg_rx_rec_t rec);
      logic [31:0] s;
      int d;
      s = rec.seq;
      frames++;
      bytes += rec.len;
      if (rec.late) late++;

      // sequence
      if (!seen) begin
        seen = 1;
        next = s + 1;
        window = 64'd1;
        count = 1;
      end else begin
        d = int'(s - next);
        if (d >= 0) begin
          lost += longint'(d);
          window = (longint'(d) + 1 >= 64) ? 64'd1 : ((window << (d + 1)) | 64'd1);
          count = (longint'(count) + longint'(d) + 1 > 64) ? 64 : count + d + 1;
          next = s + 1;
        end else begin
          int i;
          i = -(d + 1);
          if (i < count) begin
            if (window[i]) duplicate++;
            else begin
              window[i] = 1'b1;
              reordered++;
              lost--;
            end
          end else begin
            beyond++;
          end
        end
      end

      // latency and jitter
      if (rec.lat_valid) begin
        if (lat_count == 0) begin
          lat_min = rec.latency;
          lat_max = rec.latency;
        end else begin
          longint difference;
          longint unsigned magnitude;
          longint unsigned value;
          if (rec.latency < lat_min) lat_min = rec.latency;
          if (rec.latency > lat_max) lat_max = rec.latency;
          difference = longint'(rec.latency) - longint'(previous_latency);
          magnitude = difference < 0 ? -difference : difference;
          value = longint'(jitter) + magnitude - longint'(jitter >> 4);
          jitter = 36'(value);
        end
        lat_sum += rec.latency;
        lat_count++;
        previous_latency = rec.latency;
      end
    endfunction

    function void row(output stg_rx_ref_row_t value);
      value = '{frames, bytes, late, lost, reordered, duplicate, beyond, longint'(lat_min),
                longint'(lat_max), lat_sum, lat_count, longint'(jitter)};
    endfunction
  endclass

  function automatic string row_text(stg_rx_ref_row_t value);
    string text;
    text = "";
    foreach (value[f]) text = {text, $sformatf(" %0d", value[f])};
    return text;
  endfunction

  typedef struct {
    longint      end_word;
    int          port;
    stg_rx_rec_t rec;
  } stg_rx_entry_t;

  typedef struct {
    longint         end_word;
    int             port;
    stg_rx_ref_counts_t delta;
  } stg_rx_count_entry_t;

  // every port and stream of a build, with the cut rule of snapshot and clear
  class stg_rx_ref;
    int            ports;
    int            streams;
    stg_rx_decoder decoder[];

    // records by stream and frame outcomes by port, since the last core reset
    stg_rx_entry_t       history[int][$];
    stg_rx_count_entry_t outcomes[][$];

    // latest clear and snapshot, as the cycle in which the write reached the core
    bit            cleared;
    longint        clear_word;
    bit            snapped;
    longint        snapshot_word;
    bit            snapshot_after_clear;
    longint        reset_word;

    // figures from a clear cut, advanced as far as the records have been checked
    stg_rx_figures cache[int][int];
    int            cache_index[int][int];

    int            violations;

    function new(int ports, int streams);
      this.ports = ports;
      this.streams = streams;
      decoder = new[ports];
      outcomes = new[ports];
      foreach (decoder[p]) decoder[p] = new(p, streams);
      reset(0);
    endfunction

    // a core reset: everything before it is gone
    function void reset(longint word);
      history.delete();
      foreach (outcomes[p]) outcomes[p].delete();
      foreach (decoder[p]) decoder[p].reset();
      cache.delete();
      cache_index.delete();
      cleared = 0;
      snapped = 0;
      snapshot_after_clear = 0;
      reset_word = word;
      violations = 0;
    endfunction

    // words at the pins of one port, with the frames counted and their records applied
    function void push_word(int port, longint word, logic [63:0] data, logic [7:0] ctrl,
                            stg_time_t word_time, int epoch, stg_step_mark_t marks,
                            ref stg_rx_frame ended[$]);
      int first;

      // frames go straight into the caller's queue to avoid making a queue for every word
      first = ended.size();
      decoder[port].push_word(word, data, ctrl, word_time, epoch, marks, ended);
      for (int i = first; i < ended.size(); i++) begin
        count_frame(ended[i]);
        if (ended[i].has_record) apply_record(port, ended[i].end_word, ended[i].rec);
      end
    endfunction

    function void count_frame(stg_rx_frame f);
      stg_rx_count_entry_t entry;
      entry.end_word = f.end_word;
      entry.port = f.port;
      foreach (entry.delta[c]) entry.delta[c] = 0;
      entry.delta[f.counter] = 1;
      if (f.counter == RX_CNT_GOOD_FRAMES) begin
        entry.delta[RX_CNT_GOOD_BYTES] = f.len();
        if (!f.signature) entry.delta[RX_CNT_NO_SIGNATURE] = 1;
        if (f.no_latency) entry.delta[RX_CNT_NO_LATENCY] = 1;
      end
      outcomes[f.port].push_back(entry);
    endfunction

    // records are kept in the order in which they apply: end word, then port
    function void apply_record(int port, longint end_word, stg_rx_rec_t rec);
      stg_rx_entry_t entry;
      int stream;
      int position;
      stream = int'(rec.stream);
      entry.end_word = end_word;
      entry.port = port;
      entry.rec = rec;
      if (!history.exists(stream)) history[stream] = {};
      position = history[stream].size();
      while (position > 0 && (history[stream][position-1].end_word > end_word
             || (history[stream][position-1].end_word == end_word
                 && history[stream][position-1].port > port))) begin
        position--;
      end
      history[stream].insert(position, entry);
      if (position < history[stream].size() - 1 && cache.exists(stream)) begin
        cache.delete(stream);
        cache_index.delete(stream);
      end
    endfunction

    // records of a stream whose frames ended at or before word
    function int records_to(int stream, longint word);
      int n;
      n = 0;
      if (!history.exists(stream)) return 0;
      for (int i = 0; i < history[stream].size(); i++) if (history[stream][i].end_word <= word) n = i + 1;
      return n;
    endfunction

    function void clear(longint word);
      if (cleared && word - clear_word <= RX_CUT_BAND)
        $error("rx reference: clears %0d cycles apart are not modelled", word - clear_word);
      cleared = 1;
      clear_word = word;
      snapshot_after_clear = 0;
      cache.delete();
      cache_index.delete();
    endfunction

    function void snapshot(longint word);
      snapped = 1;
      snapshot_word = word;
      snapshot_after_clear = cleared;
    endfunction

    // record counts between which a cut at word may fall
    function void cut_range(int stream, longint word, output int low, output int high);
      low = records_to(stream, word - RX_CUT_BAND);
      high = records_to(stream, word);
    endfunction

    // figures of records first + 1 to last, reusing the figures already advanced from first
    function stg_rx_figures figures_between(int stream, int first, int last);
      stg_rx_figures f;
      int index;
      if (cache.exists(stream) && cache[stream].exists(first) && cache_index[stream][first] <= last)
      begin
        f = cache[stream][first].copy();
        index = cache_index[stream][first];
      end else begin
        f = new();
        index = first;
      end
      while (index < last) begin
        f.apply(history[stream][index].rec);
        index++;
      end
      cache[stream][first] = f.copy();
      cache_index[stream][first] = index;
      return f;
    endfunction

    // the row that a read of stream shows now must equal the figures after some allowed cut
    function bit row_allowed(int stream, stg_rx_ref_row_t value, output string why);
      int clear_low, clear_high, snap_low, snap_high;
      stg_rx_ref_row_t zero;
      foreach (zero[f]) zero[f] = 0;
      why = "";

      // no snapshot since the last clear or reset reads zeros
      if (!snapped || (cleared && !snapshot_after_clear)) begin
        if (value == zero) return 1;
        why = $sformatf("stream %0d read%s, expected zeros", stream, row_text(value));
        return 0;
      end
      if (cleared) cut_range(stream, clear_word, clear_low, clear_high);
      else begin
        clear_low = 0;
        clear_high = 0;
      end
      cut_range(stream, snapshot_word, snap_low, snap_high);
      for (int first = clear_low; first <= clear_high; first++) begin
        for (int last = (snap_low > first ? snap_low : first); last <= snap_high; last++) begin
          stg_rx_ref_row_t expected;
          stg_rx_figures f;
          f = figures_between(stream, first, last);
          f.row(expected);
          if (expected == value) return 1;
          if (why == "")
            why = $sformatf("stream %0d read%s, expected%s", stream, row_text(value),
                            row_text(expected));
        end
      end
      if (snap_high > snap_low || clear_high > clear_low)
        why = $sformatf("%s (or %0d other cuts)", why,
                        (clear_high - clear_low + 1) * (snap_high - snap_low + 1) - 1);
      return 0;
    endfunction

    // the single row when no record lies in a cut band, for tests that keep clear of it
    function void expected_row(int stream, output stg_rx_ref_row_t value);
      int first, last, high;
      stg_rx_figures f;
      if (!snapped || (cleared && !snapshot_after_clear)) begin
        foreach (value[i]) value[i] = 0;
        return;
      end
      if (cleared) cut_range(stream, clear_word, first, high);
      else first = 0;
      cut_range(stream, snapshot_word, last, high);
      f = figures_between(stream, first, last);
      f.row(value);
    endfunction

    // a live per-port counter read at word: frames ending 64 or more cycles before are counted
    function bit port_counter_allowed(int port, int counter, longint word,
                                      longint unsigned value, output string why);
      int clear_low, clear_high, read_low, read_high;
      longint unsigned sums[$];
      longint unsigned total;
      clear_low = 0;
      clear_high = 0;
      read_low = 0;
      read_high = 0;
      for (int i = 0; i < outcomes[port].size(); i++) begin
        if (cleared && outcomes[port][i].end_word <= clear_word - RX_CUT_BAND) clear_low = i + 1;
        if (cleared && outcomes[port][i].end_word <= clear_word) clear_high = i + 1;
        if (outcomes[port][i].end_word <= word - RX_CUT_BAND) read_low = i + 1;
        if (outcomes[port][i].end_word <= word) read_high = i + 1;
      end
      total = 0;
      sums.push_back(0);
      for (int i = 0; i < outcomes[port].size(); i++) begin
        total += outcomes[port][i].delta[counter];
        sums.push_back(total);
      end
      for (int first = clear_low; first <= clear_high; first++) begin
        for (int last = (read_low > first ? read_low : first); last <= read_high; last++) begin
          if (sums[last] - sums[first] == value) return 1;
        end
      end
      why = $sformatf("port %0d counter %0d read %0d, expected %0d to %0d", port, counter, value,
                      sums[read_low] - sums[clear_high], sums[read_high] - sums[clear_low]);
      return 0;
    endfunction
  endclass

endpackage
