  // word of the first end state read, bursts by then, and replay frames at the arm
  longint rp_end_word[PORTS];
  longint rp_end_bursts[PORTS];
  int     rp_arm_frames[PORTS];
  logic [31:0] rp_saved_irq_enable;

  task automatic rp_error_arm(int port, fixed_t start);
    rp_arm_frames[port] = rp_frames[port];
    rp_end_word[port] = -1;
    rp_arm_at(port, start);
  endtask

  // irq from the error bits of the given ports alone
  task automatic rp_irq_watch(logic [PORTS-1:0] ports);
    logic [31:0] mask;
    logic [1:0] resp;
    host.read(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), rp_saved_irq_enable, resp);
    mask = '0;
    for (int p = 0; p < PORTS; p++) if (ports[p]) mask[IRQ_RP_ERROR+p] = 1'b1;
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), mask);
    wait_irq(0, 20, "with only replay error bits enabled and no replay ended");
  endtask

  // irq high until the last watched error bit is cleared
  task automatic rp_irq_release(logic [PORTS-1:0] ports);
    int left;
    left = 0;
    for (int p = 0; p < PORTS; p++) left += ports[p];
    wait_irq(1, 20, "with replay error bits enabled after the errors");
    for (int p = 0; p < PORTS; p++) begin
      if (!ports[p]) continue;
      host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'(1 << (IRQ_RP_ERROR + p)));
      host.expect_read(22'(WIN_GLOBAL_BASE + G_IRQ_STATUS), 32'h0, 32'(1 << (IRQ_RP_ERROR + p)));
      left--;
      if (left != 0) begin
        repeat (8) @(posedge clk_host);
        expect_true(irq === 1'b1, $sformatf("irq is %b after clearing port %0d, with %0d error bits left", irq, p,
                                            left));
      end
    end
    wait_irq(0, 20, "after clearing every replay error bit");
    host.write_ok(22'(WIN_GLOBAL_BASE + G_IRQ_ENABLE), rp_saved_irq_enable);
  endtask

  // Wait for the end state of every given port. No read of a port may be outstanding once its
  // state has ended, and no frame of the port may start after that word.
  task automatic rp_wait_ends(logic [PORTS-1:0] ports, longint limit_ns);
    fixed_t limit;
    logic [2:0] state;
    bit open;
    limit = now() + ns_fixed(limit_ns);
    do begin
      open = 0;
      for (int p = 0; p < PORTS; p++) begin
        if (!ports[p] || rp_end_word[p] >= 0) continue;
        rp_state(p, state);
        if (state >= RPS_DONE) begin
          rp_end_word[p] = word;
          rp_end_bursts[p] = mem.bursts_of[p];
          expect_true(mem.pending_bursts_of(p) == 0,
                      $sformatf("port %0d replay in state %0d with %0d reads outstanding", p, state,
                                mem.pending_bursts_of(p)));
        end else begin
          open = 1;
        end
      end
      if (open) rp_run_ns(1_000);
    end while (open && now() < limit);
    for (int p = 0; p < PORTS; p++) begin
      expect_true(!ports[p] || rp_end_word[p] >= 0, $sformatf("port %0d replay not ended after %0d ns", p, limit_ns));
    end

    // the last frame may have just started
    repeat ((LEN_OVERSIZE + 20) / 8 + STAT_DELAY_WORDS + 64) @(posedge clk_core);
    rp_collect();
  endtask

  // end registers and frame count worked out by hand, beside the reference's end check
  task automatic rp_expect_end(int port, logic [2:0] want_state, longint unsigned want_addr, int want_loops,
                               int want_frames);
    logic [31:0] low;
    logic [31:0] high;
    int frames;
    rp_end_check(port);
    host.expect_read(22'(rp_reg(port, RP_STATE)), 32'(want_state), 32'h7);
    rp_read(port, RP_ERR_ADDR_LO, low);
    rp_read(port, RP_ERR_ADDR_HI, high);
    expect_true({high[15:0], low} == 48'(want_addr), $sformatf("port %0d error address %h, expected %h", port,
                                                              {high[15:0], low}, 48'(want_addr)));
    host.expect_read(22'(rp_reg(port, RP_LOOPS_DONE)), 32'(want_loops));
    frames = rp_frames[port] - rp_arm_frames[port];
    expect_true(frames == want_frames, $sformatf("port %0d sent %0d replay frames, expected %0d", port, frames,
                                                 want_frames));
    if (frames != 0 && rp_end_word[port] >= 0) begin
      expect_true(rp_last_start[port] < rp_end_word[port],
                  $sformatf("port %0d replay frame started at word %0d, its end state was read at word %0d", port,
                            rp_last_start[port], rp_end_word[port]));
    end
  endtask

  // nothing sent or read after the end
  task automatic rp_expect_quiet(logic [PORTS-1:0] ports, longint ns);
    int frames[PORTS];
    for (int p = 0; p < PORTS; p++) frames[p] = rp_frames[p];
    rp_run_ns(ns);
    rp_collect();
    for (int p = 0; p < PORTS; p++) begin
      if (!ports[p]) continue;
      expect_true(rp_frames[p] == frames[p], $sformatf("port %0d sent %0d replay frames after its end", p,
                                                       rp_frames[p] - frames[p]));
      expect_true(mem.bursts_of[p] == rp_end_bursts[p], $sformatf("port %0d requested %0d bursts after its end", p,
                                                                  mem.bursts_of[p] - rp_end_bursts[p]));
    end
  endtask
