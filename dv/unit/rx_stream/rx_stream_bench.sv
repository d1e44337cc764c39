// testbench arithmetic mixes int, longint and packed fields on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module rx_stream_bench #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL
) ();
  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_rx_pkg::*;
  import stg_rx_ref_pkg::*;

  localparam int P = CFG.ports;
  localparam int S = CFG.streams;
  localparam int RESPONSE_LIMIT = REG_TIMEOUT;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int STUB_DELAY = 3;
  localparam int REC_LATENCY = RX_REC_LATENCY;

  logic clk;
  logic rst_n;
  stg_reg_req_t reg_req;
  stg_reg_rsp_t dut_rsp;
  stg_reg_rsp_t stub_rsp;
  stg_reg_rsp_t reg_rsp;
  logic clear;
  logic [P-1:0] rec_valid;
  stg_rx_rec_t [P-1:0] rec;

  stg_rx_stream #(
      .CFG(CFG)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_req  (reg_req),
      .reg_rsp  (dut_rsp),
      .clear    (clear),
      .rec_valid(rec_valid),
      .rec      (rec)
  );

  assign reg_rsp = dut_rsp | stub_rsp;

  stg_rx_ref model;
  int errors = 0;
  int checks = 0;
  longint edges = 0;
  longint records_sent = 0;
  int worst_response = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > WATCHDOG_CYCLES) begin
      $error("watchdog: test did not finish");
      $finish;
    end
  end

  // the edge at which values driven now are sampled
  function automatic longint next_edge();
    return edges + 1;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  // address ownership: the stream unit, another unit, or either (an index past the build)
  typedef enum {
    OWN_DUT,
    OWN_OTHER,
    OWN_EITHER
  } owner_e;

  function automatic owner_e owner(logic [21:0] addr);
    if (addr >= WIN_RX_STRM_BASE && addr < WIN_RX_STRM_BASE + WIN_RX_STRM_SIZE) return OWN_DUT;
    if (addr >= WIN_RX_BASE + R_CLEAR && addr < WIN_RX_BASE + WIN_RX_SIZE) return OWN_DUT;
    if (addr >= WIN_RX_BASE && addr < WIN_RX_BASE + R_CLEAR)
      return (addr - WIN_RX_BASE) / RX_PORT_STRIDE < P ? OWN_OTHER : OWN_EITHER;
    return OWN_OTHER;
  endfunction

  // stand-in for the units beside the stream unit: the statistics snapshot and the ports
  stg_reg_req_t stub_queue[$];
  longint stub_due[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stub_rsp <= '0;
      stub_queue.delete();
      stub_due.delete();
    end else begin
      stub_rsp <= '0;
      if (reg_req.valid && owner(reg_req.addr) == OWN_OTHER) begin
        stub_queue.push_back(reg_req);
        stub_due.push_back(edges + STUB_DELAY);
      end
      if (stub_due.size() > 0 && stub_due[0] <= edges) begin
        stub_rsp.valid <= 1'b1;
        stub_rsp.error <= 1'b0;
        stub_rsp.rdata <= '0;
        void'(stub_queue.pop_front());
        void'(stub_due.pop_front());
      end
    end
  end

  // the stream unit answers its own requests only, once each
  int dut_outstanding = 0;
  always @(posedge clk) begin
    if (!rst_n) dut_outstanding = 0;
    else begin
      if (reg_req.valid && owner(reg_req.addr) != OWN_OTHER) dut_outstanding++;
      if (dut_rsp.valid) begin
        if (dut_outstanding == 0) fail("stream unit answered a request it does not own");
        else dut_outstanding--;
      end
      if (dut_rsp.valid && stub_rsp.valid) fail("two units answered in one cycle");
    end
    if (!rst_n && dut_rsp.valid) fail("stream unit answered in reset");
  end

  // clear pulses: each R_CLEAR write gives one within the cut band, and nothing else does
  longint clear_writes[$];
  int clear_pulses = 0;
  logic clear_before = 1'b0;
  longint reset_release_edge = 0;
  always @(posedge clk) begin
    if (rst_n && clear && !clear_before) begin
      clear_pulses++;
      if (edges + 1 - reset_release_edge <= RX_CUT_BAND && clear_writes.size() == 0)
        ;
      else if (clear_writes.size() == 0 || edges + 1 - clear_writes[0] > RX_CUT_BAND)
        fail($sformatf("clear raised at edge %0d without an R_CLEAR write", edges + 1));
      else void'(clear_writes.pop_front());
    end
    clear_before <= rst_n ? clear : 1'b0;
    if (clear_writes.size() > 0 && edges + 1 - clear_writes[0] > RX_CUT_BAND) begin
      fail($sformatf("no clear pulse after the R_CLEAR write at edge %0d", clear_writes[0]));
      void'(clear_writes.pop_front());
    end
  end

  // register bus, one request at a time
  task automatic access(input bit write, input logic [21:0] addr, input logic [31:0] wdata,
                        output bit answered, output bit error, output logic [31:0] rdata);
    int wait_cycles;
    owner_e who;
    who = owner(addr);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = addr;
    reg_req.wdata = wdata;
    if (write && addr == WIN_STAT_PORT_BASE + S_SNAPSHOT) model.snapshot(next_edge());
    if (write && addr == WIN_RX_BASE + R_CLEAR) begin
      model.clear(next_edge());
      clear_writes.push_back(next_edge());
    end
    @(negedge clk);
    reg_req = '0;
    wait_cycles = 1;
    answered = 1;
    while (!reg_rsp.valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > RESPONSE_LIMIT) begin
        answered = 0;
        break;
      end
    end
    if (answered && wait_cycles > worst_response) worst_response = wait_cycles;
    if (!answered && who != OWN_EITHER)
      fail($sformatf("no response to %s of %06h within %0d cycles", write ? "write" : "read",
                     addr, RESPONSE_LIMIT));
    error = reg_rsp.error;
    rdata = reg_rsp.rdata;
  endtask

  task automatic write_reg(logic [21:0] addr, logic [31:0] wdata);
    bit answered, error;
    logic [31:0] rdata;
    access(1, addr, wdata, answered, error, rdata);
    check(!error, $sformatf("write of %06h answered SLVERR", addr));
  endtask

  task automatic read_reg(logic [21:0] addr, output logic [31:0] rdata);
    bit answered, error;
    access(0, addr, 0, answered, error, rdata);
    check(!error, $sformatf("read of %06h answered SLVERR", addr));
  endtask

  task automatic expect_error(bit write, logic [21:0] addr, string what);
    bit answered, error;
    logic [31:0] rdata;
    access(write, addr, 32'hFFFF_FFFF, answered, error, rdata);
    check(error, $sformatf("%s: %s of %06h answered OKAY", what, write ? "write" : "read", addr));
    if (error) check(rdata == 0, $sformatf("%s: SLVERR with read data %08h", what, rdata));
  endtask

  task automatic snapshot();
    write_reg(WIN_STAT_PORT_BASE + S_SNAPSHOT, 32'd1);
  endtask

  task automatic clear_all();
    write_reg(WIN_RX_BASE + R_CLEAR, 32'd1);
  endtask

  function automatic logic [21:0] figure_addr(int stream, int figure);
    return WIN_RX_STRM_BASE + 22'(stream * RX_STRM_STRIDE + RX_FIG_OFFSET[figure]);
  endfunction

  // every figure of a stream, each wide one low word then high word
  task automatic read_row(int stream, output stg_rx_ref_row_t value);
    for (int f = 0; f < RX_FIGURES; f++) begin
      logic [31:0] low, high;
      read_reg(figure_addr(stream, f), low);
      high = 0;
      if (RX_FIG_WIDE[f]) read_reg(figure_addr(stream, f) + 4, high);
      value[f] = {high, low};
    end
  endtask

  task automatic check_row(int stream, string label);
    stg_rx_ref_row_t value;
    string why;
    read_row(stream, value);
    check(model.row_allowed(stream, value, why), {label, ": ", why});
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // record stimulus
  typedef struct {
    int          gap_min;
    int          gap_max;
    int          hot;
    int          parity;
    bit          spread;
    bit          same_stream;
    int          same_stream_number;
    int          valid_percent;
  } traffic_t;

  traffic_t traffic;
  bit traffic_on = 0;
  logic [31:0] sender_seq[int];
  int seq_mode = 0;
  typedef struct {
    longint      at_edge;
    stg_rx_rec_t rec;
  } timed_rec_t;
  timed_rec_t forced[P][$];
  longint last_send[P];

  function automatic int pick_stream();
    int stream;
    if (traffic.same_stream) return traffic.same_stream_number;
    stream = traffic.spread && $urandom_range(0, 3) == 0 ? $urandom_range(0, S - 1)
        : $urandom_range(0, traffic.hot - 1);
    if (traffic.parity >= 0) stream = (stream & ~1) | traffic.parity;
    return stream % S;
  endfunction

  // sequence numbers mostly in order, with holes, repeats, late numbers and long jumps
  function automatic logic [31:0] pick_seq(int stream);
    int choice;
    logic [31:0] s;
    if (!sender_seq.exists(stream)) sender_seq[stream] = $urandom();
    choice = $urandom_range(0, 99);
    if (seq_mode == 0 || choice < 80) begin
      s = sender_seq[stream];
      sender_seq[stream] = s + 1;
    end else if (choice < 88) begin
      s = sender_seq[stream] + $urandom_range(1, 80);
      sender_seq[stream] = s + 1;
    end else if (choice < 98) begin
      s = sender_seq[stream] - $urandom_range(1, 72);
    end else begin
      s = sender_seq[stream] + ($urandom_range(0, 1) ? 32'h7FFF_FFF0 : 32'h8000_0010)
          + $urandom_range(0, 31);
      if ($urandom_range(0, 1)) sender_seq[stream] = s + 1;
    end
    return s;
  endfunction

  function automatic stg_rx_rec_t random_record();
    stg_rx_rec_t r;
    int stream;
    stream = pick_stream();
    r.stream = STREAM_W'(stream);
    r.seq = pick_seq(stream);
    r.len = RX_LEN_W'($urandom_range(0, 3) == 0 ? $urandom_range(64, 16383) : 64);
    r.late = $urandom_range(0, 4) == 0;
    r.lat_valid = $urandom_range(0, 99) < traffic.valid_percent;
    case ($urandom_range(0, 5))
      0: r.latency = $urandom();
      1: r.latency = 32'hFFFF_FFFF - $urandom_range(0, 1000);
      default: r.latency = 500 + $urandom_range(0, 20_000);
    endcase
    // an invalid latency carries a value that must not count
    if (!r.lat_valid && $urandom_range(0, 1)) r.latency = $urandom();
    return r;
  endfunction

  // drive one record now, sampled at the next edge, for a frame that ended REC_LATENCY before
  function automatic void send(int port, stg_rx_rec_t r);
    if (next_edge() - last_send[port] < 9)
      fail($sformatf("testbench: records on port %0d only %0d cycles apart", port,
                     next_edge() - last_send[port]));
    last_send[port] = next_edge();
    rec_valid[port] = 1'b1;
    rec[port] = r;
    model.apply_record(port, next_edge() - REC_LATENCY, r);
    records_sent++;
  endfunction

  for (genvar p = 0; p < P; p++) begin : g_port
    int gap = 0;
    always @(negedge clk) begin
      rec_valid[p] = 1'b0;
      rec[p] = '0;
      if (gap > 0) gap--;
      if (rst_n && gap == 0) begin
        if (forced[p].size() > 0) begin
          if (forced[p][0].at_edge <= next_edge()) begin
            send(p, forced[p][0].rec);
            void'(forced[p].pop_front());
          end
        end else if (traffic_on && (!traffic.same_stream || edges % 9 == 0)) begin
          send(p, random_record());
          gap = $urandom_range(traffic.gap_min, traffic.gap_max);
        end
      end
      if (!rst_n) begin
        gap = 0;
        last_send[p] = -100;
      end
    end
  end

  function automatic stg_rx_rec_t make_record(int stream, logic [31:0] seq, int len = 64,
                                              bit late = 0, bit lat_valid = 0,
                                              logic [31:0] latency = 0);
    stg_rx_rec_t r;
    r.stream = STREAM_W'(stream);
    r.seq = seq;
    r.len = RX_LEN_W'(len);
    r.late = late;
    r.lat_valid = lat_valid;
    r.latency = latency;
    return r;
  endfunction

  // one record on a port at the edge given, or the next free slot 9 cycles after the last
  task automatic put_at(int port, longint at_edge, stg_rx_rec_t r);
    forced[port].push_back('{at_edge, r});
  endtask

  task automatic put(int port, stg_rx_rec_t r);
    longint at_edge;
    at_edge = forced[port].size() > 0 ? forced[port][$].at_edge + 9 : next_edge() + 1;
    if (at_edge < last_send[port] + 9) at_edge = last_send[port] + 9;
    forced[port].push_back('{at_edge, r});
  endtask

  task automatic drain();
    bit busy;
    busy = 1;
    while (busy) begin
      @(negedge clk);
      busy = 0;
      for (int p = 0; p < P; p++) busy |= forced[p].size() != 0;
    end

    // every record is applied well inside the cut band
    idle(RX_CUT_BAND + REC_LATENCY + 4);
  endtask

  task automatic settle();
    drain();
    snapshot();
  endtask

  `include "rx_stream_selfcheck.svh"
  `include "rx_stream_cases.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(P, S);
    reg_req = '0;
    rec_valid = '0;
    rec = '0;
    traffic = '{gap_min: 9, gap_max: 30, hot: 8, parity: -1, spread: 1, same_stream: 0,
                same_stream_number: 0, valid_percent: 75};
    foreach (last_send[p]) last_send[p] = -100;
    rst_n = 1'b0;
    idle(5);
    rst_n = 1'b1;
    idle(3);

    model_self_check();
    run_cases();

    $display("records %0d, checks %0d, worst response %0d cycles", records_sent, checks,
             worst_response);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
