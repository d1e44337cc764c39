module site_steps_mod (
  input  logic [stg_pkg::LEN_W-1:0]       payload_bytes,
  input  logic [1:0]                      order,
  output logic [stg_pkg::PRBS_W-1:0] steps
);

  import stg_strm_pkg::*;

  assign steps = steps_mod({payload_bytes, 3'b000}, order);

endmodule
