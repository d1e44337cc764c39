module stg_cal_engine
  import stg_pkg::*;
  import stg_cal_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    localparam int unsigned INDEX_W = (CFG.entries > 1) ? $clog2(CFG.entries) : 1,
    localparam int unsigned COUNT_W = $clog2(CFG.entries + 1)
) (
    input logic      clk,
    input logic      rst_n,
    input stg_time_t tl,
    input stg_time_t limit_next,
    input stg_step_t step,
    input logic      rewind_done,

    // commit
    input  stg_commit_t               commit,
    output logic                      commit_done,
    input  stg_time_t                 admin_base,
    input  logic        [   NS_W-1:0] admin_cycle,
    input  logic        [COUNT_W-1:0] admin_count,

    // status
    output logic                    running,
    output logic                    oper_bank,
    output logic      [        1:0] phase,
    output stg_time_t               oper_base,
    output logic      [   NS_W-1:0] oper_cycle,
    output logic      [COUNT_W-1:0] oper_count,
    output stg_time_t               swap_time,
    output logic      [   NS_W-1:0] cal_cycle,
    output logic                    cal_switch,

    // host access to the administrative bank
    input  logic               host_valid,
    input  logic               host_write,
    input  logic               host_word,
    input  logic [INDEX_W-1:0] host_entry,
    input  logic [       31:0] host_wdata,
    output logic [       31:0] host_rdata,

    // requests
    output logic        req_valid,
    output stg_tt_req_t req,
    input  logic        req_ready,
    output stg_next_t   next,
    output logic        skip_evt
);

  // swap control to the walk
  logic      [    NS_W-1:0] run_cycle;
  logic      [ COUNT_W-1:0] run_count;
  logic      [ INDEX_W-1:0] last_index;
  stg_time_t                block_time;
  logic                     block_fresh;
  logic                     hold;
  logic                     switch_now;
  logic                     reanchor_done;
  stg_time_t                anchor_result;
  logic                     point_ok;
  stg_time_t                point;

  // head of the walk
  logic                     head_valid;
  stg_time_t                head_sched;
  logic                     head_before_block;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the assertions and the coverage points
  stg_time_t                change;
  logic                     head_due;
  logic                     emit;
  logic                     fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // operational bank reads
  logic                     read_en;
  logic      [ INDEX_W-1:0] read_index;
  logic      [    NS_W-1:0] read_offset;
  logic      [STREAM_W-1:0] read_stream;

  stg_cal_swap #(
      .CFG(CFG)
  ) u_swap (
      .clk              (clk),
      .rst_n            (rst_n),
      .tl               (tl),
      .limit_next       (limit_next),
      .step_valid       (step.valid),
      .rewind_done      (rewind_done),
      .commit           (commit),
      .commit_done      (commit_done),
      .admin_base       (admin_base),
      .admin_cycle      (admin_cycle),
      .admin_count      (admin_count),
      .running          (running),
      .oper_bank        (oper_bank),
      .phase            (phase),
      .oper_base        (oper_base),
      .oper_cycle       (oper_cycle),
      .oper_count       (oper_count),
      .swap_time        (swap_time),
      .change           (change),
      .head_valid       (head_valid),
      .head_sched       (head_sched),
      .head_before_block(head_before_block),
      .run_cycle        (run_cycle),
      .run_count        (run_count),
      .last_index       (last_index),
      .block_time       (block_time),
      .block_fresh      (block_fresh),
      .hold             (hold),
      .switch_now       (switch_now),
      .reanchor_done    (reanchor_done),
      .anchor_result    (anchor_result),
      .point_ok         (point_ok),
      .point            (point)
  );

  stg_cal_walk #(
      .CFG(CFG)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .tl               (tl),
      .limit_next       (limit_next),
      .step             (step),
      .running          (running),
      .phase            (phase),
      .swap_time        (swap_time),
      .run_cycle        (run_cycle),
      .run_count        (run_count),
      .last_index       (last_index),
      .block_time       (block_time),
      .block_fresh      (block_fresh),
      .hold             (hold),
      .switch_now       (switch_now),
      .reanchor_done    (reanchor_done),
      .anchor_result    (anchor_result),
      .point_ok         (point_ok),
      .point            (point),
      .read_en          (read_en),
      .read_index       (read_index),
      .read_offset      (read_offset),
      .read_stream      (read_stream),
      .head_valid       (head_valid),
      .head_sched       (head_sched),
      .head_before_block(head_before_block),
      .head_due         (head_due),
      .emit             (emit),
      .fifo_in_ready    (fifo_in_ready),
      .req_valid        (req_valid),
      .req              (req),
      .req_ready        (req_ready),
      .next             (next),
      .skip_evt         (skip_evt)
  );

  // the walk emits nothing with no entries, so an empty calendar shows as none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_cycle <= '0;
    end else begin
      cal_cycle <= (running && run_count != '0) ? run_cycle : '0;
    end
  end

  // The bank flips at every swap and at every return to the old calendar at a step. A flip counts
  // once the walk runs free again, so a step that takes the walk back to the calendar it ran
  // before counts as no switch.
  logic walked_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_bank <= 1'b0;
      cal_switch  <= 1'b0;
    end else begin
      cal_switch <= !hold && (oper_bank != walked_bank);
      if (!hold) begin
        walked_bank <= oper_bank;
      end
    end
  end

  stg_cal_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .oper_bank  (oper_bank),
      .read_en    (read_en),
      .read_index (read_index),
      .read_offset(read_offset),
      .read_stream(read_stream),
      .host_valid (host_valid),
      .host_write (host_write),
      .host_word  (host_word),
      .host_entry (host_entry),
      .host_wdata (host_wdata),
      .host_rdata (host_rdata)
  );

`ifndef SYNTHESIS
  cycle_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_cycle == '0 || (cal_cycle >= NS_W'(stg_regmap_pkg::CYCLE_NS_MIN)
                        && cal_cycle <= NS_W'(stg_regmap_pkg::CYCLE_NS_MAX)))
  else $error("stg_cal_engine: cycle output %0d ns outside the cycle range", cal_cycle);

  switch_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cal_switch |=> !cal_switch)
  else $error("stg_cal_engine: calendar switch longer than one cycle");

  old_before_change :
  assert property (@(posedge clk) disable iff (!rst_n) emit && phase == PHASE_ANCHOR |-> time_lt(
      head_sched, change
  ))
  else $error("stg_cal_engine: old entry at or after the change time while anchoring");
`endif

endmodule
