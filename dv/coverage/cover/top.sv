module stg_top_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
  localparam int unsigned COUNT_W = $clog2(CFG.entries + 1)
) (
  input logic                              clk,
  input logic                              rst_n,
  input logic                              strm_commit_done,
  input logic [CFG.ports-1:0]              cal_running,
  input logic [CFG.ports-1:0][COUNT_W-1:0] cal_count
);

  logic [CFG.ports-1:0] cal_idle;

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) cal_idle[p] = !cal_running[p] || cal_count[p] == 0;
  end

  commit_done_idle_calendar :
  cover property (@(posedge clk) disable iff (!rst_n) strm_commit_done && |cal_idle);

endmodule

// the stream commit and the calendar state meet only at the top
bind stg_top stg_top_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk_core),
  .rst_n(core_rst_n),
  .strm_commit_done(strm_commit_done),
  .cal_running(u_cal.running),
  .cal_count(u_cal.oper_count)
);
