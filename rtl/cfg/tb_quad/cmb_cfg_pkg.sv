// Instance table of the four-group test build: two collars of one test type in each group
package cmb_cfg_pkg;
  import cmb_pkg::*;

  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned NUM_COLLARS = 2;
  localparam int unsigned NUM_MEMS = NUM_GROUPS * NUM_COLLARS;
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned COLLAR_W = 1;
  localparam int unsigned MEM_W = 3;

  localparam int unsigned GROUP_TYPES[NUM_MEMS] = '{
      TYPE_TA,
      TYPE_TA,
      TYPE_TB,
      TYPE_TB,
      TYPE_TC,
      TYPE_TC,
      TYPE_TD,
      TYPE_TD
  };

  function automatic int unsigned mem_type(input int unsigned group, input int unsigned collar);
    return GROUP_TYPES[group*NUM_COLLARS+collar];
  endfunction

  // Golden ROM signatures by instance; this build has no ROM
  function automatic logic [DATA_W-1:0] rom_golden(input int unsigned group,
                                                   input int unsigned collar);
    return '0;
  endfunction

endpackage
