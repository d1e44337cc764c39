module stg_stage_cover (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    alloc_valid,
  input stg_pkg::stg_alloc_t     alloc,
  input logic                    alloc_ready,
  input logic                    tt_due,
  input logic                    mac_start_ok,
  input stg_pkg::stg_step_t      step,
  input logic                    step_busy,
  input logic                    rewind_valid,
  input logic                    head_flush,
  input stg_pkg::stg_rec_t       tt_head,
  input logic                    lane_flush_valid,
  input stg_pkg::stg_flush_evt_t lane_flush,
  input logic                    lane_flush_ready
);
  import stg_pkg::*;

  logic head_injected;
  logic lane_injected;

  // a skipped number shows as a frame number past the row it rewinds to, and only in a staged record
  assign head_injected = tt_head.bad_fcs || 32'(tt_head.len) == LEN_RUNT || 32'(tt_head.len) == LEN_OVERSIZE
                         || tt_head.seq != tt_head.seq_state.seq;
  assign lane_injected = 32'(lane_flush.len) == LEN_RUNT || 32'(lane_flush.len) == LEN_OVERSIZE;

  lane_tt_job_waits_for_space :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc.be && !alloc_ready);

  launch_tt_due_wire_busy :
  cover property (@(posedge clk) disable iff (!rst_n) tt_due && !mac_start_ok);

  step_during_rewind :
  cover property (@(posedge clk) disable iff (!rst_n) step.valid && (step_busy || rewind_valid));

  injection_flushed_rewound :
  cover property (@(posedge clk) disable iff (!rst_n)
    (head_flush && head_injected) || (lane_flush_valid && lane_flush_ready && lane_injected));

endmodule

bind stg_stage stg_stage_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .alloc_valid(alloc_valid),
  .alloc(alloc),
  .alloc_ready(alloc_ready),
  .tt_due(tt_due),
  .mac_start_ok(mac_start_ok),
  .step(step),
  .step_busy(step_busy),
  .rewind_valid(rewind_valid),
  .head_flush(head_flush),
  .tt_head(tt_head),
  .lane_flush_valid(lane_flush_valid),
  .lane_flush(lane_flush),
  .lane_flush_ready(lane_flush_ready)
);
