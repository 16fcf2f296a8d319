// Instance table of the ECC test build: the small ECC types at latencies 1 and 3, spad and
// fifo at full size, and two types without ECC
package cmb_cfg_pkg;
  import cmb_pkg::*;

  localparam int unsigned NUM_GROUPS = 2;
  localparam int unsigned NUM_COLLARS = 4;
  localparam int unsigned NUM_MEMS = NUM_GROUPS * NUM_COLLARS;
  localparam int unsigned GROUP_W = 1;
  localparam int unsigned COLLAR_W = 2;
  localparam int unsigned MEM_W = 3;

  localparam int unsigned GROUP_TYPES[NUM_MEMS] = '{
      TYPE_EA,
      TYPE_EB,
      TYPE_SPAD,
      TYPE_TF,
      TYPE_EB,
      TYPE_EA,
      TYPE_FIFO,
      TYPE_RF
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
