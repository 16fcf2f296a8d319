/* Chengde-MBIST transaction-level reference model, DPI-C entry points */
#ifndef CMB_MODEL_H
#define CMB_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Fault kinds for cmb_model_add_fault (doc/model.rst gives the exact rules) */
enum cmb_fault_kind {
  CMB_FAULT_STUCK_AT     = 0,  /* cell holds value */
  CMB_FAULT_TRANSITION   = 1,  /* cell cannot make the transition to value */
  CMB_FAULT_ADDR_NONE    = 2,  /* addr reaches no cell, reads return value on every bit */
  CMB_FAULT_ADDR_MULTI   = 3,  /* addr also reaches aggr_addr, reads AND (value 0) or OR (1) */
  CMB_FAULT_ADDR_ALIAS   = 4,  /* addr reaches aggr_addr's cell instead of its own */
  CMB_FAULT_STATE_CPL    = 5,  /* victim forced to value while aggressor holds param */
  CMB_FAULT_IDEM_CPL     = 6,  /* aggressor transition to param: value 0/1 forces victim, 2 inverts it */
  CMB_FAULT_DISTURB_CPL  = 7,  /* op on aggressor (param 0 read, 1 write, 2 + 2 op + x with aggressor x) */
  CMB_FAULT_READ_DISTURB = 8,  /* read of a cell holding value (2: either) flips it, param 1: deceptive */
  CMB_FAULT_RETENTION    = 9,  /* cell decays to value after more than param cycles without a write */
  CMB_FAULT_CR_STATE     = 10, /* victim forced while bits bit-1, bit+1 hold param bits 0, 1 */
  CMB_FAULT_CR_DISTURB   = 11, /* op (param bit 2) with bit-1, bit+1 at param bits 0, 1 forces or flips victim */
  CMB_FAULT_C_STATE      = 12, /* victim forced while every other bit of its word holds param */
  CMB_FAULT_KINDS        = 13, /* the kinds above are those of SRAM types */
  CMB_FAULT_ROM_BIT      = 13, /* ROM word addr reads value on bit */
  CMB_FAULT_ROM_COLUMN   = 14, /* ROM bit at column select addr reads value in every row */
  CMB_FAULT_ROM_DECODER  = 15, /* ROM addr reads aggr_addr's word (value 0), the AND (1) or the OR (2) of both */
  CMB_FAULT_ROM_PREVIOUS = 16, /* ROM read of addr directly after a read of aggr_addr returns aggr_addr's word */
  CMB_FAULT_PAIR_READ    = 17, /* two-port: read of addr beside a write at relation param, written bit = value
                                  bit 0 and cell = value bit 1, returns the inverse of the cell */
  CMB_FAULT_PAIR_READ_FLIP = 18, /* as PAIR_READ, and the cell flips */
  CMB_FAULT_PAIR_WRITE   = 19, /* two-port: write of addr beside a read of its neighbour at relation param
                                  leaves bit unchanged where it would go from the inverse to value */
  CMB_FAULT_ALL_KINDS    = 20
};

/* Intra-word fault classes of the fault simulator */
enum cmb_word_class {
  CMB_WC_SAF    = 0,
  CMB_WC_TF     = 1,
  CMB_WC_CFIN   = 2,
  CMB_WC_UCFST  = 3,
  CMB_WC_UCFID  = 4,
  CMB_WC_UCFDST = 5,
  CMB_WC_RCFST  = 6,
  CMB_WC_RCFID  = 7,
  CMB_WC_RCFDST = 8,
  CMB_WC_CRCFST = 9,
  CMB_WC_CRCFDST = 10,
  CMB_WC_CCFST  = 11,
  CMB_WC_CLASSES = 12
};

/* ECC class counters (RESULT_ECC) */
enum cmb_ecc_counter {
  CMB_ECC_COUNT_CE           = 0,
  CMB_ECC_COUNT_DUE          = 1,
  CMB_ECC_COUNT_MISCORRECTED = 2,
  CMB_ECC_COUNT_UNDETECTED   = 3,
  CMB_ECC_COUNTERS           = 4
};

