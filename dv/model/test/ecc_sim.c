/* ECC fault simulation: the model's classes against a SECDED decoder */
#include <stdio.h>
#include <string.h>
#include <time.h>

#include "../cmb_model_int.h"

enum { SPAD = 0, FIFO = 3, LB = 10, EA = 21, EB = 22 };

/* Decoder outcomes. A clean outcome for a nonzero error counts as a mismatch. */
enum { CLEAN = 0, CE = 1, DUE = 2, MISCORRECTED = 3, UNDETECTED = 4, OUTCOMES = 5 };

static const char *const outcome_name[OUTCOMES] = {"clean", "CE", "DUE", "miscorrected", "undetected"};

static int failures;

/* Data columns of H as the specification's table lists them */
static const uint8_t columns_72[64] = {
  0x07, 0x0b, 0x0d, 0x0e, 0x13, 0x15, 0x16, 0x19, 0x1a, 0x1c, 0x23, 0x25, 0x26, 0x29, 0x2a, 0x2c,
  0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49, 0x4a, 0x4c, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62,
  0x64, 0x68, 0x70, 0x83, 0x85, 0x86, 0x89, 0x8a, 0x8c, 0x91, 0x92, 0x94, 0x98, 0xa1, 0xa2, 0xa4,
  0xa8, 0xb0, 0xc1, 0xc2, 0xc4, 0xc8, 0xd0, 0xe0, 0x1f, 0x2f, 0x37, 0x3b, 0x3d, 0x3e, 0x4f, 0x57};
static const uint8_t columns_22[16] = {0x07, 0x0b, 0x0d, 0x0e, 0x13, 0x15, 0x16, 0x19,
                                       0x1a, 0x1c, 0x23, 0x25, 0x26, 0x29, 0x2a, 0x2c};
static const uint8_t columns_13[8] = {0x07, 0x0b, 0x0d, 0x0e, 0x13, 0x15, 0x16, 0x19};

struct code {
  int n;
  int k;
  uint32_t column[72];
};

static void code_of(int n, int k, struct code *code)
{
  const uint8_t *data = k == 8 ? columns_13 : k == 16 ? columns_22 : columns_72;
  int i;

  code->n = n;
  code->k = k;
  for (i = 0; i < k; i++)
    code->column[i] = data[i];
  for (i = 0; i < n - k; i++)
    code->column[k + i] = 1u << i;
}

static uint64_t random_state = 0x5eedecc0ull;

