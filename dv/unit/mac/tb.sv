module tb;

  import stg_pkg::*;

  localparam int unsigned PORT = 1;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned LONG_RUN = 1500;
  localparam int unsigned MIXED_RUN = 600;

  typedef struct {
    stg_launch_t  launch;
    byte unsigned data[$];
    int           decided;
    logic [TL_EPOCH_W-1:0] epoch;
  } frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic launch_valid;
  stg_launch_t launch;
  logic [TL_EPOCH_W-1:0] tl_epoch;
  logic word_valid;
  logic [63:0] word;
  logic start_ok;
  logic [63:0] gmii_txd;
  logic [7:0] gmii_txc;
  logic launch_evt_valid;
  stg_launch_evt_t launch_evt;

  stg_mac #(
    .CFG(STG_CFG_FULL),
    .PORT(PORT)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .launch_valid(launch_valid),
    .launch(launch),
    .tl_epoch(tl_epoch),
    .word_valid(word_valid),
    .word(word),
    .start_ok(start_ok),
    .gmii_txd(gmii_txd),
    .gmii_txc(gmii_txc),
    .launch_evt_valid(launch_evt_valid),
    .launch_evt(launch_evt)
  );

  always #2 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $finish;
    end
  end

  // reference crc-32, one bit at a time
  function automatic logic [31:0] ref_crc(byte unsigned bytes[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      for (int b = 0; b < 8; b++) begin
        if (crc[0] ^ bytes[i][b]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [15:0] ones_add(logic [15:0] a, logic [15:0] b);
    logic [16:0] s = 17'(a) + 17'(b);
    return s[15:0] + 16'(s[16]);
  endfunction

  function automatic logic [15:0] ones_sum(byte unsigned bytes[$], int off, int count);
    logic [15:0] s = 16'h0;
    for (int i = 0; i < count; i += 2) begin
      s = ones_add(s, {bytes[off+i], bytes[off+i+1]});
    end
    return s;
  endfunction

  // compensation word of the signature rule, from the launch time, late flag and epoch
  function automatic logic [15:0] ref_comp(stg_time_t t, bit late, logic [TL_EPOCH_W-1:0] epoch);
    logic [15:0] s = 16'h0;
    logic [79:0] words = {t.sec, t.ns};
    for (int i = 0; i < 5; i++) s = ones_add(s, words[79-16*i-:16]);
    if (late) s = ones_add(s, 16'h8000);
    s = ones_add(s, 16'(epoch) << 4);
    return ~s;
  endfunction

  function automatic bit ones_equal(logic [15:0] a, logic [15:0] b);
    return (a == b) || ((a == 16'h0 || a == 16'hFFFF) && (b == 16'h0 || b == 16'hFFFF));
  endfunction

  // stimulus
  frame_t pending[$];
  frame_t sent[$];
  int tt_only = 1;
  int throttle = 0;
  int next_seq = 0;

  // replay frames: a tag for the sequence number, any length from 60, and a signature only when
  // the record asks, at an even offset up to 254 that may run into the fcs
  int replay_percent = 0;
  int replay_sent = 0;
  int replay_unsigned = 0;
  int replay_high_offset = 0;
  int replay_overhang = 0;
  int replay_runt = 0;
  int replay_bad_fcs = 0;

  function automatic frame_t make_frame(int len, bit be);
    frame_t f;
    int sig_off;
    bit replay;
    replay = !be && ($urandom_range(0, 99) < replay_percent);
    f.launch = '0;
    f.launch.rec.len = LEN_W'(len);
    f.launch.rec.be = be;
    f.launch.rec.stream = STREAM_W'($urandom);
    f.launch.rec.seq = next_seq++;
    f.launch.rec.ts_flag = 1'($urandom);
    f.launch.rec.bad_fcs = ($urandom_range(0, 15) == 0);
    f.launch.late = !be && ($urandom_range(0, 3) == 0);
    f.launch.launch.sec = {$urandom, $urandom};
    f.launch.launch.ns = $urandom_range(0, 999_999_999);
    for (int i = 0; i < len - 4; i++) f.data.push_back(8'($urandom));
    // the record's step epoch is unrelated to the time-line epoch that the signature takes
    f.launch.rec.epoch = EPOCH_W'($urandom);
    f.launch.rec.sig_en = ($urandom_range(0, 7) != 0);
    sig_off = 2 * $urandom_range(0, 63);
    while (sig_off + SIG_BYTES > len - 4) sig_off -= 2;
    if (replay) begin
      f.launch.rec.replay = 1'b1;
      f.launch.rec.stream = '0;
      f.launch.rec.seq = $urandom;
      f.launch.rec.sig_en = $urandom_range(0, 2) != 0;
      sig_off = 2 * $urandom_range(0, 127);
      if (sig_off > len - 4 - 2) sig_off = 2 * $urandom_range(0, (len - 4 - 2) / 2);
      replay_sent++;
      replay_unsigned += !f.launch.rec.sig_en;
      replay_high_offset += f.launch.rec.sig_en && sig_off > 127;
      replay_overhang += f.launch.rec.sig_en && (sig_off + SIG_BYTES > len - 4);
      replay_runt += (len == 60);
      replay_bad_fcs += f.launch.rec.bad_fcs;
    end
    f.launch.rec.sig_off = SIG_OFF_W'(sig_off);
    if (f.launch.rec.sig_en) begin
      // placeholders as the builder writes them, as far as the frame reaches
      f.data[sig_off] = {1'b0, be, f.launch.rec.ts_flag, 5'h00};
      f.data[sig_off+1] = 8'h05;
      for (int i = SIG_TIME_OFF; i < SIG_BYTES && sig_off + i < len - 4; i++) begin
        f.data[sig_off+i] = 8'h00;
      end
    end
    return f;
  endfunction

  function automatic int random_len();
    int pick = $urandom_range(0, 99);
    if (pick < 40) return 64;
    if (pick < 45) return 60;
    if (pick < 90) return $urandom_range(64, 300);
    if (pick < 98) return $urandom_range(300, 1518);
    return $urandom_range(1519, 9600);
  endfunction

  // stage model: registered launch and back-to-back words
  frame_t cur;
  int cur_word = -1;
  int cur_words = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
      word_valid <= 1'b0;
      launch <= '0;
      word <= '0;
      cur_word = -1;
    end else begin
      launch_valid <= 1'b0;
      word_valid <= 1'b0;
      if (cur_word >= 0 && cur_word < cur_words) begin
        word_valid <= 1'b1;
        word <= pack(cur, cur_word);
        cur_word++;
      end else if (pending.size() != 0 && start_ok && $urandom_range(0, 99) >= throttle) begin
        cur = pending.pop_front();
        cur.decided = cycle;
        cur_words = (cur.data.size() + 7) / 8;
        launch_valid <= 1'b1;
        launch <= cur.launch;
        word_valid <= 1'b1;
        word <= pack(cur, 0);
        cur_word = 1;
        sent.push_back(cur);
      end
    end
  end

  function automatic logic [63:0] pack(frame_t f, int index);
    logic [63:0] w = {$urandom, $urandom};
    for (int j = 0; j < 8; j++) begin
      if (8 * index + j < f.data.size()) w[8*j+:8] = f.data[8*index+j];
    end
    return w;
  endfunction

  // time-line epoch, advanced at random words as sets and steps would
  int epoch_rate = 30;
  bit epoch_hold = 0;
  int epoch_changes = 0;
  int epoch_launches = 0;
  bit epoch_scenario = 0;
  int scenario_launches = 0;
  logic [TL_EPOCH_W-1:0] scenario_epoch;
  logic [TL_EPOCH_W-1:0] epoch_before = '0;
  logic [TL_EPOCH_W-1:0] epoch_older = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_epoch <= '0;
    end else if (!epoch_hold && $urandom_range(0, epoch_rate - 1) == 0) begin
      tl_epoch <= tl_epoch + 1'b1;
      epoch_changes++;
    end
  end

  // the signature takes the epoch of the preamble word, in force in its decision cycle, the cycle
  // before the launch reaches the mac
  always @(posedge clk) begin
    if (rst_n && launch_valid) begin
      sent[sent.size()-1].epoch = epoch_before;
      if (epoch_before != epoch_older) epoch_launches++;
      if (epoch_scenario && epoch_before == scenario_epoch) scenario_launches++;
    end
    epoch_older = epoch_before;
    epoch_before = rst_n ? tl_epoch : '0;
  end

  // launch events
  frame_t evt_expect[$];
  always @(posedge clk) begin
    if (rst_n && launch_valid) evt_expect.push_back(sent[$]);
    if (rst_n && launch_evt_valid) begin
      automatic frame_t f = evt_expect.pop_front();
      if (launch_evt.port != PORT_W'(PORT) || launch_evt.stream != f.launch.rec.stream ||
          launch_evt.len != f.launch.rec.len || launch_evt.seq != f.launch.rec.seq ||
          launch_evt.late != f.launch.late || launch_evt.be != f.launch.rec.be ||
          launch_evt.ts_flag != f.launch.rec.ts_flag || launch_evt.launch != f.launch.launch ||
          launch_evt.replay != f.launch.rec.replay) begin
        $error("launch event mismatch for seq %0d", f.launch.rec.seq);
        errors++;
      end
    end
  end

  // 25gmii receiver
  typedef enum {
    RX_IDLE,
    RX_FRAME
  } rx_state_e;
  rx_state_e rx_state = RX_IDLE;
  byte unsigned rx_bytes[$];
  int rx_start_cycle;
  int idle_bytes = 0;
  bit seen_frame = 0;
  int frames_checked = 0;
  int late_seen = 0;
  int bad_seen = 0;
  longint gap_total = 0;
  int gap_count = 0;
  int dic_model = 0;
  bit prev_be = 0;
  int prev_term_idle = 0;
  bit back_to_back = 1;
  bit gap_exact_fail = 0;

  task automatic check_frame();
    frame_t f;
    byte unsigned want[$];
    logic [31:0] fcs;
    int off;
    if (sent.size() == 0) begin
      $error("frame received with nothing sent");
      errors++;
      return;
    end
    f = sent.pop_front();
    want = f.data;
    if (rx_start_cycle != f.decided + int'(LAUNCH_LATENCY)) begin
      $error("seq %0d: preamble at cycle %0d, decided at %0d", f.launch.rec.seq, rx_start_cycle,
             f.decided);
      errors++;
    end
    if (rx_bytes.size() != f.data.size() + 4) begin
      $error("seq %0d: %0d bytes received, %0d expected", f.launch.rec.seq, rx_bytes.size(),
             f.data.size() + 4);
      errors++;
      return;
    end
    if (f.launch.rec.sig_en) begin
      byte unsigned stamp[SIG_BYTES];
      off = f.launch.rec.sig_off;
      // a signature that runs into the fcs keeps only the bytes before it
      if (off + SIG_BYTES <= want.size()
          && !ones_equal(ones_sum(rx_bytes, off, SIG_BYTES), ones_sum(f.data, off, SIG_BYTES))) begin
        $error("seq %0d: signature checksum changed", f.launch.rec.seq);
        errors++;
      end
      for (int i = 0; i < SIG_BYTES; i++) stamp[i] = (off + i < want.size()) ? want[off+i] : 8'h00;
      if (f.launch.late) stamp[0] = stamp[0] | 8'h80;
      stamp[1][7:4] = f.epoch;
      for (int i = 0; i < 10; i++) begin
        stamp[SIG_TIME_OFF+i] = f.launch.launch[79-8*i-:8];
      end
      {stamp[SIG_COMP_OFF], stamp[SIG_COMP_OFF+1]} =
          ref_comp(f.launch.launch, f.launch.late, f.epoch);
      for (int i = 0; i < SIG_BYTES && off + i < want.size(); i++) want[off+i] = stamp[i];
      late_seen += f.launch.late;
    end
    for (int i = 0; i < want.size(); i++) begin
      if (rx_bytes[i] !== want[i]) begin
        $error("seq %0d: byte %0d is %02x, %02x expected", f.launch.rec.seq, i, rx_bytes[i],
               want[i]);
        errors++;
        return;
      end
    end
    fcs = ref_crc(want);
    if (f.launch.rec.bad_fcs) fcs = ~fcs;
    bad_seen += f.launch.rec.bad_fcs;
    for (int i = 0; i < 4; i++) begin
      if (rx_bytes[want.size()+i] != fcs[8*i+:8]) begin
        $error("seq %0d: fcs byte %0d is %02x, %02x expected", f.launch.rec.seq, i,
               rx_bytes[want.size()+i], fcs[8*i+:8]);
        errors++;
        return;
      end
    end
    prev_be = f.launch.rec.be;
    prev_term_idle = 8 - (int'(f.launch.rec.len) % 8);
    frames_checked++;
  endtask

  // shortest gap the deficit idle rule allows
  function automatic int min_gap(int term_idle, int dic, bit after_be);
    int need = after_be ? 12 + dic : 5 + dic;
    int a = term_idle;
    while (a < need) a += 8;
    return a;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_state <= RX_IDLE;
      rx_bytes.delete();
      seen_frame = 0;
      idle_bytes = 0;
      dic_model = 0;
    end else begin
      case (rx_state)
        RX_IDLE: begin
          if (gmii_txc == 8'hFF && gmii_txd == {8{GMII_IDLE}}) begin
            idle_bytes += 8;
          end else if (gmii_txc == 8'h01 &&
                       gmii_txd == {GMII_SFD, {6{GMII_PREAMBLE}}, GMII_START}) begin
            if (seen_frame) begin
              automatic int allowed = min_gap(prev_term_idle, dic_model, prev_be);
              if (idle_bytes < allowed) begin
                $error("gap of %0d bytes below the %0d allowed", idle_bytes, allowed);
                errors++;
              end
              if (back_to_back && idle_bytes != allowed) begin
                if (!gap_exact_fail)
                  $display(
                      "gap %0d, allowed %0d, dic %0d, after be %0d, cycle %0d",
                      idle_bytes,
                      allowed,
                      dic_model,
                      prev_be,
                      cycle
                  );
                gap_exact_fail = 1;
              end
              if (idle_bytes < 12) dic_model += 12 - idle_bytes;
              else dic_model = (idle_bytes - 12 >= dic_model) ? 0 : dic_model - (idle_bytes - 12);
              if (dic_model > 7) begin
                $error("deficit idle count %0d", dic_model);
                errors++;
              end
              if (!prev_be || !back_to_back || tt_only) begin
                gap_total += idle_bytes;
                gap_count++;
              end
            end
            rx_state <= RX_FRAME;
            rx_start_cycle = cycle;
            rx_bytes.delete();
          end else begin
            $error("unexpected word %016x/%02x between frames", gmii_txd, gmii_txc);
            errors++;
          end
        end
        RX_FRAME: begin
          automatic bit ended = 0;
          for (int j = 0; j < 8; j++) begin
            if (ended) begin
              if (!gmii_txc[j] || gmii_txd[8*j+:8] != GMII_IDLE) begin
                $error("lane %0d after terminate is not idle", j);
                errors++;
              end
              idle_bytes++;
            end else if (gmii_txc[j]) begin
              if (gmii_txd[8*j+:8] != GMII_TERM) begin
                $error("control %02x in lane %0d inside a frame", gmii_txd[8*j+:8], j);
                errors++;
              end
              ended = 1;
              idle_bytes = 1;
            end else begin
              rx_bytes.push_back(gmii_txd[8*j+:8]);
            end
          end
          if (ended) begin
            check_frame();
            seen_frame = 1;
            rx_state <= RX_IDLE;
          end
        end
      endcase
    end
  end

  task automatic run(int count, int tt_mode, int throttle_pct);
    tt_only = tt_mode;
    throttle = throttle_pct;
    back_to_back = (throttle_pct == 0);
    seen_frame = 0;
    dic_model = 0;
    for (int i = 0; i < count; i++) begin
      bit be = !tt_mode && ($urandom_range(0, 2) == 0);
      pending.push_back(make_frame(random_len(), be));
    end
    while (pending.size() != 0 || sent.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  initial #1 rst_n = 1'b0;

  initial begin
    real average;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // back-to-back random lengths, time-triggered only
    run(LONG_RUN, 1, 0);
    average = real'(gap_total) / real'(gap_count);
    $display("back-to-back: %0d frames, %0d gaps, average gap %.4f bytes, final deficit %0d",
             frames_checked, gap_count, average, dic_model);
    if (average < 12.0 - 8.0 / gap_count || average > 12.0 + 8.0 / gap_count) begin
      $error("average gap %.4f is not 12 bytes", average);
      errors++;
    end
    if (gap_exact_fail) begin
      $error("a back-to-back gap was longer than the deficit idle rule needs");
      errors++;
    end

    // background frames mixed in, back to back
    run(MIXED_RUN, 0, 0);
    if (gap_exact_fail) begin
      $error("a mixed back-to-back gap was longer than the deficit idle rule needs");
      errors++;
    end

    // random spacing
    run(MIXED_RUN, 0, 80);

    // replay frames among generated ones, back to back and spaced
    replay_percent = 50;
    run(MIXED_RUN, 1, 0);
    run(MIXED_RUN, 0, 50);
    replay_percent = 0;
    $display("replay: %0d frames, %0d without a signature, %0d stamped past byte 127, %0d into the fcs, %0d of 60 bytes, %0d bad fcs",
             replay_sent, replay_unsigned, replay_high_offset, replay_overhang, replay_runt,
             replay_bad_fcs);
    if (replay_unsigned == 0 || replay_high_offset == 0 || replay_overhang == 0 || replay_runt == 0
        || replay_bad_fcs == 0) begin
      $error("replay cases not exercised");
      errors++;
    end

    // background frames built before a step and launched after it
    throttle = 100;
    tt_only = 0;
    back_to_back = 0;
    seen_frame = 0;
    dic_model = 0;
    epoch_hold = 1;
    for (int i = 0; i < 8; i++) pending.push_back(make_frame(random_len(), 1));
    repeat (50) @(posedge clk);
    if (sent.size() != 0) begin
      $error("a held frame left before the step");
      errors++;
    end
    scenario_epoch = tl_epoch + 1'b1;
    tl_epoch <= scenario_epoch;
    epoch_scenario = 1;
    @(posedge clk);
    throttle = 0;
    while (pending.size() != 0 || sent.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    epoch_scenario = 0;
    epoch_hold = 0;
    if (scenario_launches != 8) begin
      $error("%0d of 8 held frames launched in the epoch after the step", scenario_launches);
      errors++;
    end

    // reset in mid-frame drives idle at once
    pending.push_back(make_frame(1500, 0));
    wait (rx_state == RX_FRAME);
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (gmii_txd != {8{GMII_IDLE}} || gmii_txc != 8'hFF || start_ok) begin
      $error("25gmii not idle during reset: %016x %02x", gmii_txd, gmii_txc);
      errors++;
    end
    sent.delete();
    evt_expect.delete();
    pending.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run(50, 0, 0);

    $display("frames %0d, late %0d, bad fcs %0d, epoch changes %0d, launches on a change %0d",
             frames_checked, late_seen, bad_seen, epoch_changes, epoch_launches);
    if (epoch_changes < 2 * (1 << TL_EPOCH_W) || epoch_launches == 0) begin
      $error("epoch wraps or launches in the cycle of an epoch change not exercised");
      errors++;
    end
    if (frames_checked < LONG_RUN + 4 * MIXED_RUN + 8 + 50) begin
      $error("only %0d frames checked", frames_checked);
      errors++;
    end
    if (late_seen == 0 || bad_seen == 0) begin
      $error("late or bad fcs frames not exercised");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
