/* ROM fault simulation of the ROM program, and the tb_rom goldens against the model */
#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "../cmb_model_int.h"

#define CONTENT_SEED 0x524f4d0a11ull
#define MAX_LINE     512

static int failures;

static void fail(const char *message)
{
  failures++;
  printf("FAIL %s\n", message);
}

static const char *const kind_names[] = {"stuck bit", "stuck column", "decoder", "previous address"};

struct tally {
  long long enumerated;
  long long effective;
  long long detected;
};

static void fill_content(int mem, int type, uint64_t seed)
{
  uint64_t state = seed ^ (uint64_t)type << 40;
  svBitVecVal data[CMB_DATA_WORDS];
  cmb_word word, ones;
  int addr, i;

  cmb_word_ones(&ones, cmb_types[type].width);
  for (addr = 0; addr < cmb_types[type].depth; addr++) {
    for (i = 0; i < CMB_DATA_WORDS; i++)
      word.w[i] = (uint32_t)cmb_random_next(&state) & ones.w[i];
    cmb_word_to_sv(&word, data);
    cmb_model_set_rom_word(mem, addr, data);
  }
}

/* One fault alone on a fresh memory under the ROM program */
static void simulate(int type, int kind, int addr, int bit, int aggr_addr, int value, struct tally *tally)
{
  svBitVecVal golden[CMB_DATA_WORDS], signature[CMB_DATA_WORDS];
  int i, same = 1;

  cmb_model_add_memory(0, type);
  fill_content(0, type, CONTENT_SEED);
  if (cmb_model_add_fault(0, kind, addr, bit, aggr_addr, 0, value, 0) < 0) {
    fail("fault refused");
    return;
  }
  cmb_model_predict();
  tally->enumerated++;
  if (cmb_model_fail_read_count(0) == 0)
    return;
  tally->effective++;
  cmb_model_rom_golden(0, golden);
  cmb_model_signature(0, signature);
  for (i = 0; i < CMB_DATA_WORDS; i++)
    same &= golden[i] == signature[i];
  if (!same && cmb_model_rom_verdict(0) == 2 && cmb_model_fail(0)) {
    tally->detected++;
    return;
  }
  printf("FAIL %s %s: addr %d bit %d other %d value %d not caught\n", cmb_types[type].name,
         kind_names[kind - CMB_FAULT_ROM_BIT], addr, bit, aggr_addr, value);
  failures++;
}

static void fault_sim(int type)
{
  const struct cmb_type *info = &cmb_types[type];
  struct tally tally[4];
  int addr, other, bit, value, kind;

  memset(tally, 0, sizeof(tally));
  cmb_model_reset();
  cmb_model_select_program(CMB_PROG_ROM_SIG);

  for (addr = 0; addr < info->depth; addr++)
    for (bit = 0; bit < info->width; bit++)
      for (value = 0; value < 2; value++)
        simulate(type, CMB_FAULT_ROM_BIT, addr, bit, 0, value, &tally[0]);
  for (addr = 0; addr < info->mux; addr++)
    for (bit = 0; bit < info->width; bit++)
      for (value = 0; value < 2; value++)
        simulate(type, CMB_FAULT_ROM_COLUMN, addr, bit, 0, value, &tally[1]);
  for (addr = 0; addr < info->depth; addr++)
    for (other = 0; other < info->depth; other++) {
      if (other == addr)
        continue;
      for (value = 0; value < 3; value++)
        simulate(type, CMB_FAULT_ROM_DECODER, addr, 0, other, value, &tally[2]);
      simulate(type, CMB_FAULT_ROM_PREVIOUS, addr, 0, other, 0, &tally[3]);
    }

  for (kind = 0; kind < 4; kind++)
    printf("ROM %-3s %2d x %2d %-17s %6lld faults, %6lld change a read, %6lld change the signature\n", info->name,
           info->depth, info->width, kind_names[kind], tally[kind].enumerated, tally[kind].effective,
           tally[kind].detected);
  for (kind = 0; kind < 4; kind++) {
    if (tally[kind].effective == 0)
      fail("a fault kind changes no read");
    if (tally[kind].detected != tally[kind].effective)
      fail("a fault that changes a read keeps the signature");
  }
}

/* Golden signatures that the ROM generator wrote into the tb_rom package,
   against the model's signature of the same content */
static int type_number(const char *name)
{
  int t;

  for (t = 0; t < CMB_NUM_TYPES; t++)
    if (strcmp(cmb_types[t].name, name) == 0)
      return t;
  return -1;
}

