module tb;
  timeunit 1ns;
  timeprecision 1ps;
  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import cal_model_pkg::*;

  localparam stg_cfg_t CFG = '{
    ports: 2,
    streams: 512,
    entries: 64,
    templates: 512,
    stage_bytes: 16384,
    be_slots: 8,
    ts_depth: 512,
    lookahead_ns: 4000,
    replay_buf_bytes: 32768,
    replay_addr_w: 48,
    replay_burst: 16
  };
  localparam int P = CFG.ports;
  localparam longint unsigned LOOKAHEAD = 64'(CFG.lookahead_ns);
  localparam int WATCHDOG_CYCLES = 400_000;

  // lateness allowed past the service model, and the anchor bound after a commit
  localparam longint LATE_CYCLES = 8;
  localparam longint ANCHOR_CYCLES = 120;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  logic clk;
  logic rst_n;
  stg_reg_req_t reg_req;
  stg_reg_rsp_t reg_rsp;
  stg_time_t tl;
  stg_step_t step;
  logic [P-1:0] rewind_done;
  stg_commit_t [P-1:0] cal_commit;
  logic [P-1:0] cal_commit_done;
  logic [P-1:0] cal_admin_ok;
  logic [P-1:0] cal_pending;
  logic [P-1:0] tt_req_valid;
  stg_tt_req_t [P-1:0] tt_req;
  logic [P-1:0] tt_req_ready;
  stg_next_t [P-1:0] cal_next;
  logic [P-1:0] skip_evt;
  logic [P-1:0] rp_active;
  logic [P-1:0] replay_seen = '0;
  logic [P-1:0] rp_req_valid;
  stg_tt_req_t [P-1:0] rp_req;
  logic [P-1:0] rp_req_ready;
  stg_next_t [P-1:0] rp_next;
  logic [P-1:0] cal_oper_nonzero;
  logic [P-1:0] cal_admin_nonzero;
  logic [P-1:0][NS_W-1:0] cal_cycle;
  logic [P-1:0] cal_switch;

  stg_cal #(
    .CFG(CFG)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .tl(tl),
    .step(step),
    .rewind_done(rewind_done),
    .cal_commit(cal_commit),
    .cal_commit_done(cal_commit_done),
    .cal_admin_ok(cal_admin_ok),
    .cal_pending(cal_pending),
    .tt_req_valid(tt_req_valid),
    .tt_req(tt_req),
    .tt_req_ready(tt_req_ready),
    .cal_next(cal_next),
    .skip_evt(skip_evt),
    .rp_active(rp_active),
    .rp_req_valid(rp_req_valid),
    .rp_req(rp_req),
    .rp_req_ready(rp_req_ready),
    .rp_next(rp_next),
    .cal_oper_nonzero(cal_oper_nonzero),
    .cal_admin_nonzero(cal_admin_nonzero),
    .cal_cycle(cal_cycle),
    .cal_switch(cal_switch)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  // clock model: nominal 2.56 ns a word with a 32-bit fraction, and steps announced in their word
  logic [31:0] tl_frac;
  bit step_request;
  longint step_amount;

  always @(posedge clk) begin
    logic [32:0] frac_sum;
    lin_t next_time;
    frac_sum = {1'b0, tl_frac} + {1'b0, INC_FRAC_NOMINAL};
    next_time = to_linear(tl) + 128'(INC_NS_NOMINAL) + 128'(frac_sum[32]);
    tl_frac <= frac_sum[31:0];
    step.valid <= 1'b0;
    if (step_request) begin
      next_time = next_time + 128'(step_amount);
      step.valid <= 1'b1;
      step.epoch <= step.epoch + 1'b1;
      step_request = 1'b0;
    end
    tl <= from_linear(next_time);
  end

  // end of the staging rewind, a number of words after the event word of the latest step
  typedef enum int {
    REWIND_EARLY,
    REWIND_LATE,
    REWIND_RANDOM
  } rewind_mode_e;

  localparam int REWIND_LATE_WORDS = 1_900;

  rewind_mode_e rewind_mode;
  int rewind_count[P];
  bit rewind_with_next_step;
  bit rewinding[P];
  int rewinds_seen[P];
  int rewinds_ignored;

  function automatic int rewind_words();
    case (rewind_mode)
      REWIND_EARLY: return 1;
      REWIND_LATE: return REWIND_LATE_WORDS;
      default: return 1 + $urandom % 600;
    endcase
  endfunction

  int errors;
  logic [EPOCH_W-1:0] epoch_in_force;
  bit verbose;
  initial verbose = $test$plusargs("verbose");
  longint cycle;

  task automatic fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Replay side of the request mux. While a port's replay test runs, the testbench offers its own
  // requests and next times and drives tt_req_ready itself; otherwise the replay inputs carry
  // random values with valid low, which must never reach the outputs.
  bit replay_mode[P];
  stg_tt_req_t replay_source[P][$];
  stg_tt_req_t replay_offered[P][$];
  bit replay_taken_now[P];
  int replay_taken[P];
  int replay_ready_low[P];

  function automatic stg_tt_req_t random_replay_req();
    stg_tt_req_t r;
    r = '0;
    r.sched.sec = 48'($urandom);
    r.sched.ns = $urandom % NS_PER_SEC;
    r.epoch = EPOCH_W'($urandom);
    r.replay = 1'b1;
    r.rp.bad_fcs = 1'($urandom);
    r.rp.ts_flag = 1'($urandom);
    r.rp.sig_en = 1'($urandom);
    r.rp.sig_off = SIG_OFF_W'($urandom) & ~SIG_OFF_W'(1);
    r.rp.len = LEN_W'(60 + $urandom % 9541);
    r.rp.tag = $urandom;
    return r;
  endfunction

  function automatic stg_next_t random_next();
    stg_next_t n;
    n.valid = 1'($urandom);
    n.sched.sec = 48'($urandom);
    n.sched.ns = $urandom % NS_PER_SEC;
    return n;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      replay_taken_now[p] = 1'b0;
      if (!rst_n) continue;
      if (!rp_active[p] && rp_req_ready[p]) begin
        fail($sformatf("port %0d: rp_req_ready while the replay is not active", p));
      end
      if (rp_active[p]) begin
        if (tt_req_valid[p] !== rp_req_valid[p] || (rp_req_valid[p] && tt_req[p] !== rp_req[p])) begin
          fail($sformatf("port %0d: tt_req does not carry the replay request", p));
        end
        if (rp_req_ready[p] !== tt_req_ready[p]) begin
          fail($sformatf("port %0d: rp_req_ready %0b, tt_req_ready %0b", p, rp_req_ready[p],
                         tt_req_ready[p]));
        end
        if (cal_next[p] !== rp_next[p]) begin
          fail($sformatf("port %0d: cal_next does not carry the replay next time", p));
        end
        if (tt_req_valid[p] && !tt_req_ready[p]) replay_ready_low[p]++;
        if (tt_req_valid[p] && tt_req_ready[p]) begin
          replay_taken_now[p] = 1'b1;
          replay_taken[p]++;
          if (replay_offered[p].size() == 0) begin
            fail($sformatf("port %0d: replay request taken that was never offered", p));
          end else if (tt_req[p] !== replay_offered[p].pop_front()) begin
            fail($sformatf("port %0d: replay request taken out of order or changed", p));
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < P; p++) begin
      rp_next[p] = random_next();
      if (!replay_mode[p]) begin
        rp_req_valid[p] = 1'b0;
        rp_req[p] = random_replay_req();
      end else begin
        if (!rp_req_valid[p] || replay_taken_now[p]) begin
          if (replay_source[p].size() > 0 && ($urandom % 100) < 70) begin
            rp_req[p] = replay_source[p].pop_front();
            rp_req_valid[p] = 1'b1;
            replay_offered[p].push_back(rp_req[p]);
          end else begin
            rp_req_valid[p] = 1'b0;
            rp_req[p] = random_replay_req();
          end
        end
        tt_req_ready[p] = ($urandom % 100) < 60;
      end
    end
  end

  int nonzero_checks;
  int oper_nonzero_seen;
  int admin_nonzero_seen;

  // count outputs against the registers that the host reads
  task automatic check_nonzero(int p);
    logic [31:0] oper;
    logic [31:0] admin;
    reg_read(ctrl_addr(p, C_OPER_COUNT), oper);
    reg_read(ctrl_addr(p, C_ADMIN_COUNT), admin);
    @(negedge clk);
    if (cal_oper_nonzero[p] !== (oper != 0)) begin
      fail($sformatf("port %0d: cal_oper_nonzero %0b with C_OPER_COUNT %0d", p, cal_oper_nonzero[p], oper));
    end
    if (cal_admin_nonzero[p] !== (admin != 0)) begin
      fail($sformatf("port %0d: cal_admin_nonzero %0b with C_ADMIN_COUNT %0d", p, cal_admin_nonzero[p],
                     admin));
    end
    nonzero_checks++;
    if (oper != 0) oper_nonzero_seen++;
    if (admin != 0) admin_nonzero_seen++;
  endtask

  // register bus driver, one request in flight
  bit reg_outstanding;
  int reg_issued;
  int reg_answered;
  int reg_accesses;
  int reg_errors_seen;

  task automatic reg_access(input bit write, input logic [21:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int waited;
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = addr;
    reg_req.wdata = wdata;
    reg_outstanding = 1'b1;
    reg_issued++;
    @(negedge clk);
    reg_req = '0;
    waited = 1;
    while (!reg_rsp.valid) begin
      @(negedge clk);
      waited++;
      if (waited > int'(REG_TIMEOUT)) begin
        fail($sformatf("no response to %s 0x%06h", write ? "write" : "read", addr));
        reg_outstanding = 1'b0;
        rdata = 'x;
        error = 1'b1;
        return;
      end
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(negedge clk);
    if (reg_rsp.valid) fail("response longer than one cycle");
    reg_outstanding = 1'b0;
    reg_accesses++;
    if (error) reg_errors_seen++;
  endtask

  task automatic reg_write(logic [21:0] addr, logic [31:0] wdata, bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("write 0x%06h = 0x%08h: error %0d, expected %0d", addr, wdata, error, expect_error));
    end
  endtask

  task automatic reg_read(logic [21:0] addr, output logic [31:0] rdata, input bit expect_error = 1'b0);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("read 0x%06h: error %0d, expected %0d", addr, error, expect_error));
    end
  endtask

  task automatic reg_check(logic [21:0] addr, logic [31:0] want);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata !== want) begin
      fail($sformatf("read 0x%06h = 0x%08h, expected 0x%08h", addr, rdata, want));
    end
  endtask

  function automatic logic [21:0] ctrl_addr(int p, int offset);
    return WIN_CAL_CTRL_BASE + 22'(p * CAL_CTRL_STRIDE + offset);
  endfunction

  function automatic logic [21:0] entry_addr(int p, int entry, int word);
    return WIN_CAL_BANK_BASE + 22'(p * CAL_BANK_STRIDE + entry * CAL_ENTRY_STRIDE + word);
  endfunction

  // bank contents as the host wrote them, per physical bank
  longint unsigned bank_offset[P][2][CFG.entries];
  int bank_stream[P][2][CFG.entries];
  bit bank_known[P][2][CFG.entries];
  int admin_bank[P];
  calendar admin_shadow[P];

  localparam logic [31:0] UNNAMED_STREAM_BITS = ~32'((1 << STREAM_W) - 1);

  task automatic program_calendar(int p, calendar c);
    reg_write(ctrl_addr(p, C_ADMIN_BASE_SEC_HI), 32'(to_linear_sec(c.base) >> 32));
    reg_write(ctrl_addr(p, C_ADMIN_BASE_SEC_LO), 32'(to_linear_sec(c.base)));
    reg_write(ctrl_addr(p, C_ADMIN_BASE_NS), 32'(c.base % NS_PER_SEC_WIDE));
    reg_write(ctrl_addr(p, C_ADMIN_CYCLE_NS), 32'(c.cycle));
    reg_write(ctrl_addr(p, C_ADMIN_COUNT), 32'(c.count));
    admin_shadow[p] = c.copy();
    for (int i = 0; i < c.count; i++) begin
      reg_write(entry_addr(p, i, E_OFFSET_NS), 32'(c.offset[i]));
      // the bits above the stream field are set at random, and the engine must ignore them
      reg_write(entry_addr(p, i, E_STREAM), 32'(c.stream[i]) | ($urandom() & UNNAMED_STREAM_BITS));
      bank_offset[p][admin_bank[p]][i] = c.offset[i];
      bank_stream[p][admin_bank[p]][i] = c.stream[i];
      bank_known[p][admin_bank[p]][i] = 1'b1;
    end
  endtask

  function automatic logic [63:0] to_linear_sec(lin_t value);
    return 64'(value / NS_PER_SEC_WIDE);
  endfunction

  task automatic check_admin_bank(int p, int entries);
    for (int i = 0; i < entries; i++) begin
      if (bank_known[p][admin_bank[p]][i]) begin
        reg_check(entry_addr(p, i, E_OFFSET_NS), 32'(bank_offset[p][admin_bank[p]][i]));
        reg_check(entry_addr(p, i, E_STREAM), 32'(bank_stream[p][admin_bank[p]][i]));
      end
    end
  endtask

  // expected requests and skips per port
  typedef struct {
    lin_t    time_ns;
    int      stream;
    longint  deadline;
    int      calendar_id;
  } expect_t;

  port_model model[P];
  expect_t expect_emit[P][$];
  expect_t expect_skip[P][$];
  longint chain[P];
  bit random_ready[P];
  int ready_percent[P];
  longint commit_cycle[P];
  lin_t commit_change[P];
  lin_t commit_swap[P];
  bit pending[P];
  longint swap_passed_cycle[P];
  int calendar_count;
  int emitted[P];
  int skipped[P];
  int swaps_done[P];
  int stalled_cycles[P];
  lin_t last_emitted[P];
  longint step_cycle[P];
  int steps_seen[P];
  int r4_hits;
  lin_t r4_swap;
  int r4_port;
  int r4_new_first;
  int max_lateness;
  int reveal_reads;
  int switches_at_anchor;
  int done_at_restart;
  int done_after_restart;
  int cycle_checks;
  int cycle_checks_running;

  // Calendar switches, counted from a commit's acceptance to a few words after its done. A
  // commit with no step in between switches once, and with steps an odd number of times, since
  // the walk ends on the new calendar. A change of cal_cycle away from steps and replays comes
  // with a switch in its cycle.
  localparam int unsigned SWITCH_TAIL = 4;
  localparam int unsigned SWITCH_QUIET = 6;
  bit switch_open[P];
  bit switch_step[P];
  int switch_count[P];
  longint switch_close[P];
  int switch_quiet[P];
  int replay_quiet[P];
  logic [NS_W-1:0] cycle_before[P];
  bit replay_before[P];
  bit switch_before[P];
  int switch_pulses;
  int switch_windows;
  int switch_with_cycle;

  task automatic switch_clear(int p);
    switch_open[p] = 1'b0;
    switch_step[p] = 1'b0;
    switch_count[p] = 0;
    switch_close[p] = NEVER;
    switch_quiet[p] = 0;
    replay_quiet[p] = 0;
    cycle_before[p] = '0;
    replay_before[p] = 1'b0;
    switch_before[p] = 1'b0;
  endtask

  // The word in which emission restarts is not seen at the ports, so it is taken from the
  // re-anchor state of each engine.
  logic [P-1:0] walk_held;
  logic [P-1:0] switch_at_anchor;
  bit held_before[P];
  bit step_before[P];
  bit switched_at_anchor[P];
  calendar restart_view[P];
  stg_time_t oper_base_before[P];
  longint unsigned oper_cycle_before[P];
  int oper_count_before[P];

  for (genvar p = 0; p < P; p++) begin : g_probe
    assign walk_held[p] = u_dut.g_port[p].u_engine.u_swap.reanchor != 2'd0;
    assign switch_at_anchor[p] = u_dut.g_port[p].u_engine.u_swap.step_anchor_go
                              && u_dut.g_port[p].u_engine.u_swap.step_switch;
  end

  task automatic check_restart_view(int p);
    calendar c;
    c = restart_view[p];
    if (c == null) return;
    if (int'(u_dut.oper_count[p]) != c.count
        || (c.count != 0 && (to_linear(u_dut.oper_base[p]) != c.base
                             || 64'(u_dut.oper_cycle[p]) != c.cycle))) begin
      fail($sformatf("port %0d: C_OPER_* base %0d.%09d cycle %0d count %0d when emission restarts, expected base %0d.%09d cycle %0d count %0d",
                     p, u_dut.oper_base[p].sec, u_dut.oper_base[p].ns, u_dut.oper_cycle[p],
                     u_dut.oper_count[p], from_linear(c.base).sec, from_linear(c.base).ns, c.cycle,
                     c.count));
    end
  endtask

  // one place that runs every check, once a cycle, after the outputs settle
  always @(negedge clk) begin
    lin_t now;
    item_t item;
    expect_t entry;
    lin_t bound;
    int generated;
    cycle++;
    now = to_linear(tl);
    for (int p = 0; p < P; p++) begin
      bit done_due;
      bit held_last;
      rewind_done[p] = 1'b0;
      if (!rst_n) begin
        held_before[p] = 1'b0;
        step_before[p] = 1'b0;
        continue;
      end

      // outputs known from the first cycle after reset
      if ($isunknown(cal_cycle[p]) || $isunknown(cal_switch[p])) begin
        fail($sformatf("port %0d: cal_cycle %0h or cal_switch %0b unknown out of reset", p,
                       cal_cycle[p], cal_switch[p]));
      end

      // Done is due in the word after tl passes S. When that word falls in a step sequence it is
      // due in the first word after the sequence, as the engine registers done like any output.
      done_due = pending[p] && swap_passed_cycle[p] < cycle && !walk_held[p] && !step_before[p];
      held_last = held_before[p];

      // C_OPER_* hold through a step sequence, and show the calendar in force when it ends
      if (held_last && !step_before[p]) begin
        if (walk_held[p] || step.valid) begin
          if (u_dut.oper_base[p] != oper_base_before[p] || 64'(u_dut.oper_cycle[p]) != oper_cycle_before[p]
              || int'(u_dut.oper_count[p]) != oper_count_before[p]) begin
            fail($sformatf("port %0d: C_OPER_* changed while the step sequence runs", p));
          end
        end else begin
          check_restart_view(p);
        end
      end
      held_before[p] = walk_held[p] || step.valid;
      step_before[p] = step.valid;
      oper_base_before[p] = u_dut.oper_base[p];
      oper_cycle_before[p] = 64'(u_dut.oper_cycle[p]);
      oper_count_before[p] = int'(u_dut.oper_count[p]);
      if (switch_at_anchor[p]) begin
        switches_at_anchor++;
        switched_at_anchor[p] = 1'b1;
      end

      // rewind end, counted from the event word of the latest step
      if (step.valid) begin
        rewind_count[p] = rewind_words();
        if (rewind_with_next_step && rewinding[p]) begin
          // a rewind end in the event word of a later step is ignored
          rewind_done[p] = 1'b1;
          rewinds_ignored++;
        end
      end else if (rewind_count[p] > 0) begin
        rewind_count[p]--;
        if (rewind_count[p] == 0) rewind_done[p] = 1'b1;
      end

      // ready
      if (!replay_mode[p]) begin
        tt_req_ready[p] = random_ready[p] ? (($urandom % 100) < ready_percent[p]) : 1'b1;
      end

      // nothing leaves the engine after the event word until the walk restarts
      if (rewinding[p] && !step.valid && tt_req_valid[p]) begin
        fail($sformatf("port %0d: request at %0d.%09d while the rewind runs", p, tt_req[p].sched.sec,
                       tt_req[p].sched.ns));
      end
      if (rewinding[p] && !step.valid && skip_evt[p]) begin
        fail($sformatf("port %0d: skip event while the rewind runs", p));
      end

      // request at the fifo head
      if (tt_req_valid[p] && !(rewinding[p] && !step.valid) && !replay_mode[p]) begin
        if (to_linear(tt_req[p].sched) >= now + 128'(LOOKAHEAD) && !step.valid) begin
          fail($sformatf("port %0d: request at %0d.%09d outside the lookahead", p,
                         tt_req[p].sched.sec, tt_req[p].sched.ns));
        end
        if (!step.valid && (!cal_next[p].valid || cal_next[p].sched != tt_req[p].sched)) begin
          fail($sformatf("port %0d: cal_next does not show the fifo head", p));
        end
        if (step.valid && (!cal_next[p].valid || cal_next[p].sched != tl)) begin
          fail($sformatf("port %0d: cal_next is not tl in the word of a step", p));
        end
        if (!tt_req_ready[p]) stalled_cycles[p]++;
      end
      if (tt_req_valid[p] && tt_req_ready[p] && !replay_mode[p]) begin
        if (expect_emit[p].size() == 0) begin
          fail($sformatf("port %0d: unexpected request stream %0d at %0d.%09d", p, tt_req[p].stream,
                         tt_req[p].sched.sec, tt_req[p].sched.ns));
        end else begin
          entry = expect_emit[p].pop_front();
          if (to_linear(tt_req[p].sched) != entry.time_ns || int'(tt_req[p].stream) != entry.stream) begin
            fail($sformatf("port %0d: got stream %0d at %0d.%09d, expected stream %0d at %0d.%09d",
                           p, tt_req[p].stream, tt_req[p].sched.sec, tt_req[p].sched.ns, entry.stream,
                           from_linear(entry.time_ns).sec, from_linear(entry.time_ns).ns));
          end
          if (entry.deadline != NEVER && cycle - (entry.deadline - LATE_CYCLES) > max_lateness) begin
            max_lateness = int'(cycle - (entry.deadline - LATE_CYCLES));
          end
          if (tt_req[p].epoch != epoch_in_force) begin
            fail($sformatf("port %0d: epoch %0d, expected %0d", p, tt_req[p].epoch, epoch_in_force));
          end
          emitted[p]++;
          last_emitted[p] = entry.time_ns;
          if (p == r4_port && r4_swap != 0) begin
            for (int k = 0; k < 3; k++) begin
              if (entry.time_ns == r4_swap + 128'(100 * k)) begin
                if (entry.stream >= r4_new_first) r4_hits++;
                else fail($sformatf("review case R4: old stream %0d at S+%0d", entry.stream, 100 * k));
              end
            end
          end
        end
      end

      // skipped entries
      if (skip_evt[p]) begin
        if (expect_skip[p].size() == 0) begin
          fail($sformatf("port %0d: unexpected skip event", p));
        end else begin
          void'(expect_skip[p].pop_front());
          skipped[p]++;
        end
      end

      // a step empties the request path, and the walk restarts a lookahead after the rewind ends
      if (step.valid) begin
        expect_emit[p].delete();
        expect_skip[p].delete();
        switched_at_anchor[p] = 1'b0;
        rewinding[p] = 1'b1;
        step_cycle[p] = cycle;
        swap_passed_cycle[p] = NEVER;
        steps_seen[p]++;
      end
      if (rewind_done[p] && !step.valid) begin
        model[p].reanchor(now + 128'(LOOKAHEAD), pending[p]);
        chain[p] = random_ready[p] ? NEVER : cycle + 2 * ANCHOR_CYCLES + 16;
        rewinding[p] = 1'b0;
        rewinds_seen[p]++;
        restart_view[p] = (model[p].pending == null) ? model[p].current : null;
      end

      // while the rewind runs, the bound is at most tl plus the lookahead
      if (rewinding[p] && cal_next[p].valid && to_linear(cal_next[p].sched) > now + 128'(LOOKAHEAD)) begin
        fail($sformatf("port %0d: cal_next %0d.%09d past tl + lookahead while the rewind runs", p,
                       cal_next[p].sched.sec, cal_next[p].sched.ns));
      end
      if (rewinding[p] && !cal_next[p].valid && (model[p].current != null || pending[p])) begin
        fail($sformatf("port %0d: cal_next not valid while the rewind runs", p));
      end

      // items the lookahead has reached
      generated = 0;
      while (!rewinding[p] && model[p].next(1'b0, item) && item.time_ns < now + 128'(LOOKAHEAD)) begin
        generated++;
        if (generated > 4 * CFG.entries) begin
          fail($sformatf("port %0d: model walk runs away at %0d.%09d", p, from_linear(item.time_ns).sec,
                         from_linear(item.time_ns).ns));
          $finish;
        end
        void'(model[p].next(1'b1, item));
        entry.time_ns = item.time_ns;
        entry.stream = item.stream;
        entry.calendar_id = item.calendar_id;
        if (random_ready[p] || chain[p] == NEVER) begin
          entry.deadline = NEVER;
        end else begin
          chain[p] = (cycle > chain[p] + 1) ? cycle : chain[p] + 1;
          if (item.time_ns >= commit_change[p] && chain[p] < commit_cycle[p] + ANCHOR_CYCLES) begin
            chain[p] = commit_cycle[p] + ANCHOR_CYCLES;
          end
          entry.deadline = chain[p] + LATE_CYCLES;
        end
        if (item.skip) begin
          expect_skip[p].push_back(entry);
        end else begin
          expect_emit[p].push_back(entry);
        end
      end

      // nothing overdue
      if (expect_emit[p].size() > 0 && cycle > expect_emit[p][0].deadline) begin
        fail($sformatf("port %0d: request for %0d.%09d not emitted by cycle %0d", p,
                       from_linear(expect_emit[p][0].time_ns).sec,
                       from_linear(expect_emit[p][0].time_ns).ns, expect_emit[p][0].deadline));
        expect_emit[p][0].deadline = NEVER;
      end
      if (expect_skip[p].size() > 0 && cycle > expect_skip[p][0].deadline) begin
        fail($sformatf("port %0d: skip at %0d.%09d not counted by cycle %0d", p,
                       from_linear(expect_skip[p][0].time_ns).sec,
                       from_linear(expect_skip[p][0].time_ns).ns, expect_skip[p][0].deadline));
        expect_skip[p][0].deadline = NEVER;
      end

      // cal_next is a lower bound of every later request
      if (!tt_req_valid[p] && !rewinding[p] && cycle > commit_cycle[p] + 3 && !replay_mode[p]) begin
        if (expect_emit[p].size() > 0) begin
          bound = expect_emit[p][0].time_ns;
          if (!cal_next[p].valid) begin
            fail($sformatf("port %0d: cal_next not valid with a request due", p));
          end
        end else begin
          bound = model[p].next_emission_bound();
        end
        if (cal_next[p].valid && to_linear(cal_next[p].sched) > bound) begin
          fail($sformatf("port %0d: cal_next %0d.%09d after the next request at %0d.%09d (phase %0d)", p,
                         cal_next[p].sched.sec, cal_next[p].sched.ns, from_linear(bound).sec,
                         from_linear(bound).ns, u_dut.phase[p]));
        end
      end

      // commit done once tl has passed the swap instant
      if (pending[p] && swap_passed_cycle[p] == NEVER && commit_swap[p] < now) begin
        swap_passed_cycle[p] = cycle;
      end
      if (cal_commit_done[p]) begin
        if (!pending[p]) begin
          fail($sformatf("port %0d: commit done with no commit pending", p));
        end else if (!done_due) begin
          fail($sformatf("port %0d: commit done at cycle %0d, tl passed the swap instant at %0d, step sequence %0s",
                         p, cycle, swap_passed_cycle[p], walk_held[p] ? "running" : "ended"));
        end else if (held_last) begin
          done_at_restart++;
        end else if (switched_at_anchor[p]) begin
          done_after_restart++;
        end
        pending[p] = 1'b0;
        cal_pending[p] = 1'b0;
        admin_bank[p] = 1 - admin_bank[p];
        swaps_done[p]++;
        switched_at_anchor[p] = 1'b0;
      end else if (done_due) begin
        fail($sformatf("port %0d: commit done missing, tl passed the swap instant at %0d", p,
                       swap_passed_cycle[p]));
        swap_passed_cycle[p] = NEVER - 10;
      end

      // Outside a commit the walk runs the calendar in force, and cal_cycle shows its cycle time,
      // or 0 when it has no entries. During a commit the swap word is not seen at the ports.
      if (!pending[p]) begin
        longint unsigned want;
        want = 0;
        if (model[p].current != null && model[p].current.count != 0) want = model[p].current.cycle;
        if (replay_seen[p]) want = (64'(1) << NS_W) - 1;
        if (64'(cal_cycle[p]) != want) begin
          fail($sformatf("port %0d: cal_cycle %0d, expected %0d", p, cal_cycle[p], want));
        end
        cycle_checks++;
        if (want != 0) cycle_checks_running++;
      end

      // calendar switch
      if (switch_open[p] && !pending[p] && switch_close[p] == NEVER) begin
        switch_close[p] = cycle + SWITCH_TAIL;
      end
      if (switch_open[p] && (cycle > switch_close[p] || (pending[p] && switch_close[p] != NEVER))) begin
        if (switch_step[p] ? (switch_count[p] % 2 == 0) : (switch_count[p] != 1)) begin
          fail($sformatf("port %0d: %0d calendar switches for one commit, %0s", p, switch_count[p],
                         switch_step[p] ? "with a step" : "with no step"));
        end
        switch_windows++;
        switch_open[p] = 1'b0;
      end
      if (pending[p] && !switch_open[p]) begin
        switch_open[p] = 1'b1;
        switch_step[p] = walk_held[p] || step.valid;
        switch_count[p] = 0;
        switch_close[p] = NEVER;
      end
      if (switch_open[p] && step.valid) switch_step[p] = 1'b1;
      if (cal_switch[p]) begin
        switch_pulses++;
        if (switch_before[p]) fail($sformatf("port %0d: cal_switch longer than one cycle", p));
        if (switch_open[p]) switch_count[p]++;
        else fail($sformatf("port %0d: cal_switch with no commit", p));
      end
      if (rp_active[p] != replay_before[p]) replay_quiet[p] = 0;
      if (cal_cycle[p] != cycle_before[p] && switch_quiet[p] >= SWITCH_QUIET
          && replay_quiet[p] >= SWITCH_QUIET) begin
        if (cal_switch[p]) switch_with_cycle++;
        else fail($sformatf("port %0d: cal_cycle %0d to %0d with no calendar switch", p,
                            cycle_before[p], cal_cycle[p]));
      end
      switch_quiet[p] = (walk_held[p] || step.valid) ? 0 : switch_quiet[p] + 1;
      replay_quiet[p]++;
      cycle_before[p] = cal_cycle[p];
      replay_before[p] = rp_active[p];
      switch_before[p] = cal_switch[p];
    end

    if (step.valid) epoch_in_force = step.epoch;
    replay_seen = rp_active;

    // responses only to requests
    if (rst_n && !reg_rsp.valid && reg_rsp != '0) fail("response bus not zero while idle");
    if (rst_n && reg_rsp.valid) begin
      reg_answered++;
      if (reg_answered > reg_issued) fail("response with no request");
    end
  end

  // commit as the host sends it
  task automatic commit_port(int p, calendar c, lin_t change, bit align = 1'b1);
    lin_t now;
    if (align) @(negedge clk);
    now = to_linear(tl);
    if (!cal_admin_ok[p]) fail($sformatf("port %0d: cal_admin_ok low before a valid commit", p));
    if (pending[p]) fail($sformatf("port %0d: scenario commits while pending", p));
    if (change < now + 128'(LOOKAHEAD)) fail("scenario change time inside the lookahead");
    calendar_count++;
    commit_change[p] = change;
    commit_swap[p] = swap_instant(change, c.base, c.cycle);
    commit_cycle[p] = cycle;
    swap_passed_cycle[p] = NEVER;
    model[p].commit(c.copy(), calendar_count, commit_swap[p]);
    if (verbose) begin
      $display("cycle %0d: port %0d commit %0d change %0d.%09d base %0d.%09d cycle %0d count %0d swap %0d.%09d",
               cycle, p, calendar_count, from_linear(change).sec, from_linear(change).ns,
               from_linear(c.base).sec, from_linear(c.base).ns, c.cycle, c.count,
               from_linear(commit_swap[p]).sec, from_linear(commit_swap[p]).ns);
    end
    cal_commit[p].valid = 1'b1;
    cal_commit[p].change = from_linear(change);
    cal_pending[p] = 1'b1;
    pending[p] = 1'b1;
    @(negedge clk);
    cal_commit[p] = '0;
  endtask

  task automatic commit_after(int p, calendar c, longint unsigned delta);
    @(negedge clk);
    commit_port(p, c, to_linear(tl) + 128'(LOOKAHEAD) + 128'(delta), 1'b0);
  endtask

  task automatic wait_done(int p);
    int waited = 0;
    while (pending[p]) begin
      @(negedge clk);
      waited++;
      if (waited > 2_000_000) begin
        fail($sformatf("port %0d: commit never completed", p));
        return;
      end
    end
  endtask

  task automatic check_oper(int p, calendar c);
    logic [31:0] state;
    reg_check(ctrl_addr(p, C_OPER_BASE_SEC_HI), 32'(to_linear_sec(c.base) >> 32));
    reg_check(ctrl_addr(p, C_OPER_BASE_SEC_LO), 32'(to_linear_sec(c.base)));
    reg_check(ctrl_addr(p, C_OPER_BASE_NS), 32'(c.base % NS_PER_SEC_WIDE));
    reg_check(ctrl_addr(p, C_OPER_CYCLE_NS), 32'(c.cycle));
    reg_check(ctrl_addr(p, C_OPER_COUNT), 32'(c.count));
    reg_check(ctrl_addr(p, C_SWAP_SEC_HI), 32'(to_linear_sec(commit_swap[p]) >> 32));
    reg_check(ctrl_addr(p, C_SWAP_SEC_LO), 32'(to_linear_sec(commit_swap[p])));
    reg_check(ctrl_addr(p, C_SWAP_NS), 32'(commit_swap[p] % NS_PER_SEC_WIDE));
    reg_read(ctrl_addr(p, C_STATE), state);
    if (state[0] !== 1'b1 || state[5:4] !== 2'd0) fail($sformatf("port %0d: C_STATE 0x%08h", p, state));
  endtask

  function automatic calendar make_calendar(lin_t base, longint unsigned cycle_ns, int count,
                                            int stream_first, int skips);
    calendar c = new();
    longint unsigned position;
    c.base = base;
    c.cycle = cycle_ns;
    c.count = count;
    position = 0;
    for (int i = 0; i < count; i++) begin
      if (i >= count - skips) begin
        position = cycle_ns + 64'($urandom % 5000);
      end else if (count - skips > 0) begin
        position = position + 64'($urandom % (2 * cycle_ns / 64'(count - skips) + 1));
        if (position >= cycle_ns) position = cycle_ns - 1;
      end
      if (i > 0 && position < c.offset[i-1]) position = c.offset[i-1];
      c.offset.push_back(position);
      c.stream.push_back((stream_first + i) % CFG.streams);
    end
    return c;
  endfunction

  function automatic calendar fixed_calendar(lin_t base, longint unsigned cycle_ns,
                                             longint unsigned offsets[$], int stream_first);
    calendar c = new();
    c.base = base;
    c.cycle = cycle_ns;
    c.count = offsets.size();
    foreach (offsets[i]) begin
      c.offset.push_back(offsets[i]);
      c.stream.push_back(stream_first + i);
    end
    return c;
  endfunction

  // tl after n more words, from the clock model
  function automatic lin_t predict_tl(int n);
    logic [31:0] frac;
    lin_t value;
    logic [32:0] frac_sum;
    frac = tl_frac;
    value = to_linear(tl);
    repeat (n) begin
      frac_sum = {1'b0, frac} + {1'b0, INC_FRAC_NOMINAL};
      frac = frac_sum[31:0];
      value = value + 128'(INC_NS_NOMINAL) + 128'(frac_sum[32]);
    end
    return value;
  endfunction

  task automatic set_ready(int p, bit random, int percent = 50);
    random_ready[p] = random;
    ready_percent[p] = percent;
    if (random) begin
      for (int i = 0; i < expect_emit[p].size(); i++) expect_emit[p][i].deadline = NEVER;
      for (int i = 0; i < expect_skip[p].size(); i++) expect_skip[p][i].deadline = NEVER;
    end
    if (!random) begin
      // the backlog left by a stalled phase is not timed
      chain[p] = cycle + 64'(expect_emit[p].size() + expect_skip[p].size()) + 16;
    end
  endtask

  task automatic time_step(longint amount);
    @(negedge clk);
    step_amount = amount;
    step_request = 1'b1;
    @(negedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic register_tests();
    logic [31:0] rdata;
    // reset values
    reg_check(ctrl_addr(0, C_ADMIN_CYCLE_NS), 32'd0);
    reg_check(ctrl_addr(1, C_STATE), 32'd0);
    if (cal_admin_ok != '0) fail("cal_admin_ok set after reset");

    // unmapped, read-only and out-of-range accesses
    reg_read(ctrl_addr(0, 'h14), rdata, 1'b1);
    reg_read(ctrl_addr(0, 'h50), rdata, 1'b1);
    reg_read(ctrl_addr(0, 'h01), rdata, 1'b1);
    reg_read(ctrl_addr(2, C_STATE), rdata, 1'b1);
    reg_write(ctrl_addr(1, C_OPER_CYCLE_NS), 32'd5000, 1'b1);
    reg_write(ctrl_addr(1, C_STATE), 32'd1, 1'b1);
    reg_write(ctrl_addr(0, C_SWAP_NS), 32'd1, 1'b1);
    reg_read(entry_addr(0, CFG.entries, 0), rdata, 1'b1);
    reg_write(entry_addr(1, CFG.entries + 5, 4), 32'd1, 1'b1);
    reg_read(entry_addr(2, 0, 0), rdata, 1'b1);
    reg_read(entry_addr(0, 0, 0) + 22'd1, rdata, 1'b1);
    reg_write(entry_addr(0, 3, E_STREAM), 32'(CFG.streams), 1'b1);
    reg_write(entry_addr(0, 3, E_STREAM), 32'(CFG.streams - 1));
    reg_check(entry_addr(0, 3, E_STREAM), 32'(CFG.streams - 1));
    reg_write(entry_addr(0, 3, E_OFFSET_NS), 32'hFFFF_FFFF);
    reg_check(entry_addr(0, 3, E_OFFSET_NS), 32'hFFFF_FFFF);
    reg_check(entry_addr(0, 3, E_STREAM), 32'(CFG.streams - 1));

    // only the stream field of an entry is checked and kept
    reg_write(entry_addr(0, 3, E_STREAM), 32'h11B8_C000 | 32'(CFG.streams - 2));
    reg_check(entry_addr(0, 3, E_STREAM), 32'(CFG.streams - 2));
    reg_write(entry_addr(0, 3, E_STREAM), 32'hFFFF_F000 | 32'(CFG.streams), 1'b1);
    reg_check(entry_addr(0, 3, E_STREAM), 32'(CFG.streams - 2));
    reg_write(entry_addr(0, 3, E_STREAM), 32'hFFFF_F000);
    reg_check(entry_addr(0, 3, E_STREAM), 32'd0);

    // another window is left to its owner
    begin
      @(negedge clk);
      reg_req.valid = 1'b1;
      reg_req.write = 1'b0;
      reg_req.addr = WIN_BG_BASE;
      @(negedge clk);
      reg_req = '0;
      repeat (20) begin
        if (reg_rsp.valid) fail("answered a request outside the calendar windows");
        @(negedge clk);
      end
    end

    // admin_ok follows the ranges
    reg_write(ctrl_addr(0, C_ADMIN_CYCLE_NS), 32'(CYCLE_NS_MIN - 1));
    reg_write(ctrl_addr(0, C_ADMIN_COUNT), 32'd0);
    run(2);
    if (cal_admin_ok[0]) fail("cal_admin_ok with cycle below the minimum");
    reg_write(ctrl_addr(0, C_ADMIN_CYCLE_NS), 32'(CYCLE_NS_MIN));
    run(2);
    if (!cal_admin_ok[0]) fail("cal_admin_ok low with cycle at the minimum");
    reg_write(ctrl_addr(0, C_ADMIN_CYCLE_NS), 32'(CYCLE_NS_MAX + 1));
    run(2);
    if (cal_admin_ok[0]) fail("cal_admin_ok with cycle above the maximum");
    reg_write(ctrl_addr(0, C_ADMIN_CYCLE_NS), 32'(CYCLE_NS_MAX));
    reg_write(ctrl_addr(0, C_ADMIN_COUNT), 32'(CFG.entries + 1));
    run(2);
    if (cal_admin_ok[0]) fail("cal_admin_ok with count above the bank size");
    reg_write(ctrl_addr(0, C_ADMIN_COUNT), 32'(CFG.entries));
    reg_write(ctrl_addr(0, C_ADMIN_BASE_NS), 32'(NS_PER_SEC));
    run(2);
    if (cal_admin_ok[0]) fail("cal_admin_ok with base nanoseconds not below one second");
    reg_write(ctrl_addr(0, C_ADMIN_BASE_NS), 32'(NS_PER_SEC - 1));
    run(2);
    if (!cal_admin_ok[0]) fail("cal_admin_ok low with parameters in range");
    reg_check(ctrl_addr(0, C_ADMIN_BASE_NS), 32'(NS_PER_SEC - 1));
    reg_write(ctrl_addr(0, C_ADMIN_BASE_SEC_HI), 32'hFFFF_1234);
    reg_check(ctrl_addr(0, C_ADMIN_BASE_SEC_HI), 32'h0000_1234);

    // writes refused while a commit is pending
    @(negedge clk);
    cal_pending[1] = 1'b1;
    reg_write(ctrl_addr(1, C_ADMIN_CYCLE_NS), 32'd7000, 1'b1);
    reg_write(entry_addr(1, 0, E_OFFSET_NS), 32'd55, 1'b1);
    reg_check(ctrl_addr(1, C_ADMIN_CYCLE_NS), 32'd0);
    reg_read(entry_addr(1, 0, E_OFFSET_NS), rdata);
    @(negedge clk);
    cal_pending[1] = 1'b0;
    reg_write(entry_addr(1, 0, E_OFFSET_NS), 32'd55);
    reg_check(entry_addr(1, 0, E_OFFSET_NS), 32'd55);
  endtask

  // first entry of a calendar at or after a time, for calendars with every offset below the cycle
  function automatic lin_t first_entry_from(calendar c, lin_t from);
    lin_t best;
    lin_t t;
    best = '1;
    for (int i = 0; i < c.count; i++) begin
      t = c.base + 128'(c.offset[i]);
      if (t < from) t = t + ((from - t + 128'(c.cycle) - 1) / 128'(c.cycle)) * 128'(c.cycle);
      if (t < best) best = t;
    end
    return best;
  endfunction

  // C_OPER_* around the word in which the lookahead reaches the first old entry at or after S.
  // Reads go out back to back in the three words before that word and the three after it.
  task automatic reveal_case(int p, calendar old_cal, calendar new_cal, lin_t change);
    localparam int READS = 3;
    int offsets[READS];
    logic [31:0] old_value[READS];
    logic [31:0] new_value[READS];
    lin_t reach;
    logic [31:0] state;
    int words;
    offsets = '{C_OPER_CYCLE_NS, C_OPER_COUNT, C_OPER_BASE_NS};
    old_value = '{32'(old_cal.cycle), 32'(old_cal.count), 32'(old_cal.base % NS_PER_SEC_WIDE)};
    new_value = '{32'(new_cal.cycle), 32'(new_cal.count), 32'(new_cal.base % NS_PER_SEC_WIDE)};
    commit_port(p, new_cal, change);
    reach = first_entry_from(old_cal, commit_swap[p]);

    // the walk has switched well before the lookahead reaches the entry
    while (to_linear(tl) + 128'(LOOKAHEAD) + 128'(1_000) <= reach) @(negedge clk);
    reg_read(ctrl_addr(p, C_STATE), state);
    if (state[5:4] != 2'd3) fail($sformatf("reveal case: C_STATE 0x%08h 1 us before the reach", state));
    reg_check(ctrl_addr(p, C_OPER_CYCLE_NS), 32'(old_cal.cycle));

    // the word before the first read, found from the clock model
    words = 0;
    @(negedge clk);
    while (predict_tl(READS + 1) + 128'(LOOKAHEAD) <= reach) begin
      @(negedge clk);
      words++;
    end
    if (words == 0) fail("reveal case: reached the entry before the reads could start");

    // word k from the reach, where the answer to the read of word k - 1 is on the bus
    for (int k = -READS; k <= READS + 1; k++) begin
      @(negedge clk);
      if (k == -1 && to_linear(tl) + 128'(LOOKAHEAD) > reach) fail("reveal case: reads start late");
      if (k == 0 && to_linear(tl) + 128'(LOOKAHEAD) <= reach) fail("reveal case: reach word missed");
      if (k - 1 >= -READS && k - 1 != 0) check_reveal_answer(k - 1, offsets, old_value, new_value);
      reg_req = '0;
      if (k != 0 && k <= READS) begin
        reg_req.valid = 1'b1;
        reg_req.addr = ctrl_addr(p, offsets[((k < 0) ? -k : k) - 1]);
        reg_issued++;
      end
    end
    reg_req = '0;
    wait_done(p);
    check_oper(p, new_cal);
  endtask

  task automatic check_reveal_answer(int k, int offsets[3], logic [31:0] old_value[3],
                                     logic [31:0] new_value[3]);
    int i;
    logic [31:0] want;
    i = ((k < 0) ? -k : k) - 1;
    want = (k < 0) ? old_value[i] : new_value[i];
    if (!reg_rsp.valid || reg_rsp.error || reg_rsp.rdata !== want) begin
      fail($sformatf("reveal case: offset 0x%02h read %0d words %s the reach gave %0d 0x%08h, expected 0x%08h",
                     offsets[i], (k < 0) ? -k : k, (k < 0) ? "before" : "after", reg_rsp.valid,
                     reg_rsp.rdata, want));
    end
    reveal_reads++;
  endtask

  task automatic report_port(int p);
    $display("port %0d: %0d requests, %0d skips, %0d swaps, %0d stalled head cycles", p, emitted[p],
             skipped[p], swaps_done[p], stalled_cycles[p]);
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
        $finish;
      end
    join_none
  end

  initial begin
    calendar c;
    calendar r4_old;
    lin_t now;
    lin_t base;
    errors = 0;
    cycle = 0;
    calendar_count = 0;
    r4_hits = 0;
    r4_swap = 0;
    r4_port = -1;
    r4_new_first = 0;
    max_lateness = 0;
    reveal_reads = 0;
    switches_at_anchor = 0;
    done_at_restart = 0;
    done_after_restart = 0;
    cycle_checks = 0;
    cycle_checks_running = 0;
    switch_pulses = 0;
    switch_windows = 0;
    switch_with_cycle = 0;
    reg_outstanding = 1'b0;
    reg_issued = 0;
    reg_answered = 0;
    reg_accesses = 0;
    reg_errors_seen = 0;
    for (int p = 0; p < P; p++) begin
      model[p] = new();
      chain[p] = 0;
      random_ready[p] = 1'b0;
      ready_percent[p] = 100;
      commit_cycle[p] = -1000;
      commit_change[p] = '1;
      commit_swap[p] = '1;
      pending[p] = 1'b0;
      swap_passed_cycle[p] = NEVER;
      emitted[p] = 0;
      skipped[p] = 0;
      swaps_done[p] = 0;
      stalled_cycles[p] = 0;
      admin_bank[p] = 1;
      step_cycle[p] = -1000;
      steps_seen[p] = 0;
      rewind_count[p] = 0;
      rewinding[p] = 1'b0;
      rewinds_seen[p] = 0;
      held_before[p] = 1'b0;
      step_before[p] = 1'b0;
      switched_at_anchor[p] = 1'b0;
      restart_view[p] = null;
      switch_clear(p);
    end
    rewind_mode = REWIND_RANDOM;
    rewind_with_next_step = 1'b0;
    rewinds_ignored = 0;
    tl.sec = 48'd7;
    tl.ns = 32'd999_950_000;
    tl_frac = 32'h1234_5678;
    rst_n = 1'b0;
    reg_req = '0;
    step = '0;
    rewind_done = '0;
    step_request = 1'b0;
    epoch_in_force = '0;
    cal_commit = '0;
    cal_pending = '0;
    tt_req_ready = '1;
    rp_active = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    run(3);

    // idle ports emit nothing
    repeat (50) begin
      @(negedge clk);
      if (tt_req_valid != '0 || cal_next[0].valid || cal_next[1].valid || skip_evt != '0) begin
        fail("idle calendar is active");
      end
    end

    time_step(-10_000);
    run(300);
    register_tests();

    // first calendars: port 0 with a frame near the cycle end and two skipped entries
    now = to_linear(tl);
    c = fixed_calendar(now - 123_456, 10_000,
                       '{0, 500, 1_000, 2_000, 2_100, 3_300, 4_000, 5_500, 6_000, 7_000, 7_500,
                         8_000, 8_800, 9_200, 9_600, 9_990, 10_000, 12_345}, 10);
    program_calendar(0, c);
    check_admin_bank(0, c.count);
    commit_after(0, c, 1_000);

    // port 1: the minimum cycle with its base after the change time
    now = to_linear(tl);
    c = fixed_calendar(now + 7_777, 1_000, '{0, 400, 999}, 100);
    program_calendar(1, c);
    commit_after(1, c, 2_000);
    wait_done(0);
    check_oper(0, model[0].current);
    wait_done(1);
    run(3000);

    // port 0: swap with entries straddling the swap instant, change time just outside the window
    now = to_linear(tl);
    c = fixed_calendar(now - 3_000, 7_300, '{0, 150, 3_000, 5_000, 7_299, 8_000}, 40);
    program_calendar(0, c);
    commit_after(0, c, 1);
    wait_done(0);
    check_oper(0, model[0].current);
    check_admin_bank(0, 18);

    // review case R4 on port 1: old entries every 100 ns, change time exactly at tl + lookahead
    now = to_linear(tl);
    r4_old = fixed_calendar(now - 50_000, 1_000, '{0, 100, 200, 300, 400, 500, 600, 700, 800, 900}, 200);
    program_calendar(1, r4_old);
    commit_after(1, r4_old, 3_000);
    wait_done(1);
    run(500);
    r4_new_first = 300;
    begin
      lin_t target;
      lin_t change;
      @(negedge clk);
      // a word whose change time lands on the old calendar's 100 ns grid
      for (int n = 400; n < 1_000; n++) begin
        target = predict_tl(n);
        if ((target + 128'(LOOKAHEAD) - r4_old.base) % 100 == 0) break;
      end
      change = target + 128'(LOOKAHEAD);
      if ((change - r4_old.base) % 100 != 0) fail("review case R4: no word on the old grid");
      c = fixed_calendar(change, 2_000, '{0, 100, 200, 1_500}, r4_new_first);
      program_calendar(1, c);
      while (to_linear(tl) < target) @(negedge clk);
      if (to_linear(tl) != target) fail("review case R4: target word missed");
      r4_port = 1;
      r4_swap = change;
      commit_port(1, c, change, 1'b0);
      if (commit_swap[1] != change) fail("review case R4: swap instant is not the change time");
    end
    wait_done(1);
    if (r4_hits != 3) fail($sformatf("review case R4: %0d of the entries at S, S+100, S+200 seen", r4_hits));
    r4_port = -1;

    // dense calendars: bursts that need one request a cycle
    begin
      longint unsigned offsets[$];
      offsets = {};
      for (int i = 0; i < 60; i++) offsets.push_back(64'(i * 5));
      offsets.push_back(999);
      offsets.push_back(1_000);
      offsets.push_back(1_001);
      offsets.push_back(40_000);
      c = fixed_calendar(to_linear(tl), 1_000, offsets, 64);
      program_calendar(0, c);
      commit_after(0, c, 700);
      offsets = {};
      for (int i = 0; i < 62; i++) offsets.push_back(64'(i));
      offsets.push_back(1_000);
      offsets.push_back(2_000);
      c = fixed_calendar(to_linear(tl) + 333, 1_000, offsets, 128);
      program_calendar(1, c);
      commit_after(1, c, 5);
      wait_done(0);
      wait_done(1);
      run(6000);
    end

    // time steps: forward, back by more than a cycle, across a second, and two in a row
    time_step(50_333);
    run(2000);
    time_step(-37_000);
    run(2000);
    time_step(1_500_000_017);
    run(2000);
    time_step(-20_000);
    run(60);
    time_step(-1_999);
    run(2000);

    // the rewind ends late, at once, and a second step comes while it runs
    rewind_mode = REWIND_LATE;
    time_step(40_000);
    run(REWIND_LATE_WORDS + 1_500);
    rewind_mode = REWIND_EARLY;
    time_step(-25_000);
    run(1_500);
    rewind_mode = REWIND_LATE;
    time_step(-7_000);
    run(500);
    rewind_with_next_step = 1'b1;
    time_step(12_345);
    run(1);
    rewind_with_next_step = 1'b0;
    run(REWIND_LATE_WORDS + 1_500);

    // a step while the anchor unit re-anchors after an early rewind end
    rewind_mode = REWIND_EARLY;
    time_step(-3_333);
    run(40);
    time_step(2_000);
    run(1_500);

    // commits during a late rewind, with the swap before and after the re-anchor point
    rewind_mode = REWIND_LATE;
    begin
      longint unsigned offsets[$];
      calendar early_swap;
      offsets = {};
      for (int i = 0; i < 10; i++) offsets.push_back(64'(i * 233 + 17));
      early_swap = fixed_calendar(to_linear(tl) - 12_345, 2_500, offsets, 330);
      program_calendar(0, early_swap);
      c = fixed_calendar(to_linear(tl) - 777, 3_100, offsets, 360);
      program_calendar(1, c);
      time_step(-4_000);
      run(200);
      commit_after(0, early_swap, 300);
      commit_after(1, c, 20_000);
      wait_done(0);
      wait_done(1);
      run(1_000);
    end

    // the swap instant passes while the rewind runs
    begin
      longint unsigned offsets[$];
      offsets = {};
      for (int i = 0; i < 6; i++) offsets.push_back(64'(i * 150 + 40));
      c = fixed_calendar(to_linear(tl) - 5_000, 1_000, offsets, 370);
      program_calendar(0, c);
      commit_after(0, c, 500);
      time_step(3_000);
      wait_done(0);
      run(1_000);
    end

    // a commit during a late rewind with S after the restart and before the re-anchor point
    begin
      longint unsigned offsets[$];
      offsets = {};
      for (int i = 0; i < 8; i++) offsets.push_back(64'(i * 125 + 60));
      c = fixed_calendar(to_linear(tl) - 41_000, 1_000, offsets, 410);
      program_calendar(1, c);
      time_step(-2_500);
      run(REWIND_LATE_WORDS - 800);
      commit_after(1, c, 100);
      wait_done(1);
      run(1_000);
    end
    rewind_mode = REWIND_RANDOM;

    // C_OPER_* change when the lookahead reaches the first old entry at or after S
    begin
      calendar old_cal;
      lin_t change;
      lin_t target;
      old_cal = fixed_calendar(to_linear(tl) - 3_000_000, 10_000, '{1_000, 5_000}, 380);
      program_calendar(1, old_cal);
      commit_after(1, old_cal, 2_000);
      wait_done(1);
      run(100);
      @(negedge clk);
      change = to_linear(tl) + 128'(LOOKAHEAD) + 128'(20_000);
      target = first_entry_from(old_cal, change + 128'(700));
      c = fixed_calendar(target - 128'(700), 8_000, '{500, 4_000}, 390);
      program_calendar(1, c);
      reveal_case(1, old_cal, c, change);
      run(1_000);
    end

    // a step back after the swap and before the swap instant restores the old calendar
    rewind_mode = REWIND_LATE;
    begin
      longint unsigned offsets[$];
      logic [31:0] state;
      offsets = {};
      for (int i = 0; i < 20; i++) offsets.push_back(64'(i * 150));
      c = fixed_calendar(to_linear(tl) - 77, 3_000, offsets, 450);
      program_calendar(0, c);
      commit_after(0, c, 2_000);
      while (to_linear(tl) + 128'(LOOKAHEAD) < commit_swap[0] + 300) @(negedge clk);
      if (to_linear(tl) >= commit_swap[0] - 500) fail("restore case: swap instant too close");
      reg_read(ctrl_addr(0, C_STATE), state);
      if (state[5:4] != 2'd3) fail($sformatf("restore case: C_STATE 0x%08h before the step", state));
      time_step(-20_000);
      run(8);
      reg_read(ctrl_addr(0, C_STATE), state);
      if (state[5:4] != 2'd2) fail($sformatf("restore case: C_STATE 0x%08h after the step", state));
      wait_done(0);
      run(1000);
    end

    rewind_mode = REWIND_RANDOM;

    // a step forward past the swap instant while the anchor unit is busy
    begin
      longint unsigned offsets[$];
      offsets = {};
      for (int i = 0; i < 30; i++) offsets.push_back(64'(i * 97 + 13));
      c = fixed_calendar(to_linear(tl) - 9_000, 4_444, offsets, 480);
      program_calendar(1, c);
      commit_after(1, c, 1_000);
      run(10);
      time_step(30_000);
      wait_done(1);
      run(2000);
    end

    // a step back past the start of a completed calendar uses its base time grid
    begin
      longint unsigned offsets[$];
      offsets = {};
      for (int i = 0; i < 12; i++) offsets.push_back(64'(i * 211));
      c = fixed_calendar(to_linear(tl) - 100_003, 2_600, offsets, 20);
      program_calendar(0, c);
      commit_after(0, c, 500);
      wait_done(0);
      time_step(-10_000);
      run(3000);
    end

    // a commit sent while the walk re-anchors after a step
    begin
      longint unsigned offsets[$];
      offsets = {};
      for (int i = 0; i < 16; i++) offsets.push_back(64'(i * 61 + 5));
      c = fixed_calendar(to_linear(tl) - 33_333, 1_900, offsets, 300);
      program_calendar(1, c);
      time_step(-3_210);
      run(20);
      commit_after(1, c, 40);
      wait_done(1);
      run(1500);
    end

    // a step while requests wait behind a stalled consumer
    set_ready(0, 1'b1, 0);
    run(500);
    time_step(-5_000);
    run(500);
    set_ready(0, 1'b0);
    run(2000);

    // random backpressure under swaps on both ports
    set_ready(0, 1'b1, 40);
    set_ready(1, 1'b1, 70);
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < P; p++) begin
        int count;
        longint unsigned cycle_ns;
        count = ($urandom % 5 == 0) ? 0 : 1 + $urandom % CFG.entries;
        cycle_ns = 1_000 + 64'($urandom % 30_000);
        now = to_linear(tl);
        c = make_calendar(now - 64'($urandom % 100_000) + 50_000, cycle_ns, count, 1 + $urandom % 400,
                          (count > 4) ? $urandom % 3 : 0);
        program_calendar(p, c);
        commit_after(p, c, 64'($urandom % 6_000));
      end
      wait_done(0);
      wait_done(1);
      run(200 + $urandom % 2000);
    end
    set_ready(0, 1'b0);
    set_ready(1, 1'b0);
    run(2000);

    // back-to-back commits from the retired banks, sent as soon as the previous one completes
    for (int round = 0; round < 12; round++) begin
      int p;
      int known;
      p = round % P;
      wait_done(p);
      known = 0;
      while (known < CFG.entries && bank_known[p][admin_bank[p]][known]
             && (known == 0 || bank_offset[p][admin_bank[p]][known] >= bank_offset[p][admin_bank[p]][known-1])) begin
        known++;
      end
      c = new();
      c.base = admin_shadow[p].base;
      c.cycle = admin_shadow[p].cycle;
      c.count = known;
      for (int i = 0; i < c.count; i++) begin
        c.offset.push_back(bank_offset[p][admin_bank[p]][i]);
        c.stream.push_back(bank_stream[p][admin_bank[p]][i]);
      end
      if (c.count != admin_shadow[p].count) begin
        reg_write(ctrl_addr(p, C_ADMIN_COUNT), 32'(c.count));
        admin_shadow[p].count = c.count;
      end
      commit_port(p, c, to_linear(tl) + 128'(LOOKAHEAD) + 64'($urandom % 3) + 2, 1'b0);
    end
    wait_done(0);
    wait_done(1);
    check_admin_bank(0, CFG.entries);
    check_admin_bank(1, CFG.entries);
    run(4000);

    // reset in mid-traffic, with a register access in the first cycle after it
    set_ready(1, 1'b1, 30);
    run(300);
    @(negedge clk);
    rst_n = 1'b0;
    cal_commit = '0;
    // the clock unit shares the core reset, so its step epoch starts again too
    step.epoch = '0;
    epoch_in_force = '0;
    run(5);
    for (int p = 0; p < P; p++) begin
      model[p] = new();
      rewind_count[p] = 0;
      rewinding[p] = 1'b0;
      expect_emit[p].delete();
      expect_skip[p].delete();
      pending[p] = 1'b0;
      cal_pending[p] = 1'b0;
      admin_bank[p] = 1;
      admin_shadow[p] = null;
      commit_cycle[p] = -1000;
      commit_change[p] = '1;
      swap_passed_cycle[p] = NEVER;
      switched_at_anchor[p] = 1'b0;
      restart_view[p] = null;
      switch_clear(p);
    end
    set_ready(1, 1'b0);
    begin
      int waited;
      waited = 0;
      @(negedge clk);
      rst_n = 1'b1;
      reg_req.valid = 1'b1;
      reg_req.write = 1'b0;
      reg_req.addr = ctrl_addr(1, C_STATE);
      reg_req.wdata = '0;
      reg_outstanding = 1'b1;
      reg_issued++;
      @(negedge clk);
      reg_req = '0;
      while (!reg_rsp.valid && waited < 10) begin
        @(negedge clk);
        waited++;
      end
      if (!reg_rsp.valid || reg_rsp.error || reg_rsp.rdata != '0) begin
        fail("access in the first cycle after reset not answered with the reset state");
      end
      reg_outstanding = 1'b0;
    end
    repeat (20) begin
      @(negedge clk);
      if (tt_req_valid != '0 || cal_next[0].valid || cal_next[1].valid || cal_commit_done != '0) begin
        fail("calendar active after reset");
      end
    end
    reg_check(ctrl_addr(0, C_ADMIN_CYCLE_NS), 32'd0);
    reg_check(ctrl_addr(0, C_OPER_COUNT), 32'd0);
    begin
      longint unsigned offsets[$];
      offsets = {};
      for (int i = 0; i < 8; i++) offsets.push_back(64'(i * 400 + 7));
      c = fixed_calendar(to_linear(tl) - 5, 3_500, offsets, 90);
      program_calendar(0, c);
      commit_after(0, c, 100);
      wait_done(0);
      run(2000);
    end

    // port 1: the longest cycle, one second, with its base after the change time
    now = to_linear(tl);
    c = fixed_calendar(now + 128'(LOOKAHEAD) + 9_000, 1_000_000_000, '{0, 300, 2_000, 999_999_999}, 200);
    program_calendar(1, c);
    commit_after(1, c, 1_000);
    wait_done(1);
    check_oper(1, model[1].current);
    run(3000);
    check_nonzero(0);
    check_nonzero(1);

    // port 0 empties its calendar and replays in its place
    begin
      int emitted_before;
      c = make_calendar(to_linear(tl), 5_000, 0, 0, 0);
      program_calendar(0, c);
      check_nonzero(0);
      commit_after(0, c, 300);
      wait_done(0);
      run(2000);
      check_nonzero(0);
      for (int i = 0; i < 300; i++) replay_source[0].push_back(random_replay_req());
      @(negedge clk);
      replay_mode[0] = 1'b1;
      rp_active[0] = 1'b1;
      while (replay_source[0].size() > 0 || replay_offered[0].size() > 0) begin
        @(negedge clk);
        if (replay_taken[0] > 400) break;
      end
      run(20);
      rp_active[0] = 1'b0;
      replay_mode[0] = 1'b0;
      if (replay_taken[0] != 300) fail($sformatf("replay: %0d of 300 requests taken", replay_taken[0]));
      if (replay_ready_low[0] == 0) fail("replay: no request waited for tt_req_ready");
      check_nonzero(0);

      // the calendar takes the port back
      emitted_before = emitted[0];
      c = make_calendar(to_linear(tl) - 1_000, 6_000, 10, 300, 1);
      program_calendar(0, c);
      commit_after(0, c, 500);
      wait_done(0);
      run(4000);
      check_nonzero(0);
      if (emitted[0] < emitted_before + 10) begin
        fail($sformatf("port 0: %0d requests after the replay", emitted[0] - emitted_before));
      end
    end
    $display("replay: %0d requests taken, %0d cycles with one waiting; %0d count checks (%0d and %0d nonzero)",
             replay_taken[0], replay_ready_low[0], nonzero_checks, oper_nonzero_seen, admin_nonzero_seen);
    if (oper_nonzero_seen == 0 || oper_nonzero_seen == nonzero_checks
        || admin_nonzero_seen == 0 || admin_nonzero_seen == nonzero_checks) begin
      fail("count outputs not seen both zero and nonzero");
    end

    for (int p = 0; p < P; p++) report_port(p);
    $display("calendars committed %0d, register accesses %0d (%0d answered error), largest lateness %0d cycles",
             calendar_count, reg_accesses, reg_errors_seen, max_lateness);
    $display("rewinds ended %0d and %0d, %0d ignored in the word of a step, %0d swaps at a re-anchor",
             rewinds_seen[0], rewinds_seen[1], rewinds_ignored, switches_at_anchor);
    $display("commits done when emission restarts %0d, done later after a swap at a re-anchor %0d",
             done_at_restart, done_after_restart);
    for (int p = 0; p < P; p++) begin
      if (emitted[p] < 500 || skipped[p] == 0 || steps_seen[p] < 7 || swaps_done[p] < 5 || stalled_cycles[p] == 0) begin
        fail($sformatf("port %0d: scenario too thin", p));
      end
      if (rewinds_seen[p] < 12) fail($sformatf("port %0d: %0d rewinds ended", p, rewinds_seen[p]));
    end
    if (rewinds_ignored == 0) fail("no rewind end met a step");
    if (switches_at_anchor < 2) fail($sformatf("%0d swaps applied at a re-anchor", switches_at_anchor));
    if (done_at_restart < 2) fail($sformatf("%0d commits done when emission restarts", done_at_restart));
    if (done_after_restart == 0) fail("no commit done after the restart that swapped it");
    if (reveal_reads != 6) fail($sformatf("reveal case: %0d of 6 reads answered", reveal_reads));
    $display("cal_cycle checked in %0d port cycles, %0d of them with a calendar running",
             cycle_checks, cycle_checks_running);
    if (cycle_checks_running < 10_000 || cycle_checks - cycle_checks_running < 1_000) begin
      fail("cal_cycle not checked both with and without a calendar running");
    end
    $display("calendar switches %0d, commits checked %0d, changes of cal_cycle with their switch %0d",
             switch_pulses, switch_windows, switch_with_cycle);
    if (switch_windows < 10 || switch_with_cycle < 5) begin
      fail("calendar switch not checked across enough commits and cycle changes");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
