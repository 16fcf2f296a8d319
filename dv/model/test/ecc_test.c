/* Self-test of the ECC classes in the prediction: counters and records */
#include "model_check.h"

static void test_types(void)
{
  const struct cmb_type *ea = &cmb_types[EA], *eb = &cmb_types[EB];

  expect_ll("ea name", strcmp(ea->name, "ea"), 0);
  expect_ll("ea shape", ea->depth * 1000 + ea->width, 32026);
  expect_ll("ea kind", ea->kind, CMB_MEM_1RW);
  expect_ll("ea layout", ea->mux * 1000 + ea->rows * 10 + ea->latency, 2161);
  expect_ll("ea spares", ea->spare_rows * 10 + ea->spare_cols, 11);
  expect_ll("ea organization", ea->org, CMB_ORG_INTERLEAVED);
  expect_ll("ea weights", ea->weight * 10 + ea->pair_weight, 11);
  expect_ll("ea mask", ea->mask_bytes * 100 + ea->byte_bits, 213);
  expect_ll("ea scramble", ea->row_twist * 100 + ea->col_reverse * 10 + ea->odd_mirror, 10);
  expect_ll("ea taps", ea->sig_taps, 0x060201);
  expect_ll("ea transparent-capable", ea->transparent, 1);
  expect_ll("ea code", ea->ecc_words * 10000 + ea->ecc_n * 100 + ea->ecc_k, 21308);

  expect_ll("eb name", strcmp(eb->name, "eb"), 0);
  expect_ll("eb shape", eb->depth * 1000 + eb->width, 48022);
  expect_ll("eb kind", eb->kind, CMB_MEM_1R1W);
  expect_ll("eb layout", eb->mux * 1000 + eb->rows * 10 + eb->latency, 4123);
  expect_ll("eb spares", eb->spare_rows * 10 + eb->spare_cols, 11);
  expect_ll("eb organization", eb->org, CMB_ORG_ADJACENT);
  expect_ll("eb weights", eb->weight * 10 + eb->pair_weight, 12);
  expect_ll("eb mask", eb->mask_bytes * 100 + eb->byte_bits, 0);
  expect_ll("eb scramble", eb->row_twist * 100 + eb->col_reverse * 10 + eb->odd_mirror, 101);
  expect_ll("eb taps", eb->sig_taps, 0x151515);
  expect_ll("eb transparent-capable", eb->transparent, 1);
  expect_ll("eb code", eb->ecc_words * 10000 + eb->ecc_n * 100 + eb->ecc_k, 12216);

  expect_ll("w16 behind the build types", strcmp(cmb_types[CMB_TYPE_W16].name, "w16"), 0);
  expect_ll("w16 has no code", cmb_types[CMB_TYPE_W16].ecc_words, 0);
}

