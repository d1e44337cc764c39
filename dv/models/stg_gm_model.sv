// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module stg_gm_model (
  input  logic   clk,
  input  longint word,
  input  logic   pps_out,
  output logic   pps_in
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_dv_pkg::*;

  stg_timeline timeline = new();
  stg_timeline subscriber[$];
  fixed_t      increment = increment_for_ppb(0);
  logic [3:0]  epoch = '0;
  int          errors;

  logic        pps_last;
  longint      pps_word[$];
  longint      pps_fall_word[$];

  initial pps_in = 0;

  task automatic fail(string text);
    errors++;
    $error("grandmaster: %s", text);
  endtask

  always @(posedge clk) begin
    pps_last <= pps_out;
    if (pps_out === 1'b1 && pps_last === 1'b0) pps_word.push_back(word);
    if (pps_out === 1'b0 && pps_last === 1'b1) pps_fall_word.push_back(word);
  end

  function automatic void publish(longint at_word, fixed_t at_time, fixed_t inc);
    timeline.add(at_word, at_time, inc, epoch);
    foreach (subscriber[i]) subscriber[i].add(at_word, at_time, inc, epoch);
  endfunction

  // every set and step starts a new epoch of the time line, and a core reset returns it to zero
  function automatic void core_reset();
    epoch = '0;
  endfunction

  function automatic void publish_new_epoch(longint at_word, fixed_t at_time, fixed_t inc);
    epoch++;
    publish(at_word, at_time, inc);
  endfunction

  function automatic void forget();
    timeline.clear();
    foreach (subscriber[i]) subscriber[i].clear();
    pps_word.delete();
    increment = increment_for_ppb(0);
  endfunction

  task automatic write_time(int unsigned base, stg_time_t t);
    host.write_ok(22'(WIN_PTC_BASE + base), 32'(t.sec[47:32]));
    host.write_ok(22'(WIN_PTC_BASE + base + 4), t.sec[31:0]);
    host.write_ok(22'(WIN_PTC_BASE + base + 8), t.ns);
  endtask

  task automatic read_time(int unsigned base, output stg_time_t t);
    logic [31:0] data;
    logic [1:0] resp;
    host.read(22'(WIN_PTC_BASE + base), data, resp);
    t.sec[47:32] = data[15:0];
    host.read(22'(WIN_PTC_BASE + base + 4), data, resp);
    t.sec[31:0] = data;
    host.read(22'(WIN_PTC_BASE + base + 8), data, resp);
    t.ns = data;
  endtask

  // the record is read between two equal counts, once the count has moved past the previous one
  task automatic read_event(input logic [31:0] previous, output logic [31:0] count, output stg_time_t t);
    logic [1:0] resp;
    logic [31:0] again;
    for (int i = 0; i < 20; i++) begin
      host.read(22'(WIN_PTC_BASE + P_EVENT_COUNT), count, resp);
      if (count != previous) break;
    end
    if (count == previous) fail("event count did not move");
    do begin
      read_time(P_EVENT_SEC_HI, t);
      host.read(22'(WIN_PTC_BASE + P_EVENT_COUNT), again, resp);
      if (again == count) break;
      count = again;
    end while (1);
  endtask

  task automatic event_count(output logic [31:0] count);
    logic [1:0] resp;
    host.read(22'(WIN_PTC_BASE + P_EVENT_COUNT), count, resp);
  endtask

  // load the clock just before a whole second and find the word of the set from pps_out
  task automatic set_clock(stg_time_t start);
    stg_time_t event_time;
    logic [31:0] count;
    logic [31:0] previous;
    fixed_t boundary;
    fixed_t k;
    fixed_t at_pps;
    longint pps_at;
    int waited;

    // pps_out is enabled only once the new time is at the pins, so that no edge of the old time line is taken
    forget();
    event_count(previous);
    write_time(P_SET_SEC_HI, start);
    host.write_ok(22'(WIN_PTC_BASE + P_CTRL), 32'(1 << P_CTRL_SET));
    read_event(previous, count, event_time);
    host.write_ok(22'(WIN_PTC_BASE + P_CTRL), 32'(1 << P_CTRL_PPS_EN));
    pps_word.delete();
    if (to_fixed(event_time) != to_fixed(start)) fail($sformatf("event latch %0d.%09d after a set to %0d.%09d",
                                            event_time.sec, event_time.ns, start.sec, start.ns));

    boundary = ((to_fixed(start) + NS_SEC - 1) / NS_SEC) * NS_SEC;
    waited = 0;
    while (pps_word.size() == 0 && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
    end
    if (pps_word.size() == 0) begin
      fail("no pps_out edge after the set");
      return;
    end
    // pps_out rises in the first word that starts at or after the second
    pps_at = pps_word[0];
    k = (boundary - to_fixed(start) + increment - 1) / increment;
    at_pps = to_fixed(start) + k * increment;
    publish_new_epoch(pps_at, at_pps, increment);
    $display("grandmaster: clock set to %s, pps_out at word %0d with time %s", time_str(to_fixed(start)),
             pps_at, time_str(at_pps));
  endtask

  // anchor without a design, for the testbench's own loopback
  function automatic void anchor(longint at_word, fixed_t at_time);
    forget();
    publish(at_word, at_time, increment);
  endfunction

  // word whose time, rounded down, is the latched event time
  task automatic event_word(fixed_t latched, output longint w, output bit found);
    longint guess;
    guess = timeline.word_of(latched);
    found = 1;
    for (w = guess - 2; w <= guess + 2; w++) if ((timeline.time_of(w) >> 32) == (latched >> 32)) return;
    fail($sformatf("event latch %s is no word of the time line", time_str(latched)));
    found = 0;
  endtask

  // slew: new increment from the event word the clock reports
  task automatic adjust(int ppb);
    stg_time_t event_time;
    logic [31:0] count;
    logic [31:0] previous;
    longint w;
    bit found;
    fixed_t inc;
    event_count(previous);
    host.write_ok(22'(WIN_PTC_BASE + P_ADJ_PPB), 32'(ppb));
    read_event(previous, count, event_time);
    inc = increment_for_ppb(ppb);
    event_word(to_fixed(event_time), w, found);
    if (!found) return;
    increment = inc;
    publish(w, timeline.time_of(w), inc);
  endtask

  // step by a signed offset below one second
  task automatic step(longint offset_ns, output longint event_at);
    logic [31:0] previous;
    event_count(previous);
    step_magnitude(offset_ns);
    step_command(offset_ns < 0);
    locate_step(previous, offset_ns, event_at);
  endtask

  task automatic step_magnitude(longint offset_ns);
    stg_time_t magnitude;
    magnitude.sec = 0;
    magnitude.ns = 32'(offset_ns < 0 ? -offset_ns : offset_ns);
    write_time(P_STEP_SEC_HI, magnitude);
  endtask

  task automatic step_command(bit negative);
    host.write_ok(22'(WIN_PTC_BASE + P_CTRL), 32'(1 << P_CTRL_STEP | negative << P_CTRL_STEP_NEG | 1 << P_CTRL_PPS_EN));
  endtask

  // the latched event time names the one word whose time is the step's sum
  task automatic locate_step(logic [31:0] previous, longint offset_ns, output longint event_at);
    stg_time_t event_time;
    logic [31:0] count;
    fixed_t delta;
    longint w;
    event_at = -1;
    read_event(previous, count, event_time);
    delta = ns_fixed(offset_ns < 0 ? -offset_ns : offset_ns);
    for (w = timeline.word_of(to_fixed(event_time) - (offset_ns < 0 ? -delta : delta)) - 1;
         w < word + 8; w++) begin
      fixed_t stepped;
      stepped = (offset_ns < 0) ? timeline.time_of(w) - delta : timeline.time_of(w) + delta;
      if ((stepped >> 32) == (to_fixed(event_time) >> 32)) begin
        publish_new_epoch(w, stepped, increment);
        event_at = w;
        return;
      end
    end
    fail($sformatf("step event at %0d.%09d is no word of the time line", event_time.sec, event_time.ns));
  endtask

  // a step seen only through pps_out, which must change level in its event word
  function automatic void publish_step_at(longint at_word, longint offset_ns);
    fixed_t delta;
    fixed_t stepped;
    delta = ns_fixed(offset_ns < 0 ? -offset_ns : offset_ns);
    stepped = timeline.time_of(at_word - 1) + increment;
    stepped = (offset_ns < 0) ? stepped - delta : stepped + delta;
    publish_new_epoch(at_word, stepped, increment);
  endfunction

  // set under traffic: the set time has pps_out low and the time before it high, so the first low
  // word after the command is the event word
  task automatic set_time(stg_time_t t, output longint event_at);
    stg_time_t event_time;
    logic [31:0] count;
    logic [31:0] previous;
    longint issued;
    event_at = -1;
    event_count(previous);
    write_time(P_SET_SEC_HI, t);
    issued = word;
    pps_fall_word.delete();
    host.write_ok(22'(WIN_PTC_BASE + P_CTRL), 32'(1 << P_CTRL_SET | 1 << P_CTRL_PPS_EN));
    read_event(previous, count, event_time);
    if (to_fixed(event_time) != to_fixed(t)) fail($sformatf("event latch %0d.%09d after a set to %0d.%09d",
                                                           event_time.sec, event_time.ns, t.sec, t.ns));
    if (pps_fall_word.size() == 0 || pps_fall_word[0] < issued) begin
      fail("pps_out did not fall at the set");
      return;
    end
    event_at = pps_fall_word[0];
    publish_new_epoch(event_at, to_fixed(t), increment);
  endtask

  // pulse pps_in in the first pin word at or after a time
  task automatic pulse_pps_in(fixed_t at, output longint edge_word);
    while (timeline.time_of(word) < at) @(posedge clk);
    edge_word = word;
    #1ps pps_in = 1;
    repeat (8) @(posedge clk);
    #1ps pps_in = 0;

    // low for one edge at least, so a pulse that follows at once is still seen
    @(posedge clk);
  endtask

endmodule
