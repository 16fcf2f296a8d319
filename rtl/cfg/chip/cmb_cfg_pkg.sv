// Instance table of the chip: 8 groups of 24 collars
package cmb_cfg_pkg;
  import cmb_pkg::*;

  localparam int unsigned NUM_GROUPS = 8;
  localparam int unsigned NUM_COLLARS = 24;
  localparam int unsigned NUM_MEMS = NUM_GROUPS * NUM_COLLARS;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned COLLAR_W = 5;
  localparam int unsigned MEM_W = 8;

  // Collar types of one group, by collar number
  localparam int unsigned LOW_GROUP[NUM_COLLARS] = '{
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_BUF,
      TYPE_BUF,
      TYPE_BUF,
      TYPE_BUF,
      TYPE_FIFO,
      TYPE_FIFO,
      TYPE_FIFO,
      TYPE_FIFO,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF
  };

  localparam int unsigned HIGH_GROUP[NUM_COLLARS] = '{
      TYPE_CACHE,
      TYPE_CACHE,
      TYPE_CACHE,
      TYPE_CACHE,
      TYPE_CACHE,
      TYPE_CACHE,
      TYPE_CACHE,
      TYPE_CACHE,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_SPAD,
      TYPE_FIFO,
      TYPE_FIFO,
      TYPE_FIFO,
      TYPE_FIFO,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF,
      TYPE_RF
  };

  // Type of memory number g * NUM_COLLARS + c
  function automatic int unsigned mem_type(input int unsigned group, input int unsigned collar);
    return (group < 4) ? LOW_GROUP[collar] : HIGH_GROUP[collar];
  endfunction

  // Golden ROM signatures by instance; this build has no ROM
  function automatic logic [DATA_W-1:0] rom_golden(input int unsigned group,
                                                   input int unsigned collar);
    return '0;
  endfunction

endpackage
