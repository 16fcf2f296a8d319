/* Declared memories, their fault lists, the prediction and the testbench storage */
#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

struct fail_read {
  int op_index;
  int address;
  cmb_word expected;
  cmb_word actual;
};

/* A first read of a transparent run that captured a word other than the
   start content, by pass and step in the type's stream */
struct capture {
  int pass;
  int step;
  cmb_word word;
};

/* A spare cell that always reads value: spare row k at (column, io), or
   spare column k at (position, column) */
struct spare_fault {
  int column_spare;
  int spare;
  int position;
  int column;
  int io;
  int value;
};

struct memory {
  int declared;
  int type;
  struct cmb_fault_list faults;
  struct cmb_fmem storage;
  int predicted;
  int fail;
  cmb_word col_fail;
  int fail_reads;
  struct fail_read first[CMB_FAIL_KEEP];
  int spare_faults;
  struct spare_fault spare_fault[CMB_MAX_SPARE_FAULTS];
  struct cmb_repair start;
  struct cmb_repair repair;
  int passes;
  int pass_fails[CMB_MAX_PASSES + 1];
  int repaired;
  int unrepairable;
  int disabled;
  int launched;
  cmb_word *content;
  int golden_given;
  cmb_word golden;
  cmb_word signature;
  int verdict;
  cmb_word *final;
  int captures;
  int capture_size;
  struct capture *capture;
  int signature_fails;
  int signature_aliases;
};

static struct memory memories[CMB_MAX_MEMS];
static int repair_mode;
static int max_passes = 1;
static int budget = CMB_BUDGET_RESET;
static int launches;
static int collars_per_group = CMB_MAX_MEMS;
static int infield;

static struct memory *declared(int mem)
{
  if (mem < 0 || mem >= CMB_MAX_MEMS || !memories[mem].declared)
    return NULL;
  return &memories[mem];
}

int cmb_model_declared(int mem) { return declared(mem) != NULL; }

int cmb_model_type_of(int mem) { return declared(mem) ? memories[mem].type : -1; }

static int valid_type(int type) { return type >= 0 && type < CMB_NUM_TYPES; }

/* Set-up */
void cmb_model_reset(void)
{
  int m;

  for (m = 0; m < CMB_MAX_MEMS; m++) {
    if (memories[m].declared)
      cmb_fmem_free(&memories[m].storage);
    free(memories[m].faults.item);
    free(memories[m].content);
    free(memories[m].final);
    free(memories[m].capture);
  }
  memset(memories, 0, sizeof(memories));
  repair_mode = 0;
  max_passes = 1;
  budget = CMB_BUDGET_RESET;
  launches = 0;
  collars_per_group = CMB_MAX_MEMS;
  infield = 0;
  cmb_prog_clear();
  cmb_stream_forget();
  cmb_log_forget();
  cmb_ecc_forget();
}

void cmb_model_add_memory(int mem, int mem_type)
{
  struct memory *memory;

  if (mem < 0 || mem >= CMB_MAX_MEMS || !valid_type(mem_type))
    return;
  memory = &memories[mem];
  if (memory->declared)
    cmb_fmem_free(&memory->storage);
  free(memory->faults.item);
  free(memory->content);
  free(memory->final);
  free(memory->capture);
  memset(memory, 0, sizeof(*memory));
  memory->declared = 1;
  memory->type = mem_type;
  cmb_fmem_init(&memory->storage, mem_type, &memory->faults);
}

/* Fault list */
static int append_fault(struct memory *memory, const struct cmb_fault *fault)
{
  struct cmb_fault_list *list = &memory->faults;

  if (list->count == list->size) {
    list->size = list->size ? 2 * list->size : 16;
    list->item = (struct cmb_fault *)realloc(list->item, (size_t)list->size * sizeof(*list->item));
  }
  list->item[list->count] = *fault;
  memory->predicted = 0;
  return list->count++;
}

int cmb_model_add_fault(int mem, int kind, int addr, int bit, int aggr_addr, int aggr_bit, int value, int param)
{
  struct memory *memory = declared(mem);
  struct cmb_fault fault;

  if (!memory)
    return -1;
  fault.kind = kind;
  fault.addr = addr;
  fault.bit = bit;
  fault.aggr_addr = aggr_addr;
  fault.aggr_bit = aggr_bit;
  fault.value = value;
  fault.param = param;
  if (!cmb_fault_check(&cmb_types[memory->type], &fault))
    return -1;

  /* Fields a kind does not use are cleared so the fault index never follows them */
  if (kind != CMB_FAULT_STATE_CPL && kind != CMB_FAULT_IDEM_CPL && kind != CMB_FAULT_DISTURB_CPL) {
    fault.aggr_bit = -1;
    if (kind != CMB_FAULT_ADDR_MULTI && kind != CMB_FAULT_ADDR_ALIAS && kind != CMB_FAULT_ROM_DECODER &&
        kind != CMB_FAULT_ROM_PREVIOUS)
      fault.aggr_addr = -1;
  }
  if (kind == CMB_FAULT_ADDR_NONE || kind == CMB_FAULT_ADDR_MULTI || kind == CMB_FAULT_ADDR_ALIAS ||
      kind == CMB_FAULT_ROM_DECODER || kind == CMB_FAULT_ROM_PREVIOUS)
    fault.bit = -1;
  if (kind == CMB_FAULT_ROM_PREVIOUS)
    fault.value = 0;
  return append_fault(memory, &fault);
}

void cmb_model_random_faults(int mem, int kind, int count, int seed)
{
  struct memory *memory = declared(mem);
  uint64_t state = ((uint64_t)(uint32_t)seed << 32) ^ (uint64_t)(uint32_t)mem ^ ((uint64_t)kind << 16);
  struct cmb_fault fault;
  int i;

  if (!memory || kind < 0 || kind >= CMB_FAULT_ALL_KINDS)
    return;
  for (i = 0; i < count; i++) {
    cmb_fault_random(&cmb_types[memory->type], kind, &state, &fault);
    cmb_model_add_fault(mem, fault.kind, fault.addr, fault.bit, fault.aggr_addr, fault.aggr_bit, fault.value,
                        fault.param);
  }
}

/* Repair passes */
void cmb_model_set_repair_mode(int enable, int passes)
{
  repair_mode = enable != 0;
  max_passes = passes < 1 ? 1 : passes > CMB_MAX_PASSES ? CMB_MAX_PASSES : passes;
}

