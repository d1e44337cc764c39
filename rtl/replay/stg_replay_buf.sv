module stg_replay_buf
  import stg_pkg::*;
#(
    parameter  int unsigned ROWS  = 512,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // beat write, never refused
    input logic                 write_en,
    input logic [    ROW_W-1:0] write_row,
    input logic [RP_DATA_W-1:0] write_data,

    // header reads of the parser
    input  logic                 parse_req,
    input  logic [    ROW_W-1:0] parse_row,
    output logic                 parse_grant,
    output logic                 parse_valid,
    output logic [RP_DATA_W-1:0] parse_data,

    // row reads of the line reader
    input  logic                 line_req,
    input  logic [    ROW_W-1:0] line_row,
    output logic                 line_grant,
    output logic                 line_valid,
    output logic [RP_DATA_W-1:0] line_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_ROWS = ROWS / BANKS;
  localparam int unsigned INDEX_W = ROW_W - 1;

  // Rows alternate between the banks, and the beats of a port fill consecutive rows, so a bank
  // takes a write at most every other cycle and a read waits at most one cycle for it.
  logic [BANKS-1:0]                bank_en;
  logic [BANKS-1:0]                bank_we;
  logic [BANKS-1:0][  INDEX_W-1:0] bank_addr;
  logic [BANKS-1:0][RP_DATA_W-1:0] bank_rdata;
  logic                            parse_bank;
  logic                            line_bank;
  logic                            parse_bank_q;
  logic                            line_bank_q;

  assign parse_bank = parse_row[0];
  assign line_bank = line_row[0];

  // bank arbitration: the write first, then the line reader
  assign line_grant = line_req && !(write_en && (write_row[0] == line_bank));
  assign parse_grant = parse_req && !(write_en && (write_row[0] == parse_bank))
                    && !(line_grant && (line_bank == parse_bank));

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = '0;
      if (write_en && (32'(write_row[0]) == b)) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = write_row[ROW_W-1:1];
      end else if (line_grant && (32'(line_bank) == b)) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = line_row[ROW_W-1:1];
      end else if (parse_grant && (32'(parse_bank) == b)) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = parse_row[ROW_W-1:1];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    stg_ram_sp #(
        .WIDTH(RP_DATA_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(write_data),
        .rdata(bank_rdata[b])
    );
  end

  // read returns, one cycle after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid  <= 1'b0;
      line_valid   <= 1'b0;
      parse_bank_q <= 1'b0;
      line_bank_q  <= 1'b0;
    end else begin
      parse_valid  <= parse_grant;
      line_valid   <= line_grant;
      parse_bank_q <= parse_bank;
      line_bank_q  <= line_bank;
    end
  end

  assign parse_data = bank_rdata[parse_bank_q];
  assign line_data  = bank_rdata[line_bank_q];

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  one_access_a_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(line_grant && parse_grant && (line_bank == parse_bank)))
  else $error("stg_replay_buf: two reads granted on one bank");

  write_never_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_en |-> !(line_grant && (line_bank == write_row[0]))
                 && !(parse_grant && (parse_bank == write_row[0])))
  else $error("stg_replay_buf: read granted on the bank of a write");

  rows_even :
  assert property (@(posedge clk) (ROWS % BANKS) == 0 && (1 << ROW_W) == ROWS)
  else $error("stg_replay_buf: %0d rows is not a power of two", ROWS);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
