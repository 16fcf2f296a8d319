/* Faulty memory: word storage with the memory's fault list applied at each access */
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

#define MAX_EFFECTS 64

struct effect {
  int address;
  int bit;
  int value;
};

static int is_coupling(int kind)
{
  return kind == CMB_FAULT_STATE_CPL || kind == CMB_FAULT_IDEM_CPL || kind == CMB_FAULT_DISTURB_CPL;
}

static int is_decoder(int kind)
{
  return kind == CMB_FAULT_ADDR_NONE || kind == CMB_FAULT_ADDR_MULTI || kind == CMB_FAULT_ADDR_ALIAS;
}

static int in_range(int value, int low, int high) { return value >= low && value <= high; }

int cmb_is_rom_fault(int kind) { return kind >= CMB_FAULT_ROM_BIT && kind <= CMB_FAULT_ROM_PREVIOUS; }

int cmb_is_pair_fault(int kind) { return kind >= CMB_FAULT_PAIR_READ && kind <= CMB_FAULT_PAIR_WRITE; }

int cmb_fault_check(const struct cmb_type *type, const struct cmb_fault *fault)
{
  int last_addr = type->depth - 1;
  int last_bit = type->width - 1;

  /* ROM kinds on ROM types only, and SRAM kinds never on them */
  if (cmb_is_rom_fault(fault->kind) != (type->kind == CMB_MEM_ROM))
    return 0;
  if (cmb_is_pair_fault(fault->kind))
    return type->kind == CMB_MEM_1R1W && in_range(fault->addr, 0, last_addr) && in_range(fault->bit, 0, last_bit) &&
           in_range(fault->value, 0, fault->kind == CMB_FAULT_PAIR_WRITE ? 1 : 3) &&
           in_range(fault->param, CMB_PAIR_COL_NEXT, CMB_PAIR_ROW_PREV);
  if (fault->kind == CMB_FAULT_ROM_COLUMN)
    return in_range(fault->addr, 0, type->mux - 1) && in_range(fault->bit, 0, last_bit) &&
           in_range(fault->value, 0, 1);
  if (!in_range(fault->addr, 0, last_addr))
    return 0;

  switch (fault->kind) {
  case CMB_FAULT_ROM_BIT:
    return in_range(fault->bit, 0, last_bit) && in_range(fault->value, 0, 1);
  case CMB_FAULT_ROM_DECODER:
    return in_range(fault->aggr_addr, 0, last_addr) && fault->aggr_addr != fault->addr &&
           in_range(fault->value, 0, 2);
  case CMB_FAULT_ROM_PREVIOUS:
    return in_range(fault->aggr_addr, 0, last_addr) && fault->aggr_addr != fault->addr;
  case CMB_FAULT_STUCK_AT:
  case CMB_FAULT_TRANSITION:
    return in_range(fault->bit, 0, last_bit) && in_range(fault->value, 0, 1);
  case CMB_FAULT_ADDR_NONE:
    return in_range(fault->value, 0, 1);
  case CMB_FAULT_ADDR_MULTI:
    return in_range(fault->aggr_addr, 0, last_addr) && fault->aggr_addr != fault->addr &&
           in_range(fault->value, 0, 1);
  case CMB_FAULT_ADDR_ALIAS:
    return in_range(fault->aggr_addr, 0, last_addr) && fault->aggr_addr != fault->addr;
  case CMB_FAULT_STATE_CPL:
  case CMB_FAULT_IDEM_CPL:
  case CMB_FAULT_DISTURB_CPL:
    if (!in_range(fault->bit, 0, last_bit) || !in_range(fault->aggr_addr, 0, last_addr) ||
        !in_range(fault->aggr_bit, 0, last_bit))
      return 0;
    if (fault->aggr_addr == fault->addr && fault->aggr_bit == fault->bit)
      return 0;
    if (!in_range(fault->param, 0, fault->kind == CMB_FAULT_DISTURB_CPL ? 5 : 1))
      return 0;
    return in_range(fault->value, 0, fault->kind == CMB_FAULT_STATE_CPL ? 1 : 2);
  case CMB_FAULT_CR_STATE:
    return in_range(fault->bit, 1, last_bit - 1) && in_range(fault->value, 0, 1) && in_range(fault->param, 0, 3);
  case CMB_FAULT_CR_DISTURB:
    return in_range(fault->bit, 1, last_bit - 1) && in_range(fault->value, 0, 2) && in_range(fault->param, 0, 7);
  case CMB_FAULT_C_STATE:
    return last_bit >= 1 && in_range(fault->bit, 0, last_bit) && in_range(fault->value, 0, 1) &&
           in_range(fault->param, 0, 1);
  case CMB_FAULT_READ_DISTURB:
    return in_range(fault->bit, 0, last_bit) && in_range(fault->value, 0, 2) && in_range(fault->param, 0, 1);
  case CMB_FAULT_RETENTION:
    return in_range(fault->bit, 0, last_bit) && in_range(fault->value, 0, 1) && fault->param >= 1;
  default:
    return 0;
  }
}

