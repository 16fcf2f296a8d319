/* Address walk, scramble and each type's pass list under the selected program */
#include <stdlib.h>
#include <string.h>

#include "cmb_model_int.h"

static struct cmb_stream streams[CMB_SIM_TYPES];

int cmb_walk_index(int depth, int complement, int descending, int step)
{
  if (descending)
    step = depth - 1 - step;
  if (!complement)
    return step;
  return (step & 1) ? depth - 1 - (step - 1) / 2 : step / 2;
}

void cmb_walk_coord(const struct cmb_type *type, int walk, int index, int *row, int *column)
{
  if (walk) {
    *row = index % type->rows;
    *column = index / type->rows;
  } else {
    *column = index % type->mux;
    *row = index / type->mux;
  }
}

static int reverse_bits(int value, int width)
{
  int result = 0;
  int i;

  for (i = 0; i < width; i++)
    result |= ((value >> i) & 1) << (width - 1 - i);
  return result;
}

static int twist_row(const struct cmb_type *type, int row)
{
  if (type->row_twist && (row & 2))
    row ^= 1;
  return row;
}

static int scramble_column(const struct cmb_type *type, int column)
{
  if (type->col_reverse)
    column = reverse_bits(column, cmb_clog2(type->mux));
  return column;
}

/* Both steps are their own inverse */
int cmb_address_of(const struct cmb_type *type, int row, int column)
{
  return twist_row(type, row) * type->mux + scramble_column(type, column);
}

void cmb_coord_of(const struct cmb_type *type, int address, int *row, int *column)
{
  *column = scramble_column(type, address % type->mux);
  *row = twist_row(type, address / type->mux);
}

/* Physical neighbour at a pair relation; none past the array's edges */
int cmb_neighbour(const struct cmb_type *type, int relation, int row, int column, int *next_row, int *next_column)
{
  *next_row = row;
  *next_column = column;
  switch (relation) {
  case CMB_PAIR_COL_NEXT:
    (*next_column)++;
    break;
  case CMB_PAIR_COL_PREV:
    (*next_column)--;
    break;
  case CMB_PAIR_ROW_NEXT:
    (*next_row)++;
    break;
  case CMB_PAIR_ROW_PREV:
    (*next_row)--;
    break;
  default:
    return 0;
  }
  return *next_row >= 0 && *next_row < type->rows && *next_column >= 0 && *next_column < type->mux &&
         *next_row * type->mux + *next_column < type->depth;
}

int cmb_neighbour_address(const struct cmb_type *type, int relation, int address)
{
  int row, column, next_row, next_column;

  if (address < 0 || address >= type->depth)
    return -1;
  cmb_coord_of(type, address, &row, &column);
  if (!cmb_neighbour(type, relation, row, column, &next_row, &next_column))
    return -1;
  return cmb_address_of(type, next_row, next_column);
}

void cmb_model_coord(int mem_type, int addr, int *row, int *column)
{
  *row = -1;
  *column = -1;
  if (mem_type < 0 || mem_type >= CMB_NUM_TYPES || addr < 0 || addr >= cmb_types[mem_type].depth)
    return;
  cmb_coord_of(&cmb_types[mem_type], addr, row, column);
}

int cmb_model_address(int mem_type, int row, int column)
{
  const struct cmb_type *type;

  if (mem_type < 0 || mem_type >= CMB_NUM_TYPES)
    return -1;
  type = &cmb_types[mem_type];
  if (row < 0 || row >= type->rows || column < 0 || column >= type->mux)
    return -1;
  return cmb_address_of(type, row, column);
}

static void free_stream(struct cmb_stream *stream)
{
  int i;

  for (i = 0; i < stream->npass; i++) {
    free(stream->pass[i].slots);
    free(stream->pass[i].paired_before);
  }
  free(stream->pass);
  memset(stream, 0, sizeof(*stream));
}

void cmb_stream_forget(void)
{
  int t;

  for (t = 0; t < CMB_SIM_TYPES; t++)
    free_stream(&streams[t]);
}

static struct cmb_pass *new_pass(struct cmb_stream *stream, int *size)
{
  struct cmb_pass *pass;

  if (stream->npass == *size) {
    *size = *size ? 2 * *size : 64;
    stream->pass = (struct cmb_pass *)realloc(stream->pass, (size_t)*size * sizeof(*stream->pass));
  }
  pass = &stream->pass[stream->npass++];
  memset(pass, 0, sizeof(*pass));
  pass->start = stream->total_ops;
  pass->cycle_start = stream->total_cycles;
  pass->list_start = stream->total_listed;
  return pass;
}

