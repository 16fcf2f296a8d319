/* Inter-port fault simulation of the two-port program against March C- */
#include <stdio.h>
#include <string.h>
#include <time.h>

#include "../cmb_model_int.h"

enum { TC = 7, LD = 12, TE = 17 };

static const int sim_types[] = {TC, TE, LD};
static const char *const relation_names[CMB_PAIR_RELATIONS] = {"", "col next", "col prev", "row next", "row prev"};

static int failures;

static void fail(const char *message)
{
  failures++;
  printf("FAIL %s\n", message);
}

/* Relation that leads back from a cell to the word it is the neighbour of */
static int reverse_relation(int relation)
{
  static const int reverse[CMB_PAIR_RELATIONS] = {0, CMB_PAIR_COL_PREV, CMB_PAIR_COL_NEXT, CMB_PAIR_ROW_PREV,
                                                  CMB_PAIR_ROW_NEXT};

  return reverse[relation];
}

/* A read fault needs a written word with the victim at the relation, a write
   fault a neighbour to be read */
static int victim_exists(const struct cmb_type *type, int kind, int relation, int address)
{
  int other = kind == CMB_FAULT_PAIR_WRITE ? relation : reverse_relation(relation);

  return cmb_neighbour_address(type, other, address) >= 0;
}

/*
 * Every bit of one victim word under one kind, value and relation. The
 * faults of one word touch disjoint bits and fire on their own bit alone, so
 * they run together and the column-fail vector tells which were detected.
 * Returns the detected count; te also runs each fault alone to check that.
 */
static int run_word(int program, int type_number, int kind, int relation, int address, int value, int alone)
{
  const struct cmb_type *type = &cmb_types[type_number];
  svBitVecVal vector[CMB_DATA_WORDS];
  cmb_word fails;
  int bit, detected = 0;

  cmb_model_reset();
  cmb_model_add_memory(0, type_number);
  cmb_model_select_program(program);
  for (bit = 0; bit < type->width; bit++)
    if (cmb_model_add_fault(0, kind, address, bit, 0, 0, value, relation) < 0)
      fail("inter-port fault refused");
  cmb_model_predict();
  cmb_model_col_fail(0, vector);
  cmb_word_from_sv(&fails, vector);
  for (bit = 0; bit < type->width; bit++)
    detected += cmb_word_bit(&fails, bit);

  for (bit = 0; alone && bit < type->width; bit++) {
    cmb_model_reset();
    cmb_model_add_memory(0, type_number);
    cmb_model_select_program(program);
    cmb_model_add_fault(0, kind, address, bit, 0, 0, value, relation);
    cmb_model_predict();
    if (cmb_model_fail(0) != cmb_word_bit(&fails, bit)) {
      char message[128];

      snprintf(message, sizeof(message), "%s kind %d address %d bit %d: alone %d, with its word %d", type->name, kind,
               address, bit, cmb_model_fail(0), cmb_word_bit(&fails, bit));
      fail(message);
    }
  }
  return detected;
}

static void simulate(void)
{
  static const int kinds[3] = {CMB_FAULT_PAIR_READ, CMB_FAULT_PAIR_READ_FLIP, CMB_FAULT_PAIR_WRITE};
  size_t t;
  int relation, k;

  printf("%-4s %-9s %-16s %8s %12s %12s\n", "type", "relation", "kind", "faults", "select 11", "March C-");
  for (t = 0; t < sizeof(sim_types) / sizeof(sim_types[0]); t++) {
    const struct cmb_type *type = &cmb_types[sim_types[t]];

    for (relation = CMB_PAIR_COL_NEXT; relation <= CMB_PAIR_ROW_PREV; relation++)
      for (k = 0; k < 3; k++) {
        int values = kinds[k] == CMB_FAULT_PAIR_WRITE ? 2 : 4;
        long long count = 0, two_port = 0, march = 0;
        int address, value;

        for (address = 0; address < type->depth; address++) {
          if (!victim_exists(type, kinds[k], relation, address))
            continue;
          for (value = 0; value < values; value++) {
            count += type->width;
            two_port += run_word(CMB_PROG_TWO_PORT, sim_types[t], kinds[k], relation, address, value,
                                 sim_types[t] == TE);
            march += run_word(CMB_PROG_MARCH_CM, sim_types[t], kinds[k], relation, address, value, 0);
          }
        }
        printf("%-4s %-9s %-16s %8lld %12lld %12lld\n", type->name, relation_names[relation],
               kinds[k] == CMB_FAULT_PAIR_READ        ? "read"
               : kinds[k] == CMB_FAULT_PAIR_READ_FLIP ? "read and flip"
                                                      : "write",
               count, two_port, march);
        if (count == 0)
          fail("no fault of the relation");
        if (two_port != count)
          fail("select 11 misses inter-port faults");
        if (march != 0)
          fail("March C- detects an inter-port fault");
      }
  }
}

