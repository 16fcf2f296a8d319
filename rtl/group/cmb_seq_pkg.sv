// Planned pass shared by the sequencer context and its walker
package cmb_seq_pkg;
  import cmb_pkg::*;

  localparam int unsigned OP_INDEX_W = $clog2(MAX_OPS);
  localparam int unsigned REPEAT_W = 8;
  localparam int unsigned DELAY_W = 24;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned TICK_W = (1 << SHIFT_W) - 1;
  localparam int unsigned GAP_W = 3;

  // One planned pass, a delay or the end of the program
  typedef struct packed {
    kind_e                 kind;
    desc_t                 desc;
    op_t [MAX_OPS-1:0]     ops;
    logic [OP_INDEX_W-1:0] op_last;
    logic [REPEAT_W-1:0]   repeat_last;
    logic [ADDR_W-1:0]     step_last;
    logic [DELAY_W-1:0]    delay_last;
    logic [TICK_W-1:0]     tick_last;
    logic                  has_write;
    logic [OP_INDEX_W-1:0] first_write;
  } pass_t;

endpackage
