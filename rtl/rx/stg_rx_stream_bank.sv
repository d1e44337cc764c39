module stg_rx_stream_bank #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned ROWS = CFG.streams / 2,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS),
    localparam int unsigned WORD_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                            slot,
    input logic [stg_rx_pkg::RX_TAG_W-1:0] now,

    input  logic                       [PORTS-1:0] head_valid,
    input  stg_rx_pkg::stg_rx_queued_t [PORTS-1:0] head,
    output logic                       [PORTS-1:0] pop,

    input logic snapshot,
    input logic clear,

    input  logic                  read_valid,
    input  logic [ROW_ADDR_W-1:0] read_row,
    input  logic [    WORD_W-1:0] read_word,
    output logic                  read_taken,

    output logic                                read_done,
    output logic [stg_rx_pkg::RX_COUNTER_W-1:0] read_value
);

  import stg_pkg::*;
  import stg_rx_pkg::*;

  localparam int unsigned ROW_W = $bits(stg_rx_row_t);
  localparam int unsigned FIGURES_W = $bits(stg_rx_figures_t);

  // The old-row select is kept in one register per 16 bits of the row to limit its fan-out.
  localparam int unsigned SELECT_GROUP = 16;
  localparam int unsigned SELECT_COPIES = (ROW_W + SELECT_GROUP - 1) / SELECT_GROUP;

  // figure words of the register window, eight bytes each
  localparam logic [WORD_W-1:0] WORD_FRAMES = 4'd0;
  localparam logic [WORD_W-1:0] WORD_BYTES = 4'd1;
  localparam logic [WORD_W-1:0] WORD_LATE = 4'd2;
  localparam logic [WORD_W-1:0] WORD_LOST = 4'd3;
  localparam logic [WORD_W-1:0] WORD_REORDERED = 4'd4;
  localparam logic [WORD_W-1:0] WORD_DUPLICATE = 4'd5;
  localparam logic [WORD_W-1:0] WORD_BEYOND = 4'd6;
  localparam logic [WORD_W-1:0] WORD_LAT_BOUNDS = 4'd7;
  localparam logic [WORD_W-1:0] WORD_LAT_SUM = 4'd8;
  localparam logic [WORD_W-1:0] WORD_LAT_COUNT = 4'd9;

  typedef struct packed {
    logic                  valid;
    logic                  read;
    logic [ROW_ADDR_W-1:0] row;
    logic [WORD_W-1:0]     word;
    stg_rx_rec_t           rec;
  } issue_t;

  typedef struct packed {
    logic                     valid;
    logic                     read;
    logic [ROW_ADDR_W-1:0]    row;
    logic [WORD_W-1:0]        word;
    stg_rx_rec_t              rec;
    logic                     first;
    logic                     copy;
    logic                     use_copy;
    logic                     bypass;
    logic [SELECT_COPIES-1:0] take_live;
    logic [SELECT_COPIES-1:0] take_write;
  } op_t;


  logic            [       PORTS-1:0]               eligible;
  logic            [       PORTS-1:0][RX_TAG_W-1:0] age;
  logic                                             found;
  logic            [       PORTS-1:0]               pick;
  logic            [    RX_TAG_W-1:0]               pick_age;
  stg_rx_rec_t                                      pick_rec;

  issue_t                                           issue_op;
  logic                                             issue;
  logic                                             seen_now;
  logic                                             copied_now;
  logic            [        ROWS-1:0]               seen;
  logic            [        ROWS-1:0]               copied;
  logic                                             bypass_next;

  op_t                                              op;
  logic                                             update_valid;
  logic            [  ROW_ADDR_W-1:0]               update_row;
  logic                                             update_copy;

  stg_rx_row_t                                      live_rdata;
  stg_rx_figures_t                                  copy_rdata;
  stg_rx_row_t                                      old_row;
  stg_rx_figures_t                                  copy_row;
  stg_rx_figures_t                                  read_figures;
  logic            [RX_COUNTER_W-1:0]               read_figure;
  stg_rx_figures_t                                  prior;
  stg_rx_row_t                                      updated;

  logic                                             write_pending;
  logic                                             write_copy;
  stg_rx_row_t                                      write_new;
  stg_rx_figures_t                                  write_old;

  logic                                             next_valid;
  logic            [  ROW_ADDR_W-1:0]               next_row;
  logic                                             live_en;
  logic            [  ROW_ADDR_W-1:0]               live_addr;
  logic                                             copy_en;
  logic                                             copy_write;
  logic            [  ROW_ADDR_W-1:0]               copy_addr;

  // oldest head first, the lower port on a tie
  always_comb begin
    found = 1'b0;
    pick = '0;
    pick_age = '0;
    pick_rec = head[0].rec;
    for (int port = 0; port < PORTS; port++) begin
      age[port] = now - head[port].tag;
      eligible[port] = head_valid[port] && !slot;
      if (eligible[port] && (!found || (age[port] > pick_age))) begin
        found = 1'b1;
        pick = '0;
        pick[port] = 1'b1;
        pick_age = age[port];
        pick_rec = head[port].rec;
      end
    end
  end

  assign pop = pick;
  assign read_taken = !slot && !found && read_valid;
  assign next_valid = found || read_valid;
  assign next_row = found ? pick_rec.stream[ROW_ADDR_W:1] : read_row;

  // issue register, loaded in the cycle before the slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_op <= '0;
    end else if (!slot) begin
      issue_op.valid <= next_valid;
      issue_op.read  <= !found;
      issue_op.row   <= next_row;
      issue_op.word  <= read_word;
      issue_op.rec   <= pick_rec;
    end else begin
      issue_op.valid <= 1'b0;
    end
  end

  assign issue = slot && issue_op.valid;

  // A snapshot or a clear in the issue cycle comes first, so the operation sees the flags as it
  // leaves them.
  assign seen_now = seen[issue_op.row] && !clear;
  assign copied_now = copied[issue_op.row] && !snapshot && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen   <= '0;
      copied <= '0;
    end else begin
      if (clear) begin
        seen <= '0;
      end
      if (clear || snapshot) begin
        copied <= '0;
      end
      if (issue && !issue_op.read) begin
        seen[issue_op.row]   <= 1'b1;
        copied[issue_op.row] <= 1'b1;
      end
    end
  end

  // The update ahead of this one is in the write register when this one reads its row, and the
  // compare is made a cycle early to keep it off the read path.
  assign bypass_next = update_valid && (update_row == issue_op.row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op <= '0;
    end else begin
      op.valid <= issue;
      if (issue) begin
        op.read <= issue_op.read;
        op.row <= issue_op.row;
        op.word <= issue_op.word;
        op.rec <= issue_op.rec;
        op.first <= !seen_now;
        op.copy <= !issue_op.read && !copied_now;
        op.use_copy <= issue_op.read && copied_now;
        op.bypass <= bypass_next;
        op.take_live <= {SELECT_COPIES{seen_now && !bypass_next}};
        op.take_write <= {SELECT_COPIES{seen_now && bypass_next}};
      end
    end
  end

  // old row, masked by the seen flag
  always_comb begin
    for (int index = 0; index < ROW_W; index++) begin
      old_row[index] = (live_rdata[index] && op.take_live[index/SELECT_GROUP])
          || (write_new[index] && op.take_write[index/SELECT_GROUP]);
    end
    copy_row = (op.bypass && write_copy) ? write_old : copy_rdata;
  end

  stg_rx_row_update u_update (
      .clk    (clk),
      .load   (op.valid && !op.read),
      .first  (op.first),
      .old_row(old_row),
      .rec    (op.rec),
      .prior  (prior),
      .updated(updated)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
      update_row   <= '0;
      update_copy  <= 1'b0;
    end else begin
      update_valid <= op.valid && !op.read;
      if (op.valid && !op.read) begin
        update_row  <= op.row;
        update_copy <= op.copy;
      end
    end
  end

  // host read answer
  always_comb begin
    read_figures = op.use_copy ? copy_row : old_row.figures;
    case (op.word)
      WORD_FRAMES: read_figure = read_figures.frames;
      WORD_BYTES: read_figure = read_figures.bytes;
      WORD_LATE: read_figure = read_figures.late;
      WORD_LOST: read_figure = read_figures.lost;
      WORD_REORDERED: read_figure = read_figures.reordered;
      WORD_DUPLICATE: read_figure = read_figures.duplicate;
      WORD_BEYOND: read_figure = read_figures.beyond;
      WORD_LAT_BOUNDS: read_figure = {read_figures.lat_max, read_figures.lat_min};
      WORD_LAT_SUM: read_figure = read_figures.lat_sum;
      WORD_LAT_COUNT: read_figure = read_figures.lat_count;
      default: read_figure = RX_COUNTER_W'(read_figures.jitter);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done  <= 1'b0;
      read_value <= '0;
    end else begin
      read_done <= op.valid && op.read;
      if (op.valid && op.read) begin
        read_value <= read_figure;
      end
    end
  end

  // write register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
      write_copy <= 1'b0;
    end else begin
      write_pending <= update_valid;
      if (update_valid) begin
        write_copy <= update_copy;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      write_new <= updated;
      write_old <= prior;
    end
  end

  // Memory controls are registered a cycle ahead, so that each macro pin is driven straight
  // from a flop. A write follows a slot and an issue follows a cycle outside it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_en <= 1'b0;
      live_addr <= '0;
      copy_en <= 1'b0;
      copy_write <= 1'b0;
      copy_addr <= '0;
    end else if (slot) begin
      live_en <= update_valid;
      live_addr <= update_row;
      copy_en <= update_valid && update_copy;
      copy_write <= update_valid && update_copy;
      copy_addr <= update_row;
    end else begin
      live_en <= next_valid;
      live_addr <= next_row;
      copy_en <= !found && read_valid;
      copy_write <= 1'b0;
      copy_addr <= next_row;
    end
  end

  stg_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_live (
      .clk  (clk),
      .en   (live_en),
      .we   (write_pending),
      .addr (live_addr),
      .wdata(write_new),
      .rdata(live_rdata)
  );

  stg_ram_sp #(
      .WIDTH(FIGURES_W),
      .DEPTH(ROWS)
  ) u_copy (
      .clk  (clk),
      .en   (copy_en),
      .we   (copy_write),
      .addr (copy_addr),
      .wdata(write_old),
      .rdata(copy_rdata)
  );

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  write_off_slot :
  assert property (@(posedge clk) disable iff (!rst_n) write_pending |-> !slot)
  else $error("stg_rx_stream_bank: write collides with an issue slot");

  one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick))
  else $error("stg_rx_stream_bank: two records picked at once");

  for (genvar port = 0; port < PORTS; port++) begin : g_order
    oldest_first :
    assert property (@(posedge clk) disable iff (!rst_n) pick[port] |-> (age[port] == pick_age))
    else $error("stg_rx_stream_bank: record of port %0d picked out of order", port);

    for (genvar other = 0; other < PORTS; other++) begin : g_other
      if (other != port) begin : g_pair
        no_older_waiting :
        assert property (@(posedge clk) disable iff (!rst_n)
          pick[port] && eligible[other] |-> (age[other] < age[port])
            || ((age[other] == age[port]) && (other > port)))
        else
          $error(
              "stg_rx_stream_bank: port %0d passed over an older record of port %0d", other, port
          );
      end
    end
  end

  read_not_on_record :
  assert property (@(posedge clk) disable iff (!rst_n) read_taken |-> !(|head_valid))
  else $error("stg_rx_stream_bank: host read took a slot a record was waiting for");

  live_port_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_en == (issue || write_pending)) && (!live_en
        || (live_addr == (write_pending ? $past(
      update_row
  ) : issue_op.row))))
  else $error("stg_rx_stream_bank: live memory control out of step");

  copy_port_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (copy_en == ((issue && issue_op.read) || (write_pending && write_copy)))
        && (copy_write == (write_pending && write_copy)) && (!copy_en
        || (copy_addr == (write_pending ? $past(
      update_row
  ) : issue_op.row))))
  else $error("stg_rx_stream_bank: copy memory control out of step");

  old_row_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    op.valid |-> (op.take_live == {SELECT_COPIES{op.take_live[0]}})
        && (op.take_write == {SELECT_COPIES{op.take_write[0]}})
        && ((op.take_live[0] || op.take_write[0]) == !op.first)
        && (op.take_write[0] == (op.bypass && !op.first)))
  else $error("stg_rx_stream_bank: old-row select copies disagree");

  copy_read_was_written :
  assert property (@(posedge clk) disable iff (!rst_n) op.valid && op.use_copy |-> !op.first)
  else $error("stg_rx_stream_bank: copy read of a row never updated");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