/* 34 issue ops per word on every SRAM type, and on two-port types one paired
   read per write where the neighbour exists, counted per written word */
static void op_counts(void)
{
  static int per_word[8192];
  int type_number;

  cmb_model_reset();
  for (type_number = 0; type_number < CMB_NUM_TYPES; type_number++)
    cmb_model_add_memory(type_number, type_number);
  cmb_model_select_program(CMB_PROG_TWO_PORT);
  if (cmb_model_check_program() != 0)
    fail("select 11 refused");

  /* A fault-free memory passes, so every paired read expects what its neighbour holds */
  cmb_model_predict();
  for (type_number = 0; type_number < CMB_NUM_TYPES; type_number++)
    if (cmb_model_fail(type_number) || cmb_model_fail_read_count(type_number)) {
      char message[96];

      snprintf(message, sizeof(message), "fault-free %s fails under select 11", cmb_types[type_number].name);
      fail(message);
    }

  for (type_number = 0; type_number < CMB_NUM_TYPES; type_number++) {
    const struct cmb_type *type = &cmb_types[type_number];
    int rom = type->kind == CMB_MEM_ROM, two_port = type->kind == CMB_MEM_1R1W;
    int count = cmb_model_op_count(type_number), index, previous_write = -1, bad = 0, interior = 0;
    long long paired = 0, expected = 0;
    svBitVecVal data[CMB_DATA_WORDS], mask[1];
    char message[128];
    int address, row, column;

    if (cmb_model_ops_per_memory(type_number) != (rom ? 0 : 34LL * type->depth)) {
      snprintf(message, sizeof(message), "%s: %lld issue ops under select 11", type->name,
               cmb_model_ops_per_memory(type_number));
      fail(message);
    }
    memset(per_word, 0, sizeof(per_word));
    for (index = 0; index < count; index++) {
      int write, at;

      cmb_model_get_op(type_number, index, &write, &at, data, mask);
      if (cmb_model_op_paired(type_number, index)) {
        paired++;
        if (write || previous_write < 0)
          bad++;
        else
          per_word[previous_write]++;
      }
      previous_write = write ? at : -1;
    }

    /* Every word: 16 less 4 for each relation whose neighbour is missing */
    for (address = 0; address < type->depth; address++) {
      int want = 0, relation;

      cmb_coord_of(type, address, &row, &column);
      for (relation = CMB_PAIR_COL_NEXT; two_port && relation <= CMB_PAIR_ROW_PREV; relation++)
        want += cmb_neighbour_address(type, relation, address) >= 0 ? 4 : 0;
      expected += want;
      bad += per_word[address] != want;
      if (two_port && row > 0 && row < type->rows - 1 && column > 0 && column < type->mux - 1)
        interior += per_word[address] == 16 ? 1 : 0;
    }
    if (count != cmb_model_ops_per_memory(type_number) + paired || paired != expected || bad)
      fail("paired reads per word");
    printf("%-5s %s %6d ops, %6lld paired reads (%d interior words with 16)\n", type->name,
           rom ? "ROM      " : two_port ? "two-port " : "one-port ", count, paired, interior);
    if (two_port && type->mux > 2 && interior != (type->rows - 2) * (type->mux - 2))
      fail("interior word without 16 paired reads");
  }
}

int main(void)
{
  clock_t start = clock();

  op_counts();
  simulate();
  printf("Inter-port fault simulation: %.1f s of CPU\n", (double)(clock() - start) / CLOCKS_PER_SEC);
  puts(failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
