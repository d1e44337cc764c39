module stg_strm_rand (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic [31:0] x,
    input  logic [31:0] min,
    input  logic [32:0] range,
    output logic [31:0] value
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned X_BYTES = 4;
  localparam int unsigned RANGE_BYTES = 4;
  localparam int unsigned TERMS = X_BYTES * RANGE_BYTES;
  localparam int unsigned CARRY_W = $clog2(TERMS);

  // Byte by byte partial products keep the first stage short, because x leaves its register
  // with a high fan-out. A range of 2^32 draws x itself.
  logic [       31:0]                                min_1;
  logic [       31:0]                                x_1;
  logic                                              full_1;
  logic [X_BYTES-1:0][RANGE_BYTES-1:0][2*BYTE_W-1:0] partial;

  always_ff @(posedge clk) begin
    min_1 <= min;
    x_1 <= x;
    full_1 <= range[32];
    for (int j = 0; j < X_BYTES; j++) begin
      for (int h = 0; h < RANGE_BYTES; h++) begin
        partial[j][h] <= x[j*BYTE_W+:BYTE_W] * range[h*BYTE_W+:BYTE_W];
      end
    end
  end

  // upper word of the product, kept as a sum of high halves and the carry of the low halves
  logic [          31:0]       min_2;
  logic [          31:0]       high_sum;
  logic [   CARRY_W-1:0]       low_carry;
  logic [     TERMS-1:0][63:0] term;
  logic [32+CARRY_W-1:0]       low_total;
  logic [          31:0]       high_total;
  logic                        unused_check_inputs;
  logic                        unused_low_bits;

  always_comb begin
    low_total  = '0;
    high_total = '0;
    for (int j = 0; j < X_BYTES; j++) begin
      for (int h = 0; h < RANGE_BYTES; h++) begin
        term[j*RANGE_BYTES+h] = 64'(partial[j][h]) << ((j + h) * BYTE_W);
      end
    end
    for (int t = 0; t < TERMS; t++) begin
      low_total  = low_total + (32 + CARRY_W)'(term[t][31:0]);
      high_total = high_total + term[t][63:32];
    end
  end

  assign unused_check_inputs = ^{rst_n, in_valid};
  assign unused_low_bits = ^low_total[31:0];

  // the full range is chosen here, so the last stage is a plain add
  always_ff @(posedge clk) begin
    min_2 <= min_1;
    high_sum <= full_1 ? x_1 : high_total;
    low_carry <= full_1 ? '0 : low_total[32+:CARRY_W];
  end

  // offset by the minimum
  always_ff @(posedge clk) begin
    value <= min_2 + high_sum + 32'(low_carry);
  end

`ifndef SYNTHESIS
  logic [ 1:0] valid_q;
  logic [32:0] range_1;
  logic [32:0] range_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    range_1 <= range;
    range_2 <= range_1;
  end

  logic [32:0] scaled;

  assign scaled = 33'(high_sum) + 33'(low_carry);

  scaled_below_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[1] |-> (scaled < range_2))
  else $error("stg_strm_rand: scaled draw %0d not below range %0d", scaled, range_2);

  range_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (range != '0))
  else $error("stg_strm_rand: empty range");
`endif

endmodule
