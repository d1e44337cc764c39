module tb;

  import stg_pkg::*;

  localparam int unsigned LINES = 8;
  localparam int unsigned CYCLES = 40_000;

  logic                   clk;
  logic                   rst_n;
  logic                   new_frame;
  logic [LEN_W-1:0]       len_choice;
  logic                   write_choice;
  logic [2:0]             offset_choice;
  logic [LINE_DATA_W-1:0] data_choice;
  logic                   push_choice;
  stg_rec_t               rec_choice;
  logic                   start_choice;
  logic                   flush_choice;
  logic                   pick;
  int                     tracked_frames;
  int                     flushed_frames;

  fv_stage #(
    .LINES(LINES)
  ) u_harness (
    .clk(clk),
    .rst_n(rst_n),
    .new_frame(new_frame),
    .len_choice(len_choice),
    .write_choice(write_choice),
    .offset_choice(offset_choice),
    .data_choice(data_choice),
    .push_choice(push_choice),
    .rec_choice(rec_choice),
    .start_choice(start_choice),
    .flush_choice(flush_choice),
    .pick(pick)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.track_start) begin
      tracked_frames <= tracked_frames + 1;
    end
    if (rst_n && u_harness.track_leaves && u_harness.head_flush) begin
      flushed_frames <= flushed_frames + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    new_frame = 1'b0;
    len_choice = LEN_W'(LEN_MIN);
    write_choice = 1'b0;
    offset_choice = '0;
    data_choice = '0;
    push_choice = 1'b0;
    rec_choice = '0;
    start_choice = 1'b0;
    flush_choice = 1'b0;
    pick = 1'b0;
    tracked_frames = 0;
    flushed_frames = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      new_frame = ($urandom_range(3) == 0);
      len_choice = LEN_W'($urandom_range(16 * LINES + 4, LEN_RUNT));
      write_choice = ($urandom_range(7) != 0);
      offset_choice = 3'($urandom);
      data_choice = {$urandom, $urandom, $urandom, $urandom};
      push_choice = ($urandom_range(1) == 0);
      rec_choice = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      start_choice = ($urandom_range(cycle % 4000 < 2000 ? 0 : 6) == 0);
      flush_choice = ($urandom_range(cycle % 10000 < 5000 ? 40 : 3) == 0);
      pick = ($urandom_range(3) == 0);
    end

    if (tracked_frames < 200 || flushed_frames < 50) begin
      $error("only %0d tracked frames reached the wire and %0d were flushed", tracked_frames,
             flushed_frames);
    end
    $display("%0d tracked frames checked, %0d flushed", tracked_frames, flushed_frames);
    $display("TEST PASSED");
    $finish;
  end

endmodule
