/* Memory-type table and data-word helpers */
#include <string.h>

#include "cmb_model_int.h"

/* Typed in from the memory-type table of the interface specification */
const struct cmb_type cmb_types[CMB_SIM_TYPES] = {
  /* name    depth width kind         mux rows  sr sc lat org                 wt pw mb  bb tw cr om taps     tr  E  n   k */
  {"spad",  4096, 144, CMB_MEM_1RW,  4, 1024, 2, 2, 2, CMB_ORG_INTERLEAVED, 8, 8, 16, 9, 1, 0, 1, 0x8f4b4a, 1, 2, 72, 64},
  {"cache", 8192, 64,  CMB_MEM_1RW,  8, 1024, 4, 2, 3, CMB_ORG_INTERLEAVED, 6, 6, 8,  8, 0, 1, 0, 0x3f3d3c, 1, 0, 0,  0},
  {"buf",   1536, 128, CMB_MEM_1RW,  4, 384,  2, 1, 2, CMB_ORG_INTERLEAVED, 6, 6, 0,  0, 1, 1, 0, 0x7e6563, 1, 0, 0,  0},
  {"fifo",  2048, 72,  CMB_MEM_1R1W, 4, 512,  2, 1, 1, CMB_ORG_SUBARRAY,    4, 8, 8,  9, 0, 0, 1, 0x421913, 1, 1, 72, 64},
  {"rf",    256,  256, CMB_MEM_1RW,  1, 256,  0, 0, 1, CMB_ORG_ADJACENT,    3, 3, 32, 8, 0, 0, 0, 0, 0, 0, 0,  0},
  {"ta",    64,   16,  CMB_MEM_1RW,  4, 16,   2, 2, 1, CMB_ORG_INTERLEAVED, 2, 2, 2,  8, 1, 1, 1, 0, 0, 0, 0,  0},
  {"tb",    40,   8,   CMB_MEM_1RW,  2, 20,   2, 1, 3, CMB_ORG_ADJACENT,    1, 1, 0,  0, 1, 0, 0, 0, 0, 0, 0,  0},
  {"tc",    32,   12,  CMB_MEM_1R1W, 2, 16,   1, 1, 2, CMB_ORG_SUBARRAY,    1, 2, 2,  6, 0, 0, 1, 0, 0, 0, 0,  0},
  {"td",    16,   4,   CMB_MEM_1RW,  2, 8,    0, 0, 1, CMB_ORG_ADJACENT,    1, 1, 4,  1, 0, 0, 0, 0, 0, 0, 0,  0},
  {"la",    256,  32,  CMB_MEM_1RW,  2, 128,  4, 2, 1, CMB_ORG_ADJACENT,    1, 1, 0,  0, 0, 0, 0, 0, 0, 0, 0,  0},
  {"lb",    2048, 39,  CMB_MEM_1RW,  2, 1024, 0, 0, 1, CMB_ORG_ADJACENT,    2, 2, 0,  0, 0, 0, 0, 0, 0, 1, 39, 32},
  {"lc",    256,  256, CMB_MEM_1RW,  1, 256,  0, 0, 1, CMB_ORG_ADJACENT,    3, 3, 0,  0, 0, 0, 0, 0, 0, 0, 0,  0},
  {"ld",    128,  64,  CMB_MEM_1R1W, 2, 64,   0, 0, 1, CMB_ORG_ADJACENT,    2, 4, 8,  8, 0, 0, 0, 0, 0, 0, 0,  0},
  {"brom",  8192, 32,  CMB_MEM_ROM,  8, 1024, 0, 0, 2, CMB_ORG_ADJACENT,    3, 3, 0,  0, 0, 1, 0, 0x160201, 0, 0, 0,  0},
  {"lrom",  1536, 80,  CMB_MEM_ROM,  4, 384,  0, 0, 3, CMB_ORG_ADJACENT,    4, 4, 0,  0, 1, 0, 0, 0x4f2b2a, 0, 0, 0,  0},
  {"ra",    48,   24,  CMB_MEM_ROM,  2, 24,   0, 0, 1, CMB_ORG_ADJACENT,    1, 1, 0,  0, 1, 0, 0, 0x171611, 0, 0, 0,  0},
  {"rb",    48,   40,  CMB_MEM_ROM,  4, 12,   0, 0, 3, CMB_ORG_ADJACENT,    1, 1, 0,  0, 0, 1, 0, 0x261513, 0, 0, 0,  0},
  {"te",    48,   10,  CMB_MEM_1R1W, 4, 12,   1, 1, 2, CMB_ORG_INTERLEAVED, 1, 2, 2,  5, 1, 1, 0, 0, 0, 0, 0,  0},
  {"tf",    32,   16,  CMB_MEM_1RW,  2, 16,   1, 1, 1, CMB_ORG_INTERLEAVED, 1, 1, 2,  8, 0, 1, 0, 0x0f0d04, 1, 0, 0,  0},
  {"tg",    24,   8,   CMB_MEM_1RW,  2, 12,   0, 0, 2, CMB_ORG_ADJACENT,    1, 1, 0,  0, 1, 0, 0, 0x060504, 1, 0, 0,  0},
  {"th",    16,   12,  CMB_MEM_1R1W, 2, 8,    0, 0, 3, CMB_ORG_SUBARRAY,    1, 2, 2,  6, 0, 0, 1, 0x060401, 1, 0, 0,  0},
  {"ea",    32,   26,  CMB_MEM_1RW,  2, 16,   1, 1, 1, CMB_ORG_INTERLEAVED, 1, 1, 2,  13, 0, 1, 0, 0x060201, 1, 2, 13, 8},
  {"eb",    48,   22,  CMB_MEM_1R1W, 4, 12,   1, 1, 3, CMB_ORG_ADJACENT,    1, 2, 0,  0, 1, 0, 1, 0x151515, 1, 1, 22, 16},
  {"w16",   16,   16,  CMB_MEM_1RW,  2, 8,    0, 0, 1, CMB_ORG_ADJACENT,    1, 1, 0,  0, 0, 0, 0, 0, 0, 0, 0,  0},
};

