module stg_cal_bank
  import stg_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    localparam int unsigned INDEX_W = (CFG.entries > 1) ? $clog2(CFG.entries) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic oper_bank,

    // walk reads of the operational bank
    input  logic                read_en,
    input  logic [ INDEX_W-1:0] read_index,
    output logic [    NS_W-1:0] read_offset,
    output logic [STREAM_W-1:0] read_stream,

    // host access to the administrative bank
    input  logic               host_valid,
    input  logic               host_write,
    input  logic               host_word,
    input  logic [INDEX_W-1:0] host_entry,
    input  logic [       31:0] host_wdata,
    output logic [       31:0] host_rdata
);

  logic [1:0]               offset_en;
  logic [1:0]               offset_we;
  logic [1:0]               stream_en;
  logic [1:0]               stream_we;
  logic [1:0][ INDEX_W-1:0] bank_addr;
  logic [1:0][    NS_W-1:0] offset_rdata;
  logic [1:0][STREAM_W-1:0] stream_rdata;
  logic                     host_bank_q;
  logic                     host_word_q;

  // bank ports: the engine owns the operational bank, the host the other one
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic engine_side;
    assign engine_side  = (oper_bank == 1'(b));
    assign offset_en[b] = engine_side ? read_en : host_valid && (!host_write || !host_word);
    assign offset_we[b] = !engine_side && host_write;
    assign stream_en[b] = engine_side ? read_en : host_valid && (!host_write || host_word);
    assign stream_we[b] = !engine_side && host_write;
    assign bank_addr[b] = engine_side ? read_index : host_entry;

    stg_ram_sp #(
        .WIDTH(NS_W),
        .DEPTH(CFG.entries)
    ) u_offset (
        .clk  (clk),
        .en   (offset_en[b]),
        .we   (offset_we[b]),
        .addr (bank_addr[b]),
        .wdata(host_wdata),
        .rdata(offset_rdata[b])
    );

    stg_ram_sp #(
        .WIDTH(STREAM_W),
        .DEPTH(CFG.entries)
    ) u_stream (
        .clk  (clk),
        .en   (stream_en[b]),
        .we   (stream_we[b]),
        .addr (bank_addr[b]),
        .wdata(host_wdata[STREAM_W-1:0]),
        .rdata(stream_rdata[b])
    );
  end

  assign read_offset = offset_rdata[oper_bank];
  assign read_stream = stream_rdata[oper_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_bank_q <= 1'b0;
      host_word_q <= 1'b0;
    end else if (host_valid) begin
      host_bank_q <= !oper_bank;
      host_word_q <= host_word;
    end
  end

  assign host_rdata = host_word_q ? 32'(stream_rdata[host_bank_q]) : offset_rdata[host_bank_q];

`ifndef SYNTHESIS
  host_off_operational_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_valid |-> !(offset_en[oper_bank] && offset_we[oper_bank])
                && !(stream_en[oper_bank] && stream_we[oper_bank]))
  else $error("stg_cal_bank: host access reached the operational bank");
`endif

endmodule
