/* Program RAM, ROM programs, element decode and the START program check */
#include <string.h>

#include "cmb_model_int.h"

static uint32_t prog_ram[CMB_PROG_ELEMS][4];
static int prog_select = CMB_PROG_MARCH_CM;
static int transparent;

/* Op encodings for the ROM */
#define OP_W(src) (1u | ((uint32_t)(src) << 1))
#define OP_R(src) ((uint32_t)(src) << 1)

struct rom_elem {
  int kind;
  int order;
  int count;
  uint32_t ops[5];
  int set;
  int bg_mode;
  int bg_index;
  int intra;
  int invert;
  int loop_begin;
  int loop_end;
  int loop_mode;
  int loop_count;
  int pair;
  int pair_src;
};

#define END_ELEM {CMB_KIND_END, 0, 0, {0}, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}

/* Solid-background march element with no class and no loop */
#define SOLID(order, count, ...) {CMB_KIND_MARCH, CMB_ORDER_##order, count, {__VA_ARGS__}, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}

#define MATS_PLUS                                     \
  SOLID(EITHER, 1, OP_W(CMB_SRC_D)),                  \
  SOLID(UP, 2, OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)),    \
  SOLID(DOWN, 2, OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D))

#define MARCH_CM                                      \
  SOLID(EITHER, 1, OP_W(CMB_SRC_D)),                  \
  SOLID(UP, 2, OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)),    \
  SOLID(UP, 2, OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)),    \
  SOLID(DOWN, 2, OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)),  \
  SOLID(DOWN, 2, OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)),  \
  SOLID(EITHER, 1, OP_R(CMB_SRC_D))

/* March LR with the two reads that the word tests add, without its final read */
#define MARCH_LR_HEAD(extra)                                                                            \
  SOLID(EITHER, 1, OP_W(CMB_SRC_D)),                                                                    \
  SOLID(DOWN, 2, OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)),                                                    \
  SOLID(UP, 4 + (extra), OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D), OP_R(CMB_SRC_D),                           \
        (extra) ? OP_R(CMB_SRC_D) : OP_W(CMB_SRC_ND), (extra) ? OP_W(CMB_SRC_ND) : 0),                  \
  SOLID(UP, 2, OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)),                                                      \
  SOLID(UP, 4 + (extra), OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND), OP_R(CMB_SRC_ND),                          \
        (extra) ? OP_R(CMB_SRC_ND) : OP_W(CMB_SRC_D), (extra) ? OP_W(CMB_SRC_D) : 0)

/* Levels of a disturb sequence, then the read that replaces them where they are skipped */
#define LEVEL_UP(set, intra, mode, count)                                                              \
  {CMB_KIND_MARCH, CMB_ORDER_UP, 4, {OP_R(CMB_SRC_P), OP_W(CMB_SRC_D), OP_W(CMB_SRC_ND), OP_R(CMB_SRC_ND)}, \
   set, CMB_BGM_LOOP, 1, intra, 0, 1, 0, mode, count, 0, 0}

#define LEVEL_DOWN(set, intra)                                                                          \
  {CMB_KIND_MARCH, CMB_ORDER_DOWN, 3, {OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D), OP_R(CMB_SRC_D)},             \
   set, CMB_BGM_LOOP, 1, intra, 0, 0, 1, 0, 0, 0, 0}

#define SKIPPED_READ(intra) {CMB_KIND_MARCH, CMB_ORDER_EITHER, 1, {OP_R(CMB_SRC_D)}, 0, 0, 0, intra, 1, 0, 0, 0, 0, 0, 0}

/* March C- conversion: write and read each pattern and its inverse */
#define STATE_PATTERNS(set, mode, index, intra, loop, loop_mode, loop_count)                            \
  {CMB_KIND_MARCH, CMB_ORDER_EITHER, 4,                                                                \
   {OP_W(CMB_SRC_D), OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND), OP_R(CMB_SRC_ND)},                             \
   set, mode, index, intra, 0, loop, loop, loop_mode, loop_count, 0, 0}

static const struct rom_elem rom_mats_plus[] = {MATS_PLUS, END_ELEM};

static const struct rom_elem rom_march_cm[] = {MARCH_CM, END_ELEM};

static const struct rom_elem rom_march_lr[] = {
  MARCH_LR_HEAD(0),
  SOLID(EITHER, 1, OP_R(CMB_SRC_D)),
  END_ELEM,
};