void cmb_model_set_repair(int mem, const svBitVecVal *live)
{
  struct memory *memory = declared(mem);

  if (!memory)
    return;
  cmb_repair_from_sv(&memory->start, live);
  memory->predicted = 0;
}

int cmb_model_add_spare_fault(int mem, int column_spare, int spare, int position, int column, int io, int value)
{
  struct memory *memory = declared(mem);
  const struct cmb_type *type;
  struct spare_fault *fault;

  if (!memory || memory->spare_faults == CMB_MAX_SPARE_FAULTS || column < 0 || (value & ~1) != 0)
    return -1;
  type = &cmb_types[memory->type];
  if (column >= type->mux || spare < 0)
    return -1;
  if (column_spare ? spare >= type->spare_cols || position < 0 || position >= type->rows + type->spare_rows
                   : spare >= type->spare_rows || io < 0 || io >= type->width)
    return -1;
  fault = &memory->spare_fault[memory->spare_faults];
  fault->column_spare = column_spare != 0;
  fault->spare = spare;
  fault->position = column_spare ? position : 0;
  fault->column = column;
  fault->io = column_spare ? 0 : io;
  fault->value = value;
  memory->predicted = 0;
  return memory->spare_faults++;
}

/* Contents of the spares during the prediction, zero at its start as in the
   testbench's macro models */
struct spare_store {
  const struct cmb_type *type;
  cmb_word row[CMB_MAX_SPARE_ROWS][CMB_MAX_MUX];
  uint8_t *col[CMB_MAX_SPARE_COLS];
};

static void spare_store_init(struct spare_store *store, const struct cmb_type *type)
{
  int k;

  memset(store, 0, sizeof(*store));
  store->type = type;
  for (k = 0; k < type->spare_cols; k++)
    store->col[k] = (uint8_t *)calloc((size_t)(type->rows + type->spare_rows) * (size_t)type->mux, 1);
}

static void spare_store_free(struct spare_store *store)
{
  int k;

  for (k = 0; k < CMB_MAX_SPARE_COLS; k++)
    free(store->col[k]);
}

/* Whether any spare of the register is enabled, so that the spare paths can be skipped */
static int any_spare(const struct cmb_type *type, const struct cmb_repair *repair)
{
  int k, any = 0;

  for (k = 0; k < type->spare_rows; k++)
    any |= repair->row[k].enable;
  for (k = 0; k < type->spare_cols; k++)
    any |= repair->col[k].enable;
  return any;
}

static int spare_stuck(const struct memory *memory, int column_spare, int spare, int position, int column, int io,
                       int *value)
{
  int f;

  for (f = 0; f < memory->spare_faults; f++) {
    const struct spare_fault *fault = &memory->spare_fault[f];

    if (fault->column_spare == column_spare && fault->spare == spare && fault->column == column &&
        (column_spare ? fault->position == position : fault->io == io)) {
      *value = fault->value;
      return 1;
    }
  }
  return 0;
}

/* A bit under an enabled spare column comes from its cell at the row's
   position (a spare row's own position when one serves the row), and
   otherwise from an enabled spare row */
static void spare_read(const struct memory *memory, struct spare_store *store, const struct cmb_repair *repair,
                       int address, cmb_word *data)
{
  const struct cmb_type *type = store->type;
  int row, column, spare_row, position, io, value;

  if (!any_spare(type, repair))
    return;
  cmb_coord_of(type, address, &row, &column);
  spare_row = cmb_repair_row_winner(repair, type->spare_rows, row);
  position = spare_row >= 0 ? type->rows + spare_row : row;
  for (io = 0; io < type->width; io++) {
    int spare_col = cmb_repair_col_winner(repair, type->spare_cols, io);

    if (spare_col >= 0) {
      if (!spare_stuck(memory, 1, spare_col, position, column, io, &value))
        value = store->col[spare_col][position * type->mux + column];
    } else if (spare_row >= 0) {
      if (!spare_stuck(memory, 0, spare_row, position, column, io, &value))
        value = cmb_word_bit(&store->row[spare_row][column], io);
    } else {
      continue;
    }
    cmb_word_set_bit(data, io, value);
  }
}

/* Bits of a word that live spares serve. The macro model neither writes nor
   reads the main array's cells under them, so their faults stay silent. */
static void served_bits(const struct spare_store *store, const struct cmb_repair *repair, int address,
                        cmb_word *served)
{
  const struct cmb_type *type = store->type;
  int row, column, io;

  cmb_word_zero(served);
  if (!any_spare(type, repair))
    return;
  cmb_coord_of(type, address, &row, &column);
  if (cmb_repair_row_winner(repair, type->spare_rows, row) >= 0) {
    cmb_word_ones(served, type->width);
    return;
  }
  for (io = 0; io < type->width; io++)
    if (cmb_repair_col_winner(repair, type->spare_cols, io) >= 0)
      cmb_word_set_bit(served, io, 1);
}

static void spare_write(struct spare_store *store, const struct cmb_repair *repair, int address,
                        const cmb_word *data, uint32_t mask)
{
  const struct cmb_type *type = store->type;
  int row, column, spare_row, position, io;
  cmb_word enabled;

  if (!any_spare(type, repair))
    return;
  cmb_mask_bits(type, mask, &enabled);
  cmb_coord_of(type, address, &row, &column);
  spare_row = cmb_repair_row_winner(repair, type->spare_rows, row);
  position = spare_row >= 0 ? type->rows + spare_row : row;
  for (io = 0; io < type->width; io++) {
    int spare_col = cmb_repair_col_winner(repair, type->spare_cols, io);

    if (!cmb_word_bit(&enabled, io))
      continue;
    if (spare_col >= 0)
      store->col[spare_col][position * type->mux + column] = (uint8_t)cmb_word_bit(data, io);
    else if (spare_row >= 0)
      cmb_word_set_bit(&store->row[spare_row][column], io, cmb_word_bit(data, io));
  }
}

/* Main array access of one op, leaving out the served bits as the macro model does */
static void main_write(struct cmb_fmem *work, const struct spare_store *store, const struct cmb_repair *repair,
                       const struct cmb_op *op, long long cycle)
{
  cmb_word served, enables;
  int i, any = 0;

  served_bits(store, repair, op->address, &served);
  for (i = 0; i < CMB_DATA_WORDS; i++)
    any |= served.w[i] != 0;
  if (!any) {
    cmb_fmem_write(work, op->address, &op->data, op->mask, cycle);
    return;
  }
  cmb_mask_bits(store->type, op->mask, &enables);
  any = 0;
  for (i = 0; i < CMB_DATA_WORDS; i++) {
    enables.w[i] &= ~served.w[i];
    any |= enables.w[i] != 0;
  }
  if (any)
    cmb_fmem_write_bits(work, op->address, &op->data, &enables, cycle);
}

