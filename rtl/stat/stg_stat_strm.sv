module stg_stat_strm #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter bit FLUSH = 1'b0,
    localparam int unsigned COUNTER_W = 64,
    localparam int unsigned COUNTERS = FLUSH ? 1 : 3,
    localparam int unsigned ROW_W = COUNTERS * COUNTER_W
) (
    input logic clk,
    input logic rst_n,

    input logic                         slot,
    input logic                         issue_valid,
    input logic                         issue_read,
    input logic [stg_pkg::STREAM_W-1:0] issue_stream,
    input logic [   stg_pkg::LEN_W-1:0] issue_len,
    input logic                         issue_late,

    input logic snapshot,

    output logic             read_done,
    output logic [ROW_W-1:0] read_row
);

  import stg_pkg::*;
  import stg_stat_pkg::count_add;
  import stg_stat_pkg::SEGMENT_W;

  localparam int unsigned ROWS = CFG.streams / 2;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned FRAMES = 0;
  localparam int unsigned BYTES = (COUNTERS > 1) ? 1 : 0;
  localparam int unsigned LATE = (COUNTERS > 2) ? 2 : 0;

  typedef logic [COUNTERS-1:0][COUNTER_W-1:0] row_t;

  typedef struct packed {
    logic                valid;
    logic                read;
    logic [STREAM_W-1:0] stream;
    logic [LEN_W-1:0]    len;
    logic                late;
    logic                live_valid;
    logic                copy;
    logic                use_copy;
  } op_t;

  logic                  issue;
  logic [      ROWS-1:0] copied;
  logic [      ROWS-1:0] written;
  logic [ROW_ADDR_W-1:0] issue_row;
  logic                  copied_now;

  op_t                   read_op;
  op_t                   compute_op;

  row_t                  live_rdata;
  row_t                  copy_rdata;
  row_t                  old_row;
  row_t                  new_row;
  row_t                  copy_row;
  logic                  bypass;
  logic                  bypass_next;

  logic                  write_pending;
  logic [  STREAM_W-1:0] write_stream;
  logic                  write_copy;
  row_t                  write_new;
  row_t                  write_old;

  logic                  live_en;
  logic                  live_we;
  logic [ROW_ADDR_W-1:0] live_addr;
  logic                  copy_en;
  logic                  copy_we;
  logic [ROW_ADDR_W-1:0] copy_addr;

  assign issue = issue_valid && slot;
  assign issue_row = issue_stream[ROW_ADDR_W:1];

  // copied and written flags. A snapshot in the issue cycle comes first, and a reset,
  // which clears both, reads as a snapshot of zeros.
  assign copied_now = copied[issue_row] && !snapshot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copied  <= '0;
      written <= '0;
    end else begin
      if (snapshot) begin
        copied <= '0;
      end
      if (issue && !issue_read) begin
        copied[issue_row]  <= 1'b1;
        written[issue_row] <= 1'b1;
      end
    end
  end

  // The same-stream compare is made a stage ahead, against the write register as it will be when
  // the operation reaches the compute stage, to keep it off the counter add.
  assign bypass_next = (compute_op.valid && !compute_op.read)
      ? (compute_op.stream == read_op.stream) : (write_stream == read_op.stream);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_op <= '0;
      compute_op <= '0;
      bypass <= 1'b0;
    end else begin
      bypass  <= bypass_next;
      read_op <= '0;
      if (issue) begin
        read_op.valid <= 1'b1;
        read_op.read <= issue_read;
        read_op.stream <= issue_stream;
        read_op.len <= issue_len;
        read_op.late <= issue_late;
        read_op.live_valid <= written[issue_row];
        read_op.copy <= !issue_read && !copied_now;
        read_op.use_copy <= issue_read && copied_now;
      end
      compute_op <= read_op;
    end
  end

  // the previous update is still in the write register when the next
  // operation on the same stream reads the memory
  always_comb begin
    if (!compute_op.live_valid) begin
      old_row = '0;
    end else if (bypass) begin
      old_row = write_new;
    end else begin
      old_row = live_rdata;
    end
    copy_row = (bypass && write_copy) ? write_old : copy_rdata;

    new_row[FRAMES] = count_add(old_row[FRAMES], SEGMENT_W'(1));
    if (!FLUSH) begin
      new_row[BYTES] = count_add(old_row[BYTES], SEGMENT_W'(compute_op.len));
      new_row[LATE]  = count_add(old_row[LATE], SEGMENT_W'(compute_op.late));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
      write_stream <= '0;
      write_copy <= 1'b0;
      write_new <= '0;
      write_old <= '0;
      read_done <= 1'b0;
      read_row <= '0;
    end else begin
      write_pending <= 1'b0;
      read_done <= 1'b0;
      if (compute_op.valid && !compute_op.read) begin
        write_pending <= 1'b1;
        write_stream <= compute_op.stream;
        write_copy <= compute_op.copy;
        write_new <= new_row;
        write_old <= old_row;
      end
      if (compute_op.valid && compute_op.read) begin
        read_done <= 1'b1;
        read_row  <= compute_op.use_copy ? copy_row : old_row;
      end
    end
  end

  // memories
  always_comb begin
    live_en   = issue || write_pending;
    live_we   = write_pending;
    live_addr = write_pending ? write_stream[ROW_ADDR_W:1] : issue_row;
    copy_en   = (issue && issue_read) || (write_pending && write_copy);
    copy_we   = write_pending;
    copy_addr = write_pending ? write_stream[ROW_ADDR_W:1] : issue_row;
  end

  stg_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_live (
      .clk  (clk),
      .en   (live_en),
      .we   (live_we),
      .addr (live_addr),
      .wdata(write_new),
      .rdata(live_rdata)
  );

  stg_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_copy (
      .clk  (clk),
      .en   (copy_en),
      .we   (copy_we),
      .addr (copy_addr),
      .wdata(write_old),
      .rdata(copy_rdata)
  );

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  writes_on_odd_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) write_pending |-> !slot)
  else $error("stg_stat_strm: write collides with a read slot");

  stream_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (32'(issue_stream) < CFG.streams))
  else $error("stg_stat_strm: stream %0d out of range", issue_stream);

  copy_read_was_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    compute_op.valid && compute_op.use_copy |-> compute_op.live_valid)
  else $error("stg_stat_strm: copy read of a stream never counted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
