module stg_cal_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [CFG.ports-1:0] skip_evt
);

  calendar_skipped_entry :
  cover property (@(posedge clk) disable iff (!rst_n) |skip_evt);

endmodule

bind stg_cal stg_cal_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .skip_evt(skip_evt)
);

module stg_cal_engine_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
  localparam int unsigned COUNT_W = $clog2(CFG.entries + 1)
) (
  input logic                       clk,
  input logic                       rst_n,
  input stg_pkg::stg_step_t         step,
  input stg_pkg::stg_commit_t       commit,
  input logic                       commit_done,
  input stg_pkg::stg_time_t         admin_base,
  input logic [COUNT_W-1:0]         admin_count,
  input logic [1:0]                 phase,
  input logic [stg_pkg::NS_W-1:0]   oper_cycle,
  input logic [COUNT_W-1:0]         oper_count,
  input stg_pkg::stg_time_t         swap_time,
  input logic                       head_valid,
  input logic                       head_due,
  input logic                       fifo_in_ready
);
  import stg_pkg::*;

  // phases as the engine reports them in C_STATE
  localparam logic [1:0] ARMED = 2'd2;
  localparam logic [1:0] SWAPPED = 2'd3;

  stg_time_t change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) change <= '0;
    else if (commit.valid) change <= commit.change;
  end

  commit_swap_at_change :
  cover property (@(posedge clk) disable iff (!rst_n) phase == ARMED && swap_time == change);

  commit_base_before_change :
  cover property (@(posedge clk) disable iff (!rst_n) commit.valid && admin_base < commit.change);

  commit_base_after_change :
  cover property (@(posedge clk) disable iff (!rst_n) commit.valid && admin_base > commit.change);

  calendar_fifo_full_stall :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && head_due && !fifo_in_ready);

  calendar_entries_none :
  cover property (@(posedge clk) disable iff (!rst_n) commit.valid && admin_count == 0);

  calendar_entries_all :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done ##1 oper_count == COUNT_W'(CFG.entries));

  calendar_cycle_shortest :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done ##1 oper_cycle == NS_W'(1_000));

  calendar_cycle_longest :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done ##1 oper_cycle == NS_W'(1_000_000_000));

  step_before_swap :
  cover property (@(posedge clk) disable iff (!rst_n) step.valid && phase == ARMED);

  step_after_swap :
  cover property (@(posedge clk) disable iff (!rst_n) step.valid && phase == SWAPPED);

endmodule

bind stg_cal_engine stg_cal_engine_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .step(step),
  .commit(commit),
  .commit_done(commit_done),
  .admin_base(admin_base),
  .admin_count(admin_count),
  .phase(phase),
  .oper_cycle(oper_cycle),
  .oper_count(oper_count),
  .swap_time(swap_time),
  .head_valid(head_valid),
  .head_due(head_due),
  .fifo_in_ready(fifo_in_ready)
);