static void main_read(struct cmb_fmem *work, const struct spare_store *store, const struct cmb_repair *repair,
                      int address, cmb_word *data, long long cycle)
{
  cmb_word served, enables;
  int i, any = 0, rest = 0;

  served_bits(store, repair, address, &served);
  cmb_word_ones(&enables, store->type->width);
  for (i = 0; i < CMB_DATA_WORDS; i++) {
    any |= served.w[i] != 0;
    enables.w[i] &= ~served.w[i];
    rest |= enables.w[i] != 0;
  }
  if (!any)
    cmb_fmem_read(work, address, data, cycle);
  else if (rest)
    cmb_fmem_read_bits(work, address, data, &enables, cycle);
  else
    cmb_word_zero(data);
}

/* One read of the prediction against its expected data, a failing one going
   to the log and the analysis. Returns 1 when it fails. */
static int check_read(struct memory *memory, int run, struct cmb_fmem *work, struct spare_store *store,
                      const struct cmb_repair *repair, const struct cmb_pass *pass, long long index,
                      const struct cmb_op *op, long long cycle)
{
  const struct cmb_type *type = &cmb_types[memory->type];
  int mem = (int)(memory - memories);
  cmb_word actual, diff;
  int differs = 0, row, column, i;

  main_read(work, store, repair, op->address, &actual, cycle);
  spare_read(memory, store, repair, op->address, &actual);
  for (i = 0; i < CMB_DATA_WORDS; i++) {
    diff.w[i] = actual.w[i] ^ op->data.w[i];
    memory->col_fail.w[i] |= diff.w[i];
    differs |= diff.w[i] != 0;
  }
  if (!differs)
    return 0;
  memory->fail = 1;
  cmb_ecc_count(mem, memory->type, &diff);
  cmb_log_fail(mem, run, pass, index, op, &actual);
  cmb_coord_of(type, op->address, &row, &column);
  cmb_ra_fail_word(CMB_RA_PREDICT_SLOT, row, &diff);
  if (memory->fail_reads < CMB_FAIL_KEEP) {
    struct fail_read *record = &memory->first[memory->fail_reads];

    record->op_index = (int)index;
    record->address = op->address;
    record->expected = op->data;
    record->actual = actual;
  }
  memory->fail_reads++;
  return 1;
}

/* One run of the program under a repair register. Index counts the listed
   ops, cycle the issue cycles. Returns the failing reads. */
static int predict_pass(struct memory *memory, int run, struct cmb_fmem *work, struct spare_store *store,
                        const struct cmb_repair *repair, long long *cycle)
{
  struct cmb_stream *stream = cmb_stream_of(memory->type);
  long long index = 0;
  int fails = 0;
  int p;

  for (p = 0; p < stream->npass; p++) {
    const struct cmb_pass *pass = &stream->pass[p];
    long long offset;

    if (pass->is_delay) {
      *cycle += pass->delay;
      continue;
    }
    for (offset = 0; offset < pass->ops; offset++, index++, (*cycle)++) {
      struct cmb_op op, paired;
      int has_pair;

      cmb_stream_op(memory->type, pass, offset, &op);
      if (!op.write) {
        fails += check_read(memory, run, work, store, repair, pass, index, &op, *cycle);
        continue;
      }

      /* The macro reads before it writes, so the paired read goes first */
      has_pair = cmb_stream_pair(memory->type, pass, offset, &paired);
      if (has_pair) {
        cmb_fmem_pair(work, paired.address, op.address, &op.data, op.mask, *cycle);
        fails += check_read(memory, run, work, store, repair, pass, index + 1, &paired, *cycle);
      }
      main_write(work, store, repair, &op, *cycle);
      spare_write(store, repair, op.address, &op.data, op.mask);
      index += has_pair;
    }
  }
  return fails;
}

/* Signature of every word of a ROM read once up and once down in fast-column
   order, which is what the ROM program (select 10) reads */
static void rom_program_signature(const struct cmb_type *type, const cmb_word *content, cmb_word *sig)
{
  int pass, step, row, column;

  cmb_word_ones(sig, type->width);
  for (pass = 0; pass < 2; pass++)
    for (step = 0; step < type->depth; step++) {
      int address;

      cmb_walk_coord(type, 0, cmb_walk_index(type->depth, 0, pass, step), &row, &column);
      address = cmb_address_of(type, row, column);
      if (content)
        cmb_sig_step(type, sig, &content[address]);
      else {
        cmb_word zero;

        cmb_word_zero(&zero);
        cmb_sig_step(type, sig, &zero);
      }
    }
}

static void content_word(const struct memory *memory, int address, cmb_word *data)
{
  if (memory->content && address >= 0 && address < cmb_types[memory->type].depth)
    *data = memory->content[address];
  else
    cmb_word_zero(data);
}

/* A ROM's launch: every read compressed in order, and the verdict under the
   ROM program. A read that differs from the content counts as a failing read
   for information, but only the signature decides FAIL. */
