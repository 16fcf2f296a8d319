// Transparent collar: the built-in transparent programs and a program of P sources and patterns
// other than solid on random content, as a context drives them, and the restore pass after an
// ABORT at each kind of place
module tb_collar_tran #(
    parameter int unsigned TYPE = cmb_pkg::TYPE_TG
);
  import cmb_pkg::*;

  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam int unsigned DEPTH = MT.depth;
  localparam int unsigned WIDTH = MT.width;
  localparam int unsigned LATENCY = MT.latency;
  localparam int unsigned GAP = write_gap(TYPE);
  localparam logic [WIDTH-1:0] POLY = WIDTH'(sig_poly(TYPE));
  localparam logic [WIDTH-1:0] SEED = WIDTH'(sig_seed(TYPE));

  // Edges from an op at the collar input to the edge that samples it at the pins
  localparam int unsigned INPUT_TO_PINS = 3;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned MAX_REPORTS = 10;
  localparam logic [SESSION_W-1:0] SESSION = 10'd9;

  typedef struct {
    order_e      order;
    logic        signature;
    int unsigned op_count;
    logic [7:0]  writes;
    src_e        sources[8];
    bg_set_e     set;
    int unsigned index;
    logic        in_loop;
    int unsigned iteration;
    // Steps issued, fewer in a pass cut short by an ABORT
    int unsigned steps;
    // Restore pass: descriptor of the pass it follows, reads marked below this step
    logic        restore;
    int unsigned marked;
  } element_t;

  // One cycle of the stream at the collar input
  typedef struct {
    op_word_t op;
    logic     desc_valid;
    desc_t    desc;
    int       element;
    // Sample the restore flag here, once the aborted pass has settled
    logic     sample;
  } slot_t;

  typedef struct {
    int unsigned      due;
    int               element;
    logic [WIDTH-1:0] pattern;
  } lead_t;

  typedef struct {
    int unsigned      due;
    logic [WIDTH-1:0] pattern;
    logic             restore;
  } write_t;

  logic        clk;
  logic        rst_n;
  logic        test_mode;
  int unsigned cycle;
  int          errors;

  cmb_op_if op_bus ();
  cmb_mem_if func_bus ();
  cmb_mem_if mem_bus ();
  cmb_fail_if fail_bus ();

  element_t    program_elements[$];
  slot_t       stream          [$];
  lead_t       leads           [$];
  write_t      writes_due      [$];
  fail_entry_t entries         [$];
  logic [WIDTH-1:0] lead_words[$];
  int lead_elements[$];
  logic need_expected;
  logic need_seen;
  logic ecc_log_on;
  logic quiet_pins = 1'b0;

  cmb_collar #(
      .TYPE(TYPE)
  ) u_collar (
      .clk         (clk),
      .rst_n       (rst_n),
      .op          (op_bus.collar),
      .func        (func_bus.slave),
      .mem         (mem_bus.master),
      .fail        (fail_bus.collar),
      .test_mode   (test_mode),
      .mem_req     (),
      .mem_grant   (1'b0),
      .chain_update(1'b0),
      .chain_value ('0),
      .repair_value()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  assign func_bus.rd_en      = 1'b0;
  assign func_bus.rd_addr    = '0;
  assign func_bus.wr_en      = 1'b0;
  assign func_bus.wr_addr    = '0;
  assign func_bus.wr_data    = '0;
  assign func_bus.wr_mask    = '0;
  assign func_bus.rep_row_en = '0;
  assign func_bus.rep_row    = '0;
  assign func_bus.rep_col_en = '0;
  assign func_bus.rep_col_io = '0;

  assign op_bus.transparent  = 1'b1;
  assign op_bus.infield      = 1'b0;
  assign op_bus.grant_expire = 1'b0;
  assign op_bus.golden       = 1'b0;

  // Macro model, read before write in a cycle. A stuck bit reads its value at one word.
  logic [WIDTH-1:0] storage  [DEPTH];
  logic [WIDTH-1:0] start    [DEPTH];
  logic [WIDTH-1:0] read_pipe[LATENCY];
  logic             stuck_on;
  int unsigned      stuck_addr;
  int unsigned      stuck_bit;
  logic             stuck_value;

  always @(posedge clk) begin
    logic [WIDTH-1:0] data;
    for (int stage = int'(LATENCY) - 1; stage > 0; stage--) read_pipe[stage] <= read_pipe[stage-1];
    data = 'x;
    if (mem_bus.rd_en === 1'b1 && mem_bus.rd_addr < DEPTH) begin
      data = storage[mem_bus.rd_addr];
      if (stuck_on && int'(mem_bus.rd_addr) == stuck_addr) data[stuck_bit] = stuck_value;
    end
    read_pipe[0] <= data;
    if (mem_bus.wr_en === 1'b1 && mem_bus.wr_addr < DEPTH) begin
      storage[mem_bus.wr_addr] <= mem_bus.wr_data[WIDTH-1:0];
    end
  end

  assign mem_bus.rd_data = {{(DATA_W - WIDTH) {1'b0}}, read_pipe[LATENCY-1]};

  // Lead reads at their return, the fail queue, and the watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $finish;
    end
    if (leads.size() != 0 && leads[0].due + LATENCY == cycle) begin
      lead_t lead;
      lead = leads.pop_front();
      lead_words.push_back(mem_bus.rd_data[WIDTH-1:0] ^ lead.pattern);
      lead_elements.push_back(lead.element);
    end
    // A write drives the word's content XOR the pattern of its own source, every byte enabled,
    // and a restore write the content itself
    if (writes_due.size() != 0 && writes_due[0].due == cycle) begin
      write_t write;
      write = writes_due.pop_front();
      if (mem_bus.wr_en !== 1'b1) begin
        report($sformatf("cycle %0d: no write at the pins", cycle));
      end else if (!stuck_on && mem_bus.wr_data[WIDTH-1:0] !== (start[mem_bus.wr_addr] ^ write.pattern)) begin
        report($sformatf("cycle %0d: %swrite of word %0d is %h, expected %h", cycle,
                         write.restore ? "restore " : "", mem_bus.wr_addr,
                         mem_bus.wr_data[WIDTH-1:0], start[mem_bus.wr_addr] ^ write.pattern));
      end
    end else if (rst_n && test_mode && mem_bus.wr_en === 1'b1) begin
      report($sformatf("cycle %0d: write at the pins out of turn", cycle));
    end
    if (quiet_pins && test_mode && mem_bus.rd_en === 1'b1) begin
      report($sformatf("cycle %0d: read in a restore pass that the collar does not need", cycle));
    end
    if (rst_n && fail_bus.valid) entries.push_back(fail_bus.entry);
  end

  assign fail_bus.pop = fail_bus.valid;

  function automatic void report(input string message);
    if (errors < MAX_REPORTS) $error("%s", message);
    errors++;
  endfunction

  // Background of the specification's table for sets 0 and 4 to 9, whose patterns depend on
  // the bit index only
  function automatic logic [WIDTH-1:0] background(input bg_set_e set, input int unsigned index,
                                                  input src_e src);
    logic [WIDTH-1:0] bits;
    int unsigned      j;
    j = (src == SRC_P || src == SRC_NP) ? ((index > 0) ? index - 1 : 0) : index;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      case (set)
        BG_UCFST, BG_UCFDST: bits[i] = (j > 0 && j <= 31) ? 1'((i >> (j - 1)) & 1) : 1'b0;
        BG_RCFST:            bits[i] = (j == 1) && (i % 2 == 1);
        BG_CRCFST:           bits[i] = (j == 1 && i % 3 == 2) || (j == 2 && i % 3 == 0)
                                       || (j == 3 && i % 3 != 1);
        BG_CCFST:            bits[i] = (j > 0) && (i == j - 1);
        BG_CRCFDST:          bits[i] = (j == 1 && i % 3 == 2) || (j == 2 && i % 3 == 1)
                                       || (j == 3 && i % 3 != 0);
        default:             bits[i] = 1'b0;
      endcase
    end
    return (src == SRC_ND || src == SRC_NP) ? ~bits : bits;
  endfunction

  // Level of an element's pass as the collar works it out
  function automatic int unsigned level_of(input element_t el);
    return el.in_loop ? el.iteration + el.index : el.index;
  endfunction

  // Element with ops given as one letter pair each: rD, rN (not D), rP, rQ (not P), and w the same
  function automatic element_t element(input order_e order, input logic signature,
                                       input string ops, input bg_set_e set = BG_SOLID,
                                       input int unsigned index = 0);
    element_t result;
    result.order     = order;
    result.signature = signature;
    result.op_count  = ops.len() / 2;
    result.writes    = '0;
    result.set       = set;
    result.index     = index;
    result.in_loop   = 1'b0;
    result.iteration = 0;
    result.steps     = DEPTH;
    result.restore   = 1'b0;
    result.marked    = 0;
    for (int op = 0; op < 8; op++) begin
      result.sources[op] = SRC_D;
      if (op < int'(result.op_count)) begin
        result.writes[op] = ops[2*op] == "w";
        case (ops[2*op+1])
          "N": result.sources[op] = SRC_ND;
          "P": result.sources[op] = SRC_P;
          "Q": result.sources[op] = SRC_NP;
          default: result.sources[op] = SRC_D;
        endcase
      end
    end
    return result;
  endfunction

  // Selects 12 to 14, and 15 for a program of P sources and fixed levels of sets 4 to 9
  task automatic build_program(input int select);
    program_elements.delete();
    program_elements.push_back(element(ORDER_UP, 1'b1, "rD"));
    program_elements.push_back(element(ORDER_DOWN, 1'b1, "rD"));
    case (select)
      13: begin
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rDwN"));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rNwDrDwN"));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rNwD"));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rDwNrNwD"));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rD"));
      end
      15: begin
        program_elements.push_back(element(ORDER_UP, 1'b0, "rPwD", BG_UCFST, 1));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rPwNrN", BG_UCFST, 2));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rNwQrQ", BG_UCFST, 2));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rNwQ", BG_UCFST, 1));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rNwD"));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rPwN", BG_CRCFST, 1));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rQwDrD", BG_CRCFST, 2));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rPwD", BG_CRCFST, 3));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rPwDrD", BG_CRCFST, 4));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rPwN", BG_CCFST, 1));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rQwP", BG_CCFST, 2));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rDwPrP", BG_CCFST, 1));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rPwN", BG_RCFST, 1));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rQwD", BG_RCFST, 2));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rPwD", BG_CRCFDST, 1));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rDwQrQ", BG_CRCFDST, 1));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rNwD"));
      end
      default: begin
        program_elements.push_back(element(ORDER_UP, 1'b0, "rDwNrN"));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rNwDrD"));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rDwN"));
        program_elements.push_back(element(ORDER_DOWN, 1'b0, "rNwD"));
        program_elements.push_back(element(ORDER_UP, 1'b0, "rD"));
        // Select 14's uCFst loop, which sub-array types sit out
        if (select == 14 && MT.org != ORG_SUBARRAY) begin
          for (int unsigned i = 0; i < clog2_of(WIDTH) + 1; i++) begin
            element_t el;
            el           = element(ORDER_UP, 1'b0, "rPwNrNwDrD", BG_UCFST, 1);
            el.in_loop   = 1'b1;
            el.iteration = i;
            program_elements.push_back(el);
          end
        end
      end
    endcase
  endtask

  // Cut the program short as an ABORT would at step `stop` of element `at`, and append the
  // restore pass the context would send: the descriptor of the last pass that issued, its order
  // when that pass writes, and the reads of the written steps marked
  task automatic abort_program(input int at, input int unsigned stop);
    element_t last;
    element_t restore;
    int       reference;
    while (program_elements.size() > at + 1) void'(program_elements.pop_back());
    program_elements[at].steps = stop;
    if (stop == 0) void'(program_elements.pop_back());
    reference                   = program_elements.size() - 1;
    last                        = program_elements[reference];
    restore                     = last;
    restore.signature           = 1'b0;
    restore.op_count            = 2;
    restore.writes              = 8'b0000_0010;
    restore.sources             = '{default: SRC_D};
    restore.steps               = DEPTH;
    restore.restore             = 1'b1;
    restore.marked              = (last.writes != '0 && last.steps < DEPTH) ? last.steps : 0;
    if (stop == 0 || last.writes == '0) restore.order = ORDER_UP;
    program_elements.push_back(restore);
  endtask

  // The stream as a context issues it: each pass's descriptor in the cycle after the previous
  // pass's first op, passes back to back, and G idle cycles before the element's first write op
  // at each word. A restore pass waits for the collar's flag to settle.
  task automatic build_stream();
    slot_t idle;
    int    first_slot[$];
    idle = '{op: '0, desc_valid: 1'b0, desc: '0, element: -1, sample: 1'b0};
    stream.delete();
    repeat (2) stream.push_back(idle);
    foreach (program_elements[index]) begin
      element_t el;
      desc_t    desc;
      int       first_write;
      el          = program_elements[index];
      desc        = desc_of(index);
      first_write = -1;
      for (int op = int'(el.op_count) - 1; op >= 0; op--) if (el.writes[op]) first_write = op;
      if (index == 0) begin
        stream[0].desc_valid = 1'b1;
        stream[0].desc       = desc;
      end
      if (el.restore) begin
        repeat (8) stream.push_back(idle);
        stream[stream.size()-1].sample = 1'b1;
      end
      for (int unsigned step = 0; step < el.steps; step++) begin
        for (int op = 0; op < int'(el.op_count); op++) begin
          slot_t slot;
          if (op == first_write) repeat (GAP) stream.push_back(idle);
          slot             = idle;
          slot.op.valid    = 1'b1;
          slot.op.first    = (step == 0 && op == 0);
          slot.op.lead     = (op == 0);
          slot.op.last     = (op == int'(el.op_count) - 1);
          slot.op.write    = el.writes[op];
          slot.op.src      = el.sources[op];
          slot.op.op_index = 3'(op);
          slot.op.written  = el.restore && op == 0 && step < el.marked;
          slot.element     = index;
          if (slot.op.first) first_slot.push_back(stream.size());
          stream.push_back(slot);
        end
      end
    end
    repeat (LATENCY + 12) stream.push_back(idle);
    for (int index = 1; index < program_elements.size(); index++) begin
      stream[first_slot[index-1]+1].desc_valid = 1'b1;
      stream[first_slot[index-1]+1].desc       = desc_of(index);
    end
  endtask

  function automatic desc_t desc_of(input int index);
    element_t el;
    desc_t    desc;
    el              = program_elements[index];
    desc            = '0;
    desc.elem_index = ELEM_IDX_W'(index);
    desc.order      = el.order;
    desc.walk       = WALK_FAST_COL;
    desc.bg_set     = el.set;
    desc.bg_mode    = el.in_loop ? BGM_LOOP : BGM_FIXED;
    desc.bg_index   = BG_INDEX_W'(el.index);
    desc.in_loop    = el.in_loop;
    desc.iteration  = ITER_W'(el.iteration);
    desc.loop_mode  = el.in_loop ? LOOP_LOG2B : LOOP_FIXED;
    desc.loop_count = el.in_loop ? 8'd1 : 8'd0;
    desc.intra      = el.in_loop ? INTRA_UNRESTRICTED : INTRA_ALL;
    desc.signature  = el.signature;
    desc.restore    = el.restore;
    return desc;
  endfunction

  // A restore read needs no reference here: a wrong capture shows as a word not put back
  task automatic play();
    logic need;
    leads.delete();
    writes_due.delete();
    lead_words.delete();
    lead_elements.delete();
    need = 1'b1;
    @(posedge clk);
    op_bus.test_en <= 1'b1;
    foreach (stream[index]) begin
      slot_t    slot;
      element_t el;
      slot = stream[index];
      if (slot.sample) begin
        need = 1'b0;
        foreach (storage[address]) if (storage[address] !== start[address]) need = 1'b1;
        need_expected = need;
        need_seen     = op_bus.restore_need;
        quiet_pins    = !need;
        op_bus.aborting <= 1'b1;
      end
      op_bus.op         <= slot.op;
      op_bus.desc_valid <= slot.desc_valid;
      op_bus.desc       <= slot.desc;
      if (slot.op.valid) begin
        el = program_elements[slot.element];
        if (slot.op.lead && !el.restore) begin
          leads.push_back('{due: cycle + INPUT_TO_PINS, element: slot.element,
                            pattern: background(el.set, level_of(el), slot.op.src)});
        end
        if (slot.op.write && (need || !el.restore)) begin
          writes_due.push_back('{due: cycle + INPUT_TO_PINS, restore: el.restore,
                                 pattern: el.restore ? '0 : background(el.set, level_of(el),
                                                                       slot.op.src)});
        end
      end
      @(posedge clk);
      if (index + LATENCY + 12 == stream.size()) op_bus.test_en <= 1'b0;
    end
    op_bus.op <= '0;
    repeat (LATENCY + 12) @(posedge clk);
    op_bus.aborting <= 1'b0;
    quiet_pins = 1'b0;
  endtask

  // Signature registers of the specification, fed from the lead reads seen at the pins
  function automatic logic [WIDTH-1:0] compress(input logic [WIDTH-1:0] signature,
                                                input logic [WIDTH-1:0] data);
    return {signature[WIDTH-2:0], 1'b0} ^ (signature[WIDTH-1] ? POLY : '0) ^ data;
  endfunction

  task automatic expected_records(output fail_entry_t records[$]);
    logic [WIDTH-1:0] up;
    logic [WIDTH-1:0] down;
    int               position;
    records.delete();
    position = 0;
    up       = SEED;
    down     = SEED;
    foreach (program_elements[index]) begin
      logic [WIDTH-1:0] signature;
      logic [     31:0] diff;
      signature = SEED;
      for (int unsigned step = 0; step < DEPTH; step++) begin
        if (lead_elements[position] != index) report($sformatf("lead %0d out of place", position));
        signature = compress(signature, lead_words[position]);
        position++;
      end
      if (program_elements[index].signature) begin
        if (program_elements[index].order == ORDER_DOWN) down = signature;
        else up = signature;
      end else begin
        diff = 32'(signature ^ ((program_elements[index].order == ORDER_DOWN) ? down : up));
        if (diff != 0) begin
          fail_entry_t record;
          record                   = '0;
          record.session           = SESSION;
          record.addr              = diff[12:0];
          record.elem              = ELEM_IDX_W'(index);
          record.paired            = 1'b1;
          record.syndrome.low_bit  = diff[20:13];
          record.syndrome.high_bit = diff[28:21];
          record.syndrome.count    = {1'b0, diff[31:29]};
          records.push_back(record);
        end
      end
    end
  endtask

  task automatic run(input string what, input int select, input diag_mode_e mode,
                     input logic stuck);
    fail_entry_t expected[$];
    fail_entry_t signatures[$];
    int          reads_logged;

    fail_bus.diag_mode = mode;
    fail_bus.ecc_log   = ecc_log_on;
    stuck_on           = stuck;
    foreach (storage[address]) begin
      storage[address] = WIDTH'($urandom());
      start[address]   = storage[address];
    end
    entries.delete();
    @(posedge clk);
    op_bus.clear <= 1'b1;
    @(posedge clk);
    op_bus.clear <= 1'b0;
    repeat (2) @(posedge clk);

    build_program(select);
    build_stream();
    play();

    if (leads.size() != 0) report($sformatf("%s: %0d lead reads not seen", what, leads.size()));
    if (op_bus.busy) report($sformatf("%s: still busy", what));
    expected_records(expected);
    reads_logged = 0;
    signatures.delete();

    // A signature record follows the records of its element's reads and precedes later ones
    foreach (entries[index]) begin
      if (entries[index].paired) begin
        signatures.push_back(entries[index]);
        for (int other = 0; other < entries.size(); other++) begin
          if (!entries[other].paired && ((other < index) ?
              entries[other].elem > entries[index].elem :
              entries[other].elem <= entries[index].elem)) begin
            report($sformatf("%s: read record of element %0d on the wrong side of element %0d's signature record",
                             what, entries[other].elem, entries[index].elem));
          end
        end
      end else begin
        reads_logged++;
      end
    end
    if (mode == DIAG_GONOGO) begin
      if (entries.size() != 0) report($sformatf("%s: records in go/no-go mode", what));
    end else if (signatures.size() != expected.size()) begin
      report($sformatf("%s: %0d signature records, expected %0d", what, signatures.size(),
                       expected.size()));
    end else begin
      foreach (expected[index]) begin
        if (signatures[index] != expected[index]) begin
          report($sformatf("%s: signature record %0d is %h, expected %h", what, index,
                           signatures[index], expected[index]));
        end
      end
    end

    if (!stuck) begin
      if (entries.size() != 0 || op_bus.fail || op_bus.result.col_fail != '0) begin
        report($sformatf("%s: good memory gave %0d records, fail %b", what, entries.size(),
                         op_bus.fail));
      end
      foreach (storage[address]) begin
        if (storage[address] !== start[address]) begin
          report($sformatf("%s: word %0d is %h after the run, %h before", what, address,
                           storage[address], start[address]));
        end
      end
    end else begin
      if (!op_bus.fail || expected.size() == 0) begin
        report($sformatf("%s: stuck bit gave fail %b and %0d signature mismatches", what,
                         op_bus.fail, expected.size()));
      end
      if (mode == DIAG_FIRST_FAIL && reads_logged != 1) begin
        report($sformatf("%s: %0d read records in first-fail mode", what, reads_logged));
      end
      if (mode == DIAG_FULL_LOG && reads_logged == 0) report($sformatf("%s: no read record", what));
    end
    if (has_ecc(TYPE)) check_ecc(what, mode, stuck, reads_logged);
    $display("%s: %0d read records, %0d signature records", what, reads_logged,
             signatures.size());
  endtask

  // A stuck bit fails one bit of one codeword, so every failing compared read is correctable, and
  // in full-log mode each one has its record
  task automatic check_ecc(input string what, input diag_mode_e mode, input logic stuck,
                           input int reads_logged);
    ecc_count_t  counts;
    int unsigned word;
    int unsigned position;
    logic [19:0] field;
    syndrome_t   syndrome;
    counts = op_bus.result.ecc;
    if (counts.due != 0 || counts.mis != 0 || counts.und != 0 || (counts.ce != 0) != stuck
        || (stuck && mode == DIAG_FULL_LOG && counts.ce != 16'(reads_logged))) begin
      report($sformatf("%s: ECC counters %0d %0d %0d %0d after %0d read records", what, counts.ce,
                       counts.due, counts.mis, counts.und, reads_logged));
    end
    if (!ecc_log_on || !stuck) return;
    word     = stuck_bit / MT.ecc_n;
    position = stuck_bit % MT.ecc_n;
    field    = '0;
    field[10*word+:10] = {2'(ECC_CE), ecc_column(ecc_r(TYPE), MT.ecc_k, position)};
    syndrome = '{low_bit: field[7:0], high_bit: field[15:8], count: field[19:16]};
    foreach (entries[index]) begin
      if (!entries[index].paired && entries[index].syndrome !== syndrome) begin
        report($sformatf("%s: record field %h, expected %h for bit %0d", what,
                         entries[index].syndrome, syndrome, stuck_bit));
      end
    end
  endtask

  // ABORT at step `stop` of element `at` (0 for the gap before it) and the restore pass
  task automatic run_abort(input int select, input int at, input int unsigned stop);
    string what;
    what = $sformatf("select %0d, abort at element %0d step %0d", select, at, stop);
    fail_bus.diag_mode = DIAG_FULL_LOG;
    fail_bus.ecc_log   = 1'b0;
    stuck_on           = 1'b0;
    foreach (storage[address]) begin
      storage[address] = WIDTH'($urandom());
      start[address]   = storage[address];
    end
    entries.delete();
    @(posedge clk);
    op_bus.clear <= 1'b1;
    @(posedge clk);
    op_bus.clear <= 1'b0;
    repeat (2) @(posedge clk);

    build_program(select);
    if (at >= program_elements.size()) begin
      report($sformatf("%s: program has %0d elements", what, program_elements.size()));
      return;
    end
    abort_program(at, stop);
    build_stream();
    play();

    if (leads.size() != 0 || writes_due.size() != 0) begin
      report($sformatf("%s: %0d lead reads and %0d writes not seen", what, leads.size(),
                       writes_due.size()));
    end
    if (need_seen !== need_expected) begin
      report($sformatf("%s: restore flag %b, words %s", what, need_seen,
                       need_expected ? "moved" : "all at their content"));
    end
    if (entries.size() != 0 || op_bus.fail || op_bus.result.col_fail != '0) begin
      report($sformatf("%s: %0d records, fail %b", what, entries.size(), op_bus.fail));
    end
    if (op_bus.restore_need) report($sformatf("%s: restore flag still set", what));
    foreach (storage[address]) begin
      if (storage[address] !== start[address]) begin
        report($sformatf("%s: word %0d is %h after the restore, %h before the run", what, address,
                         storage[address], start[address]));
      end
    end
    $display("%s: restore %s", what, need_expected ? "run" : "sat out");
  endtask

  initial begin
    int seed;
    errors               = 0;
    cycle                = 0;
    stuck_on             = 1'b0;
    stuck_addr           = 0;
    stuck_bit            = 0;
    stuck_value          = 1'b0;
    rst_n                = 1'b0;
    op_bus.op            = '0;
    op_bus.desc          = '0;
    op_bus.desc_valid    = 1'b0;
    op_bus.test_en       = 1'b0;
    op_bus.session       = SESSION;
    op_bus.clear         = 1'b0;
    op_bus.aborting      = 1'b0;
    op_bus.repair_mode   = 1'b0;
    op_bus.max_passes    = '0;
    fail_bus.diag_mode   = DIAG_FULL_LOG;
    fail_bus.ecc_log     = 1'b0;
    ecc_log_on           = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    run("select 12, good", 12, DIAG_FULL_LOG, 1'b0);
    run("select 13, good", 13, DIAG_FULL_LOG, 1'b0);
    run("select 14, good", 14, DIAG_FULL_LOG, 1'b0);
    run("patterns, good", 15, DIAG_FULL_LOG, 1'b0);

    // ABORT inside a writing pass, at its last step, between passes, in a read-only pass, and in
    // each iteration of select 14's loop
    run_abort(12, 2, 1);
    run_abort(12, 3, DEPTH / 2);
    run_abort(12, 5, DEPTH);
    run_abort(12, 6, DEPTH / 3);
    run_abort(13, 4, 0);
    run_abort(13, 5, DEPTH - 1);
    if (MT.org != ORG_SUBARRAY) begin
      for (int i = 0; i <= int'(clog2_of(WIDTH)); i++) begin
        run_abort(14, 7 + i, (i == int'(clog2_of(WIDTH))) ? DEPTH : 1 + i * (DEPTH / 5));
      end
      run_abort(14, 8, 0);
      run_abort(14, 7 + int'(clog2_of(WIDTH)), 0);
    end
    run_abort(14, 6, DEPTH / 2);
    for (int at = 2; at < 19; at++) begin
      run_abort(15, at, (at % 4 == 0) ? 0 : 1 + (at * 5) % DEPTH);
    end

    stuck_addr  = $urandom_range(DEPTH - 1);
    stuck_bit   = $urandom_range(WIDTH - 1);
    stuck_value = 1'($urandom());
    run("select 12, stuck bit, full log", 12, DIAG_FULL_LOG, 1'b1);
    run("select 13, stuck bit, full log", 13, DIAG_FULL_LOG, 1'b1);
    run("select 12, stuck bit, first fail", 12, DIAG_FIRST_FAIL, 1'b1);
    run("select 13, stuck bit, go/no-go", 13, DIAG_GONOGO, 1'b1);
    run("select 14, stuck bit, full log", 14, DIAG_FULL_LOG, 1'b1);
    run("patterns, stuck bit, full log", 15, DIAG_FULL_LOG, 1'b1);
    if (has_ecc(TYPE)) begin
      ecc_log_on = 1'b1;
      run("select 12, stuck bit, full log, ECC_LOG", 12, DIAG_FULL_LOG, 1'b1);
      run("select 14, stuck bit, first fail, ECC_LOG", 14, DIAG_FIRST_FAIL, 1'b1);
      ecc_log_on = 1'b0;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
