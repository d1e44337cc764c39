module tb;
  rx_stream_bench #(.CFG(stg_pkg::STG_CFG_REDUCED)) bench ();
endmodule