static void predict_rom(struct memory *memory)
{
  const struct cmb_type *type = &cmb_types[memory->type];
  struct cmb_stream *stream = cmb_stream_of(memory->type);
  struct cmb_fmem work;
  long long cycle = 0, index = 0;
  int mem = (int)(memory - memories);
  int p, i, differs;

  memory->passes = 1;
  cmb_fmem_init(&work, memory->type, &memory->faults);
  cmb_fmem_set_content(&work, memory->content);
  cmb_word_ones(&memory->signature, type->width);

  for (p = 0; p < stream->npass; p++) {
    const struct cmb_pass *pass = &stream->pass[p];
    long long offset;

    if (pass->is_delay) {
      cycle += pass->delay;
      continue;
    }
    for (offset = 0; offset < pass->ops; offset++, index++, cycle++) {
      struct cmb_op op;
      cmb_word actual, expected;

      cmb_stream_op(memory->type, pass, offset, &op);
      cmb_fmem_read(&work, op.address, &actual, cycle);
      cmb_sig_step(type, &memory->signature, &actual);
      content_word(memory, op.address, &expected);
      differs = 0;
      for (i = 0; i < CMB_DATA_WORDS; i++)
        differs |= actual.w[i] != expected.w[i];
      if (!differs)
        continue;
      if (memory->fail_reads < CMB_FAIL_KEEP) {
        struct fail_read *record = &memory->first[memory->fail_reads];

        record->op_index = (int)index;
        record->address = op.address;
        record->expected = expected;
        record->actual = actual;
      }
      memory->fail_reads++;
    }
  }
  cmb_fmem_free(&work);

  if (cmb_prog_selected() != CMB_PROG_ROM_SIG) {
    memory->verdict = 0;
    return;
  }
  if (!memory->golden_given)
    rom_program_signature(type, memory->content, &memory->golden);
  differs = 0;
  for (i = 0; i < CMB_DATA_WORDS; i++)
    differs |= memory->signature.w[i] != memory->golden.w[i];
  memory->verdict = differs ? 2 : 1;
  if (!differs)
    return;
  memory->fail = 1;
  memory->pass_fails[1] = 1;
  memory->unrepairable = repair_mode;
  {
    cmb_word difference;

    for (i = 0; i < CMB_DATA_WORDS; i++)
      difference.w[i] = memory->signature.w[i] ^ memory->golden.w[i];
    cmb_log_signature(mem, 1, index, CMB_SIG_RECORD_ELEM, 0, &difference);
  }
}

static int words_differ(const cmb_word *a, const cmb_word *b)
{
  int i, differs = 0;

  for (i = 0; i < CMB_DATA_WORDS; i++)
    differs |= a->w[i] != b->w[i];
  return differs;
}

static void add_capture(struct memory *memory, int pass, int step, const cmb_word *word)
{
  struct capture *entry;

  if (memory->captures == memory->capture_size) {
    memory->capture_size = memory->capture_size ? 2 * memory->capture_size : 64;
    memory->capture =
      (struct capture *)realloc(memory->capture, (size_t)memory->capture_size * sizeof(*memory->capture));
  }
  entry = &memory->capture[memory->captures++];
  entry->pass = pass;
  entry->step = step;
  entry->word = *word;
}

/* The c that the first read of a step captured: the start content unless
   the run recorded another word there */
static void captured_word(const struct memory *memory, int pass, int step, int address, cmb_word *word)
{
  int low = 0, high = memory->captures;

  while (low < high) {
    int middle = (low + high) / 2;
    const struct capture *entry = &memory->capture[middle];

    if (entry->pass < pass || (entry->pass == pass && entry->step < step))
      low = middle + 1;
    else
      high = middle;
  }
  if (low < memory->captures && memory->capture[low].pass == pass && memory->capture[low].step == step)
    *word = memory->capture[low].word;
  else
    content_word(memory, address, word);
}

/* A transparent run. The first read at each step captures c = data xor x
   into the register of its pass (UP or DOWN in a signature element, E in
   any other), every later op there uses c xor x, and each march pass ends
   with the compare of E against the prediction of its order. */
static int predict_transparent(struct memory *memory, struct cmb_fmem *work, struct spare_store *store,
                               const struct cmb_repair *repair, long long *cycle)
{
  const struct cmb_type *type = &cmb_types[memory->type];
  struct cmb_stream *stream = cmb_stream_of(memory->type);
  cmb_word prediction[2], element, start, c;
  cmb_word *predicted_stream[2];
  long long index = 0;
  int mem = (int)(memory - memories);
  int fails = 0, streams_differ = 0, p, i;

  /* The first-read stream of each prediction is kept so that a compare that
     matches over a different stream can be counted as aliasing */
  predicted_stream[0] = (cmb_word *)calloc((size_t)type->depth, sizeof(cmb_word));
  predicted_stream[1] = (cmb_word *)calloc((size_t)type->depth, sizeof(cmb_word));
  cmb_word_zero(&prediction[0]);
  cmb_word_zero(&prediction[1]);
  cmb_word_zero(&c);
  for (p = 0; p < stream->npass; p++) {
    const struct cmb_pass *pass = &stream->pass[p];
    cmb_word *signature = pass->signature ? &prediction[pass->descending] : &element;
    long long offset;

    if (pass->is_delay) {
      *cycle += pass->delay;
      continue;
    }
    cmb_word_ones(signature, type->width);
    streams_differ = 0;
    for (offset = 0; offset < pass->ops; offset++, index++, (*cycle)++) {
      int slot = (int)(offset % pass->per_address), step;
      struct cmb_op op;

      cmb_stream_op(memory->type, pass, offset, &op);
      if (slot == pass->first_write)
        *cycle += pass->gap;

      if (slot == 0) {
        cmb_word actual;

        main_read(work, store, repair, op.address, &actual, *cycle);
        spare_read(memory, store, repair, op.address, &actual);
        for (i = 0; i < CMB_DATA_WORDS; i++)
          c.w[i] = actual.w[i] ^ op.data.w[i];
        cmb_sig_step(type, signature, &c);
        content_word(memory, op.address, &start);
        step = (int)(offset / pass->per_address);
        if (words_differ(&c, &start))
          add_capture(memory, p, step, &c);
        if (pass->signature)
          predicted_stream[pass->descending][step] = c;
        else
          streams_differ |= words_differ(&c, &predicted_stream[pass->descending][step]);
        continue;
      }

      for (i = 0; i < CMB_DATA_WORDS; i++)
        op.data.w[i] ^= c.w[i];
      if (!op.write) {
        fails += check_read(memory, 1, work, store, repair, pass, index, &op, *cycle);
        continue;
      }
      main_write(work, store, repair, &op, *cycle);
      spare_write(store, repair, op.address, &op.data, op.mask);
    }

    if (!pass->signature && streams_differ && !words_differ(&element, &prediction[pass->descending]))
      memory->signature_aliases++;
    if (!pass->signature && words_differ(&element, &prediction[pass->descending])) {
      cmb_word difference;

      for (i = 0; i < CMB_DATA_WORDS; i++)
        difference.w[i] = element.w[i] ^ prediction[pass->descending].w[i];
      memory->fail = 1;
      memory->signature_fails++;
      cmb_log_signature(mem, 1, index - 1, pass->elem, 1, &difference);
    }
  }
  free(predicted_stream[0]);
  free(predicted_stream[1]);
  return fails;
}

