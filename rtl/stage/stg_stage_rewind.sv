module stg_stage_rewind #(
    parameter int unsigned DEPTH = 512
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // flush events in
    input  logic                    push_valid,
    input  stg_pkg::stg_flush_evt_t push,
    output logic                    full,
    // rewinds out
    output logic                    out_valid,
    output stg_pkg::stg_flush_evt_t out,
    input  logic                    out_ready,
    output logic                    empty,
    output logic                    tt_queued
);

  import stg_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BANK_ADDR_W = ADDR_W - 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  // entries stored, in the read register and in the output stage
  localparam int unsigned HELD_W = $clog2(DEPTH + OUT_DEPTH + 2);

  logic           [     ADDR_W-1:0] write_ptr;
  logic           [     ADDR_W-1:0] read_ptr;
  logic           [       ADDR_W:0] stored;
  logic                             read_go;
  logic                             read_q;
  logic                             read_bank_q;
  logic           [OUT_COUNT_W-1:0] out_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the assertions
  logic                             out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic           [      BANKS-1:0] bank_write;
  logic           [      BANKS-1:0] bank_read;
  logic           [BANK_ADDR_W-1:0] bank_addr    [BANKS];
  stg_flush_evt_t                   bank_rdata   [BANKS];

  logic           [     HELD_W-1:0] tt_count;
  logic                             tt_push;
  logic                             tt_pop;

  assign full = (32'(stored) >= DEPTH);
  assign empty = (stored == '0) && !read_q && !out_valid;

  // a push always wins its bank, and the read tries again next cycle, after which the two
  // pointers sit on opposite banks and both run at full rate
  assign read_go = (stored != '0) && (32'(out_count) + 32'(read_q) < OUT_DEPTH) &&
      !(push_valid && (write_ptr[0] == read_ptr[0]));

  // banks by entry parity
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_write[b] = push_valid && (write_ptr[0] == 1'(b));
    assign bank_read[b]  = read_go && (read_ptr[0] == 1'(b));
    assign bank_addr[b]  = bank_write[b] ? write_ptr[ADDR_W-1:1] : read_ptr[ADDR_W-1:1];

    stg_ram_sp #(
        .WIDTH($bits(stg_flush_evt_t)),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_write[b] || bank_read[b]),
        .we   (bank_write[b]),
        .addr (bank_addr[b]),
        .wdata(push),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      stored <= stored + (ADDR_W + 1)'(push_valid) - (ADDR_W + 1)'(read_go);
      read_q <= read_go;
      if (push_valid) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_go) begin
        read_ptr <= read_ptr + 1'b1;
        read_bank_q <= read_ptr[0];
      end
    end
  end

  // time-triggered entries, the offered one included
  assign tt_push = push_valid && !push.be && !push.replay;
  assign tt_pop  = out_valid && out_ready && !out.be && !out.replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_count <= '0;
    end else begin
      tt_count <= tt_count + HELD_W'(tt_push) - HELD_W'(tt_pop);
    end
  end

  assign tt_queued = (tt_count != '0);

  // output stage
  stg_fifo #(
      .T(stg_flush_evt_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (read_q),
      .in_ready (out_in_ready),
      .in_data  (bank_rdata[read_bank_q]),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out),
      .count    (out_count)
  );

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  depth_even :
  assert property (@(posedge clk) DEPTH == (BANKS << BANK_ADDR_W))
  else $error("stg_stage_rewind: depth %0d is not two banks of a power of two", DEPTH);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !full)
  else $error("stg_stage_rewind: push into a full queue");

  output_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> out_in_ready)
  else $error("stg_stage_rewind: output stage overflow");

  stored_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored) <= DEPTH)
  else $error("stg_stage_rewind: %0d entries stored", stored);

  tt_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(tt_count) <= 32'(stored) + 32'(read_q) + 32'(out_count))
  else $error("stg_stage_rewind: %0d time-triggered entries counted", tt_count);

  tt_offer_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out.be && !out.replay |-> tt_queued)
  else $error("stg_stage_rewind: time-triggered rewind offered while none is counted");

  rewind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out
  ))
  else $error("stg_stage_rewind: rewind changed while stalled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
