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
  localparam int unsigned HALF_W = 16;
  localparam int unsigned X_BYTES = 4;
  localparam int unsigned RANGE_HALVES = 2;

  // partial products of x bytes and range halves; a range of 2^32 draws x itself
  logic [31:0] min_1;
  logic [31:0] x_1;
  logic full_1;
  logic [X_BYTES-1:0][RANGE_HALVES-1:0][BYTE_W+HALF_W-1:0] partial;

  always_ff @(posedge clk) begin
    min_1 <= min;
    x_1 <= x;
    full_1 <= range[32];
    for (int j = 0; j < X_BYTES; j++) begin
      for (int h = 0; h < RANGE_HALVES; h++) begin
        partial[j][h] <= x[j*BYTE_W+:BYTE_W] * range[h*HALF_W+:HALF_W];
      end
    end
  end

  // upper word of the product, kept as a sum of high halves and the carry of the low halves
  logic [31:0] min_2;
  logic [31:0] high_sum;
  logic [2:0] low_carry;
  logic [31:0] x_2;
  logic full_2;
  logic [X_BYTES*RANGE_HALVES-1:0][63:0] term;
  logic [34:0] low_total;
  logic [31:0] high_total;
  logic unused_check_inputs;
  logic unused_low_bits;

  always_comb begin
    low_total = '0;
    high_total = '0;
    for (int j = 0; j < X_BYTES; j++) begin
      for (int h = 0; h < RANGE_HALVES; h++) begin
        term[j*RANGE_HALVES+h] = 64'(partial[j][h]) << (j * BYTE_W + h * HALF_W);
      end
    end
    for (int t = 0; t < X_BYTES * RANGE_HALVES; t++) begin
      low_total = low_total + 35'(term[t][31:0]);
      high_total = high_total + term[t][63:32];
    end
  end

  assign unused_check_inputs = ^{rst_n, in_valid};
  assign unused_low_bits = ^low_total[31:0];

  always_ff @(posedge clk) begin
    min_2 <= min_1;
    x_2 <= x_1;
    full_2 <= full_1;
    high_sum <= high_total;
    low_carry <= low_total[34:32];
  end

  // offset by the minimum
  always_ff @(posedge clk) begin
    value <= full_2 ? min_2 + x_2 : min_2 + high_sum + 32'(low_carry);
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

  assign scaled = full_2 ? 33'(x_2) : 33'(high_sum) + 33'(low_carry);

  scaled_below_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[1] |-> (scaled < range_2))
  else $error("stg_strm_rand: scaled draw %0d not below range %0d", scaled, range_2);

  range_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (range != '0))
  else $error("stg_strm_rand: empty range");
`endif

endmodule
