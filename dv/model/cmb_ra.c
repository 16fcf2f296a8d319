/* Redundancy analysis: the RA's solution, the repairability searches and random fault maps */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

#define RA_SLOTS     256
#define RA_MAX_SUBS  15
#define RA_MAX_KINDS (CMB_MAX_SPARE_ROWS + CMB_MAX_SPARE_COLS)
#define RA_ROW_WORDS (CMB_DATA_BITS / 64)

enum { KIND_ROW = 0, KIND_COL = 1 };

/* Register layout */
void cmb_repair_from_sv(struct cmb_repair *repair, const svBitVecVal *in)
{
  int k;

  memset(repair, 0, sizeof(*repair));
  for (k = 0; k < CMB_MAX_SPARE_COLS; k++) {
    int low = 10 * k;
    unsigned field = 0;
    int b;

    for (b = 0; b < 10; b++)
      field |= ((in[(low + b) >> 5] >> ((low + b) & 31)) & 1u) << b;
    repair->col[k].addr = (int)(field & 0xffu);
    repair->col[k].enable = (int)((field >> 8) & 1u);
    repair->col[k].retired = (int)((field >> 9) & 1u);
  }
  for (k = 0; k < CMB_MAX_SPARE_ROWS; k++) {
    int low = 20 + 12 * k;
    unsigned field = 0;
    int b;

    for (b = 0; b < 12; b++)
      field |= ((in[(low + b) >> 5] >> ((low + b) & 31)) & 1u) << b;
    repair->row[k].addr = (int)(field & 0x3ffu);
    repair->row[k].enable = (int)((field >> 10) & 1u);
    repair->row[k].retired = (int)((field >> 11) & 1u);
  }
}

static void put_bits(svBitVecVal *out, int low, int width, unsigned value)
{
  int b;

  for (b = 0; b < width; b++) {
    int bit = low + b;

    if ((value >> b) & 1u)
      out[bit >> 5] |= 1u << (bit & 31);
    else
      out[bit >> 5] &= ~(1u << (bit & 31));
  }
}

void cmb_repair_to_sv(const struct cmb_repair *repair, svBitVecVal *out)
{
  int k;

  out[0] = out[1] = out[2] = 0;
  for (k = 0; k < CMB_MAX_SPARE_COLS; k++)
    put_bits(out, 10 * k, 10,
             (unsigned)repair->col[k].addr | (unsigned)repair->col[k].enable << 8 |
                 (unsigned)repair->col[k].retired << 9);
  for (k = 0; k < CMB_MAX_SPARE_ROWS; k++)
    put_bits(out, 20 + 12 * k, 12,
             (unsigned)repair->row[k].addr | (unsigned)repair->row[k].enable << 10 |
                 (unsigned)repair->row[k].retired << 11);
}

static int spare_used(const struct cmb_spare *spare) { return spare->enable || spare->retired; }

/* The enabled spare that serves an address; the higher-numbered one wins */
int cmb_repair_row_winner(const struct cmb_repair *repair, int spares, int row)
{
  int k;

  for (k = spares - 1; k >= 0; k--)
    if (repair->row[k].enable && repair->row[k].addr == row)
      return k;
  return -1;
}

int cmb_repair_col_winner(const struct cmb_repair *repair, int spares, int io)
{
  int k;

  for (k = spares - 1; k >= 0; k--)
    if (repair->col[k].enable && repair->col[k].addr == io)
      return k;
  return -1;
}

/* Orderings of spare kinds, rows before columns at each position */
static int orderings(int rows, int cols, uint8_t order[RA_MAX_SUBS][RA_MAX_KINDS])
{
  int total = rows + cols;
  int count = 0;
  int mask;

  for (mask = 0; mask < (1 << total); mask++) {
    int ones = 0;
    int k;

    for (k = 0; k < total; k++)
      ones += (mask >> k) & 1;
    if (ones != cols)
      continue;
    for (k = 0; k < total; k++)
      order[count][k] = (uint8_t)((mask >> (total - 1 - k)) & 1);
    count++;
  }
  return count;
}

static int word_nonzero(const cmb_word *word)
{
  int i;

  for (i = 0; i < CMB_DATA_WORDS; i++)
    if (word->w[i])
      return 1;
  return 0;
}

/* RA prediction */
struct ra_sub {
  int alive;
  int new_rows;
  int new_cols;
  int row_addr[CMB_MAX_SPARE_ROWS];
  int col_addr[CMB_MAX_SPARE_COLS];
};

struct ra_slot {
  int active;
  int type;
  struct cmb_repair live;
  int free_rows;
  int free_cols;
  int subs;
  uint8_t order[RA_MAX_SUBS][RA_MAX_KINDS];
  struct ra_sub sub[RA_MAX_SUBS];
  uint64_t *fail_bits;
  int *fail_rows;
  int fail_row_count;
  long long fails;
};

