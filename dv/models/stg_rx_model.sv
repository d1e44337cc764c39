// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module stg_rx_model #(
  parameter int PORT = 0
) (
  input logic         clk,
  input longint       word,
  input logic         quiet,
  input logic [63:0]  txd,
  input logic [7:0]   txc
);

  import stg_dv_pkg::*;

  stg_timeline  timeline = new();
  stg_rx_record frames[$];
  int           errors;
  int           cut;

  bit           in_frame;
  stg_rx_record current;

  // the wire is read as it stood just before the edge, whatever the design updates in that step
  clocking cb @(posedge clk);
    default input #1step;
    input word, quiet, txd, txc;
  endclocking

  function automatic bit is_preamble(logic [63:0] d, logic [7:0] c);
    return c == 8'h01 && d == 64'hD555_5555_5555_55FB;
  endfunction

  function automatic bit is_idle_lane(logic [63:0] d, logic [7:0] c, int j);
    return c[j] && d[8*j+:8] == 8'h07;
  endfunction

  task automatic fail(string text);
    if (cb.quiet) return;
    errors++;
    $error("rx port %0d word %0d: %s", PORT, cb.word, text);
  endtask

  always @(cb) begin
    if ($isunknown({cb.txd, cb.txc})) begin
      if (!cb.quiet) fail($sformatf("unknown value txd %h txc %h", cb.txd, cb.txc));
      in_frame <= 0;
    end else if (!in_frame) begin
      if (is_preamble(cb.txd, cb.txc)) begin
        current = new();
        current.start_word = cb.word;
        in_frame <= 1;
      end else if (cb.txc != 8'hFF || cb.txd != {8{8'h07}}) begin
        for (int j = 0; j < 8; j++) begin
          if (!is_idle_lane(cb.txd, cb.txc, j)) begin
            fail($sformatf("lane %0d carries %02x txc %0b between frames", j, cb.txd[8*j+:8], cb.txc[j]));
            break;
          end
        end
      end
    end else begin
      bit done;
      done = 0;
      for (int j = 0; j < 8 && !done; j++) begin
        if (!cb.txc[j]) begin
          current.data.push_back(cb.txd[8*j+:8]);
        end else if (cb.txd[8*j+:8] == 8'hFD) begin
          current.term_byte = cb.word * 8 + j;
          for (int k = j + 1; k < 8; k++) begin
            if (!is_idle_lane(cb.txd, cb.txc, k)) fail($sformatf("lane %0d after the terminate is not idle", k));
          end
          frames.push_back(current);
          done = 1;
        end else begin
          if (cb.quiet) cut++;
          else fail($sformatf("control %02x in lane %0d inside a frame", cb.txd[8*j+:8], j));
          done = 1;
        end
      end
      if (done) in_frame <= 0;
    end
  end

endmodule
