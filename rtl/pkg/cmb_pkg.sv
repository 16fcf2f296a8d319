// Types, encodings and the memory-type table shared by every unit
package cmb_pkg;

  // Bus and field widths
  localparam int unsigned ADDR_W = 13;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned MASK_W = 32;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned COL_W = 3;
  localparam int unsigned IO_W = 8;
  localparam int unsigned MAX_SPARE_ROWS = 4;
  localparam int unsigned MAX_SPARE_COLS = 2;
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned ELEM_IDX_W = 6;
  localparam int unsigned ITER_W = 10;
  localparam int unsigned BG_INDEX_W = 10;
  localparam int unsigned SESSION_W = 10;
  localparam int unsigned BUDGET_W = 16;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned CYCLE_W = 40;
  localparam int unsigned SYND_COUNT_W = 4;
  localparam int unsigned NUM_CONTEXTS = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned MAX_OPS = 8;
  localparam int unsigned PROG_RAM_ELEMS = 32;
  localparam int unsigned PROG_SEL_W = 4;
  localparam int unsigned GRANT_TIMEOUT_W = 16;
  localparam int unsigned PERIOD_W = 16;
  localparam int unsigned PERIOD_UNIT_W = 16;
  localparam int unsigned TIMER_COUNT_W = 16;
  localparam int unsigned GRANT_ERRS_W = 8;
  localparam int unsigned IDCODE = 32'h1C3B_0001;

  // eFuse array and image words
  localparam int unsigned EFUSE_WORDS = 256;
  localparam int unsigned EFUSE_ADDR_W = 8;
  localparam int unsigned EFUSE_DATA_W = 32;
  localparam int unsigned EFUSE_BIT_W = 5;
  localparam logic [31:0] EFUSE_MARKER = 32'hC3A5_5A3C;
  localparam logic [31:0] EFUSE_CHECK_SEED = 32'hFFFF_FFFF;

  // Memory kind
  typedef enum logic [1:0] {
    MEM_1RW  = 2'd0,
    MEM_1R1W = 2'd1,
    MEM_ROM  = 2'd2
  } mem_kind_e;

  // Memory organization
  typedef enum logic [1:0] {
    ORG_ADJACENT    = 2'd0,
    ORG_INTERLEAVED = 2'd1,
    ORG_SUBARRAY    = 2'd2
  } org_e;

  // One row of the memory-type table
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    mem_kind_e   kind;
    int unsigned mux;
    int unsigned rows;
    int unsigned spare_rows;
    int unsigned spare_cols;
    int unsigned latency;
    org_e        org;
    int unsigned weight;
    int unsigned pair_weight;
    int unsigned mask_bytes;
    int unsigned byte_bits;
    int unsigned row_twist;
    int unsigned col_reverse;
    int unsigned odd_mirror;
    int unsigned sig_taps;
    int unsigned transparent;
    int unsigned ecc_words;
    int unsigned ecc_n;
    int unsigned ecc_k;
  } mem_type_t;

  // Type numbers
  localparam int unsigned TYPE_SPAD = 0;
  localparam int unsigned TYPE_CACHE = 1;
  localparam int unsigned TYPE_BUF = 2;
  localparam int unsigned TYPE_FIFO = 3;
  localparam int unsigned TYPE_RF = 4;
  localparam int unsigned TYPE_TA = 5;
  localparam int unsigned TYPE_TB = 6;
  localparam int unsigned TYPE_TC = 7;
  localparam int unsigned TYPE_TD = 8;
  localparam int unsigned TYPE_LA = 9;
  localparam int unsigned TYPE_LB = 10;
  localparam int unsigned TYPE_LC = 11;
  localparam int unsigned TYPE_LD = 12;
  localparam int unsigned TYPE_BROM = 13;
  localparam int unsigned TYPE_LROM = 14;
  localparam int unsigned TYPE_RA = 15;
  localparam int unsigned TYPE_RB = 16;
  localparam int unsigned TYPE_TE = 17;
  localparam int unsigned TYPE_TF = 18;
  localparam int unsigned TYPE_TG = 19;
  localparam int unsigned TYPE_TH = 20;
  localparam int unsigned TYPE_EA = 21;
  localparam int unsigned TYPE_EB = 22;
  localparam int unsigned NUM_TYPES = 23;
  localparam int unsigned TYPE_W = 5;

  // Type fa is read only by the analysis proofs. It lies past NUM_TYPES, so no build
  // and no per-type table of the scheduler or fuse walk counts it.
  localparam int unsigned TYPE_FA = 23;
  localparam int unsigned NUM_FORMAL_TYPES = 1;

  // Memory-type table (chip types, small test types, the layout build's
  // types, whose shapes are those of the ASAP7 platform macros, the ROM types,
  // the scrambled two-port test type, the transparent test types, the ECC
  // test types, then type fa). A two-port type's pair_weight is charged instead of its weight in a
  // program with paired writes. sig_taps holds the three middle taps of the
  // signature polynomial of a ROM or a transparent-capable type,
  // x^width + x^a + x^b + x^c + 1, as {a, b, c} in bytes 2 to 0; a
  // polynomial with one middle tap repeats it. A type with ECC holds ecc_words
  // codewords of ecc_n bits with ecc_k data bits each (see the ECC section below).
  localparam mem_type_t MEM_TYPES[NUM_TYPES+NUM_FORMAL_TYPES] = '{
      '{
          depth: 4096,
          width: 144,
          kind: MEM_1RW,
          mux: 4,
          rows: 1024,
          spare_rows: 2,
          spare_cols: 2,
          latency: 2,
          org: ORG_INTERLEAVED,
          weight: 8,
          pair_weight: 8,
          mask_bytes: 16,
          byte_bits: 9,
          row_twist: 1,
          col_reverse: 0,
          odd_mirror: 1,
          sig_taps: 32'h8F4B4A,
          transparent: 1,
          ecc_words: 2,
          ecc_n: 72,
          ecc_k: 64
      },
      '{
          depth: 8192,
          width: 64,
          kind: MEM_1RW,
          mux: 8,
          rows: 1024,
          spare_rows: 4,
          spare_cols: 2,
          latency: 3,
          org: ORG_INTERLEAVED,
          weight: 6,
          pair_weight: 6,
          mask_bytes: 8,
          byte_bits: 8,
          row_twist: 0,
          col_reverse: 1,
          odd_mirror: 0,
          sig_taps: 32'h3F3D3C,
          transparent: 1,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 1536,
          width: 128,
          kind: MEM_1RW,
          mux: 4,
          rows: 384,
          spare_rows: 2,
          spare_cols: 1,
          latency: 2,
          org: ORG_INTERLEAVED,
          weight: 6,
          pair_weight: 6,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 1,
          col_reverse: 1,
          odd_mirror: 0,
          sig_taps: 32'h7E6563,
          transparent: 1,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 2048,
          width: 72,
          kind: MEM_1R1W,
          mux: 4,
          rows: 512,
          spare_rows: 2,
          spare_cols: 1,
          latency: 1,
          org: ORG_SUBARRAY,
          weight: 4,
          pair_weight: 8,
          mask_bytes: 8,
          byte_bits: 9,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 1,
          sig_taps: 32'h421913,
          transparent: 1,
          ecc_words: 1,
          ecc_n: 72,
          ecc_k: 64
      },
      '{
          depth: 256,
          width: 256,
          kind: MEM_1RW,
          mux: 1,
          rows: 256,
          spare_rows: 0,
          spare_cols: 0,
          latency: 1,
          org: ORG_ADJACENT,
          weight: 3,
          pair_weight: 3,
          mask_bytes: 32,
          byte_bits: 8,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 64,
          width: 16,
          kind: MEM_1RW,
          mux: 4,
          rows: 16,
          spare_rows: 2,
          spare_cols: 2,
          latency: 1,
          org: ORG_INTERLEAVED,
          weight: 2,
          pair_weight: 2,
          mask_bytes: 2,
          byte_bits: 8,
          row_twist: 1,
          col_reverse: 1,
          odd_mirror: 1,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 40,
          width: 8,
          kind: MEM_1RW,
          mux: 2,
          rows: 20,
          spare_rows: 2,
          spare_cols: 1,
          latency: 3,
          org: ORG_ADJACENT,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 1,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 32,
          width: 12,
          kind: MEM_1R1W,
          mux: 2,
          rows: 16,
          spare_rows: 1,
          spare_cols: 1,
          latency: 2,
          org: ORG_SUBARRAY,
          weight: 1,
          pair_weight: 2,
          mask_bytes: 2,
          byte_bits: 6,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 1,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 16,
          width: 4,
          kind: MEM_1RW,
          mux: 2,
          rows: 8,
          spare_rows: 0,
          spare_cols: 0,
          latency: 1,
          org: ORG_ADJACENT,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 4,
          byte_bits: 1,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 256,
          width: 32,
          kind: MEM_1RW,
          mux: 2,
          rows: 128,
          spare_rows: 4,
          spare_cols: 2,
          latency: 1,
          org: ORG_ADJACENT,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 2048,
          width: 39,
          kind: MEM_1RW,
          mux: 2,
          rows: 1024,
          spare_rows: 0,
          spare_cols: 0,
          latency: 1,
          org: ORG_ADJACENT,
          weight: 2,
          pair_weight: 2,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 32'h232323,
          transparent: 1,
          ecc_words: 1,
          ecc_n: 39,
          ecc_k: 32
      },
      '{
          depth: 256,
          width: 256,
          kind: MEM_1RW,
          mux: 1,
          rows: 256,
          spare_rows: 0,
          spare_cols: 0,
          latency: 1,
          org: ORG_ADJACENT,
          weight: 3,
          pair_weight: 3,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 128,
          width: 64,
          kind: MEM_1R1W,
          mux: 2,
          rows: 64,
          spare_rows: 0,
          spare_cols: 0,
          latency: 1,
          org: ORG_ADJACENT,
          weight: 2,
          pair_weight: 4,
          mask_bytes: 8,
          byte_bits: 8,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 8192,
          width: 32,
          kind: MEM_ROM,
          mux: 8,
          rows: 1024,
          spare_rows: 0,
          spare_cols: 0,
          latency: 2,
          org: ORG_ADJACENT,
          weight: 3,
          pair_weight: 3,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 0,
          col_reverse: 1,
          odd_mirror: 0,
          sig_taps: 32'h160201,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 1536,
          width: 80,
          kind: MEM_ROM,
          mux: 4,
          rows: 384,
          spare_rows: 0,
          spare_cols: 0,
          latency: 3,
          org: ORG_ADJACENT,
          weight: 4,
          pair_weight: 4,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 1,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 32'h4F2B2A,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 48,
          width: 24,
          kind: MEM_ROM,
          mux: 2,
          rows: 24,
          spare_rows: 0,
          spare_cols: 0,
          latency: 1,
          org: ORG_ADJACENT,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 1,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 32'h171611,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 48,
          width: 40,
          kind: MEM_ROM,
          mux: 4,
          rows: 12,
          spare_rows: 0,
          spare_cols: 0,
          latency: 3,
          org: ORG_ADJACENT,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 0,
          col_reverse: 1,
          odd_mirror: 0,
          sig_taps: 32'h261513,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 48,
          width: 10,
          kind: MEM_1R1W,
          mux: 4,
          rows: 12,
          spare_rows: 1,
          spare_cols: 1,
          latency: 2,
          org: ORG_INTERLEAVED,
          weight: 1,
          pair_weight: 2,
          mask_bytes: 2,
          byte_bits: 5,
          row_twist: 1,
          col_reverse: 1,
          odd_mirror: 0,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 32,
          width: 16,
          kind: MEM_1RW,
          mux: 2,
          rows: 16,
          spare_rows: 1,
          spare_cols: 1,
          latency: 1,
          org: ORG_INTERLEAVED,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 2,
          byte_bits: 8,
          row_twist: 0,
          col_reverse: 1,
          odd_mirror: 0,
          sig_taps: 32'h0F0D04,
          transparent: 1,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 24,
          width: 8,
          kind: MEM_1RW,
          mux: 2,
          rows: 12,
          spare_rows: 0,
          spare_cols: 0,
          latency: 2,
          org: ORG_ADJACENT,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 1,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 32'h060504,
          transparent: 1,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 16,
          width: 12,
          kind: MEM_1R1W,
          mux: 2,
          rows: 8,
          spare_rows: 0,
          spare_cols: 0,
          latency: 3,
          org: ORG_SUBARRAY,
          weight: 1,
          pair_weight: 2,
          mask_bytes: 2,
          byte_bits: 6,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 1,
          sig_taps: 32'h060401,
          transparent: 1,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      },
      '{
          depth: 32,
          width: 26,
          kind: MEM_1RW,
          mux: 2,
          rows: 16,
          spare_rows: 1,
          spare_cols: 1,
          latency: 1,
          org: ORG_INTERLEAVED,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 2,
          byte_bits: 13,
          row_twist: 0,
          col_reverse: 1,
          odd_mirror: 0,
          sig_taps: 32'h060201,
          transparent: 1,
          ecc_words: 2,
          ecc_n: 13,
          ecc_k: 8
      },
      '{
          depth: 48,
          width: 22,
          kind: MEM_1R1W,
          mux: 4,
          rows: 12,
          spare_rows: 1,
          spare_cols: 1,
          latency: 3,
          org: ORG_ADJACENT,
          weight: 1,
          pair_weight: 2,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 1,
          col_reverse: 0,
          odd_mirror: 1,
          sig_taps: 32'h151515,
          transparent: 1,
          ecc_words: 1,
          ecc_n: 22,
          ecc_k: 16
      },
      '{
          depth: 8,
          width: 4,
          kind: MEM_1RW,
          mux: 1,
          rows: 8,
          spare_rows: 1,
          spare_cols: 1,
          latency: 1,
          org: ORG_ADJACENT,
          weight: 1,
          pair_weight: 1,
          mask_bytes: 0,
          byte_bits: 0,
          row_twist: 0,
          col_reverse: 0,
          odd_mirror: 0,
          sig_taps: 0,
          transparent: 0,
          ecc_words: 0,
          ecc_n: 0,
          ecc_k: 0
      }
  };

  // Microcode element fields
  typedef enum logic [1:0] {
    KIND_MARCH = 2'd0,
    KIND_DELAY = 2'd1,
    KIND_END   = 2'd2,
    KIND_RSVD  = 2'd3
  } kind_e;

  typedef enum logic [1:0] {
    ORDER_UP     = 2'd0,
    ORDER_DOWN   = 2'd1,
    ORDER_EITHER = 2'd2,
    ORDER_RSVD   = 2'd3
  } order_e;

  typedef enum logic {
    WALK_FAST_COL = 1'b0,
    WALK_FAST_ROW = 1'b1
  } walk_e;

  typedef enum logic [1:0] {
    SRC_D  = 2'd0,
    SRC_ND = 2'd1,
    SRC_P  = 2'd2,
    SRC_NP = 2'd3
  } src_e;

  // Paired read of a two-port write, at a physical neighbour of the written cell
  typedef enum logic [2:0] {
    PAIR_OFF      = 3'd0,
    PAIR_COL_NEXT = 3'd1,
    PAIR_COL_PREV = 3'd2,
    PAIR_ROW_NEXT = 3'd3,
    PAIR_ROW_PREV = 3'd4
  } pair_e;

  typedef enum logic [3:0] {
    BG_SOLID      = 4'd0,
    BG_CHECKER    = 4'd1,
    BG_ROW_STRIPE = 4'd2,
    BG_COL_STRIPE = 4'd3,
    BG_UCFST      = 4'd4,
    BG_RCFST      = 4'd5,
    BG_CRCFST     = 4'd6,
    BG_CCFST      = 4'd7,
    BG_UCFDST     = 4'd8,
    BG_CRCFDST    = 4'd9
  } bg_set_e;

  typedef enum logic [1:0] {
    BGM_FIXED = 2'd0,
    BGM_LOOP  = 2'd1,
    BGM_LAST  = 2'd2,
    BGM_RSVD  = 2'd3
  } bg_mode_e;

  typedef enum logic [1:0] {
    INTRA_ALL          = 2'd0,
    INTRA_UNRESTRICTED = 2'd1,
    INTRA_RESTRICTED   = 2'd2,
    INTRA_RSVD         = 2'd3
  } intra_e;

  typedef enum logic [1:0] {
    LOOP_FIXED = 2'd0,
    LOOP_LOG2B = 2'd1,
    LOOP_B     = 2'd2,
    LOOP_RSVD  = 2'd3
  } loop_mode_e;

  typedef struct packed {
    logic mask;
    logic hammer;
    src_e src;
    logic write;
  } op_t;

  // One march element, 128 bits, read as four 32-bit words (word 0 in bits 31:0)
  typedef struct packed {
    logic [23:0]           delay_count;
    op_t [MAX_OPS-1:0]     ops;
    logic                  reserved;
    src_e                  pair_src;
    pair_e                 pair;
    logic                  signature;
    logic                  intra_invert;
    logic [3:0]            delay_shift;
    logic [3:0]            mask_pattern;
    logic [7:0]            hammer_count;
    logic [7:0]            loop_count;
    loop_mode_e            loop_mode;
    logic                  loop_end;
    logic                  loop_begin;
    intra_e                intra;
    logic [BG_INDEX_W-1:0] bg_index;
    bg_mode_e              bg_mode;
    bg_set_e               bg_set;
    logic [3:0]            op_count;
    logic                  complement;
    walk_e                 walk;
    order_e                order;
    kind_e                 kind;
  } elem_t;

  localparam int unsigned ELEM_W = $bits(elem_t);
  localparam int unsigned ELEM_WORDS = ELEM_W / REG_DATA_W;

  // Op word: one per cycle from a context to its collars
  typedef struct packed {
    logic       valid;
    logic       first;
    logic       lead;
    logic       last;
    logic       write;
    src_e       src;
    logic       mask;
    logic [2:0] op_index;
    // Restore read of a step that the aborted pass has written
    logic       written;
  } op_word_t;

  // Element descriptor: sent ahead of every element pass
  typedef struct packed {
    logic [ELEM_IDX_W-1:0] elem_index;
    logic [ITER_W-1:0]     iteration;
    logic                  in_loop;
    order_e                order;
    walk_e                 walk;
    logic                  complement;
    bg_set_e               bg_set;
    bg_mode_e              bg_mode;
    logic [BG_INDEX_W-1:0] bg_index;
    intra_e                intra;
    logic                  intra_invert;
    loop_mode_e            loop_mode;
    logic [7:0]            loop_count;
    logic                  has_mask;
    logic [3:0]            mask_pattern;
    logic                  signature;
    pair_e                 pair;
    src_e                  pair_src;
    logic                  restore;
  } desc_t;

  // Compressed syndrome of one failing read
  typedef struct packed {
    logic [IO_W-1:0]         low_bit;
    logic [IO_W-1:0]         high_bit;
    logic [SYND_COUNT_W-1:0] count;
  } syndrome_t;

  // One entry of a collar's fail queue; the session is the one current when the
  // fail was captured
  typedef struct packed {
    logic [SESSION_W-1:0]  session;
    logic [ADDR_W-1:0]     addr;
    logic [ELEM_IDX_W-1:0] elem;
    logic [ITER_W-1:0]     iteration;
    logic [2:0]            op_index;
    logic                  paired;
    syndrome_t             syndrome;
  } fail_entry_t;

  // Diagnosis record: a fail entry with the memory number added by the group
  localparam int unsigned MEM_NUM_W = 8;

  typedef struct packed {
    logic [MEM_NUM_W-1:0] mem;
    fail_entry_t          entry;
  } log_record_t;

  // Repair register, one field set per spare
  localparam int unsigned PASS_W = 4;

  typedef struct packed {
    logic             retired;
    logic             enable;
    logic [ROW_W-1:0] row;
  } spare_row_t;

  typedef struct packed {
    logic            retired;
    logic            enable;
    logic [IO_W-1:0] io;
  } spare_col_t;

  typedef struct packed {
    spare_row_t [MAX_SPARE_ROWS-1:0] rows;
    spare_col_t [MAX_SPARE_COLS-1:0] cols;
  } repair_t;

  // ECC class of one codeword of a failing read; ECC_SILENT is miscorrected with a nonzero
  // syndrome and undetected with a zero syndrome
  typedef enum logic [1:0] {
    ECC_CLEAN  = 2'd0,
    ECC_CE     = 2'd1,
    ECC_DUE    = 2'd2,
    ECC_SILENT = 2'd3
  } ecc_class_e;

  localparam int unsigned ECC_MAX_WORDS = 2;
  localparam int unsigned ECC_MAX_R = 8;
  localparam int unsigned ECC_COUNT_W = 16;

  // Failing codeword reads of one memory by class, each saturating
  typedef struct packed {
    logic [ECC_COUNT_W-1:0] ce;
    logic [ECC_COUNT_W-1:0] due;
    logic [ECC_COUNT_W-1:0] mis;
    logic [ECC_COUNT_W-1:0] und;
  } ecc_count_t;

  // Per-memory results, brought to the register block by the readback bus
  typedef struct packed {
    logic                 tested;
    logic                 fail;
    logic [SESSION_W-1:0] session;
    logic [DATA_W-1:0]    col_fail;
    logic                 repaired;
    logic                 unrepairable;
    logic [PASS_W-1:0]    passes;
    repair_t              repair;
    logic                 grant_timeout;
    logic                 grant_lost;
    ecc_count_t           ecc;
  } result_t;

  // Program select values
  localparam logic [PROG_SEL_W-1:0] PROG_RAM = 4'd0;
  localparam logic [PROG_SEL_W-1:0] PROG_MATS_PLUS = 4'd1;
  localparam logic [PROG_SEL_W-1:0] PROG_MARCH_CM = 4'd2;
  localparam logic [PROG_SEL_W-1:0] PROG_MARCH_LR = 4'd3;
  localparam logic [PROG_SEL_W-1:0] PROG_LR_UCFDST = 4'd4;
  localparam logic [PROG_SEL_W-1:0] PROG_CM_UCFST = 4'd5;
  localparam logic [PROG_SEL_W-1:0] PROG_CM_RCFST = 4'd6;
  localparam logic [PROG_SEL_W-1:0] PROG_CM_CRCFST = 4'd7;
  localparam logic [PROG_SEL_W-1:0] PROG_CM_CCFST = 4'd8;
  localparam logic [PROG_SEL_W-1:0] PROG_LR_CRCFDST = 4'd9;
  localparam logic [PROG_SEL_W-1:0] PROG_ROM_SIG = 4'd10;
  localparam logic [PROG_SEL_W-1:0] PROG_TWO_PORT = 4'd11;
  localparam logic [PROG_SEL_W-1:0] PROG_TRANS_CM = 4'd12;
  localparam logic [PROG_SEL_W-1:0] PROG_TRANS_LR = 4'd13;
  localparam logic [PROG_SEL_W-1:0] PROG_TRANS_UCF = 4'd14;
  localparam logic [PROG_SEL_W-1:0] PROG_SEL_MAX = PROG_TRANS_UCF;

  // Pattern that the transparent program check keeps for one organization. Set 8 is stored as
  // set 4, sets 1 to 3 carry no level, and every all-zero pattern is set 0. A relative level
  // stands for level + i in iteration i and may be -1 (P at loop index 0).
  typedef struct packed {
    bg_set_e                    set;
    logic                       relative;
    logic signed [BG_INDEX_W:0] level;
    logic                       inverse;
  } pattern_t;

  // A ROM's signature record carries an element index that no program reaches
  localparam logic [ELEM_IDX_W-1:0] SIG_RECORD_ELEM = '1;

  // Diagnosis modes
  typedef enum logic [1:0] {
    DIAG_GONOGO     = 2'd0,
    DIAG_FIRST_FAIL = 2'd1,
    DIAG_FULL_LOG   = 2'd2,
    DIAG_RSVD       = 2'd3
  } diag_mode_e;

  // JTAG register-access scan status and command
  typedef enum logic [1:0] {
    JST_OK      = 2'd0,
    JST_ERR     = 2'd1,
    JST_PENDING = 2'd2,
    JST_NONE    = 2'd3
  } jtag_status_e;

  typedef enum logic [1:0] {
    JCMD_NOP   = 2'd0,
    JCMD_READ  = 2'd1,
    JCMD_WRITE = 2'd2,
    JCMD_NOP3  = 2'd3
  } jtag_cmd_e;

  // Derived constants per type
  function automatic int unsigned clog2_of(input int unsigned value);
    int unsigned result;
    result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int unsigned type_levels(input int unsigned type_id);
    return clog2_of(MEM_TYPES[type_id].width);
  endfunction

  // Number of iterations a collar of this type runs for a loop
  function automatic logic [ITER_W-1:0] loop_iterations(
      input int unsigned type_id, input loop_mode_e mode, input logic [7:0] count);
    logic [ITER_W-1:0] base;
    case (mode)
      LOOP_LOG2B: base = ITER_W'(type_levels(type_id));
      LOOP_B:     base = ITER_W'(MEM_TYPES[type_id].width);
      default:    base = '0;
    endcase
    return base + ITER_W'(count);
  endfunction

  // Whether the type's organization runs an element of this intra-word class. With invert set
  // the element runs on exactly the types that the class skips.
  function automatic logic intra_runs(input int unsigned type_id, input intra_e intra,
                                      input logic invert);
    logic runs;
    case (intra)
      INTRA_UNRESTRICTED: runs = MEM_TYPES[type_id].org != ORG_SUBARRAY;
      INTRA_RESTRICTED:   runs = MEM_TYPES[type_id].org == ORG_ADJACENT;
      default:            runs = 1'b1;
    endcase
    return runs ^ invert;
  endfunction

  function automatic logic is_rom(input int unsigned type_id);
    return MEM_TYPES[type_id].kind == MEM_ROM;
  endfunction

  // Whether a memory of the type takes part in a march element. ROM types take part in
  // signature elements only, and SRAM types never do. The collar, the context and the
  // scheduler's pass all decide through this function; the loop iteration limit per width
  // comes on top of it.
  function automatic logic is_transparent(input int unsigned type_id);
    return MEM_TYPES[type_id].transparent != 0;
  endfunction

  // In transparent mode a signature element also runs on the transparent-capable SRAM types,
  // which read their content into a prediction register there
  function automatic logic elem_takes_part(input int unsigned type_id, input intra_e intra,
                                           input logic invert, input logic has_mask,
                                           input logic signature, input logic transparent = 1'b0);
    if (is_rom(type_id)) begin
      return signature;
    end
    if (signature) begin
      return transparent && is_transparent(type_id);
    end
    return intra_runs(
        type_id, intra, invert
    ) && ((MEM_TYPES[type_id].mask_bytes != 0) || !has_mask);
  endfunction

  function automatic logic is_two_port(input int unsigned type_id);
    return MEM_TYPES[type_id].kind == MEM_1R1W;
  endfunction

  // Whether a collar of the type issues a paired read beside each write of an element
  function automatic logic pairs_reads(input int unsigned type_id, input pair_e pair);
    return is_two_port(type_id) && (pair != PAIR_OFF);
  endfunction

  // Budget weight of a memory of the type, with or without paired writes in the program
  function automatic int unsigned type_weight(input int unsigned type_id, input logic paired);
    return paired ? MEM_TYPES[type_id].pair_weight : MEM_TYPES[type_id].weight;
  endfunction

  // Idle cycles that a transparent-mode context leaves before the first write of an element at
  // each word, so that the word's first read has been captured when the write needs it
  function automatic int unsigned write_gap(input int unsigned type_id);
    return MEM_TYPES[type_id].latency + 1;
  endfunction

  // Signature register polynomial without its x^width term, and its seed at launch
  function automatic logic [DATA_W-1:0] sig_poly(input int unsigned type_id);
    logic [DATA_W-1:0] poly;
    poly = DATA_W'(1);
    poly[MEM_TYPES[type_id].sig_taps[23:16]] = 1'b1;
    poly[MEM_TYPES[type_id].sig_taps[15:8]] = 1'b1;
    poly[MEM_TYPES[type_id].sig_taps[7:0]] = 1'b1;
    return poly;
  endfunction

  function automatic logic [DATA_W-1:0] sig_seed(input int unsigned type_id);
    return DATA_W'((257'd1 << MEM_TYPES[type_id].width) - 257'd1);
  endfunction

  // ECC organization. Codeword w of a type with ECC is logical bits w*n to w*n+n-1; its
  // bits 0 to k-1 are data and k to n-1 check bits. H has r = n-k rows; the column of
  // check bit j is the unit column with row j set. The column of data bit i is the i-th
  // of the r-bit values of weight 3 in increasing order, followed by those of weight 5
  // in increasing order (Hsiao's odd-weight-column code; doc/interface.rst, "ECC-aware
  // testing").
  function automatic logic has_ecc(input int unsigned type_id);
    return MEM_TYPES[type_id].ecc_words != 0;
  endfunction

  function automatic int unsigned ecc_r(input int unsigned type_id);
    return MEM_TYPES[type_id].ecc_n - MEM_TYPES[type_id].ecc_k;
  endfunction

  function automatic int unsigned ones_of(input int unsigned value);
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < 32; b++) begin
      count += (value >> b) & 1;
    end
    return count;
  endfunction

  // Column j (0 to n-1) of the H of a code with r check bits and k data bits
  function automatic logic [ECC_MAX_R-1:0] ecc_column(input int unsigned r, input int unsigned k,
                                                      input int unsigned j);
    int unsigned seen;
    logic [ECC_MAX_R-1:0] column;
    column = '0;
    if (j >= k) begin
      column[j-k] = 1'b1;
    end else begin
      seen = 0;
      for (int unsigned weight = 3; weight <= 5; weight += 2) begin
        for (int unsigned value = 1; value < (1 << r); value++) begin
          if (ones_of(value) == weight) begin
            if (seen == j) begin
              column = ECC_MAX_R'(value);
            end
            seen++;
          end
        end
      end
    end
    return column;
  endfunction

  // Record syndrome field of an ECC record: codeword w's syndrome in field bits 10w+7 to 10w
  // and its class in bits 10w+9 to 10w+8, where field bit b is record word 2 bit b
  function automatic syndrome_t ecc_record_field(input logic [19:0] field);
    syndrome_t syndrome;
    syndrome.low_bit  = field[7:0];
    syndrome.high_bit = field[15:8];
    syndrome.count    = field[19:16];
    return syndrome;
  endfunction

endpackage