/* The testbench's slots, then CMB_RA_PREDICT_SLOT for the repair-pass prediction */
static struct ra_slot ra_slots[RA_SLOTS + 1];

static struct ra_slot *slot_of(int slot)
{
  if (slot < 0 || slot > CMB_RA_PREDICT_SLOT)
    return NULL;
  return &ra_slots[slot];
}

static int sub_has_row(const struct ra_sub *sub, int row)
{
  int k;

  for (k = 0; k < sub->new_rows; k++)
    if (sub->row_addr[k] == row)
      return 1;
  return 0;
}

static int sub_has_col(const struct ra_sub *sub, int io)
{
  int k;

  for (k = 0; k < sub->new_cols; k++)
    if (sub->col_addr[k] == io)
      return 1;
  return 0;
}

/* Position of the n-th letter of a kind in an order word, or past the end */
static int letter_position(const uint8_t *order, int length, int kind, int n)
{
  int k;

  for (k = 0; k < length; k++)
    if (order[k] == kind && --n == 0)
      return k;
  return length;
}

/* Next kind by the order word, skipping kinds with no free spare left */
static int next_kind(const struct ra_slot *ra, const struct ra_sub *sub, const uint8_t *order)
{
  const struct cmb_type *type = &cmb_types[ra->type];
  int length = type->spare_rows + type->spare_cols;

  if (sub->new_rows < ra->free_rows &&
      (sub->new_cols == ra->free_cols || letter_position(order, length, KIND_ROW, sub->new_rows + 1) <
                                             letter_position(order, length, KIND_COL, sub->new_cols + 1)))
    return KIND_ROW;
  return KIND_COL;
}

/* One fail word through one sub-analyzer */
static void sub_fail(const struct ra_slot *ra, struct ra_sub *sub, const uint8_t *order, int row, const int *bits,
                     int nbits)
{
  int uncovered[CMB_DATA_BITS];
  int count = 0;
  int i;

  if (!sub->alive || sub_has_row(sub, row))
    return;
  for (i = 0; i < nbits; i++)
    if (!sub_has_col(sub, bits[i]))
      uncovered[count++] = bits[i];
  if (count == 0)
    return;

  /* Must-repair: more uncovered bits than free columns */
  if (count > ra->free_cols - sub->new_cols) {
    if (sub->new_rows == ra->free_rows)
      sub->alive = 0;
    else
      sub->row_addr[sub->new_rows++] = row;
    return;
  }

  for (i = 0; i < count; i++) {
    if (next_kind(ra, sub, order) == KIND_ROW) {
      sub->row_addr[sub->new_rows++] = row;
      return;
    }
    sub->col_addr[sub->new_cols++] = uncovered[i];
  }
}

static void record_fail(struct ra_slot *ra, int row, const cmb_word *vector)
{
  const struct cmb_type *type = &cmb_types[ra->type];
  uint64_t *bits = ra->fail_bits + (size_t)row * RA_ROW_WORDS;
  int seen = 0;
  int i;

  if (!word_nonzero(vector))
    return;
  for (i = 0; i < RA_ROW_WORDS; i++)
    seen |= bits[i] != 0;
  if (!seen)
    ra->fail_rows[ra->fail_row_count++] = row;
  for (i = 0; i < type->width; i++)
    if (cmb_word_bit(vector, i))
      bits[i >> 6] |= 1ull << (i & 63);
}

void cmb_ra_begin_pass(int slot, int mem_type, const struct cmb_repair *live)
{
  struct ra_slot *ra = slot_of(slot);
  const struct cmb_type *type;
  int s;

  if (!ra || mem_type < 0 || mem_type >= CMB_NUM_TYPES)
    return;
  free(ra->fail_bits);
  free(ra->fail_rows);
  memset(ra, 0, sizeof(*ra));
  type = &cmb_types[mem_type];
  ra->active = 1;
  ra->type = mem_type;
  ra->live = *live;
  ra->subs = orderings(type->spare_rows, type->spare_cols, ra->order);
  for (s = 0; s < ra->subs; s++)
    ra->sub[s].alive = 1;
  for (s = 0; s < type->spare_rows; s++)
    ra->free_rows += !spare_used(&live->row[s]);
  for (s = 0; s < type->spare_cols; s++)
    ra->free_cols += !spare_used(&live->col[s]);
  ra->fail_bits = (uint64_t *)calloc((size_t)type->rows * RA_ROW_WORDS, sizeof(uint64_t));
  ra->fail_rows = (int *)calloc((size_t)type->rows, sizeof(int));
}

