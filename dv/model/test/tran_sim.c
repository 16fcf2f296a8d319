/* Fault simulation of the transparent programs against their originals */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "../cmb_model_int.h"

enum { TF = 18, TG = 19, TH = 20 };

#define SEEDS 3
#define BATCH (CMB_MAX_MEMS - 1)

static int model_errors;

static void model_error(const char *what)
{
  model_errors++;
  printf("MODEL ERROR %s\n", what);
}

/* Each transparent program with the original it is derived from */
static const struct {
  int select;
  const char *name;
  int original;
  const char *original_name;
} pairs[] = {
  {CMB_PROG_TRAN_MARCH_CM, "select 12", CMB_PROG_MARCH_CM, "March C-"},
  {CMB_PROG_TRAN_MARCH_LR, "select 13", CMB_PROG_MARCH_LR, "March LR"},
};

static const int sim_types[] = {TF, TG, TH};

struct fault_list {
  int count;
  int size;
  struct cmb_fault *item;
};

static void add(struct fault_list *list, int kind, int addr, int bit, int aggr_addr, int aggr_bit, int value,
                int param)
{
  struct cmb_fault *fault;

  if (list->count == list->size) {
    list->size = list->size ? 2 * list->size : 1024;
    list->item = (struct cmb_fault *)realloc(list->item, (size_t)list->size * sizeof(*list->item));
  }
  fault = &list->item[list->count++];
  fault->kind = kind;
  fault->addr = addr;
  fault->bit = bit;
  fault->aggr_addr = aggr_addr;
  fault->aggr_bit = aggr_bit;
  fault->value = value;
  fault->param = param;
}

/* The three coupling kinds with every aggressor condition and victim effect */
static void add_couplings(struct fault_list *list, int victim, int bit, int aggressor, int aggr_bit)
{
  int param, value;

  for (param = 0; param < 2; param++)
    for (value = 0; value < 2; value++)
      add(list, CMB_FAULT_STATE_CPL, victim, bit, aggressor, aggr_bit, value, param);
  for (param = 0; param < 2; param++)
    for (value = 0; value < 3; value++)
      add(list, CMB_FAULT_IDEM_CPL, victim, bit, aggressor, aggr_bit, value, param);
  for (param = 0; param < 6; param++)
    for (value = 0; value < 3; value++)
      add(list, CMB_FAULT_DISTURB_CPL, victim, bit, aggressor, aggr_bit, value, param);
}

/*
 * Every cell fault and decoder fault of the type, the couplings within the
 * first and the last word for every bit pair, and the couplings from every
 * word to the words one to three addresses and half the depth away, in both
 * directions, at one bit pair that moves with the two addresses.
 */
static void enumerate(const struct cmb_type *type, struct fault_list *list)
{
  int n = type->depth, b = type->width;
  int words[2] = {0, n - 1};
  int distance[4] = {1, 2, 3, n / 2};
  int a, v, i, j, w, d, value, param;

  for (a = 0; a < n; a++)
    for (i = 0; i < b; i++)
      for (value = 0; value < 2; value++) {
        add(list, CMB_FAULT_STUCK_AT, a, i, 0, 0, value, 0);
        add(list, CMB_FAULT_TRANSITION, a, i, 0, 0, value, 0);
      }
  for (a = 0; a < n; a++)
    for (i = 0; i < b; i++)
      for (value = 0; value < 3; value++)
        for (param = 0; param < 2; param++)
          add(list, CMB_FAULT_READ_DISTURB, a, i, 0, 0, value, param);
  for (a = 0; a < n; a++) {
    add(list, CMB_FAULT_ADDR_NONE, a, 0, 0, 0, 0, 0);
    add(list, CMB_FAULT_ADDR_NONE, a, 0, 0, 0, 1, 0);
    for (v = 0; v < n; v++) {
      if (v == a)
        continue;
      add(list, CMB_FAULT_ADDR_MULTI, a, 0, v, 0, 0, 0);
      add(list, CMB_FAULT_ADDR_MULTI, a, 0, v, 0, 1, 0);
      add(list, CMB_FAULT_ADDR_ALIAS, a, 0, v, 0, 0, 0);
    }
  }
  for (w = 0; w < 2; w++)
    for (i = 0; i < b; i++)
      for (j = 0; j < b; j++)
        if (i != j)
          add_couplings(list, words[w], i, words[w], j);
  for (a = 0; a < n; a++)
    for (d = 0; d < 8; d++) {
      v = a + (d & 1 ? -distance[d >> 1] : distance[d >> 1]);
      if (v >= 0 && v < n)
        add_couplings(list, v, (a * 5 + v * 3 + 1) % b, a, (a * 3 + v * 7) % b);
    }
}

