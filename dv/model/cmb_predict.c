/* Declared memories, their fault lists, the prediction and the testbench storage */
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

struct fail_read {
  int op_index;
  int address;
  cmb_word expected;
  cmb_word actual;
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
};

static struct memory memories[CMB_MAX_MEMS];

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
  }
  memset(memories, 0, sizeof(memories));
  cmb_prog_clear();
  cmb_stream_forget();
  cmb_log_forget();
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
    if (kind != CMB_FAULT_ADDR_MULTI && kind != CMB_FAULT_ADDR_ALIAS)
      fault.aggr_addr = -1;
  }
  if (kind == CMB_FAULT_ADDR_NONE || kind == CMB_FAULT_ADDR_MULTI || kind == CMB_FAULT_ADDR_ALIAS)
    fault.bit = -1;
  return append_fault(memory, &fault);
}

void cmb_model_random_faults(int mem, int kind, int count, int seed)
{
  struct memory *memory = declared(mem);
  uint64_t state = ((uint64_t)(uint32_t)seed << 32) ^ (uint64_t)(uint32_t)mem ^ ((uint64_t)kind << 16);
  struct cmb_fault fault;
  int i;

  if (!memory || kind < 0 || kind >= CMB_FAULT_KINDS)
    return;
  for (i = 0; i < count; i++) {
    cmb_fault_random(&cmb_types[memory->type], kind, &state, &fault);
    cmb_model_add_fault(mem, fault.kind, fault.addr, fault.bit, fault.aggr_addr, fault.aggr_bit, fault.value,
                        fault.param);
  }
}

/* Prediction: one memory alone on a private faulty memory starting from zeros */
static void predict_one(struct memory *memory)
{
  struct cmb_stream *stream = cmb_stream_of(memory->type);
  struct cmb_fmem work;
  long long cycle = 0;
  long long index = 0;
  int mem = (int)(memory - memories);
  int p, i;

  cmb_log_begin(mem);
  memory->fail = 0;
  memory->fail_reads = 0;
  cmb_word_zero(&memory->col_fail);
  cmb_fmem_init(&work, memory->type, &memory->faults);

  for (p = 0; p < stream->npass; p++) {
    const struct cmb_pass *pass = &stream->pass[p];
    long long offset;

    if (pass->is_delay) {
      cycle += pass->delay;
      continue;
    }
    for (offset = 0; offset < pass->ops; offset++, index++, cycle++) {
      struct cmb_op op;
      cmb_word actual;
      int differs = 0;

      cmb_stream_op(memory->type, pass, offset, &op);
      if (op.write) {
        cmb_fmem_write(&work, op.address, &op.data, op.mask, cycle);
        continue;
      }
      cmb_fmem_read(&work, op.address, &actual, cycle);
      for (i = 0; i < CMB_DATA_WORDS; i++) {
        uint32_t diff = actual.w[i] ^ op.data.w[i];

        memory->col_fail.w[i] |= diff;
        differs |= diff != 0;
      }
      if (!differs)
        continue;
      memory->fail = 1;
      cmb_log_fail(mem, pass, index, &op, &actual);
      if (memory->fail_reads < CMB_FAIL_KEEP) {
        struct fail_read *record = &memory->first[memory->fail_reads];

        record->op_index = (int)index;
        record->address = op.address;
        record->expected = op.data;
        record->actual = actual;
      }
      memory->fail_reads++;
    }
  }
  cmb_fmem_free(&work);
  memory->predicted = 1;
}

void cmb_model_predict(void)
{
  int m;

  for (m = 0; m < CMB_MAX_MEMS; m++)
    if (memories[m].declared)
      predict_one(&memories[m]);
}

int cmb_model_op_count(int mem)
{
  struct memory *memory = declared(mem);

  if (!memory)
    return 0;
  return (int)cmb_stream_of(memory->type)->total_ops;
}

void cmb_model_get_op(int mem, int index, int *write, int *addr, svBitVecVal *data, svBitVecVal *mask)
{
  struct memory *memory = declared(mem);
  const struct cmb_stream *stream;
  const struct cmb_pass *pass;
  struct cmb_op op;

  memset(&op, 0, sizeof(op));
  op.address = -1;
  if (memory && index >= 0) {
    stream = cmb_stream_of(memory->type);
    pass = cmb_stream_find(stream, index);
    if (pass)
      cmb_stream_op(memory->type, pass, index - pass->start, &op);
  }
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

long long cmb_model_ops_per_memory(int mem_type)
{
  if (!valid_type(mem_type))
    return -1;
  return cmb_stream_of(mem_type)->total_ops;
}

/* max(longest memory, ceil(sum of weight x ops / budget)) over every declared memory */
long long cmb_model_schedule_bound(int budget)
{
  long long longest = 0, area = 0, spread;
  int m;

  if (budget <= 0)
    return -1;
  for (m = 0; m < CMB_MAX_MEMS; m++) {
    const struct memory *memory = &memories[m];
    long long ops;

    if (!memory->declared)
      continue;
    if (cmb_types[memory->type].weight > budget)
      return -1;
    ops = cmb_stream_of(memory->type)->total_ops;
    if (ops > longest)
      longest = ops;
    area += ops * cmb_types[memory->type].weight;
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
