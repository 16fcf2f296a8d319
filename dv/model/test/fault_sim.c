/* Intra-word fault simulation of the ROM programs for B = 4, 8 and 16 */
#include <stdio.h>
#include <string.h>
#include <time.h>

#include "../cmb_model_int.h"

enum { TA = 5, TB = 6, TC = 7, TD = 8, W16 = CMB_TYPE_W16 };

static int failures;

#define BIT(c) (1u << (c))

/*
 * Each ROM program with the classes it must catch in full: those of its
 * bit-oriented part on every type, and those of its intra-word part on the
 * organizations that run it (intra 1 skips sub-array types, 2 runs on
 * adjacent types only). Classes outside the mask are simulated too and
 * printed for information.
 */
struct program {
  int select;
  const char *name;
  unsigned base;
  unsigned word;
  int intra;
};

#define BASIC (BIT(CMB_WC_SAF) | BIT(CMB_WC_TF) | BIT(CMB_WC_CFIN))
#define UNRESTRICTED_DST                                                                                      \
  (BIT(CMB_WC_UCFDST) | BIT(CMB_WC_UCFID) | BIT(CMB_WC_UCFST) | BIT(CMB_WC_RCFDST) | BIT(CMB_WC_RCFID) | \
   BIT(CMB_WC_RCFST))

static const struct program programs[] = {
  {CMB_PROG_MATS_PLUS, "MATS+", BIT(CMB_WC_SAF), 0, 0},
  {CMB_PROG_MARCH_CM, "March C-", BASIC, 0, 0},
  {CMB_PROG_MARCH_LR, "March LR", BASIC, 0, 0},
  {CMB_PROG_LR_UCFDST, "March LR uCFdst", BASIC, UNRESTRICTED_DST, 1},
  {CMB_PROG_CM_UCFST, "March C- uCFst", BASIC, BIT(CMB_WC_UCFST) | BIT(CMB_WC_RCFST), 1},
  {CMB_PROG_CM_RCFST, "March C- rCFst", BASIC, BIT(CMB_WC_RCFST), 2},
  {CMB_PROG_CM_CRCFST, "March C- crCFst", BASIC, BIT(CMB_WC_CRCFST) | BIT(CMB_WC_RCFST), 2},
  {CMB_PROG_CM_CCFST, "March C- cCFst", BASIC, BIT(CMB_WC_CCFST), 1},
  {CMB_PROG_LR_CRCFDST, "March LR crCFdst", BASIC, BIT(CMB_WC_CRCFDST) | BIT(CMB_WC_CRCFST), 2},
};

/* Types of each organization: B = 4, 8 and 16 adjacent, 16 interleaved, 12 sub-array */
static const int sim_types[] = {TD, TB, W16, TA, TC};

static unsigned required_classes(const struct program *program, const struct cmb_type *type)
{
  int runs = program->intra == 1 ? type->org != CMB_ORG_SUBARRAY : type->org == CMB_ORG_ADJACENT;

  return program->base | (runs ? program->word : 0);
}

static const char *kind_name(int kind)
{
  static const char *const names[CMB_FAULT_KINDS] = {
    "stuck-at", "transition", "no cell", "two cells", "wrong cell", "state", "idempotent",
    "disturb", "read disturb", "retention", "cr state", "cr disturb", "c state",
  };
  return kind >= 0 && kind < CMB_FAULT_KINDS ? names[kind] : "?";
}

static void print_fault(const char *program, const struct cmb_type *type, int fault_class,
                        const struct cmb_fault *fault)
{
  printf("MISS %s %s B=%d %s: %s addr %d bit %d aggressor bit %d value %d param %d\n", program, type->name, type->width,
         cmb_word_class_name(fault_class), kind_name(fault->kind), fault->addr, fault->bit, fault->aggr_bit,
         fault->value, fault->param);
}

static void check(const char *what, int got, int want)
{
  if (got != want) {
    failures++;
    printf("MISMATCH %s: got %d, expected %d\n", what, got, want);
  }
}

