module stg_replay_fetch
  import stg_pkg::*;
  import stg_replay_pkg::*;
#(
    parameter int unsigned ROWS = 512,
    parameter int unsigned BURST = 16,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned RADDR_W = RP_ADDR_W_MAX - 6
) (
    input logic clk,
    input logic rst_n,

    // capture, taken at start
    input logic                 start,
    input logic [  RADDR_W-1:0] base_row_in,
    input logic [ RP_OFF_W-1:0] size,
    input logic [RP_LOOP_W-1:0] loops,
    input logic                 halt,

    // buffer space
    input  rp_row_t free_row,
    output rp_row_t written_row,

    // burst request, taken with grant
    output logic                     ar_want,
    output logic [RP_ADDR_W_MAX-1:0] ar_addr,
    output logic [              7:0] ar_len,
    input  logic                     ar_grant,

    // beats of this port, in order
    input  logic             beat_valid,
    input  logic             beat_error,
    output logic [ROW_W-1:0] beat_row,

    // first bus error
    output logic                        error_valid,
    output rp_row_t                     error_row,
    output logic    [RP_ADDR_W_MAX-1:0] error_addr,

    output logic idle
);

  localparam int unsigned LEFT_W = RP_OFF_W - 6 + 1;
  localparam int unsigned FILL_W = ROW_W + 1;

  logic    [   RADDR_W-1:0] base_row;
  logic    [    LEFT_W-1:0] loop_rows;
  rp_row_t                  alloc_row;
  logic    [ RP_LOOP_W-1:0] loops_q;
  logic                     active;
  logic    [   RADDR_W-1:0] fetch_row;
  logic    [    LEFT_W-1:0] fetch_left;
  logic    [ RP_LOOP_W-1:0] fetch_loop;
  logic    [RP_BEATS_W-1:0] burst;
  logic                     burst_known;
  logic    [    FILL_W-1:0] used;
  logic                     space_ok;
  logic    [   RADDR_W-1:0] beat_addr_row;
  logic    [    LEFT_W-1:0] beat_left;

  // burst length of the next request: the limit, the 1 KB boundary and the end of the loop
  logic    [RP_BEATS_W-1:0] to_boundary;
  logic    [RP_BEATS_W-1:0] burst_next;

  assign to_boundary = RP_BEATS_W'(RP_BOUNDARY_ROWS) - RP_BEATS_W'(fetch_row[3:0]);

  always_comb begin
    burst_next = RP_BEATS_W'(BURST);
    if (to_boundary < burst_next) begin
      burst_next = to_boundary;
    end
    if (fetch_left < LEFT_W'(burst_next)) begin
      burst_next = RP_BEATS_W'(fetch_left);
    end
  end

  // space is reserved at the request, so every beat has its row
  assign used = FILL_W'(alloc_row - free_row);
  assign space_ok = (32'(used) + 32'(burst)) <= ROWS;

  assign ar_want = active && burst_known && !halt && !error_valid && space_ok;
  assign ar_addr = {fetch_row, 6'd0};
  assign ar_len = 8'(burst - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_row    <= '0;
      loop_rows   <= '0;
      loops_q     <= '0;
      active      <= 1'b0;
      fetch_row   <= '0;
      fetch_left  <= '0;
      fetch_loop  <= '0;
      burst       <= '0;
      burst_known <= 1'b0;
      alloc_row   <= '0;
    end else if (start) begin
      base_row    <= base_row_in;
      loop_rows   <= LEFT_W'((33'(size) + 33'd63) >> 6);
      loops_q     <= loops;
      active      <= 1'b1;
      fetch_row   <= base_row_in;
      fetch_left  <= LEFT_W'((33'(size) + 33'd63) >> 6);
      fetch_loop  <= '0;
      burst_known <= 1'b0;
      alloc_row   <= '0;
    end else begin
      burst       <= burst_next;
      burst_known <= active && !ar_grant;
      if (ar_grant) begin
        alloc_row <= alloc_row + RP_ROWC_W'(burst);
        if (fetch_left == LEFT_W'(burst)) begin
          fetch_row  <= base_row;
          fetch_left <= loop_rows;
          fetch_loop <= fetch_loop + 1'b1;
          if (loops_q != '0 && fetch_loop + 1'b1 == loops_q) begin
            active <= 1'b0;
          end
        end else begin
          fetch_row  <= fetch_row + RADDR_W'(burst);
          fetch_left <= fetch_left - LEFT_W'(burst);
        end
      end
    end
  end

  // Beats of one ID arrive in request order, so a second walk over the capture gives each beat its
  // address for the error register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_row   <= '0;
      beat_addr_row <= '0;
      beat_left     <= '0;
      error_valid   <= 1'b0;
      error_row     <= '0;
      error_addr    <= '0;
    end else if (start) begin
      written_row   <= '0;
      beat_addr_row <= base_row_in;
      beat_left     <= LEFT_W'((33'(size) + 33'd63) >> 6);
      error_valid   <= 1'b0;
      error_row     <= '0;
      error_addr    <= '0;
    end else if (beat_valid) begin
      written_row <= written_row + 1'b1;
      if (beat_left == LEFT_W'(1)) begin
        beat_addr_row <= base_row;
        beat_left     <= loop_rows;
      end else begin
        beat_addr_row <= beat_addr_row + 1'b1;
        beat_left     <= beat_left - 1'b1;
      end
      if (beat_error && !error_valid) begin
        error_valid <= 1'b1;
        error_row   <= written_row;
        error_addr  <= {beat_addr_row, 6'd0};
      end
    end
  end

  assign beat_row = written_row[ROW_W-1:0];
  assign idle = (alloc_row == written_row);

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  never_over_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(FILL_W'(alloc_row - free_row)) <= ROWS)
  else $error("stg_replay_fetch: %0d rows in use", FILL_W'(alloc_row - free_row));

  beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> alloc_row != written_row)
  else $error("stg_replay_fetch: beat with no request outstanding");

  freed_rows_written :
  assert property (@(posedge clk) disable iff (!rst_n) !row_before(written_row, free_row))
  else $error("stg_replay_fetch: row freed before it was written");

  burst_within_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_grant |-> (32'(fetch_row[3:0]) + 32'(burst) <= RP_BOUNDARY_ROWS) && burst != '0
                 && 32'(burst) <= BURST)
  else $error("stg_replay_fetch: burst of %0d beats at row %0d", burst, fetch_row[3:0]);

  grant_when_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) ar_grant |-> ar_want)
  else $error("stg_replay_fetch: grant without a request");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
