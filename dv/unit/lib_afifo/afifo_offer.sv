module afifo_offer #(
  parameter real WR_PERIOD = 10.0,
  parameter real RD_PERIOD = 2.56,
  parameter int unsigned DOWN_CYCLES = 8,
  parameter int CASES = 160
) (
  output logic done,
  output int   errors
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WIDTH = 32;
  localparam logic [1:0] WR_DOWN = 2'b00;
  localparam logic [1:0] WR_OFFER = 2'b01;
  localparam logic [1:0] RD_RUN = 2'b11;

  logic wr_clk;
  logic wr_rst_n;
  logic wr_valid;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic wr_up;
  logic rd_clk;
  logic rd_rst_n;
  logic rd_valid;
  logic rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic rd_up;

  stg_afifo #(
    .WIDTH      (WIDTH),
    .ADDR_W     (2),
    .DOWN_CYCLES(DOWN_CYCLES)
  ) u_dut (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .wr_up   (wr_up),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .rd_up   (rd_up)
  );

  int unsigned next_tag;
  int unsigned expected_tag;
  int unsigned first_after_reset;
  int withdrawn_runs;
  bit watching;

  initial begin
    wr_clk = 1'b0;
    rd_clk = 1'b0;
    fork
      forever #(WR_PERIOD / 2) wr_clk = ~wr_clk;
      begin
        #(RD_PERIOD * $urandom_range(999) / 1000.0);
        forever #(RD_PERIOD / 2) rd_clk = ~rd_clk;
      end
    join_none
  end

  // writer offers a new tag in every cycle out of reset
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      if (wr_valid && wr_ready) begin
        next_tag++;
      end
      wr_valid <= 1'b1;
      wr_data <= next_tag;
    end
  end

  // Items pushed before the last write reset may be lost, later ones may not, and none may come
  // twice or out of order.
  always @(posedge rd_clk) begin
    if (rd_valid && rd_ready) begin
      if (rd_data < expected_tag) begin
        errors++;
        $error("afifo offer %0.2f/%0.2f: item %0d repeated or out of order", WR_PERIOD, RD_PERIOD,
               rd_data);
      end else if (rd_data > expected_tag && rd_data > first_after_reset) begin
        errors++;
        $error("afifo offer %0.2f/%0.2f: items %0d to %0d lost", WR_PERIOD, RD_PERIOD,
               expected_tag > first_after_reset ? expected_tag : first_after_reset, rd_data - 1);
      end
      expected_tag = rd_data + 1;
    end
  end

  // the case is met when the read side runs on the offer that the reset withdrew
  always @(posedge rd_clk) begin
    if (watching && u_dut.rd_state == RD_RUN && u_dut.wr_state == WR_DOWN) begin
      withdrawn_runs++;
      watching = 1'b0;
    end
  end

  task automatic write_reset(int edges);
    wr_rst_n = 1'b0;
    repeat (edges) @(posedge wr_clk);
    #1ps;
    first_after_reset = next_tag;
    wr_rst_n = 1'b1;
  endtask

  initial begin
    realtime slow;
    done = 1'b0;
    errors = 0;
    next_tag = 0;
    expected_tag = 0;
    first_after_reset = 0;
    withdrawn_runs = 0;
    watching = 1'b0;
    wr_data = '0;
    rd_ready = 1'b1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    slow = (WR_PERIOD > RD_PERIOD) ? WR_PERIOD : RD_PERIOD;
    #(slow * 4);
    @(posedge rd_clk);
    #1ps rd_rst_n = 1'b1;
    @(posedge wr_clk);
    #1ps;
    write_reset(1);

    for (int i = 0; i < CASES; i++) begin
      // a write reset of one or two edges, just after the read side has taken a new offer
      wait (u_dut.wr_state == WR_OFFER);
      while (u_dut.u_offer_to_rd.chain[0] !== 1'b1) begin
        @(posedge rd_clk);
        #1ps;
      end
      #(WR_PERIOD * $urandom_range(999) / 1000.0);
      watching = 1'b1;
      write_reset($urandom_range(2, 1));

      // the crossing comes up again and carries every item pushed after the release
      #(slow * (DOWN_CYCLES + 40));
      watching = 1'b0;
      if (!(wr_up && rd_up)) begin
        errors++;
        $error("afifo offer %0.2f/%0.2f: crossing still down after case %0d", WR_PERIOD,
               RD_PERIOD, i);
      end
      if (expected_tag < first_after_reset + 4) begin
        errors++;
        $error("afifo offer %0.2f/%0.2f: only %0d items after case %0d", WR_PERIOD, RD_PERIOD,
               expected_tag - first_after_reset, i);
      end
      write_reset($urandom_range(4, 1));
      if (errors > 10) break;
    end

    if (withdrawn_runs == 0) begin
      errors++;
      $error("afifo offer %0.2f/%0.2f: the read side never ran on a withdrawn offer", WR_PERIOD,
             RD_PERIOD);
    end
    $display("afifo offer: write period %0.2f ns, read period %0.2f ns, %0d cases, %0d ran on a withdrawn offer, %0d items",
             WR_PERIOD, RD_PERIOD, CASES, withdrawn_runs, expected_tag);
    done = 1'b1;
  end

endmodule