void cmb_ra_fail_word(int slot, int row, const cmb_word *vector)
{
  struct ra_slot *ra = slot_of(slot);
  const struct cmb_type *type;
  cmb_word trimmed;
  int bits[CMB_DATA_BITS];
  int nbits = 0;
  int s, i;

  if (!ra || !ra->active)
    return;
  type = &cmb_types[ra->type];
  if (row < 0 || row >= type->rows)
    return;
  cmb_word_zero(&trimmed);
  for (i = 0; i < type->width; i++)
    if ((vector->w[i >> 5] >> (i & 31)) & 1u) {
      trimmed.w[i >> 5] |= 1u << (i & 31);
      bits[nbits++] = i;
    }
  if (nbits == 0)
    return;
  for (s = 0; s < ra->subs; s++)
    sub_fail(ra, &ra->sub[s], ra->order[s], row, bits, nbits);
  record_fail(ra, row, &trimmed);
  ra->fails++;
}

/* Lowest spare that is neither enabled nor retired */
static int free_spare(const struct cmb_spare *spare, int count)
{
  int k;

  for (k = 0; k < count; k++)
    if (!spare_used(&spare[k]))
      return k;
  return -1;
}

static void allocate(struct cmb_spare *spare, int count, int address)
{
  int k = free_spare(spare, count);
  int j;

  for (j = 0; j < count; j++)
    if (spare[j].enable && spare[j].addr == address) {
      spare[j].enable = 0;
      spare[j].retired = 1;
    }
  if (k >= 0) {
    spare[k].enable = 1;
    spare[k].addr = address;
  }
}

static void sub_solution(const struct ra_slot *ra, const struct ra_sub *sub, struct cmb_repair *solution)
{
  const struct cmb_type *type = &cmb_types[ra->type];
  int k;

  *solution = ra->live;
  for (k = 0; k < sub->new_rows; k++)
    allocate(solution->row, type->spare_rows, sub->row_addr[k]);
  for (k = 0; k < sub->new_cols; k++)
    allocate(solution->col, type->spare_cols, sub->col_addr[k]);
}

static int spare_changed(const struct cmb_spare *before, const struct cmb_spare *after)
{
  return before->enable != after->enable || before->retired != after->retired;
}

/* Spares enabled or retired in a solution that the live register did not hold that way */
static int new_spares(const struct ra_slot *ra, const struct cmb_repair *solution)
{
  const struct cmb_type *type = &cmb_types[ra->type];
  int count = 0;
  int k;

  for (k = 0; k < type->spare_rows; k++)
    count += spare_changed(&ra->live.row[k], &solution->row[k]);
  for (k = 0; k < type->spare_cols; k++)
    count += spare_changed(&ra->live.col[k], &solution->col[k]);
  return count;
}

/* Solution of the pass: the live sub-analyzer with the fewest new spares, the first in the order on a tie */
int cmb_ra_end_pass(int slot, struct cmb_repair *solution, int *new_alloc, int *unrepairable)
{
  struct ra_slot *ra = slot_of(slot);
  int best = -1, best_count = 0;
  int s;

  if (!ra || !ra->active)
    return -1;
  *solution = ra->live;
  *new_alloc = 0;
  *unrepairable = 1;
  for (s = 0; s < ra->subs; s++) {
    struct cmb_repair candidate;
    int count;

    if (!ra->sub[s].alive)
      continue;
    sub_solution(ra, &ra->sub[s], &candidate);
    count = new_spares(ra, &candidate);
    if (best < 0 || count < best_count) {
      best = s;
      best_count = count;
      *solution = candidate;
    }
  }
  if (best < 0)
    return ra->subs;
  *unrepairable = 0;
  *new_alloc = ra->sub[best].new_rows + ra->sub[best].new_cols > 0;
  return best;
}

/* Pass search: can the free spares cover every fail of the pass, a fail under a live spare included */
static int pass_search(const struct ra_slot *ra, int *rows, int nrows, int row_room,
                       uint64_t *col_mask, int col_room)
{
  int f;

  for (f = 0; f < ra->fail_row_count; f++) {
    int row = ra->fail_rows[f];
    const uint64_t *bits = ra->fail_bits + (size_t)row * RA_ROW_WORDS;
    int k, io = -1;

    for (k = 0; k < nrows; k++)
      if (rows[k] == row)
        break;
    if (k < nrows)
      continue;
    for (k = 0; k < RA_ROW_WORDS && io < 0; k++) {
      uint64_t left = bits[k] & ~col_mask[k];

      if (left) {
        int b = 0;

        while (!((left >> b) & 1u))
          b++;
        io = 64 * k + b;
      }
    }
    if (io < 0)
      continue;

    if (row_room > 0) {
      rows[nrows] = row;
      if (pass_search(ra, rows, nrows + 1, row_room - 1, col_mask, col_room))
        return 1;
    }
    if (col_room > 0) {
      int found;

      col_mask[io >> 6] |= 1ull << (io & 63);
      found = pass_search(ra, rows, nrows, row_room, col_mask, col_room - 1);
      col_mask[io >> 6] &= ~(1ull << (io & 63));
      if (found)
        return 1;
    }
    return 0;
  }
  return 1;
}