/* Diagnosis modes (MODE.DIAG_MODE) */
enum cmb_diag_mode {
  CMB_DIAG_GONOGO     = 0,
  CMB_DIAG_FIRST_FAIL = 1,
  CMB_DIAG_FULL_LOG   = 2
};

/* Fuse spare actions and FUSE_STATUS.BURN_RESULT values */
enum cmb_fuse_action { CMB_FUSE_KEEP = 0, CMB_FUSE_LOAD = 1, CMB_FUSE_RETIRE = 2 };
enum cmb_burn_result {
  CMB_BURN_NONE      = 0,
  CMB_BURN_GOOD      = 1,
  CMB_BURN_NOTHING   = 2,
  CMB_BURN_NO_ROOM   = 3,
  CMB_BURN_VERIFY    = 4,
  CMB_BURN_NOT_FOUND = 5
};

/* Program select values */
enum cmb_prog_select {
  CMB_PROG_RAM       = 0,
  CMB_PROG_MATS_PLUS = 1,
  CMB_PROG_MARCH_CM  = 2,
  CMB_PROG_MARCH_LR  = 3,
  CMB_PROG_LR_UCFDST = 4,
  CMB_PROG_CM_UCFST  = 5,
  CMB_PROG_CM_RCFST  = 6,
  CMB_PROG_CM_CRCFST = 7,
  CMB_PROG_CM_CCFST  = 8,
  CMB_PROG_LR_CRCFDST = 9,
  CMB_PROG_ROM_SIG    = 10,
  CMB_PROG_TWO_PORT   = 11,
  CMB_PROG_TRAN_MARCH_CM = 12,
  CMB_PROG_TRAN_MARCH_LR = 13,
  CMB_PROG_TRAN_CM_UCFST = 14
};

/* Model set-up */
void cmb_model_reset(void);
void cmb_model_add_memory(int mem, int mem_type);
void cmb_model_set_program_word(int elem, int word, int value);
void cmb_model_select_program(int sel);
int cmb_model_check_program(void);
int cmb_model_refused_element(void);

/* Fault list */
int cmb_model_add_fault(int mem, int kind, int addr, int bit, int aggr_addr, int aggr_bit, int value,
                        int param);
void cmb_model_random_faults(int mem, int kind, int count, int seed);

/* Prediction */
void cmb_model_predict(void);
int cmb_model_op_count(int mem);
void cmb_model_get_op(int mem, int index, int *write, int *addr, svBitVecVal *data, svBitVecVal *mask);
int cmb_model_op_paired(int mem, int index);
long long cmb_model_paired_reads(int mem_type);
int cmb_model_charged_weight(int mem_type);
int cmb_model_fail(int mem);
void cmb_model_col_fail(int mem, svBitVecVal *vector);
int cmb_model_fail_read_count(int mem);
void cmb_model_get_fail_read(int mem, int number, int *op_index, int *addr, svBitVecVal *expected,
                             svBitVecVal *actual);
long long cmb_model_ops_per_memory(int mem_type);
long long cmb_model_schedule_bound(int budget);

/* Transparent in-field test: MODE.TRANSPARENT and MODE.INFIELD, the START
   errors (ERROR bits PROG_ERR, BUDGET_ERR and MODE_ERR), the start and final
   content, the op word's lead bit, write gap and issue cycle, the cycles of
   one memory, the element signature compares and the pattern that a word
   holds after a number of the memory's ops */
void cmb_model_set_transparent(int enable);
void cmb_model_set_infield(int enable);
int cmb_model_start_error(void);
int cmb_model_set_word(int mem, int addr, const svBitVecVal *data);
int cmb_model_get_word(int mem, int addr, svBitVecVal *data);
int cmb_model_op_lead(int mem, int index);
int cmb_model_op_gap(int mem, int index);
long long cmb_model_op_cycle(int mem, int index);
long long cmb_model_cycles_per_memory(int mem_type);
int cmb_model_signature_fails(int mem);
int cmb_model_signature_aliases(int mem);
int cmb_model_held_pattern(int mem, int ops, int addr, svBitVecVal *pattern);

