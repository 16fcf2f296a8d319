/* SECDED codes of the ECC-aware test: H, syndromes, classes and counters */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

#define ECC_MAX_N 72

static int built;
static uint32_t columns[CMB_SIM_TYPES][ECC_MAX_N];
static int counts[CMB_MAX_MEMS][CMB_ECC_COUNTERS];

static int ones(uint32_t value)
{
  int count = 0;

  for (; value; value &= value - 1)
    count++;
  return count;
}

/* Data columns: every r-bit value of weight 3 in increasing order, then
   every one of weight 5. Check bit j has the unit column of row j. */
static int build_code(int n, int k, uint32_t *column)
{
  int r = n - k, bit = 0, weight, i, j;

  if (r < 1 || r > 8 || n > ECC_MAX_N)
    return -1;
  for (weight = 3; weight <= 5 && bit < k; weight += 2)
    for (i = 0; i < 1 << r && bit < k; i++)
      if (ones((uint32_t)i) == weight)
        column[bit++] = (uint32_t)i;
  if (bit < k)
    return -1;
  for (j = 0; j < r; j++)
    column[k + j] = 1u << j;

  for (i = 0; i < n; i++) {
    if (column[i] == 0 || !(ones(column[i]) & 1))
      return -1;
    for (j = 0; j < i; j++)
      if (column[j] == column[i])
        return -1;
  }
  return 0;
}

/* The model cannot predict anything with a broken H, so it stops here */
static void build_all(void)
{
  int t;

  if (built)
    return;
  for (t = 0; t < CMB_SIM_TYPES; t++) {
    const struct cmb_type *type = &cmb_types[t];

    if (type->ecc_words == 0)
      continue;
    if (type->ecc_words * type->ecc_n > type->width || build_code(type->ecc_n, type->ecc_k, columns[t])) {
      fprintf(stderr, "cmb_model: the (%d, %d) code of %s has no valid H\n", type->ecc_n, type->ecc_k, type->name);
      abort();
    }
  }
  built = 1;
}

int cmb_ecc_words(int type) { return type >= 0 && type < CMB_SIM_TYPES ? cmb_types[type].ecc_words : 0; }

uint32_t cmb_ecc_column(int type, int bit)
{
  build_all();
  if (!cmb_ecc_words(type) || bit < 0 || bit >= cmb_types[type].ecc_n)
    return 0;
  return columns[type][bit];
}

static int word_valid(int type, int word) { return word >= 0 && word < cmb_ecc_words(type); }

uint32_t cmb_ecc_syndrome(int type, int word, const cmb_word *error)
{
  int n, base, i;
  uint32_t syndrome = 0;

  build_all();
  if (!word_valid(type, word))
    return 0;
  n = cmb_types[type].ecc_n;
  base = word * n;
  for (i = 0; i < n; i++)
    if (cmb_word_bit(error, base + i))
      syndrome ^= columns[type][i];
  return syndrome;
}

static int error_weight(int type, int word, const cmb_word *error)
{
  int n = cmb_types[type].ecc_n, base = word * n, weight = 0, i;

  for (i = 0; i < n && weight < 3; i++)
    weight += cmb_word_bit(error, base + i);
  return weight;
}

static int is_column(int type, uint32_t syndrome)
{
  int i;

  for (i = 0; i < cmb_types[type].ecc_n; i++)
    if (columns[type][i] == syndrome)
      return 1;
  return 0;
}

int cmb_ecc_class(int type, int word, const cmb_word *error)
{
  uint32_t syndrome;
  int weight;

  if (!word_valid(type, word))
    return CMB_ECC_CLEAN;
  syndrome = cmb_ecc_syndrome(type, word, error);
  weight = error_weight(type, word, error);
  if (weight == 0)
    return CMB_ECC_CLEAN;
  if (weight == 1)
    return CMB_ECC_CE;
  if (weight == 2)
    return CMB_ECC_DUE;
  if (syndrome == 0 || is_column(type, syndrome))
    return CMB_ECC_SILENT;
  return CMB_ECC_DUE;
}

/* Syndrome in bits 7:0 and class in bits 9:8 per codeword, codeword 1 ten bits up */
uint32_t cmb_ecc_field(int type, const cmb_word *error)
{
  uint32_t field = 0;
  int word;

  for (word = 0; word < cmb_ecc_words(type) && word < 2; word++)
    field |= (cmb_ecc_syndrome(type, word, error) | (uint32_t)cmb_ecc_class(type, word, error) << 8) << (10 * word);
  return field;
}

/* Counters */
void cmb_ecc_clear(int mem)
{
  if (mem >= 0 && mem < CMB_MAX_MEMS)
    memset(counts[mem], 0, sizeof(counts[mem]));
}

void cmb_ecc_forget(void)
{
  build_all();
  memset(counts, 0, sizeof(counts));
}

void cmb_ecc_count(int mem, int type, const cmb_word *error)
{
  int word;

  if (mem < 0 || mem >= CMB_MAX_MEMS)
    return;
  for (word = 0; word < cmb_ecc_words(type); word++) {
    int counter;

    switch (cmb_ecc_class(type, word, error)) {
    case CMB_ECC_CE:
      counter = CMB_ECC_COUNT_CE;
      break;
    case CMB_ECC_DUE:
      counter = CMB_ECC_COUNT_DUE;
      break;
    case CMB_ECC_SILENT:
      counter = cmb_ecc_syndrome(type, word, error) ? CMB_ECC_COUNT_MISCORRECTED : CMB_ECC_COUNT_UNDETECTED;
      break;
    default:
      continue;
    }
    if (counts[mem][counter] < CMB_ECC_COUNT_MAX)
      counts[mem][counter]++;
  }
}

/* DPI-C entry points */
static int build_type(int mem_type) { return mem_type >= 0 && mem_type < CMB_NUM_TYPES; }

int cmb_model_ecc_words(int mem_type) { return build_type(mem_type) ? cmb_types[mem_type].ecc_words : -1; }

int cmb_model_ecc_code(int mem_type, int *n, int *k)
{
  *n = build_type(mem_type) ? cmb_types[mem_type].ecc_n : 0;
  *k = build_type(mem_type) ? cmb_types[mem_type].ecc_k : 0;
  return cmb_model_ecc_words(mem_type);
}

int cmb_model_ecc_syndrome(int mem_type, int word, const svBitVecVal *error)
{
  cmb_word vector;

  if (!build_type(mem_type) || !word_valid(mem_type, word))
    return -1;
  cmb_word_from_sv(&vector, error);
  return (int)cmb_ecc_syndrome(mem_type, word, &vector);
}

int cmb_model_ecc_class(int mem_type, int word, const svBitVecVal *error)
{
  cmb_word vector;

  if (!build_type(mem_type) || !word_valid(mem_type, word))
    return -1;
  cmb_word_from_sv(&vector, error);
  return cmb_ecc_class(mem_type, word, &vector);
}

int cmb_model_ecc_field(int mem_type, const svBitVecVal *error)
{
  cmb_word vector;

  if (!build_type(mem_type))
    return -1;
  cmb_word_from_sv(&vector, error);
  return (int)cmb_ecc_field(mem_type, &vector);
}

int cmb_model_ecc_count(int mem, int counter)
{
  if (!cmb_model_declared(mem) || counter < 0 || counter >= CMB_ECC_COUNTERS)
    return -1;
  return counts[mem][counter];
}
