module stg_afifo #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned ADDR_W      = 2,
    // write cycles that cover four read clock periods and three write clock periods
    parameter int unsigned DOWN_CYCLES = 32
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_up,

    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_up
);

  localparam int unsigned DEPTH = 1 << ADDR_W;

  // The read side's state bits, and the offer bit of the write side, are seen by the other side.
  // Every transition but a reset moves one bit.
  typedef enum logic [1:0] {
    WR_DOWN  = 2'b00,
    WR_OFFER = 2'b01,
    WR_RUN   = 2'b11
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_WAIT = 2'b00,
    RD_IDLE = 2'b01,
    RD_RUN  = 2'b11
  } rd_state_e;

  localparam int unsigned WR_OFFER_BIT = 0;
  localparam int unsigned DOWN_W = $clog2(DOWN_CYCLES + 1);

  logic      [ WIDTH-1:0] mem            [DEPTH];

  wr_state_e              wr_state;
  rd_state_e              rd_state;
  logic                   offer_at_rd;
  logic      [       1:0] rd_state_at_wr;
  logic      [DOWN_W-1:0] down_count;
  logic                   down_done;
  logic                   wr_clear;
  logic                   rd_clear;

  logic      [  ADDR_W:0] wr_bin;
  logic      [  ADDR_W:0] wr_gray;
  logic      [  ADDR_W:0] rd_bin;
  logic      [  ADDR_W:0] rd_gray;
  logic      [  ADDR_W:0] wr_gray_at_rd;
  logic      [  ADDR_W:0] rd_gray_at_wr;
  logic      [  ADDR_W:0] wr_gray_now;
  logic      [  ADDR_W:0] rd_gray_now;
  logic                   push;
  logic                   pop;

  function automatic logic [ADDR_W:0] to_gray(logic [ADDR_W:0] value);
    return value ^ (value >> 1);
  endfunction

  // Each side is reset by its own reset alone and sees the other side only through synchronizers.
  // The read side becomes idle once it has seen the offer low, and runs on an offer seen after
  // that with the write pointer at zero. The write side, after its down time, offers once it sees
  // the read side idle, and runs once it sees it run with the read pointer at zero. Both
  // synchronizers reset to the running value, so that a side leaving reset first waits for the
  // real state of the other.
  stg_sync #(
      .WIDTH(2),
      .RESET_VALUE(RD_RUN)
  ) u_state_to_wr (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_state),
      .q    (rd_state_at_wr)
  );

  stg_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_offer_to_rd (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_state[WR_OFFER_BIT]),
      .q    (offer_at_rd)
  );

  // The write side stays down long enough for the read side to see its offer low and for its
  // answer to come back. A read state seen earlier may answer an older offer.
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      down_count <= '0;
    end else if (wr_state != WR_DOWN) begin
      down_count <= '0;
    end else if (!down_done) begin
      down_count <= down_count + 1'b1;
    end
  end

  assign down_done = (32'(down_count) >= DOWN_CYCLES);

  // write side handshake
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_state <= WR_DOWN;
    end else begin
      case (wr_state)
        WR_DOWN: begin
          if (down_done && (rd_state_at_wr == RD_IDLE)) begin
            wr_state <= WR_OFFER;
          end
        end
        WR_OFFER: begin
          if ((rd_state_at_wr == RD_RUN) && (rd_gray_at_wr == '0)) begin
            wr_state <= WR_RUN;
          end else if (rd_state_at_wr == RD_WAIT) begin
            wr_state <= WR_DOWN;
          end
        end
        WR_RUN: begin
          if (rd_state_at_wr != RD_RUN) begin
            wr_state <= WR_DOWN;
          end
        end
        default: begin
          wr_state <= WR_DOWN;
        end
      endcase
    end
  end

  // the read side is idle, so it reads the write pointer only to see it at zero
  assign wr_clear = (wr_state == WR_DOWN) && down_done && (rd_state_at_wr == RD_IDLE);

  // write side
  assign wr_gray_now = to_gray(wr_bin);
  assign wr_up = (wr_state == WR_RUN) && (rd_state_at_wr == RD_RUN);
  assign wr_ready = wr_up
      && (wr_gray_now != {~rd_gray_at_wr[ADDR_W:ADDR_W-1], rd_gray_at_wr[ADDR_W-2:0]});
  assign push = wr_valid && wr_ready;

  // The pointers have no asynchronous reset: they are cleared once the other side has stopped
  // reading them. The gray pointer follows the binary one a cycle later and only while the side
  // runs, so an entry written at the edge of a reset is never shown to the read side.
  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_bin  <= '0;
      wr_gray <= '0;
    end else begin
      wr_bin <= wr_bin + (ADDR_W + 1)'(push);
      if (wr_state == WR_RUN) begin
        wr_gray <= wr_gray_now;
      end
    end
  end

  always_ff @(posedge wr_clk) begin
    if (push) begin
      mem[wr_bin[ADDR_W-1:0]] <= wr_data;
    end
  end

  stg_sync #(
      .WIDTH(ADDR_W + 1)
  ) u_rd_to_wr (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_at_wr)
  );

  // read side handshake
  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_state <= RD_WAIT;
    end else begin
      case (rd_state)
        RD_WAIT: begin
          if (!offer_at_rd) begin
            rd_state <= RD_IDLE;
          end
        end
        RD_IDLE: begin
          if (offer_at_rd && (wr_gray_at_rd == '0)) begin
            rd_state <= RD_RUN;
          end
        end
        RD_RUN: begin
          if (!offer_at_rd) begin
            rd_state <= RD_IDLE;
          end
        end
        default: begin
          rd_state <= RD_WAIT;
        end
      endcase
    end
  end

  // the write side no longer offers, so it reads the read pointer only to see it at zero
  assign rd_clear = !offer_at_rd;

  // read side
  assign rd_gray_now = to_gray(rd_bin);
  assign rd_up = (rd_state == RD_RUN) && offer_at_rd;
  assign rd_valid = rd_up && (rd_gray_now != wr_gray_at_rd);
  assign pop = rd_valid && rd_ready;
  assign rd_data = mem[rd_bin[ADDR_W-1:0]];

  always_ff @(posedge rd_clk) begin
    if (rd_clear) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else begin
      rd_bin <= rd_bin + (ADDR_W + 1)'(pop);
      if (rd_state == RD_RUN) begin
        rd_gray <= rd_gray_now;
      end
    end
  end

  stg_sync #(
      .WIDTH(ADDR_W + 1)
  ) u_wr_to_rd (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_at_rd)
  );

`ifndef SYNTHESIS
  initial begin
    assert (ADDR_W >= 2)
    else $error("stg_afifo: ADDR_W must be at least 2");
  end

  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  no_write_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !wr_ready)
  else $error("stg_afifo: write accepted while in reset");

  no_read_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |-> !rd_valid)
  else $error("stg_afifo: read offered while in reset");

  write_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $past(
      wr_state != WR_DOWN
  ) |-> $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else $error("stg_afifo: write pointer moved more than one gray step");

  read_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $past(
      (rd_state != RD_WAIT) && !rd_clear
  ) |-> $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1)
  else $error("stg_afifo: read pointer moved more than one gray step");

  pointers_zero_on_offer :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    (wr_state == WR_OFFER) |-> (wr_bin == '0) && (wr_gray == '0))
  else $error("stg_afifo: write side offered with its pointer not at zero");

  pointers_zero_when_idle :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    (rd_state == RD_IDLE) |-> (rd_bin == '0) && (rd_gray == '0))
  else $error("stg_afifo: read side idle with its pointer not at zero");

  read_data_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid && !rd_ready |=> !rd_up || (rd_valid && $stable(
      rd_data
  )))
  else $error("stg_afifo: head changed while stalled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
