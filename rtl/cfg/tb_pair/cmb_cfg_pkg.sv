// Instance table of the two-port test build: one group of two-port and single-port collars
package cmb_cfg_pkg;
  import cmb_pkg::*;

  localparam int unsigned NUM_GROUPS = 1;
  localparam int unsigned NUM_COLLARS = 5;
  localparam int unsigned NUM_MEMS = NUM_GROUPS * NUM_COLLARS;
  localparam int unsigned GROUP_W = 1;
  localparam int unsigned COLLAR_W = 3;
  localparam int unsigned MEM_W = 3;

  localparam int unsigned GROUP_TYPES[NUM_COLLARS] = '{
      TYPE_FIFO,
      TYPE_TE,
      TYPE_TC,
      TYPE_TA,
      TYPE_TB
  };

  function automatic int unsigned mem_type(input int unsigned group, input int unsigned collar);
    return (group < NUM_GROUPS) ? GROUP_TYPES[collar] : GROUP_TYPES[0];
  endfunction

  // Golden ROM signatures by instance; this build has no ROM
  function automatic logic [DATA_W-1:0] rom_golden(input int unsigned group,
                                                   input int unsigned collar);
    return '0;
  endfunction

endpackage
