// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_dv_pkg;

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  // time in units of 2^-32 ns, counted from zero seconds
  typedef logic [127:0] fixed_t;

  localparam fixed_t NS_ONE = 128'd1 << 32;
  localparam fixed_t NS_SEC = 128'd1_000_000_000 << 32;

  function automatic fixed_t to_fixed(stg_time_t t, logic [31:0] frac = '0);
    return ((fixed_t'(t.sec) * 128'd1_000_000_000 + fixed_t'(t.ns)) << 32) | fixed_t'(frac);
  endfunction

  function automatic stg_time_t from_fixed(fixed_t f);
    stg_time_t t;
    fixed_t whole;
    whole = f >> 32;
    t.sec = SEC_W'(whole / 128'd1_000_000_000);
    t.ns  = NS_W'(whole % 128'd1_000_000_000);
    return t;
  endfunction

  function automatic fixed_t ns_fixed(longint unsigned ns);
    return fixed_t'(ns) << 32;
  endfunction

  function automatic string time_str(fixed_t f);
    stg_time_t t;
    t = from_fixed(f);
    return $sformatf("%0d.%09d", t.sec, t.ns);
  endfunction

  // time as a count of nanoseconds, seconds x 10^9 + ns
  localparam int unsigned NS_COUNT_W = 80;
  typedef logic [NS_COUNT_W-1:0] ns_count_t;

  localparam ns_count_t NS_COUNT_SEC = 80'd1_000_000_000;

  function automatic ns_count_t ns_count(stg_time_t t);
    return ns_count_t'(t.sec) * NS_COUNT_SEC + ns_count_t'(t.ns);
  endfunction

  function automatic stg_time_t from_ns_count(ns_count_t count);
    stg_time_t t;
    if ((count / NS_COUNT_SEC) >> SEC_W != 0) begin
      $fatal(1, "time of %0d ns is past the seconds field", count);
    end
    t.sec = SEC_W'(count / NS_COUNT_SEC);
    t.ns  = NS_W'(count % NS_COUNT_SEC);
    return t;
  endfunction

  function automatic stg_time_t time_plus(stg_time_t t, longint unsigned ns);
    return from_ns_count(ns_count(t) + ns_count_t'(ns));
  endfunction

  function automatic stg_time_t time_minus(stg_time_t t, longint unsigned ns);
    if (ns_count(t) < ns_count_t'(ns)) begin
      $fatal(1, "time %0d.%09d minus %0d ns is negative", t.sec, t.ns, ns);
    end
    return from_ns_count(ns_count(t) - ns_count_t'(ns));
  endfunction

  // Seconds decide first and nanoseconds only on equal seconds, because start and stop times are
  // not checked for nanoseconds of 10^9 or more and order as {seconds, nanoseconds}.
  function automatic bit time_before(stg_time_t a, stg_time_t b);
    if (a.sec != b.sec) return a.sec < b.sec;
    return a.ns < b.ns;
  endfunction

  function automatic bit time_at_or_after(stg_time_t a, stg_time_t b);
    return !time_before(a, b);
  endfunction

  // 16-bit one's complement addition, carry wrapped around
  function automatic logic [15:0] ones_add(logic [15:0] a, logic [15:0] b);
    logic [16:0] sum;
    sum = 17'(a) + 17'(b);
    return sum[15:0] + 16'(sum[16]);
  endfunction

  // signature compensation word over the five launch time words, the late flag and the epoch
  function automatic logic [15:0] signature_compensation(stg_time_t launch, bit late,
                                                         logic [3:0] epoch);
    logic [79:0] stamp;
    logic [15:0] sum;
    stamp = {launch.sec, launch.ns};
    sum   = '0;
    for (int i = 0; i < 5; i++) sum = ones_add(sum, stamp[79-16*i-:16]);
    sum = ones_add(sum, late ? 16'h8000 : 16'h0000);
    sum = ones_add(sum, {8'h00, epoch, 4'h0});
    return ~sum;
  endfunction

  // increment for a frequency offset in ppb, per the clock's own fixed-point rule
  function automatic fixed_t increment_for_ppb(int ppb);
    longint nominal;
    longint delta;
    nominal = (longint'(INC_NS_NOMINAL) << 32) | longint'(INC_FRAC_NOMINAL);
    delta = (longint'(ppb) * longint'(ADJ_GAIN)) >>> 32;
    return fixed_t'(nominal + delta);
  endfunction

  // reflected crc-32, polynomial 0x04c11db7, a byte a step from a table worked out bitwise
  typedef logic [31:0] crc32_table_t[256];

  function automatic crc32_table_t crc32_table_fill();
    logic [31:0] crc;
    for (int value = 0; value < 256; value++) begin
      crc = 32'(value);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      crc32_table_fill[value] = crc;
    end
  endfunction

  localparam crc32_table_t CRC32_TABLE = crc32_table_fill();

  function automatic logic [31:0] crc32_bytes(const ref byte unsigned data[$], input int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) crc = (crc >> 8) ^ CRC32_TABLE[crc[7:0] ^ data[i]];
    return ~crc;
  endfunction

  // one's complement sum of big-endian 16-bit words, folded
  function automatic logic [31:0] csum_add(logic [31:0] sum, const ref byte unsigned data[$],
                                           input int first, input int last);
    for (int i = first; i <= last; i += 2) begin
      sum += {(i < data.size()) ? data[i] : 8'h00, (i + 1 <= last && i + 1 < data.size()) ? data[i+1] : 8'h00};
      sum = (sum & 32'hFFFF) + (sum >> 16);
    end
    return sum;
  endfunction

  function automatic logic [15:0] csum_fold(logic [31:0] sum);
    while (sum >> 16 != 0) sum = (sum & 32'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  function automatic logic [31:0] xorshift32(logic [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  function automatic logic [31:0] draw_range(logic [31:0] x, logic [31:0] min, logic [31:0] max);
    logic [63:0] span;
    span = 64'(max) - 64'(min) + 64'd1;
    return min + 32'((64'(x) * span) >> 32);
  endfunction

  function automatic int prbs_order(stg_pay_mode_e mode);
    case (mode)
      PAY_PRBS7: return 7;
      PAY_PRBS15: return 15;
      PAY_PRBS23: return 23;
      PAY_PRBS31: return 31;
      default: return 0;
    endcase
  endfunction

  function automatic int prbs_tap(int order);
    case (order)
      7: return 6;
      15: return 14;
      23: return 18;
      default: return 28;
    endcase
  endfunction

  // bytes at or past the end of the frame are not sent
  function automatic void put_be(ref byte unsigned data[$], input int offset, input logic [63:0] value,
                                 input int width);
    for (int i = 0; i < width; i++) begin
      if (offset + i < data.size()) data[offset+i] = 8'(value >> (8 * (width - 1 - i)));
    end
  endfunction

  function automatic logic [63:0] get_be(const ref byte unsigned data[$], input int offset, input int width);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < width; i++) value = (value << 8) | ((offset + i < data.size()) ? 64'(data[offset+i]) : 64'h0);
    return value;
  endfunction

  typedef class stg_stream_state;

  // one frame as built, before the egress patch
  class stg_frame;
    int            port;
    int            stream;
    bit            be;
    bit            ts_flag;
    logic [31:0]   seq;
    fixed_t        sched;
    int            len;
    int            sig_off;
    bit            bad_fcs;
    byte unsigned  data[$];

    // sequence row the frame started from, and the stream state after it
    logic [31:0]     seq_before;
    logic [15:0]     inj_phase_before;
    logic [15:0]     inj_done_before;
    fixed_t          chosen;
    string           copy_key;
    bit              before_step;
    stg_stream_state after;
    stg_stream_state start_state;
    bit              numbered_before_rewind;
    int              version;
    bit              old_copy;

    // ports of the builds of the stream that background flushes took just before this one, and for
    // a time-triggered frame the first calendar entry walked to reach it, dropped or not
    int              lost_ports[$];
    fixed_t          entry_sched;

    // captured frames: the word they started in, and whether their fcs came inverted
    longint          start_word;
    bit              fcs_inverted;

    function string describe();
      return $sformatf("port %0d stream %0d seq %0d len %0d sched %s", port, stream, seq, len,
                       time_str(sched));
    endfunction
  endclass

  // one frame as seen on a 25gmii port, fcs included
  class stg_rx_record;
    byte unsigned data[$];
    longint       start_word;
    longint       term_byte;
  endclass

  // words of a 25gmii port held by word number, for the testbench's own transmitter
  class stg_loop_wire;
    logic [63:0] word_d[longint];
    logic [7:0]  word_c[longint];

    function void clear();
      word_d.delete();
      word_c.delete();
    endfunction

    function void emit_frame(longint start, const ref byte unsigned data[$]);
      logic [63:0] d;
      logic [7:0] c;
      longint w;
      int lane;
      word_d[start] = 64'hD555_5555_5555_55FB;
      word_c[start] = 8'h01;
      w = start + 1;
      lane = 0;
      d = {8{GMII_IDLE}};
      c = 8'hFF;
      foreach (data[i]) begin
        d[8*lane+:8] = data[i];
        c[lane] = 0;
        lane++;
        if (lane == 8) begin
          word_d[w] = d;
          word_c[w] = c;
          w++;
          lane = 0;
          d = {8{GMII_IDLE}};
          c = 8'hFF;
        end
      end
      d[8*lane+:8] = GMII_TERM;
      c[lane] = 1;
      word_d[w] = d;
      word_c[w] = c;
    endfunction

    function void word_at(longint w, output logic [63:0] d, output logic [7:0] c);
      if (word_d.size() != 0 && word_d.exists(w)) begin
        d = word_d[w];
        c = word_c[w];
      end else begin
        d = {8{GMII_IDLE}};
        c = 8'hFF;
      end
    endfunction
  endclass

  class stg_desc;
    logic [31:0] word[16];

    function stg_desc copy();
      copy = new();
      copy.word = word;
    endfunction

    function bit enabled();
      return word[D_CTRL>>2][D_CTRL_EN];
    endfunction
    function bit be();
      return word[D_CTRL>>2][D_CTRL_BE];
    endfunction
    function int port();
      return int'(word[D_CTRL>>2][D_CTRL_PORT_LSB+:PORT_W]);
    endfunction
    function bit ts_flag();
      return word[D_CTRL>>2][D_CTRL_TS];
    endfunction
    function int tmpl();
      return int'(word[D_CTRL>>2][D_CTRL_TMPL_LSB+:TMPL_W]);
    endfunction
    function stg_len_mode_e len_mode();
      return stg_len_mode_e'(word[D_LEN_MODE>>2][1:0]);
    endfunction
    function int len_min();
      return int'(word[D_LEN_MIN>>2]);
    endfunction
    function int len_max();
      return int'(word[D_LEN_MAX>>2]);
    endfunction
    function stg_pay_mode_e pay_mode();
      return stg_pay_mode_e'(word[D_PAY_MODE>>2][2:0]);
    endfunction
    function logic [31:0] pay_word();
      return word[D_PAY_WORD>>2];
    endfunction
    function fixed_t start();
      return to_fixed({word[D_START_SEC_HI>>2][15:0], word[D_START_SEC_LO>>2], word[D_START_NS>>2]});
    endfunction
    function bit has_stop();
      return {word[D_STOP_SEC_HI>>2][15:0], word[D_STOP_SEC_LO>>2], word[D_STOP_NS>>2]} != '0;
    endfunction
    function fixed_t stop();
      return to_fixed({word[D_STOP_SEC_HI>>2][15:0], word[D_STOP_SEC_LO>>2], word[D_STOP_NS>>2]});
    endfunction
    function stg_inj_e inj_kind();
      return stg_inj_e'(word[D_INJ_CTRL>>2][2:0]);
    endfunction
    function int inj_n();
      return int'(word[D_INJ_N>>2][15:0]);
    endfunction
    function int inj_count();
      return int'(word[D_INJ_COUNT>>2][15:0]);
    endfunction
  endclass

  class stg_tmpl;
    logic [31:0] bytes_word[32];
    logic [31:0] layout[16];
    logic [31:0] moddef[32];
    logic [31:0] list[128];

    function stg_tmpl copy();
      copy = new();
      copy.bytes_word = bytes_word;
      copy.layout = layout;
      copy.moddef = moddef;
      copy.list = list;
    endfunction

    function int hdr_len();
      return int'(layout[L_LAYOUT>>2][7:0]);
    endfunction
    function int ipv4_off();
      return int'(layout[L_LAYOUT>>2][15:8]);
    endfunction
    function int udp_off();
      return int'(layout[L_LAYOUT>>2][23:16]);
    endfunction
    function int sig_off();
      return int'(layout[L_LAYOUT>>2][31:24]);
    endfunction
    function bit flag(int bit_index);
      return layout[L_FLAGS>>2][bit_index];
    endfunction
    function logic [7:0] header_byte(int i);
      return bytes_word[i/4][8*(i%4)+:8];
    endfunction
  endclass

  class stg_cal;
    fixed_t      base = '0;
    longint      cycle_ns = 0;
    int          count = 0;
    logic [31:0] offset[int];
    int          stream[int];

    function stg_cal copy();
      copy = new();
      copy.base = base;
      copy.cycle_ns = cycle_ns;
      copy.count = count;
      copy.offset = offset;
      copy.stream = stream;
    endfunction
  endclass

  typedef struct {
    fixed_t  change;
    stg_desc desc;
    int      version;
  } desc_version_t;

  typedef struct {
    fixed_t  change;
    stg_tmpl tmpl;
  } tmpl_version_t;

  typedef struct {
    fixed_t swap;
    stg_cal cal;
  } cal_version_t;

  // per-stream dynamic state
  class stg_stream_state;
    bit          valid;
    int          version;
    logic [31:0] seq;
    logic [15:0] inj_phase;
    logic [15:0] inj_done;
    int          len_next;
    logic [31:0] len_x;
    logic [31:0] prbs;
    int          prbs_saved_order;
    logic [31:0] mod_value[MODS];

    // copy whose next frame restarts the injection counters after a step flushed its first frame
    int          inj_restart;

    function stg_stream_state copy();
      copy = new();
      copy.valid = valid;
      copy.version = version;
      copy.seq = seq;
      copy.inj_phase = inj_phase;
      copy.inj_done = inj_done;
      copy.len_next = len_next;
      copy.len_x = len_x;
      copy.prbs = prbs;
      copy.prbs_saved_order = prbs_saved_order;
      copy.mod_value = mod_value;
      copy.inj_restart = inj_restart;
    endfunction
  endclass

  // first boundary base + k * cycle (k >= 0) at or after a time
  function automatic fixed_t first_boundary(fixed_t base, longint cycle_ns, fixed_t at);
    fixed_t cycle;
    cycle = ns_fixed(cycle_ns);
    if (base >= at) return base;
    return at + (cycle - ((at - base) % cycle)) % cycle;
  endfunction

  // swap instant: first boundary of the new calendar at or after the change time
  function automatic fixed_t swap_instant(fixed_t base, longint cycle_ns, fixed_t change);
    return first_boundary(base, cycle_ns, change);
  endfunction

  // calendar engine of one port
  class stg_cal_engine;
    stg_cal       current;
    fixed_t       cycle_start;
    int           index;
    cal_version_t pending[$];
    cal_version_t history[$];
    int           skipped;

    function void reset();
      cal_version_t idle;
      current = null;
      index = 0;
      pending.delete();
      history.delete();
      idle.swap = '0;
      idle.cal = null;
      history.push_back(idle);
      skipped = 0;
    endfunction

    function stg_cal_engine copy();
      copy = new();
      copy.current = current;
      copy.cycle_start = cycle_start;
      copy.index = index;
      copy.pending = pending;
      copy.history = history;
      copy.skipped = skipped;
    endfunction

    // entries still to emit below a time, dropped ones included
    function int entries_before(fixed_t limit);
      stg_cal_engine probe;
      int stream;
      fixed_t sched;
      probe = copy();
      entries_before = 0;
      while (probe.next(stream, sched) && sched < limit) entries_before++;
    endfunction

    function void commit(cal_version_t v);
      pending.push_back(v);
      history.push_back(v);
    endfunction

    function void switch_to_pending();
      current = pending[0].cal;
      cycle_start = pending[0].swap;
      index = 0;
      void'(pending.pop_front());
    endfunction

    // restart after a time step at the first boundary at or after a point of the calendar in force
    // there, with commits whose swap instant was passed before the step kept done
    function void restart(fixed_t at, fixed_t done_before);
      int chosen;
      chosen = 0;
      for (int i = 1; i < history.size(); i++) begin
        if (history[i].swap < done_before || history[i].swap <= at) chosen = i;
      end
      current = history[chosen].cal;
      pending.delete();
      for (int i = chosen + 1; i < history.size(); i++) pending.push_back(history[i]);
      index = 0;
      if (current != null && current.count != 0) cycle_start = first_boundary(current.base, current.cycle_ns, at);
    endfunction

    // next (stream, scheduled time) or 0 when idle
    function bit next(output int stream, output fixed_t sched);
      forever begin
        if (current == null || current.count == 0) begin
          if (pending.size() == 0) return 0;
          switch_to_pending();
          continue;
        end
        if (index >= current.count) begin
          cycle_start += ns_fixed(current.cycle_ns);
          index = 0;
          if (pending.size() != 0 && cycle_start >= pending[0].swap) switch_to_pending();
          continue;
        end
        if (longint'(current.offset[index]) >= current.cycle_ns) begin
          if (pending.size() == 0 || cycle_start + ns_fixed(current.cycle_ns) < pending[0].swap) skipped++;
          index++;
          continue;
        end
        sched = cycle_start + ns_fixed(current.offset[index]);
        if (pending.size() != 0 && sched >= pending[0].swap) begin
          switch_to_pending();
          continue;
        end
        stream = current.stream[index];
        index++;
        return 1;
      end
    endfunction
  endclass

  // word time: the exact time rounded up to a whole nanosecond
  function automatic fixed_t word_time(fixed_t exact);
    return ((exact + NS_ONE - 1) >> 32) << 32;
  endfunction

  // piecewise time line of the words at the pins, indexed by clk_core sample
  class stg_timeline;
    longint     seg_word[$];
    fixed_t     seg_time[$];
    fixed_t     seg_inc[$];
    logic [3:0] seg_epoch[$];

    function void clear();
      seg_word.delete();
      seg_time.delete();
      seg_inc.delete();
      seg_epoch.delete();
    endfunction

    function void add(longint word, fixed_t at, fixed_t inc, logic [3:0] epoch = '0);
      while (seg_word.size() != 0 && seg_word[$] >= word) begin
        void'(seg_word.pop_back());
        void'(seg_time.pop_back());
        void'(seg_inc.pop_back());
        void'(seg_epoch.pop_back());
      end
      seg_word.push_back(word);
      seg_time.push_back(at);
      seg_inc.push_back(inc);
      seg_epoch.push_back(epoch);
    endfunction

    function bit anchored();
      return seg_word.size() != 0;
    endfunction

    function int segment_of_word(longint word);
      for (int i = seg_word.size() - 1; i >= 0; i--) if (seg_word[i] <= word) return i;
      return -1;
    endfunction

    function fixed_t time_of(longint word);
      int i;
      i = segment_of_word(word);
      if (i < 0) return '0;
      return seg_time[i] + fixed_t'(word - seg_word[i]) * seg_inc[i];
    endfunction

    // time-line epoch of a word: sets and steps since the core reset, modulo 16
    function logic [3:0] epoch_of(longint word);
      int i;
      i = segment_of_word(word);
      return (i < 0) ? 4'd0 : seg_epoch[i];
    endfunction

    function fixed_t inc_at(longint word);
      int i;
      i = segment_of_word(word);
      return (i < 0) ? '0 : seg_inc[i];
    endfunction

    // word whose time interval contains t, or -1 before the anchor; the last word before a forward
    // step contains every time the step jumps over
    function longint word_of(fixed_t t);
      for (int i = seg_word.size() - 1; i >= 0; i--) begin
        if (seg_time[i] <= t) begin
          longint w;
          w = seg_word[i] + longint'((t - seg_time[i]) / seg_inc[i]);
          if (i + 1 < seg_word.size() && w >= seg_word[i+1]) w = seg_word[i+1] - 1;
          return w;
        end
      end
      return -1;
    endfunction
  endclass

endpackage
