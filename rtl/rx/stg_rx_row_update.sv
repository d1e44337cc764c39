module stg_rx_row_update (
    input  logic                        clk,
    input  logic                        load,
    input  logic                        first,
    input  stg_rx_pkg::stg_rx_row_t     old_row,
    input  stg_rx_pkg::stg_rx_rec_t     rec,
    output stg_rx_pkg::stg_rx_figures_t prior,
    output stg_rx_pkg::stg_rx_row_t     updated
);

  import stg_pkg::*;
  import stg_rx_pkg::*;

  localparam int unsigned HALF_W = RX_COUNTER_W / 2;
  localparam int unsigned SHIFT_W = $clog2(RX_WINDOW);

  // The 64-bit adds are split at the register between the two stages. The first stage adds the
  // low halves of the counters and the second picks the high half by the carry. The jitter sum
  // is split the same way at bit 18, with a carry of up to three into the upper half.
  localparam int unsigned JITTER_LOW_W = RX_JITTER_W / 2;
  localparam int unsigned JITTER_HIGH_W = RX_JITTER_W - JITTER_LOW_W;
  localparam int unsigned JITTER_CARRY_W = 2;
  localparam int unsigned SEGMENT_W = HALF_W / 2;

  typedef struct packed {
    logic [JITTER_CARRY_W+JITTER_LOW_W-1:0] low;
    logic [JITTER_HIGH_W-1:0]               high;
  } jitter_part_t;

  typedef struct packed {
    logic              first;
    stg_rx_rec_t       rec;
    stg_rx_row_t       old_row;
    logic [SEQ_W-1:0]  diff;
    logic [SEQ_W-1:0]  seq_next;
    logic [HALF_W:0]   frames_low;
    logic [HALF_W:0]   bytes_low;
    logic [HALF_W:0]   late_low;
    logic [HALF_W:0]   sum_low;
    logic [HALF_W:0]   count_low;
    logic              below_min;
    logic              above_max;
    logic              step_down;
    jitter_part_t      jitter_up;
    jitter_part_t      jitter_down;
    logic [HALF_W-1:0] lost_high_next;
    logic [HALF_W-1:0] lost_high_back;
    logic [HALF_W:0]   lost_low_back;
    logic [HALF_W:0]   reordered_low;
    logic [HALF_W:0]   duplicate_low;
    logic [HALF_W:0]   beyond_low;
  } stage_t;

  stage_t                    stage_next;
  stage_t                    stage;

  logic                      ahead;
  logic                      far;
  logic   [       SEQ_W-1:0] index;
  logic                      in_window;
  logic   [     SEGMENT_W:0] lost_segment;
  logic   [     SEGMENT_W:0] lost_upper;
  logic   [     SEGMENT_W:0] lost_upper_carry;
  logic   [        HALF_W:0] lost_low;
  logic   [RX_COUNTER_W-1:0] lost_ahead;
  logic   [   RX_WINDOW-1:0] shifted;
  logic   [     RX_FILL_W:0] fill_sum;

  function automatic logic [HALF_W:0] add_low(logic [HALF_W-1:0] value, logic [HALF_W-1:0] amount);
    return {1'b0, value} + {1'b0, amount};
  endfunction

  function automatic logic [HALF_W:0] subtract_low(logic [HALF_W-1:0] value);
    return {1'b0, value} - (HALF_W + 1)'(1);
  endfunction

  // J16 - (J16 >> 4) + plus - minus as a low and a high part, the high part without the carry
  function automatic jitter_part_t jitter_sum(
      logic [RX_JITTER_W-1:0] jitter, logic [RX_LAT_W-1:0] plus, logic [RX_LAT_W-1:0] minus);
    logic         [RX_JITTER_W-1:0] decay_inverted;
    logic         [RX_JITTER_W-1:0] add;
    logic         [RX_JITTER_W-1:0] take;
    jitter_part_t                   part;
    decay_inverted = ~(jitter >> 4);
    add = RX_JITTER_W'(plus);
    take = ~RX_JITTER_W'(minus);
    part.low = (JITTER_CARRY_W + JITTER_LOW_W)'(jitter[JITTER_LOW_W-1:0])
        + (JITTER_CARRY_W + JITTER_LOW_W)'(decay_inverted[JITTER_LOW_W-1:0])
        + (JITTER_CARRY_W + JITTER_LOW_W)'(add[JITTER_LOW_W-1:0])
        + (JITTER_CARRY_W + JITTER_LOW_W)'(take[JITTER_LOW_W-1:0])
        + (JITTER_CARRY_W + JITTER_LOW_W)'(2);
    part.high = jitter[RX_JITTER_W-1:JITTER_LOW_W] + decay_inverted[RX_JITTER_W-1:JITTER_LOW_W]
        + add[RX_JITTER_W-1:JITTER_LOW_W] + take[RX_JITTER_W-1:JITTER_LOW_W];
    return part;
  endfunction

  function automatic logic [RX_JITTER_W-1:0] jitter_join(jitter_part_t part);
    return {
      part.high + JITTER_HIGH_W'(part.low[JITTER_CARRY_W+JITTER_LOW_W-1:JITTER_LOW_W]),
      part.low[JITTER_LOW_W-1:0]
    };
  endfunction

  function automatic logic [RX_COUNTER_W-1:0] add_high(logic [HALF_W-1:0] high,
                                                       logic [HALF_W:0] low);
    return {low[HALF_W] ? high + 1'b1 : high, low[HALF_W-1:0]};
  endfunction

  // first stage
  always_comb begin
    stage_next.first = first;
    stage_next.rec = rec;
    stage_next.old_row = old_row;
    stage_next.diff = rec.seq - old_row.next_seq;
    stage_next.seq_next = rec.seq + 1'b1;

    stage_next.frames_low = add_low(old_row.figures.frames[HALF_W-1:0], HALF_W'(1));
    stage_next.bytes_low = add_low(old_row.figures.bytes[HALF_W-1:0], HALF_W'(rec.len));
    stage_next.late_low = add_low(old_row.figures.late[HALF_W-1:0], HALF_W'(rec.late));
    stage_next.sum_low =
        add_low(old_row.figures.lat_sum[HALF_W-1:0], rec.lat_valid ? rec.latency : '0);
    stage_next.count_low = add_low(old_row.figures.lat_count[HALF_W-1:0], HALF_W'(rec.lat_valid));

    stage_next.below_min = rec.latency < old_row.figures.lat_min;
    stage_next.above_max = rec.latency > old_row.figures.lat_max;

    // J16 + abs(D) - (J16 >> 4) for both signs of D
    stage_next.step_down = rec.latency < old_row.lat_prev;
    stage_next.jitter_up = jitter_sum(old_row.figures.jitter, rec.latency, old_row.lat_prev);
    stage_next.jitter_down = jitter_sum(old_row.figures.jitter, old_row.lat_prev, rec.latency);

    // The sequence case is known only in the second stage, so every outcome of the count
    // figures is ready before it.
    stage_next.reordered_low = add_low(old_row.figures.reordered[HALF_W-1:0], HALF_W'(1));
    stage_next.duplicate_low = add_low(old_row.figures.duplicate[HALF_W-1:0], HALF_W'(1));
    stage_next.beyond_low = add_low(old_row.figures.beyond[HALF_W-1:0], HALF_W'(1));
    stage_next.lost_low_back = subtract_low(old_row.figures.lost[HALF_W-1:0]);
    stage_next.lost_high_next = old_row.figures.lost[RX_COUNTER_W-1:HALF_W] + 1'b1;
    stage_next.lost_high_back = old_row.figures.lost[RX_COUNTER_W-1:HALF_W] - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      stage <= stage_next;
    end
  end


  // sequence window terms
  assign ahead = !stage.diff[SEQ_W-1];
  assign far = (stage.diff[SEQ_W-2:SHIFT_W] != '0);
  assign index = ~stage.diff;
  assign in_window = (index[SEQ_W-1:RX_FILL_W] == '0)
      && (index[RX_FILL_W-1:0] < stage.old_row.fill);

  // lost + d as a carry-select add in two segments, so that no 32-bit carry chain follows the
  // difference register
  assign lost_segment = {1'b0, stage.old_row.figures.lost[SEGMENT_W-1:0]}
      + {1'b0, stage.diff[SEGMENT_W-1:0]};
  assign lost_upper = {1'b0, stage.old_row.figures.lost[HALF_W-1:SEGMENT_W]}
      + {1'b0, stage.diff[HALF_W-1:SEGMENT_W]};
  assign lost_upper_carry = {1'b0, stage.old_row.figures.lost[HALF_W-1:SEGMENT_W]}
      + {1'b0, stage.diff[HALF_W-1:SEGMENT_W]} + (SEGMENT_W + 1)'(1);
  assign lost_low = lost_segment[SEGMENT_W] ? {lost_upper_carry, lost_segment[SEGMENT_W-1:0]}
      : {lost_upper, lost_segment[SEGMENT_W-1:0]};
  assign lost_ahead = {
    lost_low[HALF_W] ? stage.lost_high_next : stage.old_row.figures.lost[RX_COUNTER_W-1:HALF_W],
    lost_low[HALF_W-1:0]
  };
  assign shifted = {stage.old_row.window[RX_WINDOW-2:0], 1'b0} << stage.diff[SHIFT_W-1:0];
  assign fill_sum = {1'b0, stage.old_row.fill} + (RX_FILL_W + 1)'(stage.diff[SHIFT_W-1:0])
      + (RX_FILL_W + 1)'(1);

  // second stage
  always_comb begin

    prior = stage.old_row.figures;
    updated = stage.old_row;

    // frames, bytes and late
    updated.figures.frames =
        add_high(stage.old_row.figures.frames[RX_COUNTER_W-1:HALF_W], stage.frames_low);
    updated.figures.bytes =
        add_high(stage.old_row.figures.bytes[RX_COUNTER_W-1:HALF_W], stage.bytes_low);
    updated.figures.late =
        add_high(stage.old_row.figures.late[RX_COUNTER_W-1:HALF_W], stage.late_low);

    // latency and jitter
    if (stage.rec.lat_valid) begin
      if (!stage.old_row.lat_seen || stage.below_min) begin
        updated.figures.lat_min = stage.rec.latency;
      end
      if (!stage.old_row.lat_seen || stage.above_max) begin
        updated.figures.lat_max = stage.rec.latency;
      end
      updated.figures.lat_sum =
          add_high(stage.old_row.figures.lat_sum[RX_COUNTER_W-1:HALF_W], stage.sum_low);
      updated.figures.lat_count =
          add_high(stage.old_row.figures.lat_count[RX_COUNTER_W-1:HALF_W], stage.count_low);
      if (stage.old_row.lat_seen) begin
        updated.figures.jitter = jitter_join(stage.step_down ? stage.jitter_down : stage.jitter_up);
      end
      updated.lat_prev = stage.rec.latency;
      updated.lat_seen = 1'b1;
    end

    // sequence window
    if (stage.first) begin
      updated.next_seq = stage.seq_next;
      updated.window = RX_WINDOW'(1);
      updated.fill = RX_FILL_W'(1);
    end else if (ahead) begin
      updated.figures.lost = lost_ahead;
      updated.next_seq = stage.seq_next;
      updated.window = (far || (&stage.diff[SHIFT_W-1:0])) ? RX_WINDOW'(1) : (shifted | RX_WINDOW'(1));
      updated.fill = (far || (fill_sum > (RX_FILL_W + 1)'(RX_WINDOW))) ? RX_FILL_W'(RX_WINDOW)
          : fill_sum[RX_FILL_W-1:0];
    end else if (in_window) begin
      if (stage.old_row.window[index[SHIFT_W-1:0]]) begin
        updated.figures.duplicate =
            add_high(stage.old_row.figures.duplicate[RX_COUNTER_W-1:HALF_W], stage.duplicate_low);
      end else begin
        updated.window[index[SHIFT_W-1:0]] = 1'b1;
        updated.figures.reordered =
            add_high(stage.old_row.figures.reordered[RX_COUNTER_W-1:HALF_W], stage.reordered_low);
        updated.figures.lost = {
          stage.lost_low_back[HALF_W] ? stage.lost_high_back
              : stage.old_row.figures.lost[RX_COUNTER_W-1:HALF_W],
          stage.lost_low_back[HALF_W-1:0]
        };
      end
    end else begin
      updated.figures.beyond =
          add_high(stage.old_row.figures.beyond[RX_COUNTER_W-1:HALF_W], stage.beyond_low);
    end
  end

`ifndef SYNTHESIS
  // the stage holds an update in the cycle after a load
  fill_in_range :
  assert property (@(posedge clk) $past(
      load
  ) && !stage.first |-> (stage.old_row.fill >= RX_FILL_W'(1)) &&
      (stage.old_row.fill <= RX_FILL_W'(RX_WINDOW)))
  else $error("stg_rx_row_update: window fill %0d out of range", stage.old_row.fill);

  window_within_fill :
  assert property (@(posedge clk) $past(
      load
  ) && !stage.first && (stage.old_row.fill < RX_FILL_W'(RX_WINDOW)) |->
      ((stage.old_row.window >> stage.old_row.fill) == '0))
  else $error("stg_rx_row_update: window bit set below the first number received");

  lost_never_negative :
  assert property (@(posedge clk) $past(
      load
  ) && (updated.figures.reordered != stage.old_row.figures.reordered) |->
      (stage.old_row.figures.lost != '0))
  else $error("stg_rx_row_update: reorder would take lost below zero");

  // the split adds against the plain arithmetic
  lost_add_exact :
  assert property (@(posedge clk) $past(
      load
  ) |-> (lost_ahead == stage.old_row.figures.lost + RX_COUNTER_W'(stage.diff)))
  else $error("stg_rx_row_update: carry-select lost add wrong");

  jitter_step_exact :
  assert property (@(posedge clk) $past(
      load
  ) && stage.rec.lat_valid && stage.old_row.lat_seen |-> (
      updated.figures.jitter == stage.old_row.figures.jitter - (stage.old_row.figures.jitter >> 4) +
          (stage.step_down ? RX_JITTER_W'(stage.old_row.lat_prev - stage.rec.latency) :
           RX_JITTER_W'(stage.rec.latency - stage.old_row.lat_prev))))
  else $error("stg_rx_row_update: split jitter sum wrong");

  latency_bounds_ordered :
  assert property (@(posedge clk) $past(
      load
  ) && updated.lat_seen |-> (updated.figures.lat_min <= updated.figures.lat_max))
  else $error("stg_rx_row_update: latency minimum above maximum");
`endif

endmodule
