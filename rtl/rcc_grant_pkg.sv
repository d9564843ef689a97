// Operation kinds of the grant scheduler's demand table.
package rcc_grant_pkg;

  typedef enum logic [2:0] {
    OpRts      = 3'd0,
    OpProg     = 3'd1,
    OpSetup    = 3'd2,
    OpTeardown = 3'd3,
    OpPromote  = 3'd4,
    OpRelease  = 3'd5,
    OpRelist   = 3'd6
  } rcc_grant_op_e;

endpackage