/* Detection of one fault by a short op list on td */
static int caught(const struct cmb_word_ops *ops, int kind, int bit, int aggr_bit, int value, int param)
{
  struct cmb_fault fault;

  memset(&fault, 0, sizeof(fault));
  fault.kind = kind;
  fault.bit = bit;
  fault.aggr_bit = aggr_bit;
  fault.value = value;
  fault.param = param;
  if (!cmb_fault_check(&cmb_types[TD], &fault))
    return -1;
  return cmb_word_first_fail(TD, ops, &fault);
}

static void set_ops(struct cmb_word_ops *ops, struct cmb_op *list, const char *text)
{
  int n = 0;

  /* "w5 r5 r5" on address 0 of td: w or r, then the word in hex */
  while (*text) {
    unsigned value;
    char direction;
    int used;

    if (sscanf(text, " %c%x%n", &direction, &value, &used) != 2)
      break;
    memset(&list[n], 0, sizeof(list[n]));
    list[n].write = direction == 'w';
    list[n].data.w[0] = value;
    list[n].mask = list[n].write ? 0xf : 0;
    n++;
    text += used;
  }
  ops->count = n;
  ops->op = list;
}

/* New fault kinds on hand-worked sequences */
static void test_kinds(void)
{
  struct cmb_op list[16];
  struct cmb_word_ops ops;

  /* inversion: aggressor bit 0 rising flips bit 2 after the write */
  set_ops(&ops, list, "w0 r0 w1 r1");
  check("CFin up on bit 0 flips bit 2", caught(&ops, CMB_FAULT_IDEM_CPL, 2, 0, 2, 1), 3);
  check("CFin down is not sensitized", caught(&ops, CMB_FAULT_IDEM_CPL, 2, 0, 2, 0), -1);

  /* disturb with the aggressor's value: read of 1 on bit 1 forces bit 3 to 1 */
  set_ops(&ops, list, "w2 r2 r2");
  check("<r1;up> caught by the second read", caught(&ops, CMB_FAULT_DISTURB_CPL, 3, 1, 1, 3), 2);
  check("<r0;up> not sensitized by a 1", caught(&ops, CMB_FAULT_DISTURB_CPL, 3, 1, 1, 2), -1);
  check("<w1;up> caught by the first read", caught(&ops, CMB_FAULT_DISTURB_CPL, 3, 1, 1, 5), 1);
  check("<w0;up> not sensitized by a 1", caught(&ops, CMB_FAULT_DISTURB_CPL, 3, 1, 1, 4), -1);
  check("plain read disturb still fires", caught(&ops, CMB_FAULT_DISTURB_CPL, 3, 1, 1, 0), 2);
  check("disturb param 6 refused", caught(&ops, CMB_FAULT_DISTURB_CPL, 3, 1, 1, 6), -1);

  /* concurrent restricted: victim 1 between bits 0 and 2 */
  set_ops(&ops, list, "w4 r4 w5 r5");
  check("crCFst <0,1;1> caught at once", caught(&ops, CMB_FAULT_CR_STATE, 1, 0, 1, 2), 1);
  check("crCFst <1,1;1> caught", caught(&ops, CMB_FAULT_CR_STATE, 1, 0, 1, 3), 3);
  check("crCFst <1,0;1> never sensitized", caught(&ops, CMB_FAULT_CR_STATE, 1, 0, 1, 1), -1);
  check("crCFst on bit 0 refused", caught(&ops, CMB_FAULT_CR_STATE, 0, 0, 1, 1), -1);
  check("crCFdst write 1,1 forcing 1", caught(&ops, CMB_FAULT_CR_DISTURB, 1, 0, 1, 7), 3);
  check("crCFdst read 0,1 forcing 1 seen by no later read", caught(&ops, CMB_FAULT_CR_DISTURB, 1, 0, 1, 2), -1);
  set_ops(&ops, list, "w4 r4 r4");
  check("crCFdst read 0,1 forcing 1", caught(&ops, CMB_FAULT_CR_DISTURB, 1, 0, 1, 2), 2);

  /* concurrent: every other bit at 1 forces bit 0 to 0 */
  set_ops(&ops, list, "wE rE wF rF");
  check("cCFst <1;0> on a victim at 0 is silent", caught(&ops, CMB_FAULT_C_STATE, 0, 0, 0, 1), 3);
  check("cCFst <0;1> never sensitized", caught(&ops, CMB_FAULT_C_STATE, 0, 0, 1, 0), -1);
}

