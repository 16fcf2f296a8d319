// Random user programs, run against the model

// Element fields by their place in the program format
localparam int F_KIND = 0, F_ORDER = 2, F_WALK = 4, F_COMPLEMENT = 5, F_OP_COUNT = 6;
localparam int F_BG_SET = 10, F_BG_MODE = 14, F_BG_INDEX = 16, F_CLASS = 26, F_LOOP_BEGIN = 28;
localparam int F_LOOP_END = 29, F_LOOP_MODE = 30, F_LOOP_COUNT = 32, F_HAMMER = 40, F_MASK = 48;
localparam int F_DELAY_SHIFT = 52, F_INVERT = 56, F_OPS = 64, F_DELAY_COUNT = 104;

typedef logic [ELEM_W-1:0] element_bits_t;

function automatic int get_field(input element_bits_t bits, input int low, input int width);
  int value;
  value = 0;
  for (int i = 0; i < width; i++) value[i] = bits[low+i];
  return value;
endfunction

function automatic void put_field(inout element_bits_t bits, input int low, input int width,
                                  input int value);
  for (int i = 0; i < width; i++) bits[low+i] = value[i];
endfunction

function automatic element_bits_t element_of(input int e);
  return element_bits_t'(program_elems[e]);
endfunction

function automatic void set_element(input int e, input element_bits_t bits);
  program_elems[e] = elem_t'(bits);
endfunction

function automatic element_bits_t random_bits();
  element_bits_t bits;
  for (int w = 0; w < ELEM_W / 32; w++) bits[w*32+:32] = $urandom;
  return bits;
endfunction

function automatic int end_index();
  for (int e = 0; e < program_length; e++) begin
    if (get_field(element_of(e), F_KIND, 2) == 2) return e;
  end
  return -1;
endfunction

function automatic void insert_element(input int at, input element_bits_t bits);
  for (int e = PROG_RAM_ELEMS - 1; e > at; e--) program_elems[e] = program_elems[e-1];
  set_element(at, bits);
  if (program_length < PROG_RAM_ELEMS) program_length++;
endfunction

// Loop count of a memory of width B
function automatic int loop_iterations(input int mode, input int count, input int width);
  case (mode)
    1: return $clog2(width) + count;
    2: return width + count;
    default: return count;
  endcase
endfunction

function automatic int mem_width(input int m);
  return int'(MEM_TYPES[type_of(m)].width);
endfunction

// A ternary of two string literals pads the shorter one in some simulators
function automatic string pick(input bit condition, input string when_set, input string otherwise);
  if (condition) return when_set;
  return otherwise;
endfunction

// Text of one element, in the terms of the program format
function automatic string element_text(input int e);
  element_bits_t bits;
  string         text;
  string         names[4];
  int            kind;
  bits = element_of(e);
  kind = get_field(bits, F_KIND, 2);
  names = '{"D", "~D", "P", "~P"};
  if (kind == 1) begin
    text = $sformatf("%0d: delay %0d << %0d", e, get_field(bits, F_DELAY_COUNT, 24),
                     get_field(bits, F_DELAY_SHIFT, 4));
  end else if (kind == 2) begin
    text = $sformatf("%0d: end", e);
  end else if (kind == 3) begin
    text = $sformatf("%0d: reserved kind", e);
  end else begin
    text = $sformatf("%0d: march order %0d walk %0d cpl %0d (", e, get_field(bits, F_ORDER, 2),
                     get_field(bits, F_WALK, 1), get_field(bits, F_COMPLEMENT, 1));
    for (int k = 0; k < get_field(bits, F_OP_COUNT, 4) && k < MAX_OPS; k++) begin
      int op;
      op = get_field(bits, F_OPS + 5 * k, 5);
      text = {text, $sformatf("%s%s%s%s%s", pick(k != 0, ", ", ""), pick(op[0], "w", "r"),
                              names[op[2:1]], pick(op[3], " h", ""), pick(op[4], " m", ""))};
    end
    if (get_field(bits, F_OP_COUNT, 4) == 0 || get_field(bits, F_OP_COUNT, 4) > MAX_OPS) begin
      text = {text, $sformatf("op count %0d", get_field(bits, F_OP_COUNT, 4))};
    end
    text = {text, $sformatf(") set %0d mode %0d index %0d class %0d%s hammer %0d mask %h",
                            get_field(bits, F_BG_SET, 4), get_field(bits, F_BG_MODE, 2),
                            get_field(bits, F_BG_INDEX, 10), get_field(bits, F_CLASS, 2),
                            pick(bits[F_INVERT], " invert", ""), get_field(bits, F_HAMMER, 8),
                            get_field(bits, F_MASK, 4))};
    text = {text, $sformatf(" loop%s%s count mode %0d count %0d", pick(bits[F_LOOP_BEGIN], " begin", ""),
                            pick(bits[F_LOOP_END], " end", ""), get_field(bits, F_LOOP_MODE, 2),
                            get_field(bits, F_LOOP_COUNT, 8))};
  end
  return text;
