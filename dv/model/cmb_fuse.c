/* Fuse images: encoder, power-up decoder and the burn delta */
#include <string.h>

#include "cmb_model_int.h"

#define FUSE_WORDS   256
#define FUSE_MARKER  0xC3A55A3Cu
#define MAX_SPARES   (4 + 2)

enum { ACTION_KEEP = 0, ACTION_LOAD = 1, ACTION_RETIRE = 2 };

struct spare {
  int enable;
  int retired;
  int address;
};

struct plan {
  int action;
  int address;
};

static uint32_t array[FUSE_WORDS];
static struct spare fused[CMB_MAX_MEMS][MAX_SPARES];
static struct spare present[CMB_MAX_MEMS][MAX_SPARES];
static struct plan planned[CMB_MAX_MEMS][MAX_SPARES];
static int images, bad_images, next_word, burn_word;

/* Spares and address widths of a declared memory; 0 spares when it has none */
static int spares_of(int mem, int *rows)
{
  const struct cmb_type *type;

  *rows = 0;
  if (!cmb_model_declared(mem))
    return 0;
  type = &cmb_types[cmb_model_type_of(mem)];
  *rows = type->spare_rows;
  return type->spare_rows + type->spare_cols;
}

static int address_bits(int mem, int spare)
{
  const struct cmb_type *type = &cmb_types[cmb_model_type_of(mem)];

  return spare < type->spare_rows ? cmb_clog2(type->rows) : cmb_clog2(type->width);
}

static int pack_spare(const struct spare *value)
{
  return (value->address & 0xffff) | value->enable << 16 | value->retired << 17;
}

static struct spare unpack_spare(int value)
{
  struct spare result;

  result.address = value & 0xffff;
  result.enable = value >> 16 & 1;
  result.retired = value >> 17 & 1;
  return result;
}

uint32_t cmb_fuse_check(const uint32_t *words, int count)
{
  uint32_t check = 0xFFFFFFFFu;
  int i;

  for (i = 0; i < count; i++)
    check = (check << 1 | check >> 31) ^ words[i];
  return check;
}

/* Payload bit reader over the array, bounded by LENGTH */
struct reader {
  int base;
  int length;
  int position;
  int overrun;
};

static int read_bit(struct reader *reader)
{
  int bit;

  if (reader->position >= reader->length) {
    reader->overrun = 1;
    return 0;
  }
  bit = (int)(array[reader->base + reader->position / 32] >> (reader->position % 32) & 1u);
  reader->position++;
  return bit;
}

/* Decodes the image at word a into values; returns its word count, or 0 when invalid */
static int decode_at(int a, struct spare values[CMB_MAX_MEMS][MAX_SPARES])
{
  static struct spare staged[CMB_MAX_MEMS][MAX_SPARES];
  struct reader reader;
  uint32_t header, length;
  int payload_words, mem, spare, rows, count, k;

  if (a + 1 >= FUSE_WORDS)
    return 0;
  header = array[a + 1];
  length = header & 0xffffu;
  if ((header >> 16) != (~length & 0xffffu))
    return 0;
  payload_words = (int)((length + 31) / 32);
  if (a + 2 + payload_words > FUSE_WORDS - 1)
    return 0;

  memcpy(staged, values, sizeof(staged));
  reader.base = a + 2;
  reader.length = (int)length;
  reader.position = 0;
  reader.overrun = 0;
  for (mem = 0; mem < CMB_MAX_MEMS; mem++) {
    count = spares_of(mem, &rows);
    if (count == 0)
      continue;
    if (!read_bit(&reader))
      continue;
    for (spare = 0; spare < count; spare++) {
      int load = read_bit(&reader);
      int retire = read_bit(&reader);

      if (load && retire)
        return 0;
      if (load) {
        int address = 0;

        for (k = 0; k < address_bits(mem, spare); k++)
          address |= read_bit(&reader) << k;
        staged[mem][spare].enable = 1;
        staged[mem][spare].retired = 0;
        staged[mem][spare].address = address;
      } else if (retire) {
        staged[mem][spare].enable = 0;
        staged[mem][spare].retired = 1;
        staged[mem][spare].address = 0;
      }
    }
  }
  if (reader.overrun || reader.position != reader.length)
    return 0;
  if (cmb_fuse_check(&array[a], 2 + payload_words) != array[a + 2 + payload_words])
    return 0;
  memcpy(values, staged, sizeof(staged));
  return payload_words + 3;
}

/* The power-up search over the whole array */
static void search(struct spare values[CMB_MAX_MEMS][MAX_SPARES], int *valid, int *bad, int *next)
{
  int a = 0, highest = -1, image_end = 0, i;

  memset(values, 0, sizeof(fused));
  *valid = 0;
  *bad = 0;
  for (i = 0; i < FUSE_WORDS; i++)
    if (array[i])
      highest = i;
  while (a < FUSE_WORDS) {
    int words;

    if (array[a] != FUSE_MARKER) {
      a++;
      continue;
    }
    words = decode_at(a, values);
    if (words == 0) {
      (*bad)++;
      a++;
      continue;
    }
    (*valid)++;
    a += words;
    image_end = a;
  }
  *next = highest + 1 > image_end ? highest + 1 : image_end;
}

