module stg_cal_anchor
  import stg_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
  input  logic             start,
  input  stg_time_t        point,
  input  stg_time_t        base,
  input  logic [NS_W-1:0]  cycle_ns,
  output logic             busy,
  output logic             done,
  output stg_time_t        result
);

  // Stands in for the remainder loop. The first base + k * cycle at or after the point, for times
  // inside second zero and k below BOUNDARIES, is answered three cycles after start, which is the
  // shortest answer of the real unit (a base at or after the point).
  localparam int unsigned LATENCY = 3;
  localparam int unsigned BOUNDARIES = 8;

  logic [2:0] delay;
  stg_time_t  answer;

  function automatic logic [NS_W-1:0] first_boundary(logic [NS_W-1:0] from, logic [NS_W-1:0] origin,
                                                     logic [NS_W-1:0] period);
    logic [NS_W-1:0] boundary;
    boundary = origin + NS_W'(BOUNDARIES - 1) * period;
    for (int k = BOUNDARIES - 2; k >= 0; k--) begin
      if (origin + NS_W'(k) * period >= from) begin
        boundary = origin + NS_W'(k) * period;
      end
    end
    return boundary;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay <= '0;
      answer <= '0;
    end else if (start) begin
      delay <= 3'(LATENCY);
      answer.sec <= '0;
      answer.ns <= first_boundary(point.ns, base.ns, cycle_ns);
    end else if (delay != '0) begin
      delay <= delay - 1'b1;
    end
  end

  assign busy = (delay != '0);
  assign done = (delay == 3'd1);
  assign result = answer;

  always_comb begin
    if (rst_n && start) begin
      assume (point.sec == '0 && base.sec == '0 && cycle_ns != '0);
    end
  end

endmodule
