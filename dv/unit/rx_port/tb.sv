module tb;

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_rx_pkg::*;

  localparam stg_cfg_t CFG = STG_CFG_FULL;
  localparam int unsigned PORT = 1;
  localparam longint NS_SEC = 1_000_000_000;
  localparam int COUNTERS = 9;
  localparam int WATCHDOG = 2_000_000;
  localparam logic [REG_ADDR_W-1:0] BASE = WIN_RX_BASE + REG_ADDR_W'(RX_PORT_STRIDE * PORT);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  stg_reg_req_t reg_req = '0;
  stg_reg_rsp_t reg_rsp;
  stg_pin_t pin = '0;
  stg_step_mark_t step_mark = '0;
  logic clear = 1'b0;
  logic [63:0] gmii_rxd = {8{GMII_IDLE}};
  logic [7:0] gmii_rxc = 8'hFF;
  logic rec_valid;
  stg_rx_rec_t rec;

  stg_rx_port #(
      .CFG (CFG),
      .PORT(PORT)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_req  (reg_req),
      .reg_rsp  (reg_rsp),
      .pin      (pin),
      .step_mark(step_mark),
      .clear    (clear),
      .gmii_rxd (gmii_rxd),
      .gmii_rxc (gmii_rxc),
      .rec_valid(rec_valid),
      .rec      (rec)
  );

  always #2 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $finish;
    end
  end

  // time line
  // exact time in ps per cycle, word time rounded up to whole ns
  longint time_ps = 100 * NS_SEC * 1000 + 64'd999_000_000_123;
  int epoch = 0;
  longint mark_old = 0;
  longint mark_new = 0;
  longint tl_ns[int];
  int tl_epoch[int];
  longint tl_old[int];
  longint tl_new[int];
  longint step_at[int];
  int planned_until = 0;

  function automatic longint word_ns(longint ps);
    return (ps + 999) / 1000;
  endfunction

  function automatic stg_time_t to_time(longint ns);
    stg_time_t t;
    t.sec = SEC_W'(ns / NS_SEC);
    t.ns = NS_W'(ns % NS_SEC);
    return t;
  endfunction

  // cycles up to c get their pin time; a step applies in its cycle
  function automatic void plan_time(int c);
    while (planned_until <= c) begin
      if (step_at.exists(planned_until)) begin
        mark_old = word_ns(time_ps);
        time_ps  = time_ps + step_at[planned_until];
        mark_new = word_ns(time_ps);
        epoch    = (epoch + 1) % 16;
      end
      tl_ns[planned_until] = word_ns(time_ps);
      tl_epoch[planned_until] = epoch;
      tl_old[planned_until] = mark_old;
      tl_new[planned_until] = mark_new;
      time_ps += 2560;
      planned_until++;
    end
  endfunction

  // receive wire
  typedef struct {
    bit  ctrl;
    byte unsigned value;
  } char_t;

  char_t chars[$];  // characters from the word of cycle wire_base on
  int wire_base = 0;

  function automatic char_t data_char(byte unsigned v);
    char_t c;
    c.ctrl  = 1'b0;
    c.value = v;
    return c;
  endfunction

  function automatic char_t ctrl_char(byte unsigned v);
    char_t c;
    c.ctrl  = 1'b1;
    c.value = v;
    return c;
  endfunction

  // drive one word a cycle from the chars queue, idles when it runs dry
  initial begin
    forever begin
      @(negedge clk);
      plan_time(cycle);
      pin.word_time = to_time(tl_ns[cycle]);
      pin.epoch = TL_EPOCH_W'(tl_epoch[cycle]);
      step_mark.old_time = to_time(tl_old[cycle]);
      step_mark.new_time = to_time(tl_new[cycle]);
      for (int lane = 0; lane < 8; lane++) begin
        int position;
        position = (cycle - wire_base) * 8 + lane;
        if (position >= 0 && position < chars.size()) begin
          gmii_rxd[8*lane+:8] = chars[position].value;
          gmii_rxc[lane] = chars[position].ctrl;
        end else begin
          gmii_rxd[8*lane+:8] = GMII_IDLE;
          gmii_rxc[lane] = 1'b1;
        end
      end
    end
  end

  // reference model
  typedef struct {
    bit          en;
    bit [3:0]    cand_en;
    int          cand_off[4];
    int          max_len;
    longint      lat_max;
  } settings_t;

  settings_t cfg_now;

  // settings in force from a cycle on, for the start words of one wire
  typedef struct {
    int        at;
    settings_t s;
  } change_t;

  change_t changes[$];
  int blind_cycle = -1;  // a lane-4 start in this word is not seen

  function automatic settings_t settings_at(int c);
    settings_t s = changes[0].s;
    foreach (changes[i]) if (changes[i].at <= c) s = changes[i].s;
    return s;
  endfunction
  longint unsigned model_count[COUNTERS];

  typedef struct {
    int          at;
    stg_rx_rec_t rec;
  } expect_t;

  expect_t expected[$];
  int count_from = 0;
  int records_seen = 0;
  int records_expected = 0;

  function automatic logic [31:0] ref_crc(byte unsigned bytes[$], int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      for (int b = 0; b < 8; b++) begin
        if (crc[0] ^ bytes[i][b]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [15:0] ones_add(logic [15:0] a, logic [15:0] b);
    logic [16:0] s = 17'(a) + 17'(b);
    return s[15:0] + 16'(s[16]);
  endfunction

  function automatic logic [15:0] ref_comp(longint sec, longint ns, bit late, int e);
    logic [15:0] s = 16'h0;
    s = ones_add(s, 16'(sec >> 32));
    s = ones_add(s, 16'(sec >> 16));
    s = ones_add(s, 16'(sec));
    s = ones_add(s, 16'(ns >> 16));
    s = ones_add(s, 16'(ns));
    if (late) s = ones_add(s, 16'h8000);
    s = ones_add(s, 16'(e << 4));
    return ~s;
  endfunction

  // Times are seconds and nanoseconds as written, because a signature's seconds can reach 2^48.
  // later - earlier in ns, or -1 when the seconds differ by other than 0 to 5
  function automatic longint ref_diff(longint later_sec, longint later_ns, longint earlier_sec,
                                      longint earlier_ns);
    longint sd = later_sec - earlier_sec;
    if (sd < 0 || sd > 5) return -1;
    return sd * NS_SEC + later_ns - earlier_ns;
  endfunction

  function automatic bit ref_plausible(longint later_sec, longint later_ns, longint earlier_sec,
                                       longint earlier_ns, longint lat_max);
    longint d = ref_diff(later_sec, later_ns, earlier_sec, earlier_ns);
    if (later_sec - earlier_sec < 0 || later_sec - earlier_sec > 5) return 0;
    return d >= 0 && d <= lat_max;
  endfunction

  // one frame at its end, by the rules of the specification
  function automatic void model_frame(int start_cycle, int end_cycle, bit pre_fault,
                                      bit code_cut, bit limit, byte unsigned bytes[$],
                                      settings_t s);
    int len = bytes.size();
    longint arrival = tl_ns[start_cycle];
    int arrival_epoch = tl_epoch[start_cycle];
    longint unsigned saved[COUNTERS];
    foreach (saved[c]) saved[c] = model_count[c];
    model_classify(start_cycle, end_cycle, pre_fault, code_cut, limit, bytes, s);
    if (end_cycle < count_from) begin
      foreach (saved[c]) model_count[c] = saved[c];
    end
  endfunction

  function automatic void model_classify(int start_cycle, int end_cycle, bit pre_fault,
                                         bit code_cut, bit limit, byte unsigned bytes[$],
                                         settings_t s);
    int len = bytes.size();
    longint arrival = tl_ns[start_cycle];
    int arrival_epoch = tl_epoch[start_cycle];
    if (pre_fault) begin
      model_count[6]++;
      return;
    end
    if (code_cut) begin
      model_count[5]++;
      return;
    end
    if (limit || len > s.max_len) begin
      model_count[4]++;
      return;
    end
    if (len < 64) begin
      model_count[3]++;
      return;
    end
    if (ref_crc(bytes, len - 4) != {bytes[len-1], bytes[len-2], bytes[len-3], bytes[len-4]}) begin
      model_count[2]++;
      return;
    end
    model_count[0]++;
    model_count[1] += len;
    for (int k = 0; k < 4; k++) begin
      int o = s.cand_off[k];
      logic [15:0] flags, stream, comp;
      logic [31:0] seq;
      longint sec, ns;
      longint old_ns = tl_old[start_cycle];
      longint new_ns = tl_new[start_cycle];
      int e;
      bit ok;
      if (!s.cand_en[k] || o + 20 > len - 4) continue;
      flags = {bytes[o], bytes[o+1]};
      stream = {bytes[o+2], bytes[o+3]};
      seq = {bytes[o+4], bytes[o+5], bytes[o+6], bytes[o+7]};
      sec = 0;
      for (int i = 0; i < 6; i++) sec = (sec << 8) | bytes[o+8+i];
      ns = {bytes[o+14], bytes[o+15], bytes[o+16], bytes[o+17]};
      comp = {bytes[o+18], bytes[o+19]};
      e = flags[7:4];
      if (flags[3:0] != 4'h5 || flags[12:8] != 0) continue;
      if (stream >= CFG.streams || ns >= NS_SEC) continue;
      if (comp != ref_comp(sec, ns, flags[15], e)) continue;
      if (e == arrival_epoch) begin
        ok = ref_plausible(arrival / NS_SEC, arrival % NS_SEC, sec, ns, s.lat_max);
      end else if (e == (arrival_epoch + 15) % 16) begin
        ok = ref_plausible(old_ns / NS_SEC, old_ns % NS_SEC, sec, ns, s.lat_max)
            && ref_plausible(arrival / NS_SEC, arrival % NS_SEC, new_ns / NS_SEC, new_ns % NS_SEC,
                             s.lat_max);
      end else begin
        ok = 0;
      end
      if (!ok) continue;
      begin
        expect_t x;
        x.at = end_cycle + RX_REC_LATENCY;
        x.rec.stream = STREAM_W'(stream);
        x.rec.seq = seq;
        x.rec.len = RX_LEN_W'(len);
        x.rec.late = flags[15];
        x.rec.lat_valid = (e == arrival_epoch);
        x.rec.latency = (e == arrival_epoch) ? 32'(ref_diff(arrival / NS_SEC, arrival % NS_SEC, sec, ns)) : 32'd0;
        if (e != arrival_epoch) model_count[8]++;
        expected.push_back(x);
        records_expected++;
      end
      return;
    end
    model_count[7]++;
  endfunction

  // walk the chars character by character
  function automatic void model_wire(int first_cycle);
    typedef enum {
      M_IDLE,
      M_PRE,
      M_DATA,
      M_DROP
    } mstate_e;
    mstate_e state = M_IDLE;
    int ignore_until = 0;
    int start_cycle = 0;
    int pre_index = 0;
    bit pre_fault = 0;
    byte unsigned bytes[$];
    settings_t s;
    for (int p = 0; p < chars.size(); p++) begin
      char_t c = chars[p];
      int lane = p % 8;
      int word = p / 8;
      bit ended = 0;
      bit lane4_ok = 0;
      case (state)
        M_IDLE: begin
          // lane 0 starts take the settings of their word, lane 4 starts those of the next
          settings_t at_start = settings_at(first_cycle + word + lane / 4);
          if (p >= ignore_until && c.ctrl && c.value == GMII_START && (lane == 0 || lane == 4)
              && at_start.en && !(lane == 4 && first_cycle + word == blind_cycle)) begin
            s = at_start;
            state = M_PRE;
            start_cycle = first_cycle + word;
            pre_index = 0;
            pre_fault = 0;
            bytes = {};
          end
        end
        M_PRE: begin
          if (c.ctrl) begin
            model_frame(start_cycle, first_cycle + word, 1, 0, 0, bytes, s);
            ended = 1;
            lane4_ok = (c.value == GMII_TERM);
          end else begin
            if (c.value != ((pre_index < 6) ? GMII_PREAMBLE : GMII_SFD)) pre_fault = 1;
            pre_index++;
            if (pre_index == 7) state = M_DATA;
          end
        end
        M_DATA: begin
          if (c.ctrl) begin
            model_frame(start_cycle, first_cycle + word, pre_fault, c.value != GMII_TERM, 0,
                        bytes, s);
            ended = 1;
            lane4_ok = (c.value == GMII_TERM);
          end else begin
            bytes.push_back(c.value);
            if (bytes.size() == 16384) begin
              model_frame(start_cycle, first_cycle + word, pre_fault, 0, 1, bytes, s);
              state = M_DROP;
            end
          end
        end
        M_DROP: begin
          if (c.ctrl) begin
            ended = 1;
            lane4_ok = 1;
          end
        end
      endcase
      if (ended) begin
        state = M_IDLE;
        ignore_until = (lane < 4 && lane4_ok) ? word * 8 + 4 : word * 8 + 8;
      end
    end
  endfunction

  // records are compared in the cycle they are due
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        if (expected.size() > 0 && expected[0].at < cycle) begin
          $error("record due in cycle %0d missing (stream %0d seq %0d)", expected[0].at,
                 expected[0].rec.stream, expected[0].rec.seq);
          errors++;
          void'(expected.pop_front());
        end
        if (rec_valid) begin
          records_seen++;
          if (expected.size() == 0 || expected[0].at != cycle) begin
            $error("unexpected record in cycle %0d: %p", cycle, rec);
            errors++;
          end else begin
            if (rec !== expected[0].rec) begin
              $error("record in cycle %0d is %p, expected %p", cycle, rec, expected[0].rec);
              errors++;
            end
            void'(expected.pop_front());
          end
        end
      end
    end
  end

  // frame generator
  typedef enum int {
    F_SIG,
    F_PLAIN,
    F_BAD_FCS,
    F_RUNT,
    F_LONG,
    F_CODE,
    F_PRE_VALUE,
    F_PRE_CUT,
    F_DECOY,
    F_LIMIT,
    F_OLD_EPOCH,
    F_FAR,
    F_END_CUT,
    F_NS_BIG,
    F_SEC_WRAP,
    F_FAR4
  } kind_e;

  int position = 0;  // next free character after the last frame
  int last_start_cycle = 0;
  int decoy_pick = -1;  // the kind of near miss, random when negative
  int comp_flip = -1;  // the compensation bit that a near miss flips, random when negative
  int sig_pick = -1;  // the candidate of the signature, random when negative
  int seq_next = 1000;

  function automatic void put(char_t c);
    chars.push_back(c);
  endfunction

  function automatic void sig_bytes(ref byte unsigned b[$], input int o, input int stream,
                                    input int seq, input longint launch, input bit late,
                                    input int e, input bit bad_comp);
    sig_fields(b, o, stream, seq, launch / NS_SEC, launch % NS_SEC, late, e, bad_comp);
  endfunction

  // The same time written with one second less and 10^9 more nanoseconds passes every other
  // check, and the compensation word is formed over the fields as written.
  function automatic void sig_big_ns(ref byte unsigned b[$], input int o, input int stream,
                                     input int seq, input longint launch, input bit late,
                                     input int e);
    longint sec = launch / NS_SEC;
    longint ns = launch % NS_SEC;
    if (sec > 0 && $urandom_range(0, 3) != 0) begin
      sec--;
      ns += NS_SEC;
    end else begin
      ns = $urandom_range(NS_SEC, 32'hFFFF_FFFF);
    end
    sig_fields(b, o, stream, seq, sec, ns, late, e, 0);
  endfunction

  function automatic void sig_fields(ref byte unsigned b[$], input int o, input int stream,
                                     input int seq, input longint sec, input longint ns,
                                     input bit late, input int e, input bit bad_comp);
    logic [15:0] flags = {late, 1'b0, 1'b0, 5'd0, 4'(e), 4'h5};
    int flip = (comp_flip >= 0) ? comp_flip : $urandom_range(0, 15);
    logic [15:0] comp = ref_comp(sec, ns, late, e) ^ (bad_comp ? 16'(1 << flip) : 16'h0);
    b[o] = flags[15:8];
    b[o+1] = flags[7:0];
    b[o+2] = 8'(stream >> 8);
    b[o+3] = 8'(stream);
    for (int i = 0; i < 4; i++) b[o+4+i] = 8'(seq >> (24 - 8 * i));
    for (int i = 0; i < 6; i++) b[o+8+i] = 8'(sec >> (40 - 8 * i));
    for (int i = 0; i < 4; i++) b[o+14+i] = 8'(ns >> (24 - 8 * i));
    b[o+18] = comp[15:8];
    b[o+19] = comp[7:0];
  endfunction

  // an enabled candidate offset that fits a frame of length len, or -1
  function automatic int pick_offset(int len);
    int tries[$];
    for (int k = 0; k < 4; k++) begin
      if (cfg_now.cand_en[k] && cfg_now.cand_off[k] + 24 <= len) tries.push_back(k);
    end
    if (tries.size() == 0) return -1;
    if (sig_pick >= 0 && sig_pick inside {tries}) return cfg_now.cand_off[sig_pick];
    return cfg_now.cand_off[tries[$urandom_range(0, tries.size()-1)]];
  endfunction

  // append one frame; lane4 picks the start lane, gap counts characters after the terminate
  // end_char replaces the terminate when it is 0 to 255
  function automatic void add_frame(kind_e kind, int len, bit lane4, int gap, int end_char = -1);
    int start;
    int start_cycle;
    byte unsigned b[$];
    int o;
    longint arrival;
    start = position + gap;
    while (start % 8 != (lane4 ? 4 : 0)) start++;
    while (chars.size() < start) put(ctrl_char(GMII_IDLE));
    start_cycle = wire_base + start / 8;
    last_start_cycle = start_cycle;
    plan_time(start_cycle + 2);
    arrival = tl_ns[start_cycle];

    put(ctrl_char(GMII_START));
    for (int i = 0; i < 7; i++) put(data_char(i < 6 ? GMII_PREAMBLE : GMII_SFD));
    if (kind == F_PRE_VALUE) begin
      int at = chars.size() - 1 - $urandom_range(0, 6);
      chars[at].value ^= 8'h10;
    end
    if (kind == F_PRE_CUT) begin
      int at = $urandom_range(1, 7);
      chars[chars.size()-8+at] = ctrl_char(($urandom_range(0, 1) == 0) ? GMII_TERM : GMII_ERROR);
      position = chars.size();
      return;
    end

    for (int i = 0; i < len; i++) b.push_back(8'($urandom()));
    if (kind inside {F_SIG, F_DECOY, F_OLD_EPOCH, F_FAR, F_BAD_FCS, F_LONG, F_NS_BIG, F_SEC_WRAP,
                     F_FAR4})
    begin
      o = pick_offset(len);
      if (o >= 0) begin
        longint lat = $urandom_range(0, 3000);
        int e = tl_epoch[start_cycle];
        longint launch = arrival - lat;
        if (kind == F_FAR) begin
          lat = longint'($urandom_range(0, 5)) * NS_SEC + $urandom_range(0, 999_999_999);
          launch = arrival - lat;
          if (launch < 0) launch = 0;
        end
        // latencies from 4 s to just past 2^32 - 1 ns, many across five second boundaries
        if (kind == F_FAR4) begin
          lat = longint'($urandom_range(32'd4_000_000_000, 32'hFFFF_FFFF)) + $urandom_range(0, 1);
          launch = arrival - lat;
          if (launch < 0) launch = 0;
        end
        if (kind == F_OLD_EPOCH) begin
          e = (e + 15) % 16;
          launch = tl_old[start_cycle] - $urandom_range(0, 2000);
        end
        if (kind == F_SEC_WRAP) begin
          // seconds just below 2^48, a few seconds ahead of an arrival near zero
          sig_fields(b, o, $urandom_range(0, CFG.streams - 1), seq_next++,
                     longint'(64'hFFFF_FFFF_FFFF) - $urandom_range(0, 3),
                     $urandom_range(0, NS_SEC - 1), $urandom_range(0, 1), e, 0);
        end else if (kind == F_NS_BIG) begin
          sig_big_ns(b, o, $urandom_range(0, CFG.streams - 1), seq_next++, launch,
                     $urandom_range(0, 1), e);
        end else begin
          sig_bytes(b, o, $urandom_range(0, CFG.streams - 1), seq_next++, launch,
                    $urandom_range(0, 1), e, 0);
        end
        // a lower candidate with a near miss: bad compensation, future time or bad stream
        if (kind == F_DECOY) begin
          for (int k = 0; k < 4; k++) begin
            int d = cfg_now.cand_off[k];
            if (cfg_now.cand_en[k] && d + 24 <= len && (d + 20 <= o || d >= o + 20)) begin
              case ((decoy_pick >= 0) ? decoy_pick : $urandom_range(0, 6))
                0: sig_bytes(b, d, 7, seq_next++, launch, 0, e, 1);
                1: sig_bytes(b, d, 7, seq_next++, arrival + 5, 0, e, 0);
                2: sig_bytes(b, d, CFG.streams + 3, seq_next++, launch, 0, e, 0);
                3: sig_bytes(b, d, 9, seq_next++, launch, 0, (e + 7) % 16, 0);
                4: begin
                  sig_bytes(b, d, 9, seq_next++, launch, 0, e, 0);
                  b[d] |= 8'h02;
                end
                5: sig_big_ns(b, d, 9, seq_next++, launch, 0, e);
                default: begin
                  sig_bytes(b, d, 9, seq_next++, launch, 0, e, 0);
                  b[d+1] ^= 8'h01;
                end
              endcase
            end
          end
        end
      end
    end
    if (len >= 4) begin
      logic [31:0] fcs = ref_crc(b, len - 4);
      for (int i = 0; i < 4; i++) b[len-4+i] = fcs[8*i+:8];
      if (kind == F_BAD_FCS) b[$urandom_range(0, len - 1)] ^= 8'h01;
    end
    foreach (b[i]) put(data_char(b[i]));
    if (kind == F_CODE) begin
      int at = $urandom_range(1, len);
      char_t cut = ctrl_char(($urandom_range(0, 2) == 0) ? GMII_IDLE :
                             ($urandom_range(0, 1) == 0) ? GMII_ERROR : GMII_START);
      chars[chars.size()-1-len+at] = cut;
    end
    if (end_char >= 0) put(ctrl_char(8'(end_char)));
    else
      put(ctrl_char((kind == F_END_CUT) ? (($urandom_range(0, 1) == 0) ? GMII_IDLE : GMII_ERROR)
                    : GMII_TERM));
    position = chars.size();
  endfunction

  function automatic void add_random_frame(bit short_gaps);
    int pick = $urandom_range(0, 99);
    kind_e kind;
    int len;
    int gap = short_gaps ? $urandom_range(0, 6) : $urandom_range(0, 24);
    bit lane4 = $urandom_range(0, 1);
    len = $urandom_range(64, 200);
    if (pick < 40) kind = F_SIG;
    else if (pick < 48) kind = F_PLAIN;
    else if (pick < 54) kind = F_BAD_FCS;
    else if (pick < 60) begin
      kind = F_RUNT;
      len  = $urandom_range(0, 63);
    end else if (pick < 64) begin
      kind = F_LONG;
      len  = cfg_now.max_len - 2 + $urandom_range(0, 5);
    end else if (pick < 70) kind = F_CODE;
    else if (pick < 74) kind = F_PRE_VALUE;
    else if (pick < 78) kind = F_PRE_CUT;
    else if (pick < 90) kind = F_DECOY;
    else if (pick < 94) kind = F_FAR;
    else if (pick < 97) kind = F_OLD_EPOCH;
    else kind = F_NS_BIG;
    add_frame(kind, len, lane4, gap);
  endfunction

  // register bus
  task automatic reg_access(input logic [REG_ADDR_W-1:0] addr, input bit write,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output bit error);
    int waited = 0;
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.valid) begin
      @(negedge clk);
      waited++;
      if (waited > REG_TIMEOUT) begin
        $error("no response to %s of 0x%06x", write ? "write" : "read", addr);
        errors++;
        rdata = 'x;
        error = 1'b1;
        return;
      end
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_write(input int offset, input logic [31:0] value, input bit expect_error);
    logic [31:0] rdata;
    bit error;
    reg_access(BASE + REG_ADDR_W'(offset), 1, value, rdata, error);
    if (error !== expect_error) begin
      $error("write of 0x%0x to offset 0x%02x answered error %0b", value, offset, error);
      errors++;
    end
  endtask

  task automatic reg_read(input int offset, output logic [31:0] value, input bit expect_error);
    bit error;
    reg_access(BASE + REG_ADDR_W'(offset), 0, 0, value, error);
    if (error !== expect_error) begin
      $error("read of offset 0x%02x answered error %0b", offset, error);
      errors++;
    end
  endtask

  task automatic reg_expect(input int offset, input logic [31:0] value);
    logic [31:0] got;
    reg_read(offset, got, 0);
    if (got !== value) begin
      $error("offset 0x%02x reads 0x%08x, expected 0x%08x", offset, got, value);
      errors++;
    end
  endtask

  // an address of another unit gets no answer from the port
  task automatic reg_silent(input logic [REG_ADDR_W-1:0] addr, input bit write);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = 32'h1;
    @(negedge clk);
    reg_req = '0;
    repeat (20) begin
      if (reg_rsp.valid) begin
        $error("port answered 0x%06x", addr);
        errors++;
      end
      @(negedge clk);
    end
  endtask

  task automatic check_counters(string where);
    for (int c = 0; c < COUNTERS; c++) begin
      logic [31:0] low, high;
      reg_read(R_GOOD_FRAMES + 8 * c, low, 0);
      reg_read(R_GOOD_FRAMES + 8 * c + 4, high, 0);
      if ({high, low} !== model_count[c]) begin
        $error("%s: counter at 0x%02x is %0d, model %0d", where, R_GOOD_FRAMES + 8 * c,
               {high, low}, model_count[c]);
        errors++;
      end
    end
  endtask

  task automatic apply_settings(settings_t s);
    reg_write(R_CTRL, 32'(s.en), 0);
    for (int k = 0; k < 4; k++) reg_write(R_SIG_OFF0 + 4 * k, {16'd0, s.cand_en[k], 7'd0,
                                                                8'(s.cand_off[k])}, 0);
    reg_write(R_MAX_LEN, s.max_len, 0);
    reg_write(R_LAT_MAX, 32'(s.lat_max), 0);
    cfg_now = s;
  endtask

  function automatic settings_t directed_settings();
    settings_t s;
    s.en = 1;
    s.cand_en = 4'b0101;
    s.cand_off = '{14, 0, 42, 0};
    s.max_len = 9216;
    s.lat_max = 999_999_999;
    return s;
  endfunction

  function automatic settings_t random_settings();
    settings_t s;
    s.en = 1;
    s.cand_en = 4'($urandom_range(1, 15));
    foreach (s.cand_off[k]) s.cand_off[k] = 2 * $urandom_range(0, 127);
    if ($urandom_range(0, 1)) s.cand_off[0] = 14;
    s.max_len = ($urandom_range(0, 3) == 0) ? $urandom_range(64, 400) : 9216;
    s.lat_max = ($urandom_range(0, 3) == 0) ? 64'hFFFF_FFFF : 999_999_999;
    return s;
  endfunction

  // start a fresh stretch of chars a little ahead of the driver
  task automatic new_wire();
    wait (expected.size() == 0);
    repeat (40) @(negedge clk);
    chars = {};
    wire_base = cycle + 8;
    position = 0;
    changes = '{'{at: 0, s: cfg_now}};
    blind_cycle = -1;
  endtask

  task automatic run_wire();
    int last_cycle = wire_base + (chars.size() + 7) / 8;
    plan_time(last_cycle + 100);
    model_wire(wire_base);
    while (cycle < last_cycle + RX_REC_LATENCY + 20) @(negedge clk);
  endtask

  // tests
  task automatic test_registers();
    logic [31:0] value;
    bit error;
    reg_expect(R_CTRL, 0);
    reg_expect(R_SIG_OFF0, 0);
    reg_expect(R_MAX_LEN, 9216);
    reg_expect(R_LAT_MAX, 999_999_999);
    reg_write(R_SIG_OFF2, 32'h0000_8033, 1);
    reg_expect(R_SIG_OFF2, 0);
    reg_write(R_SIG_OFF2, 32'hFFFF_80FE, 0);
    reg_expect(R_SIG_OFF2, 32'h0000_80FE);
    reg_write(R_MAX_LEN, 63, 1);
    reg_write(R_MAX_LEN, 0, 1);
    reg_expect(R_MAX_LEN, 9216);
    reg_write(R_MAX_LEN, 16383, 0);
    reg_expect(R_MAX_LEN, 16383);
    reg_write(R_MAX_LEN, 64, 0);
    reg_expect(R_MAX_LEN, 64);
    // bits [31:14] are ignored, and bits [13:0] alone must be in range
    reg_write(R_MAX_LEN, 32'hFFFF_C000 | 32'd1500, 0);
    reg_expect(R_MAX_LEN, 1500);
    reg_write(R_MAX_LEN, 32'h0000_C03F, 1);
    reg_write(R_MAX_LEN, 32'h0001_4000, 1);
    reg_expect(R_MAX_LEN, 1500);
    reg_write(R_MAX_LEN, 64, 0);
    reg_write(R_LAT_MAX, 32'hFFFF_FFFF, 0);
    reg_expect(R_LAT_MAX, 32'hFFFF_FFFF);
    reg_write(R_CTRL, 32'hFFFF_FFFF, 0);
    reg_expect(R_CTRL, 1);
    reg_write(R_CTRL, 0, 0);
    foreach (model_count[c]) reg_write(R_GOOD_FRAMES + 8 * c, 1, 1);
    reg_write(R_NO_LATENCY + 4, 1, 1);
    reg_read(8'h1C, value, 1);
    reg_read(8'h88, value, 1);
    reg_read(8'hFC, value, 1);
    for (int offset = 'h1C; offset < 'h40; offset += 4) reg_read(offset, value, 1);
    reg_write(8'h3C, 1, 1);
    reg_access(BASE + 22'h2, 0, 0, value, error);
    if (!error) begin
      $error("unaligned read answered without error");
      errors++;
    end
    reg_silent(WIN_RX_BASE + REG_ADDR_W'(RX_PORT_STRIDE * (PORT + 1)), 0);
    reg_silent(WIN_RX_BASE, 1);
    reg_silent(WIN_RX_BASE + REG_ADDR_W'(R_CLEAR), 1);
    reg_silent(WIN_RX_STRM_BASE, 0);
  endtask

  // the terminate and the next start share words, at every lane pairing
  task automatic test_directed();
    apply_settings(directed_settings());
    new_wire();
    for (int gap = 0; gap < 12; gap++) begin
      add_frame(F_SIG, 64 + gap, 0, gap);
      add_frame(F_SIG, 64 + 2 * gap, 1, gap);
      add_frame(F_SIG, 64, 1, 0);
      add_frame(F_SIG, 65, 0, 0);
    end
    for (int len = 56; len < 72; len++) add_frame(F_SIG, len, len % 2, len % 3);
    add_frame(F_PRE_CUT, 0, 0, 0);
    add_frame(F_PRE_CUT, 0, 1, 0);
    add_frame(F_CODE, 100, 1, 1);
    for (int len = 64; len < 72; len++) begin
      add_frame(F_END_CUT, len, 0, 0);
      add_frame(F_SIG, 70, 1, 0);
      add_frame(F_DECOY, 200, len % 2, 0);
    end
    add_frame(F_SIG, 9216, 0, 3);
    add_frame(F_LONG, 9217, 1, 3);
    run_wire();
    check_counters("directed");
  endtask

  // past the 16,384-byte limit the port waits for the next start
  task automatic test_limit();
    new_wire();
    add_frame(F_LIMIT, 16384 + 37, 0, 0);
    add_frame(F_SIG, 80, 1, 0);
    add_frame(F_LIMIT, 16384, 1, 0);
    add_frame(F_SIG, 80, 0, 0);
    add_frame(F_LIMIT, 16383, 0, 0);
    add_frame(F_SIG, 120, 1, 5);
    run_wire();
    check_counters("limit");
  endtask

  task automatic test_random(int frames, bit short_gaps, bit with_steps);
    apply_settings(random_settings());
    new_wire();
    if (with_steps) begin
      for (int i = 1; i <= 3; i++) begin
        longint delta = ($urandom_range(0, 1) ? 1 : -1) * longint'($urandom_range(1, 50000)) * 1000;
        step_at[wire_base + i * frames * 6] = delta;
      end
    end
    for (int i = 0; i < frames; i++) add_random_frame(short_gaps);
    run_wire();
    check_counters("random");
  endtask

  logic [COUNTERS-1:0][63:0] preset;

  // presets go into the flops of each counter and its segment flags, which keep them after the
  // release
  event preset_force;
  event preset_release;
  for (genvar c = 0; c < COUNTERS; c++) begin : g_preset
    always @(preset_force) begin
      force dut.g_counter[c].u_counter.value = preset[c];
      force dut.g_counter[c].u_counter.full = {&preset[c][47:32], &preset[c][31:16]};
    end
    always @(preset_release) begin
      release dut.g_counter[c].u_counter.value;
      release dut.g_counter[c].u_counter.full;
    end
  end

  // The held high word follows the latest low-word read of either receive window. The byte counter
  // is forced to just below a carry into its high word, because reaching 2^32 bytes by frames
  // would take some 5 x 10^8 cycles. Dropper 0 is a stream figure read, 1 another port's counter
  // and 2 the jitter of the last stream.
  task automatic test_hold(int dropper);
    logic [31:0] low, high;
    logic [REG_ADDR_W-1:0] last_stream = WIN_RX_STRM_BASE + REG_ADDR_W'(RX_STRM_STRIDE * (CFG.streams - 1));
    longint unsigned start_bytes = (longint'(dropper) << 32) | 64'hFFFF_EC78;
    apply_settings(directed_settings());
    new_wire();
    foreach (model_count[c]) preset[c] = model_count[c];
    preset[1] = start_bytes;
    $assertkill(0, dut);
    ->preset_force;
    @(negedge clk);
    ->preset_release;
    @(negedge clk);
    $asserton(0, dut);
    foreach (model_count[c]) model_count[c] = preset[c];
    for (int i = 0; i < 12; i++) add_frame(F_PLAIN, 1000, 0, 0);
    fork
      run_wire();
      begin
        while (cycle != wire_base + 20) @(negedge clk);
        reg_read(R_GOOD_BYTES, low, 0);
        if (low !== start_bytes[31:0]) begin
          $error("low word 0x%08x before any frame, expected 0x%08x", low, start_bytes[31:0]);
          errors++;
        end
        while (cycle != wire_base + 1200) @(negedge clk);

        // none of these is a low-word read of a 64-bit counter or figure
        reg_read(R_CTRL, high, 0);
        reg_read(R_GOOD_FRAMES + 4, high, 0);
        reg_silent(WIN_RX_STRM_BASE + REG_ADDR_W'(RX_STRM_STRIDE * 5 + RS_LAT_MIN), 0);
        reg_silent(WIN_RX_STRM_BASE + REG_ADDR_W'(RX_STRM_STRIDE * 5 + RS_LAT_MAX), 0);
        reg_silent(WIN_RX_STRM_BASE + REG_ADDR_W'(RS_BYTES + 4), 0);
        reg_silent(WIN_RX_STRM_BASE + REG_ADDR_W'(RS_JITTER + 8), 0);
        reg_silent(WIN_RX_STRM_BASE + REG_ADDR_W'(RS_FRAMES), 1);
        reg_silent(WIN_RX_BASE + REG_ADDR_W'(R_GOOD_BYTES + 4), 0);
        reg_silent(WIN_RX_BASE + REG_ADDR_W'(RX_PORT_STRIDE * 5 + R_GOOD_BYTES), 0);
        reg_silent(WIN_RX_BASE + REG_ADDR_W'(R_CLEAR_COUNT), 0);
        reg_read(R_GOOD_BYTES + 4, high, 0);
        if (high !== 32'(dropper)) begin
          $error("high word 0x%08x not held from the low-word read, expected 0x%08x", high,
                 dropper);
          errors++;
        end
        reg_read(R_GOOD_BYTES + 4, high, 0);
        if (high !== 32'(dropper)) begin
          $error("high word 0x%08x not held after a high-word read", high);
          errors++;
        end

        case (dropper)
          0: reg_silent(WIN_RX_STRM_BASE + REG_ADDR_W'(RS_BYTES), 0);
          1: reg_silent(WIN_RX_BASE + REG_ADDR_W'(R_GOOD_BYTES), 0);
          default: reg_silent(last_stream + REG_ADDR_W'(RS_JITTER), 0);
        endcase
        reg_read(R_GOOD_BYTES + 4, high, 0);
        if (high !== 32'(dropper + 1)) begin
          $error("high word 0x%08x after another low-word read, expected the current 0x%08x",
                 high, dropper + 1);
          errors++;
        end
      end
    join
    check_counters($sformatf("hold %0d", dropper));
  endtask

  // a clear zeros the counters; a frame ending 64 cycles or more before it is not counted
  task automatic test_clear();
    int clear_cycle;
    apply_settings(directed_settings());
    new_wire();
    clear_cycle = wire_base + 127 + 70;
    count_from = clear_cycle + 1;
    foreach (model_count[c]) model_count[c] = 0;
    for (int i = 0; i < 20; i++) add_frame(F_SIG, 1000, i % 2, 3);
    fork
      run_wire();
      begin
        while (cycle != clear_cycle) @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end
    join
    count_from = 0;
    check_counters("clear");
  endtask

  // a port leaving reset within a frame ignores the rest of it
  task automatic test_reset();
    settings_t s = cfg_now;
    new_wire();
    add_frame(F_SIG, 3000, 0, 0);
    add_frame(F_SIG, 100, 1, 2);
    add_frame(F_SIG, 100, 0, 2);
    fork
      begin
        wait (cycle == wire_base + 100);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        apply_settings(s);
      end
    join
    foreach (model_count[c]) model_count[c] = 0;
    expected = {};
    // the first frame lost its start to the reset
    for (int p = 0; p < 8; p++) chars[p] = ctrl_char(GMII_IDLE);
    run_wire();
    check_counters("reset");
  endtask

  // A nanoseconds field of 10^9 or more fails a signature that passes every other check, and a
  // compensation word that differs in any one bit fails it.
  task automatic test_ns_big();
    settings_t s = directed_settings();
    s.cand_en = 4'b1111;
    s.cand_off = '{14, 0, 42, 100};
    apply_settings(s);
    new_wire();
    for (int i = 0; i < 24; i++) begin
      add_frame(F_NS_BIG, $urandom_range(130, 300), i % 2, i % 7);
      decoy_pick = 5;
      add_frame(F_DECOY, $urandom_range(130, 300), i % 3 == 0, 0);
      decoy_pick = -1;
      add_frame(F_SIG, 140, (i + 1) % 2, 1);
    end

    // every bit of the compensation word counts
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      decoy_pick = 0;
      comp_flip  = bit_index;
      sig_pick   = 3;
      add_frame(F_DECOY, 200, bit_index % 2, 2);
      add_frame(F_DECOY, 200, (bit_index + 1) % 2, 2);
    end
    decoy_pick = -1;
    comp_flip  = -1;
    sig_pick   = -1;
    run_wire();
    check_counters("ns_big");
  endtask

  // Settings change in the body of a long frame, which keeps the ones of its start word. Every
  // other start word lies well away from the writes, and a third of the changes clear EN.
  task automatic test_settings_change(int rounds);
    int write_at[$];
    settings_t write_cfg[$];
    apply_settings(random_settings());
    new_wire();
    for (int i = 0; i < rounds; i++) begin
      settings_t next = random_settings();
      next.en = ($urandom_range(0, 2) != 0);
      repeat ($urandom_range(2, 8)) add_random_frame($urandom_range(0, 1));
      add_frame(($urandom_range(0, 1) == 0) ? F_SIG : F_DECOY, $urandom_range(900, 2500),
                $urandom_range(0, 1), $urandom_range(0, 8));
      write_at.push_back(last_start_cycle + 20);
      write_cfg.push_back(next);
      changes.push_back('{at: last_start_cycle + 80, s: next});
      cfg_now = next;
    end
    repeat (6) add_random_frame(0);
    fork
      run_wire();
      begin
        foreach (write_at[i]) begin
          while (cycle < write_at[i]) @(negedge clk);
          apply_settings(write_cfg[i]);
          if (cycle >= write_at[i] + 60) begin
            $error("settings write %0d took until cycle %0d, past its long frame", i, cycle);
            errors++;
          end
        end
      end
    join
    check_counters("settings");
  endtask

  // Past the limit the next control character is dropped. A start in lane 4 of its word counts
  // when it was in lanes 0 to 3. After a cut by another control character, the rest of the word
  // is ignored, a start in lane 4 included.
  task automatic test_rules();
    byte unsigned cuts[4] = '{GMII_TERM, GMII_IDLE, GMII_ERROR, GMII_START};
    apply_settings(directed_settings());
    new_wire();
    // every kind of dropped character in every lane, a start in lane 4 among them
    for (int lane = 0; lane < 8; lane++) begin
      for (int lane4 = 0; lane4 < 2; lane4++) begin
        for (int cut = 0; cut < 4; cut++) begin
          // lane of the end character: (n + 4 x lane4) mod 8 for n frame bytes
          int len = 16384 + ((lane - 4 * lane4) % 8 + 8) % 8;
          add_frame(F_LIMIT, len, lane4, 3, cuts[cut]);
          add_frame(F_SIG, 80, 1, 0);
          add_frame(F_LIMIT, len + 8, lane4, 2, cuts[(cut + 1) % 4]);
          add_frame(F_SIG, 90, 0, 0);
        end
      end
    end
    for (int lane = 0; lane < 8; lane++) begin
      for (int lane4 = 0; lane4 < 2; lane4++) begin
        for (int cut = 1; cut < 4; cut++) begin
          int len = 64 + ((lane - 4 * lane4) % 8 + 8) % 8;
          add_frame(F_SIG, len, lane4, 1, cuts[cut]);
          add_frame(F_SIG, 72, 1, 0);
          add_frame(F_SIG, 75, 0, 0);
        end
        add_frame(F_SIG, 64 + ((lane - 4 * lane4) % 8 + 8) % 8, lane4, 1);
        add_frame(F_SIG, 72, 1, 0);
      end
    end
    for (int i = 0; i < 32; i++) begin
      add_frame(F_PRE_CUT, 0, i % 2, 0);
      add_frame(F_SIG, 70, 1, 0);
      add_frame(F_SIG, 70, 0, 0);
    end
    run_wire();
    check_counters("rules");
  endtask

  // A start in lane 4 of the first word after the release is not seen. EN is written in the
  // first cycle after the release, so the word's lane 0 is live.
  task automatic test_first_word();
    settings_t s;
    s.en = 1;
    s.cand_en = '0;
    s.cand_off = '{0, 0, 0, 0};
    s.max_len = R_MAX_LEN_RESET;
    s.lat_max = R_LAT_MAX_RESET;
    for (int variant = 0; variant < 4; variant++) begin
      int release_word = 30;
      new_wire();
      changes = '{'{at: 0, s: s}};
      blind_cycle = wire_base + release_word;
      position = 8 * release_word;
      case (variant)
        0: add_frame(F_PLAIN, 100, 1, 0);
        1: add_frame(F_PLAIN, 100, 0, 0);
        2: begin
          while (chars.size() < 8 * release_word + 2) put(ctrl_char(GMII_IDLE));
          put(ctrl_char(GMII_TERM));
          position = chars.size();
          add_frame(F_PLAIN, 100, 1, 0);
        end
        default: add_frame(F_PLAIN, 100, 1, 8);
      endcase
      add_frame(F_PLAIN, 90, 1, 0);
      add_frame(F_PLAIN, 80, 0, 3);
      while (cycle < wire_base + 10) @(negedge clk);
      rst_n = 1'b0;
      while (cycle < wire_base + release_word) @(negedge clk);
      rst_n = 1'b1;
      reg_req.valid = 1'b1;
      reg_req.write = 1'b1;
      reg_req.addr  = BASE + REG_ADDR_W'(R_CTRL);
      reg_req.wdata = 32'h1;
      @(negedge clk);
      reg_req = '0;
      cfg_now = s;
      foreach (model_count[c]) model_count[c] = 0;
      run_wire();
      check_counters($sformatf("first word %0d", variant));
    end
  endtask

  // a new wire steps the time line to the given time in ps, and its frames follow the step
  function automatic void step_to(longint ps);
    if (planned_until > wire_base + 100) begin
      $error("time line planned past the step at cycle %0d", wire_base + 100);
      errors++;
    end
    plan_time(wire_base + 99);
    step_at[wire_base+100] = ps - time_ps;
    position = 8 * 110;
  endfunction

  // A step takes the time line to about one second, and launch seconds just below 2^48 are a few
  // seconds ahead of it, so only a seconds difference without the 48-bit wrap is out of range.
  task automatic test_sec_wrap();
    settings_t s = directed_settings();
    s.lat_max = 64'hFFFF_FFFF;
    apply_settings(s);
    new_wire();
    step_to(64'd1_300_000_000_000);
    for (int i = 0; i < 16; i++) begin
      add_frame(F_SEC_WRAP, $urandom_range(64, 200), i % 2, $urandom_range(0, 8));
      add_frame(F_SIG, 90, (i + 1) % 2, 0);
      add_frame(F_FAR, 120, i % 2, 3);
    end
    run_wire();
    check_counters("sec_wrap");

    // five whole seconds apart, within 2^32 - 1 ns, from an arrival early in its second
    new_wire();
    step_to(64'd10_050_000_000_000);
    for (int i = 0; i < 40; i++) add_frame(F_FAR4, $urandom_range(64, 160), i % 2, i % 9);
    run_wire();
    check_counters("five seconds");
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    test_registers();
    if ($test$plusargs("quick")) begin
      test_directed();
      $display("records %0d of %0d, errors %0d", records_seen, records_expected, errors);
      $finish;
    end
    test_directed();
    test_limit();
    for (int i = 0; i < 4; i++) test_random(150, i % 2, 0);
    test_random(200, 1, 1);
    test_random(200, 0, 1);
    test_ns_big();
    test_rules();
    test_settings_change(12);
    for (int dropper = 0; dropper < 3; dropper++) test_hold(dropper);
    test_clear();
    test_reset();
    test_first_word();
    test_random(150, 1, 1);
    test_sec_wrap();
    $display("records %0d of %0d expected, counters %p", records_seen, records_expected,
             model_count);
    if (records_expected == 0) begin
      $error("no record was expected, so nothing was checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
