package stg_cal_pkg;

  import stg_pkg::*;

  // engine phase, as C_STATE reports it
  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_ANCHOR = 2'd1;
  localparam logic [1:0] PHASE_ARMED = 2'd2;
  localparam logic [1:0] PHASE_LOCKED = 2'd3;

  localparam int unsigned NS_LOW_W = NS_W / 2;
  localparam int unsigned NS_HIGH_W = NS_W - NS_LOW_W;
  localparam int unsigned SEC_LOW_W = SEC_W / 2;
  localparam int unsigned SEC_HIGH_W = SEC_W - SEC_LOW_W;
  localparam logic [NS_W:0] MINUS_SEC = -{1'b0, NS_PER_SEC};

  // A time plus a delta below one second, over two stages so that the second has no carry chain.
  // time_sum adds the low halves of start + delta and of start + delta - 10^9, the high halves for
  // every carry the low halves can give, and each half of the seconds plus one. time_pick selects
  // by the carries, and takes the second sum when it is not negative. The adds are kept out of
  // time_pick because synthesis merged them with the select into one slow carry chain.
  typedef struct packed {
    logic [SEC_HIGH_W-1:0]     sec_high;
    logic [SEC_LOW_W-1:0]      sec_low;
    logic [SEC_HIGH_W-1:0]     sec_high_inc;
    logic [SEC_LOW_W-1:0]      sec_low_inc;
    logic                      sec_low_full;
    logic [1:0][NS_HIGH_W-1:0] ns_high;
    logic [2:0][NS_HIGH_W:0]   wrap_high;
    logic [NS_LOW_W:0]         ns_low;
    logic [NS_LOW_W+1:0]       wrap_low;
  } time_sum_t;

  function automatic time_sum_t time_sum(stg_time_t start, logic [NS_W-1:0] delta);
    time_sum_t               sum;
    logic      [NS_HIGH_W:0] high;
    high = {1'b0, start.ns[NS_W-1:NS_LOW_W]} + {1'b0, delta[NS_W-1:NS_LOW_W]};
    sum.sec_high = start.sec[SEC_W-1:SEC_LOW_W];
    sum.sec_low = start.sec[SEC_LOW_W-1:0];
    sum.sec_high_inc = start.sec[SEC_W-1:SEC_LOW_W] + 1'b1;
    sum.sec_low_inc = start.sec[SEC_LOW_W-1:0] + 1'b1;
    sum.sec_low_full = &start.sec[SEC_LOW_W-1:0];
    for (int carry = 0; carry < 2; carry++) begin
      sum.ns_high[carry] = high[NS_HIGH_W-1:0] + NS_HIGH_W'(carry);
    end
    for (int carry = 0; carry < 3; carry++) begin
      sum.wrap_high[carry] = high + MINUS_SEC[NS_W:NS_LOW_W] + (NS_HIGH_W + 1)'(carry);
    end
    sum.ns_low = {1'b0, start.ns[NS_LOW_W-1:0]} + {1'b0, delta[NS_LOW_W-1:0]};
    sum.wrap_low = {2'b0, start.ns[NS_LOW_W-1:0]} + {2'b0, delta[NS_LOW_W-1:0]}
                 + {2'b0, MINUS_SEC[NS_LOW_W-1:0]};
    return sum;
  endfunction

  function automatic stg_time_t time_pick(time_sum_t sum);
    logic      [NS_HIGH_W-1:0] ns_high;
    logic      [  NS_HIGH_W:0] wrap_high;
    stg_time_t                 t;
    ns_high = sum.ns_high[sum.ns_low[NS_LOW_W]];
    wrap_high = sum.wrap_low[NS_LOW_W+1] ? sum.wrap_high[2] : sum.wrap_high[sum.wrap_low[NS_LOW_W]];
    if (wrap_high[NS_HIGH_W]) begin
      t.sec = {sum.sec_high, sum.sec_low};
      t.ns  = {ns_high, sum.ns_low[NS_LOW_W-1:0]};
    end else begin
      t.sec = {sum.sec_low_full ? sum.sec_high_inc : sum.sec_high, sum.sec_low_inc};
      t.ns  = {wrap_high[NS_HIGH_W-1:0], sum.wrap_low[NS_LOW_W-1:0]};
    end
    return t;
  endfunction

  // Order of two times, compared in four parts side by side. Where it is registered, the parts
  // are kept and joined after the register, so no compare is longer than half a field.
  typedef struct packed {
    logic sec_high_lt;
    logic sec_high_eq;
    logic sec_low_lt;
    logic sec_low_eq;
    logic ns_high_lt;
    logic ns_high_eq;
    logic ns_low_lt;
  } order_t;

  function automatic order_t order(stg_time_t a, stg_time_t b);
    order_t o;
    o.sec_high_lt = (a.sec[SEC_W-1:SEC_LOW_W] < b.sec[SEC_W-1:SEC_LOW_W]);
    o.sec_high_eq = (a.sec[SEC_W-1:SEC_LOW_W] == b.sec[SEC_W-1:SEC_LOW_W]);
    o.sec_low_lt  = (a.sec[SEC_LOW_W-1:0] < b.sec[SEC_LOW_W-1:0]);
    o.sec_low_eq  = (a.sec[SEC_LOW_W-1:0] == b.sec[SEC_LOW_W-1:0]);
    o.ns_high_lt  = (a.ns[NS_W-1:NS_LOW_W] < b.ns[NS_W-1:NS_LOW_W]);
    o.ns_high_eq  = (a.ns[NS_W-1:NS_LOW_W] == b.ns[NS_W-1:NS_LOW_W]);
    o.ns_low_lt   = (a.ns[NS_LOW_W-1:0] < b.ns[NS_LOW_W-1:0]);
    return o;
  endfunction

  function automatic logic earlier(order_t o);
    return o.sec_high_lt
        || (o.sec_high_eq && (o.sec_low_lt
        || (o.sec_low_eq && (o.ns_high_lt || (o.ns_high_eq && o.ns_low_lt)))));
  endfunction

endpackage
