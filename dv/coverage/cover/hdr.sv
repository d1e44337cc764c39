module stg_hdr_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL
) (
  input logic                              clk,
  input logic                              rst_n,
  input logic [CFG.ports-1:0]              tt_job_valid,
  input stg_pkg::stg_job_t [CFG.ports-1:0] tt_job,
  input logic [CFG.ports-1:0]              tt_job_ready,
  input logic [CFG.ports-1:0]              be_job_valid,
  input stg_pkg::stg_job_t [CFG.ports-1:0] be_job,
  input logic [CFG.ports-1:0]              be_job_ready
);
  import stg_pkg::*;

  logic [7:0] mode_taken;

  always_comb begin
    mode_taken = '0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (tt_job_valid[p] && tt_job_ready[p]) mode_taken[tt_job[p].pay_mode] = 1'b1;
      if (be_job_valid[p] && be_job_ready[p]) mode_taken[be_job[p].pay_mode] = 1'b1;
    end
  end

  lane_payload_prbs7 :
  cover property (@(posedge clk) disable iff (!rst_n) mode_taken[PAY_PRBS7]);

  lane_payload_prbs15 :
  cover property (@(posedge clk) disable iff (!rst_n) mode_taken[PAY_PRBS15]);

  lane_payload_prbs23 :
  cover property (@(posedge clk) disable iff (!rst_n) mode_taken[PAY_PRBS23]);

  lane_payload_prbs31 :
  cover property (@(posedge clk) disable iff (!rst_n) mode_taken[PAY_PRBS31]);

  lane_payload_incrementing :
  cover property (@(posedge clk) disable iff (!rst_n) mode_taken[PAY_INCR]);

  lane_payload_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) mode_taken[PAY_FIXED]);

  lane_be_job_waits_tt_passes :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(be_job_valid & ~be_job_ready & tt_job_valid & tt_job_ready));

endmodule

bind stg_hdr stg_hdr_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .tt_job_valid(tt_job_valid),
  .tt_job(tt_job),
  .tt_job_ready(tt_job_ready),
  .be_job_valid(be_job_valid),
  .be_job(be_job),
  .be_job_ready(be_job_ready)
);
