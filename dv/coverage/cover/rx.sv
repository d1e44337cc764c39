module stg_rx_port_frame_cover
  import stg_pkg::*;
  import stg_rx_port_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic [WIRE_W-1:0] gmii_rxd,
  input logic [LANES-1:0]  gmii_rxc,
  input logic              idle,
  input logic              dropping,
  input logic              first_word,
  input logic              shifted,
  input logic              end_valid,
  input stg_rx_end_t       end_how
);

  localparam int unsigned PAIR_HISTORY = 4;

  logic                    term_lower;
  logic                    pair_now;
  logic [PAIR_HISTORY-1:0] pair_seen;

  // a terminate in lanes 0 to 3 and a start in lane 4 of one word at the pins
  always_comb begin
    term_lower = 1'b0;
    for (int lane = 0; lane < HALF_LANES; lane++) begin
      if (gmii_rxc[lane] && (gmii_rxd[8*lane+:8] == GMII_TERM)) begin
        term_lower = 1'b1;
      end
    end
  end

  assign pair_now = term_lower && gmii_rxc[HALF_LANES]
                    && (gmii_rxd[8*HALF_LANES+:8] == GMII_START);

  // The frame state runs a few cycles behind the pins, so the word is remembered for a while.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_seen <= '0;
    else pair_seen <= {pair_seen[PAIR_HISTORY-2:0], pair_now};
  end

  receive_start_lane4 :
  cover property (@(posedge clk) disable iff (!rst_n) first_word && shifted);

  receive_terminate_start_one_word :
  cover property (@(posedge clk) disable iff (!rst_n) first_word && shifted && |pair_seen);

  receive_limit_then_lane4_start :
  cover property (@(posedge clk) disable iff (!rst_n) dropping ##1 idle ##1 (first_word && shifted));

  receive_cut_by_control :
  cover property (@(posedge clk) disable iff (!rst_n) end_valid && end_how.code_cut);

  receive_limit_reached :
  cover property (@(posedge clk) disable iff (!rst_n) end_valid && end_how.limit);

  receive_preamble_cut :
  cover property (@(posedge clk) disable iff (!rst_n) end_valid && end_how.preamble_cut);

endmodule

bind stg_rx_port_frame stg_rx_port_frame_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .gmii_rxd(gmii_rxd),
  .gmii_rxc(gmii_rxc),
  .idle(state_q == RX_IDLE),
  .dropping(state_q == RX_DROP),
  .first_word((state_q == RX_DATA) && (index_q == '0)),
  .shifted(shifted_q),
  .end_valid(end_valid),
  .end_how(end_how)
);

module stg_rx_sig_cover
  import stg_pkg::*;
  import stg_rx_pkg::*;
  import stg_rx_port_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input stg_rx_summary_t          summary,
  input stg_rx_result_t           result,
  input logic [RX_CANDIDATES-1:0] time_rejected
);

  localparam int unsigned PENDING = 8;
  localparam int unsigned PENDING_W = $clog2(PENDING + 1);

  // signature layout as the transmit side writes it
  typedef struct packed {
    logic [15:0]      flags;
    logic [15:0]      stream;
    logic [SEQ_W-1:0] seq;
    stg_time_t        launch;
    logic [15:0]      comp;
  } sig_fields_t;

  logic                 five_now;
  logic                 six_now;
  logic [PENDING-1:0]   five_line;
  logic [PENDING-1:0]   six_line;
  logic [PENDING_W-1:0] pending;

  always_comb begin
    five_now = 1'b0;
    six_now  = 1'b0;
    for (int k = 0; k < RX_CANDIDATES; k++) begin
      sig_fields_t fields;
      fields = summary.sig[k];
      if (summary.frame.settings.cand_en[k]) begin
        five_now |= (fields.launch.sec + SEC_W'(5)) == summary.frame.arrival.word_time.sec;
        six_now  |= (fields.launch.sec + SEC_W'(6)) == summary.frame.arrival.word_time.sec;
      end
    end
  end

  // Every summary gives exactly one result, in order, so the seconds flags follow each frame in a
  // line of their own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      five_line <= '0;
      six_line  <= '0;
      pending   <= '0;
    end else begin
      logic [PENDING-1:0]   five_next;
      logic [PENDING-1:0]   six_next;
      logic [PENDING_W-1:0] count;
      five_next = five_line;
      six_next  = six_line;
      count     = pending;
      if (result.valid && (count != '0)) begin
        five_next = five_next >> 1;
        six_next  = six_next >> 1;
        count     = count - 1'b1;
      end
      if (summary.valid && (32'(count) < PENDING)) begin
        five_next[count] = five_now;
        six_next[count]  = six_now;
        count            = count + 1'b1;
      end
      five_line <= five_next;
      six_line  <= six_next;
      pending   <= count;
    end
  end

  receive_previous_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) result.signature && !result.rec.lat_valid);

  receive_time_check_rejects :
  cover property (@(posedge clk) disable iff (!rst_n) |time_rejected);

  receive_seconds_five :
  cover property (@(posedge clk) disable iff (!rst_n)
    result.valid && (pending != '0) && five_line[0] && result.signature && result.rec.lat_valid);

  receive_seconds_six_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    result.valid && (pending != '0) && six_line[0] && result.frame_class.good && !result.signature);

endmodule

// a candidate of a good frame whose fields and compensation word are right but whose time is not
bind stg_rx_sig stg_rx_sig_cover u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .summary(summary),
  .result(result),
  .time_rejected({
    cand_q[TIME_STAGES][3].fields_ok && cand_q[TIME_STAGES][3].comp_ok && !pass[3],
    cand_q[TIME_STAGES][2].fields_ok && cand_q[TIME_STAGES][2].comp_ok && !pass[2],
    cand_q[TIME_STAGES][1].fields_ok && cand_q[TIME_STAGES][1].comp_ok && !pass[1],
    cand_q[TIME_STAGES][0].fields_ok && cand_q[TIME_STAGES][0].comp_ok && !pass[0]
  } & {RX_CANDIDATES{frame_q[TIME_STAGES].valid && frame_q[TIME_STAGES].frame_class.good}})
);

module stg_rx_row_update_cover
  import stg_pkg::*;
  import stg_rx_pkg::*;
(
  input logic        clk,
  input logic        load,
  input logic        first,
  input stg_rx_row_t old_row,
  input stg_rx_rec_t rec
);

  logic [SEQ_W-1:0] diff;
  logic [SEQ_W-1:0] back;
  logic             ahead;
  logic             in_window;
  logic             update;

  // the sequence case as the per-stream rules state it
  assign diff = rec.seq - old_row.next_seq;
  assign back = ~diff;
  assign ahead = !diff[SEQ_W-1];
  assign in_window = !ahead && (back < SEQ_W'(old_row.fill));
  assign update = load && !first;

  receive_sequence_in_order :
  cover property (@(posedge clk) update && (diff == '0));

  receive_sequence_missing :
  cover property (@(posedge clk) update && ahead && (diff != '0));

  receive_sequence_reordered :
  cover property (@(posedge clk) update && in_window && !old_row.window[back[$clog2(RX_WINDOW)-1:0]]);

  receive_sequence_duplicate :
  cover property (@(posedge clk) update && in_window && old_row.window[back[$clog2(RX_WINDOW)-1:0]]);

  receive_sequence_beyond_window :
  cover property (@(posedge clk) update && !ahead && (back >= SEQ_W'(RX_WINDOW)));

  receive_sequence_below_first :
  cover property (@(posedge clk) update && !ahead && !in_window && (back < SEQ_W'(RX_WINDOW)));

  receive_sequence_wrap :
  cover property (@(posedge clk) update && ahead && (rec.seq < old_row.next_seq));

endmodule

bind stg_rx_row_update stg_rx_row_update_cover u_cover (
  .clk(clk),
  .load(load),
  .first(first),
  .old_row(old_row),
  .rec(rec)
);

module stg_rx_stream_bank_cover #(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
  localparam int unsigned ROWS = CFG.streams / 2,
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS)
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  snapshot,
  input logic                  clear,
  input logic                  issue_update,
  input logic                  update_valid,
  input logic                  update_first,
  input logic [ROW_ADDR_W-1:0] update_row,
  input logic                  copy_read
);

  logic [ROWS-1:0] updated_before;

  // a row updated before may come back first only through a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) updated_before <= '0;
    else if (update_valid) updated_before[update_row] <= 1'b1;
  end

  receive_first_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    update_valid && update_first && updated_before[update_row]);

  receive_snapshot_meets_update_same :
  cover property (@(posedge clk) disable iff (!rst_n) issue_update && snapshot);

  receive_snapshot_meets_update_next :
  cover property (@(posedge clk) disable iff (!rst_n) issue_update ##1 snapshot);

  receive_clear_meets_update_same :
  cover property (@(posedge clk) disable iff (!rst_n) issue_update && clear);

  receive_clear_meets_update_next :
  cover property (@(posedge clk) disable iff (!rst_n) issue_update ##1 clear);

  receive_read_copied_row :
  cover property (@(posedge clk) disable iff (!rst_n) copy_read);

endmodule

bind stg_rx_stream_bank stg_rx_stream_bank_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .snapshot(snapshot),
  .clear(clear),
  .issue_update(issue && !issue_op.read),
  .update_valid(op.valid && !op.read),
  .update_first(op.first),
  .update_row(op.row),
  .copy_read(op.valid && op.read && op.use_copy)
);

module stg_rx_stream_cover
  import stg_rx_pkg::*;
#(
  parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
  localparam int unsigned PORTS = CFG.ports,
  localparam int unsigned BANKS = 2
) (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   clear,
  input logic           [PORTS-1:0]             rec_valid,
  input stg_rx_rec_t    [PORTS-1:0]             rec,
  input logic           [RX_TAG_W-1:0]          now,
  input logic           [BANKS-1:0][PORTS-1:0]  head_valid,
  input stg_rx_queued_t [BANKS-1:0][PORTS-1:0]  head
);

  // longest wait of a record, which is the fourth of four that reach one bank in one cycle
  localparam int unsigned WAIT_LONGEST = 7;

  logic                 same_stream;
  logic [BANKS-1:0]     bank_full;
  logic                 waited_longest;

  always_comb begin
    same_stream = &rec_valid;
    for (int port = 1; port < PORTS; port++) begin
      same_stream &= rec[port].stream == rec[0].stream;
    end
    waited_longest = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_full[bank] = &head_valid[bank];
      for (int port = 0; port < PORTS; port++) begin
        waited_longest |= head_valid[bank][port]
                          && (32'(RX_TAG_W'(now - head[bank][port].tag)) >= WAIT_LONGEST);
      end
    end
  end

  // One port alone always fills its own queues, so these points count only with several ports.
  receive_four_ports_one_stream :
  cover property (@(posedge clk) disable iff (!rst_n) (PORTS > 1) && same_stream);

  receive_queue_deepest :
  cover property (@(posedge clk) disable iff (!rst_n) (PORTS > 1) && |bank_full);

  receive_record_wait_longest :
  cover property (@(posedge clk) disable iff (!rst_n) waited_longest);

  receive_clear_during_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) clear && (|rec_valid || |head_valid));

endmodule

bind stg_rx_stream stg_rx_stream_cover #(
  .CFG(CFG)
) u_cover (
  .clk(clk),
  .rst_n(rst_n),
  .clear(clear),
  .rec_valid(rec_valid),
  .rec(rec),
  .now(now),
  .head_valid(head_valid),
  .head(head)
);
