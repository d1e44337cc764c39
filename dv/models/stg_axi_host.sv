// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module stg_axi_host (
  input  logic        clk,
  input  logic        rst_n,
  output logic        awvalid,
  input  logic        awready,
  output logic [21:0] awaddr,
  output logic [2:0]  awprot,
  output logic        wvalid,
  input  logic        wready,
  output logic [31:0] wdata,
  output logic [3:0]  wstrb,
  input  logic        bvalid,
  output logic        bready,
  input  logic [1:0]  bresp,
  output logic        arvalid,
  input  logic        arready,
  output logic [21:0] araddr,
  output logic [2:0]  arprot,
  input  logic        rvalid,
  output logic        rready,
  input  logic [31:0] rdata,
  input  logic [1:0]  rresp
);

  int  max_delay = 3;
  int  timeout_cycles = 20000;
  int  errors;
  int  accesses;
  semaphore lock = new(1);

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = '0;
    awprot = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    arprot = '0;
  end

  task automatic fail(string text);
    errors++;
    $error("host: %s", text);
  endtask

  task automatic idle_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // address and data go out in either order with random spacing
  task automatic write(input logic [21:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    bit aw_done;
    bit w_done;
    int wait_cycles;
    lock.get();
    accesses++;
    aw_done = 0;
    w_done = 0;
    wait_cycles = 0;
    fork
      begin
        idle_cycles($urandom_range(max_delay));
        awaddr <= addr;
        awvalid <= 1;
        do @(posedge clk); while (!awready && ++wait_cycles < timeout_cycles);
        awvalid <= 0;
      end
      begin
        idle_cycles($urandom_range(max_delay));
        wdata <= data;
        wstrb <= strb;
        wvalid <= 1;
        do @(posedge clk); while (!wready && ++wait_cycles < timeout_cycles);
        wvalid <= 0;
      end
    join
    idle_cycles($urandom_range(max_delay));
    bready <= 1;
    do @(posedge clk); while (!bvalid && ++wait_cycles < timeout_cycles);
    bready <= 0;
    resp = bresp;
    if (wait_cycles >= timeout_cycles) begin
      fail($sformatf("write %06x timed out", addr));
      resp = 2'b11;
    end
    lock.put();
  endtask

  task automatic read(input logic [21:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int wait_cycles;
    lock.get();
    accesses++;
    wait_cycles = 0;
    idle_cycles($urandom_range(max_delay));
    araddr <= addr;
    arvalid <= 1;
    do @(posedge clk); while (!arready && ++wait_cycles < timeout_cycles);
    arvalid <= 0;
    idle_cycles($urandom_range(max_delay));
    rready <= 1;
    do @(posedge clk); while (!rvalid && ++wait_cycles < timeout_cycles);
    rready <= 0;
    data = rdata;
    resp = rresp;
    if (wait_cycles >= timeout_cycles) begin
      fail($sformatf("read %06x timed out", addr));
      resp = 2'b11;
    end
    lock.put();
  endtask

  task automatic write_ok(input logic [21:0] addr, input logic [31:0] data, input bit expect_error = 0);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp != (expect_error ? 2'b10 : 2'b00)) begin
      fail($sformatf("write %06x = %08x answered %0d, expected %0d", addr, data, resp,
                     expect_error ? 2 : 0));
    end
  endtask

  task automatic expect_read(input logic [21:0] addr, input logic [31:0] value,
                             input logic [31:0] mask = '1, input bit expect_error = 0);
    logic [31:0] data;
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != (expect_error ? 2'b10 : 2'b00)) begin
      fail($sformatf("read %06x answered %0d, expected %0d", addr, resp, expect_error ? 2 : 0));
    end else if (!expect_error && ((data ^ value) & mask) != 0) begin
      fail($sformatf("read %06x = %08x, expected %08x under mask %08x", addr, data, value, mask));
    end
  endtask

  // back-to-back writes with up to four outstanding, for bulk configuration
  task automatic write_stream(const ref logic [21:0] addr[$], const ref logic [31:0] data[$]);
    int count;
    int answered;
    int stalled;
    lock.get();
    count = addr.size();
    if ($test$plusargs("axi_log")) foreach (addr[i]) $display("axi_log: write 0x%06x 0x%08x", addr[i], data[i]);
    answered = 0;
    stalled = 0;
    fork
      for (int i = 0; i < count; i++) begin
        while (i - answered >= 4 && stalled < timeout_cycles) @(posedge clk);
        awaddr <= addr[i];
        awvalid <= 1;
        do @(posedge clk); while (!awready && stalled < timeout_cycles);
        awvalid <= 0;
      end
      for (int i = 0; i < count; i++) begin
        while (i - answered >= 4 && stalled < timeout_cycles) @(posedge clk);
        wdata <= data[i];
        wstrb <= 4'hF;
        wvalid <= 1;
        do @(posedge clk); while (!wready && stalled < timeout_cycles);
        wvalid <= 0;
      end
      begin
        bready <= 1;
        while (answered < count && stalled < timeout_cycles) begin
          @(posedge clk);
          stalled++;
          if (bvalid) begin
            if (bresp != 2'b00) fail($sformatf("write %06x = %08x answered %0d", addr[answered],
                                               data[answered], bresp));
            answered++;
            stalled = 0;
          end
        end
        bready <= 0;
      end
    join
    accesses += answered;
    if (answered < count) fail($sformatf("bulk write stalled after %0d of %0d", answered, count));
    lock.put();
  endtask

endmodule
