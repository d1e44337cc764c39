  // m_axi_rready must be high in every cycle outside reset, the first one after it included
  task automatic review_rready_after_reset();
    $display("rready in the first cycle after reset");
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    if (m_axi_rready !== 1'b1) begin
      $error("m_axi_rready is %b in the first cycle after reset", m_axi_rready);
      errors++;
    end
    repeat (2) @(posedge clk);
  endtask

  // A record whose lane asked for staging lines before a step keeps its request and is granted
  // them inside the step sequence, so the lane takes and copies it and the stage flushes it with
  // a count. Its lines must be its own, and the restart begins at the oldest record not copied,
  // the one after it. The take comes take_delay cycles after the event word, 0 being the event word
  // itself, and rewind_done rewind_gap cycles after the frame's flush event.
  task automatic review_take_in_sequence(int take_delay, int rewind_gap);
    longint oldest;
    longint reanchor;
    longint s0;
    longint asked;
    int unsigned flushed_count;
    $display("record taken %0d cycles after a step's event word, rewind end %0d cycles later",
             take_delay, rewind_gap);
    cap[0].delete();
    for (int i = 0; i < 6; i++) cap[0].push_back(make_record(3000 * i, 900 + 100 * i));
    set_lane(0, 100, 0, 100);
    arm(0, 64'h30_0000, now_ns() + 20_000, 1, 0);

    // record 0 is taken and sent, record 1 waits in the lane for staging lines
    while (exp_next[0] < 2) @(posedge clk);
    take_forced[0] = 1'b1;
    while (take_forced[0]) @(posedge clk);
    while (copy_q[0].size() != 0) @(posedge clk);
    while (launch_wait[0].size() != 0) @(posedge clk);

    // step, then the grant of record 1
    @(posedge clk);
    path_hold = 1'b1;
    step_delta_ps = 500 * 1000;
    step_now <= 1'b1;
    repeat (take_delay) @(posedge clk);
    @(negedge clk);
    asked = path_q[0][0].index;
    take_forced[0] = 1'b1;
    while (take_forced[0]) @(posedge clk);
    oldest = (path_q[0].size() != 0) ? path_q[0][0].index : exp_next[0];
    discarded_total += exp_next[0] - oldest;
    path_q[0].delete();
    exp_next[0] = oldest;
    $display("record %0d taken in the sequence, restart expected at record %0d", asked, oldest);

    // its lines, then its flush
    for (int i = 0; i < 4000 && copy_q[0].size() != 0; i++) @(posedge clk);
    if (copy_q[0].size() != 0) begin
      $error("lines of record %0d, taken in the step sequence, did not all arrive", asked);
      errors++;
      copy_q[0].delete();
    end
    flush_now[0] = 1'b1;
    while (launch_wait[0].size() != 0) @(posedge clk);
    flush_now[0] = 1'b0;
    flushed_count = 32'(flushed[0]);

    // rewind end and the restart point
    repeat (rewind_gap) @(posedge clk);
    rewind_done <= '1;
    @(negedge clk);
    reanchor = from_time(tl) + LOOKAHEAD;
    @(posedge clk);
    rewind_done <= '0;
    s0 = exp_sched(0, oldest);
    if (s0 < reanchor) begin
      shift[0] = shift[0] + reanchor - s0;
      moved_total++;
    end
    path_hold = 1'b0;
    set_lane(0, 100, 100, 100);

    // every record sent or flushed once: record 1 flushed, records 2 to 5 sent
    wait_state(0, RPS_DONE, 100_000);
    check_end(0, RPS_DONE, 6);
    if (flushed_count != 1 || launched[0] != 5) begin
      $error("%0d records flushed and %0d sent of 6, 1 and 5 expected", flushed_count, launched[0]);
      errors++;
    end
  endtask

  // RP_ERR_ADDR must read 0 until a format error is taken and the header address from then on.
  // The host pace with random gaps moves the reads against the cycle of the error.
  task automatic review_error_address_window(int run);
    longint base;
    longint expected;
    int unsigned rdata;
    int hits;
    $display("format error address polled, run %0d", run);
    base = 64'h7_0000_0000 + 64'h1_0000 * run;
    cap[1].delete();
    for (int i = 0; i < 7; i++) cap[1].push_back(make_record(150 * i, 200 + 40 * i));
    set_lane(1, 100, 100, 100);
    write_capture(1, base);
    mem[cap_base[1] + cap_offset[1][4] + 8] = 8'd59;
    mem[cap_base[1] + cap_offset[1][4] + 9] = 8'd0;
    expected = cap_base[1] + cap_offset[1][4];
    rp_start[1] = now_ns() + 12_000;
    rp_period[1] = 0;
    rp_loops[1] = 1;
    shift[1] = 0;
    exp_next[1] = 0;
    exp_end[1] = 4;
    done_seen[1] = 0;
    stopped_seen[1] = 0;
    error_seen[1] = 0;
    program_port(1, cap_base[1], cap_size[1], rp_start[1], 1, 0);
    reg_write(rp_addr(1, RP_CTRL), 1);
    hits = 0;
    for (int i = 0; i < 20_000 && hits < 4; i++) begin
      reg_read(rp_addr(1, RP_ERR_ADDR_LO), rdata);
      repeat ($urandom_range(0, 4)) @(posedge clk);
      if (rdata == 32'(expected)) hits++;
      else if (rdata != 0) begin
        $error("RP_ERR_ADDR_LO read %0h, neither 0 nor the header address %0h", rdata,
               32'(expected));
        errors++;
      end
    end
    wait_state(1, RPS_FORMAT_ERROR, 100_000);
    check_end(1, RPS_FORMAT_ERROR, 4);
    expect_reg(rp_addr(1, RP_ERR_ADDR_LO), 32'(expected), "error address");
  endtask
