module miter_bg_admit (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input stg_pkg::stg_time_t                                             tl,
    input stg_pkg::stg_next_t    [stg_pkg::NEXT_SOURCES-1:0]              sources,
    input logic                                                           step_valid,
    input logic                  [        stg_pkg::NS_W-1:0]              cal_cycle,
    input logic                                                           cal_switch,
    input logic                                                           be_done_valid,
    input stg_pkg::stg_be_done_t                                          be_done,
    input logic                                                           be_take_valid,
    input stg_pkg::stg_be_take_t                                          be_take,
    input logic                                                           be_purge,
    input logic                                                           purge_clear,
    input logic                                                           be_start,
    input logic                                                           be_dropped,
    input logic                  [      stg_pkg::SLOT_W-1:0]              be_head_slot,
    input logic                  [       stg_pkg::LEN_W-1:0]              be_head_len,
    input logic                                                           frame_start,
    input logic                  [       stg_pkg::LEN_W-1:0]              frame_len,
    input logic                                                           mac_start_ok,
    input logic                  [stg_pkg::STG_CFG_FULL.be_slots-1:0]     gap_active,
    input logic                  [stg_pkg::STG_CFG_FULL.be_slots-1:0]     gap_ready,
    input logic                  [stg_pkg::STG_CFG_FULL.be_slots-1:0][17:0] gap_rest
);

  import stg_pkg::*;

  localparam stg_cfg_t CFG = STG_CFG_FULL;
  localparam int unsigned SLOTS = CFG.be_slots;
  localparam int unsigned WINDOW_W = 13;

  typedef struct packed {
    logic [SLOTS-1:0]    be_admit;
    logic [WINDOW_W-1:0] window_max;
    logic                learning_held;
  } outputs_t;

  outputs_t ref_out;
  outputs_t mut_out;

  // both copies as the engine instantiates its admission
  stg_bg_admit #(
      .CFG     (CFG),
      .REST_W  (18),
      .WINDOW_W(WINDOW_W),
      .JOBS_W  (2)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl           (tl),
      .sources      (sources),
      .step_valid   (step_valid),
      .cal_cycle    (cal_cycle),
      .cal_switch   (cal_switch),
      .be_done_valid(be_done_valid),
      .be_done      (be_done),
      .be_take_valid(be_take_valid),
      .be_take      (be_take),
      .be_purge     (be_purge),
      .purge_clear  (purge_clear),
      .be_start     (be_start),
      .be_dropped   (be_dropped),
      .be_head_slot (be_head_slot),
      .be_head_len  (be_head_len),
      .frame_start  (frame_start),
      .frame_len    (frame_len),
      .mac_start_ok (mac_start_ok),
      .gap_active   (gap_active),
      .gap_ready    (gap_ready),
      .gap_rest     (gap_rest),
      .be_admit     (ref_out.be_admit),
      .window_max   (ref_out.window_max),
      .learning_held(ref_out.learning_held)
  );

  stg_bg_admit_mutant #(
      .CFG     (CFG),
      .REST_W  (18),
      .WINDOW_W(WINDOW_W),
      .JOBS_W  (2)
  ) u_mut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl           (tl),
      .sources      (sources),
      .step_valid   (step_valid),
      .cal_cycle    (cal_cycle),
      .cal_switch   (cal_switch),
      .be_done_valid(be_done_valid),
      .be_done      (be_done),
      .be_take_valid(be_take_valid),
      .be_take      (be_take),
      .be_purge     (be_purge),
      .purge_clear  (purge_clear),
      .be_start     (be_start),
      .be_dropped   (be_dropped),
      .be_head_slot (be_head_slot),
      .be_head_len  (be_head_len),
      .frame_start  (frame_start),
      .frame_len    (frame_len),
      .mac_start_ok (mac_start_ok),
      .gap_active   (gap_active),
      .gap_ready    (gap_ready),
      .gap_rest     (gap_rest),
      .be_admit     (mut_out.be_admit),
      .window_max   (mut_out.window_max),
      .learning_held(mut_out.learning_held)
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

  // A reset may come at any time. The copy without the reset of ahead_limit_q holds its old value
  // through it, and loads the same value as the reference at the first edge after it, while the
  // pool is still empty from the reset, so admission never reads the difference.
  logic settled = 1'b0;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  logic state_equal;

  always_comb begin
    state_equal = u_ref.jobs == u_mut.jobs
               && u_ref.job_head == u_mut.job_head
               && u_ref.job_next == u_mut.job_next
               && u_ref.queue_ns == u_mut.queue_ns
               && u_ref.inflight == u_mut.inflight
               && u_ref.started_q == u_mut.started_q
               && u_ref.started_be_q == u_mut.started_be_q
               && u_ref.started_len_q == u_mut.started_len_q
               && u_ref.left_q == u_mut.left_q
               && u_ref.left_len_q == u_mut.left_len_q
               && u_ref.wire_words == u_mut.wire_words
               && u_ref.wire_ns_q == u_mut.wire_ns_q
               && u_ref.first_valid_q == u_mut.first_valid_q
               && u_ref.first_q == u_mut.first_q
               && u_ref.tl_q == u_mut.tl_q
               && u_ref.build_limit_q == u_mut.build_limit_q
               && u_ref.queue_limit_q == u_mut.queue_limit_q
               && u_ref.armed_q == u_mut.armed_q
               && u_ref.free_q == u_mut.free_q
               && u_ref.sample_valid_q == u_mut.sample_valid_q
               && u_ref.sample_q == u_mut.sample_q
               && u_ref.cal_cycle_q == u_mut.cal_cycle_q
               && u_ref.cycle_idle_q == u_mut.cycle_idle_q
               && u_ref.replaying_q == u_mut.replaying_q
               && u_ref.twelve_less_one_q == u_mut.twelve_less_one_q
               && u_ref.cycle_once_q == u_mut.cycle_once_q
               && u_ref.counting_q == u_mut.counting_q
               && u_ref.period_count_q == u_mut.period_count_q
               && u_ref.period_last_q == u_mut.period_last_q
               && u_ref.cur_sampled_q == u_mut.cur_sampled_q
               && u_ref.max_cur_q == u_mut.max_cur_q
               && u_ref.max_prev_q == u_mut.max_prev_q
               && u_ref.learning == u_mut.learning
               && u_ref.learning_q == u_mut.learning_q
               && u_ref.settle_q == u_mut.settle_q
               && u_ref.window_max == u_mut.window_max
               && u_ref.group_count_q == u_mut.group_count_q
               && u_ref.group_max_q == u_mut.group_max_q
               && u_ref.floor_cur_valid_q == u_mut.floor_cur_valid_q
               && u_ref.floor_cur_q == u_mut.floor_cur_q
               && u_ref.floor_prev_valid_q == u_mut.floor_prev_valid_q
               && u_ref.floor_prev_q == u_mut.floor_prev_q
               && u_ref.window_floor == u_mut.window_floor
               && u_ref.fit_limit_q == u_mut.fit_limit_q
               && u_ref.window_q == u_mut.window_q
               && u_ref.admit_q == u_mut.admit_q;
  end

  always_comb begin
    if (started) begin
      others_equal : assert (state_equal);
      if (rst_n) begin
        outputs_equal : assert (ref_out == mut_out);
        if (settled) begin
          limit_equal : assert (u_ref.ahead_limit_q == u_mut.ahead_limit_q);
        end else begin
          pool_empty : assert (u_ref.jobs == '0);
        end
      end
    end
  end

endmodule
