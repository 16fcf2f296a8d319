// Reference functions shared by the checkers and testbenches
package cmb_dv_pkg;
  import cmb_pkg::*;

  // Array shape and scramble of one address generator or memory type
  typedef struct packed {
    int unsigned mux;
    int unsigned rows;
    int unsigned row_twist;
    int unsigned col_reverse;
  } geometry_t;

  typedef struct packed {
    logic        exists;
    int unsigned row;
    int unsigned col;
    int unsigned addr;
  } neighbour_t;

  function automatic geometry_t type_geometry(input int unsigned type_id);
    geometry_t geometry;
    geometry.mux         = MEM_TYPES[type_id].mux;
    geometry.rows        = MEM_TYPES[type_id].rows;
    geometry.row_twist   = MEM_TYPES[type_id].row_twist;
    geometry.col_reverse = MEM_TYPES[type_id].col_reverse;
    return geometry;
  endfunction

  // Scramble between a logical address and row * mux + column. It is its own inverse, so
  // the same call maps either way.
  function automatic int unsigned scramble(input geometry_t geometry, input int unsigned address);
    int unsigned row;
    int unsigned col;
    int unsigned col_bits;
    int unsigned result_col;
    row      = address / geometry.mux;
    col      = address % geometry.mux;
    col_bits = $clog2(geometry.mux);
    if (geometry.row_twist != 0 && (row & 2) != 0) row = row ^ 1;
    result_col = col;
    if (geometry.col_reverse != 0) begin
      result_col = 0;
      for (int unsigned b = 0; b < col_bits; b++) begin
        if (((col >> b) & 1) != 0) result_col |= 1 << (col_bits - 1 - b);
      end
    end
    return row * geometry.mux + result_col;
  endfunction

  // Paired-read neighbour of physical cell (row, col) at a relation, with its logical
  // address. Past an edge, or with no relation, exists is low and addr is 0.
  function automatic neighbour_t neighbour_at(input geometry_t geometry, input pair_e pair,
                                              input int unsigned row, input int unsigned col);
    neighbour_t neighbour;
    neighbour.exists = 1'b0;
    neighbour.row    = row;
    neighbour.col    = col;
    neighbour.addr   = 0;
    case (pair)
      PAIR_COL_NEXT: begin
        neighbour.col    = col + 1;
        neighbour.exists = (col + 1 < geometry.mux);
      end
      PAIR_COL_PREV: begin
        neighbour.col    = col - 1;
        neighbour.exists = (col > 0);
      end
      PAIR_ROW_NEXT: begin
        neighbour.row    = row + 1;
        neighbour.exists = (row + 1 < geometry.rows);
      end
      PAIR_ROW_PREV: begin
        neighbour.row    = row - 1;
        neighbour.exists = (row > 0);
      end
      default: ;
    endcase
    if (neighbour.exists) begin
      neighbour.addr = scramble(geometry, neighbour.row * geometry.mux + neighbour.col);
    end
    return neighbour;
  endfunction

  // One step of a ROM signature register of the given width. The caller passes the
  // polynomial, so a test can hold its own copy of the specification's taps.
  function automatic bit [DATA_W-1:0] sig_step(input int unsigned width,
                                               input bit [DATA_W-1:0] poly,
                                               input bit [DATA_W-1:0] state,
                                               input bit [DATA_W-1:0] word);
    bit [DATA_W-1:0] mask;
    bit [DATA_W-1:0] next;
    mask = (width >= DATA_W) ? '1 : ((DATA_W'(1) << width) - DATA_W'(1));
    next = (state << 1) & mask;
    if (state[width-1]) next ^= poly;
    return next ^ (word & mask);
  endfunction

endpackage
