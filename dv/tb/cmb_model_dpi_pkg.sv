// Reference model entry points (dv/model/cmb_model.h)
package cmb_model_dpi_pkg;

  // Fault kinds
  localparam int FAULT_STUCK_AT     = 0;
  localparam int FAULT_TRANSITION   = 1;
  localparam int FAULT_ADDR_NONE    = 2;
  localparam int FAULT_ADDR_MULTI   = 3;
  localparam int FAULT_ADDR_ALIAS   = 4;
  localparam int FAULT_STATE_CPL    = 5;
  localparam int FAULT_IDEM_CPL     = 6;
  localparam int FAULT_DISTURB_CPL  = 7;
  localparam int FAULT_READ_DISTURB = 8;
  localparam int FAULT_RETENTION    = 9;
  localparam int FAULT_KINDS        = 10;

  // Model set-up
  import "DPI-C" function void cmb_model_reset();
  import "DPI-C" function void cmb_model_add_memory(int mem, int mem_type);
  import "DPI-C" function void cmb_model_set_program_word(int elem, int word, int value);
  import "DPI-C" function void cmb_model_select_program(int sel);
  import "DPI-C" function int cmb_model_check_program();

  // Fault list
  import "DPI-C" function int cmb_model_add_fault(int mem, int kind, int addr, int bit_index,
                                                  int aggr_addr, int aggr_bit, int value, int param);
  import "DPI-C" function void cmb_model_random_faults(int mem, int kind, int count, int seed);

  // Prediction
  import "DPI-C" function void cmb_model_predict();
  import "DPI-C" function int cmb_model_op_count(int mem);
  import "DPI-C" function void cmb_model_get_op(int mem, int index, output int write,
                                                output int addr, output bit [255:0] data,
                                                output bit [31:0] mask);
  import "DPI-C" function int cmb_model_fail(int mem);
  import "DPI-C" function void cmb_model_col_fail(int mem, output bit [255:0] vector);
  import "DPI-C" function int cmb_model_fail_read_count(int mem);
  import "DPI-C" function void cmb_model_get_fail_read(int mem, int number, output int op_index,
                                                       output int addr, output bit [255:0] expected,
                                                       output bit [255:0] actual);
  import "DPI-C" function longint cmb_model_ops_per_memory(int mem_type);
  import "DPI-C" function longint cmb_model_schedule_bound(int budget);

  // Faulty storage behind the macro models
  import "DPI-C" function void cmb_mem_clear(int mem);
  import "DPI-C" function void cmb_mem_write(int mem, int addr, input bit [255:0] data,
                                             input bit [31:0] mask, input longint cycle);
  import "DPI-C" function void cmb_mem_read(int mem, int addr, output bit [255:0] data,
                                            input longint cycle);

  // Redundancy analysis
  import "DPI-C" function void cmb_ra_begin(int slot, int mem_type, input bit [67:0] live);
  import "DPI-C" function void cmb_ra_fail(int slot, int row, input bit [255:0] vector);
  import "DPI-C" function int cmb_ra_end(int slot, output bit [67:0] solution, output int new_alloc,
                                         output int unrepairable);
  import "DPI-C" function int cmb_ra_pass_repairable(int slot);
  import "DPI-C" function longint cmb_ra_pass_fails(int slot);

  // Random fault maps for the RA
  import "DPI-C" function void cmb_ra_map_new(int slot, int mem_type, int seed, int index);
  import "DPI-C" function void cmb_ra_map_live(int slot, output bit [67:0] live);
  import "DPI-C" function int cmb_ra_map_pass(int slot, input bit [67:0] repair);
  import "DPI-C" function int cmb_ra_map_get(int slot, int number, output bit [255:0] vector);
  import "DPI-C" function int cmb_ra_map_predict(int slot, input bit [67:0] live, output bit [67:0] solution,
                                                 output int new_alloc, output int unrepairable);
  import "DPI-C" function int cmb_ra_map_check(int slot, input bit [67:0] repair);
  import "DPI-C" function int cmb_ra_map_repairable(int slot);
  import "DPI-C" function void cmb_ra_map_print(int slot);

endpackage