/* ROM content (one hexadecimal word per line in address order), golden
   signatures and the predicted signature, verdict and launch */
int cmb_model_load_rom(int mem, const char *path);
int cmb_model_set_rom_word(int mem, int addr, const svBitVecVal *data);
void cmb_model_get_rom_word(int mem, int addr, svBitVecVal *data);
void cmb_model_set_rom_golden(int mem, const svBitVecVal *golden);
int cmb_model_rom_golden(int mem, svBitVecVal *golden);
int cmb_model_signature(int mem, svBitVecVal *signature);
int cmb_model_rom_verdict(int mem);
int cmb_model_tested(int mem);
int cmb_model_type_launched(int mem_type);

/* Physical row and column select of a logical address */
void cmb_model_coord(int mem_type, int addr, int *row, int *column);
int cmb_model_address(int mem_type, int row, int column);
/* Fail log */
void cmb_model_set_diag_mode(int mode);
void cmb_model_set_session(int mem, int session);
int cmb_model_log_count(int mem);
int cmb_model_get_log(int mem, int number, svBitVecVal *record);
int cmb_model_log_well_formed(const svBitVecVal *record);

/* ECC-aware testing: MODE.ECC_LOG, the predicted class counters, and the
   code, syndrome, class and record field of an error vector */
void cmb_model_set_ecc_log(int enable);
int cmb_model_ecc_count(int mem, int counter);
int cmb_model_ecc_field(int mem_type, const svBitVecVal *error);
int cmb_model_ecc_class(int mem_type, int word, const svBitVecVal *error);
int cmb_model_ecc_syndrome(int mem_type, int word, const svBitVecVal *error);
int cmb_model_ecc_words(int mem_type);
int cmb_model_ecc_code(int mem_type, int *n, int *k);

/* Repair passes: MODE.REPAIR_MODE and MAX_PASSES, the repair register at
   START, faulty spare cells, and the predicted passes and their sessions */
void cmb_model_set_repair_mode(int enable, int max_passes);
void cmb_model_set_repair(int mem, const svBitVecVal *live);
int cmb_model_add_spare_fault(int mem, int column_spare, int spare, int position, int column, int io, int value);
int cmb_model_passes(int mem);
int cmb_model_pass_fail_count(int mem, int pass);
int cmb_model_repair_result(int mem, svBitVecVal *repair);
void cmb_model_set_pass_session(int mem, int pass, int session);
int cmb_model_pass_session(int mem, int pass);
int cmb_model_log_pass(int mem, int number);

/* Launches: collars per group, MEM_EN and BUDGET of the START (every
   declared memory enabled and budget 0xFFFF by default), and the SESSIONS
   count that the batch rule gives */
void cmb_model_set_collars(int collars);
void cmb_model_set_enable(int mem, int enable);
void cmb_model_set_budget(int budget);
int cmb_model_sessions(void);

/* Fuse array, images and burn; a spare value is address | enable << 16 | retired << 17 */
void cmb_fuse_clear(void);
void cmb_fuse_set_word(int index, int value);
int cmb_fuse_get_word(int index);
int cmb_fuse_plan(int mem, int spare, int action, int address);
int cmb_fuse_encode(int at);
int cmb_fuse_load(void);
int cmb_fuse_bad_images(void);
int cmb_fuse_next_word(void);
int cmb_fuse_burn_word(void);
int cmb_fuse_spare(int mem, int spare);
int cmb_fuse_set_present(int mem, int spare, int value);
int cmb_fuse_burn(void);

/* Intra-word fault list */
int cmb_model_word_fault_count(int mem_type, int fault_class);
int cmb_model_word_fault(int mem_type, int fault_class, int number, int addr, int *kind, int *bit, int *aggr_addr,
                         int *aggr_bit, int *value, int *param);

