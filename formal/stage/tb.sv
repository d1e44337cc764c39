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

  // inputs of the background drop harness, and what it reached
  logic                   drop_new_frame;
  logic                   drop_be;
  logic [LEN_W-1:0]       drop_len;
  logic                   drop_write;
  logic                   drop_push;
  logic [3:0]             drop_sched;
  logic                   drop_start_ok;
  logic                   drop_grant;
  logic                   drop_choice;
  logic                   drop_step;
  logic                   drop_discard;
  logic                   drop_old_tt;
  logic                   drop_stat_ready;
  logic                   drop_rewind_ready;
  logic                   drop_pick;
  bit                     drop_done;
  int                     dropped_followed;
  int                     dropped_events;
  int                     starts_after_drop;
  int                     waits_for_tt;
  int                     waits_for_lane;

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

  fv_stage_flush #(
    .LINES(LINES)
  ) u_drop (
    .clk(clk),
    .rst_n(rst_n),
    .new_frame(drop_new_frame),
    .be_choice(drop_be),
    .len_choice(drop_len),
    .write_choice(drop_write),
    .push_choice(drop_push),
    .sched_choice(drop_sched),
    .start_ok_choice(drop_start_ok),
    .grant_choice(drop_grant),
    .purge_choice(drop_choice),
    .step_choice(drop_step),
    .discard_choice(drop_discard),
    .discard_be_choice(drop_be),
    .old_tt_choice(drop_old_tt),
    .stat_ready(drop_stat_ready),
    .rewind_ready_choice(drop_rewind_ready),
    .pick(drop_pick)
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

    wait (drop_done);
    if (tracked_frames < 200 || flushed_frames < 50) begin
      $error("only %0d tracked frames reached the wire and %0d were flushed", tracked_frames,
             flushed_frames);
    end
    $display("%0d tracked frames checked, %0d flushed", tracked_frames, flushed_frames);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_drop.watch_dropped && !u_drop.tag_reused) begin
      dropped_followed <= dropped_followed + 1;
    end
    if (rst_n && u_drop.watch_event_out) begin
      dropped_events <= dropped_events + 1;
    end
    if (rst_n && u_drop.be_start && u_drop.be_flush_seen) begin
      starts_after_drop <= starts_after_drop + 1;
    end
    if (rst_n && u_drop.be_purge && u_drop.be_head_valid && u_drop.u_stage.be_primed) begin
      waits_for_tt <= waits_for_tt + int'(u_drop.u_stage.head_flush);
      waits_for_lane <= waits_for_lane + int'(u_drop.lane_taken);
    end
  end

  // The drop harness has its own stimulus process, which leaves the buffer harness's draws as
  // they were. Its phases are a slow wire with frequent steps, many drops and many grants, so that
  // drops meet time-triggered flushes, lane discards and starts.
  initial begin
    int since_step;
    drop_new_frame = 1'b0;
    drop_be = 1'b0;
    drop_len = LEN_W'(LEN_MIN);
    drop_write = 1'b0;
    drop_push = 1'b0;
    drop_sched = '0;
    drop_start_ok = 1'b0;
    drop_grant = 1'b0;
    drop_choice = 1'b0;
    drop_step = 1'b0;
    drop_discard = 1'b0;
    drop_old_tt = 1'b0;
    drop_stat_ready = 1'b1;
    drop_rewind_ready = 1'b1;
    drop_pick = 1'b0;
    drop_done = 1'b0;
    dropped_followed = 0;
    dropped_events = 0;
    starts_after_drop = 0;
    waits_for_tt = 0;
    waits_for_lane = 0;
    since_step = 100;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int phase;
      @(negedge clk);
      phase = cycle % 3000;
      drop_new_frame = ($urandom_range(3) == 0);
      drop_be = ($urandom_range(2) != 0);
      drop_len = LEN_W'($urandom_range(phase < 1000 ? 68 : 16 * LINES + 4, LEN_RUNT));
      drop_write = ($urandom_range(7) != 0);
      drop_push = ($urandom_range(1) == 0);
      drop_sched = 4'($urandom);
      drop_start_ok = (phase >= 1000) || ($urandom_range(12) == 0);
      drop_grant = ($urandom_range(phase >= 2000 ? 1 : 8) == 0);
      drop_choice = ($urandom_range(
          since_step < 8 ? 1 : (phase < 1000 ? 60 : (phase < 2000 ? 5 : 12))) == 0);
      drop_step = ($urandom_range(phase < 1000 ? 40 : 300) == 0);
      since_step = drop_step ? 0 : since_step + 1;
      drop_discard = ($urandom_range(30) == 0);
      drop_old_tt = ($urandom_range(9) == 0);
      drop_stat_ready = ($urandom_range(4) != 0);
      drop_rewind_ready = ($urandom_range(3) != 0);
      drop_pick = ($urandom_range(1) == 0);
    end

    // the last followed drop may still have its event queued
    if (dropped_followed < 50 || dropped_events > dropped_followed ||
        dropped_events + 1 < dropped_followed || starts_after_drop < 50 || waits_for_tt == 0 ||
        waits_for_lane == 0) begin
      $error("background drops: %0d followed, %0d events, %0d starts after one, %0d and %0d waits",
             dropped_followed, dropped_events, starts_after_drop, waits_for_tt, waits_for_lane);
    end
    $display("%0d followed background frames dropped, %0d events, %0d and %0d waits for a flush",
             dropped_followed, dropped_events, waits_for_tt, waits_for_lane);
    drop_done = 1'b1;
  end

endmodule
