module stg_mac_cover (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 launch_valid,
  input stg_pkg::stg_launch_t launch,
  input logic [2:0]           dic
);

  launch_late :
  cover property (@(posedge clk) disable iff (!rst_n) launch_valid && launch.late);

  covergroup launch_cg @(posedge clk);
    option.per_instance = 1;
    dic_at_launch : coverpoint dic iff (rst_n && launch_valid);
    be_length_mod8 : coverpoint launch.rec.len[2:0] iff (rst_n && launch_valid && launch.rec.be);
  endgroup

  launch_cg launch_cover = new();

endmodule

bind stg_mac stg_mac_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .launch_valid(launch_valid),
  .launch(launch),
  .dic(dic)
);
