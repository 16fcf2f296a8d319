/* Internal declarations shared by the model's source files */
#ifndef CMB_MODEL_INT_H
#define CMB_MODEL_INT_H

#include <stdint.h>

#include "cmb_model.h"

#define CMB_DATA_BITS  256
#define CMB_DATA_WORDS 8
#define CMB_MAX_MEMS   256
#define CMB_NUM_TYPES  23
#define CMB_SIM_TYPES  24
#define CMB_TYPE_W16   23
#define CMB_PROG_ELEMS 32
#define CMB_MAX_OPS    8
#define CMB_MAX_MUX    8
#define CMB_FAIL_KEEP  16
#define CMB_LOG_COUNT_MAX 15
#define CMB_LOG_VALID     0x80000000u
#define CMB_MAX_SPARE_ROWS 4
#define CMB_MAX_SPARE_COLS 2
#define CMB_MAX_PASSES     15
#define CMB_RA_PREDICT_SLOT 256
#define CMB_MAX_SPARE_FAULTS 16
#define CMB_BUDGET_RESET     0xffff
#define CMB_SIG_RECORD_ELEM  63
#define CMB_ECC_COUNT_MAX    65535

/* Memory kind */
enum cmb_mem_kind { CMB_MEM_1RW = 0, CMB_MEM_1R1W = 1, CMB_MEM_ROM = 2 };

/* Organization */
enum cmb_org { CMB_ORG_ADJACENT = 0, CMB_ORG_INTERLEAVED = 1, CMB_ORG_SUBARRAY = 2 };

/* Element kinds, orders and modes */
enum cmb_kind { CMB_KIND_MARCH = 0, CMB_KIND_DELAY = 1, CMB_KIND_END = 2, CMB_KIND_RSVD = 3 };
enum cmb_order { CMB_ORDER_UP = 0, CMB_ORDER_DOWN = 1, CMB_ORDER_EITHER = 2, CMB_ORDER_RSVD = 3 };
enum cmb_src { CMB_SRC_D = 0, CMB_SRC_ND = 1, CMB_SRC_P = 2, CMB_SRC_NP = 3 };
enum cmb_pair {
  CMB_PAIR_OFF = 0,
  CMB_PAIR_COL_NEXT = 1,
  CMB_PAIR_COL_PREV = 2,
  CMB_PAIR_ROW_NEXT = 3,
  CMB_PAIR_ROW_PREV = 4,
  CMB_PAIR_RELATIONS = 5
};
enum cmb_bg_mode { CMB_BGM_FIXED = 0, CMB_BGM_LOOP = 1, CMB_BGM_LAST = 2, CMB_BGM_RSVD = 3 };
enum cmb_loop_mode { CMB_LOOP_FIXED = 0, CMB_LOOP_LOG2B = 1, CMB_LOOP_B = 2, CMB_LOOP_RSVD = 3 };

typedef struct {
  uint32_t w[CMB_DATA_WORDS];
} cmb_word;

struct cmb_type {
  const char *name;
  int depth;
  int width;
  int kind;
  int mux;
  int rows;
  int spare_rows;
  int spare_cols;
  int latency;
  int org;
  int weight;
  int pair_weight;
  int mask_bytes;
  int byte_bits;
  int row_twist;
  int col_reverse;
  int odd_mirror;
  uint32_t sig_taps;
  int transparent;
  int ecc_words;
  int ecc_n;
  int ecc_k;
};

/* The build types, then a 16-bit adjacent type that only the fault simulator uses */
extern const struct cmb_type cmb_types[CMB_SIM_TYPES];
int cmb_is_rom(int type);
void cmb_sig_poly(const struct cmb_type *type, cmb_word *poly);
void cmb_sig_step(const struct cmb_type *type, cmb_word *sig, const cmb_word *data);

struct cmb_op_field {
  int write;
  int src;
  int hammer;
  int mask;
};

struct cmb_elem {
  int kind;
  int order;
  int walk;
  int complement;
  int op_count;
  int bg_set;
  int bg_mode;
  int bg_index;
  int intra;
  int invert;
  int signature;
  int pair;
  int pair_src;
  int loop_begin;
  int loop_end;
  int loop_mode;
  int loop_count;
  int hammer_count;
  int mask_pattern;
  int delay_shift;
  struct cmb_op_field ops[CMB_MAX_OPS];
  uint32_t delay_count;
};

/* One op slot of a pass, after hammer expansion */
struct cmb_slot {
  uint8_t write;
  uint8_t src;
  uint8_t masked;
  uint8_t op_index;
};

/* One pass of one memory type, or one retention delay. Ops count issue
   cycles; the listed ops add the paired reads, each right after its write.
   In transparent mode gap idle cycles go before slot first_write at each
   step of a pass with a write. */
