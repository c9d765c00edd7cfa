// Duplicate discard types that do not depend on the table size
package kf_ddt_pkg;

  localparam int STAMP_W = 8;

  typedef logic [STAMP_W-1:0] stamp_t;

  typedef enum logic [1:0] {
    OP_LOOKUP = 2'd0,
    OP_OWN    = 2'd1,
    OP_SWEEP  = 2'd2
  } op_kind_t;

  // expired entries count as empty everywhere
  function automatic logic is_live(input logic valid, input stamp_t stamp, input stamp_t now,
                                   input logic [7:0] forget);
    stamp_t age;
    age = now - stamp;
    return valid && (age <= forget);
  endfunction

endpackage