static void test_calls(void)
{
  svBitVecVal error[8];
  int n = -1, k = -1;

  memset(error, 0, sizeof(error));
  expect_ll("ea words", cmb_model_ecc_words(EA), 2);
  expect_ll("ea code", cmb_model_ecc_code(EA, &n, &k), 2);
  expect_ll("ea n and k", n * 100 + k, 1308);
  expect_ll("tb code", cmb_model_ecc_code(TB, &n, &k), 0);
  expect_ll("tb n and k", n * 100 + k, 0);
  expect_ll("type 23 is no build type", cmb_model_ecc_code(CMB_TYPE_W16, &n, &k), -1);

  expect_ll("clean field", cmb_model_ecc_field(EA, error), 0);
  error[0] = 1u << 8;
  expect_ll("ea check bit 0 syndrome", cmb_model_ecc_syndrome(EA, 0, error), 0x01);
  expect_ll("ea check bit 0 class", cmb_model_ecc_class(EA, 0, error), 1);
  expect_ll("ea codeword 1 clean", cmb_model_ecc_class(EA, 1, error), 0);
  expect_ll("ea codeword 2 does not exist", cmb_model_ecc_class(EA, 2, error), -1);
  expect_ll("eb codeword 1 does not exist", cmb_model_ecc_syndrome(EB, 1, error), -1);
  expect_ll("a type without a code has field 0", cmb_model_ecc_field(TB, error), 0);
  expect_ll("a type without a code has no codeword", cmb_model_ecc_class(TB, 0, error), -1);

  /* Bits 0 to 2 of (13, 8): 07 ^ 0b ^ 0d = 01, the column of check bit 0 */
  error[0] = 0x7u << 13;
  expect_ll("ea codeword 1 three bits syndrome", cmb_model_ecc_syndrome(EA, 1, error), 0x01);
  expect_ll("ea codeword 1 three bits class", cmb_model_ecc_class(EA, 1, error), 3);
  expect_ll("ea codeword 1 three bits field", cmb_model_ecc_field(EA, error), 0x301 << 10);
  error[0] |= 1u << 21;
  expect_ll("ea codeword 1 a codeword of weight 4", cmb_model_ecc_field(EA, error), 0x300 << 10);

  /* Check bits above the data, and bit 143 of spad in codeword 1 */
  memset(error, 0, sizeof(error));
  error[4] = 1u << 15;
  expect_ll("spad bit 143 field", cmb_model_ecc_field(SPAD, error), (0x80 | 0x100) << 10);
  expect_ll("spad bit 143 codeword 0", cmb_model_ecc_class(SPAD, 0, error), 0);
  memset(error, 0, sizeof(error));
  error[1] = 1u << 6;
  expect_ll("lb check bit 6 field", cmb_model_ecc_field(LB, error), 0x140);
}

/* A memory of type `type` with the given bits of word `address` stuck at 1 under March C- */
static void stuck_bits(int mem, int type, int address, const int *bits, int count)
{
  int i;

  cmb_model_add_memory(mem, type);
  for (i = 0; i < count; i++)
    cmb_model_add_fault(mem, CMB_FAULT_STUCK_AT, address, bits[i], 0, 0, 1, 0);
}

static void expect_counts(const char *what, int mem, int ce, int due, int miscorrected, int undetected)
{
  char text[120];
  const int want[4] = {ce, due, miscorrected, undetected};
  static const char *const names[4] = {"CE", "DUE", "MISCORRECTED", "UNDETECTED"};
  int c;

  for (c = 0; c < CMB_ECC_COUNTERS; c++) {
    snprintf(text, sizeof(text), "%s %s", what, names[c]);
    expect_ll(text, cmb_model_ecc_count(mem, c), want[c]);
  }
}

static uint32_t record_word(int mem, int number, int word)
{
  uint32_t words[3];
  int op;

  log_fields(mem, number, &op, words);
  return words[word];
}

