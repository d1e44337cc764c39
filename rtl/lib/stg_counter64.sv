module stg_counter64 #(
    parameter  int unsigned AMOUNT_W  = 16,
    localparam int unsigned COUNTER_W = 64
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 add,
    input  logic [ AMOUNT_W-1:0] amount,
    output logic [COUNTER_W-1:0] value
);

  localparam int unsigned SEGMENT_W = 16;
  localparam int unsigned SEGMENTS = COUNTER_W / SEGMENT_W;

  logic [ SEGMENT_W:0] low_sum;
  logic [SEGMENTS-1:1] carry;
  logic [SEGMENTS-2:1] full;
  logic [SEGMENTS-2:1] one_short;

  // A 64-bit carry chain does not fit the core clock. The low segment adds the amount, and each
  // segment above it takes one through a mux when every segment between carries. Whether a
  // segment is all ones is kept in a register beside it, so that the carries pass through no
  // compare of the value, which synthesis would otherwise chain behind the low add.
  assign low_sum  = {1'b0, value[SEGMENT_W-1:0]} + (SEGMENT_W + 1)'(amount);
  assign carry[1] = low_sum[SEGMENT_W];

  for (genvar s = 1; s < SEGMENTS - 1; s++) begin : g_carry
    assign carry[s+1] = carry[s] && full[s];
  end

  for (genvar s = 1; s < SEGMENTS - 1; s++) begin : g_one_short
    assign one_short[s] = (value[s*SEGMENT_W+:SEGMENT_W] == {{(SEGMENT_W - 1) {1'b1}}, 1'b0});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= '0;
      full  <= '0;
    end else if (clear) begin
      value <= '0;
      full  <= '0;
    end else if (add) begin
      value[SEGMENT_W-1:0] <= low_sum[SEGMENT_W-1:0];
      for (int s = 1; s < SEGMENTS; s++) begin
        if (carry[s]) begin
          value[s*SEGMENT_W+:SEGMENT_W] <= value[s*SEGMENT_W+:SEGMENT_W] + 1'b1;
        end
      end
      for (int s = 1; s < SEGMENTS - 1; s++) begin
        if (carry[s]) begin
          full[s] <= one_short[s];
        end
      end
    end
  end

`ifndef SYNTHESIS
  amount_fits_segment :
  assert property (@(posedge clk) AMOUNT_W <= SEGMENT_W)
  else $error("stg_counter64: amount of %0d bits wider than a segment", AMOUNT_W);

  counter_adds_amount :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && add |=> value == $past(
      value
  ) + COUNTER_W'($past(
      amount
  )))
  else $error("stg_counter64: counter moved by other than its amount");

  for (genvar s = 1; s < SEGMENTS - 1; s++) begin : g_full_check
    full_tracks_value :
    assert property (@(posedge clk) disable iff (!rst_n) full[s] == (&value[s*SEGMENT_W+:SEGMENT_W]))
    else $error("stg_counter64: flag of segment %0d does not match the value", s);
  end

  counter_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && !add |=> $stable(value))
  else $error("stg_counter64: counter moved without an add");
`endif

endmodule
