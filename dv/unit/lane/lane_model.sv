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

  // expected bytes 0 .. len-5 of a frame built from a job, its template copy and layout
  function automatic bytes_t build(stg_job_t job, bit [7:0] tmpl[128], layout_t layout);
    bytes_t       frame;
    bit     [7:0] head     [256];
    int           body;
    int           head_end;
    body  = int'(job.len) - 4;
    frame = new[body];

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

    // template, then fields, lengths and signature, later ones on top
    for (int i = 0; i < 256; i++) begin
      head[i] = (i < 128) ? tmpl[i] : 8'h00;
    end
    for (int k = 0; k < MODS; k++) begin
      if (layout.mod_en[k]) begin
        int width;
        width = int'(layout.mod_width_m1[k]) + 1;
        for (int d = 0; d < width; d++) begin
          head[int'(layout.mod_off[k])+d] = job.field[k][8*(width-1-d)+:8];
        end
      end
    end
    if (layout.flags[FLAG_IPV4]) begin
      bit [15:0] value;
      value = 16'(body - int'(layout.ipv4_off));
      head[layout.ipv4_off+2] = value[15:8];
      head[layout.ipv4_off+3] = value[7:0];
    end
    if (layout.flags[FLAG_UDP_LEN]) begin
      bit [15:0] value;
      value = 16'(body - int'(layout.udp_off));
      head[layout.udp_off+4] = value[15:8];
      head[layout.udp_off+5] = value[7:0];
    end
    if (layout.flags[FLAG_SIG]) begin
      bit [15:0] flags;
      int        s;
      s = layout.sig_off;
      flags = 16'h0005;
      flags[14] = job.be;
      flags[13] = job.ts_flag;
      head[s] = flags[15:8];
      head[s+1] = flags[7:0];
      head[s+2] = 8'(job.stream >> 8);
      head[s+3] = job.stream[7:0];
      for (int d = 0; d < 4; d++) begin
        head[s+4+d] = job.seq[8*(3-d)+:8];
      end
      for (int d = 8; d < 20; d++) begin
        head[s+d] = 8'h00;
      end
    end
    head_end = (int'(layout.hdr_len) < body) ? int'(layout.hdr_len) : body;
    for (int i = 0; i < head_end; i++) begin
      frame[i] = head[i];
    end

    // checksums over big-endian words, bytes past the end read as zero, both summed before
    // either is placed
    begin
      bit              [ 7:0] padded    [];
      longint unsigned        ipv4_sum;
      longint unsigned        udp_sum;
      bit              [15:0] ipv4_csum;
      bit              [15:0] udp_csum;
      int                     ip;
      int                     up;
      ip = layout.ipv4_off;
      up = layout.udp_off;
      padded = new[body + 256];
      for (int i = 0; i < body + 256; i++) begin
        padded[i] = (i < body) ? frame[i] : 8'h00;
      end
      ipv4_sum = 0;
      for (int k = 0; k < 10; k++) begin
        if (k != 5) begin
          ipv4_sum += {padded[ip+2*k], padded[ip+2*k+1]};
        end
      end
      ipv4_csum = ~ones_fold(ipv4_sum);
      udp_sum   = 17;
      for (int k = 0; k < 4; k++) begin
        udp_sum += {padded[ip+12+2*k], padded[ip+13+2*k]};
      end
      udp_sum += {padded[up+4], padded[up+5]};
      for (int pos = up; pos < body; pos += 2) begin
        if (pos != up + 6) begin
          udp_sum += {padded[pos], padded[pos+1]};
        end
      end
      udp_csum = ~ones_fold(udp_sum);
      if (udp_csum == 16'h0000) begin
        udp_csum = 16'hFFFF;
      end
      if (layout.flags[FLAG_IPV4]) begin
        if (ip + 10 < body) frame[ip+10] = ipv4_csum[15:8];
        if (ip + 11 < body) frame[ip+11] = ipv4_csum[7:0];
      end
      if (layout.flags[FLAG_UDP_CSUM]) begin
        if (up + 6 < body) frame[up+6] = udp_csum[15:8];
        if (up + 7 < body) frame[up+7] = udp_csum[7:0];
      end
    end
    return frame;
  endfunction

endpackage