static const char *kind_name(int kind)
{
  static const char *const names[] = {"stuck-at", "transition", "no cell", "two cells", "wrong cell",
                                      "state", "idempotent", "disturb", "read disturb"};

  return kind >= 0 && kind <= CMB_FAULT_READ_DISTURB ? names[kind] : "other";
}

static void describe(const struct cmb_fault *fault, char *text, size_t size)
{
  switch (fault->kind) {
  case CMB_FAULT_ADDR_NONE:
    snprintf(text, size, "%s addr %d value %d", kind_name(fault->kind), fault->addr, fault->value);
    break;
  case CMB_FAULT_ADDR_MULTI:
  case CMB_FAULT_ADDR_ALIAS:
    snprintf(text, size, "%s addr %d aggr %d value %d", kind_name(fault->kind), fault->addr, fault->aggr_addr,
             fault->value);
    break;
  case CMB_FAULT_STATE_CPL:
  case CMB_FAULT_IDEM_CPL:
  case CMB_FAULT_DISTURB_CPL:
    snprintf(text, size, "%s victim %d.%d aggr %d.%d value %d param %d", kind_name(fault->kind), fault->addr,
             fault->bit, fault->aggr_addr, fault->aggr_bit, fault->value, fault->param);
    break;
  default:
    snprintf(text, size, "%s %d.%d value %d param %d", kind_name(fault->kind), fault->addr, fault->bit, fault->value,
             fault->param);
  }
}

/* Outcome of one fault under one run */
enum { MISSED = 0, BY_COMPARE = 1, BY_SIGNATURE = 2 };

struct outcome {
  uint8_t original[2];
  uint8_t transparent[2][SEEDS];
  uint8_t aliased[2][SEEDS];
  uint8_t changed[2][SEEDS];
};

static void start_content(const struct cmb_type *type, int seed, cmb_word *content)
{
  uint64_t state = 0x5eed0000u + (uint64_t)seed * 7919u + (uint64_t)type->width;
  cmb_word ones;
  int a, i;

  cmb_word_ones(&ones, type->width);
  for (a = 0; a < type->depth; a++)
    for (i = 0; i < CMB_DATA_WORDS; i++)
      content[a].w[i] = (uint32_t)cmb_random_next(&state) & ones.w[i];
}

/*
 * One batch of faults, one per memory, with a fault-free memory after them.
 * The original runs from the all-zero start, so its first write gives the
 * background; the transparent run starts from the seed's content.
 */
static void run_batch(int type_number, int select, int transparent, const cmb_word *content,
                      const struct cmb_fault *faults, int count, struct outcome *outcomes, int program, int seed)
{
  const struct cmb_type *type = &cmb_types[type_number];
  svBitVecVal data[CMB_DATA_WORDS];
  int m, a;

  cmb_model_reset();
  for (m = 0; m <= count; m++) {
    cmb_model_add_memory(m, type_number);
    if (m < count) {
      const struct cmb_fault *f = &faults[m];

      if (cmb_model_add_fault(m, f->kind, f->addr, f->bit, f->aggr_addr, f->aggr_bit, f->value, f->param) < 0)
        model_error("a listed fault is refused");
    }
    if (transparent)
      for (a = 0; a < type->depth; a++) {
        cmb_word_to_sv(&content[a], data);
        cmb_model_set_word(m, a, data);
      }
  }
  cmb_model_set_transparent(transparent);
  cmb_model_select_program(select);
  if (cmb_model_start_error() != 0)
    model_error("START refused");
  cmb_model_predict();

  /* The fault-free memory passes and keeps its content */
  if (cmb_model_fail(count))
    model_error("a fault-free memory fails");
  if (transparent)
    for (a = 0; a < type->depth; a++) {
      cmb_word word;

      cmb_model_get_word(count, a, data);
      cmb_word_from_sv(&word, data);
      if (memcmp(&word, &content[a], sizeof(word)) != 0) {
        model_error("a fault-free memory ends away from its start content");
        break;
      }
    }

  for (m = 0; m < count; m++) {
    struct outcome *outcome = &outcomes[m];
    int how = !cmb_model_fail(m) ? MISSED : cmb_model_fail_read_count(m) > 0 ? BY_COMPARE : BY_SIGNATURE;

    if (!transparent) {
      outcome->original[program] = (uint8_t)how;
      continue;
    }
    outcome->transparent[program][seed] = (uint8_t)how;
    outcome->aliased[program][seed] = cmb_model_signature_aliases(m) > 0;
    for (a = 0; a < type->depth; a++) {
      cmb_word word;

      cmb_model_get_word(m, a, data);
      cmb_word_from_sv(&word, data);
      if (memcmp(&word, &content[a], sizeof(word)) != 0) {
        outcome->changed[program][seed] = 1;
        break;
      }
    }
  }
}

