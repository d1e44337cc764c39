module stg_ptc_cover (
  input logic                clk,
  input logic                rst_n,
  input stg_pkg::stg_reg_req_t reg_req,
  input logic                reg_write,
  input logic [11:0]         offset,
  input stg_pkg::stg_step_t  step
);
  import stg_regmap_pkg::*;

  logic stepping;
  logic backward;

  // the event of the last control write tells a step from a set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepping <= 1'b0;
      backward <= 1'b0;
    end else if (reg_write && offset == 12'(P_CTRL) && (reg_req.wdata[P_CTRL_SET] || reg_req.wdata[P_CTRL_STEP])) begin
      stepping <= reg_req.wdata[P_CTRL_STEP] && !reg_req.wdata[P_CTRL_SET];
      backward <= reg_req.wdata[P_CTRL_STEP_NEG];
    end
  end

  step_forward :
  cover property (@(posedge clk) disable iff (!rst_n) step.valid && stepping && !backward);

  step_backward :
  cover property (@(posedge clk) disable iff (!rst_n) step.valid && stepping && backward);

endmodule

bind stg_ptc stg_ptc_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .reg_req(reg_req),
  .reg_write(reg_write),
  .offset(offset),
  .step(step)
);