uint64_t cmb_random_next(uint64_t *state)
{
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);

  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static int pick(uint64_t *state, int range) { return (int)(cmb_random_next(state) % (uint64_t)range); }

/* Half of the random couplings and decoder faults stay within one word or its neighbourhood */
void cmb_fault_random(const struct cmb_type *type, int kind, uint64_t *state, struct cmb_fault *fault)
{
  memset(fault, 0, sizeof(*fault));
  fault->kind = kind;
  fault->addr = pick(state, type->depth);
  fault->bit = pick(state, type->width);
  fault->value = pick(state, 2);

  if (kind == CMB_FAULT_ROM_COLUMN) {
    fault->addr = pick(state, type->mux);
  } else if (kind == CMB_FAULT_ROM_DECODER || kind == CMB_FAULT_ROM_PREVIOUS) {
    do
      fault->aggr_addr = pick(state, type->depth);
    while (fault->aggr_addr == fault->addr);
    fault->value = kind == CMB_FAULT_ROM_DECODER ? pick(state, 3) : 0;
  } else if (is_decoder(kind)) {
    do
      fault->aggr_addr = pick(state, type->depth);
    while (fault->aggr_addr == fault->addr);
  } else if (is_coupling(kind)) {
    do {
      fault->aggr_addr = pick(state, 2) ? fault->addr : pick(state, type->depth);
      fault->aggr_bit = pick(state, type->width);
    } while (fault->aggr_addr == fault->addr && fault->aggr_bit == fault->bit);
    fault->param = pick(state, 2);
    if (kind == CMB_FAULT_DISTURB_CPL)
      fault->value = pick(state, 3);
  } else if (kind == CMB_FAULT_READ_DISTURB) {
    fault->value = pick(state, 3);
    fault->param = pick(state, 2);
  } else if (kind == CMB_FAULT_RETENTION) {
    fault->param = type->depth * (1 + pick(state, 64));
  } else if (kind == CMB_FAULT_CR_STATE || kind == CMB_FAULT_CR_DISTURB) {
    fault->bit = 1 + pick(state, type->width - 2);
    fault->param = pick(state, kind == CMB_FAULT_CR_STATE ? 4 : 8);
    if (kind == CMB_FAULT_CR_DISTURB)
      fault->value = pick(state, 3);
  } else if (kind == CMB_FAULT_C_STATE) {
    fault->param = pick(state, 2);
  } else if (cmb_is_pair_fault(kind)) {
    fault->value = pick(state, kind == CMB_FAULT_PAIR_WRITE ? 2 : 4);
    fault->param = CMB_PAIR_COL_NEXT + pick(state, 4);
  }
}

/* Fault index by cell: every fault is linked from each word it touches */
static void add_link(struct cmb_fmem *mem, int address, int fault)
{
  mem->link_fault[mem->links] = fault;
  mem->link_next[mem->links] = mem->head[address];
  mem->head[address] = mem->links++;
}

