// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_axi_mem_pkg;

  // protocol rules of the read master, counted one by one
  typedef enum int {
    RULE_AR_STABLE,
    RULE_ARLEN,
    RULE_ARSIZE,
    RULE_ARBURST,
    RULE_ARADDR_ALIGN,
    RULE_1K_CROSS,
    RULE_ARID,
    RULE_RREADY_HIGH,
    RULE_RESET_QUIET,
    RULE_UNKNOWN,
    RULES
  } axi_rule_e;

endpackage

module stg_axi_mem #(
  parameter int ADDR_W = 48,
  parameter int ID_W = 2,
  parameter int PORTS = 4
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              m_axi_arvalid,
  output logic              m_axi_arready,
  input  logic [ADDR_W-1:0] m_axi_araddr,
  input  logic [ID_W-1:0]   m_axi_arid,
  input  logic [7:0]        m_axi_arlen,
  input  logic [2:0]        m_axi_arsize,
  input  logic [1:0]        m_axi_arburst,
  input  logic [3:0]        m_axi_arcache,
  input  logic [2:0]        m_axi_arprot,
  input  logic [3:0]        m_axi_arqos,
  output logic              m_axi_rvalid,
  input  logic              m_axi_rready,
  output logic [511:0]      m_axi_rdata,
  output logic [ID_W-1:0]   m_axi_rid,
  output logic [1:0]        m_axi_rresp,
  output logic              m_axi_rlast
);

  import stg_dv_pkg::*;
  import stg_axi_mem_pkg::*;

  localparam int IDS = 1 << ID_W;
  localparam int BEAT_BYTES = 64;
  localparam int MAX_BEATS = 16;
  localparam int BOUNDARY_BYTES = 1024;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int              beats;
    int              sent;
    longint          ready;
    longint          order;
  } burst_t;

  // memory, sparse, in 64-byte lines by line number
  logic [511:0] memory[longint unsigned];

  // settings
  int unsigned latency_fixed = 0;
  int unsigned latency_random = 0;
  int unsigned arready_low_pct = 0;
  int unsigned rvalid_gap_pct = 0;
  bit          interleave = 0;
  // The core reset is released synchronously inside the block after a delay that the interface
  // leaves open, so rready may rise up to this many cycles after rst_n and must then stay high.
  int unsigned release_cycles = 4;
  logic [31:0] random_state = 32'h1234_5678;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    logic [1:0]      resp;
    int unsigned     from_pass;
  } error_range_t;
  error_range_t error_ranges[$];

  // beats of each line sent since the errors were cleared or the reset, so an error can wait for a
  // later pass over the capture
  int unsigned passes_of[longint unsigned];

  // counters
  longint bursts;
  longint beats;
  int     outstanding;
  int     max_outstanding;
  longint interleaved_beats;
  longint reordered_bursts;
  longint error_beats;
  longint bursts_of[IDS];
  int     violations[RULES];
  int     unexpected_violations;
  bit     expect_violations = 0;

  // state
  burst_t queue_of[IDS][$];
  longint cycle;
  longint next_order;
  longint release_count;
  int     current_id;
  bit     current_valid;
  int     last_beat_id;
  bit     last_beat_valid;
  bit     rready_seen;
  bit     edge_seen;

  logic              rvalid_q;
  logic              arready_q;

  assign m_axi_rvalid = rvalid_q && rst_n;
  assign m_axi_arready = arready_q && rst_n;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) random_state = 32'(seed) * 32'h9E37_79B9 + 32'h1;
    if (random_state == 0) random_state = 32'h1234_5678;
  end

  // storage access for the testbench
  function automatic void write_bytes(longint unsigned addr, byte unsigned data[$]);
    longint unsigned line;
    longint unsigned at;
    logic [511:0] value;
    bit open;
    open = 0;
    foreach (data[i]) begin
      at = addr + longint'(i);
      if (!open || (at >> 6) != line) begin
        if (open) memory[line] = value;
        line = at >> 6;
        value = memory.exists(line) ? memory[line] : '0;
        open = 1;
      end
      value[8*(at&63)+:8] = data[i];
    end
    if (open) memory[line] = value;
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    return memory.exists(addr >> 6) ? memory[addr>>6][8*(addr&63)+:8] : 8'h00;
  endfunction

  function automatic void clear_memory();
    memory.delete();
  endfunction

  function automatic void set_latency(int unsigned fixed_cycles, int unsigned random_cycles);
    latency_fixed = fixed_cycles;
    latency_random = random_cycles;
  endfunction

  function automatic void set_stalls(int unsigned arready_low, int unsigned rvalid_gap);
    arready_low_pct = arready_low;
    rvalid_gap_pct = rvalid_gap;
  endfunction

  function automatic void set_interleave(bit enable);
    interleave = enable;
  endfunction

  function automatic void set_seed(int unsigned seed);
    random_state = 32'(seed) * 32'h9E37_79B9 + 32'h1;
    if (random_state == 0) random_state = 32'h1234_5678;
  endfunction

  // beats in [first, last] answer resp on their pass from_pass and every later one, counted from 0
  function automatic void add_error(longint unsigned first, longint unsigned last, logic [1:0] resp,
                                    int unsigned from_pass = 0);
    error_range_t range;
    range.first = first;
    range.last = last;
    range.resp = resp;
    range.from_pass = from_pass;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    error_ranges.delete();
    passes_of.delete();
  endfunction

  function automatic void clear_counters();
    bursts = 0;
    beats = 0;
    max_outstanding = outstanding;
    interleaved_beats = 0;
    reordered_bursts = 0;
    error_beats = 0;
    foreach (bursts_of[i]) bursts_of[i] = 0;
    foreach (violations[i]) violations[i] = 0;
  endfunction

  // reads accepted and not yet answered in full
  function automatic int pending_bursts();
    return outstanding;
  endfunction

  function automatic int pending_bursts_of(int id);
    return queue_of[id].size();
  endfunction

  function automatic logic [31:0] draw();
    random_state = xorshift32(random_state);
    return random_state;
  endfunction

  function automatic bit chance(int unsigned pct);
    if (pct == 0) return 0;
    return (draw() % 100) < pct;
  endfunction

  function automatic logic [1:0] resp_of(longint unsigned beat_addr, int unsigned pass);
    foreach (error_ranges[i]) begin
      if (beat_addr >= error_ranges[i].first && beat_addr <= error_ranges[i].last &&
          pass >= error_ranges[i].from_pass) begin
        return error_ranges[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic void rule_failed(axi_rule_e rule, string text);
    violations[rule]++;
    if (expect_violations) begin
      $display("axi mem: expected violation of %s: %s", rule.name(), text);
    end else begin
      unexpected_violations++;
      $error("axi mem: %s", text);
    end
  endfunction

  function automatic void reset_state();
    foreach (queue_of[i]) queue_of[i].delete();
    passes_of.delete();
    outstanding = 0;
    current_valid = 0;
    last_beat_valid = 0;
    rvalid_q <= 0;
    arready_q <= 0;
    m_axi_rlast <= 0;
    m_axi_rid <= '0;
    m_axi_rresp <= '0;
    m_axi_rdata <= '0;
  endfunction

  // a beat completed: counters, interleave and reorder
  function automatic void beat_done();
    burst_t head;
    head = queue_of[current_id][0];
    beats++;
    if (last_beat_valid && last_beat_id != current_id && queue_of[last_beat_id].size() != 0 &&
        queue_of[last_beat_id][0].sent != 0) begin
      interleaved_beats++;
    end
    last_beat_id = current_id;
    last_beat_valid = 1;
    queue_of[current_id][0].sent++;
    if (queue_of[current_id][0].sent == head.beats) begin
      for (int i = 0; i < IDS; i++) begin
        if (i != current_id && queue_of[i].size() != 0 && queue_of[i][0].order < head.order) begin
          reordered_bursts++;
          break;
        end
      end
      void'(queue_of[current_id].pop_front());
      outstanding--;
      current_valid = 0;
    end
  endfunction

  function automatic void accept_burst();
    burst_t burst;
    burst.id = m_axi_arid;
    burst.addr = longint'(m_axi_araddr);
    burst.beats = int'(m_axi_arlen) + 1;
    burst.sent = 0;
    burst.ready = cycle + longint'(latency_fixed) +
                  ((latency_random == 0) ? 0 : longint'(draw() % (latency_random + 1)));
    burst.order = next_order++;
    queue_of[m_axi_arid].push_back(burst);
    bursts++;
    bursts_of[m_axi_arid]++;
    outstanding++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
  endfunction

  // next beat: strict request order without interleave, otherwise any ready head of an id
  function automatic bit pick_beat(output int id);
    int ready_ids[$];
    longint oldest;
    int oldest_id;
    if (!interleave) begin
      if (current_valid) begin
        id = current_id;
        return 1;
      end
      oldest = -1;
      oldest_id = -1;
      for (int i = 0; i < IDS; i++) begin
        if (queue_of[i].size() != 0 && (oldest < 0 || queue_of[i][0].order < oldest)) begin
          oldest = queue_of[i][0].order;
          oldest_id = i;
        end
      end
      if (oldest_id < 0 || queue_of[oldest_id][0].ready > cycle) return 0;
      id = oldest_id;
      return 1;
    end
    for (int i = 0; i < IDS; i++) begin
      if (queue_of[i].size() != 0 && queue_of[i][0].ready <= cycle) ready_ids.push_back(i);
    end
    if (ready_ids.size() == 0) return 0;
    id = ready_ids[draw() % ready_ids.size()];
    return 1;
  endfunction

  // Every call presents a new beat, because a presented beat is held until taken, so the pass of a
  // line is counted here.
  function automatic void present_beat(int id);
    burst_t head;
    longint unsigned beat_addr;
    logic [511:0] data;
    logic [1:0] resp;
    int unsigned pass;
    head = queue_of[id][0];
    beat_addr = head.addr + longint'(head.sent) * BEAT_BYTES;
    pass = passes_of.exists(beat_addr >> 6) ? passes_of[beat_addr>>6] : 0;
    passes_of[beat_addr>>6] = pass + 1;
    resp = resp_of(beat_addr, pass);
    if (beat_addr[5:0] == 0) data = memory.exists(beat_addr >> 6) ? memory[beat_addr>>6] : '0;
    else for (int k = 0; k < BEAT_BYTES; k++) data[8*k+:8] = read_byte(beat_addr + longint'(k));
    current_id = id;
    current_valid = 1;
    rvalid_q <= 1;
    m_axi_rid <= ID_W'(id);
    m_axi_rdata <= data;
    m_axi_rresp <= resp;
    m_axi_rlast <= (head.sent + 1 == head.beats);
    if (resp != 2'b00) error_beats++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int id;
    if (!rst_n) begin
      reset_state();
    end else begin
      cycle++;

      // handshakes of the edge
      if (m_axi_rvalid && m_axi_rready) beat_done();
      if (m_axi_arvalid && m_axi_arready) accept_burst();

      // read data for the next cycle, held while refused
      if (!(m_axi_rvalid && !m_axi_rready)) begin
        if (chance(rvalid_gap_pct)) rvalid_q <= 0;
        else if (pick_beat(id)) present_beat(id);
        else rvalid_q <= 0;
      end

      arready_q <= !chance(arready_low_pct);
    end
  end

  // reset quiet and rready kept high once released
  // A reset held low from time 0 has no falling edge, so the master's flops take it only at the
  // first clock edge, and that edge is not checked.
  always @(posedge clk) begin
    if (!rst_n) begin
      release_count = 0;
      rready_seen = 0;
      if (edge_seen && (m_axi_arvalid !== 1'b0 || m_axi_rready !== 1'b0)) begin
        rule_failed(RULE_RESET_QUIET, $sformatf("arvalid %b rready %b during reset", m_axi_arvalid, m_axi_rready));
      end
    end else begin
      if ($isunknown({m_axi_arvalid, m_axi_rready})) begin
        rule_failed(RULE_UNKNOWN, $sformatf("arvalid %b rready %b unknown outside reset", m_axi_arvalid, m_axi_rready));
      end
      release_count++;
      if (m_axi_rready !== 1'b1 && (rready_seen || release_count > release_cycles)) begin
        rule_failed(RULE_RREADY_HIGH, $sformatf("rready low %0d cycles after the reset release", release_count));
      end
      if (m_axi_rready === 1'b1) rready_seen = 1;
    end
    edge_seen = 1;
  end

  // request rules
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable({m_axi_araddr, m_axi_arid, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
                            m_axi_arprot, m_axi_arqos}))
  else rule_failed(RULE_AR_STABLE, "read request changed or withdrawn before it was accepted");

  a_arlen :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < MAX_BEATS)
  else rule_failed(RULE_ARLEN, $sformatf("arlen %0d", $sampled(m_axi_arlen)));

  a_arsize :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arsize == 3'd6)
  else rule_failed(RULE_ARSIZE, $sformatf("arsize %0d", $sampled(m_axi_arsize)));

  a_arburst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arburst == 2'd1)
  else rule_failed(RULE_ARBURST, $sformatf("arburst %0d", $sampled(m_axi_arburst)));

  a_araddr_align :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[5:0] == 6'd0)
  else rule_failed(RULE_ARADDR_ALIGN, $sformatf("araddr %h", $sampled(m_axi_araddr)));

  a_no_1k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> 32'(m_axi_araddr[9:0]) + (32'(m_axi_arlen) + 1) * BEAT_BYTES <= BOUNDARY_BYTES)
  else rule_failed(RULE_1K_CROSS, $sformatf("burst of %0d beats at %h crosses 1 KB", $sampled(m_axi_arlen) + 1,
                                            $sampled(m_axi_araddr)));

  a_arid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid < PORTS)
  else rule_failed(RULE_ARID, $sformatf("arid %0d", $sampled(m_axi_arid)));

endmodule
