package lane_model_pkg;

  import stg_pkg::*;

  typedef bit [7:0] bytes_t[];

  typedef struct {
    bit [7:0] hdr_len;
    bit [7:0] ipv4_off;
    bit [7:0] udp_off;
    bit [7:0] sig_off;
    bit [3:0] flags;
    bit       mod_en[MODS];
    bit [1:0] mod_width_m1[MODS];
    bit [6:0] mod_off[MODS];
  } layout_t;

  localparam int FLAG_IPV4 = 0;
  localparam int FLAG_UDP_LEN = 1;
  localparam int FLAG_UDP_CSUM = 2;
  localparam int FLAG_SIG = 3;

  function automatic int prbs_order(stg_pay_mode_e mode);
    case (mode)
      PAY_PRBS7: return 7;
      PAY_PRBS15: return 15;
      PAY_PRBS23: return 23;
      default: return 31;
    endcase
  endfunction

  function automatic int prbs_tap(stg_pay_mode_e mode);
    case (mode)
      PAY_PRBS7: return 6;
      PAY_PRBS15: return 14;
      PAY_PRBS23: return 18;
      default: return 28;
    endcase
  endfunction

  function automatic bit [15:0] ones_fold(longint unsigned sum);
    while (sum > 64'hFFFF) begin
      sum = (sum & 64'hFFFF) + (sum >> 16);
    end
    return sum[15:0];
  endfunction

  // writes value as width bytes, most significant first, and drops bytes past the frame end
  function automatic void put_be(ref bytes_t frame, input int pos, input bit [31:0] value,
                                 input int width);
    for (int d = 0; d < width; d++) begin
      if (pos + d < frame.size()) begin
        frame[pos+d] = value[8*(width-1-d)+:8];
      end
    end
  endfunction

  // bytes past the frame end read as zero
  function automatic bit [15:0] get_word(bytes_t frame, int pos);
    bit [7:0] high;
    bit [7:0] low;
    high = (pos < frame.size()) ? frame[pos] : 8'h00;
    low  = (pos + 1 < frame.size()) ? frame[pos+1] : 8'h00;
    return {high, low};
  endfunction

  // expected bytes 0 .. len-5 of a frame built from a job, its template copy and layout
  function automatic bytes_t build(stg_job_t job, bit [7:0] tmpl[128], layout_t layout);
    bytes_t frame;
    int     body;
    int     ip;
    int     up;
    int     s;
    body  = int'(job.len) - 4;
    frame = new[body];
    ip    = int'(layout.ipv4_off);
    up    = int'(layout.udp_off);
    s     = int'(layout.sig_off);

    // payload over the whole frame
    case (job.pay_mode)
      PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31: begin
        int        order;
        int        tap;
        bit [31:0] state;
        bit        next_bit;
        order = prbs_order(job.pay_mode);
        tap   = prbs_tap(job.pay_mode);
        state = 32'(job.prbs) & ((32'd1 << order) - 1);
        for (int k = 0; k < 8 * body; k++) begin
          next_bit = state[order-1] ^ state[tap-1];
          state = ((state << 1) | 32'(next_bit)) & ((32'd1 << order) - 1);
          if (k % 8 == 0) begin
            frame[k/8] = 8'h00;
          end
          frame[k/8][k%8] = next_bit;
        end
      end
      PAY_INCR: begin
        for (int i = 0; i < body; i++) begin
          frame[i] = 8'(i % 256);
        end
      end
      PAY_FIXED: begin
        for (int i = 0; i < body; i++) begin
          frame[i] = job.pay_word[8*(i%4)+:8];
        end
      end
      default: begin
        for (int i = 0; i < body; i++) begin
          frame[i] = 8'h00;
        end
      end
    endcase

    // template header
    for (int i = 0; i < int'(layout.hdr_len) && i < body; i++) begin
      frame[i] = tmpl[i];
    end

    // modifier fields
    for (int k = 0; k < MODS; k++) begin
      if (layout.mod_en[k]) begin
        put_be(frame, int'(layout.mod_off[k]), job.field[k], int'(layout.mod_width_m1[k]) + 1);
      end
    end

    // lengths
    if (layout.flags[FLAG_IPV4]) begin
      put_be(frame, ip + 2, 32'(body - ip), 2);
    end
    if (layout.flags[FLAG_UDP_LEN]) begin
      put_be(frame, up + 4, 32'(body - up), 2);
    end

    // signature placeholders
    if (layout.flags[FLAG_SIG]) begin
      bit [15:0] flags;
      flags = 16'h0005;
      flags[14] = job.be;
      flags[13] = job.ts_flag;
      put_be(frame, s, {flags, 16'(job.stream)}, 4);
      put_be(frame, s + 4, job.seq, 4);
      for (int d = 8; d < 20; d += 4) begin
        put_be(frame, s + d, 32'h0, 4);
      end
    end

    // checksums, both summed before either is placed
    begin
      longint unsigned        ipv4_sum;
      longint unsigned        udp_sum;
      bit              [15:0] ipv4_csum;
      bit              [15:0] udp_csum;
      ipv4_sum = 0;
      for (int k = 0; k < 10; k++) begin
        if (k != 5) begin
          ipv4_sum += get_word(frame, ip + 2 * k);
        end
      end
      ipv4_csum = ~ones_fold(ipv4_sum);

      udp_sum   = 0;
      for (int k = 0; k < 4; k++) begin
        udp_sum += get_word(frame, ip + 12 + 2 * k);
      end
      udp_sum += get_word(frame, ip + 8) & 16'h00FF;
      udp_sum += get_word(frame, up + 4);
      for (int pos = up; pos < body; pos += 2) begin
        if (pos != up + 6) begin
          udp_sum += get_word(frame, pos);
        end
      end
      udp_csum = ~ones_fold(udp_sum);
      if (udp_csum == 16'h0000) begin
        udp_csum = 16'hFFFF;
      end

      if (layout.flags[FLAG_IPV4]) begin
        put_be(frame, ip + 10, 32'(ipv4_csum), 2);
      end
      if (layout.flags[FLAG_UDP_CSUM]) begin
        put_be(frame, up + 6, 32'(udp_csum), 2);
      end
    end
    return frame;
  endfunction

endpackage