/* START refusals that run nothing: the program check and the mode rules */
static int mode_error(void)
{
  int transparent = cmb_prog_transparent();
  int select = cmb_prog_selected();
  int m;

  if (repair_mode && (transparent || infield))
    return 1;
  if (select >= CMB_PROG_TRAN_MARCH_CM && select <= CMB_PROG_TRAN_CM_UCFST && !transparent)
    return 1;
  if (!transparent)
    return 0;
  for (m = 0; m < CMB_MAX_MEMS; m++) {
    const struct memory *memory = &memories[m];

    if (memory->declared && !memory->disabled && !cmb_is_rom(memory->type) && !cmb_types[memory->type].transparent)
      return 1;
  }
  return 0;
}

static int start_refused(void) { return cmb_prog_check() || mode_error(); }

/* ERROR bits of the START: PROG_ERR, BUDGET_ERR and MODE_ERR. The budget
   counts the types of the march elements ahead of the first refused one. */
int cmb_model_start_error(void)
{
  int refused = cmb_prog_refused_at();
  int limit = refused < 0 ? CMB_PROG_ELEMS : refused;
  int errors = 0, m;

  if (refused >= 0)
    errors |= 1;
  for (m = 0; m < CMB_MAX_MEMS; m++) {
    const struct memory *memory = &memories[m];
    const struct cmb_type *type;

    if (!memory->declared || memory->disabled || !cmb_type_takes_part_before(memory->type, limit))
      continue;
    type = &cmb_types[memory->type];
    if ((cmb_type_paired_before(memory->type, limit) ? type->pair_weight : type->weight) > budget)
      errors |= 2;
  }
  if (mode_error())
    errors |= 0x40;
  return errors;
}

void cmb_model_set_transparent(int enable)
{
  cmb_prog_set_transparent(enable);
  cmb_stream_forget();
}

void cmb_model_set_infield(int enable) { infield = enable != 0; }

/* Prediction: one memory alone on a private faulty memory starting from
   its start content (zeros unless given). In repair mode each pass ends as
   the interface's table of repair passes says, and a soft repair brings the
   next pass, which starts where the last one left the storage and the cycle
   count. The storage's final cells, with the live spares' bits over them,
   are kept as the final content. */
static void predict_one(struct memory *memory)
{
  const struct cmb_type *type = &cmb_types[memory->type];
  struct cmb_fmem work;
  struct spare_store store;
  long long cycle = 0;
  int mem = (int)(memory - memories);

  cmb_log_begin(mem);
  cmb_ecc_clear(mem);
  memory->fail = 0;
  memory->fail_reads = 0;
  memory->passes = 0;
  memory->repaired = 0;
  memory->unrepairable = 0;
  memory->verdict = 0;
  memset(memory->pass_fails, 0, sizeof(memory->pass_fails));
  memory->repair = memory->start;
  memory->captures = 0;
  memory->signature_fails = 0;
  memory->signature_aliases = 0;
  free(memory->final);
  memory->final = NULL;
  cmb_word_zero(&memory->col_fail);
  cmb_word_zero(&memory->signature);
  memory->launched = !start_refused() && cmb_type_launched(memory->type);
  memory->predicted = 1;
  if (!memory->launched)
    return;
  if (type->kind == CMB_MEM_ROM) {
    predict_rom(memory);
    return;
  }
  cmb_fmem_init(&work, memory->type, &memory->faults);
  spare_store_init(&store, type);
  if (memory->content) {
    int address;

    cmb_fmem_set_content(&work, memory->content);
    for (address = 0; address < type->depth; address++)
      spare_write(&store, &memory->repair, address, &memory->content[address], cmb_byte_enables(type, 0xf));
  }

  for (;;) {
    struct cmb_repair solution;
    int fails, new_alloc, unrepairable;

    memory->passes++;
    cmb_ra_begin_pass(CMB_RA_PREDICT_SLOT, memory->type, &memory->repair);
    if (cmb_prog_transparent())
      fails = predict_transparent(memory, &work, &store, &memory->repair, &cycle);
    else
      fails = predict_pass(memory, memory->passes, &work, &store, &memory->repair, &cycle);
    memory->pass_fails[memory->passes] = fails;
    cmb_ra_end_pass(CMB_RA_PREDICT_SLOT, &solution, &new_alloc, &unrepairable);
    if (!repair_mode)
      break;
    if (fails == 0) {
      memory->repaired = memory->passes > 1;
      break;
    }
    if (unrepairable || !new_alloc || memory->passes >= max_passes) {
      memory->unrepairable = 1;
      break;
    }
    memory->repair = solution;
  }
  {
    int address;

    memory->final = work.cells;
    work.cells = NULL;
    for (address = 0; address < type->depth; address++)
      spare_read(memory, &store, &memory->repair, address, &memory->final[address]);
  }
  spare_store_free(&store);
  cmb_fmem_free(&work);
  memory->predicted = 1;
}

/* MEM_EN and BUDGET of the START, which decide the launches and so the sessions */
void cmb_model_set_enable(int mem, int enable)
{
  struct memory *memory = declared(mem);

  if (memory)
    memory->disabled = !enable;
}

void cmb_model_set_budget(int value) { budget = value; }

void cmb_model_set_collars(int collars)
{
  if (collars >= 1 && collars <= CMB_MAX_MEMS)
    collars_per_group = collars;
}

int cmb_model_sessions(void) { return launches; }

/* Sessions of every pass from the launches of the batch rule. A START that
   the program check or the budget refuses launches nothing. */
static void number_sessions(void)
{
  static struct cmb_sched_memory list[CMB_MAX_MEMS];
  static int session[CMB_MAX_MEMS][CMB_MAX_PASSES + 1];
  int count = 0, i, p;

  launches = 0;
  if (start_refused())
    return;
  for (i = 0; i < CMB_MAX_MEMS; i++) {
    if (!memories[i].declared || memories[i].disabled || !cmb_type_launched(memories[i].type))
      continue;
    list[count].mem = i;
    list[count].type = memories[i].type;
    list[count].passes = memories[i].passes;
    count++;
  }
  launches = cmb_sched_sessions(list, count, collars_per_group, budget, session);
  if (launches < 0) {
    launches = 0;
    return;
  }
  for (i = 0; i < count; i++)
    for (p = 1; p <= list[i].passes; p++)
      cmb_model_set_pass_session(list[i].mem, p, session[i][p]);
}

void cmb_model_predict(void)
{
  int m;

  for (m = 0; m < CMB_MAX_MEMS; m++)
    if (memories[m].declared)
      predict_one(&memories[m]);
  number_sessions();
}