static const struct rom_elem rom_lr_ucfdst[] = {
  MARCH_LR_HEAD(1),
  LEVEL_UP(8, 1, CMB_LOOP_LOG2B, 0),
  LEVEL_DOWN(8, 1),
  {CMB_KIND_MARCH, CMB_ORDER_UP, 1, {OP_R(CMB_SRC_D)}, 8, CMB_BGM_LAST, 0, 1, 0, 0, 0, CMB_LOOP_LOG2B, 1, 0, 0},
  SKIPPED_READ(1),
  END_ELEM,
};

static const struct rom_elem rom_cm_ucfst[] = {
  MARCH_CM,
  STATE_PATTERNS(4, CMB_BGM_LOOP, 1, 1, 1, CMB_LOOP_LOG2B, 0),
  END_ELEM,
};

static const struct rom_elem rom_cm_rcfst[] = {
  MARCH_CM,
  STATE_PATTERNS(5, CMB_BGM_FIXED, 1, 2, 0, 0, 0),
  END_ELEM,
};

static const struct rom_elem rom_cm_crcfst[] = {
  MARCH_CM,
  STATE_PATTERNS(6, CMB_BGM_LOOP, 1, 2, 1, CMB_LOOP_FIXED, 3),
  END_ELEM,
};

static const struct rom_elem rom_cm_ccfst[] = {
  MARCH_CM,
  STATE_PATTERNS(7, CMB_BGM_LOOP, 1, 1, 1, CMB_LOOP_B, 0),
  END_ELEM,
};

static const struct rom_elem rom_lr_crcfdst[] = {
  MARCH_LR_HEAD(1),
  LEVEL_UP(9, 2, CMB_LOOP_FIXED, 3),
  LEVEL_DOWN(9, 2),
  {CMB_KIND_MARCH, CMB_ORDER_UP, 1, {OP_R(CMB_SRC_D)}, 9, CMB_BGM_FIXED, 3, 2, 0, 0, 0, 0, 0, 0, 0},
  SKIPPED_READ(2),
  END_ELEM,
};

/* ROM signature test: every word read once up and once down */
static const struct rom_elem rom_signature[] = {
  SOLID(UP, 1, OP_R(CMB_SRC_D)),
  SOLID(DOWN, 1, OP_R(CMB_SRC_D)),
  END_ELEM,
};

/* Paired solid elements: each relation in both orders with all four
   (written, neighbour) value pairs, the neighbour's source following the
   walk (a NEXT neighbour is ahead under up order, a PREV one behind) */
#define PAIRED(order, first, second, pair, pair_src)                                                 \
  {CMB_KIND_MARCH, CMB_ORDER_##order, 2, {OP_R(CMB_SRC_##first), OP_W(CMB_SRC_##second)}, 0, 0, 0, 0, 0, \
   0, 0, 0, 0, CMB_PAIR_##pair, CMB_SRC_##pair_src}

#define PAIRED_NEXT(pair)                \
  PAIRED(UP, D, ND, pair, D),            \
  PAIRED(UP, ND, D, pair, ND),           \
  PAIRED(DOWN, D, ND, pair, ND),         \
  PAIRED(DOWN, ND, D, pair, D)

#define PAIRED_PREV(pair)                \
  PAIRED(UP, D, ND, pair, ND),           \
  PAIRED(UP, ND, D, pair, D),            \
  PAIRED(DOWN, D, ND, pair, D),          \
  PAIRED(DOWN, ND, D, pair, ND)

/* Transparent March C- and March LR behind the two signature elements. A
   verify read reads an inter-word aggressor twice in its element, which
   undoes a toggling read disturb. With verify reads in the first and the
   last writing element a victim that the walk reaches before its aggressor
   sees an even number of toggles between any two of its reads, so the
   verify reads go in the two up elements instead. */
#define TRAN_MARCH_CM                                                   \
  SOLID(UP, 1, OP_R(CMB_SRC_D)),                                        \
  SOLID(DOWN, 1, OP_R(CMB_SRC_D)),                                      \
  SOLID(UP, 3, OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND), OP_R(CMB_SRC_ND)),    \
  SOLID(UP, 3, OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D), OP_R(CMB_SRC_D)),     \
  SOLID(DOWN, 2, OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)),                    \
  SOLID(DOWN, 2, OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)),                    \
  SOLID(EITHER, 1, OP_R(CMB_SRC_D))

