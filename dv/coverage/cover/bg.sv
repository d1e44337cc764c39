module stg_bg_engine_cover (
  input logic clk,
  input logic rst_n,
  input logic be_head_valid,
  input logic mac_start_ok,
  input logic grant_fits
);

  launch_guard_band_refuses :
  cover property (@(posedge clk) disable iff (!rst_n) be_head_valid && mac_start_ok && !grant_fits);

endmodule

bind stg_bg_engine stg_bg_engine_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .be_head_valid(be_head_valid),
  .mac_start_ok(mac_start_ok),
  .grant_fits(grant_fits)
);
