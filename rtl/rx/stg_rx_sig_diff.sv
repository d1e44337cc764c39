module stg_rx_sig_diff
  import stg_pkg::*;
#(
    parameter int unsigned DIFF_W = 35
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  stg_time_t                later,
    input  stg_time_t                earlier,
    output logic                     in_range,
    output logic signed [DIFF_W-1:0] diff
);

  localparam int unsigned SEC_HALF_W = SEC_W / 2;
  localparam int unsigned SEC_STEPS = 6;
  localparam int unsigned STEP_W = $clog2(SEC_STEPS);

  // seconds in two halves, nanoseconds signed
  logic        [SEC_HALF_W:0] sec_low_q;
  logic        [SEC_HALF_W:0] sec_high_q;
  logic signed [      NS_W:0] ns_q;

  // seconds difference of 0 to 5 picks its constant
  logic                       sec_high_zero;
  logic                       steps_ok;
  logic        [  DIFF_W-1:0] step_ns;
  logic                       steps_ok_q;
  logic        [  DIFF_W-1:0] step_ns_q;
  logic signed [      NS_W:0] ns_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_low_q  <= '0;
      sec_high_q <= '0;
      ns_q       <= '0;
    end else begin
      sec_low_q <= {1'b0, later.sec[SEC_HALF_W-1:0]} - {1'b0, earlier.sec[SEC_HALF_W-1:0]};
      sec_high_q <= {1'b0, later.sec[SEC_W-1:SEC_HALF_W]} - {1'b0, earlier.sec[SEC_W-1:SEC_HALF_W]};
      ns_q <= $signed({1'b0, later.ns}) - $signed({1'b0, earlier.ns});
    end
  end

  // The low half borrows when it went below zero. The upper half keeps its own borrow, so a
  // difference that wraps the 48-bit seconds is out of range.
  assign sec_high_zero = sec_low_q[SEC_HALF_W] ? (sec_high_q == (SEC_HALF_W + 1)'(1))
      : (sec_high_q == '0);
  assign steps_ok = sec_high_zero && (sec_low_q[SEC_HALF_W-1:0] < SEC_HALF_W'(SEC_STEPS));

  always_comb begin
    step_ns = '0;
    for (int s = 0; s < SEC_STEPS; s++) begin
      if (sec_low_q[STEP_W-1:0] == STEP_W'(s)) begin
        step_ns = DIFF_W'(64'(s) * 64'(NS_PER_SEC));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_ok_q <= 1'b0;
      step_ns_q  <= '0;
      ns_qq      <= '0;
      in_range   <= 1'b0;
      diff       <= '0;
    end else begin
      steps_ok_q <= steps_ok;
      step_ns_q  <= step_ns;
      ns_qq      <= ns_q;
      in_range   <= steps_ok_q;
      diff       <= $signed(step_ns_q) + DIFF_W'(ns_qq);
    end
  end

endmodule
