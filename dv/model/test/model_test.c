/* Standalone self-test of the reference model against hand-worked cases */
#include "model_check.h"

static struct elem_spec march(int order, int count, unsigned op0, unsigned op1)
{
  struct elem_spec spec;

  memset(&spec, 0, sizeof(spec));
  spec.order = order;
  spec.op_count = count;
  spec.ops[0] = op0;
  spec.ops[1] = op1;
  return spec;
}

/* Walk order */
static void test_walk(void)
{
  static const int asc_head[] = {0, 1535, 1, 1534, 2, 1533};
  static const int desc_head[] = {768, 767, 769, 766, 770, 765};
  static const int odd[] = {0, 4, 1, 3, 2};
  static int seen[8192];
  int depths[] = {1536, 5, 40, 16, 4096, 8192};
  int i, s, d, c, dir;

  for (i = 0; i < 6; i++) {
    expect_ll("ascending complement walk N=1536", cmb_walk_index(1536, 1, 0, i), asc_head[i]);
    expect_ll("descending complement walk N=1536", cmb_walk_index(1536, 1, 1, i), desc_head[i]);
  }
  expect_ll("ascending complement walk N=1536 step 1534", cmb_walk_index(1536, 1, 0, 1534), 767);
  expect_ll("ascending complement walk N=1536 step 1535", cmb_walk_index(1536, 1, 0, 1535), 768);
  expect_ll("descending complement walk N=1536 step 1534", cmb_walk_index(1536, 1, 1, 1534), 1535);
  expect_ll("descending complement walk N=1536 step 1535", cmb_walk_index(1536, 1, 1, 1535), 0);
  for (i = 0; i < 5; i++)
    expect_ll("complement walk N=5", cmb_walk_index(5, 1, 0, i), odd[i]);
  expect_ll("descending plain walk", cmb_walk_index(40, 0, 1, 0), 39);

  /* every index once in every mode */
  for (d = 0; d < 6; d++)
    for (c = 0; c < 2; c++)
      for (dir = 0; dir < 2; dir++) {
        int bad = 0;

        memset(seen, 0, sizeof(seen));
        for (s = 0; s < depths[d]; s++)
          seen[cmb_walk_index(depths[d], c, dir, s)]++;
        for (s = 0; s < depths[d]; s++)
          bad += seen[s] != 1;
        expect_ll("walk visits each index once", bad, 0);
      }
}

/* Scramble: buf has column reverse and row twist */
static void test_scramble(void)
{
  const struct cmb_type *buf = &cmb_types[BUF];
  static const int fast_col[] = {0, 2, 1, 3, 4, 6, 5, 7, 12, 14, 13, 15, 8};
  int t, a, r, c, k;

  for (k = 0; k < 13; k++) {
    cmb_walk_coord(buf, 0, k, &r, &c);
    expect_ll("buf fast-column address", cmb_address_of(buf, r, c), fast_col[k]);
  }
  cmb_walk_coord(buf, 1, 385, &r, &c);
  expect_ll("buf fast-row 385 row", r, 1);
  expect_ll("buf fast-row 385 column", c, 1);
  expect_ll("buf fast-row 385 address", cmb_address_of(buf, r, c), 6);

  cmb_coord_of(&cmb_types[SPAD], 9, &r, &c);
  expect_ll("spad address 9 row (twist)", r, 3);
  expect_ll("spad address 9 column", c, 1);
  cmb_coord_of(&cmb_types[CACHE], 1, &r, &c);
  expect_ll("cache address 1 column (reverse)", c, 4);

  for (t = 0; t < CMB_NUM_TYPES; t++) {
    int bad = 0;

    for (a = 0; a < cmb_types[t].depth; a++) {
      cmb_coord_of(&cmb_types[t], a, &r, &c);
      bad += cmb_address_of(&cmb_types[t], r, c) != a || r >= cmb_types[t].rows;
    }
    expect_ll("scramble round trip", bad, 0);
  }
}

static long long pattern(int type, int set, int index, int row, int column)
{
  cmb_word word;

  cmb_background(&cmb_types[type], set, index, row, column, &word);
  return (long long)word.w[0];
}

/* Backgrounds for B = 4 (td), 8 (tb) and 16 (ta) */
static void test_backgrounds(void)
{
  static const int types[3] = {TD, TB, TA};
  static const long long ucfst[3][6] = {{0, 0xA, 0xC, 0, 0, 0},
                                        {0, 0xAA, 0xCC, 0xF0, 0, 0},
                                        {0, 0xAAAA, 0xCCCC, 0xF0F0, 0xFF00, 0}};
  static const long long crcfst[3][5] = {{0, 0x4, 0x9, 0xD, 0},
                                         {0, 0x24, 0x49, 0x6D, 0},
                                         {0, 0x4924, 0x9249, 0xDB6D, 0}};
  static const long long crcfdst[3][5] = {{0, 0x4, 0x2, 0x6, 0},
                                          {0, 0x24, 0x92, 0xB6, 0},
                                          {0, 0x4924, 0x2492, 0x6DB6, 0}};
  static const long long rcfst[3] = {0xA, 0xAA, 0xAAAA};
  int t, j, width;

  for (t = 0; t < 3; t++) {
    width = cmb_types[types[t]].width;
    for (j = 0; j < 6; j++)
      expect_ll("uCFst pattern", pattern(types[t], 4, j, 0, 0), ucfst[t][j]);
    for (j = 0; j < 5; j++)
      expect_ll("crCFst pattern", pattern(types[t], 6, j, 0, 0), crcfst[t][j]);
    expect_ll("rCFst pattern 0", pattern(types[t], 5, 0, 0, 0), 0);
    expect_ll("rCFst pattern 1", pattern(types[t], 5, 1, 0, 0), rcfst[t]);
    expect_ll("rCFst pattern 2", pattern(types[t], 5, 2, 0, 0), 0);
    expect_ll("cCFst pattern 0", pattern(types[t], 7, 0, 0, 0), 0);
    for (j = 1; j <= width; j++)
      expect_ll("cCFst pattern", pattern(types[t], 7, j, 0, 0), 1ll << (j - 1));
    expect_ll("cCFst pattern B+1", pattern(types[t], 7, width + 1, 0, 0), 0);
    for (j = 0; j < 6; j++)
      expect_ll("uCFdst level pattern", pattern(types[t], 8, j, 1, 1), ucfst[t][j]);
    for (j = 0; j < 5; j++)
      expect_ll("crCFdst pattern", pattern(types[t], 9, j, 1, 0), crcfdst[t][j]);
    expect_ll("solid", pattern(types[t], 0, 3, 1, 1), 0);
  }

  /* physical patterns: td mux 2 plain, ta mux 4 with odd mirror */
  expect_ll("td checkerboard r0 c0", pattern(TD, 1, 0, 0, 0), 0x0);
  expect_ll("td checkerboard r0 c1", pattern(TD, 1, 0, 0, 1), 0xF);
  expect_ll("td checkerboard r1 c0", pattern(TD, 1, 0, 1, 0), 0xF);
  expect_ll("td row stripe r1", pattern(TD, 2, 0, 1, 0), 0xF);
  expect_ll("td column stripe r1 c0", pattern(TD, 3, 0, 1, 0), 0x0);
  expect_ll("ta checkerboard r0 c0", pattern(TA, 1, 0, 0, 0), 0xAAAA);
  expect_ll("ta checkerboard r0 c1", pattern(TA, 1, 0, 0, 1), 0x5555);
  expect_ll("ta checkerboard r1 c0", pattern(TA, 1, 0, 1, 0), 0x5555);
  expect_ll("tb checkerboard r0 c1", pattern(TB, 1, 0, 0, 1), 0xFF);
}

/* Program check */
static void test_check(void)
{
  struct elem_spec spec;
  int e;

  cmb_model_reset();
  cmb_model_select_program(CMB_PROG_MATS_PLUS);
  expect_ll("MATS+ passes check", cmb_model_check_program(), 0);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  expect_ll("March C- passes check", cmb_model_check_program(), 0);
  cmb_model_select_program(CMB_PROG_RAM);
  expect_ll("zeroed RAM (op count 0) refused", cmb_model_check_program(), 1);
  load_end(0);
  expect_ll("END alone passes", cmb_model_check_program(), 0);

  for (e = 0; e < 32; e++) {
    spec = march(CMB_ORDER_UP, 1, R(0), 0);
    load_elem(e, &spec);
  }
  expect_ll("no END in 32 elements refused", cmb_model_check_program(), 1);

  spec = march(CMB_ORDER_UP, 1, W(0), 0);
  load_elem(0, &spec);
  load_end(1);
  expect_ll("one element passes", cmb_model_check_program(), 0);

  spec.order = 3;
  load_elem(0, &spec);
  expect_ll("reserved order refused", cmb_model_check_program(), 1);
  spec.order = 0;
  spec.bg_set = 10;
  load_elem(0, &spec);
  expect_ll("background set 10 refused", cmb_model_check_program(), 1);
  spec.bg_set = 9;
  load_elem(0, &spec);
  expect_ll("background set 9 passes", cmb_model_check_program(), 0);
  spec.bg_set = 0;
  spec.op_count = 9;
  load_elem(0, &spec);
  expect_ll("op count 9 refused", cmb_model_check_program(), 1);
  spec.op_count = 1;
  spec.bg_mode = 3;
  load_elem(0, &spec);
  expect_ll("reserved index mode refused", cmb_model_check_program(), 1);
  spec.bg_mode = 0;
  spec.intra = 3;
  load_elem(0, &spec);
  expect_ll("reserved intra-word class refused", cmb_model_check_program(), 1);
  spec.intra = 0;
  spec.loop_mode = 3;
  load_elem(0, &spec);
  expect_ll("reserved count mode refused", cmb_model_check_program(), 1);
  spec.loop_mode = 0;
  spec.loop_end = 1;
  load_elem(0, &spec);
  expect_ll("loop end without begin refused", cmb_model_check_program(), 1);
  spec.loop_end = 0;
  spec.loop_begin = 1;
  load_elem(0, &spec);
  expect_ll("fixed count 0 refused", cmb_model_check_program(), 1);
  spec.loop_count = 2;
  load_elem(0, &spec);
  expect_ll("END inside loop refused", cmb_model_check_program(), 1);
  load_elem(1, &spec);
  load_end(2);
  expect_ll("loop begin inside loop refused", cmb_model_check_program(), 1);
  spec.loop_begin = 0;
  spec.loop_end = 1;
  load_elem(1, &spec);
  expect_ll("closed loop passes", cmb_model_check_program(), 0);
  spec = march(CMB_ORDER_UP, 1, W(0), 0);
  spec.kind = 3;
  load_elem(1, &spec);
  expect_ll("reserved kind refused", cmb_model_check_program(), 1);

  /* Paired elements */
  spec = march(CMB_ORDER_UP, 2, R(CMB_SRC_D), W(CMB_SRC_ND));
  spec.pair = CMB_PAIR_ROW_PREV;
  spec.pair_src = CMB_SRC_NP;
  load_elem(0, &spec);
  load_end(1);
  expect_ll("paired element passes", cmb_model_check_program(), 0);
  {
    struct cmb_elem elem;

    cmb_prog_element(0, &elem);
    expect_ll("pair decoded", elem.pair, CMB_PAIR_ROW_PREV);
    expect_ll("pair source decoded", elem.pair_src, CMB_SRC_NP);
    expect_ll("ops beside the pair fields", elem.ops[1].write, 1);
  }
  for (e = 5; e <= 7; e++) {
    spec.pair = e;
    load_elem(0, &spec);
    expect_ll("reserved pair value refused", cmb_model_check_program(), 1);
  }
  spec.pair = CMB_PAIR_COL_NEXT;
  spec.complement = 1;
  load_elem(0, &spec);
  expect_ll("paired element with complement refused", cmb_model_check_program(), 1);
  spec.pair = CMB_PAIR_OFF;
  load_elem(0, &spec);
  expect_ll("complement without a pair passes", cmb_model_check_program(), 0);
  spec.complement = 0;
  spec.pair = CMB_PAIR_COL_PREV;
  spec.ops[1] = W(CMB_SRC_ND) | MASKED;
  load_elem(0, &spec);
  expect_ll("paired element with a masked write refused", cmb_model_check_program(), 1);
  spec.ops[1] = W(CMB_SRC_ND);
  spec.ops[0] = R(CMB_SRC_D) | MASKED;
  load_elem(0, &spec);
  expect_ll("paired element with a masked read passes", cmb_model_check_program(), 0);
  spec.ops[0] = R(CMB_SRC_D);
  spec.ops[2] = W(CMB_SRC_D) | MASKED;
  load_elem(0, &spec);
  expect_ll("masked write past op_count ignored", cmb_model_check_program(), 0);
  spec.ops[2] = 0;
  spec.ops[1] = W(CMB_SRC_ND) | HAMMER;
  spec.hammer = 3;
  load_elem(0, &spec);
  expect_ll("paired hammer passes", cmb_model_check_program(), 0);
  spec = march(CMB_ORDER_UP, 1, R(CMB_SRC_D), 0);
  spec.pair = CMB_PAIR_ROW_NEXT;
  load_elem(0, &spec);
  expect_ll("paired element without a write passes", cmb_model_check_program(), 0);
  spec.signature = 1;
  load_elem(0, &spec);
  expect_ll("paired signature element refused", cmb_model_check_program(), 1);
  memset(&spec, 0, sizeof(spec));
  spec.kind = CMB_KIND_DELAY;
  spec.delay_count = 4;
  spec.pair = 7;
  spec.complement = 1;
  load_elem(0, &spec);
  expect_ll("delay element ignores the pair field", cmb_model_check_program(), 0);
  cmb_model_select_program(CMB_PROG_TWO_PORT);
  expect_ll("select 11 passes the program check", cmb_model_check_program(), 0);
  expect_ll("select 11 length", cmb_prog_length(), 19);
  {
    static const int pairs[19] = {0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 0, 0};
    static const int sources[19] = {0, 0, 1, 1, 0, 1, 0, 0, 1, 0, 1, 1, 0, 1, 0, 0, 1, 0, 0};
    struct cmb_elem elem;
    int bad = 0;

    for (e = 0; e < 19; e++) {
      cmb_prog_element(e, &elem);
      bad += elem.pair != pairs[e] || (pairs[e] && elem.pair_src != sources[e]);
      if (e >= 1 && e <= 16)
        bad += elem.op_count != 2 || elem.order != ((e - 1) & 2 ? CMB_ORDER_DOWN : CMB_ORDER_UP) ||
               elem.ops[0].write || !elem.ops[1].write || elem.ops[0].src != ((e - 1) & 1) ||
               elem.ops[1].src != !((e - 1) & 1) || elem.complement || elem.bg_set != 0;
    }
    cmb_prog_element(18, &elem);
    bad += elem.kind != CMB_KIND_END;
    expect_ll("select 11 elements as specified", bad, 0);
  }
}

