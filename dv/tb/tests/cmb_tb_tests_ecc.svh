// ECC classes, records and counters on the small ECC types of tb_ecc, and MODE.ECC_LOG

localparam int MODE_ECC_LOG = 7;
localparam logic [REG_ADDR_W-1:0] REG_RESULT_ECC0 = 12'h094;
localparam logic [REG_ADDR_W-1:0] REG_RESULT_ECC1 = 12'h098;

// Memories of these tests: both ea, both eb, and tf and rf without a code. The full-size
// spad and fifo stay off to keep the runs short.
localparam logic [NUM_MEMS-1:0] ECC_SMALL_MEMS = NUM_MEMS'(8'b1011_1011);
localparam logic [NUM_MEMS-1:0] ECC_EA_MEMS = NUM_MEMS'(8'b0010_0001);

// Codeword outcomes as a plan names them. Miscorrected and undetected share class code 3
// and differ in the syndrome.
typedef enum int {
  ECC_WANT_CLEAN = 0,
  ECC_WANT_CE    = 1,
  ECC_WANT_DUE   = 2,
  ECC_WANT_MIS   = 3,
  ECC_WANT_UND   = 4
} ecc_want_e;

// One planned word: bits stuck at 1 fail the reads that expect 0 there, bits stuck at 0
// the reads that expect 1, so each set is the whole error of the reads it fails
typedef struct {
  int          mem;
  int          addr;
  bit [255:0]  ones;
  ecc_want_e   ones_want [2];
  bit [255:0]  zeros;
  ecc_want_e   zeros_want [2];
} ecc_plan_t;

ecc_plan_t ecc_plan [$];

// Records of the ECC_LOG-clear run of a pair, kept for the ECC_LOG-set run
bit [95:0] ecc_plain_records [NUM_MEMS][$];

function automatic bit [255:0] ecc_bits(input int b0, input int b1 = -1, input int b2 = -1,
                                        input int b3 = -1, input int b4 = -1, input int b5 = -1,
                                        input int b6 = -1, input int b7 = -1);
  bit [255:0] value;
  int         list [8];
  value = '0;
  list  = '{b0, b1, b2, b3, b4, b5, b6, b7};
  foreach (list[i]) if (list[i] >= 0) value[list[i]] = 1'b1;
  return value;
endfunction

function automatic void ecc_plan_add(input int mem, input int addr, input bit [255:0] ones,
                                     input ecc_want_e ones0, input ecc_want_e ones1,
                                     input bit [255:0] zeros, input ecc_want_e zeros0,
                                     input ecc_want_e zeros1);
  ecc_plan_t entry;
  entry.mem           = mem;
  entry.addr          = addr;
  entry.ones          = ones;
  entry.ones_want[0]  = ones0;
  entry.ones_want[1]  = ones1;
  entry.zeros         = zeros;
  entry.zeros_want[0] = zeros0;
  entry.zeros_want[1] = zeros1;
  ecc_plan.push_back(entry);
endfunction