static const struct rom_elem rom_tran_march_cm[] = {TRAN_MARCH_CM, END_ELEM};

/* Transparent uCFst loop: each iteration reads what the last one left */
static const struct rom_elem rom_tran_cm_ucfst[] = {
  TRAN_MARCH_CM,
  {CMB_KIND_MARCH, CMB_ORDER_EITHER, 5,
   {OP_R(CMB_SRC_P), OP_W(CMB_SRC_ND), OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D), OP_R(CMB_SRC_D)},
   4, CMB_BGM_LOOP, 1, 1, 0, 1, 1, CMB_LOOP_LOG2B, 1, 0, 0},
  END_ELEM,
};

static const struct rom_elem rom_tran_march_lr[] = {
  SOLID(UP, 1, OP_R(CMB_SRC_D)),
  SOLID(DOWN, 1, OP_R(CMB_SRC_D)),
  SOLID(DOWN, 2, OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)),
  SOLID(UP, 4, OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D), OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND)),
  SOLID(UP, 2, OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)),
  SOLID(UP, 4, OP_R(CMB_SRC_D), OP_W(CMB_SRC_ND), OP_R(CMB_SRC_ND), OP_W(CMB_SRC_D)),
  SOLID(EITHER, 1, OP_R(CMB_SRC_D)),
  END_ELEM,
};

static const struct rom_elem rom_two_port[] = {
  SOLID(EITHER, 1, OP_W(CMB_SRC_D)),
  PAIRED_NEXT(COL_NEXT),
  PAIRED_PREV(COL_PREV),
  PAIRED_NEXT(ROW_NEXT),
  PAIRED_PREV(ROW_PREV),
  SOLID(EITHER, 1, OP_R(CMB_SRC_D)),
  END_ELEM,
};

#define ROM(name, signatures) {name, (int)(sizeof(name) / sizeof(name[0])), signatures}

/* Indexed by program select, with the number of leading signature elements */
static const struct {
  const struct rom_elem *elems;
  int length;
  int signatures;
} rom[] = {
  {NULL, 0, 0},
  ROM(rom_mats_plus, 0),
  ROM(rom_march_cm, 0),
  ROM(rom_march_lr, 0),
  ROM(rom_lr_ucfdst, 0),
  ROM(rom_cm_ucfst, 0),
  ROM(rom_cm_rcfst, 0),
  ROM(rom_cm_crcfst, 0),
  ROM(rom_cm_ccfst, 0),
  ROM(rom_lr_crcfdst, 0),
  ROM(rom_signature, 2),
  ROM(rom_two_port, 0),
  ROM(rom_tran_march_cm, 2),
  ROM(rom_tran_march_lr, 2),
  ROM(rom_tran_cm_ucfst, 2),
};

#define ROM_PROGRAMS ((int)(sizeof(rom) / sizeof(rom[0])))

static void rom_words(const struct rom_elem *elem, int signature, uint32_t words[4])
{
  int k;

  words[0] = (uint32_t)elem->kind | (uint32_t)elem->order << 2 | (uint32_t)elem->count << 6 |
             (uint32_t)elem->set << 10 | (uint32_t)elem->bg_mode << 14 | (uint32_t)elem->bg_index << 16 |
             (uint32_t)elem->intra << 26 | (uint32_t)elem->loop_begin << 28 | (uint32_t)elem->loop_end << 29 |
             (uint32_t)elem->loop_mode << 30;
  words[1] = (uint32_t)elem->loop_count | (uint32_t)elem->invert << 24 | (uint32_t)elem->pair << 26 |
             (uint32_t)elem->pair_src << 29;
  if (signature && elem->kind == CMB_KIND_MARCH)
    words[1] |= 1u << 25;
  words[2] = 0;
  for (k = 0; k < 5; k++)
    words[2] |= elem->ops[k] << (5 * k);
  words[3] = 0;
}

void cmb_prog_clear(void)
{
  memset(prog_ram, 0, sizeof(prog_ram));
  prog_select = CMB_PROG_MARCH_CM;
  transparent = 0;
}

void cmb_prog_set_transparent(int enable) { transparent = enable != 0; }