/* Type table rows of the inter-port test */
static void test_two_port_types(void)
{
  const struct cmb_type *te = &cmb_types[TE];
  static const int paired[CMB_NUM_TYPES] = {8, 6, 6, 8, 3, 2, 1, 2, 1, 1, 2, 3, 4, 3, 4, 1, 1, 2,
                                                   1, 1, 2, 1, 2};
  int t;

  expect_ll("te depth", te->depth, 48);
  expect_ll("te width", te->width, 10);
  expect_ll("te kind", te->kind, CMB_MEM_1R1W);
  expect_ll("te mux", te->mux, 4);
  expect_ll("te rows", te->rows, 12);
  expect_ll("te spares", te->spare_rows * 10 + te->spare_cols, 11);
  expect_ll("te latency", te->latency, 2);
  expect_ll("te organization", te->org, CMB_ORG_INTERLEAVED);
  expect_ll("te mask", te->mask_bytes * 10 + te->byte_bits, 25);
  expect_ll("te scramble", te->row_twist * 100 + te->col_reverse * 10 + te->odd_mirror, 110);
  expect_ll("te weights", te->weight * 10 + te->pair_weight, 12);
  expect_ll("w16 past the build types", CMB_TYPE_W16, CMB_NUM_TYPES);
  expect_ll("w16 name", strcmp(cmb_types[CMB_TYPE_W16].name, "w16"), 0);
  for (t = 0; t < CMB_NUM_TYPES; t++) {
    expect_ll("paired weight", cmb_types[t].pair_weight, paired[t]);
    if (cmb_types[t].kind != CMB_MEM_1R1W)
      expect_ll("paired weight of a type that never pairs", cmb_types[t].pair_weight, cmb_types[t].weight);
  }
}

/* Op streams of the ROM programs and a few RAM programs */
static void test_streams(void)
{
  static const long long march_cm[CMB_NUM_TYPES] = {40960, 81920, 15360, 20480, 2560, 640, 400, 320, 160,
                                                          2560,  20480, 2560,  1280,  0, 0, 0, 0, 480, 320, 240, 160,
                                                          320,   480};
  struct elem_spec spec;
  int write, addr, t, i, bad;
  uint32_t mask;
  cmb_word data;

  cmb_model_reset();
  for (t = 0; t < CMB_NUM_TYPES; t++)
    cmb_model_add_memory(t, t);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  for (t = 0; t < CMB_NUM_TYPES; t++) {
    expect_ll("March C- ops per memory", cmb_model_ops_per_memory(t), march_cm[t]);
    expect_ll("March C- op count", cmb_model_op_count(t), march_cm[t]);
  }
  cmb_model_select_program(CMB_PROG_MATS_PLUS);
  for (t = 0; t < CMB_NUM_TYPES; t++)
    expect_ll("MATS+ ops per memory", cmb_model_ops_per_memory(t), march_cm[t] / 2);

  /* Ops per word of every ROM program, from the specification's table */
  {
    static const int columns[8] = {SPAD, CACHE, BUF, FIFO, RF, TD, TB, CMB_TYPE_W16};
    static const int per_word[9][8] = {
      {5, 5, 5, 5, 5, 5, 5, 5},
      {10, 10, 10, 10, 10, 10, 10, 10},
      {14, 14, 14, 14, 14, 14, 14, 14},
      {72, 58, 65, 16, 72, 30, 37, 44},
      {42, 34, 38, 10, 42, 18, 22, 26},
      {10, 10, 10, 10, 14, 14, 14, 14},
      {10, 10, 10, 10, 22, 22, 22, 22},
      {586, 266, 522, 10, 1034, 26, 42, 74},
      {16, 16, 16, 16, 37, 37, 37, 37},
    };
    int select, column, type;
    char what[64];

    for (select = 1; select <= 9; select++) {
      cmb_model_select_program(select);
      snprintf(what, sizeof(what), "select %d passes the program check", select);
      expect_ll(what, cmb_model_check_program(), 0);
      for (column = 0; column < 8; column++) {
        int type = columns[column];

        snprintf(what, sizeof(what), "select %d ops per word on %s", select, cmb_types[type].name);
        expect_ll(what, cmb_stream_of(type)->total_ops, (long long)per_word[select - 1][column] * cmb_types[type].depth);
      }
    }
    cmb_model_select_program(CMB_PROG_ROM_SIG);
    expect_ll("select 10 passes the program check", cmb_model_check_program(), 0);
    for (type = 0; type < CMB_NUM_TYPES; type++) {
      snprintf(what, sizeof(what), "select 10 ops per word on %s", cmb_types[type].name);
      expect_ll(what, cmb_stream_of(type)->total_ops, cmb_is_rom(type) ? 2LL * cmb_types[type].depth : 0);
      snprintf(what, sizeof(what), "select 10 launches %s", cmb_types[type].name);
      expect_ll(what, cmb_model_type_launched(type), cmb_is_rom(type));
    }
    cmb_model_select_program(CMB_PROG_MARCH_CM);
    for (type = 0; type < CMB_NUM_TYPES; type++) {
      snprintf(what, sizeof(what), "March C- launches %s", cmb_types[type].name);
      expect_ll(what, cmb_model_type_launched(type), !cmb_is_rom(type));
    }
    cmb_model_select_program(CMB_PROG_TRAN_CM_UCFST);
    expect_ll("select 14 passes the program check", cmb_model_check_program(), 0);
    cmb_model_select_program(15);
    expect_ll("select 15 refused", cmb_model_check_program(), 1);
    cmb_model_select_program(CMB_PROG_MATS_PLUS);
  }

  /* MATS+ on td: w0 up, then (r0, w1) up, then (r1, w0) down */
  bad = 0;
  for (i = 0; i < 80; i++) {
    int want_write, want_addr;
    long long want_data;

    if (i < 16) {
      want_write = 1;
      want_addr = i;
      want_data = 0;
    } else if (i < 48) {
      want_write = (i - 16) & 1;
      want_addr = (i - 16) / 2;
      want_data = want_write ? 0xF : 0;
    } else {
      want_write = (i - 48) & 1;
      want_addr = 15 - (i - 48) / 2;
      want_data = want_write ? 0 : 0xF;
    }
    get_op(TD, i, &write, &addr, &data, &mask);
    bad += write != want_write || addr != want_addr || data.w[0] != (uint32_t)want_data;
    bad += mask != (uint32_t)(write ? 0xF : 0);
  }
  expect_ll("MATS+ op stream on td", bad, 0);
  get_op(BUF, 0, &write, &addr, &data, &mask);
  expect_ll("buf write mask", mask, 0);
  get_op(SPAD, 0, &write, &addr, &data, &mask);
  expect_ll("spad write mask", mask, 0xFFFF);

  /* descending complement on buf, reads of D */
  cmb_model_reset();
  cmb_model_add_memory(0, BUF);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_DOWN, 1, R(0), 0);
  spec.complement = 1;
  load_elem(0, &spec);
  load_end(1);
  expect_ll("buf descending ops", cmb_model_op_count(0), 1536);
  get_op(0, 0, &write, &addr, &data, &mask);
  expect_ll("buf descending complement op 0", addr, 768);
  get_op(0, 1, &write, &addr, &data, &mask);
  expect_ll("buf descending complement op 1", addr, 763);
  get_op(0, 2, &write, &addr, &data, &mask);
  expect_ll("buf descending complement op 2", addr, 770);
  get_op(0, 1535, &write, &addr, &data, &mask);
  expect_ll("buf descending complement last op", addr, 0);

  /* loop over uCFst levels on td (B = 4): levels 0 to 2, D and P per level */
  cmb_model_reset();
  cmb_model_add_memory(0, TD);
  cmb_model_add_memory(1, TB);
  cmb_model_add_memory(2, FIFO);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 2, W(CMB_SRC_D), R(CMB_SRC_NP));
  spec.bg_set = 4;
  spec.bg_mode = CMB_BGM_LOOP;
  spec.loop_begin = 1;
  spec.loop_end = 1;
  spec.loop_mode = CMB_LOOP_LOG2B;
  spec.loop_count = 1;
  load_elem(0, &spec);
  spec = march(CMB_ORDER_UP, 1, R(CMB_SRC_D), 0);
  spec.bg_set = 4;
  spec.bg_mode = CMB_BGM_LAST;
  spec.loop_mode = CMB_LOOP_LOG2B;
  spec.loop_count = 1;
  spec.intra = 2;
  load_elem(1, &spec);
  load_end(2);
  expect_ll("uCFst loop td ops", cmb_model_op_count(0), 3 * 32 + 16);
  expect_ll("uCFst loop tb ops", cmb_model_op_count(1), 4 * 80 + 40);
  expect_ll("intra class 2 skips fifo", cmb_model_op_count(2), 8 * 2 * 2048);
  get_op(0, 32 + 2, &write, &addr, &data, &mask);
  expect_ll("level 1 write D", (long long)data.w[0], 0xA);
  get_op(0, 32 + 3, &write, &addr, &data, &mask);
  expect_ll("level 1 read not P", (long long)data.w[0], 0xF);
  get_op(0, 64 + 3, &write, &addr, &data, &mask);
  expect_ll("level 2 read not P", (long long)data.w[0], 0x5);
  get_op(0, 96, &write, &addr, &data, &mask);
  expect_ll("last level read", (long long)data.w[0], 0xC);

  /* hammer and masked ops on ta (2 bytes of 8) */
  cmb_model_reset();
  cmb_model_add_memory(0, TA);
  cmb_model_add_memory(1, TB);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 2, W(CMB_SRC_ND) | HAMMER, R(CMB_SRC_D) | MASKED);
  spec.hammer = 3;
  spec.mask_pattern = 0x1;
  load_elem(0, &spec);
  load_end(1);
  expect_ll("hammer ops on ta", cmb_model_op_count(0), 4 * 64);
  expect_ll("masked element skips tb", cmb_model_op_count(1), 0);
  get_op(0, 2, &write, &addr, &data, &mask);
  expect_ll("hammer third write", write, 1);
  expect_ll("hammer write mask", mask, 0x3);
  get_op(0, 3, &write, &addr, &data, &mask);
  expect_ll("masked read", write, 0);
  expect_ll("masked read enables", mask, 0x1);
  expect_ll("masked read expects inverse in byte 1", (long long)data.w[0], 0xFF00);
}