static void simulate(int type_number)
{
  const struct cmb_type *type = &cmb_types[type_number];
  struct fault_list list = {0, 0, NULL};
  struct outcome *outcomes;
  cmb_word *content = (cmb_word *)malloc((size_t)type->depth * sizeof(cmb_word));
  int program, seed, first, f;
  char text[128];

  enumerate(type, &list);
  outcomes = (struct outcome *)calloc((size_t)list.count, sizeof(*outcomes));
  for (program = 0; program < 2; program++) {
    for (first = 0; first < list.count; first += BATCH) {
      int count = list.count - first < BATCH ? list.count - first : BATCH;

      run_batch(type_number, pairs[program].original, 0, content, &list.item[first], count, &outcomes[first], program,
                0);
    }
    for (seed = 0; seed < SEEDS; seed++) {
      start_content(type, seed + 1, content);
      for (first = 0; first < list.count; first += BATCH) {
        int count = list.count - first < BATCH ? list.count - first : BATCH;

        run_batch(type_number, pairs[program].select, 1, content, &list.item[first], count, &outcomes[first],
                  program, seed);
      }
    }
  }

  for (program = 0; program < 2; program++) {
    long long targeted = 0, lost = 0, lost_faults = 0, by_compare = 0, by_signature = 0, aliased = 0, extra = 0;
    long long silent_change = 0;

    for (f = 0; f < list.count; f++) {
      const struct outcome *outcome = &outcomes[f];

      char seeds[32] = "";
      int aliasing = 0;

      for (seed = 0; seed < SEEDS; seed++) {
        int how = outcome->transparent[program][seed];

        if (!how && outcome->changed[program][seed])
          silent_change++;
        if (!outcome->original[program]) {
          extra += how != MISSED;
          continue;
        }
        targeted++;
        by_compare += how == BY_COMPARE;
        by_signature += how == BY_SIGNATURE;
        if (how)
          continue;
        lost++;
        aliased += outcome->aliased[program][seed];
        aliasing |= outcome->aliased[program][seed];
        snprintf(seeds + strlen(seeds), sizeof(seeds) - strlen(seeds), " %d", seed + 1);
      }
      if (!seeds[0])
        continue;
      lost_faults++;
      describe(&list.item[f], text, sizeof(text));
      printf("LOST %s %s seeds%s: %s%s\n", type->name, pairs[program].name, seeds, text,
             aliasing ? " (signature aliasing)" : "");
    }
    printf("%-3s %s vs %s: %d faults, %lld detected by %s; over %d seeds %lld cases, %lld detected by compare, "
           "%lld by signature only, %lld lost (%lld faults, %lld cases to aliasing); %lld cases caught by %s alone, "
           "%lld undetected cases with changed content\n",
           type->name, pairs[program].name, pairs[program].original_name, list.count, targeted / SEEDS,
           pairs[program].original_name, SEEDS, targeted, by_compare, by_signature, lost, lost_faults, aliased, extra,
           pairs[program].name, silent_change);
  }
  free(outcomes);
  free(list.item);
  free(content);
}

/* Every type, or the types named on the command line */
int main(int argc, char **argv)
{
  clock_t start = clock();
  unsigned t;
  int i;

  for (i = 1; i < argc; i++) {
    int known = 0;

    for (t = 0; t < sizeof(sim_types) / sizeof(sim_types[0]); t++)
      known |= strcmp(argv[i], cmb_types[sim_types[t]].name) == 0;
    if (!known) {
      printf("no simulated type %s\n", argv[i]);
      puts("TEST FAILED");
      return 1;
    }
  }
  for (t = 0; t < sizeof(sim_types) / sizeof(sim_types[0]); t++) {
    int wanted = argc < 2;

    for (i = 1; i < argc; i++)
      wanted |= strcmp(argv[i], cmb_types[sim_types[t]].name) == 0;
    if (wanted)
      simulate(sim_types[t]);
  }
  cmb_model_reset();
  printf("Transparent fault simulation: %.1f s of CPU\n", (double)(clock() - start) / CLOCKS_PER_SEC);
  puts(model_errors ? "TEST FAILED" : "TEST PASSED");
  return model_errors ? 1 : 0;
}