static uint64_t random_next(void)
{
  uint64_t z = (random_state += 0x9e3779b97f4a7c15ull);

  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static uint32_t syndrome_of(const struct code *code, const uint8_t *bits)
{
  uint32_t syndrome = 0;
  int i;

  for (i = 0; i < code->n; i++)
    if (bits[i])
      syndrome ^= code->column[i];
  return syndrome;
}

/* Write random data with its check bits, add the error, decode the word and
   judge the decoded data against the data written */
static int decode_outcome(const struct code *code, const uint8_t *error)
{
  uint8_t word[72], written[72];
  uint32_t syndrome;
  int corrected = 0, uncorrectable = 0, data_right = 1, i, j;

  for (i = 0; i < code->k; i++)
    written[i] = (uint8_t)(random_next() & 1u);
  for (j = 0; j < code->n - code->k; j++) {
    written[code->k + j] = 0;
    for (i = 0; i < code->k; i++)
      if (written[i] && (code->column[i] >> j & 1u))
        written[code->k + j] ^= 1;
  }
  for (i = 0; i < code->n; i++)
    word[i] = written[i] ^ error[i];

  syndrome = syndrome_of(code, word);
  if (syndrome != 0) {
    uncorrectable = 1;
    for (i = 0; i < code->n; i++)
      if (code->column[i] == syndrome) {
        word[i] ^= 1;
        corrected = 1;
        uncorrectable = 0;
        break;
      }
  }
  for (i = 0; i < code->k; i++)
    data_right &= word[i] == written[i];

  if (uncorrectable)
    return DUE;
  if (corrected)
    return data_right ? CE : MISCORRECTED;
  return data_right ? CLEAN : UNDETECTED;
}

struct tally {
  long long patterns;
  long long outcome[OUTCOMES];
};

/* One error pattern in codeword `word` of a type, through the DPI-C calls */
static void check_pattern(int type, int word, const struct code *code, const uint8_t *error, struct tally *tally)
{
  svBitVecVal vector[CMB_DATA_WORDS];
  int outcome = decode_outcome(code, error);
  int base = word * code->n, other, i, class_code, syndrome, want_class;

  memset(vector, 0, sizeof(vector));
  for (i = 0; i < code->n; i++)
    if (error[i])
      vector[(base + i) >> 5] |= 1u << ((base + i) & 31);
  class_code = cmb_model_ecc_class(type, word, vector);
  syndrome = cmb_model_ecc_syndrome(type, word, vector);
  want_class = outcome == UNDETECTED ? 3 : outcome;

  tally->patterns++;
  tally->outcome[outcome]++;
  if (class_code != want_class || syndrome != (int)syndrome_of(code, error) ||
      (outcome == MISCORRECTED && syndrome == 0) || (outcome == UNDETECTED && syndrome != 0)) {
    failures++;
    if (failures <= 20) {
      printf("MISMATCH %s codeword %d error", cmb_types[type].name, word);
      for (i = 0; i < code->n; i++)
        if (error[i])
          printf(" %d", i);
      printf(": decoder %s, model class %d syndrome 0x%x\n", outcome_name[outcome], class_code, syndrome);
    }
  }
  for (other = 0; other < cmb_types[type].ecc_words; other++)
    if (other != word && cmb_model_ecc_class(type, other, vector) != 0) {
      failures++;
      printf("MISMATCH %s codeword %d error leaks into codeword %d\n", cmb_types[type].name, word, other);
    }
}

static void print_tally(int type, int word, int weight, const char *how, const struct tally *tally)
{
  printf("%-4s (%d, %d) codeword %d weight %d %-10s %6lld patterns: CE %lld, DUE %lld, miscorrected %lld, "
         "undetected %lld\n",
         cmb_types[type].name, cmb_types[type].ecc_n, cmb_types[type].ecc_k, word, weight, how, tally->patterns,
         tally->outcome[CE], tally->outcome[DUE], tally->outcome[MISCORRECTED], tally->outcome[UNDETECTED]);
}

/* Every pattern of one weight, in lexicographic order of its bit positions */
static void exhaustive(int type, int word, const struct code *code, int weight)
{
  struct tally tally;
  int position[4], i;

  memset(&tally, 0, sizeof(tally));
  for (i = 0; i < weight; i++)
    position[i] = i;
  for (;;) {
    uint8_t error[72];

    memset(error, 0, sizeof(error));
    for (i = 0; i < weight; i++)
      error[position[i]] = 1;
    check_pattern(type, word, code, error, &tally);

    for (i = weight - 1; i >= 0 && position[i] == code->n - weight + i; i--)
      ;
    if (i < 0)
      break;
    position[i]++;
    for (i++; i < weight; i++)
      position[i] = position[i - 1] + 1;
  }
  print_tally(type, word, weight, "all", &tally);
}

static void sampled(int type, int word, const struct code *code, int weight, int samples)
{
  struct tally tally;
  int s;

  memset(&tally, 0, sizeof(tally));
  for (s = 0; s < samples; s++) {
    uint8_t error[72];
    int placed = 0;

    memset(error, 0, sizeof(error));
    while (placed < weight) {
      int bit = (int)(random_next() % (uint64_t)code->n);

      if (!error[bit]) {
        error[bit] = 1;
        placed++;
      }
    }
    check_pattern(type, word, code, error, &tally);
  }
  print_tally(type, word, weight, "sampled", &tally);
}

/* The code of every build type as the specification's tables give it */
static void check_organization(void)
{
  static const int organization[][4] = {
    {SPAD, 2, 72, 64}, {FIFO, 1, 72, 64}, {LB, 1, 39, 32}, {EA, 2, 13, 8}, {EB, 1, 22, 16}};
  int t, i, row;

  for (t = 0; t < CMB_NUM_TYPES; t++) {
    int n, k, words = cmb_model_ecc_code(t, &n, &k), want[3] = {0, 0, 0};

    for (row = 0; row < 5; row++)
      if (organization[row][0] == t)
        for (i = 0; i < 3; i++)
          want[i] = organization[row][i + 1];
    if (words != want[0] || n != want[1] || k != want[2] || cmb_model_ecc_words(t) != want[0]) {
      failures++;
      printf("MISMATCH %s code: %d x (%d, %d), expected %d x (%d, %d)\n", cmb_types[t].name, words, n, k, want[0],
             want[1], want[2]);
    }
  }
  if (cmb_model_ecc_words(CMB_NUM_TYPES) != -1 || cmb_model_ecc_words(-1) != -1) {
    failures++;
    printf("MISMATCH a type number outside the build has a code\n");
  }

  /* H of the model's construction against the listed columns */
  for (t = 0; t < CMB_NUM_TYPES; t++) {
    struct code code;

    if (!cmb_types[t].ecc_words)
      continue;
    code_of(cmb_types[t].ecc_n, cmb_types[t].ecc_k, &code);
    for (i = 0; i < code.n; i++)
      if (cmb_ecc_column(t, i) != code.column[i]) {
        failures++;
        printf("MISMATCH %s column %d: 0x%x, listed 0x%x\n", cmb_types[t].name, i, cmb_ecc_column(t, i),
               code.column[i]);
      }
  }
}

/* Errors in both codewords at once: the record field is the two codewords' parts */
static void check_field(int type, int samples)
{
  struct code code;
  int s, bad = 0;

  code_of(cmb_types[type].ecc_n, cmb_types[type].ecc_k, &code);
  for (s = 0; s < samples; s++) {
    svBitVecVal vector[CMB_DATA_WORDS];
    uint32_t want = 0;
    int word;

    memset(vector, 0, sizeof(vector));
    for (word = 0; word < cmb_types[type].ecc_words; word++) {
      uint8_t error[72];
      int weight = (int)(random_next() % 5), placed = 0, i, outcome;

      memset(error, 0, sizeof(error));
      while (placed < weight) {
        int bit = (int)(random_next() % (uint64_t)code.n);

        if (!error[bit]) {
          error[bit] = 1;
          placed++;
        }
      }
      for (i = 0; i < code.n; i++)
        if (error[i])
          vector[(word * code.n + i) >> 5] |= 1u << ((word * code.n + i) & 31);
      outcome = weight ? decode_outcome(&code, error) : CLEAN;
      want |= (syndrome_of(&code, error) | (uint32_t)(outcome == UNDETECTED ? 3 : outcome) << 8) << (10 * word);
    }
    bad += (uint32_t)cmb_model_ecc_field(type, vector) != want;
  }
  if (bad) {
    failures++;
    printf("MISMATCH %s record field wrong on %d of %d random errors\n", cmb_types[type].name, bad, samples);
  }
  printf("%-4s record field on %d random errors, every codeword of weight 0 to 4\n", cmb_types[type].name, samples);
}

int main(void)
{
  static const int small[] = {EA, EB};
  static const int large[] = {SPAD, FIFO, LB};
  clock_t begin = clock();
  int t, word, weight;

  check_organization();

  for (t = 0; t < 2; t++) {
    int type = small[t];
    struct code code;

    code_of(cmb_types[type].ecc_n, cmb_types[type].ecc_k, &code);
    for (word = 0; word < cmb_types[type].ecc_words; word++)
      for (weight = 1; weight <= (code.k == 8 ? 4 : 3); weight++)
        exhaustive(type, word, &code, weight);
  }
  for (t = 0; t < 3; t++) {
    int type = large[t];
    struct code code;

    code_of(cmb_types[type].ecc_n, cmb_types[type].ecc_k, &code);
    for (word = 0; word < cmb_types[type].ecc_words; word++) {
      exhaustive(type, word, &code, 1);
      exhaustive(type, word, &code, 2);
      sampled(type, word, &code, 3, 20000);
    }
  }
  check_field(EA, 20000);
  check_field(SPAD, 20000);

  printf("ECC fault simulation: %.1f s of CPU\n", (double)(clock() - begin) / CLOCKS_PER_SEC);
  if (failures) {
    printf("TEST FAILED (%d mismatches)\n", failures);
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
