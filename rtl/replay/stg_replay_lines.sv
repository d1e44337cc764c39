module stg_replay_lines
  import stg_pkg::*;
  import stg_replay_pkg::*;
#(
    parameter  int unsigned ROWS       = 512,
    parameter  int unsigned COPY_DEPTH = 4,
    localparam int unsigned ROW_W      = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,
    input logic start,

    // records taken by the lane, in emission order
    input logic     copy_valid,
    input rp_copy_t copy,

    // row reads
    output logic                 read_req,
    output logic [    ROW_W-1:0] read_row,
    input  logic                 read_grant,
    input  logic                 read_valid,
    input  logic [RP_DATA_W-1:0] read_data,

    // lines to the lane
    output logic                   line_valid,
    output logic [LINE_DATA_W-1:0] line_data,
    output logic                   line_last,
    input  logic                   line_ready,

    output rp_row_t free_row,
    output logic    idle
);

  localparam int unsigned ROW_DEPTH = 2;
  localparam int unsigned SLOT_SEL_W = $clog2(RP_SLOTS_PER_ROW);

  // a row read out for the lane, with the slots it contributes
  typedef struct packed {
    logic [RP_DATA_W-1:0]  data;
    rp_row_t               row;
    logic [SLOT_SEL_W-1:0] first;
    logic [SLOT_SEL_W-1:0] last;
    logic                  record_last;
    rp_slot_t              next_pos;
  } row_entry_t;

  typedef struct packed {
    rp_row_t               row;
    logic [SLOT_SEL_W-1:0] first;
    logic [SLOT_SEL_W-1:0] last;
    logic                  record_last;
    rp_slot_t              next_pos;
  } row_tag_t;

  logic                                  copy_out_valid;
  logic                                  copy_out_ready;
  rp_copy_t                              copy_head;
  logic       [$clog2(COPY_DEPTH+1)-1:0] copy_count;
  logic                                  copy_in_ready;

  // walk over the rows of the head record
  logic                                  walking;
  rp_row_t                               walk_row;
  rp_row_t                               walk_last_row;
  logic                                  walk_first_row;
  logic       [          SLOT_SEL_W-1:0] walk_first_slot;
  logic       [          SLOT_SEL_W-1:0] walk_last_slot;
  rp_slot_t                              walk_next_pos;
  rp_slot_t                              first_line_slot;
  rp_slot_t                              last_line_slot;
  logic       [                 LEN_W:0] line_count;
  row_tag_t                              issue_tag;
  row_tag_t                              return_tag;
  logic                                  in_flight;

  logic                                  row_in_ready;
  logic                                  row_valid;
  row_entry_t                            row_head;
  row_entry_t                            row_push;
  logic       [ $clog2(ROW_DEPTH+1)-1:0] row_count;
  logic                                  row_pop;
  logic       [          SLOT_SEL_W-1:0] out_slot;
  logic       [          SLOT_SEL_W-1:0] slot_offset;

  stg_fifo #(
      .T    (rp_copy_t),
      .DEPTH(COPY_DEPTH)
  ) u_copy_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start),
      .in_valid (copy_valid),
      .in_ready (copy_in_ready),
      .in_data  (copy),
      .out_valid(copy_out_valid),
      .out_ready(copy_out_ready),
      .out_data (copy_head),
      .count    (copy_count)
  );

  // lines of a frame: ceil((len - 4) / 16), after the header slot
  assign line_count = (LEN_W + 1)'((copy_head.len + LEN_W'(11)) >> 4);
  assign first_line_slot = copy_head.pos + 1'b1;
  assign last_line_slot = copy_head.pos + RP_SLOTC_W'(line_count);
  assign copy_out_ready = !walking;

  always_comb begin
    issue_tag.row = walk_row;
    issue_tag.first = walk_first_row ? walk_first_slot : '0;
    issue_tag.record_last = (walk_row == walk_last_row);
    issue_tag.last = issue_tag.record_last ? walk_last_slot : SLOT_SEL_W'(RP_SLOTS_PER_ROW - 1);
    issue_tag.next_pos = walk_next_pos;
  end

  // one read at a time in flight, and only into a free place of the row fifo
  assign read_req = walking && !in_flight && (32'(row_count) + 32'(read_valid) < ROW_DEPTH);
  assign read_row = walk_row[ROW_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking         <= 1'b0;
      walk_row        <= '0;
      walk_last_row   <= '0;
      walk_first_row  <= 1'b0;
      walk_first_slot <= '0;
      walk_last_slot  <= '0;
      walk_next_pos   <= '0;
      in_flight       <= 1'b0;
      return_tag      <= '0;
    end else if (start) begin
      walking   <= 1'b0;
      in_flight <= 1'b0;
    end else begin
      in_flight <= read_grant;
      if (read_grant) begin
        return_tag <= issue_tag;
      end
      if (!walking && copy_out_valid) begin
        walking         <= 1'b1;
        walk_row        <= first_line_slot[RP_SLOTC_W-1:2];
        walk_last_row   <= last_line_slot[RP_SLOTC_W-1:2];
        walk_first_row  <= 1'b1;
        walk_first_slot <= first_line_slot[1:0];
        walk_last_slot  <= last_line_slot[1:0];
        walk_next_pos   <= copy_head.next_pos;
      end else if (read_grant) begin
        walk_first_row <= 1'b0;
        walk_row       <= walk_row + 1'b1;
        if (issue_tag.record_last) begin
          walking <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    row_push.data = read_data;
    row_push.row = return_tag.row;
    row_push.first = return_tag.first;
    row_push.last = return_tag.last;
    row_push.record_last = return_tag.record_last;
    row_push.next_pos = return_tag.next_pos;
  end

  stg_fifo #(
      .T    (row_entry_t),
      .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start),
      .in_valid (read_valid),
      .in_ready (row_in_ready),
      .in_data  (row_push),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (row_head),
      .count    (row_count)
  );

  // lines out of the head row
  assign out_slot = row_head.first + slot_offset;
  assign line_valid = row_valid;
  assign line_data = row_head.data[out_slot*LINE_DATA_W+:LINE_DATA_W];
  assign line_last = row_head.record_last && (out_slot == row_head.last);
  assign row_pop = row_valid && line_ready && (out_slot == row_head.last);

  // space is freed row by row, and up to the next header at the end of a record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_offset <= '0;
      free_row    <= '0;
    end else if (start) begin
      slot_offset <= '0;
      free_row    <= '0;
    end else if (line_valid && line_ready) begin
      if (row_pop) begin
        slot_offset <= '0;
        if (row_head.record_last) begin
          free_row <= row_head.next_pos[RP_SLOTC_W-1:2];
        end else begin
          free_row <= row_head.row + 1'b1;
        end
      end else begin
        slot_offset <= slot_offset + 1'b1;
      end
    end
  end

  assign idle = !copy_out_valid && !walking && !in_flight && !row_valid;

  logic unused_signals;
  assign unused_signals = ^{copy_count, line_count[LEN_W], copy_in_ready, row_in_ready};

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  copy_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> copy_in_ready)
  else $error("stg_replay_lines: more records taken than the copy queue holds");

  row_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> row_in_ready)
  else $error("stg_replay_lines: row returned with no place");

  lines_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_valid && !line_ready && !start |=> line_valid && $stable(
      line_data
  ) && $stable(
      line_last
  ))
  else $error("stg_replay_lines: line changed while stalled");

  grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> read_req)
  else $error("stg_replay_lines: grant without a request");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
