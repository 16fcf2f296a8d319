/* Data backgrounds on physical rows and columns */
#include "cmb_model_int.h"

static int set_levels(const struct cmb_type *type, int set)
{
  switch (set) {
  case 4:
  case 8:
    return cmb_clog2(type->width) + 1;
  case 5:
    return 2;
  case 6:
  case 9:
    return 4;
  case 7:
    return type->width + 1;
  default:
    return 1;
  }
}

int cmb_bg_bit(const struct cmb_type *type, int set, int index, int row, int column, int bit)
{
  int mux = type->mux;
  int physical;

  if (set >= 4 && (index < 0 || index >= set_levels(type, set)))
    return 0;

  physical = bit * mux + column;
  if (type->odd_mirror && (bit & 1))
    physical = bit * mux + (mux - 1 - column);

  switch (set) {
  case 1:
    return (row + physical) & 1;
  case 2:
    return row & 1;
  case 3:
    return physical & 1;
  case 4:
  case 8:
    return index == 0 ? 0 : (bit >> (index - 1)) & 1;
  case 5:
    return index == 0 ? 0 : bit & 1;
  case 6:
    if (index == 1)
      return bit % 3 == 2;
    if (index == 2)
      return bit % 3 == 0;
    if (index == 3)
      return bit % 3 != 1;
    return 0;
  case 7:
    return index == 0 ? 0 : bit == index - 1;
  case 9:
    if (index == 1)
      return bit % 3 == 2;
    if (index == 2)
      return bit % 3 == 1;
    if (index == 3)
      return bit % 3 != 0;
    return 0;
  default:
    return 0;
  }
}

void cmb_background(const struct cmb_type *type, int set, int index, int row, int column, cmb_word *out)
{
  int i;

  cmb_word_zero(out);
  for (i = 0; i < type->width; i++)
    if (cmb_bg_bit(type, set, index, row, column, i))
      cmb_word_set_bit(out, i, 1);
}