/* Stuck-at-1 cells fail the three r0 reads of March C- */
static void test_march(void)
{
  static const int one[1] = {3};
  static const int high[1] = {16};
  static const int two[2] = {0, 1};
  static const int three[3] = {0, 1, 2};
  static const int four[4] = {0, 1, 2, 8};
  static const int spad_bits[2] = {0, 72};
  static const int tb_bits[2] = {2, 5};
  uint32_t word0, word1;
  int i, bad;

  cmb_model_reset();
  stuck_bits(0, EA, 5, one, 1);
  stuck_bits(1, EA, 6, high, 1);
  stuck_bits(2, EA, 7, two, 2);
  stuck_bits(3, EA, 8, three, 3);
  stuck_bits(4, EA, 9, four, 4);
  stuck_bits(5, SPAD, 10, spad_bits, 2);
  stuck_bits(6, TB, 11, tb_bits, 2);
  stuck_bits(7, EB, 12, three, 3);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  cmb_model_predict();

  expect_counts("ea bit 3", 0, 3, 0, 0, 0);
  expect_counts("ea bit 16", 1, 3, 0, 0, 0);
  expect_counts("ea bits 0 and 1", 2, 0, 3, 0, 0);
  expect_counts("ea bits 0 to 2", 3, 0, 0, 3, 0);
  expect_counts("ea bits 0 to 2 and 8", 4, 0, 0, 0, 3);
  expect_counts("spad bits 0 and 72, two codewords per read", 5, 6, 0, 0, 0);
  expect_counts("tb has no code", 6, 0, 0, 0, 0);
  expect_counts("eb bits 0 to 2", 7, 0, 0, 3, 0);
  expect_ll("undeclared memory", cmb_model_ecc_count(8, 0), -1);
  expect_ll("counter 4 does not exist", cmb_model_ecc_count(0, 4), -1);

  /* ECC_LOG clear: the compressed syndrome on every type */
  expect_ll("ea bit 3 compressed", record_word(0, 0, 2), 0x10303);
  expect_ll("spad compressed", record_word(5, 2, 2), 0x24800);
  word0 = record_word(0, 1, 0);
  word1 = record_word(0, 1, 1);

  cmb_model_set_ecc_log(1);
  for (bad = 0, i = 0; i < 3; i++)
    bad += record_word(0, i, 2) != 0x10e;
  expect_ll("ea bit 3: column 0e, class 1 in every record", bad, 0);
  expect_ll("ea bit 16: codeword 1 bit 3", record_word(1, 1, 2), 0x10e << 10);
  expect_ll("ea bits 0 and 1: 07 ^ 0b, class 2", record_word(2, 2, 2), 0x20c);
  expect_ll("ea bits 0 to 2: miscorrected to check bit 0", record_word(3, 0, 2), 0x301);
  expect_ll("ea bits 0 to 2 and 8: undetected", record_word(4, 0, 2), 0x300);
  expect_ll("spad bits 0 and 72: both codewords", record_word(5, 1, 2), 0x107 | 0x107 << 10);
  expect_ll("tb keeps the compressed syndrome", record_word(6, 0, 2), 0x20502);
  expect_ll("eb bits 0 to 2", record_word(7, 0, 2), 0x301);
  expect_ll("ECC_LOG keeps word 0", record_word(0, 1, 0), word0);
  expect_ll("ECC_LOG keeps word 1", record_word(0, 1, 1), word1);
  expect_ll("second record at element 3", word1, 3);
  expect_ll("ECC_LOG keeps the record count", cmb_model_log_count(0), 3);

  /* Counters do not depend on the diagnosis mode, and START clears them */
  cmb_model_set_diag_mode(CMB_DIAG_FIRST_FAIL);
  expect_ll("first fail shows one record", cmb_model_log_count(0), 1);
  expect_counts("first fail", 0, 3, 0, 0, 0);
  cmb_model_set_diag_mode(CMB_DIAG_GONOGO);
  cmb_model_predict();
  expect_counts("go/no-go, second prediction", 0, 3, 0, 0, 0);
  expect_counts("second prediction on spad", 5, 6, 0, 0, 0);
  cmb_model_set_ecc_log(0);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  expect_ll("ECC_LOG cleared again", record_word(0, 0, 2), 0x10303);

  /* Saturation at 65,535 */
  cmb_model_reset();
  cmb_model_add_memory(0, EA);
  {
    cmb_word error;

    cmb_word_zero(&error);
    cmb_word_set_bit(&error, 0, 1);
    cmb_word_set_bit(&error, 13, 1);
    cmb_word_set_bit(&error, 14, 1);
    for (i = 0; i < 40000; i++)
      cmb_ecc_count(0, EA, &error);
    expect_counts("after 40,000 reads", 0, 40000, 40000, 0, 0);
    for (i = 0; i < 40000; i++)
      cmb_ecc_count(0, EA, &error);
    expect_counts("after 80,000 reads", 0, 65535, 65535, 0, 0);
  }
  cmb_model_reset();
}

