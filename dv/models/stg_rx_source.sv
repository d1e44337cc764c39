// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_rx_source_pkg;

  import stg_pkg::*;
  import stg_dv_pkg::*;
  import stg_link_pkg::*;

  // made-up frames on one receive port, placed ahead of the word being driven
  class stg_rx_source;
    int            port;
    stg_gmii_wire  channel;
    stg_rx_clock   clock;
    logic [31:0]   state;
    int            sent;

    function new(int port, stg_gmii_wire channel, stg_rx_clock clock, int seed);
      this.port = port;
      this.channel = channel;
      this.clock = clock;
      state = 32'(seed) * 32'h2545_F491 + 32'(port + 1) * 32'h9E37_79B9;
      if (state == 0) state = 1;
    endfunction

    function int draw(int range);
      state = xorshift32(state);
      return int'(draw_range(state, 0, 32'(range - 1)));
    endfunction

    // words placed ahead of the word now driven
    function longint ahead();
      return channel.last_word - channel.now_word;
    endfunction

    // start position for a lane: 0 or 4, or -1 for the first of either; the word after the next is
    // the first free one, because a test may place a frame after the wire has taken the next word
    function longint position(int lane, int gap);
      longint pos;
      pos = channel.start_position(8 * (channel.now_word + 2), gap, lane == 4);
      if (lane == 0 && pos % 8 == 4) pos += 4;
      return pos;
    endfunction

    // header, random payload and fcs, len counting the fcs
    function void random_frame(ref byte unsigned data[$], input int len);
      data.delete();
      data = '{8'h02, 8'h00, 8'h5E, 8'h30, 8'h00, 8'(port), 8'h02, 8'h00, 8'h5E, 8'h40, 8'h00, 8'(port), 8'h88, 8'hB5};
      while (data.size() < len - 4) data.push_back(8'(draw(256)));
      while (data.size() > len - 4) void'(data.pop_back());
    endfunction

    // a frame whose launch time lies latency_ns before its own arrival word
    function stg_link_frame send(int len, int sig_off, int stream, logic [31:0] seq, longint latency_ns,
                                 bit late = 0, int lane = -1, int gap = 5);
      longint pos;
      fixed_t launch;
      pos = position(lane, gap);
      launch = clock.arrival(pos / 8) - ns_fixed(latency_ns);
      return send_at(pos, len, sig_off, stream, seq, launch, clock.epoch_of(pos / 8), late);
    endfunction

    // a frame with a given launch time and epoch
    function stg_link_frame send_launch(int len, int sig_off, int stream, logic [31:0] seq, fixed_t launch,
                                        logic [3:0] epoch, bit late = 0, int lane = -1, int gap = 5);
      return send_at(position(lane, gap), len, sig_off, stream, seq, launch, epoch, late);
    endfunction

    function stg_link_frame send_at(longint pos, int len, int sig_off, int stream, logic [31:0] seq, fixed_t launch,
                                    logic [3:0] epoch, bit late);
      byte unsigned data[$];
      random_frame(data, len);
      if (sig_off >= 0) stamp_signature(data, sig_off, stream, seq, launch, epoch, late);
      seal_frame(data);
      sent++;
      return channel.place("source", data, pos);
    endfunction

    // frame bytes as given, fcs included
    function stg_link_frame send_bytes(const ref byte unsigned data[$], input int lane = -1, input int gap = 5,
                                       input int cut_at = -1, input int error_at = -1);
      sent++;
      return channel.place("source", data, position(lane, gap), cut_at, GMII_IDLE, error_at);
    endfunction
  endclass

endpackage
