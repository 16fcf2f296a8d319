/* Intra-word fault lists and the one-word fault simulator */
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

static const char *const class_names[CMB_WC_CLASSES] = {
  "SAF", "TF", "CFin", "uCFst", "uCFid", "uCFdst", "rCFst", "rCFid", "rCFdst", "crCFst", "crCFdst", "cCFst",
};

const char *cmb_word_class_name(int fault_class)
{
  return fault_class >= 0 && fault_class < CMB_WC_CLASSES ? class_names[fault_class] : "?";
}

/* Faults per aggressor-victim pair, or per victim for the concurrent classes */
static const int per_unit_table[CMB_WC_CLASSES] = {2, 2, 2, 4, 4, 8, 4, 4, 8, 8, 16, 4};

static int per_unit(int fault_class) { return per_unit_table[fault_class]; }

static int units(int width, int fault_class)
{
  switch (fault_class) {
  case CMB_WC_SAF:
  case CMB_WC_TF:
  case CMB_WC_CCFST:
    return width;
  case CMB_WC_CFIN:
  case CMB_WC_UCFST:
  case CMB_WC_UCFID:
  case CMB_WC_UCFDST:
    return width * (width - 1);
  case CMB_WC_RCFST:
  case CMB_WC_RCFID:
  case CMB_WC_RCFDST:
    return 2 * (width - 1);
  case CMB_WC_CRCFST:
  case CMB_WC_CRCFDST:
    return width > 2 ? width - 2 : 0;
  default:
    return 0;
  }
}

int cmb_word_fault_count(const struct cmb_type *type, int fault_class)
{
  return units(type->width, fault_class) * per_unit(fault_class);
}

/*
 * Fault number n of a class in the word at addr. Ordered pairs (a, v) come in
 * aggressor order, and a restricted pair is (i, i+1) then (i+1, i).
 */
int cmb_word_fault(const struct cmb_type *type, int fault_class, int number, int addr, struct cmb_fault *fault)
{
  int width = type->width;
  int unit, sub, aggressor = 0, victim = 0;

  if (number < 0 || number >= cmb_word_fault_count(type, fault_class) || addr < 0 || addr >= type->depth)
    return -1;
  unit = number / per_unit(fault_class);
  sub = number % per_unit(fault_class);

  switch (fault_class) {
  case CMB_WC_CFIN:
  case CMB_WC_UCFST:
  case CMB_WC_UCFID:
  case CMB_WC_UCFDST:
    aggressor = unit / (width - 1);
    victim = unit % (width - 1);
    victim += victim >= aggressor;
    break;
  case CMB_WC_RCFST:
  case CMB_WC_RCFID:
  case CMB_WC_RCFDST:
    aggressor = unit / 2 + (unit & 1);
    victim = unit / 2 + !(unit & 1);
    break;
  case CMB_WC_CRCFST:
  case CMB_WC_CRCFDST:
    victim = unit + 1;
    break;
  default:
    victim = unit;
    break;
  }

  memset(fault, 0, sizeof(*fault));
  fault->addr = addr;
  fault->bit = victim;
  fault->aggr_addr = addr;
  fault->aggr_bit = aggressor;

  switch (fault_class) {
  case CMB_WC_SAF:
  case CMB_WC_TF:
    fault->kind = fault_class == CMB_WC_SAF ? CMB_FAULT_STUCK_AT : CMB_FAULT_TRANSITION;
    fault->value = sub;
    break;
  case CMB_WC_CFIN:
    fault->kind = CMB_FAULT_IDEM_CPL;
    fault->param = sub;
    fault->value = 2;
    break;
  case CMB_WC_UCFST:
  case CMB_WC_RCFST:
  case CMB_WC_UCFID:
  case CMB_WC_RCFID:
    fault->kind = fault_class == CMB_WC_UCFST || fault_class == CMB_WC_RCFST ? CMB_FAULT_STATE_CPL : CMB_FAULT_IDEM_CPL;
    fault->param = sub >> 1;
    fault->value = sub & 1;
    break;
  case CMB_WC_UCFDST:
  case CMB_WC_RCFDST:
    fault->kind = CMB_FAULT_DISTURB_CPL;
    fault->param = 2 + (sub >> 1);
    fault->value = sub & 1;
    break;
  case CMB_WC_CRCFST:
  case CMB_WC_CRCFDST:
    fault->kind = fault_class == CMB_WC_CRCFST ? CMB_FAULT_CR_STATE : CMB_FAULT_CR_DISTURB;
    fault->param = sub >> 1;
    fault->value = sub & 1;
    break;
  case CMB_WC_CCFST:
    fault->kind = CMB_FAULT_C_STATE;
    fault->param = sub >> 1;
    fault->value = sub & 1;
    break;
  default:
    return -1;
  }
  return 0;
}

