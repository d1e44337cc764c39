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

  // dsec * 10^9 is formed as ((dsec * 5^9) << 9) by nine shift-and-add steps
  localparam int unsigned LIN_W = 78;
  localparam int unsigned HALF_W = LIN_W / 2;
  localparam int unsigned MUL_STEPS = 9;
  localparam int unsigned MUL_SHIFT = 9;
  localparam int unsigned REM_W = NS_W - 1;
  localparam int unsigned STEP_W = 7;

  typedef enum logic [3:0] {
    A_IDLE,
    A_DIFF,
    A_LOAD,
    A_MUL_LO,
    A_MUL_HI,
    A_ADD_LO,
    A_ADD_HI,
    A_REM,
    A_GAP,
    A_SUM,
    A_NORM
  } anchor_state_e;

  anchor_state_e state;
  stg_time_t point_q;
  stg_time_t base_q;
  logic [NS_W-1:0] cycle_q;
  logic after_base;
  logic [SEC_W-1:0] diff_sec;
  logic [NS_W-1:0] diff_ns;
  logic [LIN_W-1:0] acc;
  logic [HALF_W-1:0] low_half;
  logic low_carry;
  logic [STEP_W-1:0] step_count;
  logic [REM_W-1:0] remainder;
  logic [NS_W-1:0] gap;
  logic [NS_W:0] sum;

  // add operands: acc + 4*acc while multiplying, (acc << 9) + dns after
  logic [LIN_W-1:0] add_a;
  logic [LIN_W-1:0] add_b;
  logic [HALF_W:0] low_sum;
  logic [HALF_W-1:0] high_sum;

  always_comb begin
    if (state == A_MUL_LO || state == A_MUL_HI) begin
      add_a = acc;
      add_b = acc << 2;
    end else begin
      add_a = acc << MUL_SHIFT;
      add_b = LIN_W'(diff_ns);
    end
    low_sum = {1'b0, add_a[HALF_W-1:0]} + {1'b0, add_b[HALF_W-1:0]};
    high_sum = add_a[LIN_W-1:HALF_W] + add_b[LIN_W-1:HALF_W] + HALF_W'(low_carry);
  end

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
      after_base <= 1'b0;
      diff_sec <= '0;
      diff_ns <= '0;
      acc <= '0;
      low_half <= '0;
      low_carry <= 1'b0;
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
            state <= A_DIFF;
          end
        end

        A_DIFF: begin
          after_base <= time_lt(base_q, point_q);
          if (point_q.ns >= base_q.ns) begin
            diff_ns <= point_q.ns - base_q.ns;
            diff_sec <= point_q.sec - base_q.sec;
          end else begin
            diff_ns <= point_q.ns + NS_PER_SEC - base_q.ns;
            diff_sec <= point_q.sec - base_q.sec - 1'b1;
          end
          state <= A_LOAD;
        end

        A_LOAD: begin
          if (!after_base) begin
            result <= base_q;
            done <= 1'b1;
            state <= A_IDLE;
          end else begin
            acc <= LIN_W'(diff_sec);
            low_carry <= 1'b0;
            step_count <= '0;
            state <= A_MUL_LO;
          end
        end

        A_MUL_LO: begin
          low_half <= low_sum[HALF_W-1:0];
          low_carry <= low_sum[HALF_W];
          state <= A_MUL_HI;
        end

        A_MUL_HI: begin
          acc <= {high_sum, low_half};
          low_carry <= 1'b0;
          if (step_count == STEP_W'(MUL_STEPS - 1)) begin
            step_count <= '0;
            state <= A_ADD_LO;
          end else begin
            step_count <= step_count + 1'b1;
            state <= A_MUL_LO;
          end
        end

        A_ADD_LO: begin
          low_half <= low_sum[HALF_W-1:0];
          low_carry <= low_sum[HALF_W];
          state <= A_ADD_HI;
        end

        A_ADD_HI: begin
          acc <= {high_sum, low_half};
          remainder <= '0;
          step_count <= '0;
          state <= A_REM;
        end

        A_REM: begin
          if (!trial_diff[REM_W]) begin
            remainder <= trial_diff[REM_W-1:0];
          end else begin
            remainder <= trial[REM_W-1:0];
          end
          acc <= acc << 1;
          if (step_count == STEP_W'(LIN_W - 1)) begin
            state <= A_GAP;
          end else begin
            step_count <= step_count + 1'b1;
          end
        end

        A_GAP: begin
          gap <= (remainder == '0) ? '0 : cycle_q - NS_W'(remainder);
          state <= A_SUM;
        end

        A_SUM: begin
          sum <= {1'b0, point_q.ns} + {1'b0, gap};
          state <= A_NORM;
        end

        A_NORM: begin
          if (sum >= {1'b0, NS_PER_SEC}) begin
            result.ns <= NS_W'(sum - {1'b0, NS_PER_SEC});
            result.sec <= point_q.sec + 1'b1;
          end else begin
            result.ns <= sum[NS_W-1:0];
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
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> !time_lt(result, point_q))
  else $error("stg_cal_anchor: result before the point");
`endif

endmodule