/* Fault-list sizes against the document's counts */
static void test_counts(void)
{
  static const int types[3] = {TD, TB, TA};
  int t;

  for (t = 0; t < 3; t++) {
    const struct cmb_type *type = &cmb_types[types[t]];
    int b = type->width;
    int c, n;

    check("uCFdst count 8B(B-1)", cmb_word_fault_count(type, CMB_WC_UCFDST), 8 * b * (b - 1));
    check("uCFid count", cmb_word_fault_count(type, CMB_WC_UCFID), 4 * b * (b - 1));
    check("rCFdst count", cmb_word_fault_count(type, CMB_WC_RCFDST), 16 * (b - 1));
    check("crCFdst count, 16 per triple", cmb_word_fault_count(type, CMB_WC_CRCFDST), 16 * (b - 2));

    /* every listed fault is legal and no two are alike */
    for (c = 0; c < CMB_WC_CLASSES; c++) {
      int total = cmb_word_fault_count(type, c);
      int bad = 0, same = 0;
      struct cmb_fault fault, previous;

      memset(&previous, 0, sizeof(previous));
      for (n = 0; n < total; n++) {
        bad += cmb_word_fault(type, c, n, 1, &fault) != 0 || !cmb_fault_check(type, &fault);
        same += n > 0 && !memcmp(&fault, &previous, sizeof(fault));
        if ((c == CMB_WC_RCFST || c == CMB_WC_RCFID || c == CMB_WC_RCFDST) &&
            fault.bit - fault.aggr_bit != 1 && fault.aggr_bit - fault.bit != 1)
          bad++;
        previous = fault;
      }
      check("illegal or non-restricted faults in a list", bad, 0);
      check("repeated faults in a list", same, 0);
    }
  }
}

/* DPI view of the lists */
static void test_dpi(void)
{
  int kind, bit, aggr_addr, aggr_bit, value, param;

  check("class count on td over DPI", cmb_model_word_fault_count(TD, CMB_WC_CRCFDST), 32);
  check("unknown class", cmb_model_word_fault_count(TD, CMB_WC_CLASSES), -1);
  check("w16 is not a chip type", cmb_model_word_fault_count(W16, CMB_WC_SAF), -1);
  check("a ROM type has no intra-word faults", cmb_model_word_fault_count(15, CMB_WC_SAF), -1);
  check("fault 3 of uCFdst on td",
        cmb_model_word_fault(TD, CMB_WC_UCFDST, 3, 9, &kind, &bit, &aggr_addr, &aggr_bit, &value, &param), 0);
  check("kind", kind, CMB_FAULT_DISTURB_CPL);
  check("victim", bit, 1);
  check("aggressor in the same word", aggr_addr, 9);
  check("aggressor bit", aggr_bit, 0);
  check("value", value, 1);
  check("param: read of 1", param, 3);
  check("number beyond the list",
        cmb_model_word_fault(TD, CMB_WC_UCFDST, 96, 9, &kind, &bit, &aggr_addr, &aggr_bit, &value, &param), -1);
  check("kind of a refused fault", kind, -1);
  check("address beyond the depth",
        cmb_model_word_fault(TD, CMB_WC_SAF, 0, 16, &kind, &bit, &aggr_addr, &aggr_bit, &value, &param), -1);
}

