module tb;
  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam longint unsigned SECOND = 64'd1_000_000_000 << 32;
  localparam int APPLY_LIMIT = 16;

  typedef struct {
    longint unsigned sec;
    longint unsigned sub;
  } model_time_t;

  typedef enum int {
    PENDING_NONE,
    PENDING_SET,
    PENDING_STEP,
    PENDING_INC
  } pending_e;

  logic clk;
  logic rst_n;
  stg_reg_req_t reg_req;
  stg_reg_rsp_t reg_rsp;
  stg_time_t tl;
  stg_time_t tl_next;
  logic [TL_EPOCH_W-1:0] tl_epoch;
  stg_pin_t pin;
  stg_step_mark_t step_mark;
  stg_step_t step;
  logic pps_in;
  logic pps_out;

  stg_ptc u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req(reg_req),
    .reg_rsp(reg_rsp),
    .tl(tl),
    .tl_next(tl_next),
    .tl_epoch(tl_epoch),
    .pin(pin),
    .step_mark(step_mark),
    .step(step),
    .pps_in(pps_in),
    .pps_out(pps_out)
  );

  int errors = 0;
  longint cycle = 0;

  // model of the clock
  model_time_t model;
  longint unsigned model_inc;
  bit model_started;
  pending_e pending;
  int pending_age;
  model_time_t pending_time;
  longint unsigned pending_offset_sec;
  longint unsigned pending_offset_ns;
  bit pending_negative;
  longint unsigned pending_inc;
  model_time_t event_expected;
  int event_count_expected;
  int epoch_expected;
  int step_pulses_expected;
  int step_pulses_seen;
  stg_time_t tl_next_prev;
  model_time_t history[$];
  int tl_epoch_model;
  stg_step_mark_t mark_model;
  int epoch_history[$];
  stg_step_mark_t mark_history[$];
  int tl_epoch_changes = 0;
  logic [TL_EPOCH_W-1:0] tl_epoch_prev;
  bit tl_epoch_seen = 0;
  bit pps_enable_model;
  int pps_enable_age;
  int rollovers;
  longint request_cycle;
  longint most_apply_cycles = 0;
  bit reset_seen = 0;

  function automatic model_time_t normalize_add(model_time_t t, longint unsigned sec,
                                                longint unsigned sub);
    model_time_t r;
    r.sec = t.sec + sec;
    r.sub = t.sub + sub;
    if (r.sub >= SECOND) begin
      r.sub -= SECOND;
      r.sec += 1;
    end
    return r;
  endfunction

  function automatic model_time_t normalize_sub(model_time_t t, longint unsigned sec,
                                                longint unsigned sub);
    model_time_t r;
    r.sec = t.sec - sec;
    if (t.sub >= sub) begin
      r.sub = t.sub - sub;
    end else begin
      r.sub = t.sub + SECOND - sub;
      r.sec -= 1;
    end
    return r;
  endfunction

  function automatic bit same(model_time_t a, model_time_t b);
    return (a.sec[47:0] == b.sec[47:0]) && (a.sub == b.sub);
  endfunction

  function automatic bit same_word(stg_time_t word, model_time_t t);
    longint unsigned sec;
    longint unsigned ns;
    sec = t.sec;
    ns  = (t.sub + 64'hFFFF_FFFF) >> 32;
    if (ns == 1_000_000_000) begin
      ns = 0;
      sec++;
    end
    return (64'(word.sec) == sec[47:0]) && (64'(word.ns) == ns);
  endfunction

  function automatic stg_time_t round_up(model_time_t t);
    longint unsigned sec;
    longint unsigned ns;
    sec = t.sec;
    ns  = (t.sub + 64'hFFFF_FFFF) >> 32;
    if (ns == 1_000_000_000) begin
      ns = 0;
      sec++;
    end
    return '{sec: sec[47:0], ns: ns[31:0]};
  endfunction

  function automatic string show(model_time_t t);
    return $sformatf("%0d s %0d ns frac %08h", t.sec[47:0], t.sub >> 32, t.sub[31:0]);
  endfunction

  function automatic longint unsigned ppb_increment(int ppb);
    longint signed product;
    product = longint'(ppb) * longint'(ADJ_GAIN);
    return ((64'(INC_NS_NOMINAL) << 32) | 64'(INC_FRAC_NOMINAL)) + 64'(product >>> 32);
  endfunction

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test did not finish");
      $finish;
    end
  end

  // observed time, every word, sampled between edges
  always @(negedge clk) begin
    model_time_t observed;
    model_time_t expected;
    // the exact time, fraction included, is read inside the clock; the ports carry it rounded up
    observed.sec = 64'(u_dut.now.sec);
    observed.sub = (64'(u_dut.now.ns) << 32) | 64'(u_dut.now.frac);
    if (rst_n && reset_seen && !same_word(tl, observed)) begin
      $error("tl %0d.%09d is not %s rounded up", tl.sec, tl.ns, show(observed));
      errors++;
    end
    if (!rst_n) begin
      reset_seen = 1;
      model_started = 0;
      history.delete();
      epoch_history.delete();
      mark_history.delete();
      tl_epoch_model = 0;
      mark_model = '0;
    end else if (!reset_seen) begin
      // nothing is checked before the first reset
    end else if (!model_started) begin
      model_started = 1;
      if (!same(observed, '{0, 0}) && !same(observed, normalize_add('{0, 0}, 0, model_inc))) begin
        $error("first word after reset at %s", show(observed));
        errors++;
      end
      model = observed;
      tl_next_prev = tl_next;
    end else begin
      if (tl != tl_next_prev) begin
        $error("tl %0d.%09d differs from the tl_next of the word before", tl.sec, tl.ns);
        errors++;
      end
      expected = normalize_add(model, 0, model_inc);
      if (step.valid) begin
        step_pulses_seen++;
      end
      case (pending)
        PENDING_NONE: begin
          if (!same(observed, expected)) begin
            $error("time %s, model %s", show(observed), show(expected));
            errors++;
          end
          if (step.valid) begin
            $error("step pulse with no set or step pending");
            errors++;
          end
        end
        PENDING_SET, PENDING_STEP: begin
          model_time_t stepped;
          if (pending == PENDING_SET) begin
            stepped = pending_time;
          end else if (pending_negative) begin
            stepped = normalize_sub(expected, pending_offset_sec, pending_offset_ns << 32);
          end else begin
            stepped = normalize_add(expected, pending_offset_sec, pending_offset_ns << 32);
          end
          if (same(observed, stepped) && !same(stepped, expected)) begin
            if (!step.valid) begin
              $error("set or step took effect without a step pulse");
              errors++;
            end
            epoch_expected = (epoch_expected + 1) % (1 << stg_pkg::EPOCH_W);
            // the time line moves to a new epoch in this word, and its marks are this word's
            // time on the old line (the previous word plus the increment) and on the new one
            tl_epoch_model = (tl_epoch_model + 1) % (1 << TL_EPOCH_W);
            mark_model.old_time = round_up(expected);
            mark_model.new_time = round_up(observed);
            if (step.epoch != stg_pkg::EPOCH_W'(epoch_expected)) begin
              $error("step epoch %0d, expected %0d", step.epoch, epoch_expected);
              errors++;
            end
            event_expected = observed;
            event_count_expected++;
            step_pulses_expected++;
            // the request is seen in cycle request_cycle, and the new time is decided 8 later
            if (cycle - request_cycle > 8) begin
              $error("set or step took effect %0d cycles after its write", cycle - request_cycle);
              errors++;
            end
            if (cycle - request_cycle > most_apply_cycles) begin
              most_apply_cycles = cycle - request_cycle;
            end
            pending = PENDING_NONE;
          end else if (!same(observed, expected)) begin
            $error("time %s is neither the model %s nor the stepped %s", show(observed), show(
                   expected), show(stepped));
            errors++;
          end else if (step.valid) begin
            $error("step pulse before the time changed");
            errors++;
          end
        end
        PENDING_INC: begin
          model_time_t switched;
          switched = normalize_add(model, 0, pending_inc);
          if (same(observed, switched) && !same(switched, expected)) begin
            event_expected = model;
            event_count_expected++;
            // the event word, decided in the cycle before this one, is at most 8 after the write
            if (cycle - 1 - request_cycle > 8) begin
              $error("increment change took effect %0d cycles after its write",
                     cycle - 1 - request_cycle);
              errors++;
            end
            model_inc = pending_inc;
            pending   = PENDING_NONE;
          end else if (!same(observed, expected)) begin
            $error("time %s after an increment change, model %s or %s", show(observed), show(
                   expected), show(switched));
            errors++;
          end
        end
        default: begin
        end
      endcase
      if (observed.sec != model.sec && pending == PENDING_NONE && observed.sec == model.sec + 1) begin
        rollovers++;
      end
      if (pending != PENDING_NONE) begin
        pending_age++;
        if (pending_age > APPLY_LIMIT) begin
          $error("update not applied within %0d words", APPLY_LIMIT);
          errors++;
          pending = PENDING_NONE;
        end
      end
      model = observed;
      tl_next_prev = tl_next;
    end

    // time-line epoch of the word whose time tl shows
    if (rst_n && reset_seen) begin
      if (tl_epoch != TL_EPOCH_W'(tl_epoch_model)) begin
        $error("tl epoch %0d, expected %0d", tl_epoch, tl_epoch_model);
        errors++;
      end
      if (tl_epoch_seen && tl_epoch != tl_epoch_prev) begin
        tl_epoch_changes++;
      end
      tl_epoch_prev = tl_epoch;
      tl_epoch_seen = 1;
    end

    // pin time and pps out
    if (rst_n && reset_seen) begin
      history.push_front(observed);
      epoch_history.push_front(tl_epoch_model);
      mark_history.push_front(mark_model);
      if (history.size() > LAUNCH_LATENCY) begin
        model_time_t pin_model;
        pin_model = history[LAUNCH_LATENCY];
        if (!same_word(pin.word_time, pin_model)) begin
          $error("pin time %0d.%09d, expected %s", pin.word_time.sec, pin.word_time.ns, show(
                 pin_model));
          errors++;
        end
        if (pin.epoch != TL_EPOCH_W'(epoch_history[LAUNCH_LATENCY])) begin
          $error("pin epoch %0d, expected %0d", pin.epoch, epoch_history[LAUNCH_LATENCY]);
          errors++;
        end
        if (step_mark != mark_history[LAUNCH_LATENCY]) begin
          $error("step mark old %0d.%09d new %0d.%09d, expected old %0d.%09d new %0d.%09d",
                 step_mark.old_time.sec, step_mark.old_time.ns, step_mark.new_time.sec,
                 step_mark.new_time.ns, mark_history[LAUNCH_LATENCY].old_time.sec,
                 mark_history[LAUNCH_LATENCY].old_time.ns,
                 mark_history[LAUNCH_LATENCY].new_time.sec,
                 mark_history[LAUNCH_LATENCY].new_time.ns);
          errors++;
        end
        history = history[0:LAUNCH_LATENCY];
        epoch_history = epoch_history[0:LAUNCH_LATENCY];
        mark_history = mark_history[0:LAUNCH_LATENCY];
      end
      if (pps_enable_age > 2 && history.size() > LAUNCH_LATENCY) begin
        if (pps_out != (pps_enable_model && ((history[LAUNCH_LATENCY].sub >> 32) < 100_000_000))) begin
          $error("pps_out %0d at pin time %0d.%09d", pps_out, pin.word_time.sec,
                 pin.word_time.ns);
          errors++;
        end
      end
      pps_enable_age++;
    end
  end

  // drivers act just after the observer
  task automatic next_cycle();
    @(negedge clk);
    #1;
  endtask

  // register bus
  task automatic access (input bit write, input int unsigned offset, input logic [31:0] wdata,
                         output bit error, output logic [31:0] rdata);
    int wait_cycles;
    next_cycle();
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = WIN_PTC_BASE + 22'(offset);
    reg_req.wdata = wdata;
    request_cycle = cycle;
    next_cycle();
    reg_req = '0;
    wait_cycles = 0;
    while (!reg_rsp.valid) begin
      next_cycle();
      wait_cycles++;
      if (wait_cycles > 8) begin
        $error("no response to offset %03h", offset);
        errors++;
        break;
      end
    end
    error = reg_rsp.error;
    rdata = reg_rsp.rdata;
  endtask

  task automatic write_ok(input int unsigned offset, input logic [31:0] wdata);
    bit error;
    logic [31:0] rdata;
    access (1, offset, wdata, error, rdata);
    if (error) begin
      $error("write of %08h to %03h refused", wdata, offset);
      errors++;
    end
  endtask

  task automatic write_refused(input int unsigned offset, input logic [31:0] wdata);
    bit error;
    logic [31:0] rdata;
    access (1, offset, wdata, error, rdata);
    if (!error) begin
      $error("write of %08h to %03h accepted, expected an error", wdata, offset);
      errors++;
    end
  endtask

  task automatic read_expect(input int unsigned offset, input logic [31:0] expected);
    bit error;
    logic [31:0] rdata;
    access (0, offset, 0, error, rdata);
    if (error || rdata !== expected) begin
      $error("read %03h: %08h error %0d, expected %08h", offset, rdata, error, expected);
      errors++;
    end
  endtask

  task automatic wait_applied();
    int guard = 0;
    while (pending != PENDING_NONE && guard < 64) begin
      next_cycle();
      guard++;
    end
    repeat (2) next_cycle();
  endtask

  task automatic check_event();
    read_expect(P_EVENT_SEC_HI, 32'(event_expected.sec[47:32]));
    read_expect(P_EVENT_SEC_LO, event_expected.sec[31:0]);
    read_expect(P_EVENT_NS, 32'(event_expected.sub >> 32));
    read_expect(P_EVENT_COUNT, event_count_expected);
  endtask

  task automatic set_time(input longint unsigned sec, input longint unsigned ns);
    write_ok(P_SET_SEC_HI, 32'(sec >> 32));
    write_ok(P_SET_SEC_LO, sec[31:0]);
    write_ok(P_SET_NS, 32'(ns));
    next_cycle();
    pending_time = '{sec, ns << 32};
    pending_age = 0;
    pending = PENDING_SET;
    write_ok(P_CTRL, (1 << P_CTRL_SET) | (32'(pps_enable_model) << P_CTRL_PPS_EN));
    wait_applied();
    check_event();
    read_expect(P_STATUS, 32'(tl_epoch_model) << 4);
  endtask

  task automatic step_time(input longint unsigned sec, input longint unsigned ns,
                           input bit negative);
    write_ok(P_STEP_SEC_HI, 32'(sec >> 32));
    write_ok(P_STEP_SEC_LO, sec[31:0]);
    write_ok(P_STEP_NS, 32'(ns));
    next_cycle();
    pending_offset_sec = sec;
    pending_offset_ns = ns;
    pending_negative = negative;
    pending_age = 0;
    pending = PENDING_STEP;
    write_ok(P_CTRL,
             (1 << P_CTRL_STEP) | (32'(negative) << P_CTRL_STEP_NEG)
             | (32'(pps_enable_model) << P_CTRL_PPS_EN));
    wait_applied();
    check_event();
    read_expect(P_STATUS, 32'(tl_epoch_model) << 4);
  endtask

  task automatic adjust(input int ppb);
    longint unsigned expected;
    bit unchanged;
    expected = ppb_increment(ppb);
    unchanged = (expected == model_inc);
    pending_inc = expected;
    pending_age = 0;
    pending = unchanged ? PENDING_NONE : PENDING_INC;
    write_ok(P_ADJ_PPB, ppb);
    wait_applied();
    read_expect(P_INC_NS, 32'(expected >> 32));
    read_expect(P_INC_FRAC, expected[31:0]);
    read_expect(P_ADJ_PPB, ppb);
    if (unchanged) begin
      // the change cannot be seen in the time, so only its count is checked
      repeat (APPLY_LIMIT) next_cycle();
      event_count_expected++;
      read_expect(P_EVENT_COUNT, event_count_expected);
    end else begin
      check_event();
    end
  endtask

  task automatic set_pps_enable(input bit enable);
    write_ok(P_CTRL, 32'(enable) << P_CTRL_PPS_EN);
    pps_enable_model = enable;
    pps_enable_age   = 0;
  endtask

  // latch: the pin time of the word in which the request is taken
  task automatic check_latch();
    model_time_t pin;
    bit error;
    logic [31:0] rdata;
    next_cycle();
    reg_req.valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr = WIN_PTC_BASE + 22'(P_CTRL);
    reg_req.wdata = (1 << P_CTRL_LATCH) | (32'(pps_enable_model) << P_CTRL_PPS_EN);
    pin = history[LAUNCH_LATENCY];
    next_cycle();
    reg_req = '0;
    next_cycle();
    read_expect(P_TIME_SEC_HI, 32'(pin.sec[47:32]));
    read_expect(P_TIME_SEC_LO, pin.sec[31:0]);
    read_expect(P_TIME_NS, 32'(pin.sub >> 32));
    read_expect(P_TIME_FRAC, pin.sub[31:0]);
  endtask

  // pps in rises during a word; the capture is that word's pin time
  task automatic check_pps_capture(input int count);
    model_time_t pin;
    repeat ($urandom_range(3, 40)) next_cycle();
    pps_in = 1'b1;
    pin = history[LAUNCH_LATENCY];
    repeat (6) next_cycle();
    read_expect(P_PPS_SEC_HI, 32'(pin.sec[47:32]));
    read_expect(P_PPS_SEC_LO, pin.sec[31:0]);
    read_expect(P_PPS_NS, 32'(pin.sub >> 32));
    read_expect(P_PPS_COUNT, count);
    repeat ($urandom_range(2, 10)) next_cycle();
    pps_in = 1'b0;
    repeat (4) next_cycle();
  endtask

  task automatic run_words(input int words);
    repeat (words) next_cycle();
  endtask

  initial begin
    bit error;
    logic [31:0] rdata;
    int seed_value;
    reg_req = '0;
    pps_in  = 1'b0;
    // the reset falls after time zero so a random start state still sees the edge
    rst_n   = 1'b1;
    #1;
    rst_n = 1'b0;
    pending = PENDING_NONE;
    model_inc = (64'(INC_NS_NOMINAL) << 32) | 64'(INC_FRAC_NOMINAL);
    event_count_expected = 0;
    epoch_expected = 0;
    pps_enable_model = 0;
    pps_enable_age = 0;
    rollovers = 0;
    if (!$value$plusargs("seed=%d", seed_value)) begin
      seed_value = 1;
    end
    repeat (5) next_cycle();
    rst_n = 1'b1;
    run_words(20);

    // identity and reset values
    read_expect(P_LAUNCH_LATENCY, LAUNCH_LATENCY);
    read_expect(P_INC_NS, 32'(INC_NS_NOMINAL));
    read_expect(P_INC_FRAC, INC_FRAC_NOMINAL);
    read_expect(P_STATUS, 0);
    read_expect(P_EVENT_COUNT, 0);

    // refused writes
    write_refused(P_SET_NS, 1_000_000_000);
    write_refused(P_STEP_NS, 32'hFFFF_FFFF);
    write_refused(P_ADJ_PPB, ADJ_PPB_MAX + 1);
    write_refused(P_ADJ_PPB, -ADJ_PPB_MAX - 1);
    write_refused(P_CTRL, (1 << P_CTRL_SET) | (1 << P_CTRL_STEP));
    write_refused(P_LAUNCH_LATENCY, 5);
    write_refused(P_EVENT_NS, 0);
    write_refused('h0FC, 0);
    write_refused(P_INC_NS, 0);
    access (0, 'h0F8, 0, error, rdata);
    if (!error) begin
      $error("read of an unmapped offset answered without error");
      errors++;
    end

    // second rollover from a set just before a boundary
    set_time(48'h0000_1234_5678, 999_999_000);
    run_words(600);
    step_time(0, 999_999_200, 0);
    run_words(400);
    check_latch();

    // negative step back across a second boundary and a multi-second step
    step_time(0, 800, 1);
    run_words(100);
    step_time(3, 999_999_999, 1);
    run_words(100);
    step_time(48'h0000_0100_0000, 400_000_000, 0);
    run_words(50);

    // a command while the last one is still applying
    write_ok(P_STEP_SEC_HI, 0);
    write_ok(P_STEP_SEC_LO, 0);
    write_ok(P_STEP_NS, 10);
    pending_offset_sec = 0;
    pending_offset_ns = 10;
    pending_negative = 0;
    pending_age = 0;
    pending = PENDING_STEP;
    write_ok(P_CTRL, 1 << P_CTRL_STEP);
    write_refused(P_CTRL, 1 << P_CTRL_SET);
    wait_applied();
    check_event();

    // frequency adjustment at the limits and in between
    adjust(ADJ_PPB_MAX);
    run_words(300);
    adjust(-ADJ_PPB_MAX);
    run_words(300);
    adjust(12_345);
    set_time(7, 999_999_500);
    run_words(400);
    adjust(-1);
    run_words(200);
    adjust(0);
    run_words(100);

    // direct increment writes, inside the adjustment range only
    write_refused(P_INC_NS, 3);
    write_refused(P_INC_FRAC, 32'h9000_0000);
    write_refused(P_INC_FRAC, 32'h8F08_461E);
    write_refused(P_INC_FRAC, 32'h8FB0_0BCD);
    pending_inc = (64'd2 << 32) | 64'h8F08_461F;
    pending_age = 0;
    pending = PENDING_INC;
    write_ok(P_INC_FRAC, 32'h8F08_461F);
    wait_applied();
    check_event();
    run_words(300);
    pending_inc = (64'd2 << 32) | 64'h8FB0_0BCC;
    pending_age = 0;
    pending = PENDING_INC;
    write_ok(P_INC_FRAC, 32'h8FB0_0BCC);
    wait_applied();
    check_event();
    write_ok(P_INC_NS, 2);
    repeat (APPLY_LIMIT) next_cycle();
    event_count_expected++;
    read_expect(P_EVENT_COUNT, event_count_expected);
    read_expect(P_INC_NS, 2);
    read_expect(P_INC_FRAC, 32'h8FB0_0BCC);

    // only bits [7:0] of the ns half are checked and taken
    write_refused(P_INC_NS, 32'hFFFF_FF03);
    write_refused(P_INC_NS, 32'h0000_0100);
    read_expect(P_EVENT_COUNT, event_count_expected);
    write_ok(P_INC_NS, 32'hFFFF_FF02);
    repeat (APPLY_LIMIT) next_cycle();
    event_count_expected++;
    read_expect(P_EVENT_COUNT, event_count_expected);
    read_expect(P_INC_NS, 2);
    read_expect(P_INC_FRAC, 32'h8FB0_0BCC);
    adjust(0);
    adjust(0);

    // random steps and sets
    for (int i = 0; i < 20; i++) begin
      case ($urandom_range(
        0, 2
      ))
        0: step_time($urandom_range(0, 3), $urandom_range(0, 999_999_999), $urandom_range(0, 1));
        1: set_time({$urandom_range(0, 65535), $urandom}, $urandom_range(999_990_000, 999_999_999));
        default: adjust($urandom_range(0, 2 * ADJ_PPB_MAX) - ADJ_PPB_MAX);
      endcase
      run_words($urandom_range(10, 3000));
    end
    adjust(0);

    // pps out edges: rising at a second boundary, falling at 100 ms
    set_pps_enable(1);
    set_time(20, 999_999_900);
    run_words(100);
    if (!pps_out) begin
      $error("pps_out low after the second boundary");
      errors++;
    end
    set_time(21, 99_999_900);
    run_words(100);
    if (pps_out) begin
      $error("pps_out high after 100 ms");
      errors++;
    end
    set_pps_enable(0);
    run_words(20);

    // pps capture
    for (int i = 1; i <= 5; i++) begin
      check_pps_capture(i);
    end

    read_expect(P_STATUS, (32'(epoch_expected) & 32'hF) << 4);
    read_expect(P_STATUS, 32'(tl_epoch_model) << 4);
    if (tl_epoch_changes != step_pulses_expected) begin
      $error("tl epoch changed %0d times for %0d sets and steps", tl_epoch_changes,
             step_pulses_expected);
      errors++;
    end
    if (step_pulses_expected < (1 << TL_EPOCH_W) + 1) begin
      $error("only %0d sets and steps, the epoch did not wrap", step_pulses_expected);
      errors++;
    end
    if (step_pulses_seen != step_pulses_expected) begin
      $error("%0d step pulses, expected %0d", step_pulses_seen, step_pulses_expected);
      errors++;
    end
    if (rollovers < 2) begin
      $error("only %0d second rollovers seen", rollovers);
      errors++;
    end
    run_words(10);
    $display("ptc: sets and steps took effect %0d cycles after their write at most",
             most_apply_cycles);
    $display("ptc: %0d steps and sets, %0d second rollovers, %0d increment events",
             step_pulses_expected, rollovers, event_count_expected - step_pulses_expected);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