struct cmb_pass {
  int is_delay;
  long long delay;
  long long start;
  long long cycle_start;
  long long ops;
  long long list_start;
  long long listed;
  int pair;
  int pair_src;
  int writes;
  long long *paired_before;
  int elem;
  int iteration;
  int descending;
  int walk;
  int complement;
  int per_address;
  int signature;
  int gap;
  int first_write;
  struct cmb_slot *slots;
  uint32_t byte_mask;
  cmb_word pattern[2][2][CMB_MAX_MUX];
};

/* Every pass of a type under the selected program */
struct cmb_stream {
  int built;
  int npass;
  struct cmb_pass *pass;
  long long total_ops;
  long long total_listed;
  long long total_gaps;
  long long total_cycles;
};

struct cmb_fault {
  int kind;
  int addr;
  int bit;
  int aggr_addr;
  int aggr_bit;
  int value;
  int param;
};

struct cmb_fault_list {
  int count;
  int size;
  struct cmb_fault *item;
};

/* Storage of one memory with its fault list applied */
struct cmb_fmem {
  int type;
  int depth;
  int width;
  cmb_word *cells;
  const struct cmb_fault_list *faults;
  int indexed;
  int *head;
  int *link_next;
  int *link_fault;
  int links;
  long long *last_write;
  uint8_t *written;
  const cmb_word *content;
  int previous;
  long long pair_cycle;
  int pair_read;
  int pair_write;
  cmb_word pair_data;
  cmb_word pair_bits;
};

/* Word helpers */
void cmb_word_zero(cmb_word *word);
int cmb_word_bit(const cmb_word *word, int bit);
void cmb_word_set_bit(cmb_word *word, int bit, int value);
void cmb_word_ones(cmb_word *word, int bits);
void cmb_word_to_sv(const cmb_word *word, svBitVecVal *out);
void cmb_word_from_sv(cmb_word *word, const svBitVecVal *in);
int cmb_clog2(int value);
uint32_t cmb_byte_enables(const struct cmb_type *type, int pattern);
void cmb_mask_bits(const struct cmb_type *type, uint32_t enables, cmb_word *bits);

/* Program store */
void cmb_prog_clear(void);
int cmb_prog_selected(void);
int cmb_prog_length(void);
void cmb_prog_element(int index, struct cmb_elem *elem);
void cmb_prog_decode(const uint32_t words[4], struct cmb_elem *elem);
int cmb_prog_check(void);
int cmb_prog_refused_at(void);
void cmb_prog_set_transparent(int enable);
int cmb_prog_transparent(void);
int cmb_loop_iterations(const struct cmb_type *type, int mode, int count);

/* Address walk */
int cmb_walk_index(int depth, int complement, int descending, int step);
void cmb_walk_coord(const struct cmb_type *type, int walk, int index, int *row, int *column);
int cmb_address_of(const struct cmb_type *type, int row, int column);
void cmb_coord_of(const struct cmb_type *type, int address, int *row, int *column);
int cmb_neighbour(const struct cmb_type *type, int relation, int row, int column, int *next_row, int *next_column);
int cmb_neighbour_address(const struct cmb_type *type, int relation, int address);

/* Backgrounds */
int cmb_bg_bit(const struct cmb_type *type, int set, int index, int row, int column, int bit);
void cmb_background(const struct cmb_type *type, int set, int index, int row, int column, cmb_word *out);

/* Op stream */
struct cmb_stream *cmb_stream_of(int type);
int cmb_type_launched(int type);
int cmb_type_takes_part_before(int type, int limit);
int cmb_type_paired_before(int type, int limit);
int cmb_takes_part(const struct cmb_type *type, const struct cmb_elem *elem);
int cmb_write_gap(const struct cmb_type *type);
int cmb_type_paired(int type);
int cmb_charged_weight(int type);
void cmb_stream_forget(void);
struct cmb_op {
  int write;
  int paired;
  int address;
  int masked;
  int op_index;
  cmb_word data;
  uint32_t mask;
};
void cmb_stream_op(int type, const struct cmb_pass *pass, long long offset, struct cmb_op *op);
int cmb_stream_pair(int type, const struct cmb_pass *pass, long long offset, struct cmb_op *read);
long long cmb_stream_listed_op(int type, const struct cmb_pass *pass, long long offset, struct cmb_op *op);
const struct cmb_pass *cmb_stream_find_listed(const struct cmb_stream *stream, long long index);

/* Faulty memory */
int cmb_fault_check(const struct cmb_type *type, const struct cmb_fault *fault);
void cmb_fault_random(const struct cmb_type *type, int kind, uint64_t *state, struct cmb_fault *fault);
void cmb_fmem_init(struct cmb_fmem *mem, int type, const struct cmb_fault_list *faults);
void cmb_fmem_free(struct cmb_fmem *mem);
void cmb_fmem_clear(struct cmb_fmem *mem);
void cmb_fmem_set_content(struct cmb_fmem *mem, const cmb_word *content);
void cmb_fmem_start_word(struct cmb_fmem *mem, const cmb_word *content, int address);
int cmb_is_rom_fault(int kind);
int cmb_is_pair_fault(int kind);
void cmb_fmem_write(struct cmb_fmem *mem, int address, const cmb_word *data, uint32_t mask, long long cycle);
void cmb_fmem_read(struct cmb_fmem *mem, int address, cmb_word *data, long long cycle);
void cmb_fmem_peek(struct cmb_fmem *mem, int address, cmb_word *data);
void cmb_fmem_write_bits(struct cmb_fmem *mem, int address, const cmb_word *data, const cmb_word *enables,
                         long long cycle);
