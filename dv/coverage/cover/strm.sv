module stg_strm_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic [CFG.ports-1:0]             tt_req_valid,
  input logic [CFG.ports-1:0]             tt_req_ready,
  input logic [CFG.ports-1:0]             be_req_valid,
  input logic [CFG.ports-1:0]             be_req_ready,
  input logic [CFG.ports-1:0]             tt_job_valid,
  input stg_pkg::stg_job_t [CFG.ports-1:0] tt_job,
  input logic [CFG.ports-1:0]             tt_job_ready,
  input logic [CFG.ports-1:0]             be_job_valid,
  input stg_pkg::stg_job_t [CFG.ports-1:0] be_job,
  input logic [CFG.ports-1:0]             be_job_ready,
  input logic [CFG.ports-1:0]             drop_evt
);

  localparam int BUSY_RUN = 1000;
  localparam int BLOCKED_RUN = 64;

  logic                 request_taken;
  int                   busy_cycles;
  logic [CFG.ports-1:0] job_taken;
  int                   blocked_cycles[CFG.ports];
  logic                 blocked_while_others_run;
  logic                 inject_bad_fcs;
  logic                 inject_runt;
  logic                 inject_oversize;
  logic                 inject_skip;

  assign request_taken = |{tt_req_valid & tt_req_ready, be_req_valid & be_req_ready};
  assign job_taken = (tt_job_valid & tt_job_ready) | (be_job_valid & be_job_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
      for (int p = 0; p < CFG.ports; p++) blocked_cycles[p] <= 0;
    end else begin
      busy_cycles <= request_taken ? busy_cycles + 1 : 0;
      for (int p = 0; p < CFG.ports; p++) begin
        blocked_cycles[p] <= (tt_job_valid[p] && !tt_job_ready[p]) ? blocked_cycles[p] + 1 : 0;
      end
    end
  end

  // a skipped sequence number shows as a job that carries more than its saved state
  always_comb begin
    blocked_while_others_run = 1'b0;
    inject_bad_fcs = 1'b0;
    inject_runt = 1'b0;
    inject_oversize = 1'b0;
    inject_skip = 1'b0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (blocked_cycles[p] >= BLOCKED_RUN && |(job_taken & ~(CFG.ports'(1) << p))) begin
        blocked_while_others_run = 1'b1;
      end
      if (tt_job_valid[p] && tt_job_ready[p]) begin
        inject_bad_fcs |= tt_job[p].bad_fcs;
        inject_runt |= (32'(tt_job[p].len) == stg_pkg::LEN_RUNT);
        inject_oversize |= (32'(tt_job[p].len) == stg_pkg::LEN_OVERSIZE);
        inject_skip |= (tt_job[p].seq != tt_job[p].seq_state.seq);
      end
      if (be_job_valid[p] && be_job_ready[p]) begin
        inject_bad_fcs |= be_job[p].bad_fcs;
        inject_runt |= (32'(be_job[p].len) == stg_pkg::LEN_RUNT);
        inject_oversize |= (32'(be_job[p].len) == stg_pkg::LEN_OVERSIZE);
        inject_skip |= (be_job[p].seq != be_job[p].seq_state.seq);
      end
    end
  end

  request_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |drop_evt);

  request_stage_busy_1000_cycles :
  cover property (@(posedge clk) disable iff (!rst_n) busy_cycles >= BUSY_RUN);

  request_port_blocked_others_run :
  cover property (@(posedge clk) disable iff (!rst_n) blocked_while_others_run);

  injection_bad_fcs :
  cover property (@(posedge clk) disable iff (!rst_n) inject_bad_fcs);

  injection_runt :
  cover property (@(posedge clk) disable iff (!rst_n) inject_runt);

  injection_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) inject_oversize);

  injection_skip_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) inject_skip);

endmodule

bind stg_strm stg_strm_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .tt_req_valid(tt_req_valid),
  .tt_req_ready(tt_req_ready),
  .be_req_valid(be_req_valid),
  .be_req_ready(be_req_ready),
  .tt_job_valid(tt_job_valid),
  .tt_job(tt_job),
  .tt_job_ready(tt_job_ready),
  .be_job_valid(be_job_valid),
  .be_job(be_job),
  .be_job_ready(be_job_ready),
  .drop_evt(drop_evt)
);
