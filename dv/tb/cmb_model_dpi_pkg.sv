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
  localparam int FAULT_CR_STATE     = 10;
  localparam int FAULT_CR_DISTURB   = 11;
  localparam int FAULT_C_STATE      = 12;
  localparam int FAULT_KINDS        = 13;

  // ROM fault kinds, on ROM types only
  localparam int FAULT_ROM_BIT      = 13;
  localparam int FAULT_ROM_COLUMN   = 14;
  localparam int FAULT_ROM_DECODER  = 15;
  localparam int FAULT_ROM_PREVIOUS = 16;

  // Inter-port fault kinds, on two-port types only
  localparam int FAULT_PAIR_READ      = 17;
  localparam int FAULT_PAIR_READ_FLIP = 18;
  localparam int FAULT_PAIR_WRITE     = 19;
  localparam int FAULT_ALL_KINDS      = 20;

  // ROM verdicts
  localparam int ROM_NO_VERDICT = 0;
  localparam int ROM_PASS       = 1;
  localparam int ROM_FAIL       = 2;

  // Intra-word fault classes
  localparam int WC_SAF     = 0;
  localparam int WC_TF      = 1;
  localparam int WC_CFIN    = 2;
  localparam int WC_UCFST   = 3;
  localparam int WC_UCFID   = 4;
  localparam int WC_UCFDST  = 5;
  localparam int WC_RCFST   = 6;
  localparam int WC_RCFID   = 7;
  localparam int WC_RCFDST  = 8;
  localparam int WC_CRCFST  = 9;
  localparam int WC_CRCFDST = 10;
  localparam int WC_CCFST   = 11;
  localparam int WC_CLASSES = 12;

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
  import "DPI-C" function int cmb_model_op_paired(int mem, int index);
  import "DPI-C" function longint cmb_model_paired_reads(int mem_type);
  import "DPI-C" function int cmb_model_charged_weight(int mem_type);
  import "DPI-C" function int cmb_model_fail(int mem);
  import "DPI-C" function void cmb_model_col_fail(int mem, output bit [255:0] vector);
  import "DPI-C" function int cmb_model_fail_read_count(int mem);
  import "DPI-C" function void cmb_model_get_fail_read(int mem, int number, output int op_index,
                                                       output int addr, output bit [255:0] expected,
                                                       output bit [255:0] actual);
  import "DPI-C" function longint cmb_model_ops_per_memory(int mem_type);
  import "DPI-C" function longint cmb_model_schedule_bound(int budget);

  // Transparent in-field test
  localparam int PROG_TRAN_MARCH_CM = 12;
  localparam int PROG_TRAN_MARCH_LR = 13;
  localparam int PROG_TRAN_CM_UCFST = 14;
  localparam int START_PROG_ERR     = 32'h01;
  localparam int START_BUDGET_ERR   = 32'h02;
  localparam int START_MODE_ERR     = 32'h40;
  import "DPI-C" function void cmb_model_set_transparent(int enable);
  import "DPI-C" function void cmb_model_set_infield(int enable);
  import "DPI-C" function int cmb_model_start_error();
  import "DPI-C" function int cmb_model_set_word(int mem, int addr, input bit [255:0] data);
  import "DPI-C" function int cmb_model_get_word(int mem, int addr, output bit [255:0] data);
  import "DPI-C" function int cmb_model_op_lead(int mem, int index);
  import "DPI-C" function int cmb_model_op_gap(int mem, int index);
  import "DPI-C" function longint cmb_model_op_cycle(int mem, int index);
  import "DPI-C" function longint cmb_model_cycles_per_memory(int mem_type);
  import "DPI-C" function int cmb_model_signature_fails(int mem);
  import "DPI-C" function int cmb_model_signature_aliases(int mem);
  import "DPI-C" function int cmb_model_refused_element();
  import "DPI-C" function int cmb_model_held_pattern(int mem, int ops, int addr,
                                                     output bit [255:0] pattern);

  // ROM content, golden and predicted signatures, verdict and launch
  import "DPI-C" function int cmb_model_load_rom(int mem, string path);
  import "DPI-C" function int cmb_model_set_rom_word(int mem, int addr, input bit [255:0] data);
  import "DPI-C" function void cmb_model_get_rom_word(int mem, int addr, output bit [255:0] data);
  import "DPI-C" function void cmb_model_set_rom_golden(int mem, input bit [255:0] golden);
  import "DPI-C" function int cmb_model_rom_golden(int mem, output bit [255:0] golden);
  import "DPI-C" function int cmb_model_signature(int mem, output bit [255:0] signature);
  import "DPI-C" function int cmb_model_rom_verdict(int mem);
  import "DPI-C" function int cmb_model_tested(int mem);
  import "DPI-C" function int cmb_model_type_launched(int mem_type);

  // Physical row and column select of a logical address
  import "DPI-C" function void cmb_model_coord(int mem_type, int addr, output int row, output int column);
  import "DPI-C" function int cmb_model_address(int mem_type, int row, int column);

  // Fail log
  // The mode takes MODE.DIAG_MODE (cmb_pkg::diag_mode_e)
  import "DPI-C" function void cmb_model_set_diag_mode(int mode);
  import "DPI-C" function void cmb_model_set_session(int mem, int session);
  import "DPI-C" function int cmb_model_log_count(int mem);
  import "DPI-C" function int cmb_model_get_log(int mem, int number, output bit [95:0] record);
  import "DPI-C" function int cmb_model_log_well_formed(input bit [95:0] record);

  // ECC-aware testing: MODE.ECC_LOG, class counters, and the code of a type
  localparam int ECC_CLEAN = 0;
  localparam int ECC_CE = 1;
  localparam int ECC_DUE = 2;
  localparam int ECC_SILENT = 3;
  localparam int ECC_COUNT_CE = 0;
  localparam int ECC_COUNT_DUE = 1;
  localparam int ECC_COUNT_MISCORRECTED = 2;
  localparam int ECC_COUNT_UNDETECTED = 3;
  import "DPI-C" function void cmb_model_set_ecc_log(int enable);
  import "DPI-C" function int cmb_model_ecc_count(int mem, int counter);
  import "DPI-C" function int cmb_model_ecc_field(int mem_type, input bit [255:0] error);
  import "DPI-C" function int cmb_model_ecc_class(int mem_type, int word, input bit [255:0] error);
  import "DPI-C" function int cmb_model_ecc_syndrome(int mem_type, int word, input bit [255:0] error);
  import "DPI-C" function int cmb_model_ecc_words(int mem_type);
  import "DPI-C" function int cmb_model_ecc_code(int mem_type, output int n, output int k);

  // Repair passes
  import "DPI-C" function void cmb_model_set_repair_mode(int enable, int max_passes);
  import "DPI-C" function void cmb_model_set_repair(int mem, input bit [67:0] live);
  import "DPI-C" function int cmb_model_add_spare_fault(int mem, int column_spare, int spare, int position,
                                                        int column, int io, int value);
  import "DPI-C" function int cmb_model_passes(int mem);
  import "DPI-C" function int cmb_model_pass_fail_count(int mem, int pass);
  import "DPI-C" function int cmb_model_repair_result(int mem, output bit [67:0] repair);
  import "DPI-C" function void cmb_model_set_pass_session(int mem, int pass, int session);
  import "DPI-C" function int cmb_model_pass_session(int mem, int pass);
  import "DPI-C" function int cmb_model_log_pass(int mem, int number);

  // Launches: collars per group, MEM_EN and BUDGET of the START, and the SESSIONS count
  import "DPI-C" function void cmb_model_set_collars(int collars);
  import "DPI-C" function void cmb_model_set_enable(int mem, int enable);
  import "DPI-C" function void cmb_model_set_budget(int budget);
  import "DPI-C" function int cmb_model_sessions();

  // Fuse array, images and burn; a spare value is address | enable << 16 | retired << 17
  localparam int MODEL_FUSE_KEEP = 0, MODEL_FUSE_LOAD = 1, MODEL_FUSE_RETIRE = 2;
  localparam int MODEL_BURN_NONE = 0, MODEL_BURN_GOOD = 1, MODEL_BURN_NOTHING = 2;
  localparam int MODEL_BURN_NO_ROOM = 3, MODEL_BURN_VERIFY = 4, MODEL_BURN_NOT_FOUND = 5;

  import "DPI-C" function void cmb_fuse_clear();
  import "DPI-C" function void cmb_fuse_set_word(int index, int value);
  import "DPI-C" function int cmb_fuse_get_word(int index);
  import "DPI-C" function int cmb_fuse_plan(int mem, int spare, int action, int address);
  import "DPI-C" function int cmb_fuse_encode(int at);
  import "DPI-C" function int cmb_fuse_load();
  import "DPI-C" function int cmb_fuse_bad_images();
  import "DPI-C" function int cmb_fuse_next_word();
  import "DPI-C" function int cmb_fuse_burn_word();
  import "DPI-C" function int cmb_fuse_spare(int mem, int spare);
  import "DPI-C" function int cmb_fuse_set_present(int mem, int spare, int value);
  import "DPI-C" function int cmb_fuse_burn();
  // Intra-word fault list
  import "DPI-C" function int cmb_model_word_fault_count(int mem_type, int fault_class);
  import "DPI-C" function int cmb_model_word_fault(int mem_type, int fault_class, int number, int addr,
                                                   output int kind, output int bit_index,
                                                   output int aggr_addr, output int aggr_bit,
                                                   output int value, output int param);

  // Faulty storage behind the macro models
  import "DPI-C" function void cmb_mem_clear(int mem);
  import "DPI-C" function void cmb_mem_write(int mem, int addr, input bit [255:0] data,
                                             input bit [31:0] mask, input longint cycle);
  import "DPI-C" function void cmb_mem_read(int mem, int addr, output bit [255:0] data,
                                            input longint cycle);
  import "DPI-C" function void cmb_mem_peek(int mem, int addr, output bit [255:0] data);
  import "DPI-C" function void cmb_mem_write_bits(int mem, int addr, input bit [255:0] data,
                                                  input bit [255:0] enables, input longint cycle);
  import "DPI-C" function void cmb_mem_read_bits(int mem, int addr, output bit [255:0] data,
                                                 input bit [255:0] enables, input longint cycle);
  import "DPI-C" function void cmb_mem_pair(int mem, int rd_addr, int wr_addr, input bit [255:0] data,
                                            input bit [31:0] mask, input longint cycle);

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
  import "DPI-C" function int cmb_ra_map_lean(int slot, input bit [67:0] repair);
  import "DPI-C" function int cmb_ra_map_get(int slot, int number, output bit [255:0] vector);
  import "DPI-C" function int cmb_ra_map_predict(int slot, input bit [67:0] live, output bit [67:0] solution,
                                                 output int new_alloc, output int unrepairable);
  import "DPI-C" function int cmb_ra_map_check(int slot, input bit [67:0] repair);
  import "DPI-C" function int cmb_ra_map_repairable(int slot);
  import "DPI-C" function void cmb_ra_map_print(int slot);

endpackage
