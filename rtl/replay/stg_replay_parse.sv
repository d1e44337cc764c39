module stg_replay_parse
  import stg_pkg::*;
  import stg_replay_pkg::*;
#(
    parameter  int unsigned ROWS  = 512,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // place of the next record, loaded at an arm or a restart
    input logic                       load,
    input rp_resume_t                 load_place,
    input logic                       load_anchor,
    input logic                       flush,
    input logic                       run,
    input logic       [ RP_OFF_W-1:0] size,
    input logic       [RP_LOOP_W-1:0] loops,
    input stg_time_t                  period,

    // buffer fill and the first bus error
    input rp_row_t written_row,
    input logic    error_valid,
    input rp_row_t error_row,

    // header reads
    output logic                 read_req,
    output logic [    ROW_W-1:0] read_row,
    input  logic                 read_grant,
    input  logic                 read_valid,
    input  logic [RP_DATA_W-1:0] read_data,

    // records in capture order
    output logic     item_valid,
    output rp_item_t item,
    input  logic     item_ready,

    // loop start of the first record after a restart
    input logic      anchor_valid,
    input logic      anchor_move,
    input stg_time_t anchor_start
);

  typedef enum logic [2:0] {
    PARSE_IDLE   = 3'd0,
    PARSE_HEADER = 3'd1,
    PARSE_DATA   = 3'd2,
    PARSE_CHECK  = 3'd3,
    PARSE_LOOP   = 3'd4,
    PARSE_ANCHOR = 3'd5,
    PARSE_END    = 3'd6
  } parse_state_e;

  localparam int unsigned SLOT_BITS = RP_SLOT_BYTES * 8;

  parse_state_e                    state;
  rp_place_t                       place;
  logic                            anchor_first;
  logic                            loop_pending;
  logic                            last_pending;
  logic         [   RP_LOOP_W-1:0] loops_q;

  // next loop start, two stages behind the current one
  logic                            next_start_stage1;
  logic                            next_start_ready;
  logic         [          NS_W:0] next_ns_sum;
  logic         [       SEC_W-1:0] next_sec_sum;
  stg_time_t                       next_start;
  logic                            start_changed;

  // header fields of the record being checked
  logic         [RP_REL_SEC_W-1:0] head_sec;
  logic         [        NS_W-1:0] head_ns;
  logic         [RP_HDR_LEN_W-1:0] head_len;
  logic         [             7:0] head_flags;
  logic         [             7:0] head_sig_off;
  logic         [    RP_TAG_W-1:0] head_tag;
  logic                            head_fields_ok;
  logic         [  RP_SLOTC_W-1:0] head_slots;

  logic         [   SLOT_BITS-1:0] header;
  rp_row_t                         header_row;
  logic                            header_written;
  logic                            header_bus_error;
  logic         [      RP_OFF_W:0] record_end;
  logic                            past_end;
  logic                            loop_end;
  logic                            last_loop;
  rp_slot_t                        after_pos;
  rp_slot_t                        last_slot;
  logic                            format_error;

  assign header_row = place.pos[RP_SLOTC_W-1:2];
  assign header_written = row_before(header_row, written_row);
  assign header_bus_error = error_valid && !row_before(header_row, error_row);
  assign header = read_data[place.pos[1:0]*SLOT_BITS+:SLOT_BITS];

  assign read_req = (state == PARSE_HEADER) && run && header_written && !header_bus_error;
  assign read_row = header_row[ROW_W-1:0];

  // record checks
  assign record_end = {1'b0, place.offset} + (RP_OFF_W + 1)'({head_slots, 4'd0});
  assign past_end = record_end > {1'b0, size};
  assign loop_end = record_end == {1'b0, size};
  assign last_loop = loop_end && (loops_q != '0) && (place.loop == loops_q - 1'b1);
  assign after_pos = place.pos + head_slots;
  assign last_slot = after_pos - 1'b1;
  assign format_error = !head_fields_ok || past_end;

  // item
  always_comb begin
    item = '0;
    item.place = place;
    item.rel_sec = head_sec;
    item.rel_ns = head_ns;
    item.attr.bad_fcs = head_flags[stg_regmap_pkg::RH_FLAG_BAD_FCS];
    item.attr.ts_flag = head_flags[stg_regmap_pkg::RH_FLAG_TS];
    item.attr.sig_en = head_flags[stg_regmap_pkg::RH_FLAG_SIG];
    item.attr.sig_off = {head_sig_off[SIG_OFF_W-1:1], 1'b0};
    item.attr.len = LEN_W'(head_len);
    item.attr.tag = head_tag;
    item.end_row = last_slot[RP_SLOTC_W-1:2] + 1'b1;
    item.loop_end = loop_end;
    item.last_loop = last_loop;
    item.anchor = anchor_first;
    if (loop_end) begin
      item.next_pos = {after_pos[RP_SLOTC_W-1:2] + (after_pos[1:0] != 2'd0), 2'd0};
      item.next_offset = '0;
    end else begin
      item.next_pos = after_pos;
      item.next_offset = record_end[RP_OFF_W-1:0];
    end
    if (state == PARSE_HEADER) begin
      item.kind = RP_ITEM_BUS;
    end else if (format_error) begin
      item.kind = RP_ITEM_FORMAT;
    end else begin
      item.kind = RP_ITEM_RECORD;
    end
  end

  assign item_valid = (state == PARSE_CHECK) || (state == PARSE_HEADER && run && header_bus_error);

  // walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= PARSE_IDLE;
      place         <= '0;
      anchor_first  <= 1'b0;
      loop_pending  <= 1'b0;
      last_pending  <= 1'b0;
      loops_q       <= '0;
      start_changed <= 1'b0;
    end else if (flush) begin
      state         <= PARSE_IDLE;
      start_changed <= 1'b0;
    end else if (load) begin
      place         <= load_place.place;
      anchor_first  <= load_anchor;
      loop_pending  <= 1'b0;
      last_pending  <= 1'b0;
      loops_q       <= loops;
      start_changed <= 1'b1;
      if (loops != '0 && !load_place.next_loop && load_place.place.loop >= loops) begin
        state <= PARSE_END;
      end else if (load_place.next_loop) begin
        state <= PARSE_LOOP;
      end else begin
        state <= PARSE_HEADER;
      end
    end else begin
      start_changed <= 1'b0;
      case (state)
        PARSE_HEADER: begin
          if (item_valid && item_ready) begin
            state <= PARSE_END;
          end else if (read_grant) begin
            state <= PARSE_DATA;
          end
        end

        PARSE_DATA: begin
          if (read_valid) begin
            state <= PARSE_CHECK;
          end
        end

        PARSE_CHECK: begin
          if (item_ready) begin
            anchor_first <= 1'b0;
            place.pos <= item.next_pos;
            place.offset <= item.next_offset;
            if (format_error) begin
              state <= PARSE_END;
            end else if (anchor_first) begin
              loop_pending <= loop_end;
              last_pending <= last_loop;
              state <= PARSE_ANCHOR;
            end else if (last_loop) begin
              state <= PARSE_END;
            end else if (loop_end) begin
              state <= PARSE_LOOP;
            end else begin
              state <= PARSE_HEADER;
            end
          end
        end

        PARSE_ANCHOR: begin
          if (anchor_valid) begin
            if (anchor_move) begin
              place.start   <= anchor_start;
              start_changed <= 1'b1;
            end
            if (last_pending) begin
              state <= PARSE_END;
            end else if (loop_pending) begin
              state <= PARSE_LOOP;
            end else begin
              state <= PARSE_HEADER;
            end
          end
        end

        PARSE_LOOP: begin
          if (next_start_ready && !start_changed) begin
            place.start   <= next_start;
            place.loop    <= place.loop + 1'b1;
            start_changed <= 1'b1;
            if (loops_q != '0 && place.loop + 1'b1 >= loops_q) begin
              state <= PARSE_END;
            end else begin
              state <= PARSE_HEADER;
            end
          end
        end

        default: ;
      endcase
    end
  end

  // header fields, taken as the read returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_sec       <= '0;
      head_ns        <= '0;
      head_len       <= '0;
      head_flags     <= '0;
      head_sig_off   <= '0;
      head_tag       <= '0;
      head_fields_ok <= 1'b0;
      head_slots     <= '0;
    end else if (state == PARSE_DATA && read_valid) begin
      head_sec <= header[stg_regmap_pkg::RH_SEC*8+:RP_REL_SEC_W];
      head_ns <= header[stg_regmap_pkg::RH_NS*8+:NS_W];
      head_len <= header[stg_regmap_pkg::RH_LEN*8+:RP_HDR_LEN_W];
      head_flags <= header[stg_regmap_pkg::RH_FLAGS*8+:8];
      head_sig_off <= header[stg_regmap_pkg::RH_SIG_OFF*8+:8];
      head_tag <= header[stg_regmap_pkg::RH_TAG*8+:RP_TAG_W];
      head_fields_ok <= (header[stg_regmap_pkg::RH_LEN*8+:RP_HDR_LEN_W] >= RP_HDR_LEN_W'(RP_LEN_MIN))
          && (header[stg_regmap_pkg::RH_LEN*8+:RP_HDR_LEN_W] <= RP_HDR_LEN_W'(RP_LEN_MAX))
          && (header[stg_regmap_pkg::RH_NS*8+:NS_W] < NS_PER_SEC);
      head_slots <= RP_SLOTC_W'(1) + RP_SLOTC_W'(
          (17'(header[stg_regmap_pkg::RH_LEN*8+:RP_HDR_LEN_W]) + 17'd11) >> 4);
    end
  end

  // next loop start, one normalized add a loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_start_stage1 <= 1'b0;
      next_start_ready  <= 1'b0;
      next_ns_sum       <= '0;
      next_sec_sum      <= '0;
      next_start        <= '0;
    end else begin
      next_start_stage1 <= !start_changed && !load;
      next_start_ready  <= next_start_stage1 && !start_changed && !load;
      next_ns_sum       <= {1'b0, place.start.ns} + {1'b0, period.ns};
      next_sec_sum      <= wide_add(place.start.sec, period.sec[RP_WORD_W-1:0], 1'b0);
      if (next_ns_sum >= {1'b0, NS_PER_SEC}) begin
        next_start.ns  <= NS_W'(next_ns_sum - {1'b0, NS_PER_SEC});
        next_start.sec <= sec_inc(next_sec_sum);
      end else begin
        next_start.ns  <= next_ns_sum[NS_W-1:0];
        next_start.sec <= next_sec_sum;
      end
    end
  end

  // the length is checked on all its bits and kept on LEN_W, the offset is even
  logic unused_bits;
  assign unused_bits = ^{head_len[RP_HDR_LEN_W-1:LEN_W], head_sig_off[0], last_slot[1:0]};

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  read_only_when_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> read_req)
  else $error("stg_replay_parse: grant without a request");

  item_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == PARSE_CHECK && !item_ready && !flush && !load |=> item_valid && $stable(
      item
  ))
  else $error("stg_replay_parse: item changed while stalled");

  record_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == PARSE_CHECK && head_fields_ok |-> 32'(head_slots) <= 1 + (RP_LEN_MAX + 11) / 16)
  else $error("stg_replay_parse: %0d slots in a record", head_slots);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