// The code's view of an error vector, worked out here from H as the specification builds
// it, apart from the model
class ecc_checks;

  static logic [ECC_MAX_R-1:0] columns[NUM_TYPES][72];
  static bit                   columns_ready = 1'b0;

  static function void columns_fill();
    if (columns_ready) return;
    for (int t = 0; t < NUM_TYPES; t++) begin
      if (!has_ecc(t)) continue;
      for (int j = 0; j < int'(MEM_TYPES[t].ecc_n); j++) begin
        columns[t][j] = ecc_column(ecc_r(t), MEM_TYPES[t].ecc_k, j);
      end
    end
    columns_ready = 1'b1;
  endfunction

  static function int weight_of(input int unsigned type_id, input int word, input bit [255:0] error);
    int n;
    int weight;
    n      = int'(MEM_TYPES[type_id].ecc_n);
    weight = 0;
    for (int j = 0; j < n; j++) weight += int'(error[word*n+j]);
    return weight;
  endfunction

  static function int syndrome_of(input int unsigned type_id, input int word,
                                  input bit [255:0] error);
    int                   n;
    logic [ECC_MAX_R-1:0] syndrome;
    columns_fill();
    n        = int'(MEM_TYPES[type_id].ecc_n);
    syndrome = '0;
    for (int j = 0; j < n; j++) if (error[word*n+j]) syndrome ^= columns[type_id][j];
    return int'(syndrome);
  endfunction

  static function bit is_column(input int unsigned type_id, input int syndrome);
    columns_fill();
    for (int j = 0; j < int'(MEM_TYPES[type_id].ecc_n); j++) begin
      if (int'(columns[type_id][j]) == syndrome) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Class code 0 to 3 of one codeword
  static function int class_of(input int unsigned type_id, input int word, input bit [255:0] error);
    int weight;
    int syndrome;
    weight   = weight_of(type_id, word, error);
    syndrome = syndrome_of(type_id, word, error);
    if (weight == 0) return 0;
    if (weight == 1) return 1;
    if (weight == 2) return 2;
    if (syndrome == 0 || is_column(type_id, syndrome)) return 3;
    return 2;
  endfunction

  static function ecc_want_e want_of(input int unsigned type_id, input int word,
                                     input bit [255:0] error);
    int code;
    code = class_of(type_id, word, error);
    if (code == 3 && syndrome_of(type_id, word, error) == 0) return ECC_WANT_UND;
    return ecc_want_e'(code);
  endfunction

  // Syndrome field of a read record with ECC_LOG set
  static function logic [19:0] field_of(input int unsigned type_id, input bit [255:0] error);
    logic [19:0] field;
    field = '0;
    for (int w = 0; w < int'(MEM_TYPES[type_id].ecc_words); w++) begin
      field[10*w+:8]   = 8'(syndrome_of(type_id, w, error));
      field[10*w+8+:2] = 2'(class_of(type_id, w, error));
    end
    return field;
  endfunction

  // Compressed syndrome: lowest and highest failing bit, failing-bit count saturating at 15
  static function logic [19:0] compressed_of(input bit [255:0] error);
    int low;
    int high;
    int count;
    low   = -1;
    high  = 0;
    count = 0;
    for (int b = 0; b < DATA_W; b++) begin
      if (!error[b]) continue;
      if (low < 0) low = b;
      high = b;
      count++;
    end
    return {4'(count > 15 ? 15 : count), 8'(high), 8'(low < 0 ? 0 : low)};
  endfunction

  // Adds one failing read to CE, DUE, MISCORRECTED and UNDETECTED, each saturating
  static function void count_read(input int unsigned type_id, input bit [255:0] error,
                                  inout int counts[4]);
    int counter;
    for (int w = 0; w < int'(MEM_TYPES[type_id].ecc_words); w++) begin
      case (want_of(type_id, w, error))
        ECC_WANT_CE:  counter = 0;
        ECC_WANT_DUE: counter = 1;
        ECC_WANT_MIS: counter = 2;
        ECC_WANT_UND: counter = 3;
        default:      counter = -1;
      endcase
      if (counter >= 0 && counts[counter] < 65535) counts[counter]++;
    end
  endfunction

  static function string want_text(input ecc_want_e want);
    case (want)
      ECC_WANT_CLEAN: return "clean";
      ECC_WANT_CE:    return "CE";
      ECC_WANT_DUE:   return "DUE";
      ECC_WANT_MIS:   return "miscorrected";
      default:        return "undetected";
    endcase
  endfunction

  // A planned error against the specification's rule and the model's DPI answers
  static function void plan_check(input int mem, input bit [255:0] error,
                                  input ecc_want_e want[2], input string what);
    int unsigned type_id;
    int          words;
    int          n;
    int          k;
    type_id = type_of(mem);
    words   = int'(MEM_TYPES[type_id].ecc_words);
    if (cmb_model_ecc_words(int'(type_id)) != words) begin
      fail($sformatf("%s: model gives type %0d %0d codewords, the type table %0d", what, type_id,
                     cmb_model_ecc_words(int'(type_id)), words));
    end
    void'(cmb_model_ecc_code(int'(type_id), n, k));
    if (n != int'(MEM_TYPES[type_id].ecc_n) || k != int'(MEM_TYPES[type_id].ecc_k)) begin
      fail($sformatf("%s: model gives type %0d a (%0d, %0d) code", what, type_id, n, k));
    end
    for (int w = 0; w < 2; w++) begin
      ecc_want_e seen;
      seen = w < words ? want_of(type_id, w, error) : ECC_WANT_CLEAN;
      if (seen != want[w]) begin
        fail($sformatf("%s: codeword %0d of %h is %s by H, the plan says %s", what, w, 72'(error),
                       want_text(seen), want_text(want[w])));
      end
      if (w >= words) continue;
      if (cmb_model_ecc_class(int'(type_id), w, error) != class_of(type_id, w, error) ||
          cmb_model_ecc_syndrome(int'(type_id), w, error) != syndrome_of(type_id, w, error)) begin
        fail($sformatf("%s: model class %0d syndrome %h for codeword %0d of %h, by H %0d %h", what,
                       cmb_model_ecc_class(int'(type_id), w, error),
                       cmb_model_ecc_syndrome(int'(type_id), w, error), w, 72'(error),
                       class_of(type_id, w, error), syndrome_of(type_id, w, error)));
      end
    end
    if (cmb_model_ecc_field(int'(type_id), error) != int'(field_of(type_id, error))) begin
      fail($sformatf("%s: model field %h for %h, by H %h", what,
                     cmb_model_ecc_field(int'(type_id), error), 72'(error), field_of(type_id, error)));
    end
  endfunction

endclass

// The fault plan of the class tests. Word addresses move with the seed; the bit sets are
// chosen from the data columns of H.
function automatic void ecc_plan_build(input int seed);
  ecc_plan.delete();

  // ea, (13, 8): codeword 1 starts at bit 13, check bits at 8 to 12 of each codeword
  ecc_plan_add(0, 3, ecc_bits(3), ECC_WANT_CE, ECC_WANT_CLEAN,
               ecc_bits(10), ECC_WANT_CE, ECC_WANT_CLEAN);
  ecc_plan_add(0, 7, ecc_bits(0, 1), ECC_WANT_DUE, ECC_WANT_CLEAN,
               ecc_bits(8, 9), ECC_WANT_DUE, ECC_WANT_CLEAN);
  ecc_plan_add(0, 12, ecc_bits(0, 1, 2), ECC_WANT_MIS, ECC_WANT_CLEAN,
               ecc_bits(5, 6, 7), ECC_WANT_DUE, ECC_WANT_CLEAN);
  ecc_plan_add(0, 18, ecc_bits(0, 1, 2, 8), ECC_WANT_UND, ECC_WANT_CLEAN,
               ecc_bits(3, 4, 5, 6), ECC_WANT_DUE, ECC_WANT_CLEAN);
  ecc_plan_add(0, 25, ecc_bits(5, 13, 14), ECC_WANT_CE, ECC_WANT_DUE,
               ecc_bits(0, 1, 2, 8, 16, 17, 18), ECC_WANT_UND, ECC_WANT_MIS);
  ecc_plan_add(0, 31, ecc_bits(12, 25), ECC_WANT_CE, ECC_WANT_CE,
               '0, ECC_WANT_CLEAN, ECC_WANT_CLEAN);
  ecc_plan_add(5, 0, ecc_bits(16), ECC_WANT_CLEAN, ECC_WANT_CE,
               ecc_bits(13, 14, 16, 22), ECC_WANT_CLEAN, ECC_WANT_UND);
  ecc_plan_add(5, 9, ecc_bits(0, 1, 3, 13, 14, 16), ECC_WANT_MIS, ECC_WANT_MIS,
               ecc_bits(2, 4, 5, 6, 17), ECC_WANT_DUE, ECC_WANT_CE);
  ecc_plan_add(5, 20, ecc_bits(0, 1, 3, 9, 13, 14, 15, 21), ECC_WANT_UND, ECC_WANT_UND,
               '0, ECC_WANT_CLEAN, ECC_WANT_CLEAN);

  // eb, (22, 16): check bits at 16 to 21
  ecc_plan_add(1, 2, ecc_bits(5), ECC_WANT_CE, ECC_WANT_CLEAN,
               ecc_bits(21), ECC_WANT_CE, ECC_WANT_CLEAN);
  ecc_plan_add(1, 11, ecc_bits(0, 15), ECC_WANT_DUE, ECC_WANT_CLEAN,
               ecc_bits(16, 17), ECC_WANT_DUE, ECC_WANT_CLEAN);
  ecc_plan_add(1, 23, ecc_bits(0, 1, 2), ECC_WANT_MIS, ECC_WANT_CLEAN,
               ecc_bits(3, 4, 10), ECC_WANT_DUE, ECC_WANT_CLEAN);
  ecc_plan_add(1, 40, ecc_bits(0, 1, 2, 16), ECC_WANT_UND, ECC_WANT_CLEAN,
               ecc_bits(3, 4, 5, 6), ECC_WANT_DUE, ECC_WANT_CLEAN);
  ecc_plan_add(1, 47, ecc_bits(0, 1, 2, 3, 4), ECC_WANT_MIS, ECC_WANT_CLEAN,
               '0, ECC_WANT_CLEAN, ECC_WANT_CLEAN);
  ecc_plan_add(4, 5, ecc_bits(8), ECC_WANT_CE, ECC_WANT_CLEAN,
               ecc_bits(0, 1, 2, 3, 4, 5), ECC_WANT_DUE, ECC_WANT_CLEAN);
  ecc_plan_add(4, 30, ecc_bits(11, 12, 13), ECC_WANT_MIS, ECC_WANT_CLEAN,
               ecc_bits(16, 17, 18, 19), ECC_WANT_DUE, ECC_WANT_CLEAN);
  ecc_plan_add(4, 44, ecc_bits(0, 6, 7, 19), ECC_WANT_UND, ECC_WANT_CLEAN,
               '0, ECC_WANT_CLEAN, ECC_WANT_CLEAN);

  // tf and rf have no code
  ecc_plan_add(3, 5, ecc_bits(1, 4), ECC_WANT_CLEAN, ECC_WANT_CLEAN,
               ecc_bits(0), ECC_WANT_CLEAN, ECC_WANT_CLEAN);
  ecc_plan_add(7, 100, ecc_bits(7, 200), ECC_WANT_CLEAN, ECC_WANT_CLEAN,
               ecc_bits(255, 31, 32), ECC_WANT_CLEAN, ECC_WANT_CLEAN);

  foreach (ecc_plan[i]) begin
    int depth;
    depth = int'(MEM_TYPES[type_of(ecc_plan[i].mem)].depth);
    ecc_plan[i].addr = (ecc_plan[i].addr + 5 * seed) % depth;
  end
endfunction

// Places the plan's stuck bits in the model, which drives the macro models too
function automatic void ecc_plan_inject(input string what);
  foreach (ecc_plan[i]) begin
    ecc_plan_t entry;
    entry = ecc_plan[i];
    if (has_ecc(type_of(entry.mem))) begin
      if (entry.ones != '0) begin
        ecc_checks::plan_check(entry.mem, entry.ones, entry.ones_want,
                               $sformatf("%s: plan row %0d, ones", what, i));
      end
      if (entry.zeros != '0) begin
        ecc_checks::plan_check(entry.mem, entry.zeros, entry.zeros_want,
                               $sformatf("%s: plan row %0d, zeros", what, i));
      end
    end
    for (int b = 0; b < DATA_W; b++) begin
      if (entry.ones[b]) void'(cmb_model_add_fault(entry.mem, FAULT_STUCK_AT, entry.addr, b, 0, 0, 1, 0));
      if (entry.zeros[b]) void'(cmb_model_add_fault(entry.mem, FAULT_STUCK_AT, entry.addr, b, 0, 0, 0, 0));
    end
    session_fault_kinds[entry.mem][FAULT_STUCK_AT] = 1'b1;
  end
endfunction

// Solid D written, read as D and inverted, read as not D going down. Each planned set fails
// one read, which keeps every memory within the 16 failing reads that the model lists.
localparam int ECC_MODEL_READS = 16;

function automatic void ecc_program_build();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b0, BG_SOLID, 0, 2, op_r(SRC_ND), op_w(SRC_D)));
  program_add(end_elem());
endfunction

function automatic logic [31:0] ecc_mode(input diag_mode_e mode, input bit ecc_log);
  return 32'h0000_0300 | (32'(ecc_log) << MODE_ECC_LOG) | 32'(mode);
endfunction

task automatic ecc_model_setup(input int prog_sel, input bit ecc_log);
  model_setup(prog_sel);
  cmb_model_set_ecc_log(int'(ecc_log));
endtask

// RESULT_ECC[0] and [1] of one memory, fetched with its other results
task automatic ecc_read_counts(input int mem, output logic [31:0] status,
                               output logic [DATA_W-1:0] col_fail, output logic [31:0] counts[2]);
  read_result(mem, status, col_fail);
  reg_read(REG_RESULT_ECC0, counts[0]);
  reg_read(REG_RESULT_ECC1, counts[1]);
endtask

// Counters of every memory against the model, and the model's against H when asked
task automatic ecc_check_counts(input logic [NUM_MEMS-1:0] enables, input bit by_hand,
                                input string what);
  logic [31:0]       status;
  logic [DATA_W-1:0] col_fail;
  logic [31:0]       counts[2];
  logic [31:0]       expected[2];
  int                model[4];
  int                hand[4];
  int                unsigned type_id;
  bit                launched;

  for (int m = 0; m < NUM_MEMS; m++) begin
    type_id  = type_of(m);
    launched = enables[m] && mem_takes_part(m);
    for (int c = 0; c < 4; c++) begin
      model[c] = launched ? cmb_model_ecc_count(m, c) : 0;
      hand[c]  = 0;
      if (model[c] < 0 || model[c] > 65535) begin
        fail($sformatf("%s: mem %0d model counter %0d is %0d", what, m, c, model[c]));
      end
    end
    for (int c = 0; c < 4; c++) begin
      if (!has_ecc(type_id) && model[c] != 0) begin
        fail($sformatf("%s: mem %0d has no code, model counter %0d is %0d", what, m, c, model[c]));
      end
    end

    if (by_hand && launched && cmb_model_fail_read_count(m) > ECC_MODEL_READS) begin
      fail($sformatf("%s: mem %0d fails %0d reads, the model lists %0d", what, m,
                     cmb_model_fail_read_count(m), ECC_MODEL_READS));
    end else if (by_hand && launched && has_ecc(type_id)) begin
      for (int r = 0; r < cmb_model_fail_read_count(m); r++) begin
        int         op_index;
        int         addr;
        bit [255:0] want;
        bit [255:0] got;
        cmb_model_get_fail_read(m, r, op_index, addr, want, got);
        ecc_checks::count_read(type_id, want ^ got, hand);
      end
      for (int c = 0; c < 4; c++) begin
        if (hand[c] != model[c]) begin
          fail($sformatf("%s: mem %0d model counter %0d is %0d, by H from its failing reads %0d",
                         what, m, c, model[c], hand[c]));
        end
      end
    end

    ecc_read_counts(m, status, col_fail, counts);
    expected[0] = {16'(model[1]), 16'(model[0])};
    expected[1] = {16'(model[3]), 16'(model[2])};
    if (counts[0] !== expected[0] || counts[1] !== expected[1]) begin
      fail($sformatf("%s: mem %0d RESULT_ECC %h %h, expected %h %h", what, m, counts[0], counts[1],
                     expected[0], expected[1]));
    end
  end
endtask

// Read records against the failing reads they stand for: the syndrome field by H with
// ECC_LOG set on a type with a code, the compressed syndrome otherwise. Full-log mode has
// a record per failing read, first-fail mode only the first.
task automatic ecc_check_fields(input logic [NUM_MEMS-1:0] enables, input diag_mode_e mode,
                                input bit ecc_log, input string what);
  int          records;
  int          prints;
  int unsigned type_id;
  logic [19:0] field;
  bit          coded;

  if (mode == DIAG_GONOGO) return;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!enables[m]) continue;
    type_id = type_of(m);
    coded   = has_ecc(type_id) && ecc_log;
    records = mode == DIAG_FULL_LOG ? cmb_model_fail_read_count(m)
                                    : (cmb_model_fail_read_count(m) > 0 ? 1 : 0);
    prints  = 0;
    if (diag_seen[m].size() != records || records > ECC_MODEL_READS) continue;
    for (int r = 0; r < records; r++) begin
      int         op_index;
      int         addr;
      bit [255:0] want;
      bit [255:0] got;
      cmb_model_get_fail_read(m, r, op_index, addr, want, got);
      field = coded ? ecc_checks::field_of(type_id, want ^ got) : ecc_checks::compressed_of(want ^ got);
      if ((diag_seen[m][r][83:64] !== field || int'(diag_seen[m][r][30:18]) != addr) && prints < 5) begin
        fail($sformatf("%s: mem %0d record %0d word %0d field %h, the failing read of word %0d gives %h",
                       what, m, r, diag_seen[m][r][30:18], diag_seen[m][r][83:64], addr, field));
        prints++;
      end
    end
  end
endtask

// Records of the ECC_LOG-set run against those of the clear run: the same records, apart
// from the syndrome field of a type with a code
task automatic ecc_check_pair(input logic [NUM_MEMS-1:0] enables, input string what);
  bit [95:0] keep;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!enables[m]) continue;
    keep = has_ecc(type_of(m)) ? ~(96'hF_FFFF << 64) : '1;
    if (diag_seen[m].size() != ecc_plain_records[m].size()) begin
      fail($sformatf("%s: mem %0d gave %0d records with ECC_LOG set, %0d with it clear", what, m,
                     diag_seen[m].size(), ecc_plain_records[m].size()));
      continue;
    end
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      if ((diag_seen[m][r] & keep) !== (ecc_plain_records[m][r] & keep)) begin
        fail($sformatf("%s: mem %0d record %0d is %s with ECC_LOG set, %s with it clear", what, m,
                       r, record_text(diag_seen[m][r]), record_text(ecc_plain_records[m][r])));
        break;
      end
    end
  end
endtask

// One run on the model's prediction: START, drain, results, records and counters
task automatic ecc_test_run(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                       input diag_mode_e mode, input bit ecc_log, input bit faulty,
                       input bit by_hand, input string what);
  longint limit;
  predict_and_arm(enables, faulty);
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, ecc_mode(mode, ecc_log));
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  reg_write(REG_CTRL, CMD_START);

  // The window reads 0 from START until the next fetch
  reg_expect(REG_RESULT_ECC0, 32'h0, '1, {what, ": RESULT_ECC[0] after START"});
  reg_expect(REG_RESULT_ECC1, 32'h0, '1, {what, ": RESULT_ECC[1] after START"});

  limit = 4 * model_total_ops(enables) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m] && mode != DIAG_GONOGO) limit += 2500 * cmb_model_fail_read_count(m);
  end
  diag_drain(limit, 1'b0, what);
  check_results(enables, 1'b0, what);
  cmb_model_set_ecc_log(int'(ecc_log));
  diag_compare(enables, mode, what);
  ecc_check_fields(enables, mode, ecc_log, what);
  ecc_check_counts(enables, by_hand, what);
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  clear_irq();
endtask

// Every class on ea and eb beside tf and rf, in one diagnosis mode, once with ECC_LOG clear
// and once set on the same faults
task automatic test_ecc_classes(input diag_mode_e mode, input int seed);
  string what;
  power_up();
  ecc_program_build();
  for (int pass = 0; pass < 2; pass++) begin
    what = $sformatf("mode %0d, ECC_LOG %0d", mode, pass);
    ecc_model_setup(0, pass == 1);
    ecc_plan_build(seed);
    ecc_plan_inject(what);
    ecc_test_run(0, ECC_SMALL_MEMS, mode, pass == 1, 1'b1, 1'b1, what);
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (ECC_SMALL_MEMS[m] && cmb_model_fail(m) == 0) fail($sformatf("%s: model passes mem %0d", what, m));
    end
    if (pass == 0) begin
      for (int m = 0; m < NUM_MEMS; m++) ecc_plain_records[m] = diag_seen[m];
    end else begin
      ecc_check_pair(ECC_SMALL_MEMS, what);
    end
  end
endtask

// Paired reads on eb: a write of not D going up reads its neighbour at column + 1, which
// still holds D, so bits stuck at 1 there fail the paired read alone. The planned words sit
// at column 1 or above, where every word is some write's neighbour.
function automatic void ecc_paired_plan(input int seed);
  bit [255:0]  sets [4];
  ecc_want_e   wants [4];
  int          row;
  int          column;
  int          addr;

  sets  = '{ecc_bits(5), ecc_bits(0, 15), ecc_bits(0, 1, 2), ecc_bits(0, 1, 2, 16)};
  wants = '{ECC_WANT_CE, ECC_WANT_DUE, ECC_WANT_MIS, ECC_WANT_UND};
  ecc_plan.delete();
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!ECC_SMALL_MEMS[m] || type_of(m) != TYPE_EB) continue;
    addr = (7 * seed + 3 * m) % int'(MEM_TYPES[TYPE_EB].depth);
    for (int i = 0; i < 4; i++) begin
      do begin
        addr = (addr + 5) % int'(MEM_TYPES[TYPE_EB].depth);
        cmb_model_coord(int'(TYPE_EB), addr, row, column);
      end while (column == 0);
      ecc_plan_add(m, addr, sets[i], wants[i], ECC_WANT_CLEAN, '0, ECC_WANT_CLEAN, ECC_WANT_CLEAN);
    end
  end
endfunction

task automatic test_ecc_paired(input int seed);
  elem_t elem;
  string what;

  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem          = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_ND));
  elem.pair     = PAIR_COL_NEXT;
  elem.pair_src = SRC_D;
  program_add(elem);
  program_add(end_elem());

  for (int pass = 0; pass < 2; pass++) begin
    what = $sformatf("paired reads, ECC_LOG %0d", pass);
    ecc_model_setup(0, pass == 1);
    ecc_paired_plan(seed);
    ecc_plan_inject(what);
    ecc_test_run(0, ECC_SMALL_MEMS, DIAG_FULL_LOG, pass == 1, 1'b1, 1'b1, what);
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!ECC_SMALL_MEMS[m] || type_of(m) != TYPE_EB) continue;
      if (diag_seen[m].size() != 4) fail($sformatf("%s: mem %0d gave %0d records, the plan 4", what, m, diag_seen[m].size()));
      foreach (diag_seen[m][r]) begin
        if (!diag_seen[m][r][51]) fail($sformatf("%s: mem %0d record %0d is not a paired read", what, m, r));
      end
    end
    if (pass == 0) begin
      for (int m = 0; m < NUM_MEMS; m++) ecc_plain_records[m] = diag_seen[m];
    end else begin
      ecc_check_pair(ECC_SMALL_MEMS, what);
    end
  end
endtask

// Every word of ea and eb failing four back-to-back reads in full-log mode with ECC_LOG set:
// the queues of the coded collars, one stage longer, and the log filling again and again
task automatic test_ecc_log_full(input int seed);
  bit [255:0] error;

  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 4, op_r(SRC_D), op_r(SRC_D),
                         op_r(SRC_D), op_r(SRC_D)));
  program_add(end_elem());

  ecc_model_setup(0, 1'b1);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!ECC_SMALL_MEMS[m] || !has_ecc(type_of(m))) continue;
    error = type_of(m) == TYPE_EA ? ecc_bits(3, 13 + seed % 8, 14 + seed % 8) : ecc_bits(0, 1, 2);
    for (int addr = 0; addr < int'(MEM_TYPES[type_of(m)].depth); addr++) begin
      for (int b = 0; b < 26; b++) begin
        if (error[b]) void'(cmb_model_add_fault(m, FAULT_STUCK_AT, addr, b, 0, 0, 1, 0));
      end
    end
    session_fault_kinds[m][FAULT_STUCK_AT] = 1'b1;
  end
  ecc_test_run(0, ECC_SMALL_MEMS, DIAG_FULL_LOG, 1'b1, 1'b1, 1'b0, "every word failing");
  if (diag_fills < 2) fail($sformatf("the log filled %0d times, the test needs 2 or more", diag_fills));
endtask

// Saturation: both ea memories read every word 1,088 times in hammered reads of D, each
// read failing in both codewords (two CE on mem 0, two undetected on mem 5), so one counter
// of each passes 65,535 about 4,000 reads before the end. A last read of not D at every
// word then fails in codeword 0 alone, so the saturated counter also takes steps of one.
// A second START without faults must then read 0 in every counter.
localparam int ECC_HAMMER = 136;

task automatic test_ecc_saturation(input int seed);
  elem_t       elem;
  logic [31:0] status;
  logic [31:0] counts[2];
  logic [DATA_W-1:0] col_fail;
  int          reads;
  string       what;

  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 8, op_r(SRC_D, 1'b1),
                    op_r(SRC_D, 1'b1), op_r(SRC_D, 1'b1), op_r(SRC_D, 1'b1), op_r(SRC_D, 1'b1),
                    op_r(SRC_D, 1'b1), op_r(SRC_D, 1'b1), op_r(SRC_D, 1'b1));
  elem.hammer_count = 8'(ECC_HAMMER);
  program_add(elem);
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_w(SRC_ND), op_r(SRC_ND)));
  program_add(end_elem());

  what = "saturation";
  ecc_model_setup(0, seed % 2 == 1);
  for (int addr = 0; addr < int'(MEM_TYPES[TYPE_EA].depth); addr++) begin
    bit [255:0] ce_both;
    bit [255:0] ce_one;
    bit [255:0] undetected_both;
    bit [255:0] undetected_one;
    ce_both         = ecc_bits(3, 16);
    ce_one          = ecc_bits(5);
    undetected_both = ecc_bits(0, 1, 2, 8, 13, 14, 16, 22);
    undetected_one  = ecc_bits(4, 5, 6, 12);
    for (int b = 0; b < 26; b++) begin
      if (ce_both[b]) void'(cmb_model_add_fault(0, FAULT_STUCK_AT, addr, b, 0, 0, 1, 0));
      if (ce_one[b]) void'(cmb_model_add_fault(0, FAULT_STUCK_AT, addr, b, 0, 0, 0, 0));
      if (undetected_both[b]) void'(cmb_model_add_fault(5, FAULT_STUCK_AT, addr, b, 0, 0, 1, 0));
      if (undetected_one[b]) void'(cmb_model_add_fault(5, FAULT_STUCK_AT, addr, b, 0, 0, 0, 0));
    end
  end
  for (int m = 0; m < NUM_MEMS; m++) if (ECC_EA_MEMS[m]) session_fault_kinds[m][FAULT_STUCK_AT] = 1'b1;

  ecc_test_run(0, ECC_EA_MEMS, DIAG_GONOGO, seed % 2 == 1, 1'b1, 1'b0, what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!ECC_EA_MEMS[m]) continue;
    reads = cmb_model_fail_read_count(m);
    if (2 * reads <= 65535) fail($sformatf("%s: mem %0d fails only %0d reads", what, m, reads));
  end
  ecc_read_counts(0, status, col_fail, counts);
  if (counts[0] !== 32'h0000_FFFF || counts[1] !== 32'h0) begin
    fail($sformatf("%s: mem 0 RESULT_ECC %h %h, expected CE saturated alone", what, counts[0],
                   counts[1]));
  end
  ecc_read_counts(5, status, col_fail, counts);
  if (counts[0] !== 32'h0 || counts[1] !== 32'hFFFF_0000) begin
    fail($sformatf("%s: mem 5 RESULT_ECC %h %h, expected UNDETECTED saturated alone", what,
                   counts[0], counts[1]));
  end

  // Counters clear at START
  what = "second START without faults";
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  ecc_model_setup(0, 1'b1);
  ecc_test_run(0, ECC_EA_MEMS, DIAG_FULL_LOG, 1'b1, 1'b0, 1'b1, what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    ecc_read_counts(m, status, col_fail, counts);
    if (counts[0] !== 32'h0 || counts[1] !== 32'h0) begin
      fail($sformatf("%s: mem %0d RESULT_ECC %h %h", what, m, counts[0], counts[1]));
    end
  end
endtask

// MODE.ECC_LOG: reset value, written and read back over APB and JTAG, refused while busy,
// cleared by a system reset; RESULT_ECC is read-only
task automatic test_ecc_mode_register(input int seed);
  logic [31:0] status;
  logic [31:0] value;
  longint      limit;

  power_up();
  reg_expect(REG_MODE, 32'h0000_0300, '1, "MODE at reset");
  reg_expect(REG_RESULT_ECC0, 32'h0, '1, "RESULT_ECC[0] at reset");
  reg_expect(REG_RESULT_ECC1, 32'h0, '1, "RESULT_ECC[1] at reset");

  // APB, then one write and read-back over JTAG
  reg_write(REG_MODE, ecc_mode(DIAG_FIRST_FAIL, 1'b1));
  reg_expect(REG_MODE, 32'h0000_0381, '1, "MODE with ECC_LOG");
  reg_write(REG_MODE, ecc_mode(DIAG_FULL_LOG, 1'b0));
  reg_expect(REG_MODE, 32'h0000_0302, '1, "MODE without ECC_LOG");
  reg_write(REG_MODE, 32'h0000_0080);
  reg_expect(REG_MODE, 32'h0000_0080, '1, "MODE with ECC_LOG alone");
  reg_write(REG_RESULT_ECC0, 32'hFFFF_FFFF, 1'b1);
  reg_write(REG_RESULT_ECC1, 32'h1234_5678, 1'b1);
  reg_expect(REG_RESULT_ECC0, 32'h0, '1, "RESULT_ECC[0] after a refused write");
  reg_expect(REG_RESULT_ECC1, 32'h0, '1, "RESULT_ECC[1] after a refused write");
  use_jtag = 1'b1;
  reg_write(REG_MODE, ecc_mode(DIAG_FULL_LOG, 1'b1));
  reg_expect(REG_MODE, 32'h0000_0382, '1, "MODE with ECC_LOG over JTAG");
  use_jtag = 1'b0;

  // Refused while busy: a run held up by a delay element
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(delay_elem(8000 + 100 * (seed % 8), 0));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  ecc_model_setup(0, 1'b1);
  predict_and_arm(ECC_SMALL_MEMS, 1'b0);
  host_setup(0, ECC_SMALL_MEMS);
  reg_write(REG_MODE, ecc_mode(DIAG_FULL_LOG, 1'b1));
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  wait_status(ST_BUSY, 1'b1, 200, status, 2);
  reg_write(REG_MODE, ecc_mode(DIAG_FULL_LOG, 1'b0), 1'b1);
  reg_write(REG_MODE, ecc_mode(DIAG_GONOGO, 1'b1), 1'b1);
  reg_expect(REG_MODE, 32'h0000_0382, '1, "MODE after refused writes while busy");
  use_jtag = 1'b1;
  reg_write(REG_MODE, ecc_mode(DIAG_FULL_LOG, 1'b0), 1'b1);
  reg_expect(REG_MODE, 32'h0000_0382, '1, "MODE after a refused JTAG write while busy");
  use_jtag = 1'b0;
  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b1) fail($sformatf("the run ended before the busy checks (STATUS %h)", status));

  limit = 4 * model_total_ops(ECC_SMALL_MEMS) + 40000;
  diag_drain(limit, 1'b0, "ECC_LOG run");
  check_results(ECC_SMALL_MEMS, 1'b0, "ECC_LOG run");
  ecc_check_counts(ECC_SMALL_MEMS, 1'b0, "ECC_LOG run");
  reg_write(REG_MODE, ecc_mode(DIAG_GONOGO, 1'b0));
  reg_expect(REG_MODE, 32'h0000_0300, '1, "MODE written after DONE");
  clear_irq();

  // System reset
  reg_write(REG_MODE, ecc_mode(DIAG_GONOGO, 1'b1));
  power_up();
  reg_read(REG_MODE, value);
  if (value !== 32'h0000_0300) fail($sformatf("MODE %h after a system reset, expected 00000300", value));
endtask

`CMB_TEST("ecc_classes_gonogo",  test_ecc_classes(DIAG_GONOGO, test_seed))
`CMB_TEST("ecc_classes_first",   test_ecc_classes(DIAG_FIRST_FAIL, test_seed))
`CMB_TEST("ecc_classes_full",    test_ecc_classes(DIAG_FULL_LOG, test_seed))
`CMB_TEST("ecc_paired",          test_ecc_paired(test_seed))
`CMB_TEST("ecc_log_full",        test_ecc_log_full(test_seed))
`CMB_TEST("ecc_saturation",      test_ecc_saturation(test_seed))
`CMB_TEST("ecc_mode_register",   test_ecc_mode_register(test_seed))