/* ROM types take part in signature elements only, and SRAM types only in
   transparent mode on a transparent-capable type */
int cmb_takes_part(const struct cmb_type *type, const struct cmb_elem *elem)
{
  int k, excluded;

  if (type->kind == CMB_MEM_ROM)
    return elem->signature;
  if (elem->signature)
    return cmb_prog_transparent() && type->transparent;
  excluded = (elem->intra == 1 && type->org == CMB_ORG_SUBARRAY) ||
             (elem->intra == 2 && type->org != CMB_ORG_ADJACENT);
  if (excluded != elem->invert)
    return 0;
  for (k = 0; k < elem->op_count; k++)
    if (elem->ops[k].mask && type->mask_bytes == 0)
      return 0;
  return 1;
}

int cmb_write_gap(const struct cmb_type *type) { return type->latency + 1; }

static void add_march(struct cmb_stream *stream, int *size, const struct cmb_type *type,
                      const struct cmb_elem *elem, int elem_index, int iteration, int level_count)
{
  struct cmb_pass *pass;
  int index, repeat, k, n, parity, column;

  if (!cmb_takes_part(type, elem))
    return;
  pass = new_pass(stream, size);
  pass->elem = elem_index;
  pass->iteration = iteration;
  pass->descending = elem->order == CMB_ORDER_DOWN;
  pass->walk = elem->walk;
  pass->complement = elem->complement;
  pass->byte_mask = cmb_byte_enables(type, elem->mask_pattern);

  repeat = elem->hammer_count > 1 ? elem->hammer_count : 1;
  pass->slots = (struct cmb_slot *)malloc((size_t)(CMB_MAX_OPS * repeat) * sizeof(*pass->slots));
  n = 0;
  for (k = 0; k < elem->op_count; k++) {
    int times = elem->ops[k].hammer ? repeat : 1;

    while (times--) {
      pass->slots[n].write = (uint8_t)(elem->ops[k].write && !elem->signature);
      pass->slots[n].src = (uint8_t)elem->ops[k].src;
      pass->slots[n].masked = (uint8_t)elem->ops[k].mask;
      pass->slots[n].op_index = (uint8_t)k;
      n++;
    }
  }
  pass->per_address = n;
  pass->ops = (long long)n * type->depth;
  pass->listed = pass->ops;
  stream->total_ops += pass->ops;
  pass->signature = elem->signature;

  /* Paired reads per step, one for each write whose neighbour exists */
  pass->first_write = -1;
  for (k = 0; k < n; k++) {
    pass->writes += pass->slots[k].write;
    if (pass->slots[k].write && pass->first_write < 0)
      pass->first_write = k;
  }
  if (cmb_prog_transparent() && pass->writes > 0) {
    pass->gap = cmb_write_gap(type);
    stream->total_gaps += (long long)pass->gap * type->depth;
  }
  stream->total_cycles += pass->ops + (long long)pass->gap * type->depth;
  if (type->kind == CMB_MEM_1R1W && elem->pair != CMB_PAIR_OFF && pass->writes > 0) {
    int step, row, column, next_row, next_column;

    pass->pair = elem->pair;
    pass->pair_src = elem->pair_src;
    pass->paired_before = (long long *)malloc((size_t)(type->depth + 1) * sizeof(long long));
    pass->paired_before[0] = 0;
    for (step = 0; step < type->depth; step++) {
      cmb_walk_coord(type, pass->walk, cmb_walk_index(type->depth, pass->complement, pass->descending, step), &row,
                     &column);
      pass->paired_before[step + 1] = pass->paired_before[step] +
                                      (cmb_neighbour(type, pass->pair, row, column, &next_row, &next_column)
                                           ? pass->writes
                                           : 0);
    }
    pass->listed += pass->paired_before[type->depth];
  }
  stream->total_listed += pass->listed;

  if (elem->bg_mode == CMB_BGM_LOOP)
    index = iteration + elem->bg_index;
  else if (elem->bg_mode == CMB_BGM_LAST)
    index = level_count - 1;
  else
    index = elem->bg_index;

  /* Every set depends on the row only through its parity */
  for (parity = 0; parity < 2; parity++)
    for (column = 0; column < type->mux; column++) {
      cmb_background(type, elem->bg_set, index, parity, column, &pass->pattern[0][parity][column]);
      cmb_background(type, elem->bg_set, index > 0 ? index - 1 : 0, parity, column,
                     &pass->pattern[1][parity][column]);
    }
}

