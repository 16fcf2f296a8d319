// Instance table of the scheduler proof: two groups of two test collars
package cmb_cfg_pkg;
  import cmb_pkg::*;

  localparam int unsigned NUM_GROUPS  = 2;
  localparam int unsigned NUM_COLLARS = 2;
  localparam int unsigned NUM_MEMS    = NUM_GROUPS * NUM_COLLARS;
  localparam int unsigned GROUP_W     = 1;
  localparam int unsigned COLLAR_W    = 1;
  localparam int unsigned MEM_W       = 2;

  localparam int unsigned GROUP_TYPES [NUM_MEMS] = '{
    TYPE_TA, TYPE_TA,
    TYPE_TC, TYPE_TA};

  function automatic int unsigned mem_type(input int unsigned group, input int unsigned collar);
    return GROUP_TYPES[group * NUM_COLLARS + collar];
  endfunction

endpackage