/* Prediction of one fault on one memory */
static int detects(int program, int type, int kind, int addr, int bit, int aggr_addr, int aggr_bit, int value,
                   int param)
{
  cmb_model_reset();
  cmb_model_add_memory(0, type);
  cmb_model_select_program(program);
  if (cmb_model_add_fault(0, kind, addr, bit, aggr_addr, aggr_bit, value, param) < 0)
    return -1;
  cmb_model_predict();
  return cmb_model_fail(0);
}

static void test_detection(void)
{
  int value, param, victim, aggressor, vbit, abit;
  int missed, count;
  char what[96];

  for (value = 0; value < 2; value++) {
    snprintf(what, sizeof(what), "stuck-at-%d", value);
    expect_ll(what, detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_STUCK_AT, 5, 2, 0, 0, value, 0), 1);
    expect_ll(what, detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_STUCK_AT, 5, 2, 0, 0, value, 0), 1);
    snprintf(what, sizeof(what), "transition to %d, March C-", value);
    expect_ll(what, detects(CMB_PROG_MARCH_CM, TB, CMB_FAULT_TRANSITION, 7, 3, 0, 0, value, 0), 1);
    snprintf(what, sizeof(what), "address to no cell, reads %d", value);
    expect_ll(what, detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_ADDR_NONE, 6, 0, 0, 0, value, 0), 1);
    expect_ll(what, detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_ADDR_NONE, 6, 0, 0, 0, value, 0), 1);
    snprintf(what, sizeof(what), "address to two cells, wired %s", value ? "OR" : "AND");
    expect_ll(what, detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_ADDR_MULTI, 6, 0, 9, 0, value, 0), 1);
    expect_ll(what, detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_ADDR_MULTI, 9, 0, 6, 0, value, 0), 1);
    expect_ll(what, detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_ADDR_MULTI, 6, 0, 9, 0, value, 0), 1);
    snprintf(what, sizeof(what), "read disturb of %d", value);
    expect_ll(what, detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_READ_DISTURB, 3, 1, 0, 0, value, 0), 1);
    expect_ll(what, detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_READ_DISTURB, 3, 1, 0, 0, value, 0), 1);
    snprintf(what, sizeof(what), "deceptive read disturb of %d", value);
    expect_ll(what, detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_READ_DISTURB, 3, 1, 0, 0, value, 1), 0);
    expect_ll(what, detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_READ_DISTURB, 3, 1, 0, 0, value, 1), 0);
  }
  expect_ll("MATS+ transition up", detects(CMB_PROG_MATS_PLUS, TB, CMB_FAULT_TRANSITION, 7, 3, 0, 0, 1, 0), 1);
  expect_ll("MATS+ misses transition down", detects(CMB_PROG_MATS_PLUS, TB, CMB_FAULT_TRANSITION, 7, 3, 0, 0, 0, 0),
            0);
  expect_ll("MATS+ alias low", detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_ADDR_ALIAS, 4, 0, 11, 0, 0, 0), 1);
  expect_ll("MATS+ alias high", detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_ADDR_ALIAS, 11, 0, 4, 0, 0, 0), 1);
  expect_ll("March C- alias", detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_ADDR_ALIAS, 4, 0, 11, 0, 0, 0), 1);
  expect_ll("bad fault refused", detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_STUCK_AT, 16, 0, 0, 0, 0, 0), -1);
  expect_ll("bad bit refused", detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_STUCK_AT, 1, 4, 0, 0, 0, 0), -1);

  /* inter-word couplings on td: March C- catches every one */
  for (count = 0, missed = 0, victim = 0; victim < 16; victim++)
    for (aggressor = 0; aggressor < 16; aggressor++)
      for (value = 0; value < 2; value++)
        for (param = 0; param < 2; param++) {
          if (victim == aggressor)
            continue;
          count += 3;
          missed += detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_STATE_CPL, victim, 1, aggressor, 2, value, param) != 1;
          missed += detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_IDEM_CPL, victim, 1, aggressor, 2, value, param) != 1;
          missed += detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_DISTURB_CPL, victim, 1, aggressor, 2, value, param) != 1;
        }
  expect_ll("March C- inter-word coupling faults on td", count, 3 * 16 * 15 * 4);
  expect_ll("March C- inter-word couplings missed", missed, 0);

  /* MATS+ misses some inter-word state couplings, for example <1;1> with the victim below */
  expect_ll("MATS+ misses CFst <1;1> victim below",
            detects(CMB_PROG_MATS_PLUS, TD, CMB_FAULT_STATE_CPL, 2, 1, 9, 1, 1, 1), 0);
  expect_ll("March C- catches CFst <1;1> victim below",
            detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_STATE_CPL, 2, 1, 9, 1, 1, 1), 1);
  expect_ll("March C- flip disturb", detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_DISTURB_CPL, 4, 0, 12, 3, 2, 0), 1);

  /* intra-word under solid backgrounds: caught exactly when value differs from param */
  {
    static const int types[3] = {TD, TB, TA};
    int t, kind;

    for (t = 0; t < 3; t++)
      for (kind = CMB_FAULT_STATE_CPL; kind <= CMB_FAULT_IDEM_CPL; kind++) {
        int width = cmb_types[types[t]].width;
        int wrong = 0;

        for (vbit = 0; vbit < width; vbit++)
          for (abit = 0; abit < width; abit++)
            for (value = 0; value < 2; value++)
              for (param = 0; param < 2; param++) {
                if (vbit == abit)
                  continue;
                wrong += detects(CMB_PROG_MARCH_CM, types[t], kind, 3, vbit, 3, abit, value, param) != (value != param);
              }
        snprintf(what, sizeof(what), "March C- intra-word %s on B=%d", kind == CMB_FAULT_STATE_CPL ? "CFst" : "CFid",
                 width);
        expect_ll(what, wrong, 0);
      }
  }
}

/* March C- over the uCFst levels catches every intra-word state coupling */
static void test_intra_word_program(void)
{
  static const int types[3] = {TD, TB, TA};
  static const unsigned ops[6][2] = {{W(CMB_SRC_D), 0},
                                     {R(CMB_SRC_D), W(CMB_SRC_ND)},
                                     {R(CMB_SRC_ND), W(CMB_SRC_D)},
                                     {R(CMB_SRC_D), W(CMB_SRC_ND)},
                                     {R(CMB_SRC_ND), W(CMB_SRC_D)},
                                     {R(CMB_SRC_D), 0}};
  static const int orders[6] = {2, 0, 0, 1, 1, 2};
  int t, e, vbit, abit, value, param;
  char what[96];

  for (t = 0; t < 3; t++) {
    int width = cmb_types[types[t]].width;
    int missed = 0;

    for (vbit = 0; vbit < width; vbit++)
      for (abit = 0; abit < width; abit++)
        for (value = 0; value < 2; value++)
          for (param = 0; param < 2; param++) {
            if (vbit == abit)
              continue;
            cmb_model_reset();
            cmb_model_add_memory(0, types[t]);
            cmb_model_select_program(CMB_PROG_RAM);
            for (e = 0; e < 6; e++) {
              struct elem_spec spec = march(orders[e], ops[e][1] ? 2 : 1, ops[e][0], ops[e][1]);

              spec.bg_set = 4;
              spec.bg_mode = CMB_BGM_LOOP;
              spec.loop_begin = e == 0;
              spec.loop_end = e == 5;
              spec.loop_mode = CMB_LOOP_LOG2B;
              spec.loop_count = 1;
              load_elem(e, &spec);
            }
            load_end(6);
            cmb_model_add_fault(0, CMB_FAULT_STATE_CPL, 5, vbit, 5, abit, value, param);
            cmb_model_predict();
            missed += !cmb_model_fail(0);
          }
    snprintf(what, sizeof(what), "uCFst March C- misses intra-word CFst on B=%d", width);
    expect_ll(what, missed, 0);
  }
}

/* Retention on td: w0, delay, r0, w1, delay, r1 */
static int retention_run(unsigned delay, int value, int threshold)
{
  struct elem_spec spec;

  cmb_model_reset();
  cmb_model_add_memory(0, TD);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 1, W(CMB_SRC_D), 0);
  load_elem(0, &spec);
  memset(&spec, 0, sizeof(spec));
  spec.kind = CMB_KIND_DELAY;
  spec.delay_count = delay;
  spec.delay_shift = 4;
  load_elem(1, &spec);
  spec = march(CMB_ORDER_UP, 1, R(CMB_SRC_D), 0);
  load_elem(2, &spec);
  spec = march(CMB_ORDER_UP, 1, W(CMB_SRC_ND), 0);
  load_elem(3, &spec);
  memset(&spec, 0, sizeof(spec));
  spec.kind = CMB_KIND_DELAY;
  spec.delay_count = delay;
  spec.delay_shift = 4;
  load_elem(4, &spec);
  spec = march(CMB_ORDER_UP, 1, R(CMB_SRC_ND), 0);
  load_elem(5, &spec);
  load_end(6);
  cmb_model_add_fault(0, CMB_FAULT_RETENTION, 7, 2, 0, 0, value, threshold);
  cmb_model_predict();
  return cmb_model_fail(0);
}

static void test_retention(void)
{
  expect_ll("retention decay to 1 caught after 16,000-cycle delay", retention_run(1000, 1, 4000), 1);
  expect_ll("retention decay to 0 caught after 16,000-cycle delay", retention_run(1000, 0, 4000), 1);
  expect_ll("retention not reached with 160-cycle delay", retention_run(10, 1, 4000), 0);
  expect_ll("March C- misses retention", detects(CMB_PROG_MARCH_CM, TD, CMB_FAULT_RETENTION, 7, 2, 0, 0, 1, 4000), 0);
}

