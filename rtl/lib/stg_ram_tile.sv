module stg_ram_tile #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 8192,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // macro shapes, earlier ones win a tie
  localparam int unsigned KINDS = 4;
  localparam int unsigned KIND_2048X39 = 0;
  localparam int unsigned KIND_256X32 = 1;
  localparam int unsigned KIND_256X256 = 2;
  localparam int unsigned KIND_128X64 = 3;

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_2048X39: return 39;
      KIND_256X32: return 32;
      KIND_256X256: return 256;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      KIND_2048X39: return 2048;
      KIND_256X32: return 256;
      KIND_256X256: return 256;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_count(int unsigned kind);
    return ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) *
        ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind));
  endfunction

  // Every macro is charged 8,192 bits on top of its own for halo and pin routing, so a deep
  // memory takes a few large macros rather than dozens of small ones.
  function automatic longint unsigned macro_cost(int unsigned kind);
    return longint'(macro_count(kind)) * (macro_width(kind) * macro_depth(kind) + 8192);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      if (macro_cost(kind) < macro_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = best_kind();
  localparam int unsigned MACRO_WIDTH = macro_width(KIND);
  localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0]             macro_addr;
  logic [       ROW_W-1:0]             row;
  logic [       ROW_W-1:0]             read_row;
  logic [      WIDE_W-1:0]             wdata_wide;
  logic [        ROWS-1:0][WIDE_W-1:0] rdata_row;

  // address split
  if (ROWS > 1) begin : g_rows
    assign macro_addr = addr[MACRO_ADDR_W-1:0];
    assign row = addr[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign macro_addr = MACRO_ADDR_W'(addr);
    assign row = '0;
  end

  assign wdata_wide = WIDE_W'(wdata);

  // macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic select;

    assign select = en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (KIND == KIND_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (KIND == KIND_256X32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (KIND == KIND_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (KIND == KIND_128X64) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // read row select, follows the macro output register
  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_row <= row;
    end
  end

  assign rdata = rdata_row[read_row][WIDTH-1:0];

`ifndef SYNTHESIS
  read_row_in_range :
  assert property (@(posedge clk) en |-> (32'(row) < ROWS))
  else $error("stg_ram_tile: row %0d past %0d", row, ROWS);
`endif

endmodule