/* Faulty storage behind the testbench's macro models */
void cmb_mem_clear(int mem);
void cmb_mem_write(int mem, int addr, const svBitVecVal *data, const svBitVecVal *mask, long long cycle);
void cmb_mem_read(int mem, int addr, svBitVecVal *data, long long cycle);
void cmb_mem_peek(int mem, int addr, svBitVecVal *data);
void cmb_mem_write_bits(int mem, int addr, const svBitVecVal *data, const svBitVecVal *enables, long long cycle);
void cmb_mem_read_bits(int mem, int addr, svBitVecVal *data, const svBitVecVal *enables, long long cycle);
void cmb_mem_pair(int mem, int rd_addr, int wr_addr, const svBitVecVal *data, const svBitVecVal *mask,
                  long long cycle);

/* Redundancy analysis: one slot per memory or testbench instance */
void cmb_ra_begin(int slot, int mem_type, const svBitVecVal *live);
void cmb_ra_fail(int slot, int row, const svBitVecVal *vector);
int cmb_ra_end(int slot, svBitVecVal *solution, int *new_alloc, int *unrepairable);
int cmb_ra_pass_repairable(int slot);
long long cmb_ra_pass_fails(int slot);

/* Random fault maps for the RA, with the map's repairability */
void cmb_ra_map_new(int slot, int mem_type, int seed, int index);
void cmb_ra_map_live(int slot, svBitVecVal *live);
int cmb_ra_map_pass(int slot, const svBitVecVal *repair);
int cmb_ra_map_lean(int slot, const svBitVecVal *repair);
int cmb_ra_map_get(int slot, int number, svBitVecVal *vector);
int cmb_ra_map_predict(int slot, const svBitVecVal *live, svBitVecVal *solution, int *new_alloc, int *unrepairable);
int cmb_ra_map_check(int slot, const svBitVecVal *repair);
int cmb_ra_map_repairable(int slot);
void cmb_ra_map_print(int slot);

