/* Self-test of the transparent check, streams and runs */
#include "model_check.h"

/* Transparent in-field test */
static struct elem_spec tran_elem(int order, int count, const unsigned *ops, int signature)
{
  struct elem_spec spec;
  int k;

  memset(&spec, 0, sizeof(spec));
  spec.order = order;
  spec.op_count = count;
  for (k = 0; k < count; k++)
    spec.ops[k] = ops[k];
  spec.signature = signature;
  return spec;
}

/* ⇑(r), ⇓(r) as signature elements, then ⇑(rD, w¬D) and ⇑(r¬D, wD) */
static void tran_base(struct elem_spec base[4])
{
  static const unsigned read[1] = {R(CMB_SRC_D)};
  static const unsigned flip[2] = {R(CMB_SRC_D), W(CMB_SRC_ND)};
  static const unsigned back[2] = {R(CMB_SRC_ND), W(CMB_SRC_D)};

  base[0] = tran_elem(CMB_ORDER_UP, 1, read, 1);
  base[1] = tran_elem(CMB_ORDER_DOWN, 1, read, 1);
  base[2] = tran_elem(CMB_ORDER_UP, 2, flip, 0);
  base[3] = tran_elem(CMB_ORDER_UP, 2, back, 0);
}

static void tran_load(const struct elem_spec *elems, int count)
{
  int e;

  cmb_model_select_program(CMB_PROG_RAM);
  for (e = 0; e < count; e++)
    load_elem(e, &elems[e]);
  load_end(count);
}

/* A program refused only in transparent mode, at element at */
static void tran_refused_at(const char *what, const struct elem_spec *elems, int count, int at)
{
  char text[120];

  tran_load(elems, count);
  cmb_model_set_transparent(1);
  snprintf(text, sizeof(text), "transparent refuses %s", what);
  expect_ll(text, cmb_model_refused_element(), at);
  cmb_model_set_transparent(0);
  snprintf(text, sizeof(text), "ordinary run accepts %s", what);
  expect_ll(text, cmb_model_check_program(), 0);
}

static void tran_refused(const char *what, const struct elem_spec *elems, int count)
{
  tran_refused_at(what, elems, count, count - 1);
}

static void tran_accepted(const char *what, const struct elem_spec *elems, int count)
{
  char text[120];

  tran_load(elems, count);
  cmb_model_set_transparent(1);
  snprintf(text, sizeof(text), "transparent accepts %s", what);
  expect_ll(text, cmb_model_refused_element(), -1);
  cmb_model_set_transparent(0);
}

/* Word-oriented element on a set, with its index mode, index and class */
static struct elem_spec word_elem(int order, int count, const unsigned *ops, int set, int mode, int index, int intra)
{
  struct elem_spec spec = tran_elem(order, count, ops, 0);

  spec.bg_set = set;
  spec.bg_mode = mode;
  spec.bg_index = index;
  spec.intra = intra;
  return spec;
}

static struct elem_spec loop_elem(struct elem_spec spec, int mode, int count)
{
  spec.loop_begin = 1;
  spec.loop_end = 1;
  spec.loop_mode = mode;
  spec.loop_count = count;
  return spec;
}

/* Signature elements, then the body, then END */
static int with_signatures(struct elem_spec *elems, const struct elem_spec *body, int count)
{
  struct elem_spec base[4];

  tran_base(base);
  elems[0] = base[0];
  elems[1] = base[1];
  memcpy(&elems[2], body, (size_t)count * sizeof(*body));
  return count + 2;
}