int cmb_model_op_count(int mem)
{
  struct memory *memory = declared(mem);

  if (!memory || mode_error())
    return 0;
  return (int)cmb_stream_of(memory->type)->total_listed;
}

/* Op index of a memory, with its pass and issue offset in the pass. In a
   transparent run an SRAM op's data is c xor x, with the c that its step's
   first read captured. */
static int listed_op_at(int mem, int index, struct cmb_op *op, const struct cmb_pass **found, long long *issue)
{
  struct memory *memory = declared(mem);
  const struct cmb_pass *pass = NULL;
  struct cmb_stream *stream;

  memset(op, 0, sizeof(*op));
  op->address = -1;
  *issue = 0;
  if (memory && index >= 0 && !mode_error()) {
    stream = cmb_stream_of(memory->type);
    pass = cmb_stream_find_listed(stream, index);
    if (pass)
      *issue = cmb_stream_listed_op(memory->type, pass, index - pass->list_start, op);
    if (pass && cmb_is_rom(memory->type)) {
      content_word(memory, op->address, &op->data);
      op->mask = 0;
    } else if (pass && cmb_prog_transparent()) {
      cmb_word c;
      int i;

      captured_word(memory, (int)(pass - stream->pass), (int)(*issue / pass->per_address), op->address, &c);
      for (i = 0; i < CMB_DATA_WORDS; i++)
        op->data.w[i] ^= c.w[i];
    }
  }
  *found = pass;
  return pass != NULL;
}

static int listed_op(int mem, int index, struct cmb_op *op)
{
  const struct cmb_pass *pass;
  long long issue;

  return listed_op_at(mem, index, op, &pass, &issue);
}

/* The op word's lead bit: the first issue at its address */
int cmb_model_op_lead(int mem, int index)
{
  const struct cmb_pass *pass;
  struct cmb_op op;
  long long issue;

  if (!listed_op_at(mem, index, &op, &pass, &issue))
    return 0;
  return !op.paired && issue % pass->per_address == 0;
}

/* Issue cycle of the op counted from the memory's first op: one cycle per op,
   the write gaps and the retention delays. A paired read shares its write's. */
long long cmb_model_op_cycle(int mem, int index)
{
  const struct cmb_pass *pass;
  struct cmb_op op;
  long long issue, step;
  int slot;

  if (!listed_op_at(mem, index, &op, &pass, &issue))
    return -1;
  step = issue / pass->per_address;
  slot = (int)(issue % pass->per_address);
  return pass->cycle_start + step * (pass->per_address + pass->gap) + slot +
         (pass->first_write >= 0 && slot >= pass->first_write ? pass->gap : 0);
}

/* The pattern x that a word holds, as c xor x, once the memory's first ops
   have been issued: that of the last write issued there, solid D before any */
int cmb_model_held_pattern(int mem, int ops, int addr, svBitVecVal *pattern)
{
  struct memory *memory = declared(mem);
  const struct cmb_type *type;
  struct cmb_stream *stream;
  cmb_word held;
  int p;

  cmb_word_zero(&held);
  cmb_word_to_sv(&held, pattern);
  if (!memory || cmb_is_rom(memory->type) || addr < 0 || addr >= cmb_types[memory->type].depth || ops < 0 ||
      mode_error())
    return -1;
  type = &cmb_types[memory->type];
  stream = cmb_stream_of(memory->type);
  for (p = 0; p < stream->npass; p++) {
    const struct cmb_pass *pass = &stream->pass[p];
    long long offset;
    int step;

    if (pass->is_delay || !pass->writes)
      continue;
    if (pass->list_start >= ops)
      break;
    for (step = 0; step < type->depth; step++) {
      struct cmb_op op;

      cmb_stream_op(memory->type, pass, (long long)step * pass->per_address, &op);
      if (op.address == addr)
        break;
    }
    for (offset = (long long)step * pass->per_address;
         offset < (long long)(step + 1) * pass->per_address && pass->list_start + offset < ops; offset++) {
      struct cmb_op op;

      cmb_stream_op(memory->type, pass, offset, &op);
      if (op.write)
        held = op.data;
    }
  }
  cmb_word_to_sv(&held, pattern);
  return 0;
}

/* Idle cycles that the context leaves before the op */
int cmb_model_op_gap(int mem, int index)
{
  const struct cmb_pass *pass;
  struct cmb_op op;
  long long issue;

  if (!listed_op_at(mem, index, &op, &pass, &issue) || op.paired)
    return 0;
  return issue % pass->per_address == pass->first_write ? pass->gap : 0;
}

int cmb_model_op_paired(int mem, int index)
{
  struct cmb_op op;

  return listed_op(mem, index, &op) && op.paired;
}

long long cmb_model_paired_reads(int mem_type)
{
  if (!valid_type(mem_type))
    return -1;
  return cmb_stream_of(mem_type)->total_listed - cmb_stream_of(mem_type)->total_ops;
}

int cmb_model_charged_weight(int mem_type)
{
  if (!valid_type(mem_type))
    return -1;
  return cmb_charged_weight(mem_type);
}

void cmb_model_get_op(int mem, int index, int *write, int *addr, svBitVecVal *data, svBitVecVal *mask)
{
  struct cmb_op op;

  listed_op(mem, index, &op);
  *write = op.write;
  *addr = op.address;
  cmb_word_to_sv(&op.data, data);
  mask[0] = op.mask;
}

int cmb_model_fail(int mem)
{
  struct memory *memory = declared(mem);

  return memory ? memory->fail : 0;
}

void cmb_model_col_fail(int mem, svBitVecVal *vector)
{
  struct memory *memory = declared(mem);
  cmb_word zero;

  cmb_word_zero(&zero);
  if (memory && cmb_is_rom(memory->type))
    cmb_word_to_sv(&memory->signature, vector);
  else
    cmb_word_to_sv(memory ? &memory->col_fail : &zero, vector);
}

int cmb_model_fail_read_count(int mem)
{
  struct memory *memory = declared(mem);

  return memory ? memory->fail_reads : 0;
}

void cmb_model_get_fail_read(int mem, int number, int *op_index, int *addr, svBitVecVal *expected,
                             svBitVecVal *actual)
{
  struct memory *memory = declared(mem);
  struct fail_read none;

  memset(&none, 0, sizeof(none));
  none.op_index = -1;
  none.address = -1;
  if (memory && number >= 0 && number < memory->fail_reads && number < CMB_FAIL_KEEP)
    none = memory->first[number];
  *op_index = none.op_index;
  *addr = none.address;
  cmb_word_to_sv(&none.expected, expected);
  cmb_word_to_sv(&none.actual, actual);
}

