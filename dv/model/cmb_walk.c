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

  for (i = 0; i < stream->npass; i++)
    free(stream->pass[i].slots);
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
  return pass;
}

/* ROM types take part in signature elements only, and SRAM types never do */
static int takes_part(const struct cmb_type *type, const struct cmb_elem *elem)
{
  int k, excluded;

  if (type->kind == CMB_MEM_ROM)
    return elem->signature;
  if (elem->signature)
    return 0;
  excluded = (elem->intra == 1 && type->org == CMB_ORG_SUBARRAY) ||
             (elem->intra == 2 && type->org != CMB_ORG_ADJACENT);
  if (excluded != elem->invert)
    return 0;
  for (k = 0; k < elem->op_count; k++)
    if (elem->ops[k].mask && type->mask_bytes == 0)
      return 0;
  return 1;
}

static void add_march(struct cmb_stream *stream, int *size, const struct cmb_type *type,
                      const struct cmb_elem *elem, int elem_index, int iteration, int level_count)
{
  struct cmb_pass *pass;
  int index, repeat, k, n, parity, column;

  if (!takes_part(type, elem))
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
  stream->total_ops += pass->ops;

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

/* Whether a memory of the type is launched: it takes part in at least one
   march element before END, whatever its loop counts */
int cmb_type_launched(int type)
{
  struct cmb_elem elem;
  int length = cmb_prog_length();
  int e;

  if (type < 0 || type >= CMB_SIM_TYPES || cmb_prog_check())
    return 0;
  for (e = 0; e < length; e++) {
    cmb_prog_element(e, &elem);
    if (elem.kind == CMB_KIND_END)
      break;
    if (elem.kind == CMB_KIND_MARCH && takes_part(&cmb_types[type], &elem))
      return 1;
  }
  return 0;
}

struct cmb_stream *cmb_stream_of(int type)
{
  struct cmb_stream *stream = &streams[type];

  if (!stream->built)
    build(stream, &cmb_types[type]);
  return stream;
}

const struct cmb_pass *cmb_stream_find(const struct cmb_stream *stream, long long index)
{
  int low = 0, high = stream->npass;

  while (low < high) {
    int middle = (low + high) / 2;
    const struct cmb_pass *pass = &stream->pass[middle];

    if (pass->start + pass->ops > index)
      high = middle;
    else
      low = middle + 1;
  }
  return low < stream->npass ? &stream->pass[low] : NULL;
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
