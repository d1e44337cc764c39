module stg_bg #(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  req_t                                                       reg_req,
    output rsp_t                                                       reg_rsp,
    input  stg_pkg::stg_time_t                                         tl,
    output logic                  [CFG.ports-1:0]                      be_req_valid,
    output stg_pkg::stg_be_req_t  [CFG.ports-1:0]                      be_req,
    input  logic                  [CFG.ports-1:0]                      be_req_ready,
    input  logic                  [CFG.ports-1:0]                      be_done_valid,
    input  stg_pkg::stg_be_done_t [CFG.ports-1:0]                      be_done,
    input  stg_pkg::stg_next_t    [CFG.ports-1:0]                      stage_next,
    input  stg_pkg::stg_next_t    [CFG.ports-1:0]                      lane_next,
    input  stg_pkg::stg_next_t    [CFG.ports-1:0]                      strm_next,
    input  stg_pkg::stg_next_t    [CFG.ports-1:0]                      cal_next,
    input  logic                  [CFG.ports-1:0]                      be_head_valid,
    input  logic                  [CFG.ports-1:0][ stg_pkg::LEN_W-1:0] be_head_len,
    input  logic                  [CFG.ports-1:0][stg_pkg::SLOT_W-1:0] be_head_slot,
    input  logic                  [CFG.ports-1:0]                      mac_start_ok,
    input  logic                                                       step_valid,
    input  logic                  [CFG.ports-1:0][  stg_pkg::NS_W-1:0] cal_cycle,
    input  logic                  [CFG.ports-1:0]                      cal_switch,
    output logic                  [CFG.ports-1:0]                      be_grant,
    output logic                  [CFG.ports-1:0]                      be_purge,
    input  logic                  [CFG.ports-1:0]                      lane_be_idle,
    input  logic                  [CFG.ports-1:0]                      stage_be_quiet,
    input  logic                  [CFG.ports-1:0]                      be_start,
    input  logic                  [CFG.ports-1:0]                      be_dropped,
    input  logic                  [CFG.ports-1:0]                      frame_start,
    input  logic                  [CFG.ports-1:0][ stg_pkg::LEN_W-1:0] frame_len,
    output logic                  [CFG.ports-1:0][   CFG.be_slots-1:0] be_admit,
    input  logic                  [CFG.ports-1:0]                      be_take_valid,
    input  stg_pkg::stg_be_take_t [CFG.ports-1:0]                      be_take
);

  import stg_pkg::*;
  import stg_regmap_pkg::*;

  localparam int unsigned OFFSET_W = $clog2(32'(WIN_BG_SIZE));
  localparam int unsigned PORT_SEL_W = OFFSET_W - $clog2(BG_PORT_STRIDE);
  localparam int unsigned SLOT_SEL_W = $clog2(BG_PORT_STRIDE) - $clog2(BG_SLOT_STRIDE);

  logic                  in_window;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bus is word aligned, so the byte bits carry nothing
  logic [  OFFSET_W-1:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PORT_SEL_W-1:0] port_sel;
  logic [SLOT_SEL_W-1:0] slot_sel;
  logic [           1:0] word_sel;
  logic                  addr_error;
  logic                  value_error;
  logic [          31:0] wdata;
  logic [ CFG.ports-1:0] cfg_write;
  logic [          31:0] cfg_rdata   [CFG.ports];
  logic [          31:0] rdata;

  // decode
  assign in_window = reg_req.valid && (reg_req.addr >= WIN_BG_BASE) &&
      (reg_req.addr < WIN_BG_BASE + WIN_BG_SIZE);
  assign offset = OFFSET_W'(reg_req.addr - WIN_BG_BASE);
  assign port_sel = offset[OFFSET_W-1:OFFSET_W-PORT_SEL_W];
  assign slot_sel = offset[$clog2(BG_PORT_STRIDE)-1:$clog2(BG_SLOT_STRIDE)];
  assign word_sel = offset[3:2];
  assign wdata = reg_req.wdata;
  assign addr_error = (32'(port_sel) >= CFG.ports) || (32'(slot_sel) >= CFG.be_slots);

  // a stream past the build is refused, and unnamed bits are ignored
  assign value_error = reg_req.write && (word_sel == 2'(B_CTRL >> 2)) &&
      (32'(wdata[B_CTRL_STREAM_LSB+:STREAM_W]) >= CFG.streams);

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      cfg_write[p] = in_window && reg_req.write && !addr_error && !value_error &&
          (32'(port_sel) == p);
    end
    rdata = '0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (32'(port_sel) == p) begin
        rdata = cfg_rdata[p];
      end
    end
  end

  // response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp <= '0;
      if (in_window) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.error <= addr_error || value_error;
        reg_rsp.rdata <= (reg_req.write || addr_error) ? '0 : rdata;
      end
    end
  end

  // engines
  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    stg_bg_engine #(
        .CFG (CFG),
        .PORT(p)
    ) u_engine (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_write     (cfg_write[p]),
        .cfg_slot      (SLOT_W'(slot_sel)),
        .cfg_word      (word_sel),
        .cfg_wdata     (wdata),
        .cfg_rdata     (cfg_rdata[p]),
        .tl            (tl),
        .be_req_valid  (be_req_valid[p]),
        .be_req        (be_req[p]),
        .be_req_ready  (be_req_ready[p]),
        .be_done_valid (be_done_valid[p]),
        .be_done       (be_done[p]),
        .stage_next    (stage_next[p]),
        .lane_next     (lane_next[p]),
        .strm_next     (strm_next[p]),
        .cal_next      (cal_next[p]),
        .be_head_valid (be_head_valid[p]),
        .be_head_len   (be_head_len[p]),
        .be_head_slot  (be_head_slot[p]),
        .mac_start_ok  (mac_start_ok[p]),
        .step_valid    (step_valid),
        .cal_cycle     (cal_cycle[p]),
        .cal_switch    (cal_switch[p]),
        .be_grant      (be_grant[p]),
        .be_purge      (be_purge[p]),
        .lane_be_idle  (lane_be_idle[p]),
        .stage_be_quiet(stage_be_quiet[p]),
        .be_start      (be_start[p]),
        .be_dropped    (be_dropped[p]),
        .frame_start   (frame_start[p]),
        .frame_len     (frame_len[p]),
        .be_admit      (be_admit[p]),
        .be_take_valid (be_take_valid[p]),
        .be_take       (be_take[p])
    );
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as data, which the linter reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  one_cycle_response :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |=> !reg_rsp.valid)
  else $error("stg_bg: response longer than one cycle");

  quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_rsp.valid |-> reg_rsp == '0)
  else $error("stg_bg: response bus not clear");

  slots_fit_window :
  assert property (@(posedge clk) CFG.be_slots <= (1 << SLOT_SEL_W) && CFG.be_slots <= (1 << SLOT_W))
  else $error("stg_bg: %0d slots do not fit the window", CFG.be_slots);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
