// Repair port and stuck cells of the one macro model with spares, driven by the testbench
package cmb_macro_repair_pkg;
  import cmb_pkg::*;

  // The layout top's repair port pins, copied here every time they change
  logic [MAX_SPARE_ROWS-1:0]            rep_row_en = '0;
  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rep_row = '0;
  logic [MAX_SPARE_COLS-1:0]            rep_col_en = '0;
  logic [MAX_SPARE_COLS-1:0][ IO_W-1:0] rep_col_io = '0;

  // Main array cells that read stuck_value wherever stuck_mask is set
  logic [31:0]                          stuck_mask[256] = '{default: '0};
  logic [31:0]                          stuck_value[256] = '{default: '0};

  function automatic void clear_stuck();
    for (int word = 0; word < 256; word++) begin
      stuck_mask[word]  = '0;
      stuck_value[word] = '0;
    end
  endfunction

  function automatic void stick(input logic [7:0] word, input logic [4:0] io, input bit value);
    stuck_mask[word][io]  = 1'b1;
    stuck_value[word][io] = value;
  endfunction

endpackage