/* Writes the planned actions as an image at word a; returns its word count, or -1 */
static int encode_at(int a, struct plan plans[CMB_MAX_MEMS][MAX_SPARES], int commit)
{
  uint32_t words[FUSE_WORDS];
  int length = 0, mem, spare, rows, count, k, payload_words, total;

  memset(words, 0, sizeof(words));
#define PUT(bit)                                                      \
  do {                                                                \
    if (length < 32 * (FUSE_WORDS - 3) && (bit))                      \
      words[2 + length / 32] |= 1u << (length % 32);                  \
    length++;                                                         \
  } while (0)

  for (mem = 0; mem < CMB_MAX_MEMS; mem++) {
    int present_bit = 0;

    count = spares_of(mem, &rows);
    if (count == 0)
      continue;
    for (spare = 0; spare < count; spare++)
      present_bit |= plans[mem][spare].action != ACTION_KEEP;
    PUT(present_bit);
    if (!present_bit)
      continue;
    for (spare = 0; spare < count; spare++) {
      int action = plans[mem][spare].action;

      PUT(action == ACTION_LOAD);
      PUT(action == ACTION_RETIRE);
      if (action == ACTION_LOAD)
        for (k = 0; k < address_bits(mem, spare); k++)
          PUT(plans[mem][spare].address >> k & 1);
    }
  }
#undef PUT

  payload_words = (length + 31) / 32;
  total = payload_words + 3;
  if (a < 0 || a + total > FUSE_WORDS)
    return -1;
  words[0] = FUSE_MARKER;
  words[1] = (uint32_t)length | (~(uint32_t)length & 0xffffu) << 16;
  words[2 + payload_words] = cmb_fuse_check(words, 2 + payload_words);
  if (commit)
    for (k = 0; k < total; k++)
      array[a + k] |= words[k];
  return total;
}

/* DPI-C entry points */
void cmb_fuse_clear(void)
{
  memset(array, 0, sizeof(array));
  memset(fused, 0, sizeof(fused));
  memset(present, 0, sizeof(present));
  memset(planned, 0, sizeof(planned));
  images = bad_images = next_word = burn_word = 0;
}

void cmb_fuse_set_word(int index, int value)
{
  if (index >= 0 && index < FUSE_WORDS)
    array[index] = (uint32_t)value;
}

int cmb_fuse_get_word(int index) { return index >= 0 && index < FUSE_WORDS ? (int)array[index] : 0; }

int cmb_fuse_plan(int mem, int spare, int action, int address)
{
  int rows;

  if (spare < 0 || spare >= spares_of(mem, &rows) || action < ACTION_KEEP || action > ACTION_RETIRE)
    return -1;
  if (address < 0 || address >= 1 << address_bits(mem, spare))
    return -1;
  planned[mem][spare].action = action;
  planned[mem][spare].address = action == ACTION_LOAD ? address : 0;
  return 0;
}

int cmb_fuse_encode(int at)
{
  int words = encode_at(at, planned, 1);

  memset(planned, 0, sizeof(planned));
  return words;
}

int cmb_fuse_load(void)
{
  search(fused, &images, &bad_images, &next_word);
  return images;
}

int cmb_fuse_bad_images(void) { return bad_images; }

int cmb_fuse_next_word(void) { return next_word; }

int cmb_fuse_burn_word(void) { return burn_word; }

int cmb_fuse_spare(int mem, int spare)
{
  int rows;

  if (spare < 0 || spare >= spares_of(mem, &rows))
    return -1;
  return pack_spare(&fused[mem][spare]);
}

int cmb_fuse_set_present(int mem, int spare, int value)
{
  int rows;

  if (spare < 0 || spare >= spares_of(mem, &rows))
    return -1;
  present[mem][spare] = unpack_spare(value);
  return 0;
}

/* BURN: the delta of the present values over the fused ones, appended at the next free word */
int cmb_fuse_burn(void)
{
  static struct spare now_fused[CMB_MAX_MEMS][MAX_SPARES];
  static struct plan delta[CMB_MAX_MEMS][MAX_SPARES];
  int valid, bad, next, mem, spare, rows, count, any = 0;

  search(now_fused, &valid, &bad, &next);
  burn_word = next;
  memset(delta, 0, sizeof(delta));
  for (mem = 0; mem < CMB_MAX_MEMS; mem++) {
    count = spares_of(mem, &rows);
    for (spare = 0; spare < count; spare++) {
      const struct spare *v = &present[mem][spare];
      const struct spare *f = &now_fused[mem][spare];

      if (v->retired && !f->retired) {
        delta[mem][spare].action = ACTION_RETIRE;
      } else if (v->enable && !v->retired && !(f->enable && !f->retired && f->address == v->address)) {
        delta[mem][spare].action = ACTION_LOAD;
        delta[mem][spare].address = v->address;
      }
      any |= delta[mem][spare].action != ACTION_KEEP;
    }
  }
  next_word = next;
  if (!any)
    return CMB_BURN_NOTHING;
  if (encode_at(next, delta, 0) < 0)
    return CMB_BURN_NO_ROOM;
  encode_at(next, delta, 1);
  search(now_fused, &valid, &bad, &next_word);
  return CMB_BURN_GOOD;
}