/*
 * SystemVerilog imports, for reference:
 *   import "DPI-C" function void cmb_model_reset();
 *   import "DPI-C" function void cmb_model_add_memory(int mem, int mem_type);
 *   import "DPI-C" function void cmb_model_set_program_word(int elem, int word, int value);
 *   import "DPI-C" function void cmb_model_select_program(int sel);
 *   import "DPI-C" function int cmb_model_check_program();
 *   import "DPI-C" function int cmb_model_add_fault(int mem, int kind, int addr, int bit_index,
 *                                                   int aggr_addr, int aggr_bit, int value, int param);
 *   import "DPI-C" function void cmb_model_random_faults(int mem, int kind, int count, int seed);
 *   import "DPI-C" function void cmb_model_predict();
 *   import "DPI-C" function int cmb_model_op_count(int mem);
 *   import "DPI-C" function void cmb_model_get_op(int mem, int index, output int write,
 *                                                 output int addr, output bit [255:0] data,
 *                                                 output bit [31:0] mask);
 *   import "DPI-C" function int cmb_model_op_paired(int mem, int index);
 *   import "DPI-C" function longint cmb_model_paired_reads(int mem_type);
 *   import "DPI-C" function int cmb_model_charged_weight(int mem_type);
 *   import "DPI-C" function int cmb_model_fail(int mem);
 *   import "DPI-C" function void cmb_model_col_fail(int mem, output bit [255:0] vector);
 *   import "DPI-C" function int cmb_model_fail_read_count(int mem);
 *   import "DPI-C" function void cmb_model_get_fail_read(int mem, int number, output int op_index,
 *                                                        output int addr, output bit [255:0] expected,
 *                                                        output bit [255:0] actual);
 *   import "DPI-C" function longint cmb_model_ops_per_memory(int mem_type);
 *   import "DPI-C" function longint cmb_model_schedule_bound(int budget);
 *   import "DPI-C" function void cmb_model_set_transparent(int enable);
 *   import "DPI-C" function void cmb_model_set_infield(int enable);
 *   import "DPI-C" function int cmb_model_start_error();
 *   import "DPI-C" function int cmb_model_set_word(int mem, int addr, input bit [255:0] data);
 *   import "DPI-C" function int cmb_model_get_word(int mem, int addr, output bit [255:0] data);
 *   import "DPI-C" function int cmb_model_op_lead(int mem, int index);
 *   import "DPI-C" function int cmb_model_op_gap(int mem, int index);
 *   import "DPI-C" function longint cmb_model_op_cycle(int mem, int index);
 *   import "DPI-C" function longint cmb_model_cycles_per_memory(int mem_type);
 *   import "DPI-C" function int cmb_model_signature_fails(int mem);
 *   import "DPI-C" function int cmb_model_signature_aliases(int mem);
 *   import "DPI-C" function int cmb_model_refused_element();
 *   import "DPI-C" function int cmb_model_held_pattern(int mem, int ops, int addr,
 *                                                      output bit [255:0] pattern);
 *   import "DPI-C" function int cmb_model_load_rom(int mem, string path);
 *   import "DPI-C" function int cmb_model_set_rom_word(int mem, int addr, input bit [255:0] data);
 *   import "DPI-C" function void cmb_model_get_rom_word(int mem, int addr, output bit [255:0] data);
 *   import "DPI-C" function void cmb_model_set_rom_golden(int mem, input bit [255:0] golden);
 *   import "DPI-C" function int cmb_model_rom_golden(int mem, output bit [255:0] golden);
 *   import "DPI-C" function int cmb_model_signature(int mem, output bit [255:0] signature);
 *   import "DPI-C" function int cmb_model_rom_verdict(int mem);
 *   import "DPI-C" function int cmb_model_tested(int mem);
 *   import "DPI-C" function int cmb_model_type_launched(int mem_type);
 *   import "DPI-C" function void cmb_model_coord(int mem_type, int addr, output int row,
 *                                                output int column);
 *   import "DPI-C" function int cmb_model_address(int mem_type, int row, int column);
 *   import "DPI-C" function void cmb_model_set_diag_mode(int mode);
 *   import "DPI-C" function void cmb_model_set_session(int mem, int session);
 *   import "DPI-C" function int cmb_model_log_count(int mem);
 *   import "DPI-C" function int cmb_model_get_log(int mem, int number, output bit [95:0] record);
 *   import "DPI-C" function int cmb_model_log_well_formed(input bit [95:0] record);
 *   import "DPI-C" function void cmb_model_set_ecc_log(int enable);
 *   import "DPI-C" function int cmb_model_ecc_count(int mem, int counter);
 *   import "DPI-C" function int cmb_model_ecc_field(int mem_type, input bit [255:0] error);
 *   import "DPI-C" function int cmb_model_ecc_class(int mem_type, int word, input bit [255:0] error);
 *   import "DPI-C" function int cmb_model_ecc_syndrome(int mem_type, int word, input bit [255:0] error);
 *   import "DPI-C" function int cmb_model_ecc_words(int mem_type);
 *   import "DPI-C" function int cmb_model_ecc_code(int mem_type, output int n, output int k);
 *   import "DPI-C" function void cmb_model_set_repair_mode(int enable, int max_passes);
 *   import "DPI-C" function void cmb_model_set_repair(int mem, input bit [67:0] live);
 *   import "DPI-C" function int cmb_model_add_spare_fault(int mem, int column_spare, int spare,
 *                                                       int position, int column, int io, int value);
 *   import "DPI-C" function int cmb_model_passes(int mem);
 *   import "DPI-C" function int cmb_model_pass_fail_count(int mem, int pass);
 *   import "DPI-C" function int cmb_model_repair_result(int mem, output bit [67:0] repair);
 *   import "DPI-C" function void cmb_model_set_pass_session(int mem, int pass, int session);
 *   import "DPI-C" function int cmb_model_pass_session(int mem, int pass);
 *   import "DPI-C" function int cmb_model_log_pass(int mem, int number);
 *   import "DPI-C" function void cmb_model_set_collars(int collars);
 *   import "DPI-C" function void cmb_model_set_enable(int mem, int enable);
 *   import "DPI-C" function void cmb_model_set_budget(int budget);
 *   import "DPI-C" function int cmb_model_sessions();
 *   import "DPI-C" function void cmb_fuse_clear();
 *   import "DPI-C" function void cmb_fuse_set_word(int index, int value);
 *   import "DPI-C" function int cmb_fuse_get_word(int index);
 *   import "DPI-C" function int cmb_fuse_plan(int mem, int spare, int action, int address);
 *   import "DPI-C" function int cmb_fuse_encode(int at);
 *   import "DPI-C" function int cmb_fuse_load();
 *   import "DPI-C" function int cmb_fuse_bad_images();
 *   import "DPI-C" function int cmb_fuse_next_word();
 *   import "DPI-C" function int cmb_fuse_burn_word();
 *   import "DPI-C" function int cmb_fuse_spare(int mem, int spare);
 *   import "DPI-C" function int cmb_fuse_set_present(int mem, int spare, int value);
 *   import "DPI-C" function int cmb_fuse_burn();
 *   import "DPI-C" function int cmb_model_word_fault_count(int mem_type, int fault_class);
 *   import "DPI-C" function int cmb_model_word_fault(int mem_type, int fault_class, int number, int addr,
 *                                                    output int kind, output int bit_index,
 *                                                    output int aggr_addr, output int aggr_bit,
 *                                                    output int value, output int param);
 *   import "DPI-C" function void cmb_mem_clear(int mem);
 *   import "DPI-C" function void cmb_mem_write(int mem, int addr, input bit [255:0] data,
 *                                              input bit [31:0] mask, longint cycle);
 *   import "DPI-C" function void cmb_mem_read(int mem, int addr, output bit [255:0] data,
 *                                             input longint cycle);
 *   import "DPI-C" function void cmb_mem_peek(int mem, int addr, output bit [255:0] data);
 *   import "DPI-C" function void cmb_mem_write_bits(int mem, int addr, input bit [255:0] data,
 *                                                   input bit [255:0] enables, input longint cycle);
 *   import "DPI-C" function void cmb_mem_read_bits(int mem, int addr, output bit [255:0] data,
 *                                                  input bit [255:0] enables, input longint cycle);
 *   import "DPI-C" function void cmb_mem_pair(int mem, int rd_addr, int wr_addr, input bit [255:0] data,
 *                                             input bit [31:0] mask, input longint cycle);
 *   import "DPI-C" function void cmb_ra_begin(int slot, int mem_type, input bit [67:0] live);
 *   import "DPI-C" function void cmb_ra_fail(int slot, int row, input bit [255:0] vector);
 *   import "DPI-C" function int cmb_ra_end(int slot, output bit [67:0] solution, output int new_alloc,
 *                                          output int unrepairable);
 *   import "DPI-C" function int cmb_ra_pass_repairable(int slot);
 *   import "DPI-C" function longint cmb_ra_pass_fails(int slot);
 *   import "DPI-C" function void cmb_ra_map_new(int slot, int mem_type, int seed, int index);
 *   import "DPI-C" function void cmb_ra_map_live(int slot, output bit [67:0] live);
 *   import "DPI-C" function int cmb_ra_map_pass(int slot, input bit [67:0] repair);
 *   import "DPI-C" function int cmb_ra_map_lean(int slot, input bit [67:0] repair);
 *   import "DPI-C" function int cmb_ra_map_get(int slot, int number, output bit [255:0] vector);
 *   import "DPI-C" function int cmb_ra_map_predict(int slot, input bit [67:0] live,
 *                                                  output bit [67:0] solution, output int new_alloc,
 *                                                  output int unrepairable);
 *   import "DPI-C" function int cmb_ra_map_check(int slot, input bit [67:0] repair);
 *   import "DPI-C" function int cmb_ra_map_repairable(int slot);
 *   import "DPI-C" function void cmb_ra_map_print(int slot);
 */

#ifdef __cplusplus
}
#endif

#endif
