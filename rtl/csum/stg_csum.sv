module stg_csum
  import stg_pkg::*;
#(
    // the same in every build, kept for the common parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned LINE_BYTES = LINE_DATA_W / 8,
    localparam int unsigned LINE_WORDS = LINE_DATA_W / 16
) (
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input logic                       in_first,
    input logic                       in_last,
    input logic     [     LINE_W-1:0] in_index,
    input logic     [LINE_DATA_W-1:0] in_data,
    input logic     [ LINE_BYTES-1:0] in_keep,
    input logic     [ LINE_WORDS-1:0] in_ipv4_words,
    input logic     [ LINE_WORDS-1:0] in_udp_words,
    input logic     [ LINE_WORDS-1:0] in_pseudo_words,
    input logic                       in_hold_ipv4,
    input logic                       in_hold_udp,
    input stg_rec_t                   in_rec,
    input logic     [            3:0] in_ipv4_pos,
    input logic     [            3:0] in_udp_pos,

    output logic      line_valid,
    output stg_line_t line,
    output logic      rec_valid,
    output stg_rec_t  rec,
    output logic      tt_done
);

  localparam int unsigned HELD = 2;
  localparam int unsigned LINES_W = LINE_W + 1;

  // held lines carrying checksum fields
  logic [      HELD-1:0]                  held_valid;
  logic [      HELD-1:0][LINE_DATA_W-1:0] held_data;
  logic [      HELD-1:0][     LINE_W-1:0] held_index;
  logic [      HELD-1:0][ LINE_BYTES-1:0] held_keep;
  logic [      HELD-1:0]                  held_ipv4;
  logic [      HELD-1:0]                  held_udp;
  logic                                   in_hold;

  // sum pipeline
  logic [LINE_WORDS-1:0][           15:0] word;
  logic [LINE_WORDS-1:0][           16:0] udp_term;
  logic [           3:0]                  proto_pos;
  logic [LINE_WORDS-1:0][           15:0] ipv4_term;
  logic                                   s1_valid;
  logic                                   s1_first;
  logic                                   s1_last;
  logic [           1:0][           18:0] s1_udp;
  logic [           1:0][           17:0] s1_ipv4;
  logic [          31:0]                  udp_acc;
  logic [          23:0]                  ipv4_acc;
  logic                                   sums_done;
  logic [          15:0]                  udp_csum;
  logic [          15:0]                  ipv4_csum;
  logic                                   write_first;
  logic                                   write_second;
  logic                                   push_rec;
  logic [      LINE_W:0]                  written;

  function automatic logic [LINES_W-1:0] frame_lines(logic [LEN_W-1:0] len);
    return LINES_W'(({1'b0, len} + (LEN_W + 1)'(LINE_BYTES - 1 - 4)) >> 4);
  endfunction

  function automatic logic [15:0] fold(logic [31:0] sum);
    logic [16:0] half;
    half = {1'b0, sum[15:0]} + {1'b0, sum[31:16]};
    return half[15:0] + {15'h0000, half[16]};
  endfunction

  function automatic logic [LINE_DATA_W-1:0] patch(
      logic [LINE_DATA_W-1:0] data, logic [LINE_BYTES-1:0] keep, logic ipv4, logic [3:0] ipv4_pos,
      logic [15:0] ipv4_value, logic udp, logic [3:0] udp_pos, logic [15:0] udp_value);
    logic [LINE_DATA_W-1:0] result;
    result = data;
    if (ipv4) begin
      result[8*ipv4_pos+:16] = {ipv4_value[7:0], ipv4_value[15:8]};
    end
    if (udp) begin
      result[8*udp_pos+:16] = {udp_value[7:0], udp_value[15:8]};
    end
    for (int j = 0; j < LINE_BYTES; j++) begin
      if (!keep[j]) begin
        result[8*j+:8] = 8'h00;
      end
    end
    return result;
  endfunction

  // The pseudo-header word at offset 8 of the ipv4 header carries the ttl beside the protocol,
  // and only its low byte is summed. No line flag marks it, so it is found by its position, two
  // bytes before the ipv4 checksum field.
  assign proto_pos = in_ipv4_pos - 4'd2;

  // big-endian words, weighted for the udp sum (the udp length word counts twice)
  always_comb begin
    for (int m = 0; m < LINE_WORDS; m++) begin
      word[m] = {in_data[16*m+:8], in_data[16*m+8+:8]};
      ipv4_term[m] = in_ipv4_words[m] ? word[m] : 16'h0000;
      if (in_udp_words[m] && in_pseudo_words[m]) begin
        udp_term[m] = {word[m], 1'b0};
      end else if (in_pseudo_words[m] && (4'(2 * m) == proto_pos)) begin
        udp_term[m] = {9'h000, word[m][7:0]};
      end else if (in_udp_words[m] || in_pseudo_words[m]) begin
        udp_term[m] = {1'b0, word[m]};
      end else begin
        udp_term[m] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      sums_done <= 1'b0;
      write_first <= 1'b0;
      write_second <= 1'b0;
      push_rec <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      sums_done <= s1_valid && s1_last;
      write_first <= sums_done;
      write_second <= write_first;
      push_rec <= write_second;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_first <= in_first;
      s1_last  <= in_last;
      for (int h = 0; h < 2; h++) begin
        logic [18:0] udp_half;
        logic [17:0] ipv4_half;
        udp_half  = '0;
        ipv4_half = '0;
        for (int m = 4 * h; m < 4 * h + 4; m++) begin
          udp_half += 19'(udp_term[m]);
          ipv4_half += 18'(ipv4_term[m]);
        end
        s1_udp[h]  <= udp_half;
        s1_ipv4[h] <= ipv4_half;
      end
    end
    if (s1_valid) begin
      udp_acc  <= (s1_first ? 32'h0 : udp_acc) + 32'(s1_udp[0]) + 32'(s1_udp[1]);
      ipv4_acc <= (s1_first ? 24'h0 : ipv4_acc) + 24'(s1_ipv4[0]) + 24'(s1_ipv4[1]);
    end
    if (sums_done) begin
      logic [15:0] udp_value;
      udp_value = ~fold(udp_acc);
      udp_csum  <= (udp_value == 16'h0000) ? 16'hFFFF : udp_value;
      ipv4_csum <= ~fold(32'(ipv4_acc));
    end
  end

  // staging writes, checksum lines last
  assign in_hold = in_hold_ipv4 || in_hold_udp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
      rec_valid <= 1'b0;
      tt_done <= 1'b0;
      held_valid <= '0;
      written <= '0;
    end else begin
      line_valid <= 1'b0;
      rec_valid <= 1'b0;
      tt_done <= 1'b0;
      if (in_valid && in_first) begin
        written <= '0;
      end
      if (in_valid && !in_hold) begin
        line_valid <= 1'b1;
      end else if (write_first && held_valid[0]) begin
        line_valid <= 1'b1;
      end else if (write_second && held_valid[1]) begin
        line_valid <= 1'b1;
      end
      if (line_valid) begin
        written <= written + 1'b1;
      end
      if (in_valid && in_hold) begin
        if (!held_valid[0]) begin
          held_valid[0] <= 1'b1;
        end else begin
          held_valid[1] <= 1'b1;
        end
      end
      if (push_rec) begin
        rec_valid <= 1'b1;
        tt_done <= !in_rec.be;
        held_valid <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_hold) begin
      line.be   <= in_rec.be;
      line.line <= in_rec.start + in_index;
      line.data <= in_data;
    end else if (write_first && held_valid[0]) begin
      line.be <= in_rec.be;
      line.line <= in_rec.start + held_index[0];
      line.data <= patch(
          held_data[0],
          held_keep[0],
          held_ipv4[0],
          in_ipv4_pos,
          ipv4_csum,
          held_udp[0],
          in_udp_pos,
          udp_csum
      );
    end else if (write_second && held_valid[1]) begin
      line.be <= in_rec.be;
      line.line <= in_rec.start + held_index[1];
      line.data <= patch(
          held_data[1],
          held_keep[1],
          held_ipv4[1],
          in_ipv4_pos,
          ipv4_csum,
          held_udp[1],
          in_udp_pos,
          udp_csum
      );
    end
    if (in_valid && in_hold) begin
      for (int h = 0; h < HELD; h++) begin
        if ((h == 0) ? !held_valid[0] : held_valid[0]) begin
          held_data[h]  <= in_data;
          held_index[h] <= in_index;
          held_keep[h]  <= in_keep;
          held_ipv4[h]  <= in_hold_ipv4;
          held_udp[h]   <= in_hold_udp;
        end
      end
    end
    if (push_rec) begin
      rec <= in_rec;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  logic tail_busy;
  assign tail_busy = (s1_valid && s1_last) || sums_done || write_first || write_second || push_rec;

  no_line_during_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> !tail_busy)
  else $error("stg_csum: line of the next frame before the record of the last");

  two_held_lines_at_most :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_hold |-> !held_valid[1])
  else $error("stg_csum: third checksum line in one frame");

  line_in_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> 32'(in_index) < 32'(frame_lines(in_rec.len)))
  else $error("stg_csum: line %0d past the reservation", in_index);

  lines_written_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |-> written == frame_lines(rec.len))
  else $error("stg_csum: %0d lines written for a frame of %0d", written, frame_lines(rec.len));

  record_after_last_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |-> !line_valid)
  else $error("stg_csum: record in the cycle of a line write");

  write_and_hold_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_hold |-> !(write_first && held_valid[0]) && !(write_second && held_valid[1]))
  else $error("stg_csum: held line write collides with a passing line");

  record_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |=> !rec_valid)
  else $error("stg_csum: record held for two cycles");
`endif
// verilog_format: on

endmodule