int cmb_ra_pass_repairable(int slot)
{
  const struct ra_slot *ra = slot_of(slot);
  int rows[CMB_MAX_SPARE_ROWS + 1];
  uint64_t col_mask[RA_ROW_WORDS] = {0, 0, 0, 0};
  int row_room, col_room;

  if (!ra || !ra->active)
    return -1;
  row_room = ra->free_rows;
  col_room = ra->free_cols;
  return pass_search(ra, rows, 0, row_room, col_mask, col_room);
}

long long cmb_ra_pass_fails(int slot)
{
  const struct ra_slot *ra = slot_of(slot);

  return ra && ra->active ? ra->fails : -1;
}

/* Random fault maps */
enum map_item_kind {
  MAP_CELL = 0,
  MAP_ROW = 1,
  MAP_BITLINE = 2,
  MAP_IO = 3,
  MAP_SPARE_ROW_CELL = 4,
  MAP_SPARE_COL_CELL = 5
};

struct map_item {
  int kind;
  int spare;
  int row;
  int column;
  int io;
  int mode;
};

#define MAP_MAX_ITEMS 96

/* A thinned stream keeps this many no-op fails after each change, then one in RA_THIN_EVERY */
#define RA_THIN_RUN   8
#define RA_THIN_EVERY 32
#define MAP_MAX_PASSES 4

struct ra_map {
  int type;
  struct cmb_repair start;
  int items;
  struct map_item item[MAP_MAX_ITEMS];
  int read_passes;
  int descending[MAP_MAX_PASSES];
  int reads[MAP_MAX_PASSES];
  long long stream_size;
  long long stream_count;
  int *stream_row;
  cmb_word *stream_vector;
};

static struct ra_map ra_maps[RA_SLOTS];

static int pick(uint64_t *state, int range) { return (int)(cmb_random_next(state) % (uint64_t)range); }

static void add_item(struct ra_map *map, int kind, int spare, int row, int column, int io, int mode)
{
  struct map_item *item;

  if (map->items >= MAP_MAX_ITEMS)
    return;
  item = &map->item[map->items++];
  item->kind = kind;
  item->spare = spare;
  item->row = row;
  item->column = column;
  item->io = io;
  item->mode = mode;
}

/* One defect of the main array */
static void random_defect(struct ra_map *map, uint64_t *state)
{
  const struct cmb_type *type = &cmb_types[map->type];
  int what = pick(state, 100);
  int row = pick(state, type->rows);
  int column = pick(state, type->mux);
  int io = pick(state, type->width);
  int mode = pick(state, 3);

  if (what < 34) {
    add_item(map, MAP_CELL, 0, row, column, io, mode);
  } else if (what < 44) {
    /* Two bits of one word */
    add_item(map, MAP_CELL, 0, row, column, io, mode);
    add_item(map, MAP_CELL, 0, row, column, (io + 1 + pick(state, type->width - 1)) % type->width, mode);
  } else if (what < 62) {
    /* Cluster of neighbouring cells */
    int height = 1 + pick(state, 3);
    int width = 1 + pick(state, 3);
    int r, c;

    for (r = 0; r < height && row + r < type->rows; r++)
      for (c = 0; c < width; c++) {
        int physical = io * type->mux + column + c;

        add_item(map, MAP_CELL, 0, row + r, physical % type->mux, (physical / type->mux) % type->width, mode);
      }
  } else if (what < 78) {
    add_item(map, MAP_ROW, 0, row, 0, 0, mode);
  } else if (what < 97) {
    add_item(map, MAP_BITLINE, 0, 0, column, io, mode);
  } else {
    add_item(map, MAP_IO, 0, 0, 0, io, mode);
  }
}

static int random_free_row(const struct cmb_repair *repair, const struct cmb_type *type, uint64_t *state)
{
  for (;;) {
    int row = pick(state, type->rows);

    if (cmb_repair_row_winner(repair, type->spare_rows, row) < 0)
      return row;
  }
}

static int random_free_io(const struct cmb_repair *repair, const struct cmb_type *type, uint64_t *state)
{
  for (;;) {
    int io = pick(state, type->width);

    if (cmb_repair_col_winner(repair, type->spare_cols, io) < 0)
      return io;
  }
}

