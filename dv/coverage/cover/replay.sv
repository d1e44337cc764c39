module stg_replay_cover (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        rvalid,
  input logic                        rready,
  input logic [stg_pkg::RP_ID_W-1:0] rid,
  input logic                        rlast
);
  import stg_pkg::*;

  localparam int unsigned IDS = 1 << RP_ID_W;

  logic [IDS-1:0] burst_open;
  logic [IDS-1:0] other_ids;
  logic           beat;

  assign beat = rvalid && rready;

  always_comb begin
    other_ids = '1;
    other_ids[rid] = 1'b0;
  end

  // bursts of each ID with a beat taken and the last beat still to come
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open <= '0;
    end else if (beat) begin
      burst_open[rid] <= !rlast;
    end
  end

  replay_r_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n) beat && |(burst_open & other_ids));

endmodule

bind stg_replay stg_replay_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .rvalid(m_axi_rvalid),
  .rready(m_axi_rready),
  .rid(m_axi_rid),
  .rlast(m_axi_rlast)
);

module stg_replay_buf_cover (
  input logic clk,
  input logic rst_n,
  input logic write_en,
  input logic write_bank,
  input logic line_req,
  input logic line_bank,
  input logic line_grant
);

  // the lane read waits a cycle behind a write to its bank
  replay_write_meets_line_read_same_bank :
  cover property (@(posedge clk) disable iff (!rst_n) write_en && line_req && write_bank == line_bank);

  replay_write_meets_line_read_other_bank :
  cover property (@(posedge clk) disable iff (!rst_n) write_en && line_grant);

endmodule

bind stg_replay_buf stg_replay_buf_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .write_en(write_en),
  .write_bank(write_row[0]),
  .line_req(line_req),
  .line_bank(line_bank),
  .line_grant(line_grant)
);

module stg_replay_fetch_cover (
  input logic       clk,
  input logic       rst_n,
  input logic       ar_grant,
  input logic       loop_last_burst,
  input logic       last_loop,
  input logic [5:0] size_in_row
);

  // the request that ends a loop of a capture ending inside a row, with another loop to read
  replay_loop_wrap_part_row_fetch :
  cover property (@(posedge clk) disable iff (!rst_n)
    ar_grant && loop_last_burst && !last_loop && size_in_row != '0);

endmodule

bind stg_replay_fetch stg_replay_fetch_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .ar_grant(ar_grant),
  .loop_last_burst(fetch_left == LEFT_W'(burst)),
  .last_loop(loops_q != '0 && fetch_loop + 1'b1 == loops_q),
  .size_in_row(size[5:0])
);

module stg_replay_parse_cover (
  input logic clk,
  input logic rst_n,
  input logic item_valid,
  input logic item_ready,
  input logic flush,
  input logic load,
  input logic record,
  input logic loop_end,
  input logic last_loop,
  input logic [1:0] after_slot
);

  // the last record of a loop ends inside a row, so the next loop starts at the next row
  replay_loop_wrap_part_row_parse :
  cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && item_ready && !flush && !load && record && loop_end && !last_loop
    && after_slot != '0);

endmodule

bind stg_replay_parse stg_replay_parse_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .item_valid(item_valid),
  .item_ready(item_ready),
  .flush(flush),
  .load(load),
  .record(item.kind == stg_replay_pkg::RP_ITEM_RECORD),
  .loop_end(loop_end),
  .last_loop(last_loop),
  .after_slot(after_pos[1:0])
);