/* Results, masks in the storage, random faults and the bound */
static void test_results(void)
{
  svBitVecVal data[8], mask[1], vector[8];
  svBitVecVal expected[8], actual[8];
  int op_index, addr, i, first, again;

  detects(CMB_PROG_MARCH_CM, TA, CMB_FAULT_STUCK_AT, 10, 13, 0, 0, 1, 0);
  cmb_model_col_fail(0, vector);
  expect_ll("column-fail vector", (long long)vector[0], 1ll << 13);
  expect_ll("failing reads of stuck-at-1", cmb_model_fail_read_count(0), 3);
  cmb_model_get_fail_read(0, 0, &op_index, &addr, expected, actual);
  expect_ll("first fail op (address 10 is walk index 13)", op_index, 64 + 2 * 13);
  expect_ll("first fail address", addr, 10);
  expect_ll("first fail data", (long long)actual[0], 1ll << 13);

  cmb_model_reset();
  cmb_model_add_memory(3, SPAD);
  memset(data, 0xff, sizeof(data));
  mask[0] = 0x2;
  cmb_mem_write(3, 100, data, mask, 1);
  cmb_mem_read(3, 100, data, 2);
  expect_ll("spad byte 1 write, low word", (long long)data[0], 0x3FE00);
  expect_ll("spad byte 1 write, word 4 (bits above 144)", (long long)data[4], 0);
  cmb_model_add_memory(4, BUF);
  memset(data, 0xff, sizeof(data));
  mask[0] = 0;
  cmb_mem_write(4, 7, data, mask, 1);
  cmb_mem_read(4, 7, data, 2);
  expect_ll("buf ignores the mask", (long long)data[3], 0xFFFFFFFFll);
  expect_ll("buf width", (long long)data[4], 0);
  cmb_model_add_fault(4, CMB_FAULT_STUCK_AT, 7, 0, 0, 0, 0, 0);
  cmb_mem_read(4, 7, data, 3);
  expect_ll("fault added after clear applies", (long long)(data[0] & 1u), 0);
  cmb_mem_clear(4);
  cmb_mem_read(4, 7, data, 3);
  expect_ll("clear keeps the fault list", (long long)data[0], 0);

  cmb_model_reset();
  cmb_model_add_memory(0, TA);
  cmb_model_random_faults(0, CMB_FAULT_IDEM_CPL, 20, 7);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  cmb_model_predict();
  first = cmb_model_fail_read_count(0);
  cmb_model_reset();
  cmb_model_add_memory(0, TA);
  cmb_model_random_faults(0, CMB_FAULT_IDEM_CPL, 20, 7);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  cmb_model_predict();
  again = cmb_model_fail_read_count(0);
  expect_ll("random faults repeat for a seed", again, first);
  for (i = 0; i < CMB_FAULT_KINDS; i++) {
    cmb_model_reset();
    cmb_model_add_memory(0, SPAD);
    cmb_model_random_faults(0, i, 50, 3);
    cmb_model_select_program(CMB_PROG_MATS_PLUS);
    cmb_model_predict();
    cmb_model_get_op(0, 0, &op_index, &addr, data, mask);
  }
  expect_ll("random faults on every kind ran", 1, 1);

  cmb_model_reset();
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  for (i = 0; i < 4; i++)
    cmb_model_add_memory(i, TA + i);
  expect_ll("bound at budget 2", cmb_model_schedule_bound(2), 1080);
  expect_ll("bound at budget 10", cmb_model_schedule_bound(10), 640);
  expect_ll("bound below a weight", cmb_model_schedule_bound(1), -1);
}

/* Fail log */

static void test_log(void)
{
  struct elem_spec spec;
  uint32_t words[3];
  int op, number, iteration_sum;

  /* stuck-at 1 on ta, address 10 bit 13 (walk index 13), under March C- */
  detects(CMB_PROG_MARCH_CM, TA, CMB_FAULT_STUCK_AT, 10, 13, 0, 0, 1, 0);
  cmb_model_set_diag_mode(CMB_DIAG_GONOGO);
  expect_ll("go/no-go logs nothing", cmb_model_log_count(0), 0);
  cmb_model_set_diag_mode(CMB_DIAG_FIRST_FAIL);
  expect_ll("first fail logs one", cmb_model_log_count(0), 1);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  expect_ll("full log logs every failing read", cmb_model_log_count(0), 3);
  expect_ll("undeclared memory", cmb_model_log_count(1), -1);
  cmb_model_set_session(0, 5);
  log_fields(0, 0, &op, words);
  expect_ll("record 0 op", op, 64 + 2 * 13);
  expect_ll("record 0 word 0", words[0], CMB_LOG_VALID | 5 | 10 << 18);
  expect_ll("record 0 word 1 (element 1)", words[1], 1);
  expect_ll("record 0 word 2 (bit 13 once)", words[2], 13 | 13 << 8 | 1 << 16);
  log_fields(0, 1, &op, words);
  expect_ll("record 1 op (element 3 runs down)", op, 64 + 256 + 2 * (63 - 13));
  expect_ll("record 1 word 1", words[1], 3);
  log_fields(0, 2, &op, words);
  expect_ll("record 2 op", op, 64 + 512 + 13);
  expect_ll("record 2 word 1", words[1], 5);
  log_fields(0, 3, &op, words);
  expect_ll("record beyond the log", op, -1);
  expect_ll("record beyond the log is 0", words[0] | words[1] | words[2], 0);

  /* rf reads the inverse of what was written: every bit fails, count saturates */
  cmb_model_reset();
  cmb_model_add_memory(7, RF);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 1, W(CMB_SRC_D), 0);
  load_elem(0, &spec);
  spec = march(CMB_ORDER_DOWN, 2, R(CMB_SRC_D), R(CMB_SRC_ND));
  load_elem(1, &spec);
  load_end(2);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  cmb_model_predict();
  expect_ll("rf inverse reads", cmb_model_log_count(7), 256);
  log_fields(7, 0, &op, words);
  expect_ll("rf first record op", op, 256 + 1);
  expect_ll("rf first record word 0", words[0], CMB_LOG_VALID | 7 << 10 | 255 << 18);
  expect_ll("rf first record word 1 (op 1)", words[1], 1 | 1 << 16);
  expect_ll("rf first record word 2", words[2], 0 | 255 << 8 | 15 << 16);

  /* a fixed loop of three over td: checkerboard read of a solid write */
  cmb_model_reset();
  cmb_model_add_memory(0, TD);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 1, W(CMB_SRC_D), 0);
  load_elem(0, &spec);
  spec = march(CMB_ORDER_UP, 1, R(CMB_SRC_D), 0);
  spec.bg_set = 1;
  spec.loop_begin = 1;
  spec.loop_end = 1;
  spec.loop_count = 3;
  load_elem(1, &spec);
  load_end(2);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  cmb_model_predict();
  expect_ll("checkerboard on td fails on odd row plus column", cmb_model_log_count(0), 24);
  iteration_sum = 0;
  for (number = 0; number < 24; number++) {
    log_fields(0, number, &op, words);
    iteration_sum += (int)(words[1] >> 6 & 0x3ff);
  }
  expect_ll("iterations 0 to 2, 8 records each", iteration_sum, 8 * (0 + 1 + 2));

  /* with mux 2 every bit of a word lies on the same checkerboard colour */
  log_fields(0, 0, &op, words);
  expect_ll("td first failing read is address 1", op, 16 + 1);
  expect_ll("td checkerboard syndrome", words[2], 0 | 3 << 8 | 4 << 16);
  expect_ll("td record word 1 (element 1, iteration 0)", words[1], 1);
  cmb_model_set_diag_mode(CMB_DIAG_FIRST_FAIL);
  expect_ll("first fail of the loop", cmb_model_log_count(0), 1);
}

/* Repair passes on tb (20 rows, mux 2, spare rows 2, spare column 1): IO 3
   stuck at 1 in rows 2, 4 and 6 takes the spare column, whose cell at row 9
   is stuck at 1, so the re-test fails there once and a spare row on row 9
   moves that read to a good cell of the column */
static void repair_setup(int enable, int max_passes)
{
  struct elem_spec spec;
  int row;

  cmb_model_reset();
  cmb_model_add_memory(0, TB);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 1, W(CMB_SRC_D), 0);
  load_elem(0, &spec);
  spec = march(CMB_ORDER_UP, 1, R(CMB_SRC_D), 0);
  load_elem(1, &spec);
  load_end(2);
  for (row = 2; row <= 6; row += 2)
    cmb_model_add_fault(0, CMB_FAULT_STUCK_AT, cmb_model_address(TB, row, 0), 3, 0, 0, 1, 0);
  cmb_model_add_spare_fault(0, 1, 0, 9, 0, 0, 1);
  cmb_model_set_repair_mode(enable, max_passes);
  cmb_model_predict();
}

static void test_repair_passes(void)
{
  svBitVecVal repair[3];
  uint32_t words[3];
  int op;

  repair_setup(1, 4);
  expect_ll("re-test of a faulty spare column: passes", cmb_model_passes(0), 3);
  expect_ll("pass 1 fails", cmb_model_pass_fail_count(0, 1), 3);
  expect_ll("pass 2 fails at the spare column's bad cell", cmb_model_pass_fail_count(0, 2), 1);
  expect_ll("pass 3 is clean", cmb_model_pass_fail_count(0, 3), 0);
  expect_ll("no pass 4", cmb_model_pass_fail_count(0, 4), -1);
  expect_ll("repaired", cmb_model_repair_result(0, repair), 1);
  expect_ll("column 0 on IO 3, row 0 on row 9", repair[0], 0x40900103);
  expect_ll("nothing else", repair[1] | repair[2], 0);

  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  expect_ll("full log of the three passes", cmb_model_log_count(0), 4);
  expect_ll("record 2 from pass 1", cmb_model_log_pass(0, 2), 1);
  expect_ll("record 3 from pass 2", cmb_model_log_pass(0, 3), 2);
  log_fields(0, 3, &op, words);
  expect_ll("pass 2 record op", op, 40 + cmb_model_address(TB, 9, 0));
  expect_ll("pass 2 record session (launched alone)", words[0],
            CMB_LOG_VALID | 1 | (uint32_t)cmb_model_address(TB, 9, 0) << 18);
  expect_ll("pass 2 record syndrome", words[2], 3 | 3 << 8 | 1 << 16);
  cmb_model_set_pass_session(0, 2, 7);
  log_fields(0, 3, &op, words);
  expect_ll("pass 2 record under session 7", words[0] & 0x3ff, 7);
  log_fields(0, 0, &op, words);
  expect_ll("pass 1 record keeps session 0", words[0] & 0x3ff, 0);
  cmb_model_set_diag_mode(CMB_DIAG_FIRST_FAIL);
  expect_ll("first fail of each failing pass", cmb_model_log_count(0), 2);
  expect_ll("first-fail record 1 from pass 2", cmb_model_log_pass(0, 1), 2);

  repair_setup(1, 2);
  expect_ll("max passes 2: passes", cmb_model_passes(0), 2);
  expect_ll("max passes 2: unrepairable", cmb_model_repair_result(0, repair), 2);
  expect_ll("max passes 2 keeps the column only", repair[0], 0x103);

  repair_setup(0, 4);
  expect_ll("outside repair mode: one pass", cmb_model_passes(0), 1);
  expect_ll("outside repair mode: flags", cmb_model_repair_result(0, repair), 0);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  expect_ll("outside repair mode: records", cmb_model_log_count(0), 3);
}

/* The cells under a live spare are never reached: on tb, a coupling whose
   aggressor lies under spare row 0 (row 3) or under the spare column (IO 6)
   stays silent, and the same fault without the spare is caught */
static void spare_hides(const char *what, int kind, int aggr_row, int aggr_bit, int value, int param,
                        uint32_t live, int silent)
{
  svBitVecVal repair[3] = {0, 0, 0};

  cmb_model_reset();
  cmb_model_add_memory(0, TB);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  cmb_model_add_fault(0, kind, cmb_model_address(TB, 11, 1), 1, cmb_model_address(TB, aggr_row, 1), aggr_bit, value,
                      param);
  repair[0] = live;
  cmb_model_set_repair(0, repair);
  cmb_model_set_repair_mode(1, 3);
  cmb_model_predict();
  expect_ll(what, cmb_model_pass_fail_count(0, 1) == 0, silent);
}

static void test_spare_storage(void)
{
  spare_hides("idempotent coupling caught without a spare", CMB_FAULT_IDEM_CPL, 3, 2, 1, 1, 0, 0);
  spare_hides("idempotent coupling from under spare row 0", CMB_FAULT_IDEM_CPL, 3, 2, 1, 1, 0x40300000u, 1);
  spare_hides("disturb coupling caught without a spare", CMB_FAULT_DISTURB_CPL, 11, 6, 2, 1, 0, 0);
  spare_hides("disturb coupling from under the spare column", CMB_FAULT_DISTURB_CPL, 11, 6, 2, 1, 0x106u, 1);
  spare_hides("wrong cell caught without a spare", CMB_FAULT_ADDR_ALIAS, 3, 0, 0, 0, 0, 0);
  spare_hides("wrong cell from under spare row 0", CMB_FAULT_ADDR_ALIAS, 3, 0, 0, 0, 0x40300000u, 1);
}

/* Sessions from the batch rule. tb_mix's buf (0), tb (2) and ta (4) under
   w0 then r0: tb passes 3 times, ta and buf twice. Launches go in rank order
   (buf, ta, tb), then tb's re-test (its pass ends first), ta's, tb's third
   pass and buf's re-test. */