int cmb_prog_transparent(void) { return transparent; }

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
  if (prog_select == CMB_PROG_RAM)
    return CMB_PROG_ELEMS;
  if (prog_select > 0 && prog_select < ROM_PROGRAMS)
    return rom[prog_select].length;
  return 0;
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
  elem->invert = (int)field(words, 56, 1);
  elem->signature = (int)field(words, 57, 1);
  elem->pair = (int)field(words, 58, 3);
  elem->pair_src = (int)field(words, 61, 2);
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
    else
      rom_words(&rom[prog_select].elems[index], index < rom[prog_select].signatures, words);
  } else {
    words[0] = CMB_KIND_END;
  }
  cmb_prog_decode(words, elem);
}

/* A pattern of the transparent check. The zero pattern has set 0, sets 1
   to 3 have no level, and a looped level stands at level + i in iteration i. */
struct pattern {
  int set;
  int looped;
  int level;
  int inverse;
};

static void normalize(struct pattern *p)
{
  if (p->set == 8)
    p->set = 4;
  if (p->set <= 3 || (!p->looped && p->level <= 0) || (!p->looped && p->set == 5 && p->level > 1) ||
      (!p->looped && (p->set == 6 || p->set == 9) && p->level > 3)) {
    if (p->set >= 4)
      p->set = 0;
    p->looped = 0;
    p->level = 0;
  }
}

/* P names the level below D; outside the loop's open i it stops at 0 */
static struct pattern op_pattern(const struct cmb_elem *elem, int k, int in_loop)
{
  struct pattern p;
  int src = elem->ops[k].src;

  p.set = elem->bg_set;
  p.looped = in_loop && elem->bg_mode == CMB_BGM_LOOP;
  p.level = elem->bg_index;
  p.inverse = src & 1;
  if (src >= CMB_SRC_P) {
    p.level--;
    if (!p.looped && p.level < 0)
      p.level = 0;
  }
  normalize(&p);
  return p;
}

static struct pattern at_iteration(struct pattern p, int iteration)
{
  if (p.looped) {
    p.looped = 0;
    p.level = p.level + iteration < 0 ? 0 : p.level + iteration;
    normalize(&p);
  }
  return p;
}

static struct pattern next_iteration(struct pattern p)
{
  p.level += p.looped;
  return p;
}

static int same_pattern(const struct pattern *a, const struct pattern *b)
{
  return a->set == b->set && a->looped == b->looped && a->level == b->level && a->inverse == b->inverse;
}

/* What a loop leaves on every type: a looped level must lie beyond its set's
   range for any width, and a loop of a width-dependent count may not leave a
   pattern that the count does not move. Returns 0 when refused. */
static int after_loop(const struct cmb_elem *head, struct pattern *p)
{
  if (head->loop_mode == CMB_LOOP_FIXED) {
    *p = at_iteration(*p, head->loop_count - 1);
    return 1;
  }
  if (!p->looped)
    return p->set == 0;
  if (p->level + head->loop_count < 2)
    return 0;
  if ((head->loop_mode == CMB_LOOP_LOG2B && p->set == 4) || (head->loop_mode == CMB_LOOP_B && p->set == 7)) {
    p->set = 0;
    p->looped = 0;
    p->level = 0;
    return 1;
  }
  return 0;
}

static int org_takes_part(const struct cmb_elem *elem, int org)
{
  int excluded = (elem->intra == 1 && org == CMB_ORG_SUBARRAY) || (elem->intra == 2 && org != CMB_ORG_ADJACENT);

  return excluded == elem->invert;
}

#define ORGS 3

/* Kept pattern per organization, and the loop body's first reads and writes */
struct tran_state {
  struct pattern kept[ORGS];
  struct pattern body_first[ORGS];
  int body_seen[ORGS];
  int body_wrote[ORGS];
  struct cmb_elem head;
  struct cmb_elem first_march;
  int have_first;
  int marches;
  int orders_seen;
};

static void tran_begin(struct tran_state *state) { memset(state, 0, sizeof(*state)); }

static int tran_solid(const struct tran_state *state)
{
  int org;

  for (org = 0; org < ORGS; org++)
    if (state->kept[org].set != 0 || state->kept[org].inverse)
      return 0;
  return 1;
}

/* The rules of a transparent program on one march element. Returns 1 when
   the element is refused. */