module stg_replay_port_cover (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 parse_give,
  input stg_replay_pkg::rp_item_kind_e        parse_kind,
  input logic [stg_replay_pkg::RP_HDR_LEN_W-1:0] head_len,
  input logic [stg_pkg::NS_W-1:0]             head_ns,
  input logic                                 past_end,
  input logic                                 error_take,
  input stg_replay_pkg::rp_item_kind_e        error_kind,
  input logic                                 bus_in_frame,
  input logic                                 end_now,
  input logic                                 step_sequence
);
  import stg_pkg::*;
  import stg_replay_pkg::*;

  logic len_short;
  logic len_long;
  logic ns_bad;
  logic end_bad;
  logic format_taken;
  logic bus_taken;

  // The parser stops at a bad header, so the reasons of the latest one handed on belong to the
  // error that the port takes later. A step flushes and parses the same header again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_short <= 1'b0;
      len_long  <= 1'b0;
      ns_bad    <= 1'b0;
      end_bad   <= 1'b0;
    end else if (parse_give && parse_kind == RP_ITEM_FORMAT) begin
      len_short <= 32'(head_len) < RP_LEN_MIN;
      len_long  <= 32'(head_len) > RP_LEN_MAX;
      ns_bad    <= head_ns >= NS_PER_SEC;
      end_bad   <= past_end;
    end
  end

  // an error in the cycle of a stop ends the replay as stopped
  assign format_taken = error_take && !end_now && error_kind == RP_ITEM_FORMAT;
  assign bus_taken = error_take && !end_now && error_kind == RP_ITEM_BUS;

  replay_format_len_short :
  cover property (@(posedge clk) disable iff (!rst_n) format_taken && len_short && !ns_bad && !end_bad);

  replay_format_len_long :
  cover property (@(posedge clk) disable iff (!rst_n) format_taken && len_long && !ns_bad && !end_bad);

  replay_format_ns :
  cover property (@(posedge clk) disable iff (!rst_n)
    format_taken && ns_bad && !len_short && !len_long && !end_bad);

  replay_format_past_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    format_taken && end_bad && !len_short && !len_long && !ns_bad);

  replay_bus_error_header :
  cover property (@(posedge clk) disable iff (!rst_n) bus_taken && !bus_in_frame);

  replay_bus_error_frame :
  cover property (@(posedge clk) disable iff (!rst_n) bus_taken && bus_in_frame);

  replay_stop_during_step :
  cover property (@(posedge clk) disable iff (!rst_n) end_now && step_sequence);

endmodule

// the step sequence runs from the event word to the reload of the parser
bind stg_replay_port stg_replay_port_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .parse_give(item_valid && item_ready && !parse_flush && !parse_idle && !parse_load),
  .parse_kind(item.kind),
  .head_len(u_parse.head_len),
  .head_ns(u_parse.head_ns),
  .past_end(u_parse.past_end),
  .error_take(error_take),
  .error_kind(error_kind),
  .bus_in_frame(u_emit.hold_record),
  .end_now(end_now),
  .step_sequence(parse_flush)
);

module stg_replay_emit_cover (
  input logic clk,
  input logic rst_n,
  input logic anchor_valid,
  input logic anchor_move,
  input logic step_valid
);

  replay_restart_moved :
  cover property (@(posedge clk) disable iff (!rst_n) anchor_valid && anchor_move && !step_valid);

  replay_restart_kept :
  cover property (@(posedge clk) disable iff (!rst_n) anchor_valid && !anchor_move && !step_valid);

endmodule

bind stg_replay_emit stg_replay_emit_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .anchor_valid(anchor_valid),
  .anchor_move(anchor_move),
  .step_valid(step.valid)
);

module stg_replay_guard_cover (
  input logic                                           clk,
  input logic                                           rst_n,
  input stg_pkg::stg_next_t [stg_pkg::NEXT_SOURCES-1:0] sources,
  input logic                                           window_closed,
  input logic                                           waiting
);
  import stg_pkg::*;

  // the calendar source, which carries the replay's next time while the replay is active
  localparam int unsigned CAL_SOURCE = 3;

  logic [1:0] unknown_q;

  // Only the replay reports a present time of zero, which stands for a time not yet known. The
  // calendar reports at least the current word. The admission's window is two cycles behind.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unknown_q <= '0;
    end else begin
      logic [NEXT_SOURCES-1:0] present;
      for (int i = 0; i < NEXT_SOURCES; i++) begin
        present[i] = sources[i].valid;
      end
      unknown_q <= {unknown_q[0], next_first(present) == NEXT_SOURCES'(1) << CAL_SOURCE &&
                    sources[CAL_SOURCE].sched == '0};
    end
  end

  replay_unknown_holds_background :
  cover property (@(posedge clk) disable iff (!rst_n) unknown_q[1] && window_closed && waiting);

endmodule

// a background job held back in the pool while the replay's next time is unknown
bind stg_bg_admit stg_replay_guard_cover u_replay_cover (
  .clk(clk),
  .rst_n(rst_n),
  .sources(sources),
  .window_closed(build_limit_q == '0),
  .waiting(jobs != '0)
);
