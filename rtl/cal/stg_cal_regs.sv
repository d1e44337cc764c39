module stg_cal_regs
  import stg_pkg::*;
  import stg_regmap_pkg::*;
#(
    parameter stg_pkg::stg_cfg_t CFG = stg_pkg::STG_CFG_FULL,
    parameter type req_t = stg_pkg::stg_reg_req_t,
    parameter type rsp_t = stg_pkg::stg_reg_rsp_t,
    localparam int unsigned INDEX_W = (CFG.entries > 1) ? $clog2(CFG.entries) : 1,
    localparam int unsigned COUNT_W = $clog2(CFG.entries + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  req_t                 reg_req,
    output rsp_t                 reg_rsp,
    input  logic [CFG.ports-1:0] cal_pending,

    // administrative parameters
    output stg_time_t [CFG.ports-1:0]              admin_base,
    output logic      [CFG.ports-1:0][   NS_W-1:0] admin_cycle,
    output logic      [CFG.ports-1:0][COUNT_W-1:0] admin_count,
    output logic      [CFG.ports-1:0]              admin_ok,

    // engine status
    input logic      [CFG.ports-1:0]              running,
    input logic      [CFG.ports-1:0]              oper_bank,
    input logic      [CFG.ports-1:0][        1:0] phase,
    input stg_time_t [CFG.ports-1:0]              oper_base,
    input logic      [CFG.ports-1:0][   NS_W-1:0] oper_cycle,
    input logic      [CFG.ports-1:0][COUNT_W-1:0] oper_count,
    input stg_time_t [CFG.ports-1:0]              swap_time,

    // bank access
    output logic [CFG.ports-1:0]       host_valid,
    output logic                       host_write,
    output logic                       host_word,
    output logic [  INDEX_W-1:0]       host_entry,
    output logic [CFG.ports-1:0][31:0] host_wdata,
    input  logic [CFG.ports-1:0][31:0] host_rdata
);

  localparam int unsigned CTRL_PORT_LSB = $clog2(CAL_CTRL_STRIDE);
  localparam int unsigned BANK_PORT_LSB = $clog2(CAL_BANK_STRIDE);
  localparam int unsigned ENTRY_LSB = $clog2(CAL_ENTRY_STRIDE);
  localparam int unsigned SEC_HI_W = SEC_W - 32;

  // C_STATE fields
  localparam int unsigned STATE_RUNNING = 0;
  localparam int unsigned STATE_BANK = 1;
  localparam int unsigned STATE_PHASE_LSB = 4;

  // administrative copies as written
  logic [    CFG.ports-1:0][SEC_HI_W-1:0] base_sec_hi;
  logic [    CFG.ports-1:0][        31:0] base_sec_lo;
  logic [    CFG.ports-1:0][        31:0] base_ns;
  logic [    CFG.ports-1:0][        31:0] cycle_ns;
  logic [    CFG.ports-1:0][        31:0] count;

  // decode
  logic [   REG_ADDR_W-1:0]               addr;
  logic                                   in_ctrl;
  logic                                   in_bank;
  logic [       PORT_W-1:0]               ctrl_port;
  logic [CTRL_PORT_LSB-1:0]               ctrl_offset;
  logic [       PORT_W-1:0]               bank_port;
  logic [      ENTRY_W-1:0]               bank_entry;
  logic                                   bank_word;
  logic [       PORT_W-1:0]               ctrl_sel;
  logic [       PORT_W-1:0]               bank_sel;
  logic                                   ctrl_port_ok;
  logic                                   bank_ok;
  logic                                   admin_locked;

  assign addr = reg_req.addr;
  assign in_ctrl = (addr & ~(WIN_CAL_CTRL_SIZE - 1'b1)) == WIN_CAL_CTRL_BASE;
  assign in_bank = (addr & ~(WIN_CAL_BANK_SIZE - 1'b1)) == WIN_CAL_BANK_BASE;
  assign ctrl_port = addr[CTRL_PORT_LSB+:PORT_W];
  assign ctrl_offset = addr[CTRL_PORT_LSB-1:0];
  assign bank_port = addr[BANK_PORT_LSB+:PORT_W];
  assign bank_entry = addr[ENTRY_LSB+:ENTRY_W];
  assign bank_word = addr[ENTRY_LSB-1];
  assign ctrl_port_ok = 32'(ctrl_port) < CFG.ports;
  assign bank_ok = 32'(bank_port) < CFG.ports && 32'(bank_entry) < CFG.entries
                && addr[ENTRY_LSB-2:0] == '0;

  // port numbers past the build read port 0 and answer error
  assign ctrl_sel = ctrl_port_ok ? ctrl_port : '0;
  assign bank_sel = (32'(bank_port) < CFG.ports) ? bank_port : '0;

  // per-port view padded to every port number the address can hold
  typedef struct packed {
    logic                locked;
    logic [SEC_HI_W-1:0] base_sec_hi;
    logic [31:0]         base_sec_lo;
    logic [31:0]         base_ns;
    logic [31:0]         cycle_ns;
    logic [31:0]         count;
    stg_time_t           oper_base;
    logic [NS_W-1:0]     oper_cycle;
    logic [COUNT_W-1:0]  oper_count;
    logic                running;
    logic                oper_bank;
    logic [1:0]          phase;
    stg_time_t           swap_time;
    logic [31:0]         bank_rdata;
  } port_view_t;

  port_view_t [MAX_PORTS-1:0] view;

  always_comb begin
    view = '0;
    for (int p = 0; p < CFG.ports; p++) begin
      view[p].locked = cal_pending[p] || phase[p] != 2'd0;
      view[p].base_sec_hi = base_sec_hi[p];
      view[p].base_sec_lo = base_sec_lo[p];
      view[p].base_ns = base_ns[p];
      view[p].cycle_ns = cycle_ns[p];
      view[p].count = count[p];
      view[p].oper_base = oper_base[p];
      view[p].oper_cycle = oper_cycle[p];
      view[p].oper_count = oper_count[p];
      view[p].running = running[p];
      view[p].oper_bank = oper_bank[p];
      view[p].phase = phase[p];
      view[p].swap_time = swap_time[p];
      view[p].bank_rdata = host_rdata[p];
    end
  end

  assign admin_locked = view[ctrl_sel].locked;

  // control register read and write
  logic        ctrl_error;
  logic [31:0] ctrl_rdata;
  logic [ 4:0] ctrl_write_sel;

  always_comb begin
    ctrl_error = 1'b0;
    ctrl_rdata = '0;
    ctrl_write_sel = '0;
    case (32'(ctrl_offset))
      C_ADMIN_BASE_SEC_HI: begin
        ctrl_rdata = 32'(view[ctrl_sel].base_sec_hi);
        ctrl_write_sel = 5'b00001;
      end
      C_ADMIN_BASE_SEC_LO: begin
        ctrl_rdata = view[ctrl_sel].base_sec_lo;
        ctrl_write_sel = 5'b00010;
      end
      C_ADMIN_BASE_NS: begin
        ctrl_rdata = view[ctrl_sel].base_ns;
        ctrl_write_sel = 5'b00100;
      end
      C_ADMIN_CYCLE_NS: begin
        ctrl_rdata = view[ctrl_sel].cycle_ns;
        ctrl_write_sel = 5'b01000;
      end
      C_ADMIN_COUNT: begin
        ctrl_rdata = view[ctrl_sel].count;
        ctrl_write_sel = 5'b10000;
      end
      C_OPER_BASE_SEC_HI: ctrl_rdata = 32'(view[ctrl_sel].oper_base.sec[SEC_W-1:32]);
      C_OPER_BASE_SEC_LO: ctrl_rdata = view[ctrl_sel].oper_base.sec[31:0];
      C_OPER_BASE_NS: ctrl_rdata = view[ctrl_sel].oper_base.ns;
      C_OPER_CYCLE_NS: ctrl_rdata = view[ctrl_sel].oper_cycle;
      C_OPER_COUNT: ctrl_rdata = 32'(view[ctrl_sel].oper_count);
      C_STATE: begin
        ctrl_rdata[STATE_RUNNING] = view[ctrl_sel].running;
        ctrl_rdata[STATE_BANK] = view[ctrl_sel].oper_bank;
        ctrl_rdata[STATE_PHASE_LSB+:2] = view[ctrl_sel].phase;
      end
      C_SWAP_SEC_HI: ctrl_rdata = 32'(view[ctrl_sel].swap_time.sec[SEC_W-1:32]);
      C_SWAP_SEC_LO: ctrl_rdata = view[ctrl_sel].swap_time.sec[31:0];
      C_SWAP_NS: ctrl_rdata = view[ctrl_sel].swap_time.ns;
      default: ctrl_error = 1'b1;
    endcase
    if (!ctrl_port_ok) begin
      ctrl_error = 1'b1;
      ctrl_rdata = '0;
      ctrl_write_sel = '0;
    end else if (reg_req.write) begin
      ctrl_rdata = '0;
      if (ctrl_write_sel == '0 || admin_locked) begin
        ctrl_error = 1'b1;
        ctrl_write_sel = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_sec_hi <= '0;
      base_sec_lo <= '0;
      base_ns <= '0;
      cycle_ns <= '0;
      count <= '0;
    end else if (reg_req.valid && reg_req.write && in_ctrl) begin
      for (int p = 0; p < CFG.ports; p++) begin
        if (ctrl_sel == PORT_W'(p)) begin
          if (ctrl_write_sel[0]) base_sec_hi[p] <= reg_req.wdata[SEC_HI_W-1:0];
          if (ctrl_write_sel[1]) base_sec_lo[p] <= reg_req.wdata;
          if (ctrl_write_sel[2]) base_ns[p] <= reg_req.wdata;
          if (ctrl_write_sel[3]) cycle_ns[p] <= reg_req.wdata;
          if (ctrl_write_sel[4]) count[p] <= reg_req.wdata;
        end
      end
    end
  end

  // parameters seen by the engines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_ok <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        admin_ok[p] <= cycle_ns[p] >= CYCLE_NS_MIN && cycle_ns[p] <= CYCLE_NS_MAX
                    && count[p] <= CFG.entries && base_ns[p] < NS_PER_SEC;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      admin_base[p].sec = {base_sec_hi[p], base_sec_lo[p]};
      admin_base[p].ns = base_ns[p];
      admin_cycle[p] = cycle_ns[p];
      admin_count[p] = COUNT_W'(count[p]);
    end
  end

  // bank access: request, ram cycle, response
  logic              bank_error;
  logic              bank_go;
  logic              bank_wait;
  logic              bank_wait_write;
  logic [PORT_W-1:0] bank_wait_sel;

  always_comb begin
    bank_error = !bank_ok;
    if (bank_ok && reg_req.write) begin
      if (view[bank_sel].locked) begin
        bank_error = 1'b1;
      end
      if (bank_word && 32'(reg_req.wdata[STREAM_W-1:0]) >= CFG.streams) begin
        bank_error = 1'b1;
      end
    end
  end

  assign bank_go = reg_req.valid && in_bank && !bank_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_valid <= '0;
      host_write <= 1'b0;
      host_word <= 1'b0;
      host_entry <= '0;
      host_wdata <= '0;
      bank_wait <= 1'b0;
      bank_wait_write <= 1'b0;
      bank_wait_sel <= '0;
    end else begin
      host_valid <= '0;
      bank_wait  <= |host_valid;
      if (bank_go) begin
        // One copy of the write data is kept per port, because each bit drives the data pins of
        // every bank macro of its port.
        for (int p = 0; p < CFG.ports; p++) begin
          if (bank_sel == PORT_W'(p)) begin
            host_valid[p] <= 1'b1;
            host_wdata[p] <= reg_req.wdata;
          end
        end
        host_write <= reg_req.write;
        host_word <= bank_word;
        host_entry <= INDEX_W'(bank_entry);
        bank_wait_write <= reg_req.write;
        bank_wait_sel <= bank_sel;
      end
    end
  end

  // response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp <= '0;
      if (reg_req.valid && in_ctrl) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.error <= ctrl_error;
        reg_rsp.rdata <= ctrl_rdata;
      end else if (reg_req.valid && in_bank && bank_error) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.error <= 1'b1;
      end else if (bank_wait) begin
        reg_rsp.valid <= 1'b1;
        if (!bank_wait_write) begin
          reg_rsp.rdata <= view[bank_wait_sel].bank_rdata;
        end
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{addr[1:0], reg_req.wdata[31:SEC_HI_W]};

`ifndef SYNTHESIS
  rsp_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_rsp.valid |-> reg_rsp == '0)
  else $error("stg_cal_regs: response not zero while idle");

  one_bank_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(host_valid))
  else $error("stg_cal_regs: bank access to two ports at once");

  no_request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|host_valid || bank_wait) |-> !(reg_req.valid && (in_ctrl || in_bank)))
  else $error("stg_cal_regs: request while a bank access is in flight");
`endif

endmodule