void cmb_ra_map_random(int slot, int mem_type, int seed, int index)
{
  struct ra_map *map;
  const struct cmb_type *type;
  uint64_t state;
  int defects, k, p;

  if (slot < 0 || slot >= RA_SLOTS || mem_type < 0 || mem_type >= CMB_NUM_TYPES)
    return;
  map = &ra_maps[slot];
  free(map->stream_row);
  free(map->stream_vector);
  memset(map, 0, sizeof(*map));
  map->type = mem_type;
  type = &cmb_types[mem_type];
  state = (uint64_t)(unsigned)seed * 0x100000001b3ull ^ (uint64_t)(unsigned)index << 20 ^ (uint64_t)mem_type;
  cmb_random_next(&state);

  /* Spares left live or retired by an earlier insertion, each over the defect it repairs */
  if (pick(&state, 100) < 25) {
    for (k = 0; k < type->spare_rows; k++) {
      int roll = pick(&state, 100);

      if (roll < 40) {
        map->start.row[k].enable = 1;
        map->start.row[k].addr = random_free_row(&map->start, type, &state);
        add_item(map, MAP_ROW, 0, map->start.row[k].addr, 0, 0, 2);
      } else if (roll < 50) {
        map->start.row[k].retired = 1;
        map->start.row[k].addr = pick(&state, type->rows);
      }
    }
    for (k = 0; k < type->spare_cols; k++) {
      int roll = pick(&state, 100);

      if (roll < 35) {
        map->start.col[k].enable = 1;
        map->start.col[k].addr = random_free_io(&map->start, type, &state);
        add_item(map, MAP_BITLINE, 0, 0, pick(&state, type->mux), map->start.col[k].addr, 2);
      } else if (roll < 45) {
        map->start.col[k].retired = 1;
        map->start.col[k].addr = pick(&state, type->width);
      }
    }
  }

  defects = pick(&state, type->spare_rows + type->spare_cols + 2);
  for (k = 0; k < defects; k++)
    random_defect(map, &state);

  /* Faulty spares: mostly the live ones, sometimes a free one */
  if (pick(&state, 100) < 12) {
    int count = 1 + pick(&state, 2);

    for (k = 0; k < count; k++) {
      int mode = pick(&state, 3);

      if (pick(&state, type->spare_rows + type->spare_cols) < type->spare_rows)
        add_item(map, MAP_SPARE_ROW_CELL, pick(&state, type->spare_rows), 0, pick(&state, type->mux),
                 pick(&state, type->width), mode);
      else
        add_item(map, MAP_SPARE_COL_CELL, pick(&state, type->spare_cols),
                 pick(&state, type->rows + type->spare_rows), pick(&state, type->mux), 0, mode);
    }
  }

  map->read_passes = 1 + pick(&state, 2);
  for (p = 0; p < map->read_passes; p++) {
    map->descending[p] = pick(&state, 2);
    map->reads[p] = 1 + (pick(&state, 8) == 0);
  }

  /* A single read pass sees only cells that fail at even parity */
  if (map->read_passes == 1)
    for (k = 0; k < map->items; k++)
      if (map->item[k].mode == 1)
        map->item[k].mode = 0;
}

/* Whether an item's cell sits at (row, io) of the word at column select column */
static int spare_col_position(const struct cmb_repair *repair, const struct cmb_type *type, int row)
{
  int j = cmb_repair_row_winner(repair, type->spare_rows, row);

  return j < 0 ? row : type->rows + j;
}

/* Failing IOs of the word (row, column) under a repair register, for one read parity */
static void word_vector(const struct ra_map *map, const struct cmb_repair *repair, int row, int column, int parity,
                        cmb_word *vector)
{
  const struct cmb_type *type = &cmb_types[map->type];
  int row_spare = cmb_repair_row_winner(repair, type->spare_rows, row);
  int k, i;

  cmb_word_zero(vector);
  for (k = 0; k < map->items; k++) {
    const struct map_item *item = &map->item[k];

    if (item->mode != 2 && item->mode != parity)
      continue;
    switch (item->kind) {
    case MAP_CELL:
    case MAP_BITLINE:
    case MAP_IO:
    case MAP_ROW:
      if (row_spare >= 0)
        break;
      if (item->kind == MAP_CELL && (item->row != row || item->column != column))
        break;
      if (item->kind == MAP_BITLINE && item->column != column)
        break;
      if (item->kind == MAP_ROW && item->row != row)
        break;
      if (item->kind == MAP_ROW) {
        for (i = 0; i < type->width; i++)
          if (cmb_repair_col_winner(repair, type->spare_cols, i) < 0)
            cmb_word_set_bit(vector, i, 1);
      } else if (cmb_repair_col_winner(repair, type->spare_cols, item->io) < 0) {
        cmb_word_set_bit(vector, item->io, 1);
      }
      break;
    case MAP_SPARE_ROW_CELL:
      if (row_spare == item->spare && item->column == column &&
          cmb_repair_col_winner(repair, type->spare_cols, item->io) < 0)
        cmb_word_set_bit(vector, item->io, 1);
      break;
    case MAP_SPARE_COL_CELL: {
      const struct cmb_spare *spare = &repair->col[item->spare];

      if (spare->enable && cmb_repair_col_winner(repair, type->spare_cols, spare->addr) == item->spare &&
          item->column == column && spare_col_position(repair, type, row) == item->row)
        cmb_word_set_bit(vector, spare->addr, 1);
      break;
    }
    default:
      break;
    }
  }
}

