package stg_stat_pkg;

  localparam int unsigned COUNTER_W = 64;
  localparam int unsigned SEGMENT_W = 16;
  localparam int unsigned SEGMENTS = COUNTER_W / SEGMENT_W;

  // A 64-bit carry chain does not fit the core clock, so the counter adds in segments of 16
  // bits. Each upper segment is incremented beside the low add and picked by the carry.
  function automatic logic [COUNTER_W-1:0] count_add(logic [COUNTER_W-1:0] value,
                                                     logic [SEGMENT_W-1:0] amount);
    logic [  SEGMENT_W:0] low;
    logic                 carry;
    logic [COUNTER_W-1:0] result;
    low = {1'b0, value[SEGMENT_W-1:0]} + {1'b0, amount};
    result[SEGMENT_W-1:0] = low[SEGMENT_W-1:0];
    carry = low[SEGMENT_W];
    for (int s = 1; s < SEGMENTS; s++) begin
      logic [SEGMENT_W-1:0] segment;
      segment = value[s*SEGMENT_W+:SEGMENT_W];
      result[s*SEGMENT_W+:SEGMENT_W] = carry ? segment + 1'b1 : segment;
      carry = carry && (&segment);
    end
    return result;
  endfunction

endpackage