void cmb_fmem_read_bits(struct cmb_fmem *mem, int address, cmb_word *data, const cmb_word *enables,
                        long long cycle);
void cmb_fmem_pair(struct cmb_fmem *mem, int read_address, int write_address, const cmb_word *data, uint32_t mask,
                   long long cycle);
uint64_t cmb_random_next(uint64_t *state);

/* Fail log */
struct cmb_log_record {
  int run;
  int first;
  int signature;
  long long op_number;
  int mem;
  int address;
  int elem;
  int iteration;
  int op_index;
  int paired;
  int low;
  int high;
  int count;
  int coded;
  uint32_t ecc;
};
int cmb_model_declared(int mem);
int cmb_model_type_of(int mem);
void cmb_log_forget(void);
void cmb_log_begin(int mem);
void cmb_log_fail(int mem, int run, const struct cmb_pass *pass, long long number, const struct cmb_op *op,
                  const cmb_word *actual);
void cmb_log_signature(int mem, int run, long long number, int elem, int paired, const cmb_word *difference);
int cmb_log_shown(int mem);
const struct cmb_log_record *cmb_log_get(int mem, int number);
void cmb_log_pack(const struct cmb_log_record *record, int session, uint32_t words[3]);
void cmb_log_unpack(const uint32_t words[3], struct cmb_log_record *record, int *session);

/* Launches of one START */
struct cmb_sched_memory {
  int mem;
  int type;
  int passes;
};
long long cmb_sched_type_cycles(int type);
int cmb_sched_sessions(const struct cmb_sched_memory *list, int count, int collars, int budget,
                       int session[][CMB_MAX_PASSES + 1]);

/* Fuse images */
uint32_t cmb_fuse_check(const uint32_t *words, int count);
/* Repair register: address is a physical row or an IO */
struct cmb_spare {
  int enable;
  int retired;
  int addr;
};

struct cmb_repair {
  struct cmb_spare row[CMB_MAX_SPARE_ROWS];
  struct cmb_spare col[CMB_MAX_SPARE_COLS];
};

void cmb_repair_from_sv(struct cmb_repair *repair, const svBitVecVal *in);
void cmb_repair_to_sv(const struct cmb_repair *repair, svBitVecVal *out);
int cmb_repair_row_winner(const struct cmb_repair *repair, int spares, int row);
int cmb_repair_col_winner(const struct cmb_repair *repair, int spares, int io);

/* Redundancy analysis and repairability */
void cmb_ra_begin_pass(int slot, int mem_type, const struct cmb_repair *live);
void cmb_ra_fail_word(int slot, int row, const cmb_word *vector);
int cmb_ra_end_pass(int slot, struct cmb_repair *solution, int *new_alloc, int *unrepairable);
void cmb_ra_map_random(int slot, int mem_type, int seed, int index);
void cmb_ra_map_start(int slot, struct cmb_repair *repair);
long long cmb_ra_map_stream(int slot, const struct cmb_repair *repair);
long long cmb_ra_map_thin(int slot, const struct cmb_repair *repair);
int cmb_ra_map_fail(int slot, long long number, cmb_word *vector);
int cmb_ra_map_clean(int slot, const struct cmb_repair *repair);

/* SECDED codes. Class 3 covers miscorrected and undetected codewords, which the syndrome tells apart. */
enum cmb_ecc_class { CMB_ECC_CLEAN = 0, CMB_ECC_CE = 1, CMB_ECC_DUE = 2, CMB_ECC_SILENT = 3 };
int cmb_ecc_words(int type);
uint32_t cmb_ecc_column(int type, int bit);
uint32_t cmb_ecc_syndrome(int type, int word, const cmb_word *error);
int cmb_ecc_class(int type, int word, const cmb_word *error);
uint32_t cmb_ecc_field(int type, const cmb_word *error);
void cmb_ecc_clear(int mem);
void cmb_ecc_forget(void);
void cmb_ecc_count(int mem, int type, const cmb_word *error);

/* Intra-word fault simulator */
struct cmb_word_ops {
  int count;
  struct cmb_op *op;
};
const char *cmb_word_class_name(int fault_class);
int cmb_word_fault_count(const struct cmb_type *type, int fault_class);
int cmb_word_fault(const struct cmb_type *type, int fault_class, int number, int addr, struct cmb_fault *fault);
void cmb_word_ops_at(int type, int address, struct cmb_word_ops *ops);
void cmb_word_ops_free(struct cmb_word_ops *ops);
int cmb_word_first_fail(int type, const struct cmb_word_ops *ops, const struct cmb_fault *fault);

#endif