static void test_sessions(void)
{
  struct elem_spec spec;
  static const int types[6] = {BUF, RF, TB, FIFO, TA, TD};
  int row, mem, sessions[3][4] = {{0, 6, -1, -1}, {1, 4, -1, -1}, {2, 3, 5, -1}}, order[3] = {0, 4, 2};
  int i, p;

  cmb_model_reset();
  cmb_model_set_collars(3);
  for (mem = 0; mem < 6; mem++)
    cmb_model_add_memory(mem, types[mem]);
  cmb_model_set_enable(1, 0);
  cmb_model_set_enable(3, 0);
  cmb_model_set_enable(5, 0);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 1, W(CMB_SRC_D), 0);
  load_elem(0, &spec);
  spec = march(CMB_ORDER_DOWN, 1, R(CMB_SRC_D), 0);
  load_elem(1, &spec);
  load_end(2);
  for (row = 2; row <= 6; row += 2)
    cmb_model_add_fault(2, CMB_FAULT_STUCK_AT, cmb_model_address(TB, row, 0), 3, 0, 0, 1, 0);
  cmb_model_add_spare_fault(2, 1, 0, 9, 0, 0, 1);
  for (i = 0; i < 3; i++)
    cmb_model_add_fault(4, CMB_FAULT_STUCK_AT, cmb_model_address(TA, 5, 1), 4 + i, 0, 0, 1, 0);
  cmb_model_add_fault(0, CMB_FAULT_STUCK_AT, 700, 77, 0, 0, 1, 0);
  cmb_model_set_repair_mode(1, 3);
  cmb_model_predict();
  expect_ll("three memories: launches", cmb_model_sessions(), 7);
  for (i = 0; i < 3; i++)
    for (p = 0; p < 4 && sessions[i][p] >= 0; p++)
      expect_ll("three memories: session of a pass", cmb_model_pass_session(order[i], p + 1), sessions[i][p]);

  /* Two td in one group: one batch at budget 2 and above, one after the other at budget 1 */
  cmb_model_reset();
  cmb_model_set_collars(4);
  cmb_model_add_memory(0, TD);
  cmb_model_add_memory(1, TD);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  cmb_model_set_budget(2);
  cmb_model_predict();
  expect_ll("two td at budget 2: one launch", cmb_model_sessions(), 1);
  expect_ll("two td at budget 2: second in session 0", cmb_model_pass_session(1, 1), 0);
  cmb_model_set_budget(1);
  cmb_model_predict();
  expect_ll("two td at budget 1: two launches", cmb_model_sessions(), 2);
  expect_ll("two td at budget 1: second in session 1", cmb_model_pass_session(1, 1), 1);
  cmb_model_set_collars(1);
  cmb_model_set_budget(2);
  cmb_model_predict();
  expect_ll("two td in two groups: two launches", cmb_model_sessions(), 2);
  cmb_model_set_budget(0);
  cmb_model_predict();
  expect_ll("budget below a weight: no launch", cmb_model_sessions(), 0);

  /* Two tb of one group re-tested together */
  cmb_model_reset();
  cmb_model_set_collars(4);
  cmb_model_add_memory(0, TB);
  cmb_model_add_memory(1, TB);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  for (mem = 0; mem < 2; mem++)
    for (i = 0; i < 3; i++)
      cmb_model_add_fault(mem, CMB_FAULT_STUCK_AT, cmb_model_address(TB, 4, 0), i, 0, 0, 1, 0);
  cmb_model_set_repair_mode(1, 3);
  cmb_model_predict();
  expect_ll("two tb re-tested: launches", cmb_model_sessions(), 2);
  expect_ll("two tb re-tested: second re-test in session 1", cmb_model_pass_session(1, 2), 1);
}

/* Fuse images */
static void test_fuse(void)
{
  int m, words, spare;

  cmb_model_reset();
  for (m = 0; m < 4; m++)
    cmb_model_add_memory(m, TA + m);
  cmb_fuse_clear();

  /* the worked example: tb_one, spare row 1 of memory 1 loaded with row 19 */
  expect_ll("plan", cmb_fuse_plan(1, 1, CMB_FUSE_LOAD, 19), 0);
  expect_ll("td has no spare", cmb_fuse_plan(3, 0, CMB_FUSE_LOAD, 1), -1);
  expect_ll("tb row address above 5 bits", cmb_fuse_plan(1, 0, CMB_FUSE_LOAD, 32), -1);
  words = cmb_fuse_encode(0);
  expect_ll("example image words", words, 4);
  expect_ll("marker", (unsigned)cmb_fuse_get_word(0), 0xC3A55A3Cu);
  expect_ll("header", (unsigned)cmb_fuse_get_word(1), 0xFFF1000Eu);
  expect_ll("payload", (unsigned)cmb_fuse_get_word(2), 0x4D2u);
  expect_ll("check word", (unsigned)cmb_fuse_get_word(3), 0x0E8893C3u);
  expect_ll("one image", cmb_fuse_load(), 1);
  expect_ll("no bad image", cmb_fuse_bad_images(), 0);
  expect_ll("next word", cmb_fuse_next_word(), 4);
  expect_ll("tb row 1", cmb_fuse_spare(1, 1), 19 | 1 << 16);
  expect_ll("tb row 0 untouched", cmb_fuse_spare(1, 0), 0);

  /* largest tb_one image: 3 + 2 x (2 + 4) + 2 x (2 + 4) + 2 x (2 + 5) + (2 + 3) + (2 + 4) + (2 + 4) = 58 bits */
  for (m = 0; m < 3; m++)
    for (spare = 0; spare < 4; spare++)
      cmb_fuse_plan(m, spare, CMB_FUSE_LOAD, 3);
  words = cmb_fuse_encode(4);
  expect_ll("largest tb_one image", words, 5);
  expect_ll("largest tb_one LENGTH", cmb_fuse_get_word(5) & 0xffff, 58);
  expect_ll("two images", cmb_fuse_load(), 2);
  expect_ll("later image wins", cmb_fuse_spare(1, 1), 3 | 1 << 16);

  /* a LENGTH bit that did not blow: the image is skipped, the one after it loads */
  cmb_fuse_clear();
  cmb_fuse_plan(0, 2, CMB_FUSE_LOAD, 9);
  cmb_fuse_encode(0);
  cmb_fuse_set_word(1, cmb_fuse_get_word(1) & ~0x4);
  cmb_fuse_plan(2, 0, CMB_FUSE_RETIRE, 0);
  cmb_fuse_encode(5);
  expect_ll("short length: one valid image", cmb_fuse_load(), 1);
  expect_ll("short length: one bad image", cmb_fuse_bad_images(), 1);
  expect_ll("short length: its spare not loaded", cmb_fuse_spare(0, 2), 0);
  expect_ll("image after it retires tc row 0", cmb_fuse_spare(2, 0), 1 << 17);
  expect_ll("next word after the second image", cmb_fuse_next_word(), 5 + 4);

  /* burn: a delta over what is fused */
  cmb_fuse_clear();
  cmb_fuse_plan(0, 0, CMB_FUSE_LOAD, 5);
  cmb_fuse_encode(0);
  cmb_fuse_set_present(0, 0, 5 | 1 << 16);
  expect_ll("nothing new to burn", cmb_fuse_burn(), CMB_BURN_NOTHING);
  cmb_fuse_set_present(0, 0, 1 << 17);
  cmb_fuse_set_present(1, 2, 6 | 1 << 16);
  cmb_fuse_set_present(2, 1, 0);
  expect_ll("burn of a retire and a load", cmb_fuse_burn(), CMB_BURN_GOOD);
  expect_ll("burn appends after the first image", (unsigned)cmb_fuse_get_word(4), 0xC3A55A3Cu);
  /* payload: ta 1, row 0 retire 01, row 1 keep, col 0 keep, col 1 keep; tb 1, keep, keep, col 0 load 6; tc 0 */
  expect_ll("burn payload length", cmb_fuse_get_word(5) & 0xffff, 1 + 8 + 1 + 4 + 5 + 1);
  cmb_fuse_load();
  expect_ll("after the burn: ta row 0 retired", cmb_fuse_spare(0, 0), 1 << 17);
  expect_ll("after the burn: tb column 0", cmb_fuse_spare(1, 2), 6 | 1 << 16);
  cmb_fuse_set_present(0, 0, 5 | 1 << 16);
  expect_ll("a load over a fused retire", cmb_fuse_burn(), CMB_BURN_GOOD);
  cmb_fuse_load();
  expect_ll("a later load reloads the retired row", cmb_fuse_spare(0, 0), 5 | 1 << 16);

  /* no room */
  cmb_fuse_clear();
  cmb_fuse_set_word(253, 1);
  cmb_fuse_set_present(0, 0, 5 | 1 << 16);
  expect_ll("no room after word 253", cmb_fuse_burn(), CMB_BURN_NO_ROOM);
  expect_ll("no room programs nothing", cmb_fuse_get_word(254), 0);
  cmb_fuse_clear();
}

/* A memory without faults passes every program here */
static void test_fault_free(void)
{
  struct elem_spec spec;
  int t, program, failing = 0;

  for (program = CMB_PROG_MATS_PLUS; program <= CMB_PROG_MARCH_CM; program++) {
    cmb_model_reset();
    for (t = 0; t < CMB_NUM_TYPES; t++)
      cmb_model_add_memory(t, t);
    cmb_model_select_program(program);
    cmb_model_predict();
    for (t = 0; t < CMB_NUM_TYPES; t++)
      failing += cmb_model_fail(t);
  }
  expect_ll("fault-free ROM programs", failing, 0);

  /* masked write of D over not D, then a masked read, on checkerboards */
  cmb_model_reset();
  for (t = 0; t < CMB_NUM_TYPES; t++)
    cmb_model_add_memory(t, t);
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 1, W(CMB_SRC_ND), 0);
  spec.bg_set = 1;
  load_elem(0, &spec);
  spec = march(CMB_ORDER_DOWN, 2, W(CMB_SRC_D) | MASKED, R(CMB_SRC_D) | MASKED);
  spec.bg_set = 1;
  spec.mask_pattern = 0x5;
  spec.walk = 1;
  spec.complement = 1;
  load_elem(1, &spec);
  load_end(2);
  cmb_model_predict();
  for (failing = 0, t = 0; t < CMB_NUM_TYPES; t++)
    failing += cmb_model_fail(t);
  expect_ll("fault-free masked program", failing, 0);
  expect_ll("masked program skips buf", cmb_model_op_count(BUF), 1536);
  expect_ll("masked program on spad", cmb_model_op_count(SPAD), 3 * 4096);
}

/* Redundancy analysis */
static struct cmb_repair ra_solution;
static int ra_new_alloc;
static int ra_unrepairable;

static void ra_fail_bits(int row, int io0, int io1, int io2)
{
  cmb_word vector;

  cmb_word_zero(&vector);
  cmb_word_set_bit(&vector, io0, 1);
  if (io1 >= 0)
    cmb_word_set_bit(&vector, io1, 1);
  if (io2 >= 0)
    cmb_word_set_bit(&vector, io2, 1);
  cmb_ra_fail_word(0, row, &vector);
}

static int ra_finish(void)
{
  return cmb_ra_end_pass(0, &ra_solution, &ra_new_alloc, &ra_unrepairable);
}

static void expect_spare(const char *what, const struct cmb_spare *spare, int enable, int retired, int addr)
{
  char name[96];

  snprintf(name, sizeof(name), "%s enable", what);
  expect_ll(name, spare->enable, enable);
  snprintf(name, sizeof(name), "%s retired", what);
  expect_ll(name, spare->retired, retired);
  if (enable || retired) {
    snprintf(name, sizeof(name), "%s address", what);
    expect_ll(name, spare->addr, addr);
  }
}

/* Every fail of a pass lies under a spare that the solution enabled in that pass */
static int ra_covers(const struct cmb_repair *live, const struct cmb_repair *solution, int type, int row,
                     const cmb_word *vector)
{
  const struct cmb_type *kind = &cmb_types[type];
  int k, i;

  for (k = 0; k < kind->spare_rows; k++)
    if (solution->row[k].enable && !live->row[k].enable && solution->row[k].addr == row)
      return 1;
  for (i = 0; i < kind->width; i++) {
    int covered = 0;

    if (!cmb_word_bit(vector, i))
      continue;
    for (k = 0; k < kind->spare_cols; k++)
      if (solution->col[k].enable && !live->col[k].enable && solution->col[k].addr == i)
        covered = 1;
    if (!covered)
      return 0;
  }
  return 1;
}

