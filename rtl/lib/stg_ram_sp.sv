module stg_ram_sp #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;

`ifdef STG_ASAP7_MACROS
  localparam bit USE_MACROS = (BITS > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
    stg_ram_tile #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tile (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // the wrapper has no reset, so its checks start after the first edge
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  addr_in_range :
  assert property (@(posedge clk) started && en |-> (32'(addr) < DEPTH))
  else $error("stg_ram_sp: address %0d out of range %0d", addr, DEPTH);

  controls_known :
  assert property (@(posedge clk) started |-> !$isunknown(en) && (!en || !$isunknown({we, addr})))
  else $error("stg_ram_sp: unknown control");
`endif

endmodule
