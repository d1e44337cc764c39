// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module stg_axi_host (
  input  logic        clk,
  input  logic        rst_n,
  output logic        awvalid = '0,
  input  logic        awready,
  output logic [21:0] awaddr = '0,
  output logic [2:0]  awprot = '0,
  output logic        wvalid = '0,
  input  logic        wready,
  output logic [31:0] wdata = '0,
  output logic [3:0]  wstrb = '0,
  input  logic        bvalid,
  output logic        bready = '0,
  input  logic [1:0]  bresp,
  output logic        arvalid = '0,
  input  logic        arready,
  output logic [21:0] araddr = '0,
  output logic [2:0]  arprot = '0,
  input  logic        rvalid,
  output logic        rready = '0,
  input  logic [31:0] rdata,
  input  logic [1:0]  rresp
);

  int  max_delay = 3;
  int  timeout_cycles = 20000;
  int  errors;
  int  accesses;
  semaphore lock = new(1);

  // Drive 1 ps after the edge and sample in the step before it, and take a handshake from the
  // sampled valid and ready together, as the slave sees them. A plain nonblocking drive after
  // @(posedge clk) can be written twice in one step (valid low, then high for the next access),
  // which Verilator resolves to the first write, and a drive from between edges only starts at the
  // next edge, so ready alone can complete an access that the slave never saw.
  clocking cb @(posedge clk);
    default input #1step output #1ps;
    inout awvalid, wvalid, bready, arvalid, rready;
    output awaddr, wdata, wstrb, araddr;
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp;
  endclocking

  task automatic fail(string text);
    errors++;
    $error("host: %s", text);
  endtask

  task automatic idle_cycles(int count);
    repeat (count) @(cb);
  endtask

  // A module task is inlined by Verilator at every call site while a class method is compiled once,
  // so the accesses live in a class and the tasks below only call it.
  class bus_access;

    // address and data go out in either order with random spacing
    task automatic write(input logic [21:0] addr, input logic [31:0] data, output logic [1:0] resp,
                         input logic [3:0] strb = 4'hF);
      int address_wait;
      int data_wait;
      int response_wait;
      lock.get();
      accesses++;
      address_wait = 0;
      data_wait = 0;
      response_wait = 0;
      fork
        begin
          idle_cycles($urandom_range(max_delay));
          cb.awaddr <= addr;
          cb.awvalid <= 1;
          do @(cb); while (!(cb.awvalid && cb.awready) && ++address_wait < timeout_cycles);
          cb.awvalid <= 0;
        end
        begin
          idle_cycles($urandom_range(max_delay));
          cb.wdata <= data;
          cb.wstrb <= strb;
          cb.wvalid <= 1;
          do @(cb); while (!(cb.wvalid && cb.wready) && ++data_wait < timeout_cycles);
          cb.wvalid <= 0;
        end
      join
      idle_cycles($urandom_range(max_delay));
      cb.bready <= 1;
      do @(cb); while (!(cb.bready && cb.bvalid) && ++response_wait < timeout_cycles);
      cb.bready <= 0;
      resp = cb.bresp;
      if (address_wait >= timeout_cycles || data_wait >= timeout_cycles || response_wait >= timeout_cycles) begin
        fail($sformatf("write %06x timed out", addr));
        resp = 2'b11;
      end
      lock.put();
    endtask

    task automatic read(input logic [21:0] addr, output logic [31:0] data, output logic [1:0] resp);
      int address_wait;
      int response_wait;
      lock.get();
      accesses++;
      address_wait = 0;
      response_wait = 0;
      idle_cycles($urandom_range(max_delay));
      cb.araddr <= addr;
      cb.arvalid <= 1;
      do @(cb); while (!(cb.arvalid && cb.arready) && ++address_wait < timeout_cycles);
      cb.arvalid <= 0;
      idle_cycles($urandom_range(max_delay));
      cb.rready <= 1;
      do @(cb); while (!(cb.rready && cb.rvalid) && ++response_wait < timeout_cycles);
      cb.rready <= 0;
      data = cb.rdata;
      resp = cb.rresp;
      if (address_wait >= timeout_cycles || response_wait >= timeout_cycles) begin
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

    // Back-to-back writes with up to four outstanding, for bulk configuration. The queues are copies,
    // because Verilator passes a const ref argument on to fork branches as a plain reference, which
    // the compiler refuses.
    task automatic write_stream(input logic [21:0] addr[$], input logic [31:0] data[$]);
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
          while (i - answered >= 4 && stalled < timeout_cycles) @(cb);
          cb.awaddr <= addr[i];
          cb.awvalid <= 1;
          do @(cb); while (!(cb.awvalid && cb.awready) && stalled < timeout_cycles);
          cb.awvalid <= 0;
        end
        for (int i = 0; i < count; i++) begin
          while (i - answered >= 4 && stalled < timeout_cycles) @(cb);
          cb.wdata <= data[i];
          cb.wstrb <= 4'hF;
          cb.wvalid <= 1;
          do @(cb); while (!(cb.wvalid && cb.wready) && stalled < timeout_cycles);
          cb.wvalid <= 0;
        end
        begin
          cb.bready <= 1;
          while (answered < count && stalled < timeout_cycles) begin
            @(cb);
            stalled++;
            if (cb.bready && cb.bvalid) begin
              if (cb.bresp != 2'b00) fail($sformatf("write %06x = %08x answered %0d", addr[answered],
                                                    data[answered], cb.bresp));
              answered++;
              stalled = 0;
            end
          end
          cb.bready <= 0;
        end
      join
      accesses += answered;
      if (answered < count) fail($sformatf("bulk write stalled after %0d of %0d", answered, count));
      lock.put();
    endtask

  endclass

  bus_access access = new;

  task automatic write(input logic [21:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    access.write(addr, data, resp, strb);
  endtask

  task automatic read(input logic [21:0] addr, output logic [31:0] data, output logic [1:0] resp);
    access.read(addr, data, resp);
  endtask

  task automatic write_ok(input logic [21:0] addr, input logic [31:0] data, input bit expect_error = 0);
    access.write_ok(addr, data, expect_error);
  endtask

  task automatic expect_read(input logic [21:0] addr, input logic [31:0] value,
                             input logic [31:0] mask = '1, input bit expect_error = 0);
    access.expect_read(addr, value, mask, expect_error);
  endtask

  task automatic write_stream(const ref logic [21:0] addr[$], const ref logic [31:0] data[$]);
    access.write_stream(addr, data);
  endtask

endmodule
