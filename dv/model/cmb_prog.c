/* Program RAM, ROM programs, element decode and the START program check */
#include <string.h>

#include "cmb_model_int.h"

static uint32_t prog_ram[CMB_PROG_ELEMS][4];
static int prog_select = CMB_PROG_MARCH_CM;

/* Op encodings for the ROM */
#define OP_W(src) (1u | ((uint32_t)(src) << 1))
#define OP_R(src) ((uint32_t)(src) << 1)

struct rom_elem {
  int kind;
  int order;
  int count;
  uint32_t ops[2];
};

static const struct rom_elem rom_mats_plus[] = {
  {CMB_KIND_MARCH, CMB_ORDER_EITHER, 1, {OP_W(CMB_SRC_D), 0}},
  {CMB_KIND_MARCH, CMB_ORDER_UP, 2, {OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)}},
  {CMB_KIND_MARCH, CMB_ORDER_DOWN, 2, {OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)}},
  {CMB_KIND_END, 0, 0, {0, 0}},
};

static const struct rom_elem rom_march_cm[] = {
  {CMB_KIND_MARCH, CMB_ORDER_EITHER, 1, {OP_W(CMB_SRC_D), 0}},
  {CMB_KIND_MARCH, CMB_ORDER_UP, 2, {OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)}},
  {CMB_KIND_MARCH, CMB_ORDER_UP, 2, {OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)}},
  {CMB_KIND_MARCH, CMB_ORDER_DOWN, 2, {OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)}},
  {CMB_KIND_MARCH, CMB_ORDER_DOWN, 2, {OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)}},
  {CMB_KIND_MARCH, CMB_ORDER_EITHER, 1, {OP_R(CMB_SRC_D), 0}},
  {CMB_KIND_END, 0, 0, {0, 0}},
};

static void rom_words(const struct rom_elem *rom, uint32_t words[4])
{
  words[0] = (uint32_t)rom->kind | ((uint32_t)rom->order << 2) | ((uint32_t)rom->count << 6);
  words[1] = 0;
  words[2] = rom->ops[0] | (rom->ops[1] << 5);
  words[3] = 0;
}

void cmb_prog_clear(void)
{
  memset(prog_ram, 0, sizeof(prog_ram));
  prog_select = CMB_PROG_MARCH_CM;
}

void cmb_model_set_program_word(int elem, int word, int value)
{
  if (elem < 0 || elem >= CMB_PROG_ELEMS || word < 0 || word > 3)
    return;
  prog_ram[elem][word] = (uint32_t)value;
  cmb_stream_forget();
}

void cmb_model_select_program(int sel)
{
  prog_select = sel;
  cmb_stream_forget();
}

int cmb_prog_selected(void) { return prog_select; }

/* Elements the selected program can hold; a select with no program holds none */
int cmb_prog_length(void)
{
  switch (prog_select) {
  case CMB_PROG_RAM:
    return CMB_PROG_ELEMS;
  case CMB_PROG_MATS_PLUS:
    return (int)(sizeof(rom_mats_plus) / sizeof(rom_mats_plus[0]));
  case CMB_PROG_MARCH_CM:
    return (int)(sizeof(rom_march_cm) / sizeof(rom_march_cm[0]));
  default:
    return 0;
  }
}

static uint32_t field(const uint32_t words[4], int low, int width)
{
  uint64_t pair;
  int word = low >> 5;
  int shift = low & 31;

  pair = words[word];
  if (word < 3)
    pair |= (uint64_t)words[word + 1] << 32;
  return (uint32_t)((pair >> shift) & ((1ull << width) - 1ull));
}

void cmb_prog_decode(const uint32_t words[4], struct cmb_elem *elem)
{
  int k;

  elem->kind = (int)field(words, 0, 2);
  elem->order = (int)field(words, 2, 2);
  elem->walk = (int)field(words, 4, 1);
  elem->complement = (int)field(words, 5, 1);
  elem->op_count = (int)field(words, 6, 4);
  elem->bg_set = (int)field(words, 10, 4);
  elem->bg_mode = (int)field(words, 14, 2);
  elem->bg_index = (int)field(words, 16, 10);
  elem->intra = (int)field(words, 26, 2);
  elem->loop_begin = (int)field(words, 28, 1);
  elem->loop_end = (int)field(words, 29, 1);
  elem->loop_mode = (int)field(words, 30, 2);
  elem->loop_count = (int)field(words, 32, 8);
  elem->hammer_count = (int)field(words, 40, 8);
  elem->mask_pattern = (int)field(words, 48, 4);
  elem->delay_shift = (int)field(words, 52, 4);
  for (k = 0; k < CMB_MAX_OPS; k++) {
    uint32_t op = field(words, 64 + 5 * k, 5);

    elem->ops[k].write = (int)(op & 1u);
    elem->ops[k].src = (int)((op >> 1) & 3u);
    elem->ops[k].hammer = (int)((op >> 3) & 1u);
    elem->ops[k].mask = (int)((op >> 4) & 1u);
  }
  elem->delay_count = field(words, 104, 24);
}

void cmb_prog_element(int index, struct cmb_elem *elem)
{
  uint32_t words[4] = {0, 0, 0, 0};

  if (index >= 0 && index < cmb_prog_length()) {
    if (prog_select == CMB_PROG_RAM)
      memcpy(words, prog_ram[index], sizeof(words));
    else if (prog_select == CMB_PROG_MATS_PLUS)
      rom_words(&rom_mats_plus[index], words);
    else
      rom_words(&rom_march_cm[index], words);
  } else {
    words[0] = CMB_KIND_END;
  }
  cmb_prog_decode(words, elem);
}

/* Loop marks are read on march elements only; a delay takes kind, shift and count */
int cmb_prog_check(void)
{
  struct cmb_elem elem;
  int length = cmb_prog_length();
  int in_loop = 0;
  int e;

  for (e = 0; e < length; e++) {
    cmb_prog_element(e, &elem);
    if (elem.kind == CMB_KIND_RSVD)
      return 1;
    if (elem.kind == CMB_KIND_END)
      return in_loop;
    if (elem.kind != CMB_KIND_MARCH)
      continue;

    if (elem.order == CMB_ORDER_RSVD || elem.bg_mode == CMB_BGM_RSVD || elem.intra == 3 ||
        elem.loop_mode == CMB_LOOP_RSVD)
      return 1;
    if (elem.bg_set > 9)
      return 1;
    if (elem.op_count == 0 || elem.op_count > CMB_MAX_OPS)
      return 1;

    if (elem.loop_begin) {
      if (in_loop)
        return 1;
      if (elem.loop_mode == CMB_LOOP_FIXED && elem.loop_count == 0)
        return 1;
      in_loop = 1;
    }
    if (elem.loop_end) {
      if (!in_loop)
        return 1;
      in_loop = 0;
    }
  }
  return 1;
}

int cmb_model_check_program(void) { return cmb_prog_check(); }

int cmb_loop_iterations(const struct cmb_type *type, int mode, int count)
{
  switch (mode) {
  case CMB_LOOP_LOG2B:
    return cmb_clog2(type->width) + count;
  case CMB_LOOP_B:
    return type->width + count;
  default:
    return count;
  }
}