static void test_ra_cases(void)
{
  struct cmb_repair live;
  cmb_word vector;
  int row, column, sub;

  /* Cache: IO 10 everywhere, IO 20 in rows 100 to 105 */
  memset(&live, 0, sizeof(live));
  cmb_ra_begin_pass(0, CACHE, &live);
  for (row = 0; row < 1024; row++)
    for (column = 0; column < 8; column++)
      ra_fail_bits(row, 10, row >= 100 && row <= 105 ? 20 : -1, -1);
  sub = ra_finish();
  expect_ll("cache IO 10 and 20: CCRRRR, two new spares", sub, 14);
  expect_ll("cache IO 10 and 20: repairable", ra_unrepairable, 0);
  expect_ll("cache IO 10 and 20: new allocation", ra_new_alloc, 1);
  expect_spare("cache IO 10 and 20: col 0", &ra_solution.col[0], 1, 0, 10);
  expect_spare("cache IO 10 and 20: col 1", &ra_solution.col[1], 1, 0, 20);
  for (row = 0; row < 4; row++)
    expect_spare("cache IO 10 and 20: row", &ra_solution.row[row], 0, 0, 0);
  expect_ll("cache IO 10 and 20: pass search", cmb_ra_pass_repairable(0), 1);

  /* The ta examples of the analysis chapter */
  memset(&live, 0, sizeof(live));
  cmb_ra_begin_pass(0, TA, &live);
  ra_fail_bits(3, 5, -1, -1);
  ra_fail_bits(9, 5, -1, -1);
  ra_fail_bits(12, 1, 2, 3);
  sub = ra_finish();
  expect_ll("ta fresh: sub-analyzer", sub, 3);
  expect_spare("ta fresh: row 0", &ra_solution.row[0], 1, 0, 12);
  expect_spare("ta fresh: row 1", &ra_solution.row[1], 0, 0, 0);
  expect_spare("ta fresh: col 0", &ra_solution.col[0], 1, 0, 5);
  expect_spare("ta fresh: col 1", &ra_solution.col[1], 0, 0, 0);
  expect_ll("ta fresh: new allocation", ra_new_alloc, 1);

  live.row[0].enable = 1;
  live.row[0].addr = 4;
  live.col[0].enable = 1;
  live.col[0].addr = 6;
  cmb_ra_begin_pass(0, TA, &live);
  ra_fail_bits(4, 2, 7, 8);
  ra_fail_bits(10, 6, -1, -1);
  sub = ra_finish();
  expect_ll("ta faulty live: sub-analyzer", sub, 0);
  expect_spare("ta faulty live: row 0", &ra_solution.row[0], 0, 1, 4);
  expect_spare("ta faulty live: row 1", &ra_solution.row[1], 1, 0, 4);
  expect_spare("ta faulty live: col 0", &ra_solution.col[0], 0, 1, 6);
  expect_spare("ta faulty live: col 1", &ra_solution.col[1], 1, 0, 6);
  expect_ll("ta faulty live: new allocation", ra_new_alloc, 1);

  memset(&live, 0, sizeof(live));
  live.row[0].enable = 1;
  live.row[0].addr = 4;
  cmb_ra_begin_pass(0, TA, &live);
  ra_fail_bits(4, 2, -1, -1);
  sub = ra_finish();
  expect_ll("ta retired spares count: sub-analyzer", sub, 3);
  expect_spare("ta retired spares count: row 0", &ra_solution.row[0], 1, 0, 4);
  expect_spare("ta retired spares count: row 1", &ra_solution.row[1], 0, 0, 0);
  expect_spare("ta retired spares count: col 0", &ra_solution.col[0], 1, 0, 2);
  expect_spare("ta retired spares count: col 1", &ra_solution.col[1], 0, 0, 0);

  /* Two live rows on one address from the fuses: retiring both costs two */
  memset(&live, 0, sizeof(live));
  live.row[0].enable = live.row[1].enable = 1;
  live.row[0].addr = live.row[1].addr = 7;
  cmb_ra_begin_pass(0, CACHE, &live);
  ra_fail_bits(7, 1, 2, -1);
  sub = ra_finish();
  expect_ll("duplicate live rows: sub-analyzer", sub, 14);
  expect_spare("duplicate live rows: row 0", &ra_solution.row[0], 1, 0, 7);
  expect_spare("duplicate live rows: row 1", &ra_solution.row[1], 1, 0, 7);
  expect_spare("duplicate live rows: row 2", &ra_solution.row[2], 0, 0, 0);
  expect_spare("duplicate live rows: col 0", &ra_solution.col[0], 1, 0, 1);
  expect_spare("duplicate live rows: col 1", &ra_solution.col[1], 1, 0, 2);

  /* Spad, both rows live, spare row 1 bad at IO 9: a column repairs it */
  memset(&live, 0, sizeof(live));
  live.row[0].enable = live.row[1].enable = 1;
  live.row[0].addr = 5;
  live.row[1].addr = 9;
  cmb_ra_begin_pass(0, SPAD, &live);
  ra_fail_bits(9, 9, -1, -1);
  ra_fail_bits(9, 9, -1, -1);
  sub = ra_finish();
  expect_ll("faulty spare row: sub-analyzer", sub, 0);
  expect_ll("faulty spare row: repairable", ra_unrepairable, 0);
  expect_spare("faulty spare row: row 1 kept", &ra_solution.row[1], 1, 0, 9);
  expect_spare("faulty spare row: col 0", &ra_solution.col[0], 1, 0, 9);
  expect_spare("faulty spare row: col 1", &ra_solution.col[1], 0, 0, 0);

  /* A word under a live row with more bits than free columns retires and replaces the row */
  memset(&live, 0, sizeof(live));
  live.row[0].enable = 1;
  live.row[0].addr = 5;
  cmb_ra_begin_pass(0, SPAD, &live);
  ra_fail_bits(5, 1, 2, 3);
  ra_finish();
  expect_ll("retire row: repairable", ra_unrepairable, 0);
  expect_spare("retire row: row 0", &ra_solution.row[0], 0, 1, 5);
  expect_spare("retire row: row 1", &ra_solution.row[1], 1, 0, 5);

  /* A retired spare is never allocated again */
  memset(&live, 0, sizeof(live));
  live.row[0].retired = 1;
  live.row[0].addr = 2;
  live.row[1].enable = 1;
  live.row[1].addr = 4;
  cmb_ra_begin_pass(0, TB, &live);
  ra_fail_bits(4, 3, -1, -1);
  ra_finish();
  expect_ll("retired row: repairable", ra_unrepairable, 0);
  expect_spare("retired row: row 0", &ra_solution.row[0], 0, 1, 2);
  expect_spare("retired row: col 0", &ra_solution.col[0], 1, 0, 3);
  cmb_ra_begin_pass(0, TB, &live);
  ra_fail_bits(7, 1, 2, -1);
  ra_finish();
  expect_ll("retired row: two bits with one column left", ra_unrepairable, 1);
  expect_ll("retired row: no allocation when unrepairable", ra_new_alloc, 0);
  expect_ll("retired row: pass search", cmb_ra_pass_repairable(0), 0);

  /* Must-repair row and a column that outgrows the rows */
  memset(&live, 0, sizeof(live));
  cmb_ra_begin_pass(0, SPAD, &live);
  ra_fail_bits(40, 7, -1, -1);
  ra_fail_bits(41, 7, -1, -1);
  ra_fail_bits(42, 7, -1, -1);
  ra_fail_bits(43, 7, -1, -1);
  ra_fail_bits(600, 1, 50, 140);
  sub = ra_finish();
  expect_ll("must-repair: sub-analyzer", sub, 3);
  expect_spare("must-repair: row 0", &ra_solution.row[0], 1, 0, 600);
  expect_spare("must-repair: row 1", &ra_solution.row[1], 0, 0, 0);
  expect_spare("must-repair: col 0", &ra_solution.col[0], 1, 0, 7);
  expect_spare("must-repair: col 1", &ra_solution.col[1], 0, 0, 0);

  /* Spares exhausted */
  cmb_ra_begin_pass(0, SPAD, &live);
  for (row = 0; row < 3; row++)
    ra_fail_bits(100 * row + 1, 0, 1, 2);
  ra_fail_bits(900, 30, -1, -1);
  ra_finish();
  expect_ll("exhausted: unrepairable", ra_unrepairable, 1);
  expect_ll("exhausted: pass search", cmb_ra_pass_repairable(0), 0);

  /* A clean pass allocates nothing */
  cmb_ra_begin_pass(0, TC, &live);
  ra_finish();
  expect_ll("clean pass: repairable", ra_unrepairable, 0);
  expect_ll("clean pass: no allocation", ra_new_alloc, 0);

  /* Register layout round trip */
  memset(&live, 0, sizeof(live));
  live.row[3].enable = 1;
  live.row[3].addr = 1023;
  live.row[2].retired = 1;
  live.row[2].addr = 512;
  live.col[1].enable = 1;
  live.col[1].addr = 255;
  {
    svBitVecVal bits[3];
    struct cmb_repair back;

    cmb_repair_to_sv(&live, bits);
    expect_ll("repair layout word 0", bits[0], 0x0007fc00ll);
    expect_ll("repair layout word 1", bits[1], 0xffa00000ll);
    expect_ll("repair layout word 2", bits[2], 0x7ll);
    cmb_repair_from_sv(&back, bits);
    expect_ll("repair layout round trip", memcmp(&back, &live, sizeof(live)), 0);
  }
  (void)vector;
}

/* Random maps: the RA agrees with the pass search, and its solution covers the pass */
static void test_ra_random(void)
{
  static const int types[] = {SPAD, CACHE, BUF, FIFO, TA, TB, TC};
  unsigned t;

  for (t = 0; t < sizeof(types) / sizeof(types[0]); t++) {
    int type = types[t];
    int index, repairable = 0, repaired = 0, disagree = 0, uncovered = 0, thin_differs = 0;

    for (index = 0; index < 400; index++) {
      struct cmb_repair repair, solution;
      int pass, done = 0;

      cmb_ra_map_random(1, type, 7, index);
      cmb_ra_map_start(1, &repair);
      for (pass = 0; pass < 3 && !done; pass++) {
        long long count = cmb_ra_map_stream(1, &repair);
        long long n;
        int new_alloc, unrepairable, search;

        if (count == 0) {
          done = 1;
          break;
        }
        cmb_ra_begin_pass(2, type, &repair);
        for (n = 0; n < count; n++) {
          cmb_word vector;
          int row = cmb_ra_map_fail(1, n, &vector);

          cmb_ra_fail_word(2, row, &vector);
        }
        search = cmb_ra_pass_repairable(2);
        cmb_ra_end_pass(2, &solution, &new_alloc, &unrepairable);
        if (search != !unrepairable)
          disagree++;
        if (unrepairable)
          break;
        for (n = 0; n < count; n++) {
          cmb_word vector;
          int row = cmb_ra_map_fail(1, n, &vector);

          if (!ra_covers(&repair, &solution, type, row, &vector)) {
            uncovered++;
            break;
          }
        }
        {
          long long lean_count = cmb_ra_map_thin(1, &repair);
          struct cmb_repair lean;
          int lean_new_alloc, lean_unrepairable;

          cmb_ra_begin_pass(2, type, &repair);
          for (n = 0; n < lean_count; n++) {
            cmb_word vector;
            int row = cmb_ra_map_fail(1, n, &vector);

            cmb_ra_fail_word(2, row, &vector);
          }
          cmb_ra_end_pass(2, &lean, &lean_new_alloc, &lean_unrepairable);
          if (lean_count < 1 || lean_count > count)
            thin_differs++;
          if (memcmp(&lean, &solution, sizeof(lean)) || lean_new_alloc != new_alloc || lean_unrepairable)
            thin_differs++;
        }
        repair = solution;
      }
      if (done)
        expect_ll("clean map under the final register", cmb_ra_map_clean(1, &repair), 1);
      if (cmb_ra_map_repairable(1)) {
        repairable++;
        repaired += done;
        if (!done && getenv("RA_MISSES")) {
          printf("miss: %s map %d\n", cmb_types[type].name, index);
          cmb_ra_map_print(1);
        }
      } else if (done) {
        expect_ll("repaired map that the search refuses", 0, 1);
      }
    }
    printf("RA %s: %d of %d repairable maps repaired in 3 passes\n", cmb_types[type].name, repaired, repairable);
    expect_ll("RA against the pass search", disagree, 0);
    expect_ll("RA solution covers its pass", uncovered, 0);
    expect_ll("RA on the thinned stream", thin_differs, 0);
  }
}