static void settle_word(struct cmb_fmem *mem, int address);

static void build_index(struct cmb_fmem *mem)
{
  int count = mem->faults ? mem->faults->count : 0;
  int f;

  free(mem->link_next);
  free(mem->link_fault);
  mem->link_next = (int *)malloc((size_t)(2 * count + 1) * sizeof(int));
  mem->link_fault = (int *)malloc((size_t)(2 * count + 1) * sizeof(int));
  mem->last_write = (long long *)realloc(mem->last_write, (size_t)(count + 1) * sizeof(long long));
  mem->written = (uint8_t *)realloc(mem->written, (size_t)(count + 1));
  for (f = mem->indexed; f < count; f++) {
    mem->last_write[f] = 0;
    mem->written[f] = 0;
  }
  memset(mem->head, -1, (size_t)mem->depth * sizeof(int));
  mem->links = 0;
  for (f = 0; f < count; f++) {
    const struct cmb_fault *fault = &mem->faults->item[f];

    add_link(mem, fault->addr, f);
    if ((is_coupling(fault->kind) || fault->kind == CMB_FAULT_ADDR_MULTI || fault->kind == CMB_FAULT_ADDR_ALIAS) &&
        fault->aggr_addr != fault->addr)
      add_link(mem, fault->aggr_addr, f);
  }
  mem->indexed = count;
}

static void refresh(struct cmb_fmem *mem)
{
  int address;

  if (mem->faults && mem->indexed != mem->faults->count) {
    build_index(mem);
    for (address = 0; address < mem->depth; address++)
      if (mem->head[address] >= 0)
        settle_word(mem, address);
  }
}

void cmb_fmem_init(struct cmb_fmem *mem, int type, const struct cmb_fault_list *faults)
{
  memset(mem, 0, sizeof(*mem));
  mem->type = type;
  mem->depth = cmb_types[type].depth;
  mem->width = cmb_types[type].width;
  mem->faults = faults;
  mem->cells = (cmb_word *)malloc((size_t)mem->depth * sizeof(cmb_word));
  mem->head = (int *)malloc((size_t)mem->depth * sizeof(int));
  cmb_fmem_clear(mem);
}

void cmb_fmem_free(struct cmb_fmem *mem)
{
  free(mem->cells);
  free(mem->head);
  free(mem->link_next);
  free(mem->link_fault);
  free(mem->last_write);
  free(mem->written);
  memset(mem, 0, sizeof(*mem));
}

/* A ROM's storage holds its content, zeros until content is given */
void cmb_fmem_set_content(struct cmb_fmem *mem, const cmb_word *content)
{
  mem->content = content;
  cmb_fmem_clear(mem);
}

/* One word of the start content, loaded into the cells as they stand with
   the state conditions applied again; a later clear returns to it */
void cmb_fmem_start_word(struct cmb_fmem *mem, const cmb_word *content, int address)
{
  mem->content = content;
  if (address < 0 || address >= mem->depth)
    return;
  refresh(mem);
  mem->cells[address] = content[address];
  settle_word(mem, address);
}

void cmb_fmem_clear(struct cmb_fmem *mem)
{
  int address;

  mem->previous = -1;
  mem->pair_cycle = -1;
  if (mem->content)
    memcpy(mem->cells, mem->content, (size_t)mem->depth * sizeof(cmb_word));
  else
    memset(mem->cells, 0, (size_t)mem->depth * sizeof(cmb_word));
  mem->indexed = 0;
  build_index(mem);
  for (address = 0; address < mem->depth; address++)
    if (mem->head[address] >= 0)
      settle_word(mem, address);
}

/* Read and write of one cycle on the two ports; both accesses of that cycle look it up */
void cmb_fmem_pair(struct cmb_fmem *mem, int read_address, int write_address, const cmb_word *data, uint32_t mask,
                   long long cycle)
{
  mem->pair_cycle = cycle;
  mem->pair_read = read_address;
  mem->pair_write = write_address;
  mem->pair_data = *data;
  cmb_mask_bits(&cmb_types[mem->type], mask, &mem->pair_bits);
}

