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
