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
