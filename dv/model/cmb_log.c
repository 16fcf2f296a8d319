/* Fail-log prediction and the diagnosis record layout */
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

struct memory_log {
  int count;
  int size;
  int firsts;
  int session[CMB_MAX_PASSES + 1];
  struct cmb_log_record *item;
};

static struct memory_log logs[CMB_MAX_MEMS];
static int diag_mode = CMB_DIAG_GONOGO;
static int ecc_log;

static int valid_mem(int mem) { return mem >= 0 && mem < CMB_MAX_MEMS; }

void cmb_log_forget(void)
{
  int m;

  for (m = 0; m < CMB_MAX_MEMS; m++)
    free(logs[m].item);
  memset(logs, 0, sizeof(logs));
  diag_mode = CMB_DIAG_GONOGO;
  ecc_log = 0;
}

/* A memory launched alone numbers its passes' sessions 0, 1, 2 and so on */
void cmb_log_begin(int mem)
{
  int p;

  if (!valid_mem(mem))
    return;
  logs[mem].count = 0;
  logs[mem].firsts = 0;
  for (p = 1; p <= CMB_MAX_PASSES; p++)
    logs[mem].session[p] = p - 1;
}

/* Every failing read is kept; the diagnosis mode only decides what is shown */
void cmb_log_fail(int mem, int run, const struct cmb_pass *pass, long long number, const struct cmb_op *op,
                  const cmb_word *actual)
{
  struct memory_log *log;
  struct cmb_log_record *record;
  cmb_word error;
  int bit, earlier, failing = 0, i;

  if (!valid_mem(mem))
    return;
  log = &logs[mem];
  if (log->count == log->size) {
    log->size = log->size ? 2 * log->size : 64;
    log->item = (struct cmb_log_record *)realloc(log->item, (size_t)log->size * sizeof(*log->item));
  }
  record = &log->item[log->count++];
  memset(record, 0, sizeof(*record));
  record->run = run;
  record->first = 1;
  for (earlier = log->count - 2; earlier >= 0 && log->item[earlier].run == run; earlier--)
    if (!log->item[earlier].signature)
      record->first = 0;
  log->firsts += record->first;
  record->op_number = number;
  record->mem = mem;
  record->address = op->address;
  record->elem = pass->elem;
  record->iteration = pass->iteration;
  record->op_index = op->op_index;
  record->paired = op->paired;
  record->low = -1;

  for (bit = 0; bit < CMB_DATA_BITS; bit++) {
    if (cmb_word_bit(actual, bit) == cmb_word_bit(&op->data, bit))
      continue;
    if (record->low < 0)
      record->low = bit;
    record->high = bit;
    failing++;
  }
  record->count = failing > CMB_LOG_COUNT_MAX ? CMB_LOG_COUNT_MAX : failing;

  for (i = 0; i < CMB_DATA_WORDS; i++)
    error.w[i] = actual->w[i] ^ op->data.w[i];
  record->coded = cmb_ecc_words(cmb_model_type_of(mem)) > 0;
  record->ecc = cmb_ecc_field(cmb_model_type_of(mem), &error);
}

/* A signature record carries the low 32 bits of the difference in its
   address and syndrome fields. A ROM's has element 63 and PAIRED 0, and a
   transparent element compare's has its element and PAIRED 1. Both are
   shown in first-fail mode besides the first failing read. */
void cmb_log_signature(int mem, int run, long long number, int elem, int paired, const cmb_word *difference)
{
  struct memory_log *log;
  struct cmb_log_record *record;
  uint32_t low = difference->w[0];

  if (!valid_mem(mem))
    return;
  log = &logs[mem];
  if (log->count == log->size) {
    log->size = log->size ? 2 * log->size : 64;
    log->item = (struct cmb_log_record *)realloc(log->item, (size_t)log->size * sizeof(*log->item));
  }
  record = &log->item[log->count++];
  memset(record, 0, sizeof(*record));
  record->run = run;
  record->first = 1;
  record->signature = 1;
  log->firsts++;
  record->op_number = number;
  record->mem = mem;
  record->address = (int)(low & 0x1fffu);
  record->elem = elem;
  record->paired = paired;
  record->low = (int)(low >> 13 & 0xffu);
  record->high = (int)(low >> 21 & 0xffu);
  record->count = (int)(low >> 29 & 0x7u);
}