static void add_delay(struct cmb_stream *stream, int *size, const struct cmb_elem *elem, int elem_index,
                      int iteration)
{
  struct cmb_pass *pass = new_pass(stream, size);

  pass->is_delay = 1;
  pass->elem = elem_index;
  pass->iteration = iteration;
  pass->delay = (long long)elem->delay_count << elem->delay_shift;
  stream->total_cycles += pass->delay;
}

/* One memory alone runs each loop for its own count */
static void build(struct cmb_stream *stream, const struct cmb_type *type)
{
  struct cmb_elem elem, head;
  int size = 0;
  int length = cmb_prog_length();
  int in_loop = 0, loop_first = 0, iterations = 0, iteration = 0;
  int e = 0;

  stream->built = 1;
  if (cmb_prog_check())
    return;

  while (e < length) {
    cmb_prog_element(e, &elem);
    if (elem.kind == CMB_KIND_END)
      break;

    if (elem.kind == CMB_KIND_MARCH && elem.loop_begin && !in_loop) {
      head = elem;
      loop_first = e;
      iteration = 0;
      iterations = cmb_loop_iterations(type, head.loop_mode, head.loop_count);
      if (iterations == 0) {
        do
          cmb_prog_element(e++, &elem);
        while (!(elem.kind == CMB_KIND_MARCH && elem.loop_end));
        continue;
      }
      in_loop = 1;
    }

    if (elem.kind == CMB_KIND_MARCH) {
      int levels = in_loop ? iterations : cmb_loop_iterations(type, elem.loop_mode, elem.loop_count);

      add_march(stream, &size, type, &elem, e, in_loop ? iteration : 0, levels);
    } else if (elem.kind == CMB_KIND_DELAY) {
      add_delay(stream, &size, &elem, e, in_loop ? iteration : 0);
    }

    if (in_loop && elem.kind == CMB_KIND_MARCH && elem.loop_end) {
      if (++iteration < iterations) {
        e = loop_first;
        continue;
      }
      in_loop = 0;
    }
    e++;
  }
}

/* Whether a memory of the type takes part in at least one march element
   ahead of element limit and of END, whatever its loop counts */
int cmb_type_takes_part_before(int type, int limit)
{
  struct cmb_elem elem;
  int length = cmb_prog_length();
  int e;

  if (type < 0 || type >= CMB_SIM_TYPES)
    return 0;
  for (e = 0; e < length && e < limit; e++) {
    cmb_prog_element(e, &elem);
    if (elem.kind == CMB_KIND_END)
      break;
    if (elem.kind == CMB_KIND_MARCH && cmb_takes_part(&cmb_types[type], &elem))
      return 1;
  }
  return 0;
}

int cmb_type_launched(int type) { return !cmb_prog_check() && cmb_type_takes_part_before(type, CMB_PROG_ELEMS); }

/* Whether the type's memories are charged their paired weight: a two-port
   type that takes part in a paired march element with a write op ahead of
   element limit */
int cmb_type_paired_before(int type, int limit)
{
  struct cmb_elem elem;
  int length = cmb_prog_length();
  int e, k;

  if (type < 0 || type >= CMB_SIM_TYPES || cmb_types[type].kind != CMB_MEM_1R1W)
    return 0;
  for (e = 0; e < length && e < limit; e++) {
    cmb_prog_element(e, &elem);
    if (elem.kind == CMB_KIND_END)
      break;
    if (elem.kind != CMB_KIND_MARCH || elem.pair == CMB_PAIR_OFF || !cmb_takes_part(&cmb_types[type], &elem))
      continue;
    for (k = 0; k < elem.op_count; k++)
      if (elem.ops[k].write)
        return 1;
  }
  return 0;
}

int cmb_type_paired(int type) { return !cmb_prog_check() && cmb_type_paired_before(type, CMB_PROG_ELEMS); }

int cmb_charged_weight(int type)
{
  return cmb_type_paired(type) ? cmb_types[type].pair_weight : cmb_types[type].weight;
}

struct cmb_stream *cmb_stream_of(int type)
{
  struct cmb_stream *stream = &streams[type];

  if (!stream->built)
    build(stream, &cmb_types[type]);
  return stream;
}