static void stream_push(struct ra_map *map, int row, const cmb_word *vector)
{
  if (map->stream_count == map->stream_size) {
    map->stream_size = map->stream_size ? 2 * map->stream_size : 1024;
    map->stream_row = (int *)realloc(map->stream_row, (size_t)map->stream_size * sizeof(int));
    map->stream_vector = (cmb_word *)realloc(map->stream_vector, (size_t)map->stream_size * sizeof(cmb_word));
  }
  map->stream_row[map->stream_count] = row;
  map->stream_vector[map->stream_count] = *vector;
  map->stream_count++;
}

/* Every failing read of the march's read passes, in address order */
long long cmb_ra_map_stream(int slot, const struct cmb_repair *repair)
{
  struct ra_map *map;
  const struct cmb_type *type;
  uint8_t *touched;
  int *addresses;
  int count = 0;
  int k, p, a;

  if (slot < 0 || slot >= RA_SLOTS)
    return -1;
  map = &ra_maps[slot];
  type = &cmb_types[map->type];
  map->stream_count = 0;
  touched = (uint8_t *)calloc((size_t)type->depth, 1);
  addresses = (int *)malloc((size_t)type->depth * sizeof(int));

  /* Words that any item can reach */
  for (k = 0; k < map->items; k++) {
    const struct map_item *item = &map->item[k];
    int r, c;

    for (r = 0; r < type->rows; r++)
      for (c = 0; c < type->mux; c++) {
        int reach;

        switch (item->kind) {
        case MAP_CELL:
          reach = r == item->row && c == item->column;
          break;
        case MAP_ROW:
          reach = r == item->row;
          break;
        case MAP_BITLINE:
        case MAP_SPARE_ROW_CELL:
        case MAP_SPARE_COL_CELL:
          reach = c == item->column;
          break;
        default:
          reach = 1;
          break;
        }
        if (item->kind == MAP_SPARE_ROW_CELL)
          reach = reach && cmb_repair_row_winner(repair, type->spare_rows, r) == item->spare;
        if (item->kind == MAP_SPARE_COL_CELL)
          reach = reach && spare_col_position(repair, type, r) == item->row;
        if (reach) {
          touched[cmb_address_of(type, r, c)] = 1;
        }
      }
  }

  /* Ascending address list */
  for (a = 0; a < type->depth; a++)
    if (touched[a])
      addresses[count++] = a;

  for (p = 0; p < map->read_passes; p++)
    for (a = 0; a < count; a++) {
      int address = addresses[map->descending[p] ? count - 1 - a : a];
      int row, column, n;
      cmb_word vector;

      cmb_coord_of(type, address, &row, &column);
      word_vector(map, repair, row, column, p & 1, &vector);
      if (word_nonzero(&vector))
        for (n = 0; n < map->reads[p]; n++)
          stream_push(map, row, &vector);
    }

  free(touched);
  free(addresses);
  return map->stream_count;
}

int cmb_ra_map_fail(int slot, long long number, cmb_word *vector)
{
  const struct ra_map *map;

  if (slot < 0 || slot >= RA_SLOTS)
    return -1;
  map = &ra_maps[slot];
  if (number < 0 || number >= map->stream_count)
    return -1;
  *vector = map->stream_vector[number];
  return map->stream_row[number];
}

/* Whether a fail left every sub-analyzer as it was */
static int subs_same(const struct ra_slot *ra, const struct ra_sub *before)
{
  int s;

  for (s = 0; s < ra->subs; s++)
    if (ra->sub[s].alive != before[s].alive || ra->sub[s].new_rows != before[s].new_rows ||
        ra->sub[s].new_cols != before[s].new_cols)
      return 0;
  return 1;
}

