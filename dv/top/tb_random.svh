  // streams of the random mix: on port p the time-triggered streams p*64+i, a long one for the
  // entry that runs past the cycle end, a 64-byte one for dense calendars, two background streams
  // and one that changes class; two more streams move between the ports
  localparam int     MIX_LONG = 7;
  localparam int     MIX_BURST = 8;
  localparam int     MIX_BURST_ENTRIES = 140;
  localparam longint MIX_BURST_CYCLE = 6_000;
  localparam int     MIX_BE = 40;
  localparam int     MIX_CLASS = 50;
  localparam int     MIX_CLASS_SLOT = 2;
  localparam int     MIX_ROAM_FIRST = 250;
  localparam int     MIX_ROAMERS = 2;
  localparam int     MIX_TMPL_NOSIG = 4;
  localparam int     MIX_UDP_SIGNED_LEN_MIN = 66;
  localparam longint MIX_CYCLE_MIN = 5_000;
  localparam longint MIX_CYCLE_MAX = 24_000;

  // action kinds
  localparam int MIX_CAL = 0;
  localparam int MIX_MODIFY = 1;
  localparam int MIX_TEMPLATE = 2;
  localparam int MIX_DELETE = 3;
  localparam int MIX_ENABLE = 4;
  localparam int MIX_MOVE_PORT = 5;
  localparam int MIX_MOVE_CLASS = 6;
  localparam int MIX_BE_CHANGE = 7;
  localparam int MIX_ADJUST = 8;
  localparam int MIX_STEP_FORWARD = 9;
  localparam int MIX_STEP_BACK = 10;
  localparam int MIX_STEP_PAIR = 11;
  localparam int MIX_SET = 12;

  // Around a port move the stream's last frames on the old port and its first on the new one must
  // keep their scheduled order, because the model builds a stream's frames in the order they are
  // checked. These quiet windows keep them apart by more than the commit poll and a short delay.
  localparam longint MIX_QUIET_BEFORE_NS = 2_000;
  localparam longint MIX_QUIET_AFTER_NS = 4_000;

  // Time events come this long after the latest stream commit request. Background frames built
  // from the replaced copies can still wait in staging then, behind a dense calendar, and leave
  // after the step.
  localparam longint MIX_BE_DRAIN_NS = 50_000;

  stream_cfg_t mix_stream[int];
  mod_cfg_t    mix_udp_mods[$];
  mod_cfg_t    mix_l2_mods[$];
  bit          mix_op_change;
  int          mix_tt_count[PORTS];
  int          mix_roam_port[MIX_ROAMERS];
  bit          mix_class_be[PORTS];
  bit          mix_slot_on[PORTS][3];
  longint      mix_cycle_max;
  longint      mix_drop_allowance[PORTS];
  int          mix_strm_commits;
  bit          mix_strm_stuck;
  fixed_t      mix_drained_at;
  int          mix_cal_commits;
  int          mix_refusals;
  int          mix_adjusts;
  int          mix_time_events;

  function automatic string mix_stream_text(stream_cfg_t s);
    return $sformatf("stream %0d port %0d %s tmpl %0d len %0d %0d-%0d pay %0d inj %0d/%0d/%0d%s", s.stream, s.port,
                     s.be ? "be" : "tt", s.tmpl, s.len_mode, s.len_min, s.len_max, s.pay_mode, s.inj, s.inj_n,
                     s.inj_count, s.disabled ? " disabled" : "");
  endfunction

  // Modifiers stay off the ipv4 version, length, ttl and checksum bytes and off the udp ports,
  // because the capture check decodes every frame and a drawn port could name a protocol whose
  // decoder finds the payload malformed.
  function automatic void mix_mods(bit udp, ref mod_cfg_t mods[$]);
    int udp_offset[5] = '{2, 8, 18, 26, 30};
    int udp_width[5] = '{4, 4, 2, 4, 4};
    int l2_offset[6] = '{2, 8, 34, 40, 44, 50};
    int l2_width[6] = '{4, 4, 4, 2, 4, 1};
    logic [2:0] ops[$];
    bit used[int];

    // A rewrite keeps the operation of every slot unless +mix_op_change is given, because the
    // specification does not say which state a slot continues from when its operation changes.
    if (mods.size() == 0 || mix_op_change) begin
      int count;
      count = $urandom_range(1, 4);
      ops.delete();
      for (int k = 0; k < count; k++) ops.push_back(3'($urandom_range(MOD_INC, MOD_LIST)));
    end else begin
      foreach (mods[k]) ops.push_back(mods[k].op);
    end
    mods.delete();
    foreach (ops[k]) begin
      mod_cfg_t m;
      int place;
      logic [31:0] top;
      do place = udp ? $urandom_range(4) : $urandom_range(5); while (used.exists(place));
      used[place] = 1;
      m.offset = udp ? udp_offset[place] : l2_offset[place];
      m.width = $urandom_range(1, udp ? udp_width[place] : l2_width[place]);
      top = (m.width == 4) ? 32'hFFFF_FFFF : (32'h1 << (8 * m.width)) - 1;
      m.op = ops[k];
      m.step = $urandom_range(1, 300);
      m.min = $urandom_range(0, 200) & top;
      m.max = (m.min + $urandom_range(0, 5_000)) & top;
      m.list_last = $urandom_range(15);
      mods.push_back(m);
      $display("random_mix:     modifier %0d op %0d offset %0d width %0d step %0d min %0d max %0d last %0d", k, m.op,
               m.offset, m.width, m.step, m.min, m.max, m.list_last);
    end
  endfunction

  // Without a signature the udp payload would begin with payload bytes, in which the capture check's
  // heuristic decoders find rtcp or tapa messages, so this header runs eight fixed bytes further.
  function automatic void mix_template_plain(const ref mod_cfg_t mods[$]);
    byte unsigned header[$];
    byte unsigned rest[$];
    ethernet_header(header, MIX_TMPL_NOSIG, 16'h0800);
    rest = '{8'h45, 8'h00, 8'h00, 8'h00, 8'h12, 8'h34, 8'h40, 8'h00, 8'h40, 8'h11, 8'h00, 8'h00,
             8'd10, 8'd0, 8'd0, 8'(MIX_TMPL_NOSIG), 8'd10, 8'd1, 8'd0, 8'd2,
             8'h13, 8'h88, 8'h13, 8'h89, 8'h00, 8'h00, 8'h00, 8'h00,
             8'h00, 8'h05, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    foreach (rest[i]) header.push_back(rest[i]);
    write_template(MIX_TMPL_NOSIG, header, 14, 34, 42, 4'(1 << L_FLAG_IPV4 | 1 << L_FLAG_UDP_LEN | 1 << L_FLAG_UDP_CSUM),
                   mods);
  endfunction

  function automatic void mix_templates(int which);
    if (which != 3) begin
      mix_mods(1, mix_udp_mods);
      template_udp(2, mix_udp_mods);
      $display("random_mix:   template 2 udp with %0d modifiers", mix_udp_mods.size());
    end
    if (which != 2) begin
      mix_mods(0, mix_l2_mods);
      template_l2(3, mix_l2_mods);
      $display("random_mix:   template 3 l2 with %0d modifiers", mix_l2_mods.size());
    end
  endfunction

  // runts cut an ipv4 header short, which the capture check would report, so they stay on layer 2
  function automatic void mix_injection(ref stream_cfg_t s);
    stg_inj_e kinds[4] = '{INJ_BAD_FCS, INJ_SKIP_SEQ, INJ_RUNT, INJ_OVERSIZE};
    s.inj = kinds[$urandom_range(3)];
    s.inj_n = (s.inj == INJ_OVERSIZE) ? $urandom_range(4, 8) : $urandom_range(2, 6);
    s.inj_count = $urandom_range(1) ? 0 : $urandom_range(1, 6);
  endfunction

  function automatic void mix_fit_template(ref stream_cfg_t s);
    if (s.inj == INJ_RUNT && s.tmpl != 0 && s.tmpl != 3) s.tmpl = $urandom_range(1) ? 0 : 3;
  endfunction

  // Background streams and streams that may become background need a signature. A signature cut by
  // the end of the frame leaves its udp checksum invalid, which the capture check rejects, so frames
  // of the signed udp templates are long enough to carry it whole.
  function automatic stream_cfg_t mix_draw_stream(int stream, int port, bit be, bit signed_only);
    stg_pay_mode_e pay[6] = '{PAY_PRBS7, PAY_PRBS15, PAY_PRBS23, PAY_PRBS31, PAY_INCR, PAY_FIXED};
    stream_cfg_t s;
    s = stream_default(stream, port, (be || signed_only) ? $urandom_range(3) : $urandom_range(MIX_TMPL_NOSIG), 64);
    s.be = be;
    s.len_mode = stg_len_mode_e'($urandom_range(2));
    s.len_min = ($urandom_range(3) == 0) ? $urandom_range(400, 1200) : $urandom_range(64, 300);
    if ((s.tmpl == 1 || s.tmpl == 2) && s.len_min < MIX_UDP_SIGNED_LEN_MIN) s.len_min = MIX_UDP_SIGNED_LEN_MIN;
    s.len_max = s.len_min + $urandom_range(0, 1518 - s.len_min);
    s.pay_mode = pay[$urandom_range(5)];
    s.pay_word = $urandom();
    return s;
  endfunction

  function automatic void mix_write(stream_cfg_t s);
    mix_stream[s.stream] = s;
    write_stream_desc(s);
  endfunction

  // sorted offsets, every stream of the pool at least once when asked, and a long frame near the
  // end of the cycle that runs into the next one
  function automatic void mix_calendar(int port, fixed_t base, longint cycle_ns, bit every_stream, bit overrun);
    longint offset[$];
    int stream[$];
    int pool[$];
    int count;
    int limit;
    for (int i = 0; i < mix_tt_count[port]; i++) pool.push_back(port * 64 + i);
    pool.push_back(port * 64 + MIX_CLASS);
    for (int r = 0; r < MIX_ROAMERS; r++) if (every_stream || $urandom_range(1)) pool.push_back(MIX_ROAM_FIRST + r);
    for (int i = pool.size() - 1; i > 0; i--) begin
      int j;
      int keep;
      j = $urandom_range(i);
      keep = pool[i];
      pool[i] = pool[j];
      pool[j] = keep;
    end
    limit = int'(cycle_ns / 1_600);
    if (limit > 12) limit = 12;
    count = $urandom_range(2, limit);
    if (every_stream && count < pool.size()) count = pool.size();
    spread_offsets(count, cycle_ns - (overrun ? 500 : 0), $urandom_range(600), offset);
    for (int j = 0; j < count; j++) stream.push_back((every_stream && j < pool.size()) ? pool[j] : pool[$urandom_range(pool.size() - 1)]);
    if (overrun) begin
      offset.push_back(cycle_ns - $urandom_range(100, 400));
      stream.push_back(port * 64 + MIX_LONG);
    end
    if (cycle_ns > mix_cycle_max) mix_cycle_max = cycle_ns;
    write_calendar(port, base, cycle_ns, offset, stream);
    $display("random_mix:   port %0d calendar base %s cycle %0d entries %0d overrun %0d first %0d last %0d", port,
             time_str(base), cycle_ns, offset.size(), overrun, offset[0], offset[$]);
  endfunction

  // dropped entries the hardware may have passed and the model not yet walked when a time event
  // comes; the event lies within the lookahead and the step preparation of now
  function automatic void mix_note_drops();
    fixed_t limit;
    limit = now() + ns_fixed(CFG.lookahead_ns + 60_000);
    for (int p = 0; p < PORTS; p++) begin
      stg_cal_engine probe;
      stg_desc d;
      int version;
      int stream;
      fixed_t sched;
      probe = model.engine[p].copy();
      while (probe.next(stream, sched) && sched < limit) begin
        if (!model.desc_at(stream, sched, d, version) || !model.tt_passes(d, p, sched)) mix_drop_allowance[p]++;
      end
    end
  endfunction

  // no frame of the stream on its old port just before the change, and none on its new port just after
  function automatic bit mix_quiet(int stream, int from, int to, fixed_t change);
    int ports[2];
    ports[0] = from;
    ports[1] = to;
    for (int k = 0; k < 2; k++) begin
      stg_cal_engine probe;
      int named;
      fixed_t sched;
      fixed_t low;
      fixed_t high;
      low = (k == 0) ? change - ns_fixed(MIX_QUIET_BEFORE_NS) : change;
      high = (k == 0) ? change : change + ns_fixed(MIX_QUIET_AFTER_NS);
      probe = model.engine[ports[k]].copy();
      while (probe.next(named, sched) && sched < high) if (named == stream && sched >= low) return 0;
    end
    return 1;
  endfunction

  // the first two commits of each kind are refused once as too close and once as past, later ones
  // at random
  function automatic int mix_refusal_mode(int done);
    if (done < 2) return done + 1;
    return ($urandom_range(3) == 0) ? $urandom_range(1, 2) : 0;
  endfunction

  function automatic longint mix_refused_delta(int mode);
    return (mode == 1) ? longint'($urandom_range(3_500)) : -longint'($urandom_range(1, 50_000));
  endfunction

  // A stream commit that never completes would make every later descriptor write fail, so the
  // stream actions stop there and the rest of the mix goes on.
  task automatic mix_strm_blocked(int index, output bit blocked);
    logic [31:0] data;
    logic [1:0] resp;
    if (!mix_strm_stuck) begin
      host.read(22'(WIN_GLOBAL_BASE + G_STRM_STATUS), data, resp);
      mix_strm_stuck = data[8];
    end
    blocked = mix_strm_stuck;
    if (blocked) $display("random_mix: action %0d skipped, a stream commit is still pending", index);
  endtask

  // stream commit at a drawn distance or at a chosen time, after a refusal that was drawn
  task automatic mix_commit_streams(int index, string text, fixed_t target = '0);
    int mode;
    longint refused_ns;
    longint delta_ns;
    logic [1:0] state;
    logic [2:0] reason;
    mode = mix_refusal_mode(mix_strm_commits);
    mix_strm_commits++;
    refused_ns = mix_refused_delta(mode);
    cfg_flush();
    if (mode != 0) begin
      commit_streams(refused_ns, 1);
      read_status(WIN_GLOBAL_BASE + G_STRM_STATUS, state, reason);
      expect_true(state == CS_REFUSED && reason == CR_TIME,
                  $sformatf("random_mix action %0d: stream commit at %0d ns left state %0d reason %0d", index,
                            refused_ns, state, reason));
      mix_refusals++;
    end
    delta_ns = (target == 0) ? longint'($urandom_range(5_000, 25_000)) : longint'((target - word_time(now())) >> 32);
    $display("random_mix: action %0d %s, refused at %s, change at +%0d ns", index, text,
             mode == 0 ? "none" : $sformatf("%0d ns", refused_ns), delta_ns);
    expect_true(delta_ns >= 5_000, $sformatf("random_mix action %0d: change only %0d ns ahead", index, delta_ns));
    commit_streams(delta_ns);
    mix_drained_at = word_time(now()) + ns_fixed(MIX_BE_DRAIN_NS);
    check_received();
  endtask

  task automatic mix_drain();
    if (now() < mix_drained_at) run_until(mix_drained_at);
  endtask

  // a new calendar on one port with its base before or after the change time
  task automatic mix_calendar_commit(int index);
    int port;
    int mode;
    longint cycle_ns;
    longint delta_ns;
    longint refused_ns;
    fixed_t change;
    fixed_t base;
    fixed_t swap;
    fixed_t ignored;
    port = $urandom_range(PORTS - 1);
    wait_calendar_idle(port);
    cycle_ns = MIX_CYCLE_MIN + 250 * $urandom_range(0, (MIX_CYCLE_MAX - MIX_CYCLE_MIN) / 250);
    delta_ns = $urandom_range(6_000, 30_000);
    mode = mix_refusal_mode(mix_cal_commits);
    mix_cal_commits++;
    refused_ns = mix_refused_delta(mode);
    $display("random_mix: action %0d calendar commit port %0d, refused at %s, change at +%0d ns", index, port,
             mode == 0 ? "none" : $sformatf("%0d ns", refused_ns), delta_ns);
    change = word_time(now()) + ns_fixed(delta_ns);
    if ($urandom_range(1)) base = change + ns_fixed($urandom_range(3) * 1_500 + 17);
    else base = change - ns_fixed(cycle_ns * $urandom_range(1, 40) + $urandom_range(999));
    mix_calendar(port, base, cycle_ns, 0, $urandom_range(1));
    cfg_flush();
    if (mode != 0) begin
      commit_calendar(port, refused_ns, 1, CR_TIME, ignored);
      mix_refusals++;
    end
    commit_calendar(port, delta_ns, 0, CR_NONE, swap);
    $display("random_mix:   port %0d swaps at %s", port, time_str(swap));
  endtask

  function automatic int mix_pick_tt(bit want_enabled);
    int candidates[$];
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < mix_tt_count[p]; i++) if (mix_stream[p * 64 + i].disabled != want_enabled) candidates.push_back(p * 64 + i);
    end
    return (candidates.size() == 0) ? -1 : candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // length, payload and template of up to three streams; their injection and enable stay
  task automatic mix_modify(int index);
    bit blocked;
    int count;
    string text;
    mix_strm_blocked(index, blocked);
    if (blocked) return;
    count = $urandom_range(1, 3);
    text = "modify";
    for (int j = 0; j < count; j++) begin
      int port;
      stream_cfg_t old;
      stream_cfg_t s;
      port = $urandom_range(PORTS - 1);
      old = mix_stream[port * 64 + $urandom_range(mix_tt_count[port] - 1)];
      s = mix_draw_stream(old.stream, port, 0, 0);
      s.disabled = old.disabled;
      s.inj = old.inj;
      s.inj_n = old.inj_n;
      s.inj_count = old.inj_count;
      mix_fit_template(s);
      mix_write(s);
      text = {text, " [", mix_stream_text(s), "]"};
    end
    mix_commit_streams(index, text);
  endtask

  // Writes to a retired template copy are refused while jobs made from it wait in a lane, which the
  // guard band of a dense port can hold back for long. The rewrite waits for each copy to take a
  // write of its first word, which the rewrite then writes again.
  task automatic mix_wait_templates(int index, int which, output bit free);
    logic [1:0] resp;
    free = 1;
    for (int t = 2; t <= 3; t++) begin
      int tries;
      if ((which == 2 && t == 3) || (which == 3 && t == 2)) continue;
      tries = 0;
      forever begin
        host.write(22'(WIN_TMPL_BASE + t * TMPL_STRIDE), 32'h0, resp);
        if (resp == 2'b00) break;
        tries++;
        if (tries == 200) begin
          $display("random_mix: action %0d skipped, template %0d still has jobs on its retired copy", index, t);
          free = 0;
          return;
        end
        wait_ns(1000);
      end
      if (tries > 0) $display("random_mix:   template %0d refused writes for about %0d us", t, tries);
    end
  endtask

  task automatic mix_template(int index);
    bit blocked;
    bit free;
    int which;
    mix_strm_blocked(index, blocked);
    if (blocked) return;
    which = $urandom_range(2, 4);
    mix_wait_templates(index, which, free);
    if (!free) return;
    $display("random_mix: action %0d template rewrite %s", index, which == 4 ? "2 and 3" : $sformatf("%0d", which));
    mix_templates(which);
    mix_commit_streams(index, "template commit");
  endtask

  task automatic mix_enable(int index, bit enable);
    bit blocked;
    int stream;
    stream_cfg_t s;
    mix_strm_blocked(index, blocked);
    if (blocked) return;
    stream = mix_pick_tt(!enable);
    if (stream < 0) begin
      $display("random_mix: action %0d %s finds no stream, modify instead", index, enable ? "enable" : "delete");
      mix_modify(index);
      return;
    end
    s = mix_stream[stream];
    s.disabled = !enable;
    mix_write(s);
    mix_commit_streams(index, $sformatf("%s stream %0d of port %0d", enable ? "enable" : "delete", stream, s.port));
  endtask

  // the change time is chosen where the stream is quiet on both ports
  task automatic mix_move_port(int index);
    bit blocked;
    int roamer;
    int from;
    int to;
    int offset;
    stream_cfg_t s;
    fixed_t change;
    bit found;
    mix_strm_blocked(index, blocked);
    if (blocked) return;
    roamer = $urandom_range(MIX_ROAMERS - 1);
    from = mix_roam_port[roamer];
    to = (from + $urandom_range(1, PORTS - 1)) % PORTS;
    s = mix_stream[MIX_ROAM_FIRST + roamer];
    found = 0;
    offset = $urandom_range(0, 15_000);
    for (int k = 0; k < 160 && !found; k++) begin
      change = word_time(now()) + ns_fixed(14_000 + (offset + 250 * k) % 40_000);
      found = mix_quiet(s.stream, from, to, change);
    end
    if (!found) begin
      $display("random_mix: action %0d move of stream %0d finds no quiet change time, modify instead", index, s.stream);
      mix_modify(index);
      return;
    end
    s.port = to;
    mix_write(s);
    mix_roam_port[roamer] = to;
    mix_commit_streams(index, $sformatf("move stream %0d from port %0d to port %0d", s.stream, from, to), change);
  endtask

  // background while a slot serves it; the slot stops well before the stream turns back, so its
  // last background frames are built and checked before the first time-triggered one
  task automatic mix_move_class(int index);
    bit blocked;
    int port;
    stream_cfg_t s;
    mix_strm_blocked(index, blocked);
    if (blocked) return;
    port = $urandom_range(PORTS - 1);
    s = mix_stream[port * 64 + MIX_CLASS];
    if (mix_class_be[port]) begin
      disable_slot(port, MIX_CLASS_SLOT);
      mix_slot_on[port][MIX_CLASS_SLOT] = 0;
      run_until(now() + ns_fixed(10_000));
    end
    s.be = !mix_class_be[port];
    mix_write(s);
    mix_commit_streams(index, $sformatf("class of stream %0d to %s", s.stream, s.be ? "background" : "time-triggered"));
    mix_class_be[port] = s.be;
    if (s.be) mix_slot(port, MIX_CLASS_SLOT, s.stream);
  endtask

  task automatic mix_be_change(int index);
    bit blocked;
    int port;
    int stream;
    stream_cfg_t s;
    mix_strm_blocked(index, blocked);
    if (blocked) return;
    port = $urandom_range(PORTS - 1);
    stream = port * 64 + MIX_BE + (mix_slot_on[port][1] ? $urandom_range(1) : 0);
    s = mix_draw_stream(stream, port, 1, 1);
    if ($urandom_range(3) == 0) begin
      s.inj = INJ_BAD_FCS;
      s.inj_n = $urandom_range(2, 5);
    end
    mix_write(s);
    mix_commit_streams(index, {"background ", mix_stream_text(s)});
  endtask

  // token bucket or random gap with drawn rates
  task automatic mix_slot(int port, int k, int stream);
    if ($urandom_range(1)) begin
      int rate;
      rate = $urandom_range(16, 160);
      $display("random_mix:   port %0d slot %0d stream %0d bucket rate %0d", port, k, stream, rate);
      enable_slot(port, k, stream, 0, rate, rate + 1518 + $urandom_range(4_000), 0, 0, 1518);
    end else begin
      int gap_min;
      int gap_max;
      gap_min = $urandom_range(400);
      gap_max = gap_min + $urandom_range(2_500);
      $display("random_mix:   port %0d slot %0d stream %0d random gap %0d to %0d", port, k, stream, gap_min, gap_max);
      enable_slot(port, k, stream, 1, 0, 0, gap_min, gap_max, 1518);
    end
    mix_slot_on[port][k] = 1;
  endtask

  task automatic mix_adjust(int index);
    int ppb;
    ppb = $urandom_range(1, ADJ_PPB_MAX);
    if (mix_adjusts == 1 || (mix_adjusts > 1 && $urandom_range(1))) ppb = -ppb;
    mix_adjusts++;
    $display("random_mix: action %0d frequency adjustment %0d ppb", index, ppb);
    gm.adjust(ppb);
  endtask

  task automatic mix_step(int index, longint offset_ns);
    mix_drain();
    mix_time_events++;
    mix_note_drops();
    $display("random_mix: action %0d step of %0d ns at %s", index, offset_ns, time_str(now()));
    step_checked($sformatf("random_mix_%0d", index), offset_ns);
  endtask

  // more than the longest cycle committed so far, and short of the last whole second, which
  // pps_out needs for the pair and the set
  task automatic mix_step_back(int index);
    longint offset_ns;
    longint room_ns;
    offset_ns = mix_cycle_max + $urandom_range(1_000, int'(mix_cycle_max));
    room_ns = longint'(from_fixed(now()).ns) - 20_000;
    expect_true(offset_ns < room_ns, $sformatf("random_mix action %0d: a step back of %0d ns would cross the second",
                                              index, offset_ns));
    if (offset_ns >= room_ns) return;
    mix_step(index, -offset_ns);
  endtask

  // A second step issued three writes behind the first lands inside its sequence only when the
  // rewind is long, so one port first takes a dense calendar of 64-byte frames that fills its
  // lookahead. The first step takes the time past 100 ms into the second and the second takes it
  // back, so pps_out falls and rises in the two event words.
  task automatic mix_step_pair(int index);
    longint offset[$];
    int stream[$];
    int port;
    longint ns_now;
    longint jump;
    logic [31:0] previous;
    longint event_first;
    longint event_last;
    logic [21:0] addresses[$];
    logic [31:0] values[$];
    fixed_t swap;
    string name;
    name = $sformatf("random_mix_%0d", index);
    port = $urandom_range(PORTS - 1);
    wait_calendar_idle(port);
    for (int j = 0; j < MIX_BURST_ENTRIES; j++) begin
      offset.push_back(100 + 40 * j);
      stream.push_back(port * 64 + MIX_BURST);
    end
    write_calendar(port, word_time(now()), MIX_BURST_CYCLE, offset, stream);
    commit_calendar(port, $urandom_range(6_000, 10_000), 0, CR_NONE, swap);
    run_until(swap + ns_fixed(MIX_BURST_CYCLE));
    mix_drain();
    ns_now = longint'(from_fixed(now()).ns);
    jump = 100_000_000 - ns_now + $urandom_range(1_000_000, 800_000_000);
    $display("random_mix: action %0d pair of steps +%0d ns and -%0d ns at %s, port %0d dense from %s", index, jump,
             jump, time_str(now()), port, time_str(swap));
    expect_true(ns_now < 90_000_000, $sformatf("%s: pair of steps at %s, pps_out is low", name, time_str(now())));
    if (ns_now >= 90_000_000) return;
    mix_time_events++;
    mix_note_drops();
    step_prepare();
    gm.step_magnitude(jump);
    gm.event_count(previous);
    gm.pps_fall_word.delete();
    gm.pps_word.delete();
    addresses = '{22'(WIN_PTC_BASE + P_CTRL), 22'(WIN_GLOBAL_BASE + G_SCRATCH), 22'(WIN_GLOBAL_BASE + G_SCRATCH),
                  22'(WIN_GLOBAL_BASE + G_SCRATCH), 22'(WIN_PTC_BASE + P_CTRL)};
    values = '{32'(1 << P_CTRL_STEP | 1 << P_CTRL_PPS_EN), 32'd1, 32'd2, 32'd3,
               32'(1 << P_CTRL_STEP | 1 << P_CTRL_STEP_NEG | 1 << P_CTRL_PPS_EN)};
    host.write_stream(addresses, values);
    repeat (8) @(posedge clk_core);
    if (gm.pps_fall_word.size() == 0 || gm.pps_word.size() == 0) begin
      expect_true(0, $sformatf("%s: pps_out did not fall and rise at the two steps", name));
      checking = 1;
      step_irq_armed = 0;
      return;
    end
    event_first = gm.pps_fall_word[0];
    gm.publish_step_at(event_first, jump);
    gm.locate_step(previous, -jump, event_last);
    $display("random_mix:   events at words %0d and %0d, first irq at %0d", event_first, event_last, step_irq_word);
    expect_true(event_last == gm.pps_word[0], $sformatf("%s: second event at word %0d, pps_out rose at %0d", name,
                                                       event_last, gm.pps_word[0]));
    expect_true(event_last > event_first && event_last - event_first < 1_000,
                $sformatf("%s: steps %0d cycles apart", name, event_last - event_first));
    expect_true(step_irq_word < 0 || step_irq_word >= event_last,
                $sformatf("%s: the first sequence had ended at word %0d, before the second event at %0d", name,
                          step_irq_word, event_last));
    step_finish(name, event_first, event_last, 2);
  endtask

  // a set forward to a time past 100 ms into a second, so its event word is where pps_out falls
  task automatic mix_set(int index);
    stg_time_t target;
    stg_time_t current;
    longint event_at;
    string name;
    name = $sformatf("random_mix_%0d", index);
    mix_drain();
    current = from_fixed(now());
    expect_true(current.ns < 90_000_000, $sformatf("%s: set at %s, pps_out is low", name, time_str(now())));
    if (current.ns >= 90_000_000) return;
    target.sec = current.sec + $urandom_range(1);
    target.ns = $urandom_range(100_000_000, 900_000_000);
    mix_time_events++;
    mix_note_drops();
    $display("random_mix: action %0d set to %0d.%09d at %s", index, target.sec, target.ns, time_str(now()));
    step_prepare();
    gm.set_time(target, event_at);
    if (event_at < 0) begin
      expect_true(0, $sformatf("%s: set event not found", name));
      checking = 1;
      step_irq_armed = 0;
      return;
    end
    step_finish(name, event_at, event_at, 1);
  endtask

  // mandatory actions once each, the rest drawn; time events keep an order that leaves pps_out
  // usable: forward first, the set last
  function automatic void mix_plan(ref int actions[$]);
    int mandatory[21] = '{MIX_CAL, MIX_CAL, MIX_CAL, MIX_CAL, MIX_MODIFY, MIX_MODIFY, MIX_TEMPLATE, MIX_DELETE,
                          MIX_DELETE, MIX_ENABLE, MIX_MOVE_PORT, MIX_MOVE_PORT, MIX_MOVE_CLASS, MIX_MOVE_CLASS,
                          MIX_BE_CHANGE, MIX_ADJUST, MIX_ADJUST, MIX_STEP_FORWARD, MIX_STEP_BACK, MIX_STEP_PAIR,
                          MIX_SET};
    int total;
    int slots[$];
    int order[4];
    actions.delete();
    foreach (mandatory[i]) actions.push_back(mandatory[i]);
    total = $urandom_range(30, 38);
    while (actions.size() < total) actions.push_back($urandom_range(MIX_CAL, MIX_ADJUST));
    for (int i = actions.size() - 1; i > 0; i--) begin
      int j;
      int keep;
      j = $urandom_range(i);
      keep = actions[i];
      actions[i] = actions[j];
      actions[j] = keep;
    end
    foreach (actions[i]) if (actions[i] >= MIX_STEP_FORWARD) slots.push_back(i);
    order[0] = MIX_STEP_FORWARD;
    order[1] = $urandom_range(1) ? MIX_STEP_BACK : MIX_STEP_PAIR;
    order[2] = (order[1] == MIX_STEP_BACK) ? MIX_STEP_PAIR : MIX_STEP_BACK;
    order[3] = MIX_SET;
    foreach (slots[i]) actions[slots[i]] = order[i];
  endfunction

  task automatic test_random_mix();
    int actions[$];
    fixed_t swap;
    fixed_t latest;
    fixed_t stop_swap;
    longint flushed_ports;
    longint flushed_streams;
    int seen_skip;
    int be_total;

    sb.strict_on_time = 1;
    mix_op_change = $test$plusargs("mix_op_change");
    mix_cycle_max = 0;
    mix_plan(actions);
    watchdog_words = 600_000 + 60_000 * actions.size();
    $display("random_mix: seed %0d, %0d actions, operation changes %0d, watchdog %0d words", seed, actions.size(),
             mix_op_change, watchdog_words);
    boot();

    // templates 0 to 3 carry a signature, template 4 none
    begin
      mod_cfg_t none[$];
      mod_cfg_t mods[$];
      template_l2(0, none);
      template_udp(1, none);
      mix_udp_mods.delete();
      mix_l2_mods.delete();
      mix_templates(4);
      mix_mods(1, mods);
      mix_template_plain(mods);
    end

    // streams, calendars and slots of every port
    for (int p = 0; p < PORTS; p++) begin
      stream_cfg_t s;
      mix_tt_count[p] = $urandom_range(3, 6);
      for (int i = 0; i < mix_tt_count[p]; i++) begin
        s = mix_draw_stream(p * 64 + i, p, 0, 0);
        if ((p == 0 && i == 1) || $urandom_range(2) == 0) mix_injection(s);
        if (p == 0 && i == 1) s.inj = INJ_SKIP_SEQ;
        mix_fit_template(s);
        mix_write(s);
        $display("random_mix:   %s", mix_stream_text(s));
      end
      // layer 2 only: the capture check decoded long udp frames on port 5001 as malformed rtcp
      s = stream_default(p * 64 + MIX_LONG, p, $urandom_range(1) ? 0 : 3, $urandom_range(1_518, 4_000));
      s.pay_mode = stg_pay_mode_e'($urandom_range(5));
      mix_write(s);
      $display("random_mix:   %s", mix_stream_text(s));
      s = stream_default(p * 64 + MIX_BURST, p, 0, 64);
      s.pay_mode = PAY_PRBS7;
      mix_write(s);
      s = mix_draw_stream(p * 64 + MIX_CLASS, p, 0, 1);
      mix_write(s);
      mix_class_be[p] = 0;
      $display("random_mix:   %s", mix_stream_text(s));
      for (int k = 0; k < 2; k++) begin
        s = mix_draw_stream(p * 64 + MIX_BE + k, p, 1, 1);
        mix_write(s);
        $display("random_mix:   %s", mix_stream_text(s));
      end
      mix_drop_allowance[p] = 0;
      for (int k = 0; k < 3; k++) mix_slot_on[p][k] = 0;
    end
    for (int r = 0; r < MIX_ROAMERS; r++) begin
      stream_cfg_t s;
      mix_roam_port[r] = $urandom_range(PORTS - 1);
      s = mix_draw_stream(MIX_ROAM_FIRST + r, mix_roam_port[r], 0, 0);
      mix_write(s);
      $display("random_mix:   %s", mix_stream_text(s));
    end
    for (int p = 0; p < PORTS; p++) begin
      mix_calendar(p, to_fixed('{sec: 11, ns: 0}), 16_000 + 250 * $urandom_range(32), 1, 1);
    end
    start_traffic(PORTS, swap);
    for (int p = 0; p < PORTS; p++) begin
      mix_slot(p, 0, p * 64 + MIX_BE);
      if ($urandom_range(1)) mix_slot(p, 1, p * 64 + MIX_BE + 1);
    end
    run_until(swap + ns_fixed(10_000));

    mix_strm_commits = 0;
    mix_strm_stuck = 0;
    mix_drained_at = '0;
    mix_cal_commits = 0;
    mix_refusals = 0;
    mix_adjusts = 0;
    mix_time_events = 0;
    foreach (actions[i]) begin
      case (actions[i])
        MIX_CAL: mix_calendar_commit(i);
        MIX_MODIFY: mix_modify(i);
        MIX_TEMPLATE: mix_template(i);
        MIX_DELETE: mix_enable(i, 0);
        MIX_ENABLE: mix_enable(i, 1);
        MIX_MOVE_PORT: mix_move_port(i);
        MIX_MOVE_CLASS: mix_move_class(i);
        MIX_BE_CHANGE: mix_be_change(i);
        MIX_ADJUST: mix_adjust(i);
        MIX_STEP_FORWARD: mix_step(i, $urandom_range(200_000, 3_000_000));
        MIX_STEP_BACK: mix_step_back(i);
        MIX_STEP_PAIR: mix_step_pair(i);
        default: mix_set(i);
      endcase
      check_received();
      run_until(now() + ns_fixed($urandom_range(1_000, 8_000)));
    end

    // slots off, idle calendars, then every frame up to the last swap
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < 3; k++) if (mix_slot_on[p][k]) disable_slot(p, k);
    end
    run_until(now() + ns_fixed(10_000));
    latest = '0;
    for (int p = 0; p < PORTS; p++) begin
      stop_calendar(p, stop_swap);
      if (stop_swap > latest) latest = stop_swap;
    end
    run_until(latest + ns_fixed(15_000));
    check_received();
    for (int p = 0; p < PORTS; p++) void'(sb.check_missing(p, latest + ns_fixed(1_000_000)));

    // port counters at rest
    flushed_ports = 0;
    for (int p = 0; p < PORTS; p++) begin
      int unsigned base;
      longint value;
      base = WIN_STAT_PORT_BASE + p * STAT_PORT_STRIDE;
      expect_counter(base + S_FRAMES, sb.tt_frames[p] + sb.be_frames[p], $sformatf("random_mix port %0d S_FRAMES", p));
      expect_counter(base + S_BYTES, sb.bytes_sent[p], $sformatf("random_mix port %0d S_BYTES", p));
      expect_counter(base + S_LATE, sb.late[p], $sformatf("random_mix port %0d S_LATE", p));
      expect_counter(base + S_BE_FRAMES, sb.be_frames[p], $sformatf("random_mix port %0d S_BE_FRAMES", p));
      expect_counter(base + S_SKIPPED, 0, $sformatf("random_mix port %0d S_SKIPPED", p));
      expect_counter(base + S_TS_OVERFLOW, 0, $sformatf("random_mix port %0d S_TS_OVERFLOW", p));
      flushed_ports += sb.step_flushed[p];
      read_counter(base + S_DROPPED, value);
      $display("FIGURE random_mix port %0d tt %0d be %0d late %0d flushed %0d dropped %0d model %0d allowance %0d", p,
               sb.tt_frames[p], sb.be_frames[p], sb.late[p], sb.step_flushed[p], value, model.dropped[p],
               mix_drop_allowance[p]);
      expect_true(value >= model.dropped[p] && value <= model.dropped[p] + mix_drop_allowance[p],
                  $sformatf("random_mix port %0d S_DROPPED %0d, %0d to %0d expected", p, value, model.dropped[p],
                            model.dropped[p] + mix_drop_allowance[p]));
      expect_true(sb.tt_frames[p] >= 100, $sformatf("random_mix port %0d sent %0d time-triggered frames", p,
                                                    sb.tt_frames[p]));
    end

    // stream counters through a snapshot at rest, and the flushed counters of ports and streams
    flushed_streams = 0;
    host.write_ok(22'(WIN_STAT_PORT_BASE + S_SNAPSHOT), 32'd1);
    foreach (model.desc_hist[stream]) begin
      int unsigned base;
      base = WIN_STAT_STRM_BASE + stream * STAT_STRM_STRIDE;
      flushed_streams += model.flushed_count.exists(stream) ? model.flushed_count[stream] : 0;
      expect_counter(base + SS_FRAMES, sb.stream_frames.exists(stream) ? sb.stream_frames[stream] : 0,
                     $sformatf("random_mix stream %0d SS_FRAMES", stream));
      expect_counter(base + SS_BYTES, sb.stream_bytes.exists(stream) ? sb.stream_bytes[stream] : 0,
                     $sformatf("random_mix stream %0d SS_BYTES", stream));
      expect_counter(base + SS_LATE, sb.stream_late.exists(stream) ? sb.stream_late[stream] : 0,
                     $sformatf("random_mix stream %0d SS_LATE", stream));
    end
    check_flushed_at_rest("random_mix");
    expect_true(flushed_ports == flushed_streams,
                $sformatf("random_mix: the steps flushed %0d frames by the port counters, %0d by the streams",
                          flushed_ports, flushed_streams));

    // the mix did what it drew
    seen_skip = 0;
    be_total = 0;
    for (int p = 0; p < PORTS; p++) begin
      seen_skip += sb.seen_skip[p];
      be_total += sb.be_frames[p];
    end
    $display("FIGURE random_mix actions %0d calendar %0d stream %0d refused %0d adjust %0d time_events %0d flushed %0d sequence_checks %0d skips %0d background %0d",
             actions.size(), mix_cal_commits, mix_strm_commits, mix_refusals, mix_adjusts, mix_time_events,
             flushed_streams, sb.seq_checked, seen_skip, be_total);
    print_step_summary("random_mix");
    expect_true(mix_time_events == 4, $sformatf("random_mix: %0d of the 4 time events ran", mix_time_events));
    expect_true(mix_refusals >= 4, $sformatf("random_mix: only %0d refused commits", mix_refusals));
    expect_true(flushed_streams > 0, "random_mix: no frame was flushed by the time events");
    expect_true(be_total >= 4 * PORTS, $sformatf("random_mix: only %0d background frames", be_total));
    expect_true(sb.seq_checked >= 1_000, $sformatf("random_mix: only %0d sequence numbers checked", sb.seq_checked));
  endtask