int cmb_log_shown(int mem)
{
  if (!valid_mem(mem))
    return 0;
  switch (diag_mode) {
  case CMB_DIAG_FIRST_FAIL:
    return logs[mem].firsts;
  case CMB_DIAG_FULL_LOG:
    return logs[mem].count;
  default:
    return 0;
  }
}

/* In first-fail mode record n is the first failing read of pass n + 1 that failed */
const struct cmb_log_record *cmb_log_get(int mem, int number)
{
  int i;

  if (!valid_mem(mem) || number < 0 || number >= cmb_log_shown(mem))
    return NULL;
  if (diag_mode != CMB_DIAG_FIRST_FAIL)
    return &logs[mem].item[number];
  for (i = 0; i < logs[mem].count; i++)
    if (logs[mem].item[i].first && number-- == 0)
      return &logs[mem].item[i];
  return NULL;
}

void cmb_log_pack(const struct cmb_log_record *record, int session, uint32_t words[3])
{
  words[0] = ((uint32_t)session & 0x3ffu) | ((uint32_t)record->mem & 0xffu) << 10 |
             ((uint32_t)record->address & 0x1fffu) << 18 | CMB_LOG_VALID;
  words[1] = ((uint32_t)record->elem & 0x3fu) | ((uint32_t)record->iteration & 0x3ffu) << 6 |
             ((uint32_t)record->op_index & 0x7u) << 16 | ((uint32_t)record->paired & 1u) << 19;
  words[2] = ((uint32_t)record->low & 0xffu) | ((uint32_t)record->high & 0xffu) << 8 |
             ((uint32_t)record->count & 0xfu) << 16;

  /* With ECC_LOG the read records of a type with a code carry the codewords instead */
  if (ecc_log && record->coded && !record->signature)
    words[2] = record->ecc & 0xfffffu;
}

void cmb_log_unpack(const uint32_t words[3], struct cmb_log_record *record, int *session)
{
  memset(record, 0, sizeof(*record));
  *session = (int)(words[0] & 0x3ffu);
  record->mem = (int)(words[0] >> 10 & 0xffu);
  record->address = (int)(words[0] >> 18 & 0x1fffu);
  record->elem = (int)(words[1] & 0x3fu);
  record->iteration = (int)(words[1] >> 6 & 0x3ffu);
  record->op_index = (int)(words[1] >> 16 & 0x7u);
  record->paired = (int)(words[1] >> 19 & 1u);
  record->low = (int)(words[2] & 0xffu);
  record->high = (int)(words[2] >> 8 & 0xffu);
  record->count = (int)(words[2] >> 16 & 0xfu);
  record->op_number = -1;
}

/* DPI-C entry points */
void cmb_model_set_diag_mode(int mode) { diag_mode = mode; }

void cmb_model_set_ecc_log(int enable) { ecc_log = enable != 0; }

void cmb_model_set_session(int mem, int session)
{
  int p;

  if (valid_mem(mem))
    for (p = 1; p <= CMB_MAX_PASSES; p++)
      logs[mem].session[p] = session;
}

void cmb_model_set_pass_session(int mem, int pass, int session)
{
  if (valid_mem(mem) && pass >= 1 && pass <= CMB_MAX_PASSES)
    logs[mem].session[pass] = session;
}

int cmb_model_pass_session(int mem, int pass)
{
  if (!valid_mem(mem) || pass < 1 || pass > CMB_MAX_PASSES)
    return -1;
  return logs[mem].session[pass];
}

int cmb_model_log_pass(int mem, int number)
{
  const struct cmb_log_record *found = cmb_log_get(mem, number);

  return found ? found->run : -1;
}

int cmb_model_log_count(int mem)
{
  if (!cmb_model_declared(mem))
    return -1;
  return cmb_log_shown(mem);
}

int cmb_model_get_log(int mem, int number, svBitVecVal *record)
{
  const struct cmb_log_record *found = cmb_log_get(mem, number);
  uint32_t words[3] = {0, 0, 0};

  if (found)
    cmb_log_pack(found, logs[mem].session[found->run], words);
  record[0] = words[0];
  record[1] = words[1];
  record[2] = words[2];
  return found ? (int)found->op_number : -1;
}

int cmb_model_log_well_formed(const svBitVecVal *record)
{
  return (record[0] & CMB_LOG_VALID) != 0 && (record[1] >> 20) == 0 && (record[2] >> 20) == 0;
}