int cmb_model_passes(int mem)
{
  struct memory *memory = declared(mem);

  return memory ? memory->passes : 0;
}

int cmb_model_pass_fail_count(int mem, int pass)
{
  struct memory *memory = declared(mem);

  if (!memory || pass < 1 || pass > memory->passes)
    return -1;
  return memory->pass_fails[pass];
}

/* Bit 0 REPAIRED, bit 1 UNREPAIRABLE, and the repair register at the end */
int cmb_model_repair_result(int mem, svBitVecVal *repair)
{
  struct memory *memory = declared(mem);
  struct cmb_repair none;

  memset(&none, 0, sizeof(none));
  cmb_repair_to_sv(memory ? &memory->repair : &none, repair);
  return memory ? memory->repaired | memory->unrepairable << 1 : 0;
}

long long cmb_model_ops_per_memory(int mem_type)
{
  if (!valid_type(mem_type))
    return -1;
  return cmb_stream_of(mem_type)->total_ops;
}

/* Ops, write gaps and retention delays of one memory of the type, as the
   START pass counts them */
long long cmb_model_cycles_per_memory(int mem_type)
{
  if (!valid_type(mem_type))
    return -1;
  return cmb_sched_type_cycles(mem_type);
}

/* max(longest memory, ceil(sum of weight x ops / budget)) over every declared
   and enabled memory whose type takes part in the program. Ops are issue cycles
   with the write gaps of a transparent run, and a flagged two-port type is
   charged its paired weight. */
long long cmb_model_schedule_bound(int budget)
{
  long long longest = 0, area = 0, spread;
  int m;

  if (budget <= 0)
    return -1;
  for (m = 0; m < CMB_MAX_MEMS; m++) {
    const struct memory *memory = &memories[m];
    long long ops;

    if (!memory->declared || memory->disabled || !cmb_type_launched(memory->type))
      continue;
    if (cmb_charged_weight(memory->type) > budget)
      return -1;
    ops = cmb_stream_of(memory->type)->total_ops + cmb_stream_of(memory->type)->total_gaps;
    if (ops > longest)
      longest = ops;
    area += ops * cmb_charged_weight(memory->type);
  }
  spread = (area + budget - 1) / budget;
  return spread > longest ? spread : longest;
}

/* Testbench storage */
void cmb_mem_clear(int mem)
{
  struct memory *memory = declared(mem);

  if (memory)
    cmb_fmem_clear(&memory->storage);
}

void cmb_mem_write(int mem, int addr, const svBitVecVal *data, const svBitVecVal *mask, long long cycle)
{
  struct memory *memory = declared(mem);
  cmb_word word, ones;
  int i;

  if (!memory)
    return;
  cmb_word_from_sv(&word, data);
  cmb_word_ones(&ones, cmb_types[memory->type].width);
  for (i = 0; i < CMB_DATA_WORDS; i++)
    word.w[i] &= ones.w[i];
  cmb_fmem_write(&memory->storage, addr, &word, mask[0], cycle);
}

void cmb_mem_read(int mem, int addr, svBitVecVal *data, long long cycle)
{
  struct memory *memory = declared(mem);
  cmb_word word;

  cmb_word_zero(&word);
  if (memory)
    cmb_fmem_read(&memory->storage, addr, &word, cycle);
  cmb_word_to_sv(&word, data);
}

/* What the storage holds at a word, with no access made */
void cmb_mem_peek(int mem, int addr, svBitVecVal *data)
{
  struct memory *memory = declared(mem);
  cmb_word word;

  cmb_word_zero(&word);
  if (memory)
    cmb_fmem_peek(&memory->storage, addr, &word);
  cmb_word_to_sv(&word, data);
}

/* A cycle with both ports busy, given before its read and its write */
void cmb_mem_pair(int mem, int rd_addr, int wr_addr, const svBitVecVal *data, const svBitVecVal *mask,
                  long long cycle)
{
  struct memory *memory = declared(mem);
  cmb_word word;

  if (!memory)
    return;
  cmb_word_from_sv(&word, data);
  cmb_fmem_pair(&memory->storage, rd_addr, wr_addr, &word, mask[0], cycle);
}

/* Accesses limited to some bits: the macro model leaves out the cells that a live spare replaces */
void cmb_mem_write_bits(int mem, int addr, const svBitVecVal *data, const svBitVecVal *enables, long long cycle)
{
  struct memory *memory = declared(mem);
  cmb_word word, bits, ones;
  int i;

  if (!memory)
    return;
  cmb_word_from_sv(&word, data);
  cmb_word_from_sv(&bits, enables);
  cmb_word_ones(&ones, cmb_types[memory->type].width);
  for (i = 0; i < CMB_DATA_WORDS; i++) {
    word.w[i] &= ones.w[i];
    bits.w[i] &= ones.w[i];
  }
  cmb_fmem_write_bits(&memory->storage, addr, &word, &bits, cycle);
}

void cmb_mem_read_bits(int mem, int addr, svBitVecVal *data, const svBitVecVal *enables, long long cycle)
{
  struct memory *memory = declared(mem);
  cmb_word word, bits;

  cmb_word_zero(&word);
  if (memory) {
    cmb_word_from_sv(&bits, enables);
    cmb_fmem_read_bits(&memory->storage, addr, &word, &bits, cycle);
  }
  cmb_word_to_sv(&word, data);
}

/* ROM content, golden signatures and predicted signatures */
static struct memory *declared_rom(int mem)
{
  struct memory *memory = declared(mem);

  return memory && cmb_is_rom(memory->type) ? memory : NULL;
}

static cmb_word *content_of(struct memory *memory)
{
  if (!memory->content)
    memory->content = (cmb_word *)calloc((size_t)cmb_types[memory->type].depth, sizeof(cmb_word));
  return memory->content;
}

int cmb_model_set_rom_word(int mem, int addr, const svBitVecVal *data)
{
  struct memory *memory = declared_rom(mem);
  cmb_word word, ones;
  int i;

  if (!memory || addr < 0 || addr >= cmb_types[memory->type].depth)
    return -1;
  cmb_word_from_sv(&word, data);
  cmb_word_ones(&ones, cmb_types[memory->type].width);
  for (i = 0; i < CMB_DATA_WORDS; i++)
    word.w[i] &= ones.w[i];
  content_of(memory)[addr] = word;
  cmb_fmem_set_content(&memory->storage, memory->content);
  memory->predicted = 0;
  return 0;
}

