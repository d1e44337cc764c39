module miter_bg_admit (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  cfg_write,
  input logic                [stg_pkg::SLOT_W-1:0] cfg_slot,
  input logic                [             1:0] cfg_word,
  input logic                [            31:0] cfg_wdata,
  input stg_pkg::stg_time_t                     tl,
  input logic                                  be_req_ready,
  input logic                                  be_done_valid,
  input stg_pkg::stg_be_done_t                  be_done,
  input stg_pkg::stg_next_t                     stage_next,
  input stg_pkg::stg_next_t                     lane_next,
  input stg_pkg::stg_next_t                     strm_next,
  input stg_pkg::stg_next_t                     cal_next,
  input logic                                  be_head_valid,
  input logic                [ stg_pkg::LEN_W-1:0] be_head_len,
  input logic                [stg_pkg::SLOT_W-1:0] be_head_slot,
  input logic                                  mac_start_ok,
  input logic                                  step_valid,
  input logic                                  be_start,
  input logic                                  frame_start,
  input logic                [ stg_pkg::LEN_W-1:0] frame_len,
  input logic                                  be_take_valid,
  input stg_pkg::stg_be_take_t                  be_take
);

  import stg_pkg::*;

  localparam stg_cfg_t CFG = STG_CFG_FULL;
  localparam int unsigned SLOTS = CFG.be_slots;

  logic [31:0]              cfg_rdata;
  logic                     be_req_valid;
  stg_be_req_t              be_req;
  logic                     be_grant;
  logic [SLOTS-1:0]         ref_admit;
  logic [SLOTS-1:0]         mut_admit;

  stg_bg_engine #(
    .CFG (CFG),
    .PORT(0)
  ) u_engine (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_write    (cfg_write),
    .cfg_slot     (cfg_slot),
    .cfg_word     (cfg_word),
    .cfg_wdata    (cfg_wdata),
    .cfg_rdata    (cfg_rdata),
    .tl           (tl),
    .be_req_valid (be_req_valid),
    .be_req       (be_req),
    .be_req_ready (be_req_ready),
    .be_done_valid(be_done_valid),
    .be_done      (be_done),
    .stage_next   (stage_next),
    .lane_next    (lane_next),
    .strm_next    (strm_next),
    .cal_next     (cal_next),
    .be_head_valid(be_head_valid),
    .be_head_len  (be_head_len),
    .be_head_slot (be_head_slot),
    .mac_start_ok (mac_start_ok),
    .step_valid   (step_valid),
    .be_grant     (be_grant),
    .be_start     (be_start),
    .frame_start  (frame_start),
    .frame_len    (frame_len),
    .be_admit     (ref_admit),
    .be_take_valid(be_take_valid),
    .be_take      (be_take)
  );

  // the mutated admission sees exactly the inputs of the one inside the engine
  stg_bg_admit_mutant #(
    .CFG   (CFG),
    .REST_W(18)
  ) u_mut (
    .clk          (clk),
    .rst_n        (rst_n),
    .tl           (tl),
    .sources      (u_engine.sources),
    .step_valid   (step_valid),
    .be_done_valid(be_done_valid),
    .be_done      (be_done),
    .be_take_valid(be_take_valid),
    .be_take      (be_take),
    .be_start     (be_start),
    .be_head_slot (be_head_slot),
    .frame_start  (frame_start),
    .frame_len    (frame_len),
    .mac_start_ok (mac_start_ok),
    .gap_active   (u_engine.gap_active),
    .gap_ready    (u_engine.gap_ready),
    .gap_rest     (u_engine.gap_rest),
    .be_admit     (mut_admit)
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

  // Requests handed over and not yet answered, and jobs made and not yet taken, per slot. The
  // environment answers only a request the engine handed over and takes only a job in the pool.
  logic [SLOTS-1:0][1:0] asked;
  logic [SLOTS-1:0][1:0] pooled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked  <= '0;
      pooled <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        asked[s] <= asked[s] + 2'(be_req_valid && be_req_ready && be_req.slot == SLOT_W'(s)) -
            2'(be_done_valid && be_done.slot == SLOT_W'(s));
        pooled[s] <= pooled[s] + 2'(be_done_valid && !be_done.dropped &&
                                    be_done.slot == SLOT_W'(s)) -
            2'(be_take_valid && be_take.slot == SLOT_W'(s));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!be_done_valid || asked[be_done.slot] != '0);
      assume (!be_take_valid || pooled[be_take.slot] != '0);
    end
  end

  // The two differ only in the head of a slot left with no job, which admission does not read.
  // The request limit, as these counts relate to it, keeps a third job out of the pool.
  logic state_equal;
  logic counts_follow;

  always_comb begin
    state_equal = u_engine.u_admit.jobs == u_mut.jobs
               && u_engine.u_admit.job_next == u_mut.job_next
               && u_engine.u_admit.queue_ns == u_mut.queue_ns
               && u_engine.u_admit.inflight == u_mut.inflight
               && u_engine.u_admit.started_q == u_mut.started_q
               && u_engine.u_admit.started_be_q == u_mut.started_be_q
               && u_engine.u_admit.started_len_q == u_mut.started_len_q
               && u_engine.u_admit.wire_words == u_mut.wire_words
               && u_engine.u_admit.wire_ns_q == u_mut.wire_ns_q
               && u_engine.u_admit.first_valid_q == u_mut.first_valid_q
               && u_engine.u_admit.first_q == u_mut.first_q
               && u_engine.u_admit.tl_q == u_mut.tl_q
               && u_engine.u_admit.build_limit_q == u_mut.build_limit_q
               && u_engine.u_admit.queue_limit_q == u_mut.queue_limit_q
               && u_engine.u_admit.admit_q == u_mut.admit_q;
    counts_follow = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (u_engine.u_admit.jobs[s] != '0 && u_engine.u_admit.job_head[s] != u_mut.job_head[s]) begin
        state_equal = 1'b0;
      end
      if (32'(u_engine.pending[s]) != 32'(pooled[s]) + 32'(asked[s]) +
          32'(be_req_valid && be_req.slot == SLOT_W'(s)) ||
          32'(u_engine.u_admit.jobs[s]) != 32'(pooled[s]) || 32'(u_engine.pending[s]) > 2) begin
        counts_follow = 1'b0;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      admit_equal : assert (ref_admit == mut_admit);
      admit_state_related : assert (state_equal);
      requests_counted : assert (counts_follow);
    end
  end

endmodule