endfunction

function automatic void print_program(input string what);
  $display("%s: %0d elements written, cycle %0d", what, program_length, cycle);
  for (int e = 0; e < program_length; e++) begin
    $display("  %s", element_text(e));
    if (get_field(element_of(e), F_KIND, 2) == 2) break;
  end
endfunction

// Generator
function automatic int random_op(input bit allow_mask);
  int op;
  op    = 0;
  op[0] = $urandom_range(1);
  op[2:1] = ($urandom_range(4) == 0) ? $urandom_range(2, 3) : $urandom_range(1);
  op[3] = $urandom_range(4) == 0;
  op[4] = allow_mask && $urandom_range(6) == 0;
  return op;
endfunction

function automatic int random_index();
  case ($urandom_range(9))
    0:       return $urandom_range(1023);
    1:       return $urandom_range(1016, 1023);
    2, 3:    return $urandom_range(4, 9);
    default: return $urandom_range(3);
  endcase
endfunction

// A march element with every used field drawn and random bits elsewhere. With
// initializing set it takes part on every type and writes D first, so that
// each word holds known data before any read, whatever the functional side did.
function automatic element_bits_t random_march(input bit initializing);
  element_bits_t bits;
  int            count;
  bits = random_bits();
  bits[63:57] = '0;
  count = ($urandom_range(3) == 0) ? $urandom_range(1, 8) : $urandom_range(1, 4);
  put_field(bits, F_KIND, 2, 0);
  put_field(bits, F_ORDER, 2, $urandom_range(2));
  put_field(bits, F_OP_COUNT, 4, count);
  put_field(bits, F_BG_SET, 4, $urandom_range(9));
  put_field(bits, F_BG_MODE, 2, $urandom_range(2));
  put_field(bits, F_BG_INDEX, 10, random_index());
  put_field(bits, F_CLASS, 2, ($urandom_range(2) == 0) ? $urandom_range(1, 2) : 0);
  bits[F_INVERT] = $urandom_range(5) == 0;
  put_field(bits, F_HAMMER, 8, ($urandom_range(9) == 0) ? $urandom_range(5, 12) : $urandom_range(4));
  bits[F_LOOP_BEGIN] = 1'b0;
  bits[F_LOOP_END]   = 1'b0;
  put_field(bits, F_LOOP_MODE, 2, $urandom_range(2));
  put_field(bits, F_LOOP_COUNT, 8, $urandom_range(3));
  for (int k = 0; k < count; k++) put_field(bits, F_OPS + 5 * k, 5, random_op(!initializing));
  if (initializing) begin
    put_field(bits, F_CLASS, 2, 0);
    bits[F_INVERT] = 1'b0;
    put_field(bits, F_OPS, 5, get_field(bits, F_OPS, 5) | 1);
  end
  return bits;
endfunction

// Delays are short beside the retention thresholds of small types, with a few
// long enough to reach them. The march fields are random and ignored,
// loop marks included.
function automatic element_bits_t random_delay();
  element_bits_t bits;
  bits = random_bits();
  bits[63:57] = '0;
  put_field(bits, F_KIND, 2, 1);
  put_field(bits, F_BG_SET, 4, $urandom_range(9));
  if ($urandom_range(3) == 0) begin
    put_field(bits, F_DELAY_COUNT, 24, $urandom_range(32, 700));
    put_field(bits, F_DELAY_SHIFT, 4, $urandom_range(2));
  end else begin
    put_field(bits, F_DELAY_COUNT, 24, $urandom_range(1, 40));
    put_field(bits, F_DELAY_SHIFT, 4, $urandom_range(1));
  end
  return bits;