void cmb_model_get_rom_word(int mem, int addr, svBitVecVal *data)
{
  struct memory *memory = declared_rom(mem);
  cmb_word word;

  cmb_word_zero(&word);
  if (memory)
    content_word(memory, addr, &word);
  cmb_word_to_sv(&word, data);
}

/* One hexadecimal word per line in address order, exactly depth lines; blank lines are skipped */
static int parse_word(const char *text, int width, cmb_word *word)
{
  int digits = 0, i;

  cmb_word_zero(word);
  for (; *text && !isspace((unsigned char)*text); text++) {
    int value;

    if (!isxdigit((unsigned char)*text))
      return -1;
    value = isdigit((unsigned char)*text) ? *text - '0' : tolower((unsigned char)*text) - 'a' + 10;
    if (cmb_word_bit(word, CMB_DATA_BITS - 1) | cmb_word_bit(word, CMB_DATA_BITS - 2) |
        cmb_word_bit(word, CMB_DATA_BITS - 3) | cmb_word_bit(word, CMB_DATA_BITS - 4))
      return -1;
    for (i = CMB_DATA_WORDS - 1; i >= 0; i--)
      word->w[i] = word->w[i] << 4 | (i > 0 ? word->w[i - 1] >> 28 : 0);
    word->w[0] |= (uint32_t)value;
    digits++;
  }
  while (*text && isspace((unsigned char)*text))
    text++;
  if (digits == 0 || *text)
    return -1;
  for (i = width; i < CMB_DATA_BITS; i++)
    if (cmb_word_bit(word, i))
      return -1;
  return 0;
}

int cmb_model_load_rom(int mem, const char *path)
{
  struct memory *memory = declared_rom(mem);
  const struct cmb_type *type;
  cmb_word *words;
  char line[256];
  int count = 0;
  FILE *file;

  if (!memory || !path)
    return -1;
  type = &cmb_types[memory->type];
  file = fopen(path, "r");
  if (!file)
    return -1;
  words = (cmb_word *)calloc((size_t)type->depth, sizeof(cmb_word));
  while (fgets(line, sizeof(line), file)) {
    char *text = line;

    while (*text && isspace((unsigned char)*text))
      text++;
    if (!*text)
      continue;
    if (count == type->depth || parse_word(text, type->width, &words[count]) < 0) {
      count = -1;
      break;
    }
    count++;
  }
  fclose(file);
  if (count != type->depth) {
    free(words);
    return -1;
  }
  memcpy(content_of(memory), words, (size_t)type->depth * sizeof(cmb_word));
  free(words);
  cmb_fmem_set_content(&memory->storage, memory->content);
  memory->predicted = 0;
  return count;
}

void cmb_model_set_rom_golden(int mem, const svBitVecVal *golden)
{
  struct memory *memory = declared_rom(mem);
  cmb_word ones;
  int i;

  if (!memory)
    return;
  cmb_word_from_sv(&memory->golden, golden);
  cmb_word_ones(&ones, cmb_types[memory->type].width);
  for (i = 0; i < CMB_DATA_WORDS; i++)
    memory->golden.w[i] &= ones.w[i];
  memory->golden_given = 1;
  memory->predicted = 0;
}

int cmb_model_rom_golden(int mem, svBitVecVal *golden)
{
  struct memory *memory = declared_rom(mem);
  cmb_word sig;

  cmb_word_zero(&sig);
  if (memory)
    rom_program_signature(&cmb_types[memory->type], memory->content, &sig);
  cmb_word_to_sv(&sig, golden);
  return memory ? 0 : -1;
}

int cmb_model_signature(int mem, svBitVecVal *signature)
{
  struct memory *memory = declared_rom(mem);
  cmb_word zero;

  cmb_word_zero(&zero);
  cmb_word_to_sv(memory ? &memory->signature : &zero, signature);
  return memory ? memory->launched : -1;
}

int cmb_model_rom_verdict(int mem)
{
  struct memory *memory = declared_rom(mem);

  return memory ? memory->verdict : -1;
}

int cmb_model_tested(int mem)
{
  struct memory *memory = declared(mem);

  return memory && !memory->disabled && !mode_error() && cmb_type_launched(memory->type);
}

/* Start content of an SRAM's transparent run, also loaded into the
   testbench storage; on a ROM the content word */
int cmb_model_set_word(int mem, int addr, const svBitVecVal *data)
{
  struct memory *memory = declared(mem);
  cmb_word ones;
  cmb_word *content;
  int i;

  if (!memory || addr < 0 || addr >= cmb_types[memory->type].depth)
    return -1;
  if (cmb_is_rom(memory->type))
    return cmb_model_set_rom_word(mem, addr, data);
  content = content_of(memory);
  cmb_word_from_sv(&content[addr], data);
  cmb_word_ones(&ones, cmb_types[memory->type].width);
  for (i = 0; i < CMB_DATA_WORDS; i++)
    content[addr].w[i] &= ones.w[i];
  cmb_fmem_start_word(&memory->storage, content, addr);
  memory->predicted = 0;
  return 0;
}

/* Content after the predicted run; the start content of a memory that did not run */
int cmb_model_get_word(int mem, int addr, svBitVecVal *data)
{
  struct memory *memory = declared(mem);
  cmb_word word;

  cmb_word_zero(&word);
  if (!memory || addr < 0 || addr >= cmb_types[memory->type].depth) {
    cmb_word_to_sv(&word, data);
    return -1;
  }
  if (memory->final)
    word = memory->final[addr];
  else
    content_word(memory, addr, &word);
  cmb_word_to_sv(&word, data);
  return 0;
}

int cmb_model_signature_fails(int mem)
{
  struct memory *memory = declared(mem);

  return memory ? memory->signature_fails : -1;
}

/* Element compares that matched although the element's first reads
   differed from those of its prediction */
int cmb_model_signature_aliases(int mem)
{
  struct memory *memory = declared(mem);

  return memory ? memory->signature_aliases : -1;
}

int cmb_model_type_launched(int mem_type)
{
  if (!valid_type(mem_type))
    return -1;
  return cmb_type_launched(mem_type);
}