/* ROM types: the signature element's check, take-part and launch, the
   signature register, the verdict and record, and each ROM fault */
static void rom_word(int mem, int addr, uint32_t low, uint32_t high)
{
  svBitVecVal data[CMB_DATA_WORDS] = {0};

  data[0] = low;
  data[1] = high;
  cmb_model_set_rom_word(mem, addr, data);
}

static uint32_t mem_read(int mem, int addr)
{
  svBitVecVal data[CMB_DATA_WORDS];

  cmb_mem_read(mem, addr, data, 0);
  return data[0];
}

static uint32_t signature_low(int mem)
{
  svBitVecVal data[CMB_DATA_WORDS];

  cmb_model_signature(mem, data);
  return data[0];
}

static void test_rom(void)
{
  struct elem_spec spec;
  svBitVecVal golden[CMB_DATA_WORDS] = {0}, vector[CMB_DATA_WORDS];
  cmb_word sig, zero;
  uint32_t words[3], difference;
  int op, addr, mem;

  /* Program check of signature elements */
  cmb_model_reset();
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 2, R(CMB_SRC_D), R(CMB_SRC_ND));
  spec.signature = 1;
  load_elem(0, &spec);
  load_end(1);
  expect_ll("signature reads pass", cmb_model_check_program(), 0);
  spec.ops[1] = W(CMB_SRC_D);
  load_elem(0, &spec);
  expect_ll("signature write refused", cmb_model_check_program(), 1);
  spec.ops[1] = R(CMB_SRC_D) | HAMMER;
  load_elem(0, &spec);
  expect_ll("signature hammer refused", cmb_model_check_program(), 1);
  spec.ops[1] = R(CMB_SRC_D) | MASKED;
  load_elem(0, &spec);
  expect_ll("signature byte mask refused", cmb_model_check_program(), 1);
  spec.op_count = 1;
  load_elem(0, &spec);
  expect_ll("op past the count not checked", cmb_model_check_program(), 0);
  spec.signature = 0;
  spec.ops[0] = W(CMB_SRC_D);
  load_elem(0, &spec);
  expect_ll("write outside a signature element passes", cmb_model_check_program(), 0);

  /* Take part and launch */
  cmb_model_reset();
  cmb_model_set_collars(4);
  cmb_model_add_memory(0, BROM);
  cmb_model_add_memory(1, RA);
  cmb_model_add_memory(2, TD);
  cmb_model_add_memory(3, TB);
  cmb_model_select_program(CMB_PROG_RAM);
  memset(&spec, 0, sizeof(spec));
  spec.kind = CMB_KIND_DELAY;
  spec.delay_count = 10;
  load_elem(0, &spec);
  load_end(1);
  cmb_model_predict();
  expect_ll("delays alone launch nothing", cmb_model_sessions(), 0);
  expect_ll("delays alone: td not tested", cmb_model_tested(2), 0);
  expect_ll("delays alone: td passes", cmb_model_passes(2), 0);
  expect_ll("delays alone: no schedule", cmb_model_schedule_bound(1), 0);

  spec = march(CMB_ORDER_UP, 1, R(CMB_SRC_D), 0);
  spec.signature = 1;
  load_elem(0, &spec);
  cmb_model_set_budget(2);
  cmb_model_predict();
  expect_ll("brom over the budget under a signature program", cmb_model_schedule_bound(2), -1);
  cmb_model_set_enable(0, 0);
  cmb_model_predict();
  expect_ll("ra alone under a signature program", cmb_model_sessions(), 1);
  expect_ll("ra tested", cmb_model_tested(1), 1);
  expect_ll("td not tested", cmb_model_tested(2), 0);
  expect_ll("ra ops", cmb_model_op_count(1), 48);
  expect_ll("td ops", cmb_model_op_count(2), 0);
  expect_ll("no verdict under the program RAM", cmb_model_rom_verdict(1), 0);
  expect_ll("no fail under the program RAM", cmb_model_fail(1), 0);
  expect_ll("ra signature launched", cmb_model_signature(1, vector), 1);
  expect_ll("td has no signature", cmb_model_signature(2, vector), -1);

  cmb_model_set_enable(0, 1);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  cmb_model_predict();
  expect_ll("March C- with brom over the budget", cmb_model_sessions(), 2);
  expect_ll("brom not tested under March C-", cmb_model_tested(0), 0);
  expect_ll("brom signature under March C-", signature_low(0), 0);
  expect_ll("schedule bound leaves out the ROMs", cmb_model_schedule_bound(1),
            cmb_model_ops_per_memory(TD) + cmb_model_ops_per_memory(TB));

  /* One step from the seed with a zero word: ones << 1 xor the taps 23, 22, 17, 0 */
  cmb_word_ones(&sig, 24);
  cmb_word_zero(&zero);
  cmb_sig_step(&cmb_types[RA], &sig, &zero);
  expect_ll("ra step from the seed", sig.w[0], 0xfffffeu ^ 0xc20001u);
  cmb_word_ones(&sig, 40);
  cmb_word_set_bit(&sig, 39, 0);
  cmb_sig_step(&cmb_types[RB], &sig, &zero);
  expect_ll("rb step without feedback, low", sig.w[0], 0xfffffffeu);
  expect_ll("rb step without feedback, high", sig.w[1], 0xffu);

  /* Verdict, record and repair under select 10 */
  cmb_model_reset();
  cmb_model_add_memory(0, RA);
  for (addr = 0; addr < 48; addr++)
    rom_word(0, addr, (uint32_t)(addr * 0x10203u + 0x5a5a5u) & 0xffffffu, 0);
  cmb_model_select_program(CMB_PROG_ROM_SIG);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  cmb_model_predict();
  cmb_model_rom_golden(0, golden);
  expect_ll("fault-free signature is the golden", signature_low(0), golden[0]);
  expect_ll("fault-free verdict", cmb_model_rom_verdict(0), 1);
  expect_ll("fault-free log", cmb_model_log_count(0), 0);
  cmb_model_col_fail(0, vector);
  expect_ll("RESULT_COLFAIL shows the signature", vector[0], golden[0]);

  cmb_model_add_fault(0, CMB_FAULT_ROM_BIT, 5, 3, 0, 0, !((5 * 0x10203u + 0x5a5a5u) >> 3 & 1), 0);
  cmb_model_predict();
  difference = signature_low(0) ^ golden[0];
  expect_ll("stuck bit verdict", cmb_model_rom_verdict(0), 2);
  expect_ll("stuck bit fail", cmb_model_fail(0), 1);
  expect_ll("stuck bit reads", cmb_model_fail_read_count(0), 2);
  expect_ll("one signature record", cmb_model_log_count(0), 1);
  log_fields(0, 0, &op, words);
  expect_ll("record at the pass end", op, 96);
  expect_ll("record address", words[0] >> 18 & 0x1fffu, difference & 0x1fffu);
  expect_ll("record element", words[1] & 0x3fu, 63);
  expect_ll("record iteration and op", words[1] >> 6, 0);
  expect_ll("record syndrome", words[2], difference >> 13);
  expect_ll("record well formed", cmb_model_log_well_formed(words), 1);
  cmb_model_set_diag_mode(CMB_DIAG_GONOGO);
  expect_ll("no record in go/no-go", cmb_model_log_count(0), 0);
  cmb_model_set_diag_mode(CMB_DIAG_FIRST_FAIL);
  expect_ll("record in first-fail", cmb_model_log_count(0), 1);
  cmb_model_set_repair_mode(1, 4);
  cmb_model_predict();
  expect_ll("failing ROM unrepairable", cmb_model_repair_result(0, vector), 2);
  expect_ll("failing ROM runs once", cmb_model_passes(0), 1);
  cmb_model_set_repair_mode(0, 1);

  cmb_model_reset();
  cmb_model_add_memory(0, RA);
  cmb_model_select_program(CMB_PROG_ROM_SIG);
  golden[0] ^= 1;
  cmb_model_set_rom_golden(0, golden);
  cmb_model_predict();
  expect_ll("given golden decides", cmb_model_rom_verdict(0), 2);

  /* ROM faults at the macro storage: ra is 2 columns, so column 1 holds the odd words */
  cmb_model_reset();
  mem = 0;
  cmb_model_add_memory(mem, RA);
  for (addr = 0; addr < 48; addr++)
    rom_word(mem, addr, (uint32_t)addr << 8 | 0x00f0u, 0);
  expect_ll("SRAM kind refused on a ROM", cmb_model_add_fault(mem, CMB_FAULT_STUCK_AT, 1, 0, 0, 0, 1, 0), -1);
  expect_ll("column past the mux refused", cmb_model_add_fault(mem, CMB_FAULT_ROM_COLUMN, 2, 0, 0, 0, 1, 0), -1);
  cmb_model_add_fault(mem, CMB_FAULT_ROM_BIT, 4, 0, 0, 0, 1, 0);
  cmb_model_add_fault(mem, CMB_FAULT_ROM_COLUMN, 1, 23, 0, 0, 1, 0);
  cmb_model_add_fault(mem, CMB_FAULT_ROM_DECODER, 10, 0, 11, 0, 0, 0);
  cmb_model_add_fault(mem, CMB_FAULT_ROM_DECODER, 12, 0, 13, 0, 1, 0);
  cmb_model_add_fault(mem, CMB_FAULT_ROM_DECODER, 14, 0, 16, 0, 2, 0);
  cmb_model_add_fault(mem, CMB_FAULT_ROM_PREVIOUS, 20, 0, 30, 0, 0, 0);
  cmb_mem_clear(mem);
  expect_ll("stuck bit", mem_read(mem, 4), 0x04f1u);
  expect_ll("stuck column on an odd word", mem_read(mem, 7), 0x8007f0u);
  expect_ll("stuck column leaves even words", mem_read(mem, 6), 0x06f0u);
  expect_ll("decoder reads the other word", mem_read(mem, 10), 0x800bf0u);
  expect_ll("decoder AND", mem_read(mem, 12), 0x0cf0u & 0x800df0u);
  expect_ll("decoder OR", mem_read(mem, 14), 0x0ef0u | 0x10f0u);
  expect_ll("previous address not met", mem_read(mem, 20), 0x14f0u);
  mem_read(mem, 30);
  expect_ll("previous address met", mem_read(mem, 20), 0x1ef0u);
  expect_ll("previous address once", mem_read(mem, 20), 0x14f0u);
  cmb_model_get_rom_word(mem, 7, vector);
  expect_ll("content is fault-free", vector[0], 0x07f0u);
  cmb_model_select_program(CMB_PROG_ROM_SIG);
  cmb_model_predict();
  cmb_model_get_op(mem, 0, &op, &addr, vector, words);
  expect_ll("ROM op is a read", op, 0);
  expect_ll("ROM op data is the content", vector[0], (uint32_t)addr << 8 | 0xf0u);
  cmb_model_get_op(mem, 95, &op, &addr, vector, words);
  expect_ll("last ROM op at address 0", addr, 0);
  expect_ll("ROM storage unchanged by the prediction", mem_read(mem, 5), 0x8005f0u);
}

/* Paired reads of the two-port program: the listed stream, a failing paired
   read in the log, and the charged weights */
