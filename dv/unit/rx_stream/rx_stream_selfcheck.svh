// hand-worked cases of the reference model, run errors_before it judges the design

function automatic stg_rx_ref_row_t figures_row(stg_rx_figures f);
  stg_rx_ref_row_t value;
  f.row(value);
  return value;
endfunction

function automatic void expect_figures(stg_rx_figures f, string label, longint unsigned frames,
                                       longint unsigned lost, longint unsigned reordered,
                                       longint unsigned duplicate, longint unsigned beyond);
  stg_rx_ref_row_t value;
  f.row(value);
  check(value[RX_FIG_FRAMES] == frames && value[RX_FIG_LOST] == lost
        && value[RX_FIG_REORDERED] == reordered && value[RX_FIG_DUPLICATE] == duplicate
        && value[RX_FIG_BEYOND] == beyond,
        $sformatf("model %s: frames lost reordered duplicate beyond %0d %0d %0d %0d %0d", label,
                  value[RX_FIG_FRAMES], value[RX_FIG_LOST], value[RX_FIG_REORDERED],
                  value[RX_FIG_DUPLICATE], value[RX_FIG_BEYOND]));
endfunction

function automatic void feed(stg_rx_figures f, logic [31:0] seq);
  f.apply(make_record(0, seq));
endfunction