const struct cmb_pass *cmb_stream_find_listed(const struct cmb_stream *stream, long long index)
{
  int low = 0, high = stream->npass;

  while (low < high) {
    int middle = (low + high) / 2;
    const struct cmb_pass *pass = &stream->pass[middle];

    if (pass->list_start + pass->listed > index)
      high = middle;
    else
      low = middle + 1;
  }
  return low < stream->npass ? &stream->pass[low] : NULL;
}

/* The paired read of the write issued at offset, if it has one. It expects
   the background at the neighbour under the pass's pair source, unmasked. */
int cmb_stream_pair(int type_number, const struct cmb_pass *pass, long long offset, struct cmb_op *read)
{
  const struct cmb_type *type = &cmb_types[type_number];
  const struct cmb_slot *slot;
  int step, row, column, next_row, next_column, i;

  if (!pass->pair)
    return 0;
  slot = &pass->slots[offset % pass->per_address];
  step = (int)(offset / pass->per_address);
  if (!slot->write)
    return 0;
  cmb_walk_coord(type, pass->walk, cmb_walk_index(type->depth, pass->complement, pass->descending, step), &row,
                 &column);
  if (!cmb_neighbour(type, pass->pair, row, column, &next_row, &next_column))
    return 0;

  memset(read, 0, sizeof(*read));
  read->paired = 1;
  read->address = cmb_address_of(type, next_row, next_column);
  read->op_index = slot->op_index;
  read->data = pass->pattern[pass->pair_src >> 1][next_row & 1][next_column];
  if (pass->pair_src & 1) {
    cmb_word ones;

    cmb_word_ones(&ones, type->width);
    for (i = 0; i < CMB_DATA_WORDS; i++)
      read->data.w[i] ^= ones.w[i];
  }
  return 1;
}

/* Op at an offset of the listed stream: find the step, then walk its slots.
   Returns the op's issue offset in the pass, a paired read's being that of
   its write. */
long long cmb_stream_listed_op(int type_number, const struct cmb_pass *pass, long long offset, struct cmb_op *op)
{
  const struct cmb_type *type = &cmb_types[type_number];
  long long rest;
  int low, high, step, k;

  if (!pass->paired_before) {
    cmb_stream_op(type_number, pass, offset, op);
    return offset;
  }
  low = 0;
  high = type->depth - 1;
  while (low < high) {
    int middle = (low + high + 1) / 2;

    if ((long long)middle * pass->per_address + pass->paired_before[middle] <= offset)
      low = middle;
    else
      high = middle - 1;
  }
  step = low;
  rest = offset - ((long long)step * pass->per_address + pass->paired_before[step]);
  for (k = 0; k < pass->per_address; k++) {
    long long cycle = (long long)step * pass->per_address + k;

    if (rest-- == 0) {
      cmb_stream_op(type_number, pass, cycle, op);
      return cycle;
    }
    if (cmb_stream_pair(type_number, pass, cycle, op) && rest-- == 0)
      return cycle;
  }
  cmb_stream_op(type_number, pass, (long long)step * pass->per_address, op);
  return (long long)step * pass->per_address;
}

void cmb_stream_op(int type_number, const struct cmb_pass *pass, long long offset, struct cmb_op *op)
{
  const struct cmb_type *type = &cmb_types[type_number];
  const struct cmb_slot *slot = &pass->slots[offset % pass->per_address];
  int step = (int)(offset / pass->per_address);
  int index = cmb_walk_index(type->depth, pass->complement, pass->descending, step);
  int row, column, i;

  cmb_walk_coord(type, pass->walk, index, &row, &column);
  op->address = cmb_address_of(type, row, column);
  op->write = slot->write;
  op->paired = 0;
  op->masked = slot->masked;
  op->op_index = slot->op_index;
  op->data = pass->pattern[slot->src >> 1][row & 1][column];
  if (slot->src & 1) {
    cmb_word ones;

    cmb_word_ones(&ones, type->width);
    for (i = 0; i < CMB_DATA_WORDS; i++)
      op->data.w[i] ^= ones.w[i];
  }

  if (type->mask_bytes == 0)
    op->mask = 0;
  else if (slot->masked)
    op->mask = pass->byte_mask;
  else
    op->mask = op->write ? cmb_byte_enables(type, 0xf) : 0;

  /* A masked read expects the inverse in its disabled bytes */
  if (!op->write && slot->masked) {
    cmb_word disabled;

    cmb_mask_bits(type, cmb_byte_enables(type, 0xf) & ~pass->byte_mask, &disabled);
    for (i = 0; i < CMB_DATA_WORDS; i++)
      op->data.w[i] ^= disabled.w[i];
  }
}
