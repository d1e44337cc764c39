module stg_cal_anchor
  import stg_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  stg_time_t            point,
    input  stg_time_t            base,
    input  logic      [NS_W-1:0] cycle_ns,
    output logic                 busy,
    output logic                 done,
    output stg_time_t            result
);

  // dsec * 10^9 is formed as ((dsec * 5^9) << 9) by nine shift-and-add steps
  localparam int unsigned LIN_W = 78;
  localparam int unsigned PART_W = 26;
  localparam int unsigned PARTS = LIN_W / PART_W;
  localparam int unsigned SEC_HALF_W = SEC_W / 2;
  localparam int unsigned MUL_STEPS = 9;
  localparam int unsigned MUL_SHIFT = 9;
  localparam int unsigned REM_W = NS_W - 1;
  localparam int unsigned STEP_W = 7;

  // Every cycle time is at least CYCLE_NS_MIN, above any 9-bit value, so the first nine remainder
  // steps never subtract. The top nine bits are loaded as the remainder and the steps are skipped.
  localparam int unsigned REM_SKIP = 9;

  typedef enum logic [3:0] {
    A_IDLE,
    A_DIFF,
    A_LOAD,
    A_MUL,
    A_ADD,
    A_REM,
    A_GAP,
    A_SUM,
    A_NORM
  } anchor_state_e;

  anchor_state_e                state;
  stg_time_t                    point_q;
  stg_time_t                    base_q;
  logic          [    NS_W-1:0] cycle_q;
  logic                         sec_later;
  logic                         sec_same;
  logic                         ns_later;
  logic                         after_base;
  logic          [SEC_HALF_W:0] diff_sec_low;
  logic          [  PART_W-2:0] diff_ns_low;
  logic          [      NS_W:0] diff_ns;
  logic          [   SEC_W-1:0] sec_next;
  logic          [   LIN_W-1:0] acc;
  logic          [   LIN_W-1:0] addend;
  logic                         carry;
  logic          [         1:0] part;
  logic          [  STEP_W-1:0] step_count;
  logic          [   REM_W-1:0] remainder;
  logic          [    NS_W-1:0] gap;
  logic          [      NS_W:0] sum;

  // The wide sums run through one 26-bit adder, a part a cycle. acc and addend rotate right by a
  // part each cycle, so the adder always reads their low bits and no mux stands before the carry
  // chain. Longer chains, and muxes decoded from the state in front of them, missed the clock.
  logic          [    PART_W:0] part_sum;
  logic          [   LIN_W-1:0] acc_next;
  logic                         last_part;

  assign part_sum  = {1'b0, acc[PART_W-1:0]} + {1'b0, addend[PART_W-1:0]} + (PART_W + 1)'(carry);
  assign acc_next  = {part_sum[PART_W-1:0], acc[LIN_W-1:PART_W]};
  assign last_part = (part == 2'(PARTS - 1));

  // No seconds borrow is taken, because dsec * 10^9 + dns equals the plain seconds difference
  // times 10^9 plus the signed nanoseconds difference. The seconds are subtracted in halves.
  logic [SEC_HALF_W:0] sec_low_diff;
  logic [   SEC_W-1:0] diff_sec;

  assign sec_low_diff = {1'b0, point_q.sec[SEC_HALF_W-1:0]} - {1'b0, base_q.sec[SEC_HALF_W-1:0]};
  assign diff_sec[SEC_W-1:SEC_HALF_W] = point_q.sec[SEC_W-1:SEC_HALF_W]
      - base_q.sec[SEC_W-1:SEC_HALF_W] - SEC_HALF_W'(diff_sec_low[SEC_HALF_W]);
  assign diff_sec[SEC_HALF_W-1:0] = diff_sec_low[SEC_HALF_W-1:0];

  // the point is after the base, from compares of the two fields a cycle earlier
  assign after_base = sec_later || (sec_same && ns_later);

  // restoring remainder step
  logic [REM_W:0] trial;
  logic [REM_W:0] trial_diff;

  always_comb begin
    trial = {remainder, acc[LIN_W-1]};
    trial_diff = trial - (REM_W + 1)'(cycle_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= A_IDLE;
      point_q <= '0;
      base_q <= '0;
      cycle_q <= '0;
      sec_later <= 1'b0;
      sec_same <= 1'b0;
      ns_later <= 1'b0;
      diff_sec_low <= '0;
      diff_ns_low <= '0;
      diff_ns <= '0;
      sec_next <= '0;
      acc <= '0;
      addend <= '0;
      carry <= 1'b0;
      part <= '0;
      step_count <= '0;
      remainder <= '0;
      gap <= '0;
      sum <= '0;
      done <= 1'b0;
      result <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        A_IDLE: begin
          if (start) begin
            point_q <= point;
            base_q <= base;
            cycle_q <= cycle_ns;
            // the low ones supply the +1 of the negation, so the sum is twice (point.ns - base.ns)
            acc <= LIN_W'({1'b0, point.ns, 1'b1});
            addend <= LIN_W'({~{1'b0, base.ns}, 1'b1});
            carry <= 1'b0;
            state <= A_DIFF;
          end
        end

        A_DIFF: begin
          sec_later <= (base_q.sec < point_q.sec);
          sec_same <= (base_q.sec == point_q.sec);
          ns_later <= (base_q.ns < point_q.ns);
          diff_sec_low <= sec_low_diff;
          sec_next <= point_q.sec + 1'b1;
          diff_ns_low <= part_sum[PART_W-1:1];
          carry <= part_sum[PART_W];
          acc <= acc_next;
          addend <= {addend[PART_W-1:0], addend[LIN_W-1:PART_W]};
          state <= A_LOAD;
        end

        A_LOAD: begin
          diff_ns <= {part_sum[NS_W-PART_W+1:0], diff_ns_low};
          carry   <= 1'b0;
          if (!after_base) begin
            result <= base_q;
            done   <= 1'b1;
            state  <= A_IDLE;
          end else begin
            acc <= LIN_W'(diff_sec);
            addend <= LIN_W'(diff_sec) << 2;
            part <= '0;
            step_count <= '0;
            state <= A_MUL;
          end
        end

        A_MUL: begin
          if (!last_part) begin
            acc <= acc_next;
            addend <= {addend[PART_W-1:0], addend[LIN_W-1:PART_W]};
            carry <= part_sum[PART_W];
            part <= part + 1'b1;
          end else begin
            carry <= 1'b0;
            part  <= '0;
            if (step_count == STEP_W'(MUL_STEPS - 1)) begin
              acc <= acc_next << MUL_SHIFT;
              addend <= {{(LIN_W - NS_W - 1) {diff_ns[NS_W]}}, diff_ns};
              step_count <= '0;
              state <= A_ADD;
            end else begin
              acc <= acc_next;
              addend <= acc_next << 2;
              step_count <= step_count + 1'b1;
            end
          end
        end

        A_ADD: begin
          if (!last_part) begin
            acc <= acc_next;
            addend <= {addend[PART_W-1:0], addend[LIN_W-1:PART_W]};
            carry <= part_sum[PART_W];
            part <= part + 1'b1;
          end else begin
            carry <= 1'b0;
            part <= '0;
            acc <= acc_next << REM_SKIP;
            remainder <= REM_W'(acc_next[LIN_W-1:LIN_W-REM_SKIP]);
            step_count <= '0;
            state <= A_REM;
          end
        end

        A_REM: begin
          if (!trial_diff[REM_W]) begin
            remainder <= trial_diff[REM_W-1:0];
          end else begin
            remainder <= trial[REM_W-1:0];
          end
          acc <= acc << 1;
          if (step_count == STEP_W'(LIN_W - REM_SKIP - 1)) begin
            state <= A_GAP;
          end else begin
            step_count <= step_count + 1'b1;
          end
        end

        A_GAP: begin
          gap   <= (remainder == '0) ? '0 : cycle_q - NS_W'(remainder);
          state <= A_SUM;
        end

        A_SUM: begin
          sum   <= {1'b0, point_q.ns} + {1'b0, gap};
          state <= A_NORM;
        end

        A_NORM: begin
          if (sum >= {1'b0, NS_PER_SEC}) begin
            result.ns  <= NS_W'(sum - {1'b0, NS_PER_SEC});
            result.sec <= sec_next;
          end else begin
            result.ns  <= sum[NS_W-1:0];
            result.sec <= point_q.sec;
          end
          step_count <= '0;
          done <= 1'b1;
          state <= A_IDLE;
        end

        default: state <= A_IDLE;
      endcase
    end
  end

  assign busy = (state != A_IDLE);

`ifndef SYNTHESIS
  remainder_skip_safe :
  assert property (@(posedge clk) (2 ** REM_SKIP) <= stg_regmap_pkg::CYCLE_NS_MIN)
  else $error("stg_cal_anchor: %0d skipped remainder steps need a longer minimum cycle", REM_SKIP);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == A_IDLE)
  else $error("stg_cal_anchor: start while busy");

  cycle_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> cycle_ns >= NS_W'(stg_regmap_pkg::CYCLE_NS_MIN)
          && cycle_ns <= NS_W'(stg_regmap_pkg::CYCLE_NS_MAX))
  else $error("stg_cal_anchor: cycle time %0d out of range", cycle_ns);

  times_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> point.ns < NS_PER_SEC && base.ns < NS_PER_SEC)
  else $error("stg_cal_anchor: time not normalized");

  remainder_below_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == A_GAP |-> NS_W'(remainder) < cycle_q)
  else $error("stg_cal_anchor: remainder %0d not below cycle %0d", remainder, cycle_q);

  result_not_before_point :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !time_lt(result, point_q))
  else $error("stg_cal_anchor: result before the point");
`endif

endmodule
