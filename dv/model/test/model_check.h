/* Checks and program-RAM helpers shared by the model's self-tests */
#ifndef MODEL_CHECK_H
#define MODEL_CHECK_H

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../cmb_model_int.h"

enum { SPAD = 0, CACHE = 1, BUF = 2, FIFO = 3, RF = 4, TA = 5, TB = 6, TC = 7, TD = 8, LB = 10, LD = 12, BROM = 13, RA = 15,
       RB = 16, TE = 17, TF = 18, TG = 19, TH = 20, EA = 21, EB = 22 };

static int failures;
static int checks;

static inline void expect_ll(const char *what, long long got, long long want)
{
  checks++;
  if (got != want) {
    failures++;
    printf("MISMATCH %s: got %lld, expected %lld\n", what, got, want);
  }
}

/* Element builder for program RAM words */
struct elem_spec {
  int kind, order, walk, complement, bg_set, bg_mode, bg_index, intra;
  int loop_begin, loop_end, loop_mode, loop_count, hammer, mask_pattern, delay_shift;
  unsigned delay_count;
  int op_count;
  unsigned ops[8];
  int signature;
  int pair;
  int pair_src;
  int invert;
};

#define W(src) (1u | ((unsigned)(src) << 1))
#define R(src) ((unsigned)(src) << 1)
#define HAMMER 8u
#define MASKED 16u

static inline void load_elem(int index, const struct elem_spec *spec)
{
  uint32_t words[4] = {0, 0, 0, 0};
  int k;

  words[0] = (uint32_t)spec->kind | (uint32_t)spec->order << 2 | (uint32_t)spec->walk << 4 |
             (uint32_t)spec->complement << 5 | (uint32_t)spec->op_count << 6 | (uint32_t)spec->bg_set << 10 |
             (uint32_t)spec->bg_mode << 14 | (uint32_t)spec->bg_index << 16 | (uint32_t)spec->intra << 26 |
             (uint32_t)spec->loop_begin << 28 | (uint32_t)spec->loop_end << 29 | (uint32_t)spec->loop_mode << 30;
  words[1] = (uint32_t)spec->loop_count | (uint32_t)spec->hammer << 8 | (uint32_t)spec->mask_pattern << 16 |
             (uint32_t)spec->delay_shift << 20 | (uint32_t)spec->invert << 24 | (uint32_t)spec->signature << 25 |
             (uint32_t)spec->pair << 26 | (uint32_t)spec->pair_src << 29;
  for (k = 0; k < 8; k++) {
    int bit = 64 + 5 * k;
    uint64_t op = spec->ops[k] & 31u;

    words[bit >> 5] |= (uint32_t)(op << (bit & 31));
    if ((bit & 31) > 27)
      words[(bit >> 5) + 1] |= (uint32_t)(op >> (32 - (bit & 31)));
  }
  words[3] |= spec->delay_count << 8;
  for (k = 0; k < 4; k++)
    cmb_model_set_program_word(index, k, (int)words[k]);
}

static inline void load_end(int index)
{
  struct elem_spec end;

  memset(&end, 0, sizeof(end));
  end.kind = CMB_KIND_END;
  load_elem(index, &end);
}

static inline void get_op(int mem, int index, int *write, int *addr, cmb_word *data, uint32_t *mask)
{
  svBitVecVal d[8], m[1];

  cmb_model_get_op(mem, index, write, addr, d, m);
  cmb_word_from_sv(data, d);
  *mask = m[0];
}

static inline void log_fields(int mem, int number, int *op, uint32_t words[3])
{
  svBitVecVal record[3];

  *op = cmb_model_get_log(mem, number, record);
  words[0] = record[0];
  words[1] = record[1];
  words[2] = record[2];
}

static inline int check_summary(void)
{
  printf("%d checks, %d mismatches\n", checks, failures);
  puts(failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}

#endif
