// Memory bus at the table's largest widths: 1RW and 1R1W superset with the repair port
interface cmb_mem_if;
  import cmb_pkg::*;

  logic                                 rd_en;
  logic [        ADDR_W-1:0]            rd_addr;
  logic                                 wr_en;
  logic [        ADDR_W-1:0]            wr_addr;
  logic [        DATA_W-1:0]            wr_data;
  logic [        MASK_W-1:0]            wr_mask;
  logic [        DATA_W-1:0]            rd_data;
  logic [MAX_SPARE_ROWS-1:0]            rep_row_en;
  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rep_row;
  logic [MAX_SPARE_COLS-1:0]            rep_col_en;
  logic [MAX_SPARE_COLS-1:0][ IO_W-1:0] rep_col_io;

  modport master(
      output rd_en,
      output rd_addr,
      output wr_en,
      output wr_addr,
      output wr_data,
      output wr_mask,
      input rd_data,
      output rep_row_en,
      output rep_row,
      output rep_col_en,
      output rep_col_io
  );

  modport slave(
      input rd_en,
      input rd_addr,
      input wr_en,
      input wr_addr,
      input wr_data,
      input wr_mask,
      output rd_data,
      input rep_row_en,
      input rep_row,
      input rep_col_en,
      input rep_col_io
  );
endinterface
