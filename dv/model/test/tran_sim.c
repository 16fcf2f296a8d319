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

/* Each transparent program against its original on one fault list. On the
   full list every program must match its original on every fault but the
   couplings within a word, and on the uCFst list select 14 must match select
   5 wherever select 5 runs its loop. */
enum { ALL_FAULTS = 0, UCFST_FAULTS = 1 };
enum { SOLID_RULE = 0, WORD_RULE = 1, NO_RULE = 2 };

static const struct study {
  int select;
  const char *name;
  int original;
  const char *original_name;
  int list;
  int rule;
} studies[] = {
  {CMB_PROG_TRAN_MARCH_CM, "select 12", CMB_PROG_MARCH_CM, "March C-", ALL_FAULTS, SOLID_RULE},
  {CMB_PROG_TRAN_MARCH_LR, "select 13", CMB_PROG_MARCH_LR, "March LR", ALL_FAULTS, SOLID_RULE},
  {CMB_PROG_TRAN_CM_UCFST, "select 14", CMB_PROG_CM_UCFST, "select 5", ALL_FAULTS, SOLID_RULE},
  {CMB_PROG_TRAN_CM_UCFST, "select 14", CMB_PROG_CM_UCFST, "select 5", UCFST_FAULTS, WORD_RULE},
};

#define STUDIES ((int)(sizeof(studies) / sizeof(studies[0])))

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

/* Every uCFst fault of the class list in every word */
static void enumerate_ucfst(const struct cmb_type *type, struct fault_list *list)
{
  int a, n;

  for (a = 0; a < type->depth; a++)
    for (n = 0; n < cmb_word_fault_count(type, CMB_WC_UCFST); n++) {
      struct cmb_fault fault;

      if (cmb_word_fault(type, CMB_WC_UCFST, n, a, &fault) < 0)
        model_error("a uCFst number has no fault");
      add(list, fault.kind, fault.addr, fault.bit, fault.aggr_addr, fault.aggr_bit, fault.value, fault.param);
    }
}

static int intra_word(const struct cmb_fault *fault)
{
  return (fault->kind == CMB_FAULT_STATE_CPL || fault->kind == CMB_FAULT_IDEM_CPL ||
          fault->kind == CMB_FAULT_DISTURB_CPL) &&
         fault->addr == fault->aggr_addr;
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
  uint8_t original;
  uint8_t transparent[SEEDS];
  uint8_t aliased[SEEDS];
  uint8_t changed[SEEDS];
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
                      const struct cmb_fault *faults, int count, struct outcome *outcomes, int seed)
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
      outcome->original = (uint8_t)how;
      continue;
    }
    outcome->transparent[seed] = (uint8_t)how;
    outcome->aliased[seed] = cmb_model_signature_aliases(m) > 0;
    for (a = 0; a < type->depth; a++) {
      cmb_word word;

      cmb_model_get_word(m, a, data);
      cmb_word_from_sv(&word, data);
      if (memcmp(&word, &content[a], sizeof(word)) != 0) {
        outcome->changed[seed] = 1;
        break;
      }
    }
  }
}

/* One study on one type. Returns the cases that break the study's rule. */
static long long run_study(int type_number, const struct study *study, const struct fault_list *list)
{
  const struct cmb_type *type = &cmb_types[type_number];
  struct outcome *outcomes = (struct outcome *)calloc((size_t)list->count, sizeof(*outcomes));
  cmb_word *content = (cmb_word *)malloc((size_t)type->depth * sizeof(cmb_word));
  long long targeted = 0, lost = 0, lost_faults = 0, by_compare = 0, by_signature = 0, aliased = 0, extra = 0;
  long long silent_change = 0, intra_lost = 0, intra_targeted = 0, broken = 0;
  int rule = study->rule, seed, first, f;
  char text[128];

  /* The sub-array types sit the loop out in both programs */
  if (rule == WORD_RULE && type->org == CMB_ORG_SUBARRAY)
    rule = NO_RULE;

  for (first = 0; first < list->count; first += BATCH) {
    int count = list->count - first < BATCH ? list->count - first : BATCH;

    run_batch(type_number, study->original, 0, content, &list->item[first], count, &outcomes[first], 0);
  }
  for (seed = 0; seed < SEEDS; seed++) {
    start_content(type, seed + 1, content);
    for (first = 0; first < list->count; first += BATCH) {
      int count = list->count - first < BATCH ? list->count - first : BATCH;

      run_batch(type_number, study->select, 1, content, &list->item[first], count, &outcomes[first], seed);
    }
  }

  for (f = 0; f < list->count; f++) {
    const struct outcome *outcome = &outcomes[f];
    int intra = intra_word(&list->item[f]);
    int must = rule == WORD_RULE || (rule == SOLID_RULE && !intra);
    char seeds[32] = "";
    int aliasing = 0;

    for (seed = 0; seed < SEEDS; seed++) {
      int how = outcome->transparent[seed];

      if (!how && outcome->changed[seed])
        silent_change++;
      if (!outcome->original) {
        extra += how != MISSED;
        continue;
      }
      targeted++;
      intra_targeted += intra;
      by_compare += how == BY_COMPARE;
      by_signature += how == BY_SIGNATURE;
      if (how)
        continue;
      lost++;
      intra_lost += intra;
      broken += must;
      aliased += outcome->aliased[seed];
      aliasing |= outcome->aliased[seed];
      snprintf(seeds + strlen(seeds), sizeof(seeds) - strlen(seeds), " %d", seed + 1);
    }
    if (!seeds[0])
      continue;
    lost_faults++;
    describe(&list->item[f], text, sizeof(text));
    printf("LOST %s %s seeds%s: %s%s%s\n", type->name, study->name, seeds, text,
           aliasing ? " (signature aliasing)" : "", must ? " (breaks the rule)" : "");
  }
  printf("%-3s %s vs %s, %s: %d faults, %lld detected by %s; over %d seeds %lld cases, %lld detected by "
         "compare, %lld by signature only, %lld lost (%lld faults, %lld cases intra-word, %lld of %lld "
         "intra-word cases, %lld cases to aliasing); %lld cases caught by %s alone, %lld undetected cases "
         "with changed content; rule %s, %lld cases break it\n",
         type->name, study->name, study->original_name, study->list == UCFST_FAULTS ? "uCFst list" : "full list",
         list->count, targeted / SEEDS, study->original_name, SEEDS, targeted, by_compare, by_signature, lost,
         lost_faults, intra_lost, intra_lost, intra_targeted, aliased, extra, study->name, silent_change,
         rule == SOLID_RULE ? "solid" : rule == WORD_RULE ? "uCFst" : "none", broken);
  free(outcomes);
  free(content);
  return broken;
}

static void simulate(int type_number)
{
  const struct cmb_type *type = &cmb_types[type_number];
  struct fault_list lists[2] = {{0, 0, NULL}, {0, 0, NULL}};
  int s;

  enumerate(type, &lists[ALL_FAULTS]);
  enumerate_ucfst(type, &lists[UCFST_FAULTS]);
  for (s = 0; s < STUDIES; s++)
    if (run_study(type_number, &studies[s], &lists[studies[s].list]) > 0)
      model_error("a transparent program loses a case that its rule requires");
  free(lists[0].item);
  free(lists[1].item);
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