/* Counters against the classes of every record of a full log */
static void tally_records(int mem, int type, int tally[4])
{
  int count = cmb_model_log_count(mem), number, word;

  memset(tally, 0, 4 * sizeof(int));
  cmb_model_set_ecc_log(1);
  for (number = 0; number < count; number++) {
    uint32_t words[3];
    int op;

    log_fields(mem, number, &op, words);
    for (word = 0; word < cmb_types[type].ecc_words; word++) {
      uint32_t part = words[2] >> (10 * word) & 0x3ffu;
      int class_code = (int)(part >> 8);

      if (class_code == 1)
        tally[0]++;
      else if (class_code == 2)
        tally[1]++;
      else if (class_code == 3)
        tally[(part & 0xffu) ? 2 : 3]++;
    }
  }
  cmb_model_set_ecc_log(0);
}

static int tally_matches(int mem, int type)
{
  int tally[4], c, bad = 0;

  tally_records(mem, type, tally);
  for (c = 0; c < 4; c++)
    bad += tally[c] != cmb_model_ecc_count(mem, c);
  return bad == 0;
}

/* The first failing reads of a memory against the field of their records */
static int fields_match(int mem, int type)
{
  int count = cmb_model_fail_read_count(mem), number, bad = 0;

  if (count > CMB_FAIL_KEEP)
    count = CMB_FAIL_KEEP;
  cmb_model_set_ecc_log(1);
  for (number = 0; number < count; number++) {
    svBitVecVal expected[8], actual[8], error[8];
    uint32_t words[3];
    int op_index, address, op, i;

    cmb_model_get_fail_read(mem, number, &op_index, &address, expected, actual);
    for (i = 0; i < 8; i++)
      error[i] = expected[i] ^ actual[i];
    log_fields(mem, number, &op, words);
    bad += op != op_index || words[2] != (uint32_t)cmb_model_ecc_field(type, error);
  }
  cmb_model_set_ecc_log(0);
  return bad == 0;
}

/* Random faults under several programs, paired reads and repair passes included */
static void test_random(void)
{
  static const int types[4] = {EA, EB, SPAD, FIFO};
  static const int programs[4] = {CMB_PROG_MARCH_CM, CMB_PROG_MARCH_LR, CMB_PROG_TWO_PORT, CMB_PROG_CM_UCFST};
  int p, t, seed, runs = 0, bad_tally = 0, bad_fields = 0, silent = 0, multi = 0;

  for (p = 0; p < 4; p++)
    for (seed = 1; seed <= 6; seed++) {
      int repair = seed > 3;

      cmb_model_reset();
      for (t = 0; t < 4; t++) {
        int kind;

        if (cmb_types[types[t]].depth > 64 && seed > 2)
          continue;
        cmb_model_add_memory(t, types[t]);
        for (kind = 0; kind <= 8; kind++)
          if (kind != CMB_FAULT_RETENTION && (!repair || kind == CMB_FAULT_STUCK_AT))
            cmb_model_random_faults(t, kind, repair ? 1 : 2, seed * 16 + t);
        if (types[t] == EB && !repair)
          for (kind = CMB_FAULT_PAIR_READ; kind <= CMB_FAULT_PAIR_WRITE; kind++)
            cmb_model_random_faults(t, kind, 2, seed * 16 + t);
      }
      cmb_model_set_repair_mode(repair, 4);
      cmb_model_select_program(programs[p]);
      cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
      cmb_model_predict();
      for (t = 0; t < 4; t++) {
        if (!cmb_model_declared(t) || !cmb_model_tested(t))
          continue;
        runs++;
        bad_tally += !tally_matches(t, types[t]);
        bad_fields += !fields_match(t, types[t]);
        silent += cmb_model_ecc_count(t, 2) + cmb_model_ecc_count(t, 3);
        multi += cmb_model_passes(t) > 1;
      }
    }
  expect_ll("counters equal the classes of the full log", bad_tally, 0);
  expect_ll("record fields equal the field of each fail vector", bad_fields, 0);
  printf("ECC random faults: %d memory runs, %d with re-tests, %d silent codeword reads\n", runs, multi, silent);
  cmb_model_set_repair_mode(0, 1);
}

