// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_capture_pkg;

  import stg_pkg::*;
  import stg_dv_pkg::*;

  localparam int unsigned REC_HDR_BYTES = 16;
  localparam int unsigned REC_LEN_MIN = 60;
  localparam int unsigned REC_LEN_MAX = 9600;
  localparam int unsigned REC_FLAG_BAD_FCS = 0;
  localparam int unsigned REC_FLAG_TS = 1;
  localparam int unsigned REC_FLAG_SIG = 2;
  localparam int unsigned NS_IN_SEC = 1_000_000_000;

  // offsets of the udp frame that make_udp builds
  localparam int unsigned ETH_BYTES = 14;
  localparam int unsigned IPV4_OFF = 14;
  localparam int unsigned UDP_OFF = 34;
  localparam int unsigned UDP_PAYLOAD_OFF = 42;
  localparam int unsigned NO_SIGNATURE = 32'hFFFF_FFFF;

  typedef struct {
    int unsigned  sec;
    int unsigned  ns;
    int unsigned  len;
    bit           bad_fcs;
    bit           ts;
    bit           sig;
    int unsigned  sig_off;
    int unsigned  tag;
    byte unsigned frame[$];
    // flag bits 7:3 and padding, which the block must ignore
    byte unsigned spare_flags;
    byte unsigned pad_fill;
  } stg_record_t;

  // bytes a record takes in memory
  function automatic int unsigned record_bytes(int unsigned len);
    int unsigned body;
    body = (len > 4) ? len - 4 : 0;
    return REC_HDR_BYTES + ((body + 15) / 16) * 16;
  endfunction

  function automatic longint unsigned rel_ns(int unsigned sec, int unsigned ns);
    return longint'(sec) * NS_IN_SEC + longint'(ns);
  endfunction

  class stg_capture;
    stg_record_t  records[$];
    logic [31:0]  random_state = 32'h2545_F491;
    int unsigned  next_seq;

    // byte positions of the header fields, corrupted after the image is laid out
    int           corrupt_index[$];
    int unsigned  corrupt_len_value[$];
    int unsigned  corrupt_ns_value[$];
    longint       truncate_bytes = 0;

    function logic [31:0] draw();
      random_state = xorshift32(random_state);
      return random_state;
    endfunction

    function int unsigned draw_in(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + draw() % (high - low + 1);
    endfunction

    function void seed(int unsigned value);
      random_state = 32'(value) * 32'h9E37_79B9 + 32'h7F4A_7C15;
      if (random_state == 0) random_state = 32'h2545_F491;
    endfunction

    function void clear();
      records.delete();
      corrupt_index.delete();
      corrupt_len_value.delete();
      corrupt_ns_value.delete();
      truncate_bytes = 0;
      next_seq = 0;
    endfunction

    function void add(stg_record_t r);
      records.push_back(r);
    endfunction

    // Ethernet, IPv4 and UDP with an incrementing payload, a signature placeholder at sig_off
    // unless NO_SIGNATURE, and both checksums valid over the placeholder
    function stg_record_t make_udp(int unsigned len, int unsigned sig_off, int unsigned sec, int unsigned ns,
                                   bit ts = 0, bit bad_fcs = 0, int unsigned tag = 0, int unsigned stream = 0);
      stg_record_t r;
      int unsigned body;
      logic [31:0] sum;
      logic [15:0] flags;
      body = len - 4;
      r.sec = sec;
      r.ns = ns;
      r.len = len;
      r.bad_fcs = bad_fcs;
      r.ts = ts;
      r.sig = (sig_off != NO_SIGNATURE);
      r.sig_off = r.sig ? sig_off : 0;
      r.tag = tag;
      r.spare_flags = 8'h00;
      r.pad_fill = 8'h00;
      r.frame.delete();
      for (int i = 0; i < int'(body); i++) r.frame.push_back(8'(i * 7 + 3));

      // ethernet: locally administered addresses, type ipv4
      put_be(r.frame, 0, 48'h02_00_5E_00_00_01, 6);
      put_be(r.frame, 6, 48'h02_00_5E_00_00_02, 6);
      put_be(r.frame, 12, 16'h0800, 2);

      // ipv4 header without options
      put_be(r.frame, IPV4_OFF, 16'h4500, 2);
      put_be(r.frame, IPV4_OFF + 2, 64'(body - ETH_BYTES), 2);
      put_be(r.frame, IPV4_OFF + 4, 64'(next_seq & 16'hFFFF), 2);
      put_be(r.frame, IPV4_OFF + 6, 16'h4000, 2);
      put_be(r.frame, IPV4_OFF + 8, 16'h4011, 2);
      put_be(r.frame, IPV4_OFF + 10, 16'h0000, 2);
      put_be(r.frame, IPV4_OFF + 12, 32'hC0A8_0001, 4);
      put_be(r.frame, IPV4_OFF + 16, 32'hC0A8_0002, 4);
      put_be(r.frame, IPV4_OFF + 10, 64'(~csum_fold(csum_add(0, r.frame, IPV4_OFF, IPV4_OFF + 19))), 2);

      // udp header, the checksum filled in below
      put_be(r.frame, UDP_OFF, 16'd4000, 2);
      put_be(r.frame, UDP_OFF + 2, 16'd4001, 2);
      put_be(r.frame, UDP_OFF + 4, 64'(body - UDP_OFF), 2);
      put_be(r.frame, UDP_OFF + 6, 16'h0000, 2);

      // signature placeholder: magic, epoch 0, stream, sequence, zero time and compensation
      if (r.sig) begin
        flags = 16'(SIG_MAGIC) | (ts ? 16'h2000 : 16'h0000);
        put_be(r.frame, sig_off + 0, 64'(flags), 2);
        put_be(r.frame, sig_off + 2, 64'(stream), 2);
        put_be(r.frame, sig_off + 4, 64'(next_seq), 4);
        put_be(r.frame, sig_off + 8, 0, 6);
        put_be(r.frame, sig_off + 14, 0, 4);
        put_be(r.frame, sig_off + 18, 0, 2);
      end
      next_seq++;

      // udp checksum over the pseudo-header, header and payload
      sum = 0;
      sum = csum_add(sum, r.frame, IPV4_OFF + 12, IPV4_OFF + 19);
      sum += 32'h0011 + 32'(body - UDP_OFF);
      sum = csum_add(sum, r.frame, UDP_OFF, int'(body) - 1);
      sum = 32'(csum_fold(sum));
      put_be(r.frame, UDP_OFF + 6, (~sum[15:0] == 16'h0000) ? 64'hFFFF : 64'(~sum[15:0]), 2);
      return r;
    endfunction

    // random records with rising times and every flag
    function void random(int unsigned count, int unsigned seed_value, int unsigned len_min, int unsigned len_max,
                         int unsigned gap_ns_max = 5_000, int unsigned first_ns = 0);
      longint unsigned t;
      stg_record_t r;
      int unsigned len;
      int unsigned sig_off;
      seed(seed_value);
      t = first_ns;
      for (int unsigned i = 0; i < count; i++) begin
        len = draw_in(len_min, len_max);
        sig_off = NO_SIGNATURE;
        if (draw() % 4 != 0) begin
          sig_off = UDP_PAYLOAD_OFF + 2 * draw_in(0, 20);
          if (sig_off + SIG_BYTES > len - 4) sig_off = UDP_PAYLOAD_OFF;
        end
        r = make_udp(len, sig_off, int'(t / NS_IN_SEC), int'(t % NS_IN_SEC), draw() % 3 == 0,
                     draw() % 8 == 0, draw(), draw() % 4096);
        r.spare_flags = 8'(draw()) & 8'hF8;
        r.pad_fill = 8'(draw());
        if (r.sig && draw() % 2 == 0) r.sig_off |= 1;
        add(r);
        t += draw_in(0, gap_ns_max);
      end
    endfunction

    // Back-to-back at line rate: each frame starts at the first word the wire allows after the
    // one before, with the smallest time-triggered gap, which averages 12 bytes. A record's time is
    // placed 0.28 to 1.28 ns into its word, so a loop that starts on the 64 ns grid of the time line
    // (25 words) keeps every frame in its word whatever the rounding of the increment.
    function void line_rate(int unsigned count, int unsigned len, int unsigned len_max = 0,
                            int unsigned seed_value = 1, bit ts = 0, int unsigned sig_off = UDP_PAYLOAD_OFF,
                            int unsigned spare_words = 0);
      longint word_index;
      longint rel;
      int deficit;
      int gap;
      int unsigned frame_len;
      int unsigned off;
      stg_record_t r;
      seed(seed_value);
      word_index = 0;
      deficit = 0;
      for (int unsigned i = 0; i < count; i++) begin
        frame_len = (len_max > len) ? draw_in(len, len_max) : len;
        rel = (word_index * 256 + 128) / 100;
        off = (sig_off != NO_SIGNATURE && sig_off + SIG_BYTES <= frame_len - 4) ? sig_off : NO_SIGNATURE;
        r = make_udp(frame_len, off, int'(rel / NS_IN_SEC), int'(rel % NS_IN_SEC), ts, 0, i, 1);
        add(r);
        gap = deficit + 5;
        while ((8 + frame_len + gap) % 8 != 0) gap++;
        deficit = deficit + 12 - gap;
        if (deficit < 0) deficit = 0;
        word_index += (8 + frame_len + gap) / 8 + spare_words;
      end
    endfunction

    // relative time just after the end of the last frame, for a loop period that keeps line rate
    function longint unsigned line_rate_period_ns(int unsigned spare_words = 0);
      longint word_index;
      int deficit;
      int gap;
      word_index = 0;
      deficit = 0;
      foreach (records[i]) begin
        gap = deficit + 5;
        while ((8 + records[i].len + gap) % 8 != 0) gap++;
        deficit = deficit + 12 - gap;
        if (deficit < 0) deficit = 0;
        word_index += (8 + records[i].len + gap) / 8 + spare_words;
      end
      return longint'(word_index * 256 / 100);
    endfunction

    function longint unsigned size();
      longint unsigned total;
      total = 0;
      foreach (records[i]) total += record_bytes(records[i].len);
      if (truncate_bytes != 0) total -= truncate_bytes;
      return total;
    endfunction

    // header of record i as laid out, little-endian
    function void header(int index, ref byte unsigned bytes[$]);
      stg_record_t r;
      byte unsigned flags;
      r = records[index];
      flags = r.spare_flags & 8'hF8;
      flags[REC_FLAG_BAD_FCS] = r.bad_fcs;
      flags[REC_FLAG_TS] = r.ts;
      flags[REC_FLAG_SIG] = r.sig;
      for (int i = 0; i < 4; i++) bytes.push_back(8'(r.sec >> (8 * i)));
      for (int i = 0; i < 4; i++) bytes.push_back(8'(r.ns >> (8 * i)));
      bytes.push_back(8'(r.len));
      bytes.push_back(8'(r.len >> 8));
      bytes.push_back(flags);
      bytes.push_back(8'(r.sig_off));
      for (int i = 0; i < 4; i++) bytes.push_back(8'(r.tag >> (8 * i)));
    endfunction

    function void image(ref byte unsigned bytes[$]);
      int unsigned start;
      int unsigned body;
      int unsigned total;
      bytes.delete();
      foreach (records[i]) begin
        start = bytes.size();
        header(i, bytes);
        body = records[i].len - 4;
        for (int k = 0; k < int'(body); k++) bytes.push_back(k < records[i].frame.size() ? records[i].frame[k] : 8'h00);
        while ((bytes.size() - start) % 16 != 0) bytes.push_back(records[i].pad_fill);
        foreach (corrupt_index[c]) begin
          if (corrupt_index[c] != i) continue;
          if (corrupt_len_value[c] != 0) begin
            bytes[start+8] = 8'(corrupt_len_value[c]);
            bytes[start+9] = 8'(corrupt_len_value[c] >> 8);
          end
          if (corrupt_ns_value[c] != 0) begin
            for (int k = 0; k < 4; k++) bytes[start+4+k] = 8'(corrupt_ns_value[c] >> (8 * k));
          end
        end
      end
      total = size();
      while (bytes.size() > total) void'(bytes.pop_back());
    endfunction

    // format errors: the record keeps its place and size, only the header field changes
    function void corrupt_len(int index, int unsigned len);
      corrupt_index.push_back(index);
      corrupt_len_value.push_back(len == 0 ? 32'h1_0000 : len);
      corrupt_ns_value.push_back(0);
    endfunction

    function void corrupt_ns(int index, int unsigned ns);
      corrupt_index.push_back(index);
      corrupt_len_value.push_back(0);
      corrupt_ns_value.push_back(ns);
    endfunction

    // drop bytes from the end, so the last record runs past base + size; a multiple of 16
    function void truncate(int unsigned bytes_dropped);
      truncate_bytes = longint'(bytes_dropped);
    endfunction
  endclass

endpackage
