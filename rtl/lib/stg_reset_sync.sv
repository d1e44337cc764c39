module stg_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-1:0] chain;

  // asynchronous assert, synchronous release
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = chain[STAGES-1];

`ifndef SYNTHESIS
  release_after_input :
  assert property (@(posedge clk) !rst_n_out ##1 rst_n_out |-> $past(rst_n_in))
  else $error("stg_reset_sync: released while input asserted");
`endif

endmodule