/* The one-word run against the whole-memory prediction, on every fault of td and tb */
static void test_shortcut(void)
{
  static const int types[2] = {TD, TB};
  static const int selects[3] = {CMB_PROG_MARCH_CM, CMB_PROG_LR_UCFDST, CMB_PROG_LR_CRCFDST};
  int s, t, c, n, differ = 0, runs = 0;

  for (s = 0; s < 3; s++)
    for (t = 0; t < 2; t++) {
      const struct cmb_type *type = &cmb_types[types[t]];
      int address = type->depth / 2 + 1;
      struct cmb_word_ops ops;

      cmb_model_reset();
      cmb_model_select_program(selects[s]);
      cmb_word_ops_at(types[t], address, &ops);
      for (c = 0; c < CMB_WC_CLASSES; c++)
        for (n = 0; n < cmb_word_fault_count(type, c); n++) {
          struct cmb_fault fault;
          int one_word;

          cmb_word_fault(type, c, n, address, &fault);
          one_word = cmb_word_first_fail(types[t], &ops, &fault) >= 0;
          cmb_model_add_memory(0, types[t]);
          cmb_model_add_fault(0, fault.kind, fault.addr, fault.bit, fault.aggr_addr, fault.aggr_bit, fault.value,
                              fault.param);
          cmb_model_predict();
          differ += one_word != cmb_model_fail(0);
          runs++;
        }
      cmb_word_ops_free(&ops);
    }
  check("one-word runs that disagree with the whole-memory prediction", differ, 0);
  printf("one-word runs checked against the whole-memory prediction: %d\n", runs);
}

/* Coverage of each ROM program on td, tb and ta at their first and last words */
static void test_programs(void)
{
  static const char *const org_names[3] = {"adjacent", "interleaved", "sub-array"};
  int p, t, c;

  for (p = 0; p < (int)(sizeof(programs) / sizeof(programs[0])); p++) {
    const struct program *program = &programs[p];

    for (t = 0; t < (int)(sizeof(sim_types) / sizeof(sim_types[0])); t++) {
      const int *types = sim_types;
      const struct cmb_type *type = &cmb_types[types[t]];
      unsigned required_mask = required_classes(program, type);
      struct cmb_word_ops ops[2];
      int addresses[2] = {0, type->depth - 1};
      char line[512];
      int length = 0;

      cmb_model_reset();
      cmb_model_select_program(program->select);
      if (cmb_prog_check()) {
        failures++;
        printf("MISMATCH %s: refused by the program check\n", program->name);
        continue;
      }
      cmb_word_ops_at(types[t], addresses[0], &ops[0]);
      cmb_word_ops_at(types[t], addresses[1], &ops[1]);

      length += snprintf(line + length, sizeof(line) - (size_t)length, "%-16s %-4s B=%-2d %-11s %2lld op/word:",
                         program->name, type->name, type->width, org_names[type->org],
                         cmb_stream_of(types[t])->total_ops / type->depth);
      for (c = 0; c < CMB_WC_CLASSES; c++) {
        int required = (required_mask & BIT(c)) != 0;
        int total = cmb_word_fault_count(type, c);
        int detected = 0, n, a;

        for (n = 0; n < total; n++) {
          int hit = 1;

          for (a = 0; a < 2; a++) {
            struct cmb_fault fault;

            cmb_word_fault(type, c, n, addresses[a], &fault);
            if (cmb_word_first_fail(types[t], &ops[a], &fault) < 0) {
              hit = 0;
              if (required)
                print_fault(program->name, type, c, &fault);
            }
          }
          detected += hit;
        }
        if (required && detected != total)
          failures++;
        length += snprintf(line + length, sizeof(line) - (size_t)length, " %s%s %d/%d", required ? "*" : "",
                           cmb_word_class_name(c), detected, total);
      }
      puts(line);
      cmb_word_ops_free(&ops[0]);
      cmb_word_ops_free(&ops[1]);
    }
  }
}

int main(void)
{
  clock_t start = clock();

  test_kinds();
  test_counts();
  test_dpi();
  test_shortcut();
  test_programs();
  cmb_model_reset();

  printf("fault simulation: %.1f s of CPU, classes marked * must be caught in full\n",
         (double)(clock() - start) / CLOCKS_PER_SEC);
  puts(failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