/* Ops of one address under the selected program, in stream order */
void cmb_word_ops_at(int type, int address, struct cmb_word_ops *ops)
{
  const struct cmb_stream *stream = cmb_stream_of(type);
  long long index = 0;
  int p, size = 0;

  ops->count = 0;
  ops->op = NULL;
  for (p = 0; p < stream->npass; p++) {
    const struct cmb_pass *pass = &stream->pass[p];
    long long offset;

    if (pass->is_delay)
      continue;
    for (offset = 0; offset < pass->ops; offset++, index++) {
      struct cmb_op op;

      cmb_stream_op(type, pass, offset, &op);
      if (op.address != address)
        continue;
      if (ops->count == size) {
        size = size ? 2 * size : 64;
        ops->op = (struct cmb_op *)realloc(ops->op, (size_t)size * sizeof(*ops->op));
      }
      ops->op[ops->count++] = op;
    }
  }
}

void cmb_word_ops_free(struct cmb_word_ops *ops)
{
  free(ops->op);
  ops->op = NULL;
  ops->count = 0;
}

/*
 * Runs the address's ops on a memory with this one fault. An intra-word fault
 * touches no other word, so the ops of the other addresses cannot change the
 * outcome and are left out. Returns the number of the first failing op, or -1.
 */
int cmb_word_first_fail(int type, const struct cmb_word_ops *ops, const struct cmb_fault *fault)
{
  struct cmb_fault_list list;
  struct cmb_fault item = *fault;
  struct cmb_fmem work;
  int n, i, found = -1;

  list.count = 1;
  list.size = 1;
  list.item = &item;
  cmb_fmem_init(&work, type, &list);
  for (n = 0; n < ops->count && found < 0; n++) {
    const struct cmb_op *op = &ops->op[n];
    cmb_word actual;

    if (op->write) {
      cmb_fmem_write(&work, op->address, &op->data, op->mask, n);
      continue;
    }
    cmb_fmem_read(&work, op->address, &actual, n);
    for (i = 0; i < CMB_DATA_WORDS; i++)
      if (actual.w[i] != op->data.w[i])
        found = n;
  }
  cmb_fmem_free(&work);
  return found;
}

/* DPI; the intra-word classes are SRAM faults, so a ROM type has none */
int cmb_model_word_fault_count(int mem_type, int fault_class)
{
  if (mem_type < 0 || mem_type >= CMB_NUM_TYPES || cmb_is_rom(mem_type) || fault_class < 0 ||
      fault_class >= CMB_WC_CLASSES)
    return -1;
  return cmb_word_fault_count(&cmb_types[mem_type], fault_class);
}

int cmb_model_word_fault(int mem_type, int fault_class, int number, int addr, int *kind, int *bit, int *aggr_addr,
                         int *aggr_bit, int *value, int *param)
{
  struct cmb_fault fault;

  memset(&fault, 0, sizeof(fault));
  if (cmb_model_word_fault_count(mem_type, fault_class) < 0 ||
      cmb_word_fault(&cmb_types[mem_type], fault_class, number, addr, &fault) < 0)
    fault.kind = -1;
  *kind = fault.kind;
  *bit = fault.bit;
  *aggr_addr = fault.aggr_addr;
  *aggr_bit = fault.aggr_bit;
  *value = fault.value;
  *param = fault.param;
  return fault.kind < 0 ? -1 : 0;
}
