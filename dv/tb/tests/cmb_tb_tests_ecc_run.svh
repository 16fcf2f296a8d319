// ECC classes, records and counters at full size, in transparent runs and in repair mode

localparam logic [REG_ADDR_W-1:0] ECC_RUN_RESULT_ECC = 12'h094;
localparam int ECC_RUN_LOG_BIT = 7;

// Counters, numbered as in the model
localparam int ECC_RUN_CE = 0;
localparam int ECC_RUN_DUE = 1;
localparam int ECC_RUN_MIS = 2;
localparam int ECC_RUN_UND = 3;

function automatic logic [31:0] ecc_run_log(input bit ecc_log);
  return 32'(ecc_log) << ECC_RUN_LOG_BIT;
endfunction

// Class and syndrome of codeword w
function automatic logic [9:0] ecc_run_codeword(input int unsigned type_id, input int word,
                                                input bit [DATA_W-1:0] error);
  return {2'(ecc_checks::class_of(type_id, word, error)),
          8'(ecc_checks::syndrome_of(type_id, word, error))};
endfunction

// Counter of codeword w, -1 if clean
function automatic int ecc_run_kind(input int unsigned type_id, input int word,
                                    input bit [DATA_W-1:0] error);
  logic [9:0] codeword;
  codeword = ecc_run_codeword(type_id, word, error);
  case (codeword[9:8])
    2'd1:    return ECC_RUN_CE;
    2'd2:    return ECC_RUN_DUE;
    2'd3:    return codeword[7:0] != '0 ? ECC_RUN_MIS : ECC_RUN_UND;
    default: return -1;
  endcase
endfunction

// Syndrome field of a read record
function automatic logic [19:0] ecc_run_field(input int mem, input bit [DATA_W-1:0] error,
                                              input bit ecc_log);
  int unsigned type_id;
  type_id = type_of(mem);
  if (ecc_log && has_ecc(type_id)) return ecc_checks::field_of(type_id, error);
  return ecc_checks::compressed_of(error);
endfunction

// Fault plan: stuck bits per word
typedef struct {
  int              addr;
  bit [DATA_W-1:0] ones;
  bit [DATA_W-1:0] zeros;
} ecc_run_word_t;

ecc_run_word_t ecc_run_plan [NUM_MEMS][$];
int            ecc_run_expect [NUM_MEMS][4];

function automatic void ecc_run_plan_clear();
  for (int m = 0; m < NUM_MEMS; m++) ecc_run_plan[m].delete();
endfunction

function automatic logic [NUM_MEMS-1:0] ecc_run_faulty();
  logic [NUM_MEMS-1:0] faulty;
  for (int m = 0; m < NUM_MEMS; m++) faulty[m] = ecc_run_plan[m].size() > 0;
  return faulty;
endfunction

function automatic bit ecc_run_find(input int mem, input int addr, output ecc_run_word_t word);
  for (int i = 0; i < ecc_run_plan[mem].size(); i++) begin
    if (ecc_run_plan[mem][i].addr == addr) begin
      word = ecc_run_plan[mem][i];
      return 1'b1;
    end
  end
  word = '{addr: addr, ones: '0, zeros: '0};
  return 1'b0;
endfunction

// Our classes against the model's
function automatic void ecc_run_model_agrees(input int mem, input bit [DATA_W-1:0] error);
  int unsigned type_id;
  logic [19:0] field;
  logic [9:0]  codeword;
  type_id = type_of(mem);
  if (!has_ecc(type_id) || error == '0) return;
  field = ecc_run_field(mem, error, 1'b1);
  if (cmb_model_ecc_field(int'(type_id), error) != int'(field)) begin
    fail($sformatf("mem %0d error %h: model field %h, expected %h", mem, error,
                   cmb_model_ecc_field(int'(type_id), error), field));
  end
  for (int w = 0; w < int'(MEM_TYPES[type_id].ecc_words); w++) begin
    codeword = ecc_run_codeword(type_id, w, error);
    if (cmb_model_ecc_class(int'(type_id), w, error) != int'(codeword[9:8]) ||
        cmb_model_ecc_syndrome(int'(type_id), w, error) != int'(codeword[7:0])) begin
      fail($sformatf("mem %0d codeword %0d error %h: model class %0d syndrome %h, expected %0d %h",
                     mem, w, error, cmb_model_ecc_class(int'(type_id), w, error),
                     cmb_model_ecc_syndrome(int'(type_id), w, error), codeword[9:8],
                     codeword[7:0]));
    end
  end
endfunction

// Code sizes against the model
function automatic void ecc_run_codes_agree();
  for (int m = 0; m < NUM_MEMS; m++) begin
    int unsigned type_id;
    int          n;
    int          k;
    type_id = type_of(m);
    void'(cmb_model_ecc_code(int'(type_id), n, k));
    if (cmb_model_ecc_words(int'(type_id)) != int'(MEM_TYPES[type_id].ecc_words) ||
        (has_ecc(type_id) && (n != int'(MEM_TYPES[type_id].ecc_n) ||
                              k != int'(MEM_TYPES[type_id].ecc_k)))) begin
      fail($sformatf("mem %0d: model has %0d codewords of (%0d, %0d), the type %0d of (%0d, %0d)",
                     m, cmb_model_ecc_words(int'(type_id)), n, k, MEM_TYPES[type_id].ecc_words,
                     MEM_TYPES[type_id].ecc_n, MEM_TYPES[type_id].ecc_k));
    end
  end
endfunction

// Random bits of codeword w that give the wanted counter, a check bit among them if asked.
// On a type without a code they lie anywhere in the word.
function automatic bit [DATA_W-1:0] ecc_run_bits(input int mem, input int word, input int weight,
                                                 input int kind, input bit check,
                                                 input bit [DATA_W-1:0] avoid = '0);
  int unsigned     type_id;
  int              base;
  int              n;
  int              k;
  bit [DATA_W-1:0] error;
  type_id = type_of(mem);
  if (has_ecc(type_id)) begin
    n    = int'(MEM_TYPES[type_id].ecc_n);
    k    = int'(MEM_TYPES[type_id].ecc_k);
    base = word * n;
  end else begin
    n    = int'(MEM_TYPES[type_id].width);
    k    = n;
    base = 0;
  end
  for (int tries = 0; tries < 50000; tries++) begin
    error = '0;
    if (check && k < n) error[base+k+int'($urandom_range(n - k - 1))] = 1'b1;
    while ($countones(error) < weight) error[base+int'($urandom_range(n - 1))] = 1'b1;
    if ((error & avoid) != '0) continue;
    if (!has_ecc(type_id) || ecc_run_kind(type_id, word, error) == kind) return error;
  end
  fail($sformatf("mem %0d: no %0d bits of codeword %0d give counter %0d", mem, weight, word, kind));
  return '0;
endfunction

function automatic void ecc_run_plan_add(input int mem, input int addr, input bit [DATA_W-1:0] ones,
                                         input bit [DATA_W-1:0] zeros);
  if ((ones & zeros) != '0) fail($sformatf("mem %0d word %0d: a bit planned stuck at 0 and 1", mem, addr));
  ecc_run_plan[mem].push_back('{addr: addr, ones: ones, zeros: zeros});
  ecc_run_model_agrees(mem, ones);
  ecc_run_model_agrees(mem, zeros);
  ecc_run_model_agrees(mem, ones | zeros);
endfunction

// Spread addresses
function automatic int ecc_run_address(input int mem, input int start, input int index,
                                       input int count);
  int depth;
  depth = int'(MEM_TYPES[type_of(mem)].depth);
  return (start + index * (depth / count)) % depth;
endfunction

// Plan into the model
function automatic void ecc_run_plan_apply();
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int i = 0; i < ecc_run_plan[m].size(); i++) begin
      for (int b = 0; b < int'(MEM_TYPES[type_of(m)].width); b++) begin
        if (ecc_run_plan[m][i].ones[b]) begin
          void'(cmb_model_add_fault(m, FAULT_STUCK_AT, ecc_run_plan[m][i].addr, b, 0, 0, 1, 0));
        end
        if (ecc_run_plan[m][i].zeros[b]) begin
          void'(cmb_model_add_fault(m, FAULT_STUCK_AT, ecc_run_plan[m][i].addr, b, 0, 0, 0, 0));
        end
      end
    end
    if (ecc_run_plan[m].size() > 0) session_fault_kinds[m][FAULT_STUCK_AT] = 1'b1;
  end
endfunction

// Expected counters
function automatic void ecc_run_expect_clear();
  for (int m = 0; m < NUM_MEMS; m++) for (int c = 0; c < 4; c++) ecc_run_expect[m][c] = 0;
endfunction

function automatic void ecc_run_count(input int mem, input bit [DATA_W-1:0] error, input int times);
  int unsigned type_id;
  int          kind;
  type_id = type_of(mem);
  if (!has_ecc(type_id) || error == '0) return;
  for (int w = 0; w < int'(MEM_TYPES[type_id].ecc_words); w++) begin
    kind = ecc_run_kind(type_id, w, error);
    if (kind >= 0) ecc_run_expect[mem][kind] += times;
  end
endfunction

function automatic string ecc_run_counts_text(input int ce, input int due, input int mis,
                                              input int und);
  return $sformatf("CE %0d DUE %0d MIS %0d UND %0d", ce, due, mis, und);
endfunction

// Counter checks
task automatic ecc_run_counters_check(input logic [NUM_MEMS-1:0] enables, input bit with_model,
                                      input string what);
  logic [31:0] low;
  logic [31:0] high;
  int          seen [4];
  int          own [4];
  int          model [4];
  bit          seen_differs;
  bit          model_differs;
  for (int m = 0; m < NUM_MEMS; m++) begin
    reg_write(REG_RESULT_SEL, 32'(m));
    reg_read(ECC_RUN_RESULT_ECC, low);
    reg_read(ECC_RUN_RESULT_ECC + 12'h4, high);
    seen[ECC_RUN_CE]  = int'(low[15:0]);
    seen[ECC_RUN_DUE] = int'(low[31:16]);
    seen[ECC_RUN_MIS] = int'(high[15:0]);
    seen[ECC_RUN_UND] = int'(high[31:16]);
    seen_differs      = 1'b0;
    model_differs     = 1'b0;
    for (int c = 0; c < 4; c++) begin
      own[c]   = enables[m] ? ecc_run_expect[m][c] : 0;
      model[c] = enables[m] ? cmb_model_ecc_count(m, c) : 0;
      seen_differs |= seen[c] != own[c];
      model_differs |= model[c] != own[c];
    end
    if (seen_differs) begin
      fail($sformatf("%s: mem %0d RESULT_ECC %s, expected %s", what, m,
                     ecc_run_counts_text(seen[0], seen[1], seen[2], seen[3]),
                     ecc_run_counts_text(own[0], own[1], own[2], own[3])));
    end
    if (with_model && model_differs) begin
      fail($sformatf("%s: mem %0d model counters %s, expected %s", what, m,
                     ecc_run_counts_text(model[0], model[1], model[2], model[3]),
                     ecc_run_counts_text(own[0], own[1], own[2], own[3])));
    end
    if (enables[m] && has_ecc(type_of(m))) begin
      $display("%s: mem %0d RESULT_ECC %s", what, m,
               ecc_run_counts_text(seen[0], seen[1], seen[2], seen[3]));
    end
  end
endtask

// Column-fail checks
task automatic ecc_run_colfail_check(input logic [NUM_MEMS-1:0] enables, input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] col_fail;
  bit   [DATA_W-1:0] planned;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!enables[m]) continue;
    planned = '0;
    for (int i = 0; i < ecc_run_plan[m].size(); i++) begin
      planned |= ecc_run_plan[m][i].ones | ecc_run_plan[m][i].zeros;
    end
    read_result(m, result, col_fail);
    if (col_fail !== DATA_W'(planned)) begin
      fail($sformatf("%s: mem %0d COLFAIL %h, the stuck bits %h", what, m, col_fail, planned));
    end
  end
endtask

// Random stuck values
function automatic bit [DATA_W-1:0] ecc_run_random();
  bit [DATA_W-1:0] value;
  for (int w = 0; w < DATA_W / 32; w++) value[w*32+:32] = $urandom;
  return value;
endfunction

function automatic void ecc_run_plan_mixed(input int mem, input int addr, input bit [DATA_W-1:0] bits);
  bit [DATA_W-1:0] ones;
  ones = bits & ecc_run_random();
  ecc_run_plan_add(mem, addr, ones, bits & ~ones);
endfunction

// Records of a march run. Under selects 1 and 2 the odd elements read D, which fails the bits
// stuck at 1, and the even ones read not D, which fails those stuck at 0.
task automatic ecc_run_march_records(input logic [NUM_MEMS-1:0] enables, input bit ecc_log,
                                     input int session, input string what);
  ecc_run_word_t   word;
  bit [DATA_W-1:0] error;
  bit [95:0]       record;
  int              prints;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!enables[m]) continue;
    prints = 0;
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      record = diag_seen[m][r];
      if (session >= 0 && int'(record[9:0]) != session) continue;
      if (!ecc_run_find(m, int'(record[30:18]), word)) begin
        if (prints++ < 5) fail($sformatf("%s: mem %0d record %0d %s names a word without stuck bits",
                                         what, m, r, record_text(record)));
        continue;
      end
      error = record[32] ? word.ones : word.zeros;
      if (record[83:64] !== ecc_run_field(m, error, ecc_log) && prints++ < 5) begin
        fail($sformatf("%s: mem %0d record %0d %s has field %h, expected %h for error %h", what,
                       m, r, record_text(record), record[83:64], ecc_run_field(m, error, ecc_log),
                       error));
      end
    end
  end
endtask

// Plan of 1 to 4 failing bits per codeword
function automatic void ecc_run_plan_sizes(input int mem);
  bit [DATA_W-1:0] ones;
  bit [DATA_W-1:0] zeros;
  int              start;
  int              words;
  start = int'($urandom_range(MEM_TYPES[type_of(mem)].depth - 1));
  words = int'(MEM_TYPES[type_of(mem)].ecc_words);

  // tf and rf: compressed syndromes whatever ECC_LOG says
  if (words == 0) begin
    ones  = ecc_run_bits(mem, 0, 1, 0, 1'b0);
    zeros = ecc_run_bits(mem, 0, 3, 0, 1'b0, ones);
    ecc_run_plan_add(mem, ecc_run_address(mem, start, 0, 2), ones, zeros);
    ecc_run_plan_add(mem, ecc_run_address(mem, start, 1, 2), ecc_run_bits(mem, 0, 2, 0, 1'b0), '0);
    return;
  end

  // One and two failing bits
  ones  = ecc_run_bits(mem, 0, 1, ECC_RUN_CE, 1'b0);
  zeros = ecc_run_bits(mem, 0, 2, ECC_RUN_DUE, 1'b1, ones);
  if (words == 2) begin
    ones |= ecc_run_bits(mem, 1, 1, ECC_RUN_CE, 1'b1);
    zeros |= ecc_run_bits(mem, 1, 2, ECC_RUN_DUE, 1'b0, ones);
  end
  ecc_run_plan_add(mem, ecc_run_address(mem, start, 0, 5), ones, zeros);

  // Three bits miscorrected, four undetected
  ones  = ecc_run_bits(mem, 0, 3, ECC_RUN_MIS, 1'b0);
  zeros = ecc_run_bits(mem, 0, 4, ECC_RUN_UND, 1'b0, ones);
  if (words == 2) begin
    ones |= ecc_run_bits(mem, 1, 3, ECC_RUN_DUE, 1'b0);
    zeros |= ecc_run_bits(mem, 1, 4, ECC_RUN_DUE, 1'b1, ones);
  end
  ecc_run_plan_add(mem, ecc_run_address(mem, start, 1, 5), ones, zeros);

  // Three and four bits detected, then the silent classes with check bits
  ones  = ecc_run_bits(mem, 0, 4, ECC_RUN_DUE, 1'b1);
  zeros = ecc_run_bits(mem, 0, 3, ECC_RUN_DUE, 1'b1, ones);
  if (words == 2) begin
    ones |= ecc_run_bits(mem, 1, 4, ECC_RUN_UND, 1'b1);
    zeros |= ecc_run_bits(mem, 1, 3, ECC_RUN_MIS, 1'b1, ones);
  end
  ecc_run_plan_add(mem, ecc_run_address(mem, start, 2, 5), ones, zeros);

  // Check bits alone, and on spad a read that fails in its second codeword only. The counters
  // end up with four different totals under MATS+ and under March C-, so that a counter
  // shown in another's place cannot pass.
  if (words == 2) begin
    ones  = ecc_run_bits(mem, 1, 3, ECC_RUN_MIS, 1'b0);
    zeros = ecc_run_bits(mem, 0, 1, ECC_RUN_CE, 1'b1, ones);
    zeros |= ecc_run_bits(mem, 1, 1, ECC_RUN_CE, 1'b0, ones);
    ecc_run_plan_add(mem, ecc_run_address(mem, start, 3, 5), ones, zeros);
  end else begin
    ones  = ecc_run_bits(mem, 0, 1, ECC_RUN_CE, 1'b1);
    zeros = ecc_run_bits(mem, 0, 1, ECC_RUN_CE, 1'b0, ones);
    ecc_run_plan_add(mem, ecc_run_address(mem, start, 3, 5), ones, zeros);
    ones  = ecc_run_bits(mem, 0, 1, ECC_RUN_CE, 1'b0);
    zeros = ecc_run_bits(mem, 0, 3, ECC_RUN_MIS, 1'b1, ones);
    ecc_run_plan_add(mem, ecc_run_address(mem, start, 4, 5), ones, zeros);
  end
endfunction

// spad and fifo at full size beside tf and rf
task automatic test_ecc_run_sizes(input diag_mode_e mode, input bit ecc_log, input int seed);
  logic [NUM_MEMS-1:0] enables;
  longint              limit;
  int                  prog_sel;
  int                  reads_d;
  int                  reads_nd;
  string               what;

  if (!$value$plusargs("ECC_PROG=%d", prog_sel)) prog_sel = int'(PROG_MATS_PLUS);
  if (prog_sel != int'(PROG_MATS_PLUS) && prog_sel != int'(PROG_MARCH_CM)) begin
    fail($sformatf("+ECC_PROG=%0d: this test knows selects 1 and 2 only", prog_sel));
    return;
  end
  reads_d  = prog_sel == int'(PROG_MARCH_CM) ? 3 : 1;
  reads_nd = prog_sel == int'(PROG_MARCH_CM) ? 2 : 1;
  what     = $sformatf("select %0d, diagnosis mode %0d, ECC_LOG %0d", prog_sel, mode, ecc_log);
  void'($urandom(seed * 7919 + 1));
  power_up();

  enables = '0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    enables[m] = type_of(m) inside {TYPE_SPAD, TYPE_FIFO, TYPE_TF, TYPE_RF};
  end
  model_setup(prog_sel);
  ecc_run_codes_agree();
  cmb_model_set_ecc_log(int'(ecc_log));
  model_launches(enables);
  ecc_run_plan_clear();
  for (int m = 0; m < NUM_MEMS; m++) if (enables[m]) ecc_run_plan_sizes(m);
  ecc_run_plan_apply();
  ecc_run_expect_clear();
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int i = 0; i < ecc_run_plan[m].size(); i++) begin
      ecc_run_count(m, ecc_run_plan[m][i].ones, reads_d);
      ecc_run_count(m, ecc_run_plan[m][i].zeros, reads_nd);
    end
  end

  predict_and_arm(enables, 1'b1);
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, 32'h300 | ecc_run_log(ecc_log) | 32'(mode));
  reg_expect(REG_MODE, 32'h300 | ecc_run_log(ecc_log) | 32'(mode), '1, {what, ": MODE"});
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  limit = 4 * model_total_ops(enables) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m]) limit += 2500 * cmb_model_fail_read_count(m);
  end
  diag_drain(limit, 1'b0, what);
  check_results(enables, 1'b0, what);
  diag_compare(enables, mode, what);
  ecc_run_march_records(enables, ecc_log, -1, what);
  ecc_run_colfail_check(enables, what);
  ecc_run_counters_check(enables, 1'b1, what);
  clear_irq();
endtask

// Transparent runs. A stuck bit reads its stuck value at the first read too, so the captured
// content already holds it, and each of the two verify reads of a word (op 2 of elements 2
// and 3 of select 12) expects its inverse: every stuck bit of the word fails there, whatever
// the content, and the word's classes come from its stuck bits alone.
function automatic void ecc_run_plan_tran(input int mem);
  int start;
  int words;
  start = int'($urandom_range(MEM_TYPES[type_of(mem)].depth - 1));
  words = int'(MEM_TYPES[type_of(mem)].ecc_words);
  if (words == 0) begin
    ecc_run_plan_mixed(mem, ecc_run_address(mem, start, 0, 1), ecc_run_bits(mem, 0, 2, 0, 1'b0));
  end else if (words == 2) begin
    ecc_run_plan_mixed(mem, ecc_run_address(mem, start, 0, 3),
                       ecc_run_bits(mem, 0, 1, ECC_RUN_CE, 1'b0) |
                       ecc_run_bits(mem, 1, 1, ECC_RUN_CE, 1'b1));
    ecc_run_plan_mixed(mem, ecc_run_address(mem, start, 1, 3),
                       ecc_run_bits(mem, 1, 2, ECC_RUN_DUE, 1'b1));
    ecc_run_plan_mixed(mem, ecc_run_address(mem, start, 2, 3),
                       ecc_run_bits(mem, 0, 3, ECC_RUN_MIS, 1'b0) |
                       ecc_run_bits(mem, 1, 4, ECC_RUN_UND, 1'b1));
  end else begin
    ecc_run_plan_mixed(mem, ecc_run_address(mem, start, 0, 4),
                       ecc_run_bits(mem, 0, 1, ECC_RUN_CE, 1'b1));
    ecc_run_plan_mixed(mem, ecc_run_address(mem, start, 1, 4),
                       ecc_run_bits(mem, 0, 3, ECC_RUN_DUE, 1'b0));
    ecc_run_plan_mixed(mem, ecc_run_address(mem, start, 2, 4),
                       ecc_run_bits(mem, 0, 3, ECC_RUN_MIS, 1'b1));
    ecc_run_plan_mixed(mem, ecc_run_address(mem, start, 3, 4),
                       ecc_run_bits(mem, 0, 4, ECC_RUN_UND, 1'b0));
  end
endfunction

// Model set-up for select 12
task automatic ecc_run_tran_setup(input logic [NUM_MEMS-1:0] enables, input bit ecc_log,
                                  input int content);
  model_setup(int'(PROG_TRANS_CM));
  cmb_model_set_transparent(1);
  cmb_model_set_infield(1);
  model_launches(enables);
  cmb_model_set_ecc_log(int'(ecc_log));
  if (cmb_model_start_error() != 0) begin
    fail($sformatf("model refuses select 12 in transparent mode: %h", cmb_model_start_error()));
  end
  content_seed(content);
  ecc_run_plan_apply();
endtask

// Records of a transparent run
task automatic ecc_run_tran_records(input logic [NUM_MEMS-1:0] enables, input bit ecc_log,
                                    input string what);
  ecc_run_word_t word;
  bit [95:0]     record;
  int            reads;
  int            signatures;
  int            prints;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!enables[m]) continue;
    reads      = 0;
    signatures = 0;
    prints     = 0;
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      record = diag_seen[m][r];
      if (record_is_signature(record)) begin
        signatures++;
        continue;
      end
      reads++;
      if (!ecc_run_find(m, int'(record[30:18]), word) || !(record[37:32] inside {6'd2, 6'd3}) ||
          record[50:48] != 3'd2) begin
        if (prints++ < 5) fail($sformatf("%s: mem %0d record %0d %s is not a verify read of a planned word",
                                         what, m, r, record_text(record)));
        continue;
      end
      if (record[83:64] !== ecc_run_field(m, word.ones | word.zeros, ecc_log) && prints++ < 5) begin
        fail($sformatf("%s: mem %0d record %0d %s has field %h, expected %h", what, m, r,
                       record_text(record), record[83:64],
                       ecc_run_field(m, word.ones | word.zeros, ecc_log)));
      end
    end
    if (reads != 2 * ecc_run_plan[m].size() || (ecc_run_plan[m].size() > 0) != (signatures > 0)) begin
      fail($sformatf("%s: mem %0d made %0d read and %0d signature records for %0d stuck words", what,
                     m, reads, signatures, ecc_run_plan[m].size()));
    end
  end
endtask

// Records with ECC_LOG set and clear
bit [95:0] ecc_run_kept [NUM_MEMS][$];

function automatic void ecc_run_keep();
  for (int m = 0; m < NUM_MEMS; m++) ecc_run_kept[m] = diag_seen[m];
endfunction

function automatic void ecc_run_same_records(input string what);
  bit [95:0] mask;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (diag_seen[m].size() != ecc_run_kept[m].size()) begin
      fail($sformatf("%s: mem %0d made %0d records, %0d with ECC_LOG set", what, m,
                     diag_seen[m].size(), ecc_run_kept[m].size()));
      continue;
    end
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      mask = '1;
      if (!record_is_signature(ecc_run_kept[m][r])) mask[83:64] = '0;
      if ((diag_seen[m][r] & mask) !== (ecc_run_kept[m][r] & mask)) begin
        fail($sformatf("%s: mem %0d record %0d is %h, with ECC_LOG set %h", what, m, r,
                       diag_seen[m][r], ecc_run_kept[m][r]));
        break;
      end
    end
  end
endfunction

// One full-log run of select 12
task automatic ecc_run_tran_once(input logic [NUM_MEMS-1:0] enables, input bit ecc_log,
                                 input string what);
  logic [NUM_MEMS-1:0] faulty;
  longint              limit;
  faulty = ecc_run_faulty() & enables;
  predict_and_arm(enables, faulty != '0);
  grant_set_all(GRANT_PROMPT);
  grant_arm();
  host_setup(int'(PROG_TRANS_CM), enables);
  reg_write(REG_MODE, tran_mode(DIAG_FULL_LOG) | ecc_run_log(ecc_log));
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  limit = 4 * model_total_ops(enables) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m]) limit += 2500 * (cmb_model_fail_read_count(m) + 8);
  end
  diag_drain(limit, 1'b0, what);
  check_results(enables, 1'b0, what);
  tran_compare(enables, DIAG_FULL_LOG, what);
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS"});
  content_check(enables & ~faulty, enables & faulty, what);
  ecc_run_tran_records(enables, ecc_log, what);
  ecc_run_colfail_check(enables, what);
  ecc_run_counters_check(enables, 1'b1, what);
  clear_irq();
endtask

function automatic int ecc_run_first_of(input int unsigned type_id);
  for (int m = 0; m < NUM_MEMS; m++) if (type_of(m) == type_id) return m;
  return -1;
endfunction

// ECC classes in a transparent run
task automatic test_ecc_run_tran(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [NUM_MEMS-1:0] faulty;
  void'($urandom(seed * 7919 + 2));
  power_up();
  enables = tran_srams();
  faulty  = '0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!enables[m]) continue;
    if (!has_ecc(type_of(m)) || m == ecc_run_first_of(type_of(m))) faulty[m] = 1'b1;
  end
  ecc_run_plan_clear();
  ecc_run_expect_clear();
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!faulty[m]) continue;
    ecc_run_plan_tran(m);
    for (int i = 0; i < ecc_run_plan[m].size(); i++) begin
      ecc_run_count(m, ecc_run_plan[m][i].ones | ecc_run_plan[m][i].zeros, 2);
    end
  end

  ecc_run_tran_setup(enables, 1'b1, seed);
  ecc_run_tran_once(enables, 1'b1, "select 12, ECC_LOG set");
  ecc_run_keep();
  ecc_run_tran_setup(enables, 1'b0, seed);
  ecc_run_tran_once(enables, 1'b0, "select 12, ECC_LOG clear");
  ecc_run_same_records("select 12, ECC_LOG clear");
endtask

`include "tests/cmb_tb_tests_ecc_run_control.svh"

`CMB_TEST("ecc_run_full",   test_ecc_run_sizes(DIAG_FULL_LOG, 1'b1, test_seed))
`CMB_TEST("ecc_run_first",  test_ecc_run_sizes(DIAG_FIRST_FAIL, 1'b0, test_seed))
`CMB_TEST("ecc_run_tran",   test_ecc_run_tran(test_seed))
`CMB_TEST("ecc_run_abort",  test_ecc_run_abort(test_seed))
`CMB_TEST("ecc_run_repair", test_ecc_run_repair(test_seed))