static int cell(const struct cmb_fmem *mem, int address, int bit)
{
  return cmb_word_bit(&mem->cells[address], bit);
}

static void set_cell(struct cmb_fmem *mem, int address, int bit, int value)
{
  cmb_word_set_bit(&mem->cells[address], bit, value);
}

/* Every bit of the word other than the victim holds value */
static int others_hold(const struct cmb_fmem *mem, int address, int victim, int value)
{
  int i;

  for (i = 0; i < mem->width; i++)
    if (i != victim && cell(mem, address, i) != value)
      return 0;
  return 1;
}

/* State couplings and stuck-at are conditions, so they are applied again after every change */
static void settle_word(struct cmb_fmem *mem, int address)
{
  int link_index;

  for (link_index = mem->head[address]; link_index >= 0; link_index = mem->link_next[link_index]) {
    const struct cmb_fault *fault = &mem->faults->item[mem->link_fault[link_index]];
    int a = fault->addr;

    if (fault->kind == CMB_FAULT_STATE_CPL && cell(mem, fault->aggr_addr, fault->aggr_bit) == fault->param)
      set_cell(mem, a, fault->bit, fault->value);
    if (fault->kind == CMB_FAULT_CR_STATE && cell(mem, a, fault->bit - 1) == (fault->param & 1) &&
        cell(mem, a, fault->bit + 1) == (fault->param >> 1))
      set_cell(mem, a, fault->bit, fault->value);
    if (fault->kind == CMB_FAULT_C_STATE && others_hold(mem, a, fault->bit, fault->param))
      set_cell(mem, a, fault->bit, fault->value);
  }
  for (link_index = mem->head[address]; link_index >= 0; link_index = mem->link_next[link_index]) {
    const struct cmb_fault *fault = &mem->faults->item[mem->link_fault[link_index]];

    if (fault->kind == CMB_FAULT_STUCK_AT)
      set_cell(mem, fault->addr, fault->bit, fault->value);
  }
}

static void decay(struct cmb_fmem *mem, int address, long long cycle)
{
  int link_index;

  for (link_index = mem->head[address]; link_index >= 0; link_index = mem->link_next[link_index]) {
    int f = mem->link_fault[link_index];
    const struct cmb_fault *fault = &mem->faults->item[f];

    if (fault->kind == CMB_FAULT_RETENTION && mem->written[f] && cycle - mem->last_write[f] > fault->param)
      set_cell(mem, fault->addr, fault->bit, fault->value);
  }
}

/* Cells that a pin address reaches; the first decoder fault on the address decides */
static int targets(const struct cmb_fmem *mem, int address, int cells[2], const struct cmb_fault **decoder)
{
  int link_index;

  *decoder = NULL;
  for (link_index = mem->head[address]; link_index >= 0; link_index = mem->link_next[link_index]) {
    const struct cmb_fault *fault = &mem->faults->item[mem->link_fault[link_index]];

    if (is_decoder(fault->kind) && fault->addr == address) {
      *decoder = fault;
      break;
    }
  }
  cells[0] = address;
  if (!*decoder)
    return 1;
  if ((*decoder)->kind == CMB_FAULT_ADDR_NONE)
    return 0;
  if ((*decoder)->kind == CMB_FAULT_ADDR_ALIAS) {
    cells[0] = (*decoder)->aggr_addr;
    return 1;
  }
  cells[1] = (*decoder)->aggr_addr;
  return 2;
}

static void apply_effects(struct cmb_fmem *mem, const struct effect *effects, int count)
{
  int i;

  for (i = 0; i < count; i++) {
    int value = effects[i].value;

    if (value == 2)
      value = !cell(mem, effects[i].address, effects[i].bit);
    set_cell(mem, effects[i].address, effects[i].bit, value);
  }
  for (i = 0; i < count; i++)
    settle_word(mem, effects[i].address);
}