static int parse_hex(const char *text, cmb_word *word)
{
  int digits = 0, i;

  cmb_word_zero(word);
  for (; isxdigit((unsigned char)*text); text++, digits++) {
    int value = isdigit((unsigned char)*text) ? *text - '0' : tolower((unsigned char)*text) - 'a' + 10;

    if (digits == CMB_DATA_BITS / 4)
      return -1;
    for (i = CMB_DATA_WORDS - 1; i >= 0; i--)
      word->w[i] = word->w[i] << 4 | (i > 0 ? word->w[i - 1] >> 28 : 0);
    word->w[0] |= (uint32_t)value;
  }
  return digits;
}

static void golden_check(const char *root)
{
  char path[1024], line[MAX_LINE], name[32];
  int types[CMB_MAX_MEMS], mems = 0, goldens = 0, roms = 0, in_table = 0, m;
  FILE *file;

  snprintf(path, sizeof(path), "%s/rtl/cfg/tb_rom/cmb_cfg_pkg.sv", root);
  file = fopen(path, "r");
  if (!file) {
    fail("cannot open the tb_rom package");
    return;
  }
  cmb_model_reset();
  cmb_model_select_program(CMB_PROG_ROM_SIG);
  while (fgets(line, sizeof(line), file)) {
    const char *text = line;
    int number, width, consumed, digits, t;
    cmb_word golden;
    svBitVecVal given[CMB_DATA_WORDS], own[CMB_DATA_WORDS], signature[CMB_DATA_WORDS];
    char hex[1024];

    while (isspace((unsigned char)*text))
      text++;
    if (strstr(text, "GROUP_TYPES[NUM_MEMS]")) {
      in_table = 1;
      continue;
    }
    if (in_table) {
      if (text[0] == '}') {
        in_table = 0;
        for (m = 0; m < mems; m++)
          cmb_model_add_memory(m, types[m]);
        continue;
      }
      if (sscanf(text, "TYPE_%31[A-Z0-9]", name) != 1) {
        fail("unparsed line in the type table");
        continue;
      }
      for (t = 0; name[t]; t++)
        name[t] = (char)tolower((unsigned char)name[t]);
      types[mems] = type_number(name);
      if (types[mems] < 0 || mems == CMB_MAX_MEMS - 1) {
        fail("unknown type in the type table");
        continue;
      }
      roms += cmb_is_rom(types[mems]);
      mems++;
      continue;
    }
    if (strstr(text, "golden = DATA_W'(") == NULL || strncmp(text, "default", 7) == 0)
      continue;
    if (sscanf(text, "%d: golden = DATA_W'(%d'h%n", &number, &width, &consumed) != 2) {
      fail("unparsed golden line");
      continue;
    }
    digits = parse_hex(text + consumed, &golden);
    if (digits <= 0 || strncmp(text + consumed + digits, ");", 2) != 0) {
      fail("unparsed golden value");
      continue;
    }
    if (number < 0 || number >= mems || !cmb_is_rom(types[number]) || width != cmb_types[types[number]].width) {
      fail("golden of a memory that is no ROM of that width");
      continue;
    }
    snprintf(hex, sizeof(hex), "%s/dv/tests/cases/rom/tb_rom/mem%d.hex", root, number);
    if (cmb_model_load_rom(number, hex) != cmb_types[types[number]].depth) {
      fail("cannot load the ROM content");
      continue;
    }
    cmb_word_to_sv(&golden, given);
    cmb_model_rom_golden(number, own);
    cmb_model_set_rom_golden(number, given);
    cmb_model_predict();
    cmb_model_signature(number, signature);
    printf("tb_rom mem %d %-4s golden low word %08x: model %s, verdict %s\n", number, cmb_types[types[number]].name,
           given[0], memcmp(own, given, sizeof(own)) ? "differs" : "equal",
           cmb_model_rom_verdict(number) == 1 ? "pass" : "fail");
    if (memcmp(own, given, sizeof(own)) || memcmp(signature, given, sizeof(own)) ||
        cmb_model_rom_verdict(number) != 1)
      fail("model signature differs from the generated golden");
    goldens++;
  }
  fclose(file);
  if (roms == 0 || goldens != roms)
    fail("not every ROM of tb_rom has a golden");
}

int main(int argc, char **argv)
{
  clock_t begin = clock();

  if (argc != 2) {
    fail("usage: rom_sim ROOT");
    return 1;
  }
  fault_sim(15);
  fault_sim(16);
  golden_check(argv[1]);
  cmb_model_reset();
  printf("ROM simulation: %.1f s of CPU\n", (double)(clock() - begin) / CLOCKS_PER_SEC);
  puts(failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