static int tran_refuses(struct tran_state *state, const struct cmb_elem *elem, int in_loop)
{
  int k, org, last_write = -1, order = elem->order == CMB_ORDER_DOWN;

  for (k = 0; k < elem->op_count; k++) {
    if (elem->ops[k].mask)
      return 1;
    if (elem->ops[k].write)
      last_write = k;
  }
  if (elem->complement || elem->pair != CMB_PAIR_OFF || elem->bg_mode == CMB_BGM_LAST)
    return 1;
  if (state->have_first && elem->walk != state->first_march.walk)
    return 1;
  if (!state->have_first) {
    state->first_march = *elem;
    state->have_first = 1;
  }

  if (elem->signature) {
    if (state->marches || elem->loop_begin || elem->loop_end || elem->bg_set != 0)
      return 1;
    for (k = 0; k < elem->op_count; k++)
      if (elem->ops[k].src != CMB_SRC_D)
        return 1;
    state->orders_seen |= 1 << order;
    return 0;
  }
  state->marches++;
  if (!(state->orders_seen >> order & 1))
    return 1;

  if (elem->loop_begin) {
    state->head = *elem;
    memset(state->body_seen, 0, sizeof(state->body_seen));
    memset(state->body_wrote, 0, sizeof(state->body_wrote));
  }
  for (org = 0; org < ORGS; org++) {
    struct pattern read;

    if (!org_takes_part(elem, org))
      continue;
    if (elem->ops[0].write)
      return 1;
    read = op_pattern(elem, 0, in_loop);
    if (in_loop && !state->body_seen[org]) {
      struct pattern first = at_iteration(read, 0);

      if (!same_pattern(&first, &state->kept[org]))
        return 1;
      state->body_seen[org] = 1;
      state->body_first[org] = read;
    } else if (!same_pattern(&read, &state->kept[org])) {
      return 1;
    }
    if (last_write >= 0) {
      state->kept[org] = op_pattern(elem, last_write, in_loop);
      state->body_wrote[org] |= in_loop;
    }
  }

  if (in_loop && elem->loop_end)
    for (org = 0; org < ORGS; org++) {
      struct pattern next;

      if (!state->body_seen[org])
        continue;
      next = next_iteration(state->body_first[org]);
      if (!same_pattern(&next, &state->kept[org]))
        return 1;
      if (state->body_wrote[org] && !after_loop(&state->head, &state->kept[org]))
        return 1;
    }
  return 0;
}

/* Index of the first element that START refuses, the program's length when
   no END is found, or -1 for an accepted program. Loop marks are read on
   march elements only; a delay takes kind, shift and count. */
int cmb_prog_refused_at(void)
{
  struct cmb_elem elem;
  struct tran_state state;
  int length = cmb_prog_length();
  int in_loop = 0;
  int e, k;

  tran_begin(&state);
  for (e = 0; e < length; e++) {
    cmb_prog_element(e, &elem);
    if (elem.kind == CMB_KIND_RSVD)
      return e;
    if (elem.kind == CMB_KIND_END)
      return in_loop || (transparent && !tran_solid(&state)) ? e : -1;
    if (elem.kind != CMB_KIND_MARCH)
      continue;

    if (elem.order == CMB_ORDER_RSVD || elem.bg_mode == CMB_BGM_RSVD || elem.intra == 3 ||
        elem.loop_mode == CMB_LOOP_RSVD)
      return e;
    if (elem.bg_set > 9)
      return e;
    if (elem.op_count == 0 || elem.op_count > CMB_MAX_OPS)
      return e;
    if (elem.signature)
      for (k = 0; k < elem.op_count; k++)
        if (elem.ops[k].write || elem.ops[k].hammer || elem.ops[k].mask)
          return e;

    /* Paired reads */
    if (elem.pair >= CMB_PAIR_RELATIONS)
      return e;
    if (elem.pair != CMB_PAIR_OFF) {
      if (elem.complement || elem.signature)
        return e;
      for (k = 0; k < elem.op_count; k++)
        if (elem.ops[k].write && elem.ops[k].mask)
          return e;
    }

    if (elem.loop_begin) {
      if (in_loop)
        return e;
      if (elem.loop_mode == CMB_LOOP_FIXED && elem.loop_count == 0)
        return e;
      in_loop = 1;
    }
    if (transparent && tran_refuses(&state, &elem, in_loop))
      return e;
    if (elem.loop_end) {
      if (!in_loop)
        return e;
      in_loop = 0;
    }
  }
  return length;
}

int cmb_prog_check(void) { return cmb_prog_refused_at() >= 0; }

int cmb_model_check_program(void) { return cmb_prog_check(); }

int cmb_model_refused_element(void) { return cmb_prog_refused_at(); }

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
