module stg_stat_ts #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    localparam int unsigned ADDR_W = $clog2(CFG.ts_depth),
    localparam int unsigned COUNT_W = $clog2(CFG.ts_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                                       push_valid,
    output logic                                       push_ready,
    input  logic               [  stg_pkg::PORT_W-1:0] push_port,
    input  logic               [stg_pkg::STREAM_W-1:0] push_stream,
    input  logic               [   stg_pkg::SEQ_W-1:0] push_seq,
    input  stg_pkg::stg_time_t                         push_launch,
    input  logic                                       push_late,
    input  logic                                       push_replay,
    output logic                                       overflow,

    input  logic                                       pop,
    output logic                                       settled,
    output logic               [          COUNT_W-1:0] count,
    output logic                                       head_valid,
    output logic               [  stg_pkg::PORT_W-1:0] head_port,
    output logic               [stg_pkg::STREAM_W-1:0] head_stream,
    output logic               [   stg_pkg::SEQ_W-1:0] head_seq,
    output stg_pkg::stg_time_t                         head_launch,
    output logic                                       head_late,
    output logic                                       head_replay
);

  import stg_pkg::*;

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    stg_time_t           launch;
    logic                late;
    logic                replay;
  } entry_t;

  localparam int unsigned ROW_W = $bits(entry_t);

  entry_t               head;
  entry_t               push_entry;
  entry_t               ram_rdata;
  logic   [ ADDR_W-1:0] wr_ptr;
  logic   [ ADDR_W-1:0] rd_ptr;
  logic   [COUNT_W-1:0] stored;
  logic                 fetching;
  logic                 fetch;
  logic                 full;
  logic                 write;
  logic                 head_leaving;

  assign head_leaving = pop && head_valid;
  assign fetch = (!head_valid || head_leaving) && !fetching && (stored != '0);
  assign push_ready = !fetch;
  assign full = (32'(count) == CFG.ts_depth);
  assign write = push_valid && push_ready && !full;
  assign overflow = push_valid && push_ready && full;
  assign count = stored + COUNT_W'(head_valid) + COUNT_W'(fetching);
  assign settled = !fetching;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
      fetching <= 1'b0;
      head_valid <= 1'b0;
      head <= '0;
    end else begin
      fetching <= fetch;
      if (fetching) begin
        head_valid <= 1'b1;
        head <= ram_rdata;
      end else if (head_leaving) begin
        head_valid <= 1'b0;
      end
      if (fetch) begin
        rd_ptr <= (32'(rd_ptr) == CFG.ts_depth - 1) ? '0 : rd_ptr + 1'b1;
      end
      if (write) begin
        wr_ptr <= (32'(wr_ptr) == CFG.ts_depth - 1) ? '0 : wr_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(write) - COUNT_W'(fetch);
    end
  end

  assign push_entry = '{
          port: push_port,
          stream: push_stream,
          seq: push_seq,
          launch: push_launch,
          late: push_late,
          replay: push_replay
      };

  stg_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(CFG.ts_depth)
  ) u_ram (
      .clk  (clk),
      .en   (fetch || write),
      .we   (write),
      .addr (write ? wr_ptr : rd_ptr),
      .wdata(push_entry),
      .rdata(ram_rdata)
  );

  assign head_port = head.port;
  assign head_stream = head.stream;
  assign head_seq = head.seq;
  assign head_launch = head.launch;
  assign head_late = head.late;
  assign head_replay = head.replay;

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= CFG.ts_depth)
  else $error("stg_stat_ts: count %0d above depth", count);

  fetch_not_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch && write))
  else $error("stg_stat_ts: fetch and write in one cycle");

  pop_only_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> settled)
  else $error("stg_stat_ts: pop while the head is being fetched");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
