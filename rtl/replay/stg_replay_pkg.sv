package stg_replay_pkg;

  import stg_pkg::*;

  // Buffer positions count 64-byte rows and 16-byte slots modulo twice the largest buffer, so two
  // positions that are at most one buffer apart order correctly through the sign of their
  // difference.
  localparam int unsigned RP_BUF_BYTES_MAX = 32768;
  localparam int unsigned RP_ROW_BYTES = 64;
  localparam int unsigned RP_SLOT_BYTES = 16;
  localparam int unsigned RP_SLOTS_PER_ROW = RP_ROW_BYTES / RP_SLOT_BYTES;
  localparam int unsigned RP_ROWC_W = $clog2(RP_BUF_BYTES_MAX / RP_ROW_BYTES) + 2;
  localparam int unsigned RP_SLOTC_W = RP_ROWC_W + 2;

  localparam int unsigned RP_OFF_W = 32;
  localparam int unsigned RP_LOOP_W = 32;
  localparam int unsigned RP_REL_SEC_W = 32;
  localparam int unsigned RP_HDR_LEN_W = 16;

  // bursts never cross 1 KB
  localparam int unsigned RP_BOUNDARY_ROWS = 16;
  localparam int unsigned RP_BEATS_W = 5;

  typedef logic [RP_ROWC_W-1:0] rp_row_t;
  typedef logic [RP_SLOTC_W-1:0] rp_slot_t;

  // a record's place: its header slot, offset in the capture, loop and loop start
  typedef struct packed {
    rp_slot_t             pos;
    logic [RP_OFF_W-1:0]  offset;
    logic [RP_LOOP_W-1:0] loop;
    stg_time_t            start;
  } rp_place_t;

  // place of the next record to emit, which opens the loop after place.loop when next_loop is set
  typedef struct packed {
    rp_place_t place;
    logic      next_loop;
  } rp_resume_t;

  typedef enum logic [1:0] {
    RP_ITEM_RECORD = 2'd0,
    RP_ITEM_FORMAT = 2'd1,
    RP_ITEM_BUS    = 2'd2
  } rp_item_kind_e;

  // parser to emission, one record or the error that ends the capture
  typedef struct packed {
    rp_item_kind_e           kind;
    rp_place_t               place;
    rp_slot_t                next_pos;
    logic [RP_OFF_W-1:0]     next_offset;
    rp_row_t                 end_row;
    logic                    loop_end;
    logic                    last_loop;
    logic                    anchor;
    logic [RP_REL_SEC_W-1:0] rel_sec;
    logic [NS_W-1:0]         rel_ns;
    stg_rp_attr_t            attr;
  } rp_item_t;

  // emitted record not yet taken by the lane
  typedef struct packed {
    rp_place_t        place;
    rp_slot_t         next_pos;
    logic [LEN_W-1:0] len;
  } rp_pend_t;

  // record taken by the lane, whose lines are read out in order
  typedef struct packed {
    rp_slot_t         pos;
    rp_slot_t         next_pos;
    logic [LEN_W-1:0] len;
  } rp_copy_t;

  // a before b, for positions less than half the counter range apart
  function automatic logic row_before(rp_row_t a, rp_row_t b);
    rp_row_t difference;
    difference = a - b;
    return difference[RP_ROWC_W-1];
  endfunction

  // A 48-bit value (seconds or a byte address) plus or minus a 32-bit one. The low word is added
  // in two 16-bit halves formed side by side, the upper one for both carries, and the high half
  // of the result is picked by the carry of the word, so that no carry chain is longer than 16.
  localparam int unsigned RP_WIDE_W = 48;
  localparam int unsigned RP_WORD_W = 32;
  localparam int unsigned RP_HALF_W = RP_WORD_W / 2;

  function automatic logic [RP_WIDE_W-1:0] wide_add(logic [RP_WIDE_W-1:0] a,
                                                    logic [RP_WORD_W-1:0] b, logic carry);
    logic [RP_HALF_W:0] low;
    logic [RP_HALF_W:0] upper_plain;
    logic [RP_HALF_W:0] upper_carry;
    logic [RP_HALF_W:0] upper;
    low = {1'b0, a[RP_HALF_W-1:0]} + {1'b0, b[RP_HALF_W-1:0]} + (RP_HALF_W + 1)'(carry);
    upper_plain = {1'b0, a[RP_WORD_W-1:RP_HALF_W]} + {1'b0, b[RP_WORD_W-1:RP_HALF_W]};
    upper_carry = {1'b0, a[RP_WORD_W-1:RP_HALF_W]} + {1'b0, b[RP_WORD_W-1:RP_HALF_W]} + 1'b1;
    upper = low[RP_HALF_W] ? upper_carry : upper_plain;
    return {
      upper[RP_HALF_W] ? a[RP_WIDE_W-1:RP_WORD_W] + 1'b1 : a[RP_WIDE_W-1:RP_WORD_W],
      upper[RP_HALF_W-1:0],
      low[RP_HALF_W-1:0]
    };
  endfunction

  function automatic logic [RP_WIDE_W-1:0] wide_sub(logic [RP_WIDE_W-1:0] a,
                                                    logic [RP_WORD_W-1:0] b, logic borrow);
    logic [RP_HALF_W:0] low;
    logic [RP_HALF_W:0] upper_plain;
    logic [RP_HALF_W:0] upper_borrow;
    logic [RP_HALF_W:0] upper;
    low = {1'b0, a[RP_HALF_W-1:0]} - {1'b0, b[RP_HALF_W-1:0]} - (RP_HALF_W + 1)'(borrow);
    upper_plain = {1'b0, a[RP_WORD_W-1:RP_HALF_W]} - {1'b0, b[RP_WORD_W-1:RP_HALF_W]};
    upper_borrow = {1'b0, a[RP_WORD_W-1:RP_HALF_W]} - {1'b0, b[RP_WORD_W-1:RP_HALF_W]} - 1'b1;
    upper = low[RP_HALF_W] ? upper_borrow : upper_plain;
    return {
      upper[RP_HALF_W] ? a[RP_WIDE_W-1:RP_WORD_W] - 1'b1 : a[RP_WIDE_W-1:RP_WORD_W],
      upper[RP_HALF_W-1:0],
      low[RP_HALF_W-1:0]
    };
  endfunction

  // seconds plus one with the halves formed side by side
  localparam int unsigned RP_SEC_LOW_W = SEC_W / 2;

  function automatic logic [SEC_W-1:0] sec_inc(logic [SEC_W-1:0] sec);
    logic [SEC_W-1:0] result;
    result[RP_SEC_LOW_W-1:0] = sec[RP_SEC_LOW_W-1:0] + 1'b1;
    result[SEC_W-1:RP_SEC_LOW_W] = (&sec[RP_SEC_LOW_W-1:0]) ? sec[SEC_W-1:RP_SEC_LOW_W] + 1'b1
                                                           : sec[SEC_W-1:RP_SEC_LOW_W];
    return result;
  endfunction

endpackage
