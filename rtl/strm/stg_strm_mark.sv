module stg_strm_mark
  import stg_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    localparam int unsigned STREAM_IDX_W = $clog2(CFG.streams)
) (
    input logic clk,
    input logic rst_n,

    // frame starts
    input logic            [CFG.ports-1:0] launch_valid,
    input stg_launch_evt_t [CFG.ports-1:0] launch,

    // background job made
    input logic                clear_valid,
    // a build with fewer streams leaves the upper bits of the stream numbers unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [STREAM_W-1:0] clear_stream,

    // rewind lookup, answered in the next cycle
    input  logic                check_valid,
    input  logic [STREAM_W-1:0] check_stream,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                check_known,
    output logic [   SEQ_W-1:0] check_mark,
    output logic                busy
);

  // later means ahead by 1 to 2^31 - 1, modulo 2^32
  function automatic logic later(logic [SEQ_W-1:0] value, logic [SEQ_W-1:0] reference);
    logic [SEQ_W-1:0] distance;
    distance = value - reference;
    return (distance != '0) && !distance[SEQ_W-1];
  endfunction

  // one held start per port
  logic [  CFG.ports-1:0]               hold_valid;
  logic [  CFG.ports-1:0][STREAM_W-1:0] hold_stream;
  logic [  CFG.ports-1:0][   SEQ_W-1:0] hold_seq;
  logic [  CFG.ports-1:0]               arrive;
  logic [  CFG.ports-1:0]               pick;
  logic                                 read_go;
  logic [   STREAM_W-1:0]               read_stream;
  logic [      SEQ_W-1:0]               read_seq;

  // read, compare, write
  logic                                 compare_valid;
  logic [   STREAM_W-1:0]               compare_stream;
  logic [      SEQ_W-1:0]               compare_seq;
  logic                                 write_valid;
  logic [   STREAM_W-1:0]               write_stream;
  logic [      SEQ_W-1:0]               write_mark;
  logic [CFG.streams-1:0]               known;
  logic [      SEQ_W-1:0]               mark_rdata;

  // replay frames carry no stream number
  for (genvar p = 0; p < CFG.ports; p++) begin : g_arrive
    assign arrive[p] = launch_valid[p] && !launch[p].be && !launch[p].replay;
  end

  // The read slot is taken only while no write is due, so two starts share four cycles and a
  // start of the same stream in the compare stage takes the value being written.
  assign read_go = (|hold_valid) && !write_valid;

  always_comb begin
    logic found;
    pick = '0;
    read_stream = '0;
    read_seq = '0;
    found = 1'b0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (hold_valid[p] && !found) begin
        pick[p] = read_go;
        read_stream = hold_stream[p];
        read_seq = hold_seq[p];
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= '0;
      compare_valid <= 1'b0;
      write_valid <= 1'b0;
    end else begin
      hold_valid <= (hold_valid & ~pick) | arrive;
      compare_valid <= read_go;
      write_valid <= compare_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < CFG.ports; p++) begin
      if (arrive[p]) begin
        hold_stream[p] <= launch[p].stream;
        hold_seq[p] <= launch[p].seq;
      end
    end
    if (read_go) begin
      compare_stream <= read_stream;
      compare_seq <= read_seq;
    end
  end

  // compare against the stored mark, or the one being written
  logic             stored_known;
  logic [SEQ_W-1:0] stored_mark;
  logic             same_stream;

  assign same_stream  = write_valid && (write_stream == compare_stream);
  assign stored_known = same_stream || known[compare_stream[STREAM_IDX_W-1:0]];
  assign stored_mark  = same_stream ? write_mark : mark_rdata;

  always_ff @(posedge clk) begin
    if (compare_valid) begin
      write_stream <= compare_stream;
      if (!stored_known || later(compare_seq, stored_mark)) begin
        write_mark <= compare_seq;
      end else begin
        write_mark <= stored_mark;
      end
    end
  end

  // A background job of the stream forgets the mark, so the mark never falls 2^31 behind the
  // counter. No time-triggered frame of the stream waits while such a job is made.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else begin
      if (clear_valid) begin
        known[clear_stream[STREAM_IDX_W-1:0]] <= 1'b0;
      end
      if (write_valid) begin
        known[write_stream[STREAM_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  stg_ram_sp #(
      .WIDTH(SEQ_W),
      .DEPTH(CFG.streams)
  ) u_mark_ram (
      .clk(clk),
      .en(read_go || write_valid || check_valid),
      .we(write_valid),
      .addr (write_valid ? write_stream[STREAM_IDX_W-1:0] :
             read_go ? read_stream[STREAM_IDX_W-1:0] : check_stream[STREAM_IDX_W-1:0]),
      .wdata(write_mark),
      .rdata(mark_rdata)
  );

  // lookup answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_known <= 1'b0;
    end else if (check_valid) begin
      check_known <= known[check_stream[STREAM_IDX_W-1:0]];
    end
  end

  assign check_mark = mark_rdata;
  assign busy = (|arrive) || (|hold_valid) || compare_valid || write_valid;

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < CFG.ports; p++) begin : g_check
    start_taken :
    assert property (@(posedge clk) disable iff (!rst_n) arrive[p] |-> !hold_valid[p] || pick[p])
    else $error("stg_strm_mark: port %0d start arrived before the last was taken", p);
  end

  lookup_alone :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> !busy)
  else $error("stg_strm_mark: lookup while a start is recorded");

  write_after_compare :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !read_go && !check_valid)
  else $error("stg_strm_mark: two accesses in one cycle");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