/* Disturb sensitization by an op (0 read, 1 write) that leaves or finds the word as data */
static int disturbs(const struct cmb_fault *fault, int write, const cmb_word *data, const cmb_word *enabled)
{
  int op, x, y;

  if (fault->kind == CMB_FAULT_DISTURB_CPL) {
    if (write && !cmb_word_bit(enabled, fault->aggr_bit))
      return 0;
    if (fault->param < 2)
      return fault->param == write;
    op = (fault->param - 2) >> 1;
    x = (fault->param - 2) & 1;
    return op == write && cmb_word_bit(data, fault->aggr_bit) == x;
  }
  if (fault->kind == CMB_FAULT_CR_DISTURB) {
    if (write && (!cmb_word_bit(enabled, fault->bit - 1) || !cmb_word_bit(enabled, fault->bit + 1)))
      return 0;
    op = fault->param >> 2;
    x = fault->param & 1;
    y = (fault->param >> 1) & 1;
    return op == write && cmb_word_bit(data, fault->bit - 1) == x && cmb_word_bit(data, fault->bit + 1) == y;
  }
  return 0;
}

static void add_effect(struct effect *effects, int *count, const struct cmb_fault *fault)
{
  if (*count < MAX_EFFECTS) {
    effects[*count].address = fault->addr;
    effects[*count].bit = fault->bit;
    effects[*count].value = fault->value;
    (*count)++;
  }
}

void cmb_fmem_write(struct cmb_fmem *mem, int address, const cmb_word *data, uint32_t mask, long long cycle)
{
  cmb_word bits;

  cmb_mask_bits(&cmb_types[mem->type], mask, &bits);
  cmb_fmem_write_bits(mem, address, data, &bits, cycle);
}

/* Only the bits set in bits are written; the others are not accessed at all */
void cmb_fmem_write_bits(struct cmb_fmem *mem, int address, const cmb_word *data, const cmb_word *enables,
                         long long cycle)
{
  const struct cmb_fault *decoder;
  struct effect effects[MAX_EFFECTS];
  int cells[2], ncells, n, i, effect_count = 0;
  cmb_word bits = *enables;

  if (address < 0 || address >= mem->depth || cmb_types[mem->type].kind == CMB_MEM_ROM)
    return;
  refresh(mem);
  ncells = targets(mem, address, cells, &decoder);

  for (n = 0; n < ncells; n++) {
    int w = cells[n];
    int link_index;
    cmb_word old, next;

    decay(mem, w, cycle);
    old = mem->cells[w];
    for (i = 0; i < CMB_DATA_WORDS; i++)
      next.w[i] = (old.w[i] & ~bits.w[i]) | (data->w[i] & bits.w[i]);

    for (link_index = mem->head[w]; link_index >= 0; link_index = mem->link_next[link_index]) {
      const struct cmb_fault *fault = &mem->faults->item[mem->link_fault[link_index]];

      if (fault->addr != w)
        continue;
      if (fault->kind == CMB_FAULT_STUCK_AT)
        cmb_word_set_bit(&next, fault->bit, fault->value);
      if (fault->kind == CMB_FAULT_TRANSITION && cmb_word_bit(&old, fault->bit) != fault->value &&
          cmb_word_bit(&next, fault->bit) == fault->value)
        cmb_word_set_bit(&next, fault->bit, !fault->value);
      if (fault->kind == CMB_FAULT_PAIR_WRITE && cmb_word_bit(&old, fault->bit) != fault->value &&
          cmb_word_bit(&next, fault->bit) == fault->value && mem->pair_cycle == cycle &&
          mem->pair_write == address &&
          cmb_neighbour_address(&cmb_types[mem->type], fault->param, w) == mem->pair_read)
        cmb_word_set_bit(&next, fault->bit, !fault->value);
    }
    mem->cells[w] = next;

    for (link_index = mem->head[w]; link_index >= 0; link_index = mem->link_next[link_index]) {
      int f = mem->link_fault[link_index];
      const struct cmb_fault *fault = &mem->faults->item[f];

      if (fault->kind == CMB_FAULT_RETENTION && fault->addr == w && cmb_word_bit(&bits, fault->bit)) {
        mem->last_write[f] = cycle;
        mem->written[f] = 1;
      }
      if (fault->kind == CMB_FAULT_CR_DISTURB && fault->addr == w && disturbs(fault, 1, &next, &bits))
        add_effect(effects, &effect_count, fault);
      if (!is_coupling(fault->kind) || fault->aggr_addr != w || !cmb_word_bit(&bits, fault->aggr_bit))
        continue;
      if (fault->kind == CMB_FAULT_IDEM_CPL && cmb_word_bit(&old, fault->aggr_bit) != fault->param &&
          cmb_word_bit(&next, fault->aggr_bit) == fault->param)
        add_effect(effects, &effect_count, fault);
      if (fault->kind == CMB_FAULT_DISTURB_CPL && disturbs(fault, 1, &next, &bits))
        add_effect(effects, &effect_count, fault);
    }
  }

  for (n = 0; n < ncells; n++)
    settle_word(mem, cells[n]);
  apply_effects(mem, effects, effect_count);
}

