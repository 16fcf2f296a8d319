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
  CMB_FAULT_IDEM_CPL     = 6,  /* aggressor transition to param forces victim to value */
  CMB_FAULT_DISTURB_CPL  = 7,  /* read (param 0) or write (param 1) on aggressor: value 0/1 forces, 2 flips */
  CMB_FAULT_READ_DISTURB = 8,  /* read of a cell holding value (2: either) flips it, param 1: deceptive */
  CMB_FAULT_RETENTION    = 9,  /* cell decays to value after more than param cycles without a write */
  CMB_FAULT_KINDS        = 10
};

/* Program select values */
enum cmb_prog_select {
  CMB_PROG_RAM       = 0,
  CMB_PROG_MATS_PLUS = 1,
  CMB_PROG_MARCH_CM  = 2
};

/* Model set-up */
void cmb_model_reset(void);
void cmb_model_add_memory(int mem, int mem_type);
void cmb_model_set_program_word(int elem, int word, int value);
void cmb_model_select_program(int sel);
int cmb_model_check_program(void);

/* Fault list */
int cmb_model_add_fault(int mem, int kind, int addr, int bit, int aggr_addr, int aggr_bit, int value,
                        int param);
void cmb_model_random_faults(int mem, int kind, int count, int seed);

/* Prediction */
void cmb_model_predict(void);
int cmb_model_op_count(int mem);
void cmb_model_get_op(int mem, int index, int *write, int *addr, svBitVecVal *data, svBitVecVal *mask);
int cmb_model_fail(int mem);
void cmb_model_col_fail(int mem, svBitVecVal *vector);
int cmb_model_fail_read_count(int mem);
void cmb_model_get_fail_read(int mem, int number, int *op_index, int *addr, svBitVecVal *expected,
                             svBitVecVal *actual);
long long cmb_model_ops_per_memory(int mem_type);
long long cmb_model_schedule_bound(int budget);

/* Faulty storage behind the testbench's macro models */
void cmb_mem_clear(int mem);
void cmb_mem_write(int mem, int addr, const svBitVecVal *data, const svBitVecVal *mask, long long cycle);
void cmb_mem_read(int mem, int addr, svBitVecVal *data, long long cycle);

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
 *   import "DPI-C" function int cmb_model_fail(int mem);
 *   import "DPI-C" function void cmb_model_col_fail(int mem, output bit [255:0] vector);
 *   import "DPI-C" function int cmb_model_fail_read_count(int mem);
 *   import "DPI-C" function void cmb_model_get_fail_read(int mem, int number, output int op_index,
 *                                                        output int addr, output bit [255:0] expected,
 *                                                        output bit [255:0] actual);
 *   import "DPI-C" function longint cmb_model_ops_per_memory(int mem_type);
 *   import "DPI-C" function longint cmb_model_schedule_bound(int budget);
 *   import "DPI-C" function void cmb_mem_clear(int mem);
 *   import "DPI-C" function void cmb_mem_write(int mem, int addr, input bit [255:0] data,
 *                                              input bit [31:0] mask, longint cycle);
 *   import "DPI-C" function void cmb_mem_read(int mem, int addr, output bit [255:0] data,
 *                                             input longint cycle);
 *   import "DPI-C" function void cmb_ra_begin(int slot, int mem_type, input bit [67:0] live);
 *   import "DPI-C" function void cmb_ra_fail(int slot, int row, input bit [255:0] vector);
 *   import "DPI-C" function int cmb_ra_end(int slot, output bit [67:0] solution, output int new_alloc,
 *                                          output int unrepairable);
 *   import "DPI-C" function int cmb_ra_pass_repairable(int slot);
 *   import "DPI-C" function longint cmb_ra_pass_fails(int slot);
 *   import "DPI-C" function void cmb_ra_map_new(int slot, int mem_type, int seed, int index);
 *   import "DPI-C" function void cmb_ra_map_live(int slot, output bit [67:0] live);
 *   import "DPI-C" function int cmb_ra_map_pass(int slot, input bit [67:0] repair);
 *   import "DPI-C" function int cmb_ra_map_get(int slot, int number, output bit [255:0] vector);
 *   import "DPI-C" function int cmb_ra_map_predict(int slot, input bit [67:0] live,
 *                                                  output bit [67:0] solution, output int new_alloc,
 *                                                  output int unrepairable);
 *   import "DPI-C" function int cmb_ra_map_check(int slot, input bit [67:0] repair);
 *   import "DPI-C" function int cmb_ra_map_repairable(int slot);
 *   import "DPI-C" function void cmb_ra_map_print(int slot);
 *
 * Entry points to come under these names. Each answers -1 while its unit is
 * not built.
 *   int cmb_model_log_count(int mem)              fail-log prediction
 *   int cmb_model_get_log(int mem, int number, output bit [95:0] record)
 *   int cmb_model_fuse_image(int number, output bit [31:0] word)
 */

#ifdef __cplusplus
}
#endif

#endif
