// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_link_pkg;

  import stg_pkg::*;
  import stg_dv_pkg::*;

  // longest frame the receive side can count before it gives up on a terminate
  localparam int LINK_FRAME_LIMIT = 16_384;

  // time line of the receive pins, with the epoch of every word
  class stg_rx_clock;
    stg_timeline line;

    function new(stg_timeline line);
      this.line = line;
    endfunction

    function fixed_t arrival(longint w);
      return word_time(line.time_of(w));
    endfunction

    function logic [3:0] epoch_of(longint w);
      return line.epoch_of(w);
    endfunction

    // word of the latest set or step at or before w, with its word times on the old and new time line
    function bit latest_jump(longint w, output longint at, output fixed_t old_time, output fixed_t new_time);
      for (int i = line.seg_word.size() - 1; i >= 1; i--) begin
        if (line.seg_word[i] > w || line.seg_epoch[i] == line.seg_epoch[i-1]) continue;
        at = line.seg_word[i];
        old_time = word_time(line.seg_time[i-1] + fixed_t'(at - line.seg_word[i-1]) * line.seg_inc[i-1]);
        new_time = word_time(line.seg_time[i]);
        return 1;
      end
      at = -1;
      old_time = '0;
      new_time = '0;
      return 0;
    endfunction
  endclass

  // one frame as placed on a receive wire
  class stg_link_frame;
    int           port;
    string        kind;
    byte unsigned data[$];
    longint       start_word;
    int           start_lane;
    longint       end_word;

    // byte positions of the start character and of the character that ended the frame
    longint       start_pos = -1;
    longint       term_pos = -1;
  endclass

  // frame bytes of a made-up frame with its fcs appended
  function automatic void seal_frame(ref byte unsigned data[$]);
    logic [31:0] crc;
    crc = stg_dv_pkg::crc32_bytes(data, data.size());
    for (int b = 0; b < 4; b++) data.push_back(crc[8*b+:8]);
  endfunction

  // 20 signature bytes at an offset, compensation word by the egress rule
  function automatic void stamp_signature(ref byte unsigned data[$], input int offset, input int stream,
                                          input logic [31:0] seq, input fixed_t launch, input logic [3:0] epoch,
                                          input bit late);
    logic [15:0] flags;
    logic [31:0] sum;
    stg_time_t t;
    t = from_fixed(launch);
    flags = '0;
    flags[3:0] = SIG_MAGIC;
    flags[SIG_EPOCH_LSB+:4] = epoch;
    flags[SIG_FLAG_LATE] = late;
    put_be(data, offset + SIG_FLAGS_OFF, 64'(flags), 2);
    put_be(data, offset + SIG_STREAM_OFF, 64'(stream), 2);
    put_be(data, offset + SIG_SEQ_OFF, 64'(seq), 4);
    put_be(data, offset + SIG_TIME_OFF, 64'(t.sec), 6);
    put_be(data, offset + SIG_TIME_OFF + 6, 64'(t.ns), 4);
    sum = 0;
    for (int i = 0; i < 5; i++) sum += 32'(get_be(data, offset + SIG_TIME_OFF + 2 * i, 2));
    if (late) sum += 32'h8000;
    sum += 32'(epoch) << 4;
    put_be(data, offset + SIG_COMP_OFF, 64'(~csum_fold(sum)), 2);
  endfunction

  // characters of one receive wire by word: lanes placed, control bits and data, one byte a lane
  class stg_gmii_wire;
    int            port;
    logic [79:0]   word_char[longint];
    longint        now_word = 0;
    longint        last_term = -1_000_000;
    longint        last_word = -1;
    bit            spoiled = 0;
    stg_link_frame log[$];

    // word being filled by place, written back when the next word begins
    longint        fill_word = -1;
    logic [79:0]   fill_char;

    function new(int port);
      this.port = port;
    endfunction

    function void restart();
      word_char.delete();
      fill_word = -1;
      last_term = -1_000_000;
      last_word = -1;
      spoiled = 0;
      log.delete();
    endfunction

    // first start position in lane 0 or 4 (or only lane 4) at or after a position, with a gap of at
    // least gap_min bytes after the previous terminate; a frame after a spoiled one starts in a later word
    function longint start_position(longint earliest, int gap_min, bit lane4_only);
      longint pos;
      pos = earliest;
      if (pos < 8 * (now_word + 1)) pos = 8 * (now_word + 1);
      if (pos < last_term + gap_min) pos = last_term + gap_min;
      if (spoiled && pos < 8 * (last_word + 1)) pos = 8 * (last_word + 1);
      pos = (pos + 3) / 4 * 4;
      if (lane4_only && pos % 8 == 0) pos += 4;
      return pos;
    endfunction

    function longint free_word();
      return (last_term + 5 + 7) / 8;
    endfunction

    // one character into the word being filled
    function void put(longint pos, logic [8:0] value);
      int lane;
      if (pos / 8 != fill_word) begin
        flush();
        fill_word = pos / 8;
        fill_char = word_char.exists(fill_word) ? word_char[fill_word] : '0;
      end
      lane = int'(pos % 8);
      fill_char[72+lane] = 1'b1;
      fill_char[64+lane] = value[8];
      fill_char[8*lane+:8] = value[7:0];
    endfunction

    // the word being filled back into the wire
    function void flush();
      if (fill_word >= 0) word_char[fill_word] = fill_char;
      fill_word = -1;
    endfunction

    // preamble, bytes and terminate from a start position; cut puts a control character in place of
    // byte cut_at and sends nothing after it, error_at puts an error character in place of one byte
    // and sends the rest, bad_preamble spoils the start-of-frame delimiter
    function stg_link_frame place(string kind, const ref byte unsigned data[$], input longint pos, input int cut_at = -1,
                                  input logic [7:0] cut_char = GMII_IDLE, input int error_at = -1,
                                  input bit bad_preamble = 0);
      stg_link_frame f;
      longint p;
      f = new();
      f.port = port;
      f.kind = kind;
      f.data = data;
      f.start_word = pos / 8;
      f.start_lane = int'(pos % 8);
      f.start_pos = pos;
      put(pos, {1'b1, GMII_START});
      for (int i = 1; i < 7; i++) put(pos + i, {1'b0, GMII_PREAMBLE});
      put(pos + 7, {1'b0, bad_preamble ? 8'hD4 : GMII_SFD});
      p = pos + 8;
      spoiled = 0;
      foreach (data[i]) begin
        if (i == cut_at) begin
          put(p, {1'b1, cut_char});
          flush();
          f.end_word = p / 8;
          f.term_pos = p;
          last_term = p;
          last_word = p / 8;
          spoiled = 1;
          log.push_back(f);
          return f;
        end
        put(p, (i == error_at) ? {1'b1, GMII_ERROR} : {1'b0, data[i]});
        p++;
      end
      put(p, {1'b1, GMII_TERM});
      flush();
      f.term_pos = p;
      f.end_word = (error_at >= 0) ? (pos + 8 + error_at) / 8 : p / 8;
      if (data.size() >= LINK_FRAME_LIMIT) f.end_word = (pos + 8 + LINK_FRAME_LIMIT) / 8;
      last_term = p;
      last_word = p / 8;
      if (error_at >= 0 || data.size() >= LINK_FRAME_LIMIT) spoiled = 1;
      log.push_back(f);
      return f;
    endfunction

    // word w as driven, consumed once
    function void word_at(longint w, output logic [63:0] d, output logic [7:0] c);
      longint next_word;
      logic [79:0] placed;
      c = 8'hFF;
      d = {8{GMII_IDLE}};

      // a word before the lowest placed one is idle, found without a lookup
      if (word_char.first(next_word) == 0 || next_word > w || !word_char.exists(w)) return;
      placed = word_char[w];
      word_char.delete(w);
      for (int j = 0; j < 8; j++) begin
        if (placed[72+j]) begin
          c[j] = placed[64+j];
          d[8*j+:8] = placed[8*j+:8];
        end
      end
    endfunction
  endclass

  typedef enum int {
    IMP_DROP,
    IMP_DUPLICATE,
    IMP_SWAP,
    IMP_CORRUPT,
    IMP_FOREIGN,
    IMP_FALSE_SIGNATURE,
    IMP_LANE4,
    IMP_SHORT_GAP,
    IMP_CUT,
    IMP_ERROR_CHAR,
    IMP_OVERSIZE,
    IMP_PREAMBLE,
    IMP_COUNT
  } stg_impairment_e;

  // link between one transmit port and one receive port
  class stg_link_model;
    int             port;
    stg_gmii_wire   channel;
    stg_rx_clock    clock;

    // settings, taken while the link carries no frame
    int             delay_words = 0;
    int             delay_random = 0;
    bit             enabled[IMP_COUNT];
    int             rate[IMP_COUNT];
    int             false_offset = 14;
    int             streams = 4096;

    int             applied[IMP_COUNT];
    int             tx_frames;
    logic [31:0]    state;

    // frame being read from the transmit pins
    bit             in_frame;
    byte unsigned   tx_data[$];
    longint         tx_start;
    stg_link_frame  held;
    longint         held_start;

    // transmit words by word number, for the plain delay line
    logic [71:0]    tx_word[longint];

    function new(int port, stg_rx_clock clock, int seed);
      this.port = port;
      this.clock = clock;
      channel = new(port);
      state = 32'(seed) * 32'h9E37_79B9 + 32'(port) * 32'h85EB_CA6B + 1;
      if (state == 0) state = 1;
      for (int i = 0; i < IMP_COUNT; i++) begin
        enabled[i] = 0;
        rate[i] = 0;
        applied[i] = 0;
      end
    endfunction

    function int draw(int range);
      state = xorshift32(state);
      return int'(draw_range(state, 0, 32'(range - 1)));
    endfunction

    // rates in frames per 10,000
    function bit fires(stg_impairment_e kind);
      if (!enabled[kind] || rate[kind] == 0) return 0;
      if (draw(10_000) >= rate[kind]) return 0;
      applied[kind]++;
      return 1;
    endfunction

    function void set_impairment(stg_impairment_e kind, int per_10000);
      enabled[kind] = per_10000 > 0;
      rate[kind] = per_10000;
    endfunction

    function void all_impairments(int per_10000);
      for (int i = 0; i < IMP_COUNT; i++) set_impairment(stg_impairment_e'(i), per_10000);
    endfunction

    function bit delay_line();
      if (delay_random != 0) return 0;
      for (int i = 0; i < IMP_COUNT; i++) if (enabled[i] && rate[i] != 0) return 0;
      return 1;
    endfunction

    function void restart();
      channel.restart();
      tx_word.delete();
      in_frame = 0;
      tx_data.delete();
      held = null;
    endfunction

    // the word of transmit word w in the receive wire, and the word to drive at w + 1
    function void tick(longint w, logic [63:0] txd, logic [7:0] txc, output logic [63:0] rxd, output logic [7:0] rxc);
      channel.now_word = w;
      read_transmit(w, txd, txc);
      if (delay_line()) begin
        longint from;

        // idle words are not kept, because a word not found reads as idle
        if ({txc, txd} !== {8'hFF, {8{GMII_IDLE}}}) tx_word[w] = {txc, txd};
        from = w + 1 - delay_words;
        if (tx_word.exists(from)) begin
          {rxc, rxd} = tx_word[from];
          tx_word.delete(from);
        end else begin
          rxc = 8'hFF;
          rxd = {8{GMII_IDLE}};
        end
      end else begin
        if (held != null && w >= held_start + 64) release_held();
        channel.word_at(w + 1, rxd, rxc);
      end
    endfunction

    // frames of the transmit pins; a frame cut by a reset of the design is dropped
    function void read_transmit(longint w, logic [63:0] txd, logic [7:0] txc);
      if ($isunknown({txd, txc})) begin
        in_frame = 0;
        return;
      end
      if (!in_frame) begin
        if (txc == 8'h01 && txd == 64'hD555_5555_5555_55FB) begin
          in_frame = 1;
          tx_start = w;
          tx_data.delete();
        end
        return;
      end
      for (int j = 0; j < 8; j++) begin
        if (!txc[j]) begin
          tx_data.push_back(txd[8*j+:8]);
        end else begin
          in_frame = 0;
          if (txd[8*j+:8] == GMII_TERM) transmit_frame(w);
          return;
        end
      end
    endfunction

    function void transmit_frame(longint end_word);
      stg_link_frame f;
      tx_frames++;
      if (delay_line()) begin
        f = new();
        f.port = port;
        f.kind = "wire";
        f.data = tx_data;
        f.start_word = tx_start + delay_words;
        f.start_lane = 0;
        f.end_word = end_word + delay_words;
        channel.log.push_back(f);
        channel.last_word = f.end_word;
        return;
      end
      forward(tx_data, tx_start);
    endfunction

    function longint earliest(longint start);
      return 8 * (start + delay_words + (delay_random > 0 ? draw(delay_random + 1) : 0));
    endfunction

    // impairments of one frame from the transmit pins
    function void forward(const ref byte unsigned data[$], input longint start);
      if (fires(IMP_DROP)) return;
      if (held == null && fires(IMP_SWAP)) begin
        held = new();
        held.data = data;
        held_start = start;
        return;
      end
      deliver("wire", data, start);
      if (held != null) release_held();
      if (fires(IMP_DUPLICATE)) deliver("duplicate", data, start);
      if (fires(IMP_FOREIGN)) foreign(start, 0);
      if (fires(IMP_FALSE_SIGNATURE)) foreign(start, 1);
      if (fires(IMP_OVERSIZE)) oversize(start);
    endfunction

    function void release_held();
      stg_link_frame f;
      f = held;
      held = null;
      deliver("swapped", f.data, held_start);
    endfunction

    // one frame onto the receive wire, with at most one impairment of its bytes
    function void deliver(string kind, const ref byte unsigned data[$], input longint start);
      byte unsigned body[$];
      longint pos;
      int gap_min;
      bit lane4;
      int cut_at;
      int error_at;
      bit bad_preamble;
      body = data;
      gap_min = 5;
      lane4 = 0;
      cut_at = -1;
      error_at = -1;
      bad_preamble = 0;
      if (fires(IMP_LANE4)) lane4 = 1;
      if (fires(IMP_SHORT_GAP)) gap_min = 1;
      if (fires(IMP_CORRUPT)) begin
        body[draw(body.size())] ^= 8'(1 << draw(8));
        kind = {kind, " corrupt"};
      end else if (fires(IMP_CUT)) begin
        cut_at = draw(body.size());
        kind = {kind, " cut"};
      end else if (fires(IMP_ERROR_CHAR)) begin
        error_at = draw(body.size());
        kind = {kind, " error"};
      end else if (fires(IMP_PREAMBLE)) begin
        bad_preamble = 1;
        kind = {kind, " preamble"};
      end
      if (gap_min == 1) pos = channel.start_position(0, 1, lane4);
      else pos = channel.start_position(earliest(start), gap_min, lane4);
      void'(channel.place(kind, body, pos, cut_at, GMII_IDLE, error_at, bad_preamble));
    endfunction

    // random payload with a good fcs; a false signature holds every field right but an implausible time
    function void foreign(longint start, bit false_signature);
      byte unsigned body[$];
      int len;
      longint pos;
      len = 64 + draw(200);
      for (int i = 0; i < len - 4; i++) body.push_back(8'(draw(256)));
      pos = channel.start_position(earliest(start), 5, 0);
      if (false_signature && false_offset + SIG_BYTES <= len - 4) begin
        fixed_t at;
        fixed_t launch;
        at = clock.arrival(pos / 8);
        launch = (draw(2) == 0) ? at + ns_fixed(longint'(6 + draw(100)) * 1_000_000_000 + draw(1_000_000_000))
                                : at - ns_fixed(longint'(7 + draw(3)) * 1_000_000_000 + draw(1_000_000_000));
        stamp_signature(body, false_offset, draw(streams), 32'(draw(1 << 30)), launch, clock.epoch_of(pos / 8),
                        draw(2));
      end
      seal_frame(body);
      void'(channel.place(false_signature ? "false signature" : "foreign", body, pos));
    endfunction

    // longer than the receive side can count, so it ends there and waits for the next start
    function void oversize(longint start);
      byte unsigned body[$];
      longint pos;
      for (int i = 0; i < LINK_FRAME_LIMIT + 20 + draw(40); i++) body.push_back(8'(draw(256)));
      pos = channel.start_position(earliest(start), 5, 0);
      void'(channel.place("oversize", body, pos));
    endfunction
  endclass

endpackage