endfunction

function automatic element_bits_t random_end();
  element_bits_t bits;
  bits = random_bits();
  bits[63:57] = '0;
  put_field(bits, F_KIND, 2, 2);
  return bits;
endfunction

// A legal program of up to max_elements elements before END. Loops hold one to
// four march elements, with delays between them at times.
function automatic void random_program(input int max_elements, input bit initializing,
                                       input bit long_loops);
  int  length;
  bit  in_loop;
  int  body_left;
  element_bits_t bits;

  program_clear();
  length    = $urandom_range(1, max_elements);
  in_loop   = 1'b0;
  body_left = 0;
  for (int e = 0; e < length; e++) begin
    bit last;
    last = (e == length - 1);
    if (e > 0 && !(last && in_loop) && $urandom_range(5) == 0) begin
      program_add(elem_t'(random_delay()));
      continue;
    end

    bits = random_march(initializing && e == 0);
    if (in_loop) begin
      body_left--;
      if (body_left <= 0 || last) begin
        bits[F_LOOP_END] = 1'b1;
        in_loop = 1'b0;
      end
    end else if ($urandom_range(3) == 0) begin
      bits[F_LOOP_BEGIN] = 1'b1;
      case ($urandom_range(long_loops ? 3 : 2))
        0, 1: begin
          put_field(bits, F_LOOP_MODE, 2, 0);
          put_field(bits, F_LOOP_COUNT, 8, $urandom_range(1, 3));
        end
        2: begin
          put_field(bits, F_LOOP_MODE, 2, 1);
          put_field(bits, F_LOOP_COUNT, 8, $urandom_range(1));
        end
        default: begin
          put_field(bits, F_LOOP_MODE, 2, 2);
          put_field(bits, F_LOOP_COUNT, 8, $urandom_range(1));
        end
      endcase
      body_left = $urandom_range(3);
      if (body_left == 0 || last) bits[F_LOOP_END] = 1'b1;
      else in_loop = 1'b1;
    end
    program_add(elem_t'(bits));
  end
  program_add(elem_t'(random_end()));

  // Elements past END are not part of the program, so any bits may sit there
  if ($urandom_range(3) == 0) begin
    while (program_length < PROG_RAM_ELEMS) program_add(elem_t'(random_bits()));
  end
endfunction

// Rewrites the march elements so that every read expects what the last write
// left: one background for the whole program, no class or byte mask, and a
// loop body that ends with the data it started with. Reads then fail only on
// faults.
function automatic void make_consistent();
  int set;
  int index;
  int polarity;
  int start;
  bit in_loop;
  set      = $urandom_range(9);
  index    = $urandom_range(1, 3);
  polarity = -1;
  start    = -1;
  in_loop  = 1'b0;
  for (int e = 0; e < end_index(); e++) begin
    element_bits_t bits;
    int            count;
    bits = element_of(e);
    if (get_field(bits, F_KIND, 2) != 0) continue;
    if (bits[F_LOOP_BEGIN] && !in_loop) begin
      start   = polarity;
      in_loop = 1'b1;
    end
    put_field(bits, F_BG_SET, 4, set);
    put_field(bits, F_BG_MODE, 2, 0);
    put_field(bits, F_BG_INDEX, 10, index);
    put_field(bits, F_CLASS, 2, 0);
    bits[F_INVERT] = 1'b0;
    count = get_field(bits, F_OP_COUNT, 4);
    for (int k = 0; k < count; k++) begin
      int op;
      op = get_field(bits, F_OPS + 5 * k, 5) & 32'h8;
      if (polarity < 0 || $urandom_range(1)) begin
        op[0]    = 1'b1;
        polarity = $urandom_range(1);
      end
      op[1] = polarity[0];
      put_field(bits, F_OPS + 5 * k, 5, op);
    end
    if (bits[F_LOOP_END] && in_loop) begin
      in_loop = 1'b0;
      if (start >= 0 && polarity != start) begin
        if (count < MAX_OPS) count++;
        put_field(bits, F_OP_COUNT, 4, count);
        put_field(bits, F_OPS + 5 * (count - 1), 5, 1 | (start << 1));
        polarity = start;
      end
    end
    set_element(e, bits);
  end
endfunction

// Every delay element gets the march field values that the program check
// refuses in a march element, a background set above 9 among them. Fields a
// kind does not use are ignored, so the program stays legal. A program without
// a delay gets one.
function automatic void make_wild_delays();
  bit found;
  found = 1'b0;
  for (int e = 0; e < end_index(); e++) found |= get_field(element_of(e), F_KIND, 2) == 1;
  if (!found && end_index() < PROG_RAM_ELEMS - 1) begin
    insert_element($urandom_range(1, end_index()), random_delay());
  end
  for (int e = 0; e < end_index(); e++) begin
    element_bits_t bits;
    bits = element_of(e);
    if (get_field(bits, F_KIND, 2) != 1) continue;
    put_field(bits, F_BG_SET, 4, $urandom_range(10, 15));
    if ($urandom_range(1)) put_field(bits, F_ORDER, 2, 3);
    if ($urandom_range(1)) put_field(bits, F_BG_MODE, 2, 3);
    if ($urandom_range(1)) put_field(bits, F_CLASS, 2, 3);
    if ($urandom_range(1)) put_field(bits, F_LOOP_MODE, 2, 3);
    put_field(bits, F_OP_COUNT, 4, $urandom_range(1) ? 0 : $urandom_range(9, 15));
    bits[F_LOOP_BEGIN] = $urandom_range(1);
    bits[F_LOOP_END]   = $urandom_range(1);
    if ($urandom_range(1)) put_field(bits, F_LOOP_COUNT, 8, 0);
    set_element(e, bits);
  end
endfunction

// Loop-mode indices are kept so that the index plus the last iteration of the
// widest memory stays within 1023, because a larger sum wraps in the block
// (doc/known_issues.rst). +INDEX_WRAP=1 leaves them as drawn.
function automatic void avoid_index_wrap();
  bit in_loop;
  int iterations;
  in_loop    = 1'b0;
  iterations = 1;
  for (int e = 0; e < end_index(); e++) begin
    element_bits_t bits;
    bits = element_of(e);
    if (get_field(bits, F_KIND, 2) != 0) continue;
    if (bits[F_LOOP_BEGIN] && !in_loop) begin
      in_loop    = 1'b1;
      iterations = 1;
      for (int m = 0; m < NUM_MEMS; m++) begin
        int count;
        count = loop_iterations(get_field(bits, F_LOOP_MODE, 2), get_field(bits, F_LOOP_COUNT, 8),
                                mem_width(m));
        if (count > iterations) iterations = count;
      end
    end
    if (in_loop && get_field(bits, F_BG_MODE, 2) == 1 &&
        get_field(bits, F_BG_INDEX, 10) + iterations - 1 > 1023) begin
      put_field(bits, F_BG_INDEX, 10, 1024 - iterations);
      set_element(e, bits);
    end
    if (bits[F_LOOP_END]) in_loop = 1'b0;
  end
endfunction

// Cycles a memory spends in the program's delays
function automatic longint delay_cycles(input int m);
  longint total;
  bit     in_loop;
  int     iterations;
  total      = 0;
  in_loop    = 1'b0;
  iterations = 1;
  for (int e = 0; e < program_length; e++) begin
    element_bits_t bits;
    int            kind;
    bits = element_of(e);
    kind = get_field(bits, F_KIND, 2);
    if (kind == 2) break;
    if (kind == 1) begin
      total += (longint'(get_field(bits, F_DELAY_COUNT, 24)) << get_field(bits, F_DELAY_SHIFT, 4)) *
               (in_loop ? iterations : 1);
    end
    if (kind == 0 && bits[F_LOOP_BEGIN] && !in_loop) begin
      iterations = loop_iterations(get_field(bits, F_LOOP_MODE, 2),
                                   get_field(bits, F_LOOP_COUNT, 8), mem_width(m));
      in_loop = 1'b1;
    end
    if (kind == 0 && bits[F_LOOP_END]) in_loop = 1'b0;
  end
  return total;
endfunction

// Faults of a run. The model draws most of them itself; retention faults are
// placed here so that their thresholds can be moved and the prediction redone.
typedef struct {
  int mem;
  int kind;
  int seed;
  int addr;
  int bit_index;
  int value;
  int param;
} random_fault_t;

random_fault_t random_faults[$];

function automatic void load_faults(input int moved, input int shift);
  foreach (random_faults[i]) begin
    random_fault_t f;
    f = random_faults[i];
    if (f.kind == FAULT_RETENTION) begin
      void'(cmb_model_add_fault(f.mem, f.kind, f.addr, f.bit_index, 0, 0, f.value,
                                (i == moved) ? f.param - shift : f.param));
    end else begin
      cmb_model_random_faults(f.mem, f.kind, 1, f.seed);
    end
  end
endfunction

// The model with the program in program_elems and the faults, thresholds moved for one fault
task automatic random_model(input logic [NUM_MEMS-1:0] enables, input int budget,
                            input int moved = -1, input int shift = 0);
  model_setup(0);
  model_launches(enables, budget);
  load_faults(moved, shift);
  cmb_model_predict();
endtask

typedef struct {
  int              fail;
  bit [255:0]      col_fail;
  int              reads;
  int              first[16];
} outcome_t;

function automatic outcome_t model_outcome(input int m);
  outcome_t   outcome;
  int         addr;
  bit [255:0] expected;
  bit [255:0] actual;
  outcome.fail  = cmb_model_fail(m);
  cmb_model_col_fail(m, outcome.col_fail);
  outcome.reads = cmb_model_fail_read_count(m);
  for (int r = 0; r < 16; r++) begin
    outcome.first[r] = -1;
    if (r < outcome.reads) cmb_model_get_fail_read(m, r, outcome.first[r], addr, expected, actual);
  end
  return outcome;
endfunction

function automatic bit same_outcome(input outcome_t a, input outcome_t b);
  if (a.fail != b.fail || a.col_fail != b.col_fail || a.reads != b.reads) return 1'b0;
  for (int r = 0; r < 16; r++) if (a.first[r] != b.first[r]) return 1'b0;
  return 1'b1;
endfunction

// Random faults on the enabled memories. A retention threshold is kept only
// when the prediction stays the same with the threshold up to margin cycles
// lower, because the block may add cycles between passes that the model does
// not count (doc/model.rst, Prediction).
task automatic random_fault_list(input logic [NUM_MEMS-1:0] enables, input int budget);
  random_faults.delete();
  for (int m = 0; m < NUM_MEMS; m++) begin
    int faults;
    if (!enables[m]) continue;
    faults = $urandom_range(2);
    for (int k = 0; k < faults; k++) begin
      random_fault_t f;
      f.mem  = m;
      f.kind = $urandom_range(FAULT_KINDS - 1);
      f.seed = $urandom;
      if (f.kind == FAULT_RETENTION) begin
        f.addr      = $urandom_range(int'(MEM_TYPES[type_of(m)].depth) - 1);
        f.bit_index = $urandom_range(mem_width(m) - 1);
        f.value     = $urandom_range(1);
        f.param     = $urandom_range(8, 4000);
      end
      random_faults.push_back(f);
    end
  end

  for (int i = 0; i < random_faults.size(); i++) begin
    int       m;
    int       margin;
    bit       steady;
    outcome_t here;
    outcome_t moved;
    if (random_faults[i].kind != FAULT_RETENTION) continue;
    m = random_faults[i].mem;
    steady = 1'b0;
    for (int tries = 0; tries < 6 && !steady; tries++) begin
      if (tries > 0) random_faults[i].param = $urandom_range(8, 4000);
      random_model(enables, budget);
      here   = model_outcome(m);
      margin = 64 + (cmb_model_op_count(m) + int'(delay_cycles(m))) / 8;
      if (margin >= random_faults[i].param) continue;
      random_model(enables, budget, i, margin);
      moved  = model_outcome(m);
      steady = same_outcome(here, moved);
    end
    if (!steady) begin
      $display("retention fault on mem %0d dropped: no steady threshold", m);
      random_faults.delete(i);
      i--;
    end
  end
endtask

// PAUSE some cycles after START, then RESUME once PAUSED has held for a
// while with every op count standing still. A test that ends first is left
// alone.
task automatic pause_once(input longint after, input longint limit, input string what);
  logic [31:0] status;
  int          held [NUM_MEMS];
  bit          finished;
  longint      start;
  repeat (after) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (status[ST_DONE] === 1'b1) return;
  reg_write(REG_CTRL, CMD_PAUSE);
  start = cycle;
  $display("%s: PAUSE at cycle %0d", what, cycle);
  do begin
    repeat (4) @(posedge clk);
    reg_read(REG_STATUS, status);
  end while (status[ST_PAUSED] !== 1'b1 && status[ST_DONE] !== 1'b1 && cycle - start < limit);
  if (status[ST_PAUSED] !== 1'b1) begin
    if (status[ST_DONE] !== 1'b1) fail($sformatf("%s: PAUSED not set (STATUS %h)", what, status));
    return;
  end
  $display("%s: paused %0d cycles after START, PAUSED seen at cycle %0d", what, after, cycle);

  finished = 1'b1;
  for (int m = 0; m < NUM_MEMS; m++) begin
    held[m] = op_seen[m];
    if (op_seen[m] != op_expected[m]) finished = 1'b0;
  end
  monitor_quiet = 1'b1;
  repeat ($urandom_range(20, 300)) @(posedge clk);
  reg_read(REG_STATUS, status);

  // With every op issued the test may end under the pause, which the
  // specification leaves open
  if (finished && status[ST_DONE] === 1'b1 && status[ST_BUSY] === 1'b0) begin
    $display("%s: DONE while paused, every op issued", what);
    monitor_quiet = 1'b0;
    return;
  end
  if (status[ST_PAUSED] !== 1'b1 || status[ST_BUSY] !== 1'b1 || status[ST_DONE] !== 1'b0) begin
    fail($sformatf("%s: STATUS %h while paused, cycle %0d", what, status, cycle));
  end
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != held[m]) begin
      fail($sformatf("%s: mem %0d moved from op %0d to %0d while paused", what, m, held[m], op_seen[m]));
    end
  end
  monitor_quiet = 1'b0;
  reg_write(REG_CTRL, CMD_RESUME);
  reg_read(REG_STATUS, status);
  if (status[ST_PAUSED] !== 1'b0) fail($sformatf("%s: STATUS %h after RESUME", what, status));
endtask

// ABORT some cycles after START, unless the test is done by then
task automatic abort_once(input longint after, input string what);
  logic [31:0] status;
  repeat (after) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (status[ST_DONE] === 1'b1) return;
  reg_write(REG_CTRL, CMD_ABORT);
  $display("%s: ABORT %0d cycles after START", what, after);
endtask

// Longest run of one memory, in cycles, that a random program may take
int random_cycle_cap = 12000;

// A random program on the memories that run it within the cycle cap
task automatic random_run(input int number, input bit via_jtag, input bit wild_delays = 1'b0);
  logic [NUM_MEMS-1:0] enables;
  bit                  faulty;
  bit                  consistent;
  string               label;
  int                  index_wrap;

  if (!$value$plusargs("INDEX_WRAP=%d", index_wrap)) index_wrap = 0;

  // Program and memories within the cycle cap
  enables = '0;
  for (int tries = 0; tries < 40 && enables == '0; tries++) begin
    faulty     = $urandom_range(4) != 0;
    consistent = $urandom_range(1);
    random_program(via_jtag ? 5 : (tries < 20 ? 12 : 5), !faulty, $urandom_range(2) == 0);
    if (consistent) make_consistent();
    if (wild_delays) make_wild_delays();
    if (!index_wrap) avoid_index_wrap();
    model_setup(0);
    if (cmb_model_check_program() != 0) begin
      print_program("generator");
      fail("model refuses a generated program");
      return;
    end
    enables = ($urandom_range(3) == 0) ? NUM_MEMS'({$urandom, $urandom}) : ALL_MEMS;
    for (int m = 0; m < NUM_MEMS; m++) begin
      longint cost;
      cost = longint'(cmb_model_op_count(m)) + delay_cycles(m);
      if (cost > random_cycle_cap) enables[m] = 1'b0;

      // The model predicts every memory, enabled or not, so no stream may be huge
      if (cost > 16 * random_cycle_cap) begin
        enables = '0;
        break;
      end
    end
  end
  if (enables == '0) begin
    fail("no program within the cycle cap in 40 tries");
    return;
  end
  label = $sformatf("program %0d (", number);
  if (via_jtag) label = {label, "JTAG"};
  else label = {label, "APB"};
  if (consistent) label = {label, ", consistent"};
  program_run(label, enables, faulty, via_jtag);
endtask

// The program in program_elems on the given memories: budget, faults and
// diagnosis mode drawn, then set-up, START, drain, results and records
task automatic program_run(input string label, input logic [NUM_MEMS-1:0] enables, input bit faulty,
                           input bit via_jtag);
  logic [31:0] status;
  logic [31:0] error;
  logic [31:0] sessions;
  diag_mode_e  mode;
  int          budget;
  int          heaviest;
  int          total_weight;
  longint      cost [NUM_MEMS];
  longint      limit;
  longint      longest;
  longint      sum;
  int          records;
  bit          retention;
  bit          lazy;
  bit          pause;
  bit          abort;
  longint      after;
  string       what;

  model_setup(0);
  for (int m = 0; m < NUM_MEMS; m++) cost[m] = longint'(cmb_model_op_count(m)) + delay_cycles(m);

  // Budget from the heaviest enabled type up, or all of it. A tight budget
  // runs the memories one after another, so it is drawn only where their
  // cycles together stay within the cap.
  heaviest     = 0;
  total_weight = 0;
  longest      = 0;
  sum          = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!enables[m]) continue;
    total_weight += int'(MEM_TYPES[type_of(m)].weight);
    if (int'(MEM_TYPES[type_of(m)].weight) > heaviest) heaviest = int'(MEM_TYPES[type_of(m)].weight);
    sum += cost[m];
    if (cost[m] > longest) longest = cost[m];
  end
  budget = 16'hFFFF;
  if ($urandom_range(3) == 0 && heaviest > 0 && sum <= random_cycle_cap) begin
    budget = $urandom_range(heaviest, total_weight);
  end

  // Faults, then the diagnosis mode: retention faults only where the log cannot fill
  session_fault_kinds = '0;
  if (faulty) random_fault_list(enables, budget);
  else random_faults.delete();
  random_model(enables, budget);
  foreach (random_faults[i]) session_fault_kinds[random_faults[i].mem][random_faults[i].kind] = 1'b1;
  mode = diag_mode_e'($urandom_range(3));
  records   = 0;
  retention = 1'b0;
  foreach (random_faults[i]) retention |= random_faults[i].kind == FAULT_RETENTION;
  for (int m = 0; m < NUM_MEMS; m++) if (enables[m]) records += cmb_model_fail_read_count(m);
  if (mode == DIAG_FULL_LOG && (records > 400 || (retention && records > 24))) mode = DIAG_FIRST_FAIL;

  // With many records the host may wait for the log to fill before it reads,
  // so that the holds land wherever the program happens to be
  lazy = mode == DIAG_FULL_LOG && records >= 40 && !retention && $urandom_range(1);

  // A PAUSE and RESUME at a random point, where the log cannot fill and no
  // retention threshold can be crossed by the wait
  pause = !retention && mode != DIAG_FULL_LOG && $urandom_range(2) == 0;

  // Or an ABORT at a random point of a full-log run, after which every op
  // stream is a prefix of the model's and every failing read seen has its record
  abort = !lazy && mode == DIAG_FULL_LOG && $urandom_range(2) == 0;

  what = $sformatf("%s, %0d faults, mode %0d%s, budget %0d, enables %b)", label, random_faults.size(),
                   mode, pick(lazy, " read when full", pick(pause, " paused once", pick(abort, " aborted", ""))), budget,
                   enables);
  print_program(what);
  foreach (random_faults[i]) begin
    $display("  fault mem %0d kind %0d seed %0d%s", random_faults[i].mem, random_faults[i].kind,
             random_faults[i].seed,
             pick(random_faults[i].kind == FAULT_RETENTION,
                  $sformatf(" addr %0d bit %0d value %0d after %0d cycles", random_faults[i].addr,
                            random_faults[i].bit_index, random_faults[i].value,
                            random_faults[i].param), ""));
  end

  // Host set-up, the program by the chosen master
  func_random  = !faulty && $urandom_range(1);
  apb.idle_max = $urandom_range(4);
  predict_and_arm(enables, 1'b1);
  use_jtag = via_jtag;
  host_setup(0, enables, budget);
  use_jtag = 1'b0;
  budget_shadow = budget;
  if (via_jtag) begin
    for (int e = 0; e < program_length; e++) begin
      for (int w = 0; w < ELEM_WORDS; w++) begin
        reg_expect(REG_PROG_RAM + 12'(16 * e + 4 * w), program_word(e, w), '1,
                   $sformatf("%s: PROG_RAM[%0d][%0d] by APB", what, e, w));
      end
    end
  end
  set_diag_mode(mode);
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  budget_peak = 0;
  reg_write(REG_CTRL, CMD_START);

  // A refusal would show here, long before the drain gives up
  repeat (100) @(posedge clk);
  reg_read(REG_ERROR, error);
  if (error !== '0) begin
    fail($sformatf("%s: START of a legal program set ERROR %h", what, error));
    clear_irq();
    return;
  end

  limit = 4 * (budget == 16'hFFFF ? longest : sum) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) if (enables[m]) limit += 2500 * cmb_model_fail_read_count(m);
  after = $urandom_range(int'(budget == 16'hFFFF ? longest : sum));
  if (pause) begin
    fork
      pause_once(after, limit, what);
      diag_drain(limit, 1'b0, what);
    join
  end else if (abort) begin
    fork
      abort_once(after, what);
      diag_drain(limit, 1'b0, what);
    join
  end else begin
    diag_drain(limit, lazy && $urandom_range(1), what, lazy, $urandom_range(20, 60));
  end

  // An ABORT that found the test done has no effect, and the run is checked whole
  reg_read(REG_STATUS, status);
  if (abort && status[ST_ABORTED] === 1'b1) begin
    check_results(enables, 1'b1, what);
    diag_compare_prefix(enables, what);
  end else begin
    check_results(enables, 1'b0, what);
    diag_compare(enables, mode, what);
    reg_read(REG_SESSIONS, sessions);
    if (int'(sessions) != cmb_model_sessions()) begin
      fail($sformatf("%s: SESSIONS %0d, model %0d", what, sessions, cmb_model_sessions()));
    end
  end
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  reg_read(REG_STATUS, status);
  if (status[ST_LOG_FULL] !== 1'b0) fail($sformatf("%s: LOG_FULL left set at the end", what));
  clear_irq();
  func_random = 1'b0;
endtask

// The test's own generator starts from +seed, so that runs on one compile differ
task automatic test_program_random(input int seed);
  int programs;
  void'($urandom(seed));
  power_up();
  if (!$value$plusargs("PROGRAMS=%d", programs)) programs = 4;
  if (!$value$plusargs("CYCLE_CAP=%d", random_cycle_cap)) random_cycle_cap = 12000;
  for (int number = 0; number < programs; number++) begin
    random_run(number, number == 0);
    random_refusal(number);
  end
endtask

// Delay elements with every march field at a value that a march element may
// not hold
task automatic test_program_delay_fields(input int seed);
  void'($urandom(seed));
  power_up();
  if (!$value$plusargs("CYCLE_CAP=%d", random_cycle_cap)) random_cycle_cap = 12000;
  for (int number = 0; number < 3; number++) random_run(number, 1'b0, 1'b1);
endtask
