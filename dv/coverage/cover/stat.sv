module stg_stat_ts_cover (
  input logic clk,
  input logic rst_n,
  input logic full,
  input logic pop,
  input logic head_valid
);

  statistics_timestamp_full_popped :
  cover property (@(posedge clk) disable iff (!rst_n) full && pop && head_valid);

endmodule

bind stg_stat_ts stg_stat_ts_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .full(full),
  .pop(pop),
  .head_valid(head_valid)
);

module stg_stat_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL
) (
  input logic                  clk,
  input logic                  rst_n,
  input stg_pkg::stg_reg_req_t reg_req,
  input logic                  snapshot,
  input logic                  launch_issue_valid,
  input logic [CFG.ports-1:0]  flush_issue_valid
);
  import stg_regmap_pkg::*;

  localparam int unsigned PORT_COUNTERS_END = S_TS_OVERFLOW + 8;
  localparam int unsigned STREAM_COUNTERS_END = SS_FLUSHED + 8;

  logic                            counter_high;
  logic                            stat_read;
  logic [stg_pkg::REG_ADDR_W-1:0]  last_read;

  assign stat_read = reg_req.valid && !reg_req.write
                     && ((reg_req.addr >= WIN_STAT_PORT_BASE && reg_req.addr < WIN_STAT_PORT_BASE + WIN_STAT_PORT_SIZE)
                         || (reg_req.addr >= WIN_STAT_STRM_BASE && reg_req.addr < WIN_STAT_STRM_BASE + WIN_STAT_STRM_SIZE));
  assign counter_high = stat_read && reg_req.addr[2]
                        && ((reg_req.addr < WIN_STAT_STRM_BASE && 32'(reg_req.addr[7:0]) < PORT_COUNTERS_END)
                            || (reg_req.addr >= WIN_STAT_STRM_BASE && 32'(reg_req.addr[5:0]) < STREAM_COUNTERS_END));

  // a request may stay valid for several cycles, so its own address does not count as the low word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_read <= '0;
    else if (stat_read) last_read <= reg_req.addr;
  end

  statistics_snapshot_with_update :
  cover property (@(posedge clk) disable iff (!rst_n) snapshot && (launch_issue_valid || |flush_issue_valid));

  statistics_high_word_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
    counter_high && last_read != reg_req.addr && last_read != reg_req.addr - 4);

endmodule

bind stg_stat stg_stat_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .reg_req(reg_req),
  .snapshot(snapshot),
  .launch_issue_valid(launch_issue_valid),
  .flush_issue_valid(flush_issue_valid)
);
