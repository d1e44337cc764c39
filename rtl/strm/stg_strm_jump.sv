module stg_strm_jump
  import stg_pkg::*;
  import stg_prbs_jump_table::*;
#(
    parameter int unsigned BITS_PER_CYCLE = 3,
    localparam int unsigned CYCLES = (JUMP_BITS + BITS_PER_CYCLE - 1) / BITS_PER_CYCLE
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [       1:0] order,
    input  logic [PRBS_W-1:0] offset,
    output logic              out_valid,
    output logic [PRBS_W-1:0] state
);

  logic [  CYCLES:0]             valid_q;
  logic [CYCLES-1:0][       1:0] order_q;
  logic [CYCLES-1:0][PRBS_W-1:0] offset_q;
  logic [  CYCLES:0][PRBS_W-1:0] state_q;

  function automatic logic [PRBS_W-1:0] seed(logic [1:0] order_index);
    case (order_index)
      2'd0: return PRBS_W'(7'h7F);
      2'd1: return PRBS_W'(15'h7FFF);
      2'd2: return PRBS_W'(23'h7F_FFFF);
      default: return {PRBS_W{1'b1}};
    endcase
  endfunction

  assign valid_q[0]  = in_valid;
  assign order_q[0]  = order;
  assign offset_q[0] = offset;
  assign state_q[0]  = seed(order);

  for (genvar c = 0; c < CYCLES; c++) begin : g_cycle
    logic [BITS_PER_CYCLE:0][PRBS_W-1:0] chain;

    assign chain[0] = state_q[c];

    for (genvar i = 0; i < BITS_PER_CYCLE; i++) begin : g_bit
      localparam int unsigned BIT = c * BITS_PER_CYCLE + i;

      if (BIT < JUMP_BITS) begin : g_used
        logic [JUMP_ORDERS-1:0][PRBS_W-1:0] image;

        for (genvar o = 0; o < JUMP_ORDERS; o++) begin : g_order
          for (genvar r = 0; r < PRBS_W; r++) begin : g_row
            assign image[o][r] = ^(PRBS_JUMP[o][BIT][r] & chain[i]);
          end
        end

        assign chain[i+1] = offset_q[c][BIT] ? image[order_q[c]] : chain[i];
      end else begin : g_spare
        assign chain[i+1] = chain[i];
      end
    end

    always_ff @(posedge clk) begin
      state_q[c+1] <= chain[BITS_PER_CYCLE];
    end

    if (c + 1 < CYCLES) begin : g_carry
      always_ff @(posedge clk) begin
        order_q[c+1]  <= order_q[c];
        offset_q[c+1] <= offset_q[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[c+1] <= 1'b0;
      end else begin
        valid_q[c+1] <= valid_q[c];
      end
    end
  end

  assign out_valid = valid_q[CYCLES];
  assign state = state_q[CYCLES];

`ifndef SYNTHESIS
  // every jump matrix is invertible, so a seeded register never reaches zero
  state_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (state != '0) && !$isunknown(
      state
  ))
  else $error("stg_strm_jump: zero or unknown state");

  input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({order, offset}))
  else $error("stg_strm_jump: unknown input");
`endif

endmodule