void cmb_fmem_read(struct cmb_fmem *mem, int address, cmb_word *data, long long cycle)
{
  cmb_word all;

  cmb_word_ones(&all, cmb_types[mem->type].width);
  cmb_fmem_read_bits(mem, address, data, &all, cycle);
}

/* The cells of a word as they stand. No decoder fault, disturb or decay acts,
   so a decoder fault cannot hide what the word holds. */
void cmb_fmem_peek(struct cmb_fmem *mem, int address, cmb_word *data)
{
  cmb_word_zero(data);
  if (address < 0 || address >= mem->depth)
    return;
  refresh(mem);
  *data = mem->cells[address];
}

/* ROM word w as the array holds it, with its stuck bits and stuck columns */
static void rom_word(const struct cmb_fmem *mem, int w, cmb_word *data)
{
  const struct cmb_type *type = &cmb_types[mem->type];
  int count = mem->faults ? mem->faults->count : 0;
  int f, row, column;

  *data = mem->cells[w];
  cmb_coord_of(type, w, &row, &column);
  for (f = 0; f < count; f++) {
    const struct cmb_fault *fault = &mem->faults->item[f];

    if ((fault->kind == CMB_FAULT_ROM_BIT && fault->addr == w) ||
        (fault->kind == CMB_FAULT_ROM_COLUMN && fault->addr == column))
      cmb_word_set_bit(data, fault->bit, fault->value);
  }
}

/* The first previous-address fault that matches decides, then the first decoder fault of the address */
static void rom_read(struct cmb_fmem *mem, int address, cmb_word *data)
{
  int count = mem->faults ? mem->faults->count : 0;
  int previous = mem->previous;
  int f, i;

  mem->previous = address;
  for (f = 0; f < count; f++) {
    const struct cmb_fault *fault = &mem->faults->item[f];

    if (fault->kind == CMB_FAULT_ROM_PREVIOUS && fault->addr == address && fault->aggr_addr == previous) {
      rom_word(mem, previous, data);
      return;
    }
  }
  for (f = 0; f < count; f++) {
    const struct cmb_fault *fault = &mem->faults->item[f];
    cmb_word other;

    if (fault->kind != CMB_FAULT_ROM_DECODER || fault->addr != address)
      continue;
    rom_word(mem, fault->aggr_addr, &other);
    if (fault->value == 0) {
      *data = other;
      return;
    }
    rom_word(mem, address, data);
    for (i = 0; i < CMB_DATA_WORDS; i++)
      data->w[i] = fault->value == 1 ? data->w[i] & other.w[i] : data->w[i] | other.w[i];
    return;
  }
  rom_word(mem, address, data);
}

