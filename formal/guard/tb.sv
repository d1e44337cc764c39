module tb;

  import stg_pkg::*;

  localparam int unsigned RUNS = 60;
  localparam int unsigned RUN_CYCLES = 3000;

  logic                clk;
  logic                rst_n;
  logic [34:0]         time_init;
  logic [5:0]          increment;
  logic                step_next;
  logic signed [27:0]  step_ns;
  logic [30:0]         tt_ns;
  logic                cfg_write;
  logic [SLOT_W-1:0]   cfg_slot;
  logic [1:0]          cfg_word;
  logic [31:0]         cfg_wdata;
  logic                be_req_ready;
  logic                be_done_valid;
  stg_be_done_t        be_done;
  logic [3:0]          next_valid;
  logic [3:0][30:0]    next_ns;
  logic                be_head_valid;
  logic [LEN_W-1:0]    be_head_len;
  logic [SLOT_W-1:0]   be_head_slot;
  logic                wire_free;
  logic                start_choice;
  logic                other_start;
  logic [NS_W-1:0]     cal_cycle;
  logic                cal_switch;
  logic                lane_be_idle;
  logic                stage_be_quiet;
  int                  purge_cycles;
  int                  drops;
  int                  starts;
  int                  close_starts;
  int                  steps;
  int                  falls;
  int                  grants_after_fall;
  int                  switches;

  fv_guard u_harness (
    .clk(clk),
    .rst_n(rst_n),
    .time_init(time_init),
    .increment(increment),
    .step_next(step_next),
    .step_ns(step_ns),
    .tt_ns(tt_ns),
    .cfg_write(cfg_write),
    .cfg_slot(cfg_slot),
    .cfg_word(cfg_word),
    .cfg_wdata(cfg_wdata),
    .be_req_ready(be_req_ready),
    .be_done_valid(be_done_valid),
    .be_done(be_done),
    .next_valid(next_valid),
    .next_ns(next_ns),
    .be_head_valid(be_head_valid),
    .be_head_len(be_head_len),
    .be_head_slot(be_head_slot),
    .wire_free(wire_free),
    .start_choice(start_choice),
    .other_start(other_start),
    .cal_cycle(cal_cycle),
    .cal_switch(cal_switch),
    .lane_be_idle(lane_be_idle),
    .stage_be_quiet(stage_be_quiet)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // starts that leave less than 50 ns between the frame's last word and the tracked frame
  always @(posedge clk) begin
    if (rst_n && u_harness.be_start) begin
      starts <= starts + 1;
      if (36'(u_harness.exact) + 36'd41 * 36'(u_harness.frame_words) + 36'd800 >
          36'(u_harness.tt) * 36'd16) begin
        close_starts <= close_starts + 1;
      end
    end
  end

  // Bounds: the first present one mostly rises toward the tracked frame, and now and then falls
  // to a value between tl and its last one. The later ones lie between it and the frame. With
  // none present the frame lies past the lookahead.
  logic [30:0] floor_ns;
  logic [30:0] first_last;
  bit          fell;

  always @(posedge clk) begin
    if (rst_n && u_harness.be_grant && fell) grants_after_fall <= grants_after_fall + 1;
    if (rst_n && u_harness.purge_start) drops <= drops + 1;
    if (rst_n && u_harness.be_purge) purge_cycles <= purge_cycles + 1;
  end

  // Inputs change at the falling edge, so in the word of a step the bounds driven before it still
  // stand until that edge. They are then kept at or below both tracked frames.
  task automatic drive_bounds();
    logic [30:0] tt;
    int          first;
    tt = u_harness.tt;
    if (step_next && tt_ns < tt) begin
      tt = tt_ns;
    end
    if (floor_ns > tt) begin
      floor_ns = (u_harness.tl_ns < tt) ? u_harness.tl_ns : tt;
    end
    if (floor_ns < u_harness.tl_ns && tt > u_harness.tl_ns) begin
      floor_ns = u_harness.tl_ns;
    end
    fell = 0;
    if (tt > floor_ns && $urandom_range(3) == 0) begin
      floor_ns = floor_ns + 31'($urandom_range(int'(tt - floor_ns)));
    end else if (floor_ns > u_harness.tl_ns && $urandom_range(15) == 0) begin
      floor_ns = u_harness.tl_ns + 31'($urandom_range(int'(floor_ns - u_harness.tl_ns)));
      fell = 1;
      falls++;
    end
    next_valid = 4'($urandom);
    if (next_valid == '0 && (step_next || 32'(tt) < 32'(u_harness.tl_ns) + 4008)) begin
      next_valid[3] = 1'b1;
    end
    first = 4;
    for (int i = 3; i >= 0; i--) begin
      if (next_valid[i]) begin
        first = i;
      end
    end
    for (int i = 0; i < 4; i++) begin
      next_ns[i] = (i == first || tt <= floor_ns) ? floor_ns
                 : floor_ns + 31'($urandom_range(int'(tt - floor_ns)));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    time_init = '0;
    increment = 6'd41;
    step_next = 1'b0;
    step_ns = '0;
    tt_ns = '0;
    cfg_write = 1'b0;
    cfg_slot = '0;
    cfg_word = '0;
    cfg_wdata = '0;
    be_req_ready = 1'b0;
    be_done_valid = 1'b0;
    be_done = '0;
    next_valid = '0;
    next_ns = '0;
    be_head_valid = 1'b0;
    be_head_len = LEN_W'(LEN_MIN);
    be_head_slot = '0;
    wire_free = 1'b0;
    start_choice = 1'b0;
    other_start = 1'b0;
    cal_cycle = '0;
    cal_switch = 1'b0;
    switches = 0;
    drops = 0;
    purge_cycles = 0;
    lane_be_idle = 1'b0;
    stage_be_quiet = 1'b0;
    starts = 0;
    close_starts = 0;
    steps = 0;
    falls = 0;
    grants_after_fall = 0;

    for (int run = 0; run < RUNS; run++) begin
      rst_n = 1'b0;
      time_init = 35'($urandom_range(32'h7FFF_FFFF));
      tt_ns = 31'((time_init >> 4) + 35'($urandom_range(9000, 200)));
      @(negedge clk);
      @(negedge clk);
      floor_ns = 31'(time_init >> 4);
      cal_cycle = ($urandom_range(1) == 0) ? '0 : NS_W'($urandom_range(5000, 1000));
      rst_n = 1'b1;
      for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
        increment = 6'($urandom_range(41, 32));

        // a step back or forward, and a tracked frame at least a lookahead after the event word
        step_next = 1'b0;
        if ($urandom_range(2999) == 0) begin
          longint exact_new;
          step_ns = 28'($urandom_range(4_000_000)) - 28'sd2_000_000;
          exact_new = longint'(u_harness.exact) + longint'(increment) + 16 * longint'(step_ns);
          // the step input stays up until the falling edge, so twice the step must stay in range
          if (exact_new + 16 * longint'(step_ns) >= 0 && exact_new + 16 * longint'(step_ns) < 64'h0_7FFF_0000
              && exact_new >= 0 && exact_new < 64'h0_7FFF_0000) begin
            step_next = 1'b1;
            tt_ns = 31'((exact_new + 15) / 16 + 4000 + $urandom_range(5000));
            steps++;
          end
        end
        drive_bounds();
        if ($urandom_range(20) == 0) begin
          be_head_valid = ($urandom_range(3) != 0);
          be_head_len = LEN_W'($urandom_range(($urandom_range(1) == 0) ? 200 : LEN_OVERSIZE, LEN_RUNT));
        end
        wire_free = ($urandom_range(7) != 0);
        start_choice = ($urandom_range(1) == 0);
        other_start = ($urandom_range(39) == 0);
        cal_switch = ($urandom_range(19_999) == 0);
        if (cal_switch) switches++;
        be_req_ready = ($urandom_range(1) == 0);
        lane_be_idle = ($urandom_range(7) != 0);
        stage_be_quiet = ($urandom_range(7) != 0);
        @(negedge clk);
      end
    end

    $display("%0d background starts, %0d close to the tracked frame, %0d steps, %0d bound falls, %0d flush starts, %0d flush cycles, %0d calendar switches",
             starts, close_starts, steps, falls, drops, purge_cycles, switches);
    if (starts < 100 || close_starts < 5 || steps < 20 || falls < 1000 || grants_after_fall < 100 ||
        drops < 50 || purge_cycles < 2 * drops || switches < 2) begin
      $error("scenario too thin");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
