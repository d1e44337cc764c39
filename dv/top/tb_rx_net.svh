  // streams that the one-port build also has, one at its top
  localparam int RX_ONE_PORT_STREAMS[4] = '{0, 77, 300, 511};

  // port 0 of the generator wired straight to its own receive side, so that the reduced build can
  // run it too
  task automatic test_rx_one_port();
    mod_cfg_t none[$];
    stream_cfg_t s[4];
    longint offset[$];
    int stream[$];
    fixed_t swap;
    longint cycle_ns;
    int entries;
    int cycles;
    cycle_ns = 1_000;
    entries = 20;
    cycles = 100;
    watchdog_words = 200_000;
    sb.strict_on_time = 1;
    rx_boot(1);
    rx_mode[0] = RX_STRAIGHT;

    // two layer 2 and two udp streams, every length mode
    template_l2(0, none);
    template_udp(1, none);
    s[0] = stream_default(RX_ONE_PORT_STREAMS[0], 0, 0, 64);

    // a udp frame below 66 bytes cuts the signature at byte 42 and has no record
    s[1] = stream_default(RX_ONE_PORT_STREAMS[1], 0, 1, 66);
    s[1].len_mode = LEN_INCR;
    s[1].len_max = 96;
    s[1].pay_mode = PAY_INCR;
    s[2] = stream_default(RX_ONE_PORT_STREAMS[2], 0, 1, 70);
    s[2].len_mode = LEN_RAND;
    s[2].len_max = 100;
    s[2].pay_mode = PAY_PRBS15;
    s[3] = stream_default(RX_ONE_PORT_STREAMS[3], 0, 0, 96);
    s[3].pay_mode = PAY_FIXED;
    foreach (s[i]) write_stream_desc(s[i]);

    // an entry every 50 ns, which a 100-byte frame and its gap fit
    for (int j = 0; j < entries; j++) begin
      offset.push_back(10 + 50 * j);
      stream.push_back(RX_ONE_PORT_STREAMS[j % 4]);
    end
    write_calendar(0, to_fixed('{sec: 11, ns: 0}), cycle_ns, offset, stream);
    start_traffic(1, swap);
    run_until(swap + ns_fixed(cycles * cycle_ns));
    check_counters(1, 1);
    rx_stop_traffic(1);
    rx_wait_quiet();

    // counters and rows against the receive reference
    rx_check_all();
    rx_check_overflow();
    expect_true(sb.tt_frames[0] >= cycles * entries, $sformatf("%0d frames on port 0, %0d expected", sb.tt_frames[0],
                                                               cycles * entries));
    expect_true(rx_seen_records[0] == sb.tt_frames[0] && rx_read_good[0] == sb.tt_frames[0],
                $sformatf("port 0 sent %0d frames, reference made %0d records, analyzer counted %0d good", sb.tt_frames[0],
                          rx_seen_records[0], rx_read_good[0]));
    expect_true(rx_lat_valid[0] == rx_seen_records[0] && rx_lat_min[0] == 0 && rx_lat_max[0] == 0,
                $sformatf("reference: %0d valid latencies of %0d records, %0d to %0d ns", rx_lat_valid[0],
                          rx_seen_records[0], rx_lat_min[0], rx_lat_max[0]));
    rx_check_one_port_rows();
    rx_report("rx_one_port");
  endtask

  // a straight wire reads zero latency and jitter, and no loss, in every stream used
  task automatic rx_check_one_port_rows();
    for (int i = 0; i < 4; i++) begin
      bit mask[RX_FIGURES];
      stg_rx_ref_row_t value;
      int s;
      s = RX_ONE_PORT_STREAMS[i];
      foreach (mask[f]) mask[f] = 1;
      rx_read_row(s, mask, value);
      expect_true(sb.stream_frames.exists(s) && value[RX_FIG_FRAMES] == sb.stream_frames[s] &&
                  value[RX_FIG_BYTES] == sb.stream_bytes[s] && value[RX_FIG_LAT_COUNT] == value[RX_FIG_FRAMES],
                  $sformatf("stream %0d read%s, sent %0d frames", s, row_text(value),
                            sb.stream_frames.exists(s) ? sb.stream_frames[s] : 0));
      expect_true(value[RX_FIG_LAT_MIN] == 0 && value[RX_FIG_LAT_MAX] == 0 && value[RX_FIG_LAT_SUM] == 0 &&
                  value[RX_FIG_JITTER] == 0, $sformatf("stream %0d on a straight wire:%s", s, row_text(value)));
      expect_true(value[RX_FIG_LATE] == 0 && value[RX_FIG_LOST] == 0 && value[RX_FIG_REORDERED] == 0 &&
                  value[RX_FIG_DUPLICATE] == 0 && value[RX_FIG_BEYOND] == 0,
                  $sformatf("stream %0d in order and on time:%s", s, row_text(value)));
    end
  endtask

  task automatic run_rx_net_test(string name);
    fork
`ifndef STG_TB_SKIP_rx_one_port
      if (chosen(name, "rx_one_port")) test_rx_one_port();
`endif
    join
  endtask