function automatic void sequence_self_check();
  stg_rx_figures f;

  // each case of the sequence rules
  f = new();
  feed(f, 100);
  expect_figures(f, "first", 1, 0, 0, 0, 0);
  feed(f, 101);
  feed(f, 105);
  expect_figures(f, "gap of three", 3, 3, 0, 0, 0);
  feed(f, 103);
  expect_figures(f, "hole filled", 4, 2, 1, 0, 0);
  feed(f, 103);
  expect_figures(f, "repeat", 5, 2, 1, 1, 0);
  feed(f, 50);
  expect_figures(f, "older than the window", 6, 2, 1, 1, 1);
  feed(f, 99);
  expect_figures(f, "below the first number", 7, 2, 1, 1, 2);
  feed(f, 100);
  expect_figures(f, "first number again", 8, 2, 1, 2, 2);

  // window edges at 64
  f = new();
  for (int s = 0; s < 70; s++) feed(f, s);
  feed(f, 6);
  expect_figures(f, "oldest window position", 71, 0, 0, 1, 0);
  feed(f, 5);
  expect_figures(f, "one past the window", 72, 0, 0, 1, 1);
  f = new();
  feed(f, 0);
  feed(f, 64);
  expect_figures(f, "jump of 63", 2, 63, 0, 0, 0);
  feed(f, 1);
  expect_figures(f, "hole at the window edge", 3, 62, 1, 0, 0);
  feed(f, 0);
  expect_figures(f, "first number out of the window", 4, 62, 1, 0, 1);

  // the count of window positions grows from the first number
  f = new();
  feed(f, 10);
  feed(f, 9);
  expect_figures(f, "one below the first", 2, 0, 0, 0, 1);
  feed(f, 12);
  feed(f, 11);
  expect_figures(f, "hole after the first", 4, 0, 1, 0, 1);

  // wrap at 2^32 and the signed limit
  f = new();
  feed(f, 32'hFFFF_FFFE);
  feed(f, 32'hFFFF_FFFF);
  feed(f, 32'h0000_0000);
  feed(f, 32'h0000_0002);
  feed(f, 32'h0000_0001);
  expect_figures(f, "wrap", 5, 0, 1, 0, 0);
  feed(f, 32'h8000_0003);
  expect_figures(f, "d of -2^31", 6, 0, 1, 0, 1);
  feed(f, 32'h8000_0002);
  expect_figures(f, "d of 2^31 - 1", 7, 64'h7FFF_FFFF, 1, 0, 1);
  feed(f, 32'hFFFF_FFFF);
  expect_figures(f, "second large gap", 8, 64'hFFFF_FFFB, 1, 0, 1);
  feed(f, 32'hFFFF_FFFE);
  expect_figures(f, "hole after a large gap", 9, 64'hFFFF_FFFA, 2, 0, 1);
endfunction

function automatic void latency_self_check();
  stg_rx_figures f;
  stg_rx_ref_row_t value;

  // invalid latencies count nowhere, and the minimum and maximum stay zero without a valid one
  f = new();
  f.apply(make_record(0, 1, 100, 1, 0, 32'h1234_5678));
  f.apply(make_record(0, 2, 200, 0, 0, 32'hFFFF_FFFF));
  value = figures_row(f);
  check(value == '{2, 300, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0},
        {"model without valid latency:", row_text(value)});

  // first valid latency takes no jitter step; invalid ones in between are skipped
  f.apply(make_record(0, 3, 64, 0, 1, 100));
  f.apply(make_record(0, 4, 64, 0, 1, 200));
  f.apply(make_record(0, 5, 64, 1, 0, 5));
  f.apply(make_record(0, 6, 64, 0, 1, 150));
  value = figures_row(f);
  check(value == '{6, 556, 2, 0, 0, 0, 0, 100, 200, 450, 3, 144},
        {"model latency figures:", row_text(value)});

  // largest steps: J16 = 0xFFFFFFFF, 0x1EFFFFFFF, 0x2D0FFFFFF, and 2^36 - 16 after many
  f = new();
  f.apply(make_record(0, 0, 64, 0, 1, 0));
  f.apply(make_record(0, 1, 64, 0, 1, 32'hFFFF_FFFF));
  check(f.jitter == 36'h0_FFFF_FFFF, $sformatf("model jitter step 1: %h", f.jitter));
  f.apply(make_record(0, 2, 64, 0, 1, 0));
  check(f.jitter == 36'h1_EFFF_FFFF, $sformatf("model jitter step 2: %h", f.jitter));
  f.apply(make_record(0, 3, 64, 0, 1, 32'hFFFF_FFFF));
  check(f.jitter == 36'h2_D0FF_FFFF, $sformatf("model jitter step 3: %h", f.jitter));
  for (int i = 4; i <= 400; i++) f.apply(make_record(0, i, 64, 0, 1, i % 2 ? 32'hFFFF_FFFF : 0));
  check(f.jitter == 36'hF_FFFF_FFF0, $sformatf("model jitter steady state: %h", f.jitter));
  check(f.lat_sum == 64'd200 * 64'hFFFF_FFFF && f.lat_min == 0 && f.lat_max == 32'hFFFF_FFFF,
        $sformatf("model latency sum %h", f.lat_sum));
endfunction

// frame bytes: addresses, type, payload and a signature at offset
function automatic void signed_frame(ref byte unsigned bytes[$], input int len, input int offset,
                                     input int stream, input logic [31:0] seq,
                                     input stg_time_t launch, input bit late,
                                     input logic [3:0] epoch);
  bytes.delete();
  for (int i = 0; i < len - 4; i++) bytes.push_back(8'(i * 7 + 3));
  put_signature(bytes, offset, stream, seq, launch, late, epoch);
  append_fcs(bytes);
endfunction

// words of a frame starting in lane, with terminate and idles, as data and control pairs
function automatic void frame_words(const ref byte unsigned bytes[$], input int lane,
                                    ref logic [63:0] data[$], ref logic [7:0] ctrl[$]);
  logic [7:0] chars[$];
  bit controls[$];
  for (int i = 0; i < lane; i++) begin
    chars.push_back(GMII_IDLE);
    controls.push_back(1);
  end
  chars.push_back(GMII_START);
  controls.push_back(1);
  for (int i = 0; i < 6; i++) begin
    chars.push_back(GMII_PREAMBLE);
    controls.push_back(0);
  end
  chars.push_back(GMII_SFD);
  controls.push_back(0);
  foreach (bytes[i]) begin
    chars.push_back(bytes[i]);
    controls.push_back(0);
  end
  chars.push_back(GMII_TERM);
  controls.push_back(1);
  while (chars.size() % 8 != 0) begin
    chars.push_back(GMII_IDLE);
    controls.push_back(1);
  end
  for (int w = 0; w < chars.size() / 8; w++) begin
    logic [63:0] d;
    logic [7:0] c;
    for (int j = 0; j < 8; j++) begin
      d[8*j+:8] = chars[8*w+j];
      c[j] = controls[8*w+j];
    end
    data.push_back(d);
    ctrl.push_back(c);
  end
endfunction

// frames seen by one decoder over a list of words, all of one time and epoch
function automatic void decode(stg_rx_decoder decoder, const ref logic [63:0] data[$],
                               const ref logic [7:0] ctrl[$], input stg_time_t arrival,
                               input int epoch, input stg_step_mark_t marks,
                               ref stg_rx_frame ended[$]);
  ended.delete();
  foreach (data[w]) decoder.push_word(100 + w, data[w], ctrl[w], arrival, epoch, marks, ended);
endfunction

function automatic void decoder_self_check();
  stg_rx_decoder decoder;
  byte unsigned bytes[$];
  byte unsigned other[$];
  logic [63:0] data[$];
  logic [7:0] ctrl[$];
  stg_rx_frame ended[$];
  stg_time_t launch, arrival;
  stg_step_mark_t marks;

  decoder = new(0, S);
  decoder.settings.en = 1;
  decoder.settings.sig_en[0] = 1;
  decoder.settings.sig_off[0] = 14;
  launch = '{sec: 48'd7, ns: 32'd999_999_500};
  arrival = '{sec: 48'd8, ns: 32'd500};
  marks = '0;

  // a lane-0 frame with latency 1,000 ns, then the same frame starting in lane 4
  signed_frame(bytes, 100, 14, 5, 32'h0102_0304, launch, 1, 4'd3);
  frame_words(bytes, 0, data, ctrl);
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].counter == RX_CNT_GOOD_FRAMES && ended[0].has_record
        && ended[0].rec == make_record(5, 32'h0102_0304, 100, 1, 1, 1000)
        && ended[0].end_word == 100 + 13,
        {"model lane-0 frame: ", ended.size() ? ended[0].describe() : "none"});
  data.delete();
  ctrl.delete();
  frame_words(bytes, 4, data, ctrl);
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].has_record && ended[0].start_lane == 4
        && ended[0].rec.latency == 1000 && ended[0].end_word == 100 + 14,
        {"model lane-4 frame: ", ended.size() ? ended[0].describe() : "none"});

  // previous epoch: counted, no latency; two epochs back or a comp without the epoch: none
  marks.old_time = '{sec: 48'd8, ns: 32'd0};
  marks.new_time = '{sec: 48'd1, ns: 32'd0};
  arrival = '{sec: 48'd1, ns: 32'd400};
  decode(decoder, data, ctrl, arrival, 4, marks, ended);
  check(ended.size() == 1 && ended[0].has_record && ended[0].no_latency
        && !ended[0].rec.lat_valid, "model previous-epoch frame");
  decode(decoder, data, ctrl, arrival, 5, marks, ended);
  check(ended.size() == 1 && !ended[0].signature && ended[0].counter == RX_CNT_GOOD_FRAMES,
        "model frame two epochs back");
  marks.old_time = '{sec: 48'd7, ns: 32'd999_999_000};
  decode(decoder, data, ctrl, arrival, 4, marks, ended);
  check(ended.size() == 1 && !ended[0].signature, "model launch after the old time line's mark");
  signed_frame(bytes, 100, 14, 5, 1, launch, 0, 4'd0);
  bytes[14+1] = 8'h35;
  data.delete();
  ctrl.delete();
  bytes = bytes[0:95];
  append_fcs(bytes);
  frame_words(bytes, 0, data, ctrl);
  arrival = '{sec: 48'd8, ns: 32'd500};
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].counter == RX_CNT_GOOD_FRAMES && !ended[0].signature,
        "model compensation without the epoch");

  // five seconds apart is the limit of the latency
  decoder.settings.lat_max = 32'hFFFF_FFFF;
  launch = '{sec: 48'd100, ns: 32'd999_999_999};
  arrival = '{sec: 48'd105, ns: 32'd200_000_000};
  signed_frame(bytes, 80, 14, 6, 9, launch, 0, 4'd0);
  data.delete();
  ctrl.delete();
  frame_words(bytes, 0, data, ctrl);
  decode(decoder, data, ctrl, arrival, 0, marks, ended);
  check(ended.size() == 1 && ended[0].has_record && ended[0].rec.latency == 32'd4_200_000_001,
        "model latency five seconds apart");
  arrival.sec = 48'd106;
  arrival.ns = 0;
  decode(decoder, data, ctrl, arrival, 0, marks, ended);
  check(ended.size() == 1 && !ended[0].signature, "model six seconds apart");
  arrival = launch;
  arrival.ns = launch.ns - 1;
  decode(decoder, data, ctrl, arrival, 0, marks, ended);
  check(ended.size() == 1 && !ended[0].signature, "model arrival errors_before launch");
  decoder.settings.lat_max = 999_999_999;

  // lowest passing candidate, and a candidate that reaches into the fcs
  launch = '{sec: 48'd7, ns: 32'd999_999_500};
  arrival = '{sec: 48'd8, ns: 32'd500};
  signed_frame(bytes, 120, 40, 9, 77, launch, 0, 4'd3);
  put_signature(bytes, 70, 10, 78, launch, 0, 4'd3);
  put_signature(bytes, 92, 11, 79, launch, 0, 4'd3);
  bytes = bytes[0:115];
  append_fcs(bytes);
  decoder.settings.sig_en = '{1, 1, 1, 1};
  decoder.settings.sig_off = '{0, 94, 70, 40};
  data.delete();
  ctrl.delete();
  frame_words(bytes, 0, data, ctrl);
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].candidate == 2 && ended[0].rec.stream == 10,
        {"model lowest candidate: ", ended.size() ? ended[0].describe() : "none"});
  decoder.settings.sig_en = '{1, 1, 0, 1};
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].candidate == 3 && ended[0].rec.stream == 9,
        "model disabled candidate");
  decoder.settings.sig_en = '{1, 0, 0, 0};
  decoder.settings.sig_off = '{14, 0, 0, 0};

  // counter order: preamble, code, oversize, runt, fcs
  signed_frame(bytes, 64, 14, 5, 1, launch, 0, 4'd3);
  data.delete();
  ctrl.delete();
  frame_words(bytes, 0, data, ctrl);
  data[0][8*3+:8] = 8'h54;
  data[5][8*2+:8] = GMII_IDLE;
  ctrl[5][2] = 1'b1;
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].counter == RX_CNT_PREAMBLE_ERRORS, "model bad preamble");
  data[0][8*3+:8] = GMII_PREAMBLE;
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].counter == RX_CNT_CODE_ERRORS && ended[0].len() == 34
        && ended[0].end_word == 105, "model frame cut by an idle");
  decoder.settings.max_len = 63;
  data.delete();
  ctrl.delete();
  frame_words(bytes, 0, data, ctrl);
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].counter == RX_CNT_OVERSIZE, "model oversize");
  decoder.settings.max_len = 9216;
  other = bytes[0:62];
  data.delete();
  ctrl.delete();
  frame_words(other, 0, data, ctrl);
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].counter == RX_CNT_RUNTS, "model runt");
  other = bytes;
  other[20] ^= 8'h01;
  data.delete();
  ctrl.delete();
  frame_words(other, 0, data, ctrl);
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].counter == RX_CNT_FCS_ERRORS, "model fcs error");

  // terminate in lane 3 and the next start in lane 4 of the same word; a cut start in lane 4
  // begins nothing
  data.delete();
  ctrl.delete();
  signed_frame(other, 67, 14, 5, 2, launch, 0, 4'd3);
  frame_words(other, 0, data, ctrl);
  begin
    logic [63:0] second_data[$];
    logic [7:0] second_ctrl[$];
    int last;
    frame_words(bytes, 4, second_data, second_ctrl);
    last = data.size() - 1;
    check(ctrl[last] == 8'hF8 && data[last][8*3+:8] == GMII_TERM, "model test frame layout");
    data[last][63:32] = second_data[0][63:32];
    ctrl[last][7:4] = second_ctrl[0][7:4];
    for (int w = 1; w < second_data.size(); w++) begin
      data.push_back(second_data[w]);
      ctrl.push_back(second_ctrl[w]);
    end
  end
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 2 && ended[0].counter == RX_CNT_GOOD_FRAMES && ended[0].len() == 67
        && ended[1].counter == RX_CNT_GOOD_FRAMES && ended[1].has_record
        && ended[1].start_word == ended[0].end_word,
        $sformatf("model terminate and start in one word: %0d frames", ended.size()));
  data.delete();
  ctrl.delete();
  frame_words(bytes, 0, data, ctrl);
  data[4][8*4+:8] = GMII_START;
  ctrl[4][4] = 1'b1;
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 1 && ended[0].counter == RX_CNT_CODE_ERRORS,
        $sformatf("model start that cuts a frame: %0d frames", ended.size()));

  // enable taken at the start character
  decoder.settings.en = 0;
  data.delete();
  ctrl.delete();
  frame_words(bytes, 0, data, ctrl);
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 0, "model disabled port");
  decoder.settings.en = 1;

  // 16,384 bytes without a control character, then a terminate that starts nothing and a frame
  other.delete();
  for (int i = 0; i < 16390; i++) other.push_back(8'hAA);
  data.delete();
  ctrl.delete();
  frame_words(other, 4, data, ctrl);
  begin
    logic [63:0] next_data[$];
    logic [7:0] next_ctrl[$];
    frame_words(bytes, 0, next_data, next_ctrl);
    foreach (next_data[w]) begin
      data.push_back(next_data[w]);
      ctrl.push_back(next_ctrl[w]);
    end
  end
  decode(decoder, data, ctrl, arrival, 3, marks, ended);
  check(ended.size() == 2 && ended[0].counter == RX_CNT_OVERSIZE && ended[0].len() == 16384
        && ended[1].counter == RX_CNT_GOOD_FRAMES,
        $sformatf("model frame at the byte limit: %0d frames", ended.size()));

  // a reset drops the frame in progress and the port waits for a start
  data.delete();
  ctrl.delete();
  frame_words(bytes, 0, data, ctrl);
  foreach (data[w]) if (w < 3) decoder.push_word(w, data[w], ctrl[w], arrival, 3, marks, ended);
  decoder.reset();
  decoder.settings.en = 1;
  decoder.settings.sig_en[0] = 1;
  decoder.settings.sig_off[0] = 14;
  ended.delete();
  foreach (data[w]) if (w >= 3) decoder.push_word(w, data[w], ctrl[w], arrival, 3, marks, ended);
  check(ended.size() == 0, "model reset in a frame");
endfunction

// the cut rule: records ending 64 or more errors_before a write are in, after it out, between free
function automatic void cut_self_check();
  stg_rx_ref cut_model;
  stg_rx_ref_row_t value;
  string why;
  cut_model = new(2, 16);
  cut_model.apply_record(0, 1000, make_record(3, 10));
  cut_model.apply_record(1, 1100, make_record(3, 11));
  cut_model.apply_record(0, 1100, make_record(3, 12));
  cut_model.apply_record(0, 1170, make_record(3, 13));
  cut_model.snapshot(1170);
  value = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  check(!cut_model.row_allowed(3, value, why), "model cut: zeros allowed");
  value = '{2, 128, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0};
  check(!cut_model.row_allowed(3, value, why), "model cut: record errors_before the band left out");
  value = '{3, 192, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  check(!cut_model.row_allowed(3, value, why), "model cut: port order ignored");
  value = '{3, 192, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0};
  check(cut_model.row_allowed(3, value, why), {"model cut: three records ", why});
  value = '{4, 256, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0};
  check(cut_model.row_allowed(3, value, why), {"model cut: four records ", why});

  // a clear inside the band picks the first record after it
  cut_model.clear(1200);
  cut_model.apply_record(0, 1150, make_record(3, 14));
  cut_model.apply_record(0, 1210, make_record(3, 20));
  cut_model.snapshot(1400);
  value = '{1, 64, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  check(cut_model.row_allowed(3, value, why), {"model clear cut: one record ", why});
  value = '{3, 192, 0, 5, 0, 0, 1, 0, 0, 0, 0, 0};
  check(cut_model.row_allowed(3, value, why), {"model clear cut: three records ", why});
  value = '{2, 128, 0, 6, 0, 0, 0, 0, 0, 0, 0, 0};
  check(cut_model.row_allowed(3, value, why), {"model clear cut: two records ", why});
  value = '{2, 128, 0, 7, 0, 0, 0, 0, 0, 0, 0, 0};
  check(!cut_model.row_allowed(3, value, why), "model clear cut: wrong loss allowed");
endfunction

task automatic model_self_check();
  int errors_before;
  errors_before = errors;
  sequence_self_check();
  latency_self_check();
  decoder_self_check();
  cut_self_check();
  if (errors != errors_before) begin
    $error("reference model self-check failed, design checks not run");
    $display("TEST FAILED");
    $finish;
  end
  $display("reference model self-check passed");
endtask