/* A read of the pin address beside a write whose neighbour at the fault's relation is the victim */
static int beside_write(const struct cmb_fmem *mem, int address, const struct cmb_fault *fault, long long cycle)
{
  return mem->pair_cycle == cycle && mem->pair_read == address &&
         cmb_neighbour_address(&cmb_types[mem->type], fault->param, mem->pair_write) == fault->addr &&
         cmb_word_bit(&mem->pair_bits, fault->bit) && cmb_word_bit(&mem->pair_data, fault->bit) == (fault->value & 1);
}

/* Bits not set in enables are not sensed: they read 0, and neither a read
   disturb on them nor a disturb coupling with them as aggressor fires */
void cmb_fmem_read_bits(struct cmb_fmem *mem, int address, cmb_word *data, const cmb_word *enables,
                        long long cycle)
{
  const struct cmb_fault *decoder;
  struct effect effects[MAX_EFFECTS];
  int cells[2], ncells, n, i, effect_count = 0;
  cmb_word seen[2];

  cmb_word_zero(data);
  if (address < 0 || address >= mem->depth)
    return;
  if (cmb_types[mem->type].kind == CMB_MEM_ROM) {
    rom_read(mem, address, data);
    for (i = 0; i < CMB_DATA_WORDS; i++)
      data->w[i] &= enables->w[i];
    return;
  }
  refresh(mem);
  ncells = targets(mem, address, cells, &decoder);
  if (ncells == 0) {
    cmb_word_ones(data, decoder->value ? mem->width : 0);
    for (i = 0; i < CMB_DATA_WORDS; i++)
      data->w[i] &= enables->w[i];
    return;
  }

  for (n = 0; n < ncells; n++) {
    int w = cells[n];
    int link_index;
    cmb_word held;

    decay(mem, w, cycle);
    seen[n] = mem->cells[w];
    held = seen[n];

    for (link_index = mem->head[w]; link_index >= 0; link_index = mem->link_next[link_index]) {
      const struct cmb_fault *fault = &mem->faults->item[mem->link_fault[link_index]];

      if (fault->kind == CMB_FAULT_READ_DISTURB && fault->addr == w && cmb_word_bit(enables, fault->bit)) {
        int held = cell(mem, w, fault->bit);

        if (fault->value == 2 || held == fault->value) {
          set_cell(mem, w, fault->bit, !held);
          if (!fault->param)
            cmb_word_set_bit(&seen[n], fault->bit, !held);
        }
      }
      if ((fault->kind == CMB_FAULT_PAIR_READ || fault->kind == CMB_FAULT_PAIR_READ_FLIP) && fault->addr == w &&
          cmb_word_bit(enables, fault->bit) && cell(mem, w, fault->bit) == fault->value >> 1 &&
          beside_write(mem, address, fault, cycle)) {
        cmb_word_set_bit(&seen[n], fault->bit, !(fault->value >> 1));
        if (fault->kind == CMB_FAULT_PAIR_READ_FLIP)
          set_cell(mem, w, fault->bit, !(fault->value >> 1));
      }
      if (fault->kind == CMB_FAULT_DISTURB_CPL && fault->aggr_addr == w && cmb_word_bit(enables, fault->aggr_bit) &&
          disturbs(fault, 0, &held, &held))
        add_effect(effects, &effect_count, fault);
      if (fault->kind == CMB_FAULT_CR_DISTURB && fault->addr == w && cmb_word_bit(enables, fault->bit - 1) &&
          cmb_word_bit(enables, fault->bit + 1) && disturbs(fault, 0, &held, &held))
        add_effect(effects, &effect_count, fault);
    }
  }

  *data = seen[0];
  if (ncells == 2)
    for (i = 0; i < CMB_DATA_WORDS; i++)
      data->w[i] = decoder->value ? seen[0].w[i] | seen[1].w[i] : seen[0].w[i] & seen[1].w[i];
  for (i = 0; i < CMB_DATA_WORDS; i++)
    data->w[i] &= enables->w[i];

  for (n = 0; n < ncells; n++)
    settle_word(mem, cells[n]);
  apply_effects(mem, effects, effect_count);
}