static void test_paired_stream(void)
{
  static const int types[5] = {TC, TE, LD, FIFO, TA};
  struct elem_spec spec;
  uint32_t words[3], mask;
  cmb_word data;
  char what[96];
  int write, addr, op, t, i;

  cmb_model_reset();
  for (t = 0; t < 5; t++)
    cmb_model_add_memory(t, types[t]);
  cmb_model_select_program(CMB_PROG_TWO_PORT);
  for (t = 0; t < 5; t++) {
    const struct cmb_type *type = &cmb_types[types[t]];
    long long pairs = 0;

    if (type->kind == CMB_MEM_1R1W)
      pairs = 4LL * (2 * type->rows * (type->mux - 1) + 2 * (type->rows - 1) * type->mux);
    snprintf(what, sizeof(what), "select 11 issue ops on %s", type->name);
    expect_ll(what, cmb_model_ops_per_memory(types[t]), 34LL * type->depth);
    snprintf(what, sizeof(what), "select 11 paired reads on %s", type->name);
    expect_ll(what, cmb_model_paired_reads(types[t]), pairs);
    snprintf(what, sizeof(what), "select 11 listed ops on %s", type->name);
    expect_ll(what, cmb_model_op_count(t), 34LL * type->depth + pairs);
    snprintf(what, sizeof(what), "select 11 charged weight of %s", type->name);
    expect_ll(what, cmb_model_charged_weight(types[t]), type->kind == CMB_MEM_1R1W ? type->pair_weight : type->weight);
  }

  /* te element 1 from physical (0, 0): column select 1 is address 2 (reversed) */
  get_op(1, 48, &write, &addr, &data, &mask);
  expect_ll("te op 48 reads address 0", write * 100 + addr, 0);
  get_op(1, 49, &write, &addr, &data, &mask);
  expect_ll("te op 49 writes not D at 0", write * 100 + addr, 100);
  expect_ll("te op 49 data", data.w[0], 0x3ff);
  expect_ll("te op 49 not paired", cmb_model_op_paired(1, 49), 0);
  get_op(1, 50, &write, &addr, &data, &mask);
  expect_ll("te op 50 paired read at address 2", write * 100 + addr, 2);
  expect_ll("te op 50 expects D", data.w[0], 0);
  expect_ll("te op 50 no mask", mask, 0);
  expect_ll("te op 50 paired", cmb_model_op_paired(1, 50), 1);
  get_op(1, 51, &write, &addr, &data, &mask);
  expect_ll("te op 51 reads address 2", write * 100 + addr, 2);
  expect_ll("te op 51 not paired", cmb_model_op_paired(1, 51), 0);
  get_op(1, 57, &write, &addr, &data, &mask);
  expect_ll("te op 57 reads the last column select (address 3)", write * 100 + addr, 3);
  get_op(1, 58, &write, &addr, &data, &mask);
  expect_ll("te op 58 writes address 3 alone", write * 100 + addr, 103);
  get_op(1, 59, &write, &addr, &data, &mask);
  expect_ll("te op 59 reads row 1", write * 100 + addr, 4);
  expect_ll("te op 59 not paired", cmb_model_op_paired(1, 59), 0);
  expect_ll("ta never pairs", cmb_model_op_paired(4, 49), 0);
  expect_ll("index past the stream", cmb_model_op_paired(1, cmb_model_op_count(1)), 0);
  {
    int paired = 0, bad = 0, previous_write = 0;

    for (i = 0; i < cmb_model_op_count(1); i++) {
      int is_paired = cmb_model_op_paired(1, i);

      get_op(1, i, &write, &addr, &data, &mask);
      paired += is_paired;
      bad += is_paired && (write || !previous_write);
      previous_write = write;
    }
    expect_ll("te paired reads in the listing", paired, cmb_model_paired_reads(TE));
    expect_ll("te paired reads follow writes", bad, 0);
  }

  /* Stuck-at 1 at te address 2 bit 0: the paired read of op 50 sees it first */
  cmb_model_reset();
  cmb_model_add_memory(3, TE);
  cmb_model_select_program(CMB_PROG_TWO_PORT);
  cmb_model_add_fault(3, CMB_FAULT_STUCK_AT, 2, 0, 0, 0, 1, 0);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  cmb_model_predict();
  log_fields(3, 0, &op, words);
  expect_ll("te first failing op is the paired read", op, 50);
  expect_ll("te paired record word 0", words[0], CMB_LOG_VALID | 3 << 10 | 2 << 18);
  expect_ll("te paired record word 1 (element 1, op 1, paired)", words[1], 1 | 1 << 16 | 1 << 19);
  expect_ll("te paired record word 2", words[2], 1 << 16);
  expect_ll("paired record well formed", cmb_model_log_well_formed(words), 1);
  log_fields(3, 1, &op, words);
  expect_ll("te next failing op is the read of address 2", op, 51);
  expect_ll("te plain record word 1", words[1], 1);
  words[1] |= 1u << 20;
  expect_ll("bit 20 of word 1 still refused", cmb_model_log_well_formed(words), 0);
  {
    svBitVecVal vector[8];
    int fail_op, fail_addr;
    svBitVecVal expected[8], actual[8];

    cmb_model_col_fail(3, vector);
    expect_ll("te column fail bit 0", vector[0], 1);
    cmb_model_get_fail_read(3, 0, &fail_op, &fail_addr, expected, actual);
    expect_ll("te first fail read op", fail_op, 50);
    expect_ll("te first fail read address", fail_addr, 2);
  }

  /* Budget: te charged 2 under select 11, 1 under March C- */
  cmb_model_reset();
  cmb_model_add_memory(0, TE);
  cmb_model_add_memory(1, TA);
  cmb_model_select_program(CMB_PROG_TWO_PORT);
  cmb_model_set_budget(1);
  cmb_model_predict();
  expect_ll("te and ta over budget 1 under select 11", cmb_model_sessions(), 0);
  expect_ll("select 11 bound refused at budget 1", cmb_model_schedule_bound(1), -1);
  expect_ll("select 11 bound at budget 4", cmb_model_schedule_bound(4),
            (34LL * 48 * 2 + 34LL * 64 * 2 + 3) / 4 > 34LL * 64 ? (34LL * 48 * 2 + 34LL * 64 * 2 + 3) / 4
                                                                : 34LL * 64);
  expect_ll("select 11 bound at budget 2", cmb_model_schedule_bound(2), 34LL * 48 + 34LL * 64);
  cmb_model_select_program(CMB_PROG_MARCH_CM);
  expect_ll("te charged its weight under March C-", cmb_model_charged_weight(TE), 1);
  expect_ll("March C- bound at budget 1 with te and ta", cmb_model_schedule_bound(1), -1);
  cmb_model_set_enable(1, 0);
  cmb_model_set_budget(1);
  cmb_model_predict();
  expect_ll("te alone at budget 1 under March C-", cmb_model_sessions(), 1);
  cmb_model_select_program(CMB_PROG_TWO_PORT);
  expect_ll("select 11 bound leaves out a disabled memory", cmb_model_schedule_bound(2), 34LL * 48);
  cmb_model_set_enable(1, 1);

  /* A paired element without a write flags nothing; one with a write does */
  cmb_model_select_program(CMB_PROG_RAM);
  spec = march(CMB_ORDER_UP, 1, W(CMB_SRC_D), 0);
  load_elem(0, &spec);
  spec = march(CMB_ORDER_UP, 1, R(CMB_SRC_D), 0);
  spec.pair = CMB_PAIR_COL_NEXT;
  load_elem(1, &spec);
  load_end(2);
  expect_ll("paired reads only: not flagged", cmb_model_charged_weight(TE), 1);
  expect_ll("paired reads only: no paired read", cmb_model_paired_reads(TE), 0);
  spec = march(CMB_ORDER_DOWN, 2, R(CMB_SRC_D), W(CMB_SRC_ND));
  spec.pair = CMB_PAIR_ROW_NEXT;
  spec.walk = 1;
  load_elem(1, &spec);
  expect_ll("paired write: flagged", cmb_model_charged_weight(TE), 2);
  expect_ll("paired write: fifo flagged", cmb_model_charged_weight(FIFO), 8);
  expect_ll("paired write: spad keeps its weight", cmb_model_charged_weight(SPAD), 8);
  expect_ll("fast-row ROW_NEXT paired reads on te", cmb_model_paired_reads(TE), 11 * 4);
  spec.intra = 2;
  load_elem(1, &spec);
  expect_ll("paired element te does not take part in: not flagged", cmb_model_charged_weight(TE), 1);
}

/* Inter-port faults on te: hand-worked firing under select 11, silence under March C- */
static void test_pair_faults(void)
{
  uint32_t words[3];
  int op;

  cmb_model_reset();
  cmb_model_add_memory(0, TE);
  cmb_model_add_memory(1, SPAD);
  cmb_model_add_memory(2, RA);
  expect_ll("pair read on a single-port type refused",
            cmb_model_add_fault(1, CMB_FAULT_PAIR_READ, 2, 0, 0, 0, 1, CMB_PAIR_COL_NEXT), -1);
  expect_ll("pair write on a ROM refused", cmb_model_add_fault(2, CMB_FAULT_PAIR_WRITE, 2, 0, 0, 0, 1, 1), -1);
  expect_ll("relation 0 refused", cmb_model_add_fault(0, CMB_FAULT_PAIR_READ, 2, 0, 0, 0, 1, 0), -1);
  expect_ll("relation 5 refused", cmb_model_add_fault(0, CMB_FAULT_PAIR_READ_FLIP, 2, 0, 0, 0, 1, 5), -1);
  expect_ll("read value 4 refused", cmb_model_add_fault(0, CMB_FAULT_PAIR_READ, 2, 0, 0, 0, 4, 1), -1);
  expect_ll("write value 2 refused", cmb_model_add_fault(0, CMB_FAULT_PAIR_WRITE, 2, 0, 0, 0, 2, 1), -1);
  expect_ll("bit past the width refused", cmb_model_add_fault(0, CMB_FAULT_PAIR_WRITE, 2, 10, 0, 0, 1, 1), -1);

  /* Written 1 beside a victim holding 0: element 1's write at 0 with its paired read of 2 */
  expect_ll("pair read at te 2 (written 1, cell 0)", detects(CMB_PROG_TWO_PORT, TE, CMB_FAULT_PAIR_READ, 2, 0, 0, 0, 1,
                                                           CMB_PAIR_COL_NEXT), 1);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  expect_ll("pair read: one failing read only", cmb_model_log_count(0), 1);
  log_fields(0, 0, &op, words);
  expect_ll("pair read: the paired read of op 49", op, 50);
  expect_ll("pair read: record word 1", words[1], 1 | 1 << 16 | 1 << 19);
  expect_ll("pair read under March C-", detects(CMB_PROG_MARCH_CM, TE, CMB_FAULT_PAIR_READ, 2, 0, 0, 0, 1,
                                                CMB_PAIR_COL_NEXT), 0);

  /* The flipping kind is also seen by the read of address 2 that follows */
  detects(CMB_PROG_TWO_PORT, TE, CMB_FAULT_PAIR_READ_FLIP, 2, 0, 0, 0, 1, CMB_PAIR_COL_NEXT);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  log_fields(0, 1, &op, words);
  expect_ll("pair read flip: the next read of address 2 fails too", op, 51);
  expect_ll("pair read flip: plain record", words[1], 1);

  /* Write of 1 at address 0 beside the read of address 2 does not take; element 2 reads it */
  expect_ll("pair write at te 0", detects(CMB_PROG_TWO_PORT, TE, CMB_FAULT_PAIR_WRITE, 0, 0, 0, 0, 1,
                                          CMB_PAIR_COL_NEXT), 1);
  cmb_model_set_diag_mode(CMB_DIAG_FULL_LOG);
  log_fields(0, 0, &op, words);
  expect_ll("pair write: element 2 reads address 0 first", op, 48 + 48 * 2 + 12 * 3);
  expect_ll("pair write: record word 1", words[1], 2);
  expect_ll("pair write under March C-", detects(CMB_PROG_MARCH_CM, TE, CMB_FAULT_PAIR_WRITE, 0, 0, 0, 0, 1,
                                                 CMB_PAIR_COL_NEXT), 0);
}

int main(void)
{
  test_walk();
  test_scramble();
  test_backgrounds();
  test_check();
  test_two_port_types();
  test_streams();
  test_fault_free();
  test_detection();
  test_intra_word_program();
  test_retention();
  test_results();
  test_log();
  test_paired_stream();
  test_pair_faults();
  test_repair_passes();
  test_spare_storage();
  test_sessions();
  test_fuse();
  test_ra_cases();
  test_ra_random();
  test_rom();
  cmb_model_reset();

  return check_summary();
}