static void test_transparent_check(void)
{
  static const unsigned keep[3] = {R(CMB_SRC_D), W(CMB_SRC_ND), W(CMB_SRC_D)};
  static const unsigned leave[3] = {R(CMB_SRC_D), W(CMB_SRC_D), W(CMB_SRC_ND)};
  static const unsigned level[5] = {R(CMB_SRC_P), W(CMB_SRC_ND), R(CMB_SRC_ND), W(CMB_SRC_D), R(CMB_SRC_D)};
  static const unsigned stay[3] = {R(CMB_SRC_D), W(CMB_SRC_ND), R(CMB_SRC_ND)};
  static const unsigned rise[2] = {R(CMB_SRC_P), W(CMB_SRC_D)};
  static const unsigned fall[2] = {R(CMB_SRC_D), W(CMB_SRC_P)};
  static const unsigned flip[4] = {R(CMB_SRC_D), W(CMB_SRC_ND), R(CMB_SRC_ND), W(CMB_SRC_D)};
  static const unsigned invert[2] = {R(CMB_SRC_D), W(CMB_SRC_ND)};
  struct elem_spec base[4], elems[8], body[4];
  int count;

  cmb_model_reset();
  tran_base(base);
  tran_accepted("the base program", base, 4);
  tran_load(base, 4);
  expect_ll("base program accepted in an ordinary run", cmb_model_check_program(), 0);

  /* Element fields */
  memcpy(elems, base, sizeof(base));
  elems[2].ops[1] |= MASKED;
  tran_refused_at("a byte mask", elems, 4, 2);
  memcpy(elems, base, sizeof(base));
  elems[2].complement = 1;
  tran_refused_at("complement", elems, 4, 2);
  memcpy(elems, base, sizeof(base));
  elems[2].pair = CMB_PAIR_COL_NEXT;
  tran_refused_at("a pair", elems, 4, 2);
  memcpy(elems, base, sizeof(base));
  elems[3].bg_mode = CMB_BGM_LAST;
  tran_refused("index mode 2", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[3].walk = 1;
  tran_refused("a second walk", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[0].walk = 1;
  tran_refused_at("a walk other than the first signature element's", elems, 4, 1);
  memcpy(elems, base, sizeof(base));
  elems[0].walk = elems[1].walk = elems[2].walk = elems[3].walk = 1;
  tran_accepted("fast row throughout", elems, 4);

  /* Signature elements */
  memcpy(elems, base, sizeof(base));
  elems[4] = base[0];
  tran_refused("a signature element after a march element", elems, 5);
  memcpy(elems, base, sizeof(base));
  elems[1].ops[0] = R(CMB_SRC_ND);
  tran_refused_at("a signature element reading not D", elems, 4, 1);
  memcpy(elems, base, sizeof(base));
  elems[1].bg_set = 1;
  tran_refused_at("a signature element on a checkerboard", elems, 4, 1);
  memcpy(elems, base, sizeof(base));
  elems[1] = loop_elem(elems[1], CMB_LOOP_FIXED, 1);
  tran_refused_at("a signature element with loop marks", elems, 4, 1);
  memcpy(elems, base, sizeof(base));
  elems[3].order = CMB_ORDER_DOWN;
  elems[1] = base[0];
  tran_refused("a down element without a down signature element", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[2].order = CMB_ORDER_EITHER;
  elems[0].order = CMB_ORDER_DOWN;
  tran_refused_at("an either element without an up signature element", elems, 4, 2);

  /* Kept pattern of solid elements */
  memcpy(elems, base, sizeof(base));
  elems[3].ops[0] = R(CMB_SRC_D);
  tran_refused("a first read of D under not D", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[2].ops[0] = W(CMB_SRC_D);
  tran_refused_at("a first op that writes", elems, 4, 2);
  tran_refused_at("END under not D", base, 3, 3);
  memcpy(elems, base, sizeof(base));
  elems[2] = tran_elem(CMB_ORDER_UP, 3, keep, 0);
  tran_accepted("the pattern of the last write (D)", elems, 3);
  elems[2] = tran_elem(CMB_ORDER_UP, 3, leave, 0);
  tran_refused_at("the pattern of the last write (not D)", elems, 3, 3);
  memcpy(elems, base, sizeof(base));
  memset(&elems[3], 0, sizeof(elems[3]));
  elems[3].kind = CMB_KIND_DELAY;
  elems[3].delay_count = 5;
  elems[4] = base[3];
  tran_accepted("a delay between the elements", elems, 5);
  elems[4].ops[0] = R(CMB_SRC_D);
  elems[4].ops[1] = W(CMB_SRC_ND);
  tran_refused("a delay taken as a reset of the pattern", elems, 5);

  /* Sources and sets that name the same pattern */
  memcpy(elems, base, sizeof(base));
  elems[2].ops[1] = W(CMB_SRC_NP);
  elems[3].ops[0] = R(CMB_SRC_NP);
  tran_accepted("not P on the solid set", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[3].bg_mode = CMB_BGM_LOOP;
  elems[3].bg_index = 7;
  tran_accepted("any index of the solid set", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[3].bg_set = 5;
  elems[3].bg_index = 2;
  tran_accepted("set 5 beyond its range", elems, 4);
  elems[3].bg_index = 1;
  tran_refused("set 5 at level 1 under solid not D", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[3].bg_set = 1;
  tran_refused("a checkerboard read under solid not D", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[2].bg_set = 2;
  elems[2].ops[0] = R(CMB_SRC_P);
  tran_refused_at("a row stripe, whose P is itself, read under solid D", elems, 4, 2);
  memcpy(elems, base, sizeof(base));
  elems[2].bg_set = 8;
  elems[3].bg_set = 4;
  elems[2].bg_index = elems[3].bg_index = 2;
  tran_refused_at("set 8 level 2 read under solid D", elems, 4, 2);
  body[0] = word_elem(CMB_ORDER_UP, 2, rise, 8, CMB_BGM_FIXED, 1, 0);
  body[1] = word_elem(CMB_ORDER_DOWN, 4, flip, 4, CMB_BGM_FIXED, 1, 0);
  body[2] = word_elem(CMB_ORDER_UP, 2, fall, 4, CMB_BGM_FIXED, 1, 0);
  count = with_signatures(elems, body, 3);
  tran_accepted("a fixed-index pair of word elements, set 8 read as set 4", elems, count);
  count = with_signatures(elems, body, 2);
  tran_refused_at("END at set 4 level 1", elems, count, count);

  /* Organizations */
  memcpy(elems, base, sizeof(base));
  elems[2].intra = 1;
  tran_refused("class 1 ahead of a class 0 read of not D", elems, 4);
  elems[3].intra = 1;
  tran_accepted("two class 1 elements", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[2].intra = elems[3].intra = 2;
  tran_accepted("two class 2 elements", elems, 4);
  elems[3].intra = 1;
  tran_refused("a class 1 read after a class 2 write", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[2].invert = 1;
  tran_refused("class 0 inverted, taken by no type", elems, 4);
  elems[3].invert = 1;
  tran_accepted("two elements taken by no type", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[2].intra = elems[3].intra = 1;
  elems[3].invert = 1;
  tran_refused("the sub-array part of a class 1 write read as not D", elems, 4);
  memcpy(elems, base, sizeof(base));
  elems[2].intra = 1;
  elems[3].intra = 2;
  tran_refused_at("END with the interleaved part at not D", elems, 4, 4);

  /* Loops */
  cmb_model_select_program(CMB_PROG_TRAN_CM_UCFST);
  cmb_model_set_transparent(1);
  expect_ll("select 14 accepted", cmb_model_refused_element(), -1);
  cmb_model_set_transparent(0);
  body[0] = loop_elem(word_elem(CMB_ORDER_EITHER, 5, level, 4, CMB_BGM_LOOP, 1, 1), CMB_LOOP_LOG2B, 1);
  count = with_signatures(elems, body, 1);
  tran_accepted("the loop of select 14 alone", elems, count);
  elems[2].intra = 0;
  tran_accepted("the loop of select 14 on every organization", elems, count);
  elems[2].loop_count = 0;
  tran_refused("a set 4 loop that ends inside the set's range", elems, count);
  elems[2] = body[0];
  elems[2].bg_index = 2;
  tran_refused("a loop whose first read is not what the elements before it left", elems, count);
  elems[2] = body[0];
  elems[2].ops[0] = R(CMB_SRC_D);
  tran_refused("a loop that reads D first", elems, count);
  elems[2] = loop_elem(word_elem(CMB_ORDER_EITHER, 3, stay, 4, CMB_BGM_LOOP, 1, 1), CMB_LOOP_LOG2B, 1);
  elems[2].ops[0] = R(CMB_SRC_P);
  tran_refused("a body that leaves the inverse of its level", elems, count);
  elems[2] = loop_elem(word_elem(CMB_ORDER_EITHER, 2, rise, 4, CMB_BGM_LOOP, 0, 0), CMB_LOOP_LOG2B, 2);
  tran_accepted("a loop from level 0, whose first P is level 0", elems, count);
  elems[2] = loop_elem(word_elem(CMB_ORDER_EITHER, 5, level, 7, CMB_BGM_LOOP, 1, 1), CMB_LOOP_B, 1);
  tran_accepted("set 7 under count mode 2", elems, count);
  elems[2].loop_mode = CMB_LOOP_LOG2B;
  tran_refused("set 7 under count mode 1", elems, count);
  elems[2] = loop_elem(word_elem(CMB_ORDER_EITHER, 5, level, 6, CMB_BGM_LOOP, 1, 2), CMB_LOOP_FIXED, 3);
  tran_refused_at("a set 6 loop of count 3, which ends at level 3", elems, count, count);
  elems[2].loop_count = 4;
  tran_accepted("a set 6 loop of count 4, which ends beyond the range", elems, count);
  elems[2].loop_mode = CMB_LOOP_LOG2B;
  elems[2].loop_count = 1;
  tran_refused("set 6 under count mode 1", elems, count);

  /* A loop over a fixed level keeps it after a fixed count only */
  body[0] = word_elem(CMB_ORDER_UP, 2, rise, 4, CMB_BGM_FIXED, 1, 0);
  body[1] = loop_elem(word_elem(CMB_ORDER_EITHER, 4, flip, 4, CMB_BGM_FIXED, 1, 0), CMB_LOOP_FIXED, 2);
  body[2] = word_elem(CMB_ORDER_UP, 2, fall, 4, CMB_BGM_FIXED, 1, 0);
  count = with_signatures(elems, body, 3);
  tran_accepted("a fixed-level loop of count 2", elems, count);
  elems[3].loop_mode = CMB_LOOP_LOG2B;
  tran_refused_at("a fixed-level loop under count mode 1", elems, count, 3);

  /* Two elements in the body, the second one's write kept */
  body[0] = loop_elem(word_elem(CMB_ORDER_EITHER, 2, rise, 4, CMB_BGM_LOOP, 1, 0), CMB_LOOP_LOG2B, 1);
  body[0].loop_end = 0;
  body[1] = word_elem(CMB_ORDER_EITHER, 2, invert, 4, CMB_BGM_LOOP, 1, 0);
  body[1].loop_end = 1;
  count = with_signatures(elems, body, 2);
  tran_refused_at("a two-element body that leaves the inverse of its level", elems, count, 3);
  body[1].ops[1] = W(CMB_SRC_D);
  count = with_signatures(elems, body, 2);
  tran_accepted("a two-element body", elems, count);
  body[1] = word_elem(CMB_ORDER_EITHER, 2, invert, 0, CMB_BGM_FIXED, 0, 0);
  body[1].loop_end = 1;
  count = with_signatures(elems, body, 2);
  tran_refused_at("a body element that reads solid D after a level write", elems, count, 3);

  /* Selects 12 to 14 */
  cmb_model_set_transparent(1);
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_CM);
  expect_ll("select 12 accepted", cmb_model_check_program(), 0);
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_LR);
  expect_ll("select 13 accepted", cmb_model_check_program(), 0);
  cmb_model_select_program(CMB_PROG_TRAN_CM_UCFST);
  expect_ll("select 14 accepted", cmb_model_check_program(), 0);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  expect_ll("March C- refused in transparent mode", cmb_model_refused_element(), 0);
  cmb_model_select_program(CMB_PROG_CM_UCFST);
  expect_ll("select 5 refused in transparent mode", cmb_model_refused_element(), 0);
  cmb_model_select_program(CMB_PROG_ROM_SIG);
  expect_ll("select 10 accepted in transparent mode", cmb_model_check_program(), 0);
  cmb_model_set_transparent(0);
}

static void test_transparent_types(void)
{
  static const int capable[CMB_NUM_TYPES] = {1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0,
                                                  0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1};
  static const unsigned taps[9][2] = {{SPAD, 0x8f4b4a}, {CACHE, 0x3f3d3c}, {BUF, 0x7e6563},
                                      {FIFO, 0x421913}, {TF, 0x0f0d04},  {TG, 0x060504},
                                      {TH, 0x060401},   {EA, 0x060201},    {EB, 0x151515}};
  static const int gaps[9] = {3, 4, 3, 2, 2, 3, 4, 2, 4};
  const struct cmb_type *tf = &cmb_types[TF], *tg = &cmb_types[TG], *th = &cmb_types[TH];
  char what[80];
  int t, select;

  expect_ll("tf shape", tf->depth * 1000 + tf->width, 32016);
  expect_ll("tf layout", tf->mux * 1000 + tf->rows * 10 + tf->latency, 2161);
  expect_ll("tf spares and mask", tf->spare_rows * 1000 + tf->spare_cols * 100 + tf->mask_bytes * 10 + tf->byte_bits / 8,
            1121);
  expect_ll("tf scramble", tf->org * 1000 + tf->row_twist * 100 + tf->col_reverse * 10 + tf->odd_mirror,
            CMB_ORG_INTERLEAVED * 1000 + 10);
  expect_ll("tg shape", tg->depth * 1000 + tg->width, 24008);
  expect_ll("tg layout", tg->mux * 1000 + tg->rows * 10 + tg->latency, 2122);
  expect_ll("tg scramble", tg->org * 1000 + tg->row_twist * 100 + tg->col_reverse * 10 + tg->odd_mirror,
            CMB_ORG_ADJACENT * 1000 + 100);
  expect_ll("tg spares and mask", tg->spare_rows + tg->spare_cols + tg->mask_bytes, 0);
  expect_ll("th shape", th->depth * 1000 + th->width, 16012);
  expect_ll("th kind", th->kind, CMB_MEM_1R1W);
  expect_ll("th layout", th->mux * 1000 + th->rows * 10 + th->latency, 2083);
  expect_ll("th mask", th->mask_bytes * 10 + th->byte_bits, 26);
  expect_ll("th scramble", th->org * 1000 + th->row_twist * 100 + th->col_reverse * 10 + th->odd_mirror,
            CMB_ORG_SUBARRAY * 1000 + 1);
  for (t = 0; t < CMB_NUM_TYPES; t++) {
    snprintf(what, sizeof(what), "%s transparent-capable", cmb_types[t].name);
    expect_ll(what, cmb_types[t].transparent, capable[t]);
  }
  expect_ll("w16 is not transparent-capable", cmb_types[CMB_TYPE_W16].transparent, 0);

  /* Ops and gaps per word from the specification's table, with G = latency + 1 */
  cmb_model_reset();
  cmb_model_set_transparent(1);
  for (select = CMB_PROG_TRAN_MARCH_CM; select <= CMB_PROG_TRAN_CM_UCFST; select++) {
    static const int cycles_14[7] = {97, 92, 89, 21, 56, 57, 29};

    cmb_model_select_program(select);
    for (t = 0; t < 9; t++) {
      int type = (int)taps[t][0];
      int levels = cmb_types[type].org == CMB_ORG_SUBARRAY ? 0 : cmb_clog2(cmb_types[type].width) + 1;
      int ops = select == CMB_PROG_TRAN_MARCH_LR ? 15 : 13;
      int gap_count = 4;
      long long depth = cmb_types[type].depth;

      if (select == CMB_PROG_TRAN_CM_UCFST) {
        ops += 5 * levels;
        gap_count += levels;
      }
      snprintf(what, sizeof(what), "%s taps", cmb_types[type].name);
      expect_ll(what, cmb_types[type].sig_taps, taps[t][1]);
      snprintf(what, sizeof(what), "%s write gap", cmb_types[type].name);
      expect_ll(what, cmb_write_gap(&cmb_types[type]), gaps[t]);
      snprintf(what, sizeof(what), "select %d ops per word on %s", select, cmb_types[type].name);
      expect_ll(what, cmb_model_ops_per_memory(type), ops * depth);
      snprintf(what, sizeof(what), "select %d cycles per word on %s", select, cmb_types[type].name);
      expect_ll(what, cmb_model_cycles_per_memory(type), (ops + gap_count * gaps[t]) * depth);
      if (select == CMB_PROG_TRAN_CM_UCFST && t < 7) {
        snprintf(what, sizeof(what), "select 14 cycles per word on %s, as tabled", cmb_types[type].name);
        expect_ll(what, cmb_model_cycles_per_memory(type), cycles_14[t] * depth);
      }
    }
    expect_ll("ops per word on ra", cmb_model_ops_per_memory(RA), 2 * 48);
    expect_ll("cycles per word on ra", cmb_model_cycles_per_memory(RA), 2 * 48);
    expect_ll("ra launched", cmb_model_type_launched(RA), 1);
  }
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_CM);
  expect_ll("select 12 cycles per word on fifo", cmb_model_cycles_per_memory(FIFO) / 2048, 21);
  expect_ll("select 12 cycles per word on cache", cmb_model_cycles_per_memory(CACHE) / 8192, 29);
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_LR);
  expect_ll("select 13 cycles per word on fifo", cmb_model_cycles_per_memory(FIFO) / 2048, 23);
  expect_ll("select 13 cycles per word on cache", cmb_model_cycles_per_memory(CACHE) / 8192, 31);
  cmb_model_set_transparent(0);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  expect_ll("no gap in an ordinary run", cmb_model_cycles_per_memory(TF), 10 * 32);
}

static void test_transparent_mode(void)
{
  cmb_model_reset();
  cmb_model_add_memory(0, TF);
  cmb_model_add_memory(1, TD);
  cmb_model_add_memory(2, RA);
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_CM);
  expect_ll("select 12 without TRANSPARENT passes the program check", cmb_model_check_program(), 0);
  expect_ll("select 12 without TRANSPARENT", cmb_model_start_error(), 0x40);
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_LR);
  expect_ll("select 13 without TRANSPARENT", cmb_model_start_error(), 0x40);
  cmb_model_select_program(CMB_PROG_TRAN_CM_UCFST);
  expect_ll("select 14 without TRANSPARENT passes the program check", cmb_model_refused_element(), -1);
  expect_ll("select 14 without TRANSPARENT", cmb_model_start_error(), 0x40);
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_LR);
  cmb_model_set_transparent(1);
  expect_ll("transparent with td enabled", cmb_model_start_error(), 0x40);
  cmb_model_predict();
  expect_ll("mode error runs nothing", cmb_model_op_count(0) + cmb_model_tested(0) + cmb_model_sessions(), 0);
  cmb_model_set_enable(1, 0);
  expect_ll("transparent with td disabled and a ROM enabled", cmb_model_start_error(), 0);
  cmb_model_predict();
  expect_ll("tf runs", cmb_model_op_count(0), 15 * 32);
  expect_ll("ra runs", cmb_model_op_count(2), 2 * 48);
  expect_ll("two launches", cmb_model_sessions(), 2);
  cmb_model_set_repair_mode(1, 2);
  expect_ll("repair mode with TRANSPARENT", cmb_model_start_error(), 0x40);
  cmb_model_set_transparent(0);
  cmb_model_set_infield(1);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  expect_ll("repair mode with INFIELD", cmb_model_start_error(), 0x40);
  cmb_model_set_repair_mode(0, 1);
  expect_ll("INFIELD alone", cmb_model_start_error(), 0);
  cmb_model_set_infield(0);
  cmb_model_set_budget(0);
  expect_ll("budget error alone", cmb_model_start_error(), 0x02);
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_CM);
  expect_ll("budget and mode errors together", cmb_model_start_error(), 0x42);
  cmb_model_set_transparent(1);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  expect_ll("no budget error ahead of a refused element 0", cmb_model_start_error(), 0x01);
  cmb_model_set_enable(1, 1);
  expect_ll("program and mode errors together", cmb_model_start_error(), 0x41);
  cmb_model_set_enable(1, 0);
  {
    struct elem_spec base[4];

    tran_base(base);
    base[3].ops[0] = R(CMB_SRC_D);
    tran_load(base, 4);
    expect_ll("budget error from the elements ahead of the refused one", cmb_model_start_error(), 0x03);
  }
  cmb_model_set_budget(CMB_BUDGET_RESET);
  cmb_model_set_transparent(0);
}

static void random_content(int mem, uint64_t seed)
{
  const struct cmb_type *type = &cmb_types[cmb_model_type_of(mem)];
  svBitVecVal data[8];
  cmb_word word, ones;
  int addr, i;

  cmb_word_ones(&ones, type->width);
  for (addr = 0; addr < type->depth; addr++) {
    for (i = 0; i < CMB_DATA_WORDS; i++)
      word.w[i] = (uint32_t)cmb_random_next(&seed) & ones.w[i];
    cmb_word_to_sv(&word, data);
    cmb_model_set_word(mem, addr, data);
  }
}

static uint32_t model_word(int mem, int addr)
{
  svBitVecVal data[8];

  cmb_model_get_word(mem, addr, data);
  return data[0];
}

static void test_transparent_run(void)
{
  uint32_t content[32], words[3], low;
  cmb_word data, difference, zero;
  int write, addr, i, op, bad, a, b, v, k;
  uint32_t mask;

  /* Fault-free tf from random content: select 12's stream and final content */
  cmb_model_reset();
  cmb_model_add_memory(0, TF);
  random_content(0, 11);
  for (i = 0; i < 32; i++)
    content[i] = model_word(0, i);
  cmb_model_set_transparent(1);
  cmb_model_select_program(CMB_PROG_TRAN_MARCH_CM);
  cmb_model_predict();
  expect_ll("fault-free transparent run passes", cmb_model_fail(0), 0);
  for (bad = 0, i = 0; i < 32; i++)
    bad += model_word(0, i) != content[i];
  expect_ll("fault-free run ends at its start content", bad, 0);
  for (bad = 0, op = 0; op < 13 * 32; op++) {
    static const int first_op[8] = {0, 32, 64, 160, 256, 320, 384, 416};
    static const int per_word[7] = {1, 1, 3, 3, 2, 2, 1};
    static const int descending[7] = {0, 1, 0, 0, 1, 1, 0};
    static const char *const slots[7] = {"r", "r", "rWI", "Iwr", "rW", "Iw", "r"};
    int element = 0, step, slot, address, inverted, want_write;

    while (op >= first_op[element + 1])
      element++;
    step = (op - first_op[element]) / per_word[element];
    slot = (op - first_op[element]) % per_word[element];
    address = descending[element] ? 31 - step : step;
    want_write = slots[element][slot] == 'w' || slots[element][slot] == 'W';
    inverted = slots[element][slot] == 'I' || slots[element][slot] == 'W';
    get_op(0, op, &write, &addr, &data, &mask);
    if (write != want_write || addr != address || data.w[0] != (content[address] ^ (inverted ? 0xffffu : 0)) ||
        mask != (want_write ? 3u : 0u) || cmb_model_op_lead(0, op) != (slot == 0) ||
        cmb_model_op_gap(0, op) != (want_write ? 2 : 0))
      bad++;
  }
  expect_ll("select 12 stream on tf: data, lead bit and gap", bad, 0);
  expect_ll("tf element 2 lead read cycle", cmb_model_op_cycle(0, 64), 64);
  expect_ll("tf element 2 write cycle", cmb_model_op_cycle(0, 65), 67);
  expect_ll("tf element 2 verify read cycle", cmb_model_op_cycle(0, 66), 68);
  expect_ll("tf next lead read cycle", cmb_model_op_cycle(0, 67), 69);
  expect_ll("tf last op cycle", cmb_model_op_cycle(0, 13 * 32 - 1), 21 * 32 - 1);
  expect_ll("tf op past the end", cmb_model_op_cycle(0, 13 * 32), -1);

  /* Stuck-at bit b of word a at its own content value: the verify reads of
     elements 2 and 3 fail, and elements 3 and 5 capture the other value */
  a = 5;
  b = 3;
  v = (int)(content[a] >> b & 1);
  cmb_model_add_fault(0, CMB_FAULT_STUCK_AT, a, b, 0, 0, v, 0);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  cmb_model_predict();
  expect_ll("stuck-at fails", cmb_model_fail(0), 1);
  expect_ll("stuck-at exact fails", cmb_model_fail_read_count(0), 2);
  expect_ll("stuck-at signature fails", cmb_model_signature_fails(0), 2);
  expect_ll("stuck-at full log", cmb_model_log_count(0), 4);
  expect_ll("stuck-at at its own value keeps the content", model_word(0, a), content[a]);
  {
    static const int elements[4] = {2, 3, 3, 5};
    static const int signature[4] = {0, 0, 1, 1};

    for (bad = 0, i = 0; i < 4; i++) {
      log_fields(0, i, &op, words);
      if ((int)(words[1] & 0x3f) != elements[i] || (int)(words[1] >> 19 & 1) != signature[i] ||
          (int)(words[1] >> 16 & 7) != (signature[i] ? 0 : 2) || (words[1] >> 6 & 0x3ff) != 0)
        bad++;
      if (!signature[i] && ((int)(words[0] >> 18 & 0x1fff) != a || (words[2] & 0xff) != (uint32_t)b))
        bad++;
    }
    expect_ll("stuck-at records in order, signature records after their element's reads", bad, 0);
  }

  /* D = A^(31-s) e for the word at up step s, and A^s e in the down element */
  cmb_word_zero(&zero);
  for (k = 0; k < 2; k++) {
    int steps = k ? a : 31 - a;

    cmb_word_zero(&difference);
    cmb_word_set_bit(&difference, b, 1);
    for (i = 0; i < steps; i++)
      cmb_sig_step(&cmb_types[TF], &difference, &zero);
    low = difference.w[0];
    log_fields(0, k ? 3 : 2, &op, words);
    expect_ll(k ? "element 5 D[12:0] in word 0" : "element 3 D[12:0] in word 0", words[0] >> 18 & 0x1fff,
              low & 0x1fff);
    expect_ll(k ? "element 5 D[31:13] in word 2" : "element 3 D[31:13] in word 2", words[2], low >> 13);
    expect_ll("signature record op number", op, k ? 64 + 2 * 96 + 2 * 64 - 1 : 64 + 2 * 96 - 1);
  }
  cmb_model_set_diag_mode(CMB_DIAG_FIRST_FAIL);
  expect_ll("first-fail log keeps both signature records", cmb_model_log_count(0), 3);
  log_fields(0, 1, &op, words);
  expect_ll("first-fail second record is element 3's signature", words[1], 3u | 1u << 19);
  cmb_model_set_diag_mode(CMB_DIAG_GONOGO);

  /* Stuck at the other value: the content changes in that bit */
  cmb_model_add_memory(0, TF);
  random_content(0, 11);
  cmb_model_add_fault(0, CMB_FAULT_STUCK_AT, a, b, 0, 0, !v, 0);
  cmb_model_predict();
  expect_ll("stuck-at against the content fails", cmb_model_fail(0), 1);
  expect_ll("stuck-at against the content leaves the bit", model_word(0, a), content[a] ^ (1u << b));
  expect_ll("other words keep their content", model_word(0, a + 1), content[a + 1]);
  cmb_model_set_transparent(0);
}

/* Pattern j of set 4 on a word of the width: bit k is bit j - 1 of k */
static uint32_t level_pattern(int width, int j)
{
  uint32_t x = 0;
  int k;

  if (j < 1 || j > cmb_clog2(width))
    return 0;
  for (k = 0; k < width; k++)
    if (k >> (j - 1) & 1)
      x |= 1u << k;
  return x;
}

static uint32_t held_pattern(int mem, int ops, int addr)
{
  svBitVecVal data[8];

  if (cmb_model_held_pattern(mem, ops, addr, data) < 0)
    return 0xdeadu;
  return data[0];
}

static void test_word_transparent_run(void)
{
  static const int types[3] = {TF, TG, TH};
  static const int per_word[3] = {38, 33, 13};
  static const int cycles[3] = {56, 57, 29};
  uint32_t content[32], ones = 0xff;
  cmb_word data;
  uint32_t mask;
  int t, i, op, bad, write, addr, word = -1;
  char what[96];

  /* Fault-free select 14 from random content on each organization */
  for (t = 0; t < 3; t++) {
    const struct cmb_type *type = &cmb_types[types[t]];

    cmb_model_reset();
    cmb_model_add_memory(0, types[t]);
    random_content(0, 21 + (uint64_t)t);
    for (i = 0; i < type->depth; i++)
      content[i] = model_word(0, i);
    cmb_model_set_transparent(1);
    cmb_model_select_program(CMB_PROG_TRAN_CM_UCFST);
    cmb_model_predict();
    snprintf(what, sizeof(what), "select 14 on %s passes", type->name);
    expect_ll(what, cmb_model_fail(0), 0);
    for (bad = 0, i = 0; i < type->depth; i++)
      bad += model_word(0, i) != content[i];
    snprintf(what, sizeof(what), "select 14 on %s ends at the start content", type->name);
    expect_ll(what, bad, 0);
    snprintf(what, sizeof(what), "select 14 ops on %s", type->name);
    expect_ll(what, cmb_model_op_count(0), per_word[t] * type->depth);
    snprintf(what, sizeof(what), "select 14 last op cycle on %s", type->name);
    expect_ll(what, cmb_model_op_cycle(0, per_word[t] * type->depth - 1), cycles[t] * type->depth - 1);
  }

  /* The loop on tg, op by op */
  cmb_model_reset();
  cmb_model_add_memory(0, TG);
  random_content(0, 22);
  for (i = 0; i < 24; i++)
    content[i] = model_word(0, i);
  cmb_model_set_transparent(1);
  cmb_model_select_program(CMB_PROG_TRAN_CM_UCFST);
  cmb_model_predict();
  for (bad = 0, op = 13 * 24; op < 33 * 24; op++) {
    int iteration = (op - 13 * 24) / 120, step = (op - 13 * 24) % 120 / 5, slot = (op - 13 * 24) % 5;
    int want_write = slot == 1 || slot == 3;
    uint32_t x;
    int address;

    get_op(0, step, &write, &address, &data, &mask);
    if (slot == 0)
      x = level_pattern(8, iteration);
    else if (slot <= 2)
      x = ~level_pattern(8, iteration + 1) & ones;
    else
      x = level_pattern(8, iteration + 1);
    get_op(0, op, &write, &addr, &data, &mask);
    if (write != want_write || addr != address || data.w[0] != (content[address] ^ x) ||
        cmb_model_op_lead(0, op) != (slot == 0) || cmb_model_op_gap(0, op) != (slot == 1 ? 3 : 0))
      bad++;
  }
  expect_ll("select 14 loop on tg: data, lead bit and gap", bad, 0);
  expect_ll("tg loop's first lead read cycle", cmb_model_op_cycle(0, 13 * 24), 25 * 24);
  expect_ll("tg loop's first write cycle", cmb_model_op_cycle(0, 13 * 24 + 1), 25 * 24 + 4);

  /* The specification's ABORT example: step 10 of iteration 2 */
  for (bad = 0, i = 0; i < 24; i++) {
    get_op(0, i, &write, &addr, &data, &mask);
    bad += held_pattern(0, 13 * 24 + 2 * 120 + 10 * 5, addr) != level_pattern(8, i < 10 ? 3 : 2);
    bad += held_pattern(0, 13 * 24 + 2 * 120 + 10 * 5 + 2, addr) != (i < 10 ? level_pattern(8, 3)
                                                                      : i == 10 ? (~level_pattern(8, 3) & ones)
                                                                                : level_pattern(8, 2));
    bad += held_pattern(0, 33 * 24, addr) != 0;
    bad += held_pattern(0, 48 + 5, addr) != (i < 2 ? ones : 0);
  }
  expect_ll("held patterns around the ABORT example", bad, 0);
  expect_ll("held pattern at an address past the depth", cmb_model_held_pattern(0, 0, 24, (svBitVecVal *)&data), -1);

  /* A uCFst between two bits of opposite content, which select 12 misses */
  for (i = 0; i < 24 && word < 0; i++)
    if ((content[i] >> 2 & 1) != (content[i] >> 5 & 1))
      word = i;
  for (t = 0; t < 2; t++) {
    cmb_model_reset();
    cmb_model_add_memory(0, TG);
    random_content(0, 22);
    cmb_model_add_fault(0, CMB_FAULT_STATE_CPL, word, 5, word, 2, (int)(content[word] >> 5 & 1),
                        (int)(content[word] >> 2 & 1));
    cmb_model_set_transparent(1);
    cmb_model_select_program(t ? CMB_PROG_TRAN_CM_UCFST : CMB_PROG_TRAN_MARCH_CM);
    cmb_model_predict();
    expect_ll(t ? "select 14 catches a uCFst against the content" : "select 12 misses a uCFst against the content",
              cmb_model_fail(0), t);
  }
  cmb_model_set_transparent(0);
}

int main(void)
{
  test_transparent_check();
  test_transparent_types();
  test_transparent_mode();
  test_transparent_run();
  test_word_transparent_run();
  cmb_model_reset();
  return check_summary();
}
