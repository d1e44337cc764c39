module stg_stage_cover (
  input logic                clk,
  input logic                rst_n,
  input logic                alloc_valid,
  input stg_pkg::stg_alloc_t alloc,
  input logic                alloc_ready
);

  lane_tt_job_waits_for_space :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc.be && !alloc_ready);

endmodule

bind stg_stage stg_stage_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .alloc_valid(alloc_valid),
  .alloc(alloc),
  .alloc_ready(alloc_ready)
);