/* Three passes: IO 3 stuck in three rows takes the spare column, whose cell
   in row 9 is stuck, so the re-test fails there and takes the spare row */
static void test_repair(void)
{
  static const int addresses[3] = {4, 8, 12};
  int i, total = 0;

  cmb_model_reset();
  cmb_model_add_memory(0, EA);
  for (i = 0; i < 3; i++)
    cmb_model_add_fault(0, CMB_FAULT_STUCK_AT, addresses[i], 3, 0, 0, 1, 0);
  expect_ll("spare column cell", cmb_model_add_spare_fault(0, 1, 0, 9, 0, 0, 1), 0);
  cmb_model_set_repair_mode(1, 4);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  cmb_model_set_diag_mode(CMB_DIAG_GONOGO);
  cmb_model_predict();
  expect_ll("ea repair passes", cmb_model_passes(0), 3);
  expect_ll("ea pass 1 fails", cmb_model_pass_fail_count(0, 1), 9);
  expect_ll("ea pass 3 clean", cmb_model_pass_fail_count(0, 3), 0);
  for (i = 1; i <= cmb_model_passes(0); i++)
    total += cmb_model_pass_fail_count(0, i);
  expect_ll("ea re-test fails", total > 9, 1);
  expect_counts("ea every pass", 0, total, 0, 0, 0);
  cmb_model_set_repair_mode(0, 1);
  cmb_model_reset();
}

/* A transparent run: the verify reads count, signature records keep their format */
static void test_transparent(void)
{
  int types[2] = {EA, EB}, t, i;

  for (t = 0; t < 2; t++) {
    int type = types[t], count, bad = 0, signature_records = 0;
    char what[80];

    cmb_model_reset();
    cmb_model_add_memory(0, type);
    for (i = 0; i < cmb_types[type].depth; i++) {
      svBitVecVal word[8];

      memset(word, 0, sizeof(word));
      word[0] = (uint32_t)(0x2a5a5u * (unsigned)(i + 3)) & ((1u << cmb_types[type].width) - 1u);
      cmb_model_set_word(0, i, word);
    }
    cmb_model_add_fault(0, CMB_FAULT_STUCK_AT, 5, 3, 0, 0, (int)((0x2a5a5u * 8u) >> 3 & 1u), 0);
    cmb_model_set_transparent(1);
    cmb_model_select_program(CMB_PROG_TRAN_MARCH_CM);
    cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
    cmb_model_predict();
    snprintf(what, sizeof(what), "%s transparent verify reads fail", cmb_types[type].name);
    expect_ll(what, cmb_model_fail_read_count(0), 2);
    snprintf(what, sizeof(what), "%s transparent", cmb_types[type].name);
    expect_counts(what, 0, 2, 0, 0, 0);

    count = cmb_model_log_count(0);
    for (i = 0; i < count; i++) {
      uint32_t clear = record_word(0, i, 2), set;
      int paired = (int)(record_word(0, i, 1) >> 19 & 1);

      cmb_model_set_ecc_log(1);
      set = record_word(0, i, 2);
      cmb_model_set_ecc_log(0);
      signature_records += paired;
      bad += paired ? set != clear : set != (0x100u | cmb_ecc_column(type, 3));
    }
    snprintf(what, sizeof(what), "%s signature records unchanged, read records carry the class", cmb_types[type].name);
    expect_ll(what, bad, 0);
    snprintf(what, sizeof(what), "%s signature records", cmb_types[type].name);
    expect_ll(what, signature_records, 2);
  }
  cmb_model_set_transparent(0);
  cmb_model_reset();
}

int main(void)
{
  test_types();
  test_calls();
  test_march();
  test_random();
  test_repair();
  test_transparent();
  return check_summary();
}
