module stg_pay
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

    input logic                            in_valid,
    input logic                            in_first,
    input logic                            in_last,
    input logic          [     LINE_W-1:0] in_index,
    input logic          [LINE_DATA_W-1:0] in_data,
    input logic          [ LINE_BYTES-1:0] in_head,
    input logic          [ LINE_BYTES-1:0] in_keep,
    input logic          [ LINE_WORDS-1:0] in_ipv4_words,
    input logic          [ LINE_WORDS-1:0] in_udp_words,
    input logic          [ LINE_WORDS-1:0] in_pseudo_words,
    input logic                            in_hold_ipv4,
    input logic                            in_hold_udp,
    input stg_rec_t                        in_rec,
    input stg_pay_mode_e                   in_pay_mode,
    input logic          [     PRBS_W-1:0] in_prbs,
    input logic          [           31:0] in_pay_word,
    input logic          [            3:0] in_ipv4_pos,
    input logic          [            3:0] in_udp_pos,

    output logic                       out_valid,
    output logic                       out_first,
    output logic                       out_last,
    output logic     [     LINE_W-1:0] out_index,
    output logic     [LINE_DATA_W-1:0] out_data,
    output logic     [ LINE_BYTES-1:0] out_keep,
    output logic     [ LINE_WORDS-1:0] out_ipv4_words,
    output logic     [ LINE_WORDS-1:0] out_udp_words,
    output logic     [ LINE_WORDS-1:0] out_pseudo_words,
    output logic                       out_hold_ipv4,
    output logic                       out_hold_udp,
    output stg_rec_t                   out_rec,
    output logic     [            3:0] out_ipv4_pos,
    output logic     [            3:0] out_udp_pos
);

  typedef logic [LINE_DATA_W-1:0][PRBS_W-1:0] out_matrix_t;
  typedef logic [PRBS_W-1:0][PRBS_W-1:0] state_matrix_t;

  // each output and state bit as the xor mask of the start state, over one line of steps
  function automatic out_matrix_t prbs_out_matrix(int unsigned order, int unsigned tap);
    logic        [PRBS_W-1:0][PRBS_W-1:0] state;
    logic        [PRBS_W-1:0]             feedback;
    out_matrix_t                          result;
    state = '0;
    for (int unsigned i = 0; i < order; i++) begin
      state[i][i] = 1'b1;
    end
    for (int unsigned k = 0; k < LINE_DATA_W; k++) begin
      feedback = state[order-1] ^ state[tap-1];
      for (int unsigned i = order - 1; i > 0; i--) begin
        state[i] = state[i-1];
      end
      state[0]  = feedback;
      result[k] = feedback;
    end
    return result;
  endfunction

  function automatic state_matrix_t prbs_state_matrix(int unsigned order, int unsigned tap);
    logic [PRBS_W-1:0][PRBS_W-1:0] state;
    logic [PRBS_W-1:0]             feedback;
    state = '0;
    for (int unsigned i = 0; i < order; i++) begin
      state[i][i] = 1'b1;
    end
    for (int unsigned k = 0; k < LINE_DATA_W; k++) begin
      feedback = state[order-1] ^ state[tap-1];
      for (int unsigned i = order - 1; i > 0; i--) begin
        state[i] = state[i-1];
      end
      state[0] = feedback;
    end
    return state;
  endfunction

  localparam int unsigned ORDERS = 4;
  localparam int unsigned PRBS_ORDER[ORDERS] = '{7, 15, 23, 31};
  localparam int unsigned PRBS_TAP[ORDERS] = '{6, 14, 18, 28};

  localparam out_matrix_t OUT_MATRIX[ORDERS] = '{
      prbs_out_matrix(PRBS_ORDER[0], PRBS_TAP[0]),
      prbs_out_matrix(PRBS_ORDER[1], PRBS_TAP[1]),
      prbs_out_matrix(PRBS_ORDER[2], PRBS_TAP[2]),
      prbs_out_matrix(PRBS_ORDER[3], PRBS_TAP[3])
  };

  localparam state_matrix_t STATE_MATRIX[ORDERS] = '{
      prbs_state_matrix(PRBS_ORDER[0], PRBS_TAP[0]),
      prbs_state_matrix(PRBS_ORDER[1], PRBS_TAP[1]),
      prbs_state_matrix(PRBS_ORDER[2], PRBS_TAP[2]),
      prbs_state_matrix(PRBS_ORDER[3], PRBS_TAP[3])
  };

  logic [     PRBS_W-1:0] state_q;
  logic [     PRBS_W-1:0] state_now;
  logic [            1:0] order_sel;
  logic [LINE_DATA_W-1:0] prbs_bits;
  logic [     PRBS_W-1:0] state_next;
  logic [LINE_DATA_W-1:0] payload;

  // prbs, one line of steps a cycle
  assign state_now = in_first ? in_prbs : state_q;
  assign order_sel = in_pay_mode[1:0];

  always_comb begin
    prbs_bits  = '0;
    state_next = '0;
    for (int o = 0; o < ORDERS; o++) begin
      if (32'(order_sel) == o) begin
        for (int k = 0; k < LINE_DATA_W; k++) begin
          prbs_bits[k] = ^(OUT_MATRIX[o][k] & state_now);
        end
        for (int i = 0; i < PRBS_W; i++) begin
          state_next[i] = ^(STATE_MATRIX[o][i] & state_now);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      state_q <= state_next;
    end
  end

  // payload by mode
  always_comb begin
    case (in_pay_mode)
      PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31: payload = prbs_bits;
      PAY_INCR: begin
        for (int j = 0; j < LINE_BYTES; j++) begin
          payload[8*j+:8] = {in_index[3:0], 4'(j)};
        end
      end
      PAY_FIXED: payload = {(LINE_DATA_W / 32) {in_pay_word}};
      default: payload = '0;
    endcase
  end

  // merge under the header, clear past the frame end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int j = 0; j < LINE_BYTES; j++) begin
        if (!in_keep[j]) begin
          out_data[8*j+:8] <= 8'h00;
        end else if (in_head[j]) begin
          out_data[8*j+:8] <= in_data[8*j+:8];
        end else begin
          out_data[8*j+:8] <= payload[8*j+:8];
        end
      end
      out_first <= in_first;
      out_last <= in_last;
      out_index <= in_index;
      out_keep <= in_keep;
      out_ipv4_words <= in_ipv4_words;
      out_udp_words <= in_udp_words;
      out_pseudo_words <= in_pseudo_words;
      out_hold_ipv4 <= in_hold_ipv4;
      out_hold_udp <= in_hold_udp;
      if (in_first) begin
        out_rec <= in_rec;
        out_ipv4_pos <= in_ipv4_pos;
        out_udp_pos <= in_udp_pos;
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  lines_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_first |-> in_index == $past(in_index) + 1'b1)
  else $error("stg_pay: line %0d out of sequence", in_index);

  first_line_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first |-> in_index == '0)
  else $error("stg_pay: first line index %0d", in_index);

  frame_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_first |-> $stable({in_rec, in_pay_mode, in_prbs, in_pay_word, in_ipv4_pos, in_udp_pos}))
  else $error("stg_pay: frame settings changed inside a frame");

  mode_defined :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_pay_mode inside {PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31,
                                           PAY_INCR, PAY_FIXED})
  else $error("stg_pay: undefined payload mode");
`endif
// verilog_format: on

endmodule