long long cmb_ra_map_thin(int slot, const struct cmb_repair *repair)
{
  struct ra_map *map;
  struct ra_slot *ra = slot_of(slot);
  struct ra_sub before[RA_MAX_SUBS];
  long long n, kept = 0, quiet = 0;

  if (!ra || slot >= RA_SLOTS)
    return -1;
  map = &ra_maps[slot];
  cmb_ra_begin_pass(slot, map->type, repair);
  for (n = 0; n < map->stream_count; n++) {
    int keep;

    memcpy(before, ra->sub, sizeof(before));
    cmb_ra_fail_word(slot, map->stream_row[n], &map->stream_vector[n]);
    if (!subs_same(ra, before))
      quiet = 0;
    else
      quiet++;
    keep = quiet <= RA_THIN_RUN || quiet % RA_THIN_EVERY == 0;
    if (keep) {
      map->stream_row[kept] = map->stream_row[n];
      map->stream_vector[kept] = map->stream_vector[n];
      kept++;
    }
  }
  map->stream_count = kept;
  return kept;
}

void cmb_ra_map_start(int slot, struct cmb_repair *repair)
{
  if (slot >= 0 && slot < RA_SLOTS)
    *repair = ra_maps[slot].start;
}

/* First cell that still fails under a register, any read parity */
static int first_failing(const struct ra_map *map, const struct cmb_repair *repair, int *row, int *io)
{
  const struct cmb_type *type = &cmb_types[map->type];
  int k, r, i;

  for (k = 0; k < map->items; k++) {
    const struct map_item *item = &map->item[k];

    switch (item->kind) {
    case MAP_CELL:
      if (cmb_repair_row_winner(repair, type->spare_rows, item->row) < 0 &&
          cmb_repair_col_winner(repair, type->spare_cols, item->io) < 0) {
        *row = item->row;
        *io = item->io;
        return 1;
      }
      break;
    case MAP_ROW:
      if (cmb_repair_row_winner(repair, type->spare_rows, item->row) >= 0)
        break;
      for (i = 0; i < type->width; i++)
        if (cmb_repair_col_winner(repair, type->spare_cols, i) < 0) {
          *row = item->row;
          *io = i;
          return 1;
        }
      break;
    case MAP_BITLINE:
    case MAP_IO:
      if (cmb_repair_col_winner(repair, type->spare_cols, item->io) >= 0)
        break;
      for (r = 0; r < type->rows; r++)
        if (cmb_repair_row_winner(repair, type->spare_rows, r) < 0) {
          *row = r;
          *io = item->io;
          return 1;
        }
      break;
    case MAP_SPARE_ROW_CELL: {
      const struct cmb_spare *spare = &repair->row[item->spare];

      if (spare->enable && cmb_repair_row_winner(repair, type->spare_rows, spare->addr) == item->spare &&
          cmb_repair_col_winner(repair, type->spare_cols, item->io) < 0) {
        *row = spare->addr;
        *io = item->io;
        return 1;
      }
      break;
    }
    case MAP_SPARE_COL_CELL: {
      const struct cmb_spare *spare = &repair->col[item->spare];

      if (!spare->enable || cmb_repair_col_winner(repair, type->spare_cols, spare->addr) != item->spare)
        break;
      if (item->row < type->rows) {
        if (cmb_repair_row_winner(repair, type->spare_rows, item->row) < 0) {
          *row = item->row;
          *io = spare->addr;
          return 1;
        }
      } else {
        const struct cmb_spare *under = &repair->row[item->row - type->rows];

        if (under->enable &&
            cmb_repair_row_winner(repair, type->spare_rows, under->addr) == item->row - type->rows) {
          *row = under->addr;
          *io = spare->addr;
          return 1;
        }
      }
      break;
    }
    default:
      break;
    }
  }
  return 0;
}

static void take_spare(struct cmb_spare *spare, int count, int k, int address)
{
  int j;

  for (j = 0; j < count; j++)
    if (spare[j].enable && spare[j].addr == address) {
      spare[j].enable = 0;
      spare[j].retired = 1;
    }
  spare[k].enable = 1;
  spare[k].addr = address;
}

/* Map search: some choice of free spares, each replacing what it lands on, leaves no failing cell */
static int map_search(const struct ra_map *map, const struct cmb_repair *repair)
{
  const struct cmb_type *type = &cmb_types[map->type];
  int row, io, k;

  if (!first_failing(map, repair, &row, &io))
    return 1;
  for (k = 0; k < type->spare_rows; k++)
    if (!spare_used(&repair->row[k])) {
      struct cmb_repair next = *repair;

      take_spare(next.row, type->spare_rows, k, row);
      if (map_search(map, &next))
        return 1;
    }
  for (k = 0; k < type->spare_cols; k++)
    if (!spare_used(&repair->col[k])) {
      struct cmb_repair next = *repair;

      take_spare(next.col, type->spare_cols, k, io);
      if (map_search(map, &next))
        return 1;
    }
  return 0;
}

