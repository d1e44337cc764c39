module stg_afifo #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = 2
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,

    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  localparam int unsigned DEPTH = 1 << ADDR_W;

  logic [WIDTH-1:0] mem              [DEPTH];

  logic [ ADDR_W:0] wr_bin;
  logic [ ADDR_W:0] wr_gray;
  logic [ ADDR_W:0] rd_bin;
  logic [ ADDR_W:0] rd_gray;
  logic [ ADDR_W:0] wr_gray_at_rd;
  logic [ ADDR_W:0] rd_gray_at_wr;
  logic [ ADDR_W:0] wr_bin_next;
  logic [ ADDR_W:0] rd_bin_next;
  logic             push;
  logic             pop;

  logic             rd_reset_at_wr_n;
  logic             wr_reset_at_rd_n;
  logic             wr_side_rst_n;
  logic             rd_side_rst_n;
  logic             wr_active;
  logic             rd_active;

  function automatic logic [ADDR_W:0] to_gray(logic [ADDR_W:0] value);
    return value ^ (value >> 1);
  endfunction

  // a reset of either side empties both, so neither side keeps stale pointers
  stg_reset_sync u_rd_reset_at_wr (
      .clk      (wr_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(rd_reset_at_wr_n)
  );

  stg_reset_sync u_wr_reset_at_rd (
      .clk      (rd_clk),
      .rst_n_in (wr_rst_n),
      .rst_n_out(wr_reset_at_rd_n)
  );

  assign wr_side_rst_n = wr_rst_n && rd_reset_at_wr_n;
  assign rd_side_rst_n = rd_rst_n && wr_reset_at_rd_n;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_active <= 1'b0;
    end else begin
      wr_active <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_active <= 1'b0;
    end else begin
      rd_active <= 1'b1;
    end
  end

  // write side
  assign wr_ready = wr_active && (wr_gray != {~rd_gray_at_wr[ADDR_W:ADDR_W-1], rd_gray_at_wr[ADDR_W-2:0]});
  assign push = wr_valid && wr_ready;
  assign wr_bin_next = wr_bin + (ADDR_W + 1)'(push);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin  <= '0;
      wr_gray <= '0;
    end else begin
      wr_bin  <= wr_bin_next;
      wr_gray <= to_gray(wr_bin_next);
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
      .rst_n(wr_side_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_at_wr)
  );

  // read side
  assign rd_valid = rd_active && (rd_gray != wr_gray_at_rd);
  assign pop = rd_valid && rd_ready;
  assign rd_bin_next = rd_bin + (ADDR_W + 1)'(pop);
  assign rd_data = mem[rd_bin[ADDR_W-1:0]];

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else begin
      rd_bin  <= rd_bin_next;
      rd_gray <= to_gray(rd_bin_next);
    end
  end

  stg_sync #(
      .WIDTH(ADDR_W + 1)
  ) u_wr_to_rd (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_at_rd)
  );

`ifndef SYNTHESIS
  initial begin
    assert (ADDR_W >= 2)
    else $error("stg_afifo: ADDR_W must be at least 2");
  end

  no_write_in_reset :
  assert property (@(posedge wr_clk) !wr_side_rst_n ##1 !wr_side_rst_n |-> !wr_ready)
  else $error("stg_afifo: write accepted while in reset");

  write_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else $error("stg_afifo: write pointer moved more than one gray step");

  read_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1)
  else $error("stg_afifo: read pointer moved more than one gray step");

  read_data_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ))
  else $error("stg_afifo: head changed while stalled");
`endif

endmodule