void cmb_word_zero(cmb_word *word) { memset(word, 0, sizeof(*word)); }

int cmb_word_bit(const cmb_word *word, int bit) { return (int)((word->w[bit >> 5] >> (bit & 31)) & 1u); }

void cmb_word_set_bit(cmb_word *word, int bit, int value)
{
  uint32_t one = 1u << (bit & 31);

  if (value)
    word->w[bit >> 5] |= one;
  else
    word->w[bit >> 5] &= ~one;
}

void cmb_word_ones(cmb_word *word, int bits)
{
  int i;

  for (i = 0; i < CMB_DATA_WORDS; i++) {
    int low = i * 32;

    if (bits >= low + 32)
      word->w[i] = 0xffffffffu;
    else if (bits > low)
      word->w[i] = (1u << (bits - low)) - 1u;
    else
      word->w[i] = 0;
  }
}

void cmb_word_to_sv(const cmb_word *word, svBitVecVal *out)
{
  int i;

  for (i = 0; i < CMB_DATA_WORDS; i++)
    out[i] = word->w[i];
}

void cmb_word_from_sv(cmb_word *word, const svBitVecVal *in)
{
  int i;

  for (i = 0; i < CMB_DATA_WORDS; i++)
    word->w[i] = in[i];
}

int cmb_clog2(int value)
{
  int result = 0;

  while ((1 << result) < value)
    result++;
  return result;
}

/* Byte j enabled when bit (j mod 4) of the pattern is set */
uint32_t cmb_byte_enables(const struct cmb_type *type, int pattern)
{
  uint32_t enables = 0;
  int j;

  for (j = 0; j < type->mask_bytes; j++)
    if ((pattern >> (j % 4)) & 1)
      enables |= 1u << j;
  return enables;
}

/* Data bits covered by a byte-enable vector; a type without a mask has every bit */
void cmb_mask_bits(const struct cmb_type *type, uint32_t enables, cmb_word *bits)
{
  int j, k;

  if (type->mask_bytes == 0) {
    cmb_word_ones(bits, type->width);
    return;
  }
  cmb_word_zero(bits);
  for (j = 0; j < type->mask_bytes; j++)
    if ((enables >> j) & 1u)
      for (k = 0; k < type->byte_bits; k++)
        cmb_word_set_bit(bits, j * type->byte_bits + k, 1);
}

int cmb_is_rom(int type) { return type >= 0 && type < CMB_SIM_TYPES && cmb_types[type].kind == CMB_MEM_ROM; }

/* Polynomial terms below x^width */
void cmb_sig_poly(const struct cmb_type *type, cmb_word *poly)
{
  cmb_word_zero(poly);
  cmb_word_set_bit(poly, 0, 1);
  cmb_word_set_bit(poly, (int)(type->sig_taps >> 16 & 0xffu), 1);
  cmb_word_set_bit(poly, (int)(type->sig_taps >> 8 & 0xffu), 1);
  cmb_word_set_bit(poly, (int)(type->sig_taps & 0xffu), 1);
}

/* S' = (S << 1 mod 2^W) ^ (S[W-1] ? P : 0) ^ d */
void cmb_sig_step(const struct cmb_type *type, cmb_word *sig, const cmb_word *data)
{
  cmb_word poly, ones;
  int top = cmb_word_bit(sig, type->width - 1);
  int i;

  cmb_sig_poly(type, &poly);
  cmb_word_ones(&ones, type->width);
  for (i = CMB_DATA_WORDS - 1; i >= 0; i--)
    sig->w[i] = sig->w[i] << 1 | (i > 0 ? sig->w[i - 1] >> 31 : 0);
  for (i = 0; i < CMB_DATA_WORDS; i++)
    sig->w[i] = ((sig->w[i] ^ (top ? poly.w[i] : 0)) ^ data->w[i]) & ones.w[i];
}
