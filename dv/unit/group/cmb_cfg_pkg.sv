// Instance table of the sequencer unit tests: one group of three collars
package cmb_cfg_pkg;
  import cmb_pkg::*;

  localparam int unsigned NUM_GROUPS = 1;
  localparam int unsigned NUM_COLLARS = 3;
  localparam int unsigned NUM_MEMS = NUM_GROUPS * NUM_COLLARS;
  localparam int unsigned GROUP_W = 1;
  localparam int unsigned COLLAR_W = 2;
  localparam int unsigned MEM_W = 2;

  localparam int unsigned GROUP_TYPES[NUM_COLLARS] = '{TYPE_TF, TYPE_TH, TYPE_TA};

  function automatic int unsigned mem_type(input int unsigned group, input int unsigned collar);
    return (group < NUM_GROUPS) ? GROUP_TYPES[collar] : GROUP_TYPES[0];
  endfunction

  function automatic logic [DATA_W-1:0] rom_golden(input int unsigned group,
                                                   input int unsigned collar);
    return '0;
  endfunction

endpackage
