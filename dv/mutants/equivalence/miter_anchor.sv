module miter_anchor #(
  parameter int unsigned MUTATED_STATE = 3
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     start,
  input stg_pkg::stg_time_t       point,
  input stg_pkg::stg_time_t       base,
  input logic [stg_pkg::NS_W-1:0] cycle_ns
);

  import stg_pkg::*;

  logic      ref_busy;
  logic      ref_done;
  stg_time_t ref_result;
  logic      mut_busy;
  logic      mut_done;
  stg_time_t mut_result;

  stg_cal_anchor u_ref (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .point(point),
    .base(base),
    .cycle_ns(cycle_ns),
    .busy(ref_busy),
    .done(ref_done),
    .result(ref_result)
  );

  stg_cal_anchor_mutant u_mut (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .point(point),
    .base(base),
    .cycle_ns(cycle_ns),
    .busy(mut_busy),
    .done(mut_done),
    .result(mut_result)
  );

  // start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The mutated counter counts 0, 3, 2 where the original counts 0, 1, 2, and only part == 2 is
  // read. This relation and the equality of every other register strengthen the induction.
  // MUTATED_STATE is the encoding of the state with the mutated line (A_MUL 3, A_ADD 4), so a
  // change of that encoding makes the proof fail rather than pass.
  logic part_related;
  logic rest_equal;

  always_comb begin
    if (u_ref.state == MUTATED_STATE[3:0]) begin
      part_related = (u_ref.part == u_mut.part && u_ref.part != 2'd1 && u_ref.part != 2'd3)
                  || (u_ref.part == 2'd1 && u_mut.part == 2'd3);
    end else begin
      part_related = (u_ref.part == u_mut.part) && u_ref.part != 2'd3;
    end
    rest_equal = u_ref.state == u_mut.state
              && u_ref.point_q == u_mut.point_q
              && u_ref.base_q == u_mut.base_q
              && u_ref.cycle_q == u_mut.cycle_q
              && u_ref.sec_later == u_mut.sec_later
              && u_ref.sec_same == u_mut.sec_same
              && u_ref.ns_later == u_mut.ns_later
              && u_ref.diff_sec_low == u_mut.diff_sec_low
              && u_ref.diff_ns_low == u_mut.diff_ns_low
              && u_ref.diff_ns == u_mut.diff_ns
              && u_ref.sec_next == u_mut.sec_next
              && u_ref.acc == u_mut.acc
              && u_ref.addend == u_mut.addend
              && u_ref.carry == u_mut.carry
              && u_ref.step_count == u_mut.step_count
              && u_ref.remainder == u_mut.remainder
              && u_ref.gap == u_mut.gap
              && u_ref.sum == u_mut.sum;
  end

  always_comb begin
    if (started && rst_n) begin
      outputs_equal : assert (ref_busy == mut_busy && ref_done == mut_done
                              && ref_result == mut_result);
      part_follows : assert (part_related);
      state_equal : assert (rest_equal);
    end
  end

endmodule