int cmb_ra_map_repairable(int slot)
{
  if (slot < 0 || slot >= RA_SLOTS)
    return -1;
  return map_search(&ra_maps[slot], &ra_maps[slot].start);
}

int cmb_ra_map_clean(int slot, const struct cmb_repair *repair)
{
  int row, io;

  if (slot < 0 || slot >= RA_SLOTS)
    return -1;
  return !first_failing(&ra_maps[slot], repair, &row, &io);
}

void cmb_ra_map_print(int slot)
{
  static const char *const names[] = {"cell", "row", "bitline", "io", "spare row cell", "spare col cell"};
  const struct ra_map *map;
  const struct cmb_type *type;
  int k;

  if (slot < 0 || slot >= RA_SLOTS)
    return;
  map = &ra_maps[slot];
  type = &cmb_types[map->type];
  printf("  map of %s, %d read passes\n", type->name, map->read_passes);
  for (k = 0; k < type->spare_rows; k++)
    printf("  start spare row %d: enable %d retired %d row %d\n", k, map->start.row[k].enable,
           map->start.row[k].retired, map->start.row[k].addr);
  for (k = 0; k < type->spare_cols; k++)
    printf("  start spare col %d: enable %d retired %d io %d\n", k, map->start.col[k].enable,
           map->start.col[k].retired, map->start.col[k].addr);
  for (k = 0; k < map->items; k++) {
    const struct map_item *item = &map->item[k];

    printf("  %s: spare %d row %d column %d io %d mode %d\n", names[item->kind], item->spare, item->row,
           item->column, item->io, item->mode);
  }
}

/* DPI-C entry points */
void cmb_ra_begin(int slot, int mem_type, const svBitVecVal *live)
{
  struct cmb_repair repair;

  cmb_repair_from_sv(&repair, live);
  cmb_ra_begin_pass(slot, mem_type, &repair);
}

void cmb_ra_fail(int slot, int row, const svBitVecVal *vector)
{
  cmb_word word;

  cmb_word_from_sv(&word, vector);
  cmb_ra_fail_word(slot, row, &word);
}

int cmb_ra_end(int slot, svBitVecVal *solution, int *new_alloc, int *unrepairable)
{
  struct cmb_repair repair;
  int sub = cmb_ra_end_pass(slot, &repair, new_alloc, unrepairable);

  cmb_repair_to_sv(&repair, solution);
  return sub;
}

void cmb_ra_map_new(int slot, int mem_type, int seed, int index) { cmb_ra_map_random(slot, mem_type, seed, index); }

void cmb_ra_map_live(int slot, svBitVecVal *live)
{
  struct cmb_repair repair;

  memset(&repair, 0, sizeof(repair));
  cmb_ra_map_start(slot, &repair);
  cmb_repair_to_sv(&repair, live);
}

int cmb_ra_map_pass(int slot, const svBitVecVal *repair)
{
  struct cmb_repair value;

  cmb_repair_from_sv(&value, repair);
  return (int)cmb_ra_map_stream(slot, &value);
}

int cmb_ra_map_lean(int slot, const svBitVecVal *repair)
{
  struct cmb_repair value;

  cmb_repair_from_sv(&value, repair);
  return (int)cmb_ra_map_thin(slot, &value);
}

int cmb_ra_map_get(int slot, int number, svBitVecVal *vector)
{
  cmb_word word;
  int row = cmb_ra_map_fail(slot, number, &word);

  if (row < 0)
    cmb_word_zero(&word);
  cmb_word_to_sv(&word, vector);
  return row;
}

/* The RA model run over the whole stream of the last cmb_ra_map_pass */
int cmb_ra_map_predict(int slot, const svBitVecVal *live, svBitVecVal *solution, int *new_alloc, int *unrepairable)
{
  struct cmb_repair start, result;
  const struct ra_map *map;
  long long n;
  int sub;

  if (slot < 0 || slot >= RA_SLOTS)
    return -1;
  map = &ra_maps[slot];
  cmb_repair_from_sv(&start, live);
  cmb_ra_begin_pass(slot, map->type, &start);
  for (n = 0; n < map->stream_count; n++)
    cmb_ra_fail_word(slot, map->stream_row[n], &map->stream_vector[n]);
  sub = cmb_ra_end_pass(slot, &result, new_alloc, unrepairable);
  cmb_repair_to_sv(&result, solution);
  return sub;
}

int cmb_ra_map_check(int slot, const svBitVecVal *repair)
{
  struct cmb_repair value;

  cmb_repair_from_sv(&value, repair);
  return cmb_ra_map_clean(slot, &value);
}
