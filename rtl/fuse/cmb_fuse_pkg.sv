// Walk modes shared by the fuse controller and its chain walk
package cmb_fuse_pkg;

  typedef enum logic [2:0] {
    MODE_LOAD   = 3'd0,
    MODE_CHECK  = 3'd1,
    MODE_INIT   = 3'd2,
    MODE_MATCH  = 3'd3,
    MODE_SIZE   = 3'd4,
    MODE_ENCODE = 3'd5
  } walk_mode_e;

endpackage
