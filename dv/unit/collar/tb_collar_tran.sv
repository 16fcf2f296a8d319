// Transparent collar: both built-in transparent programs on random content, as a context drives them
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
    logic [3:0]  writes;
    logic [3:0]  inverts;
  } element_t;

  // One cycle of the stream at the collar input
  typedef struct {
    op_word_t op;
    logic     desc_valid;
    desc_t    desc;
    int       element;
  } slot_t;

  typedef struct {
    int unsigned due;
    int          element;
    logic        invert;
  } lead_t;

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
  fail_entry_t entries         [$];
  logic [WIDTH-1:0] lead_words[$];
  int lead_elements[$];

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
      lead_words.push_back(mem_bus.rd_data[WIDTH-1:0] ^ {WIDTH{lead.invert}});
      lead_elements.push_back(lead.element);
    end
    if (rst_n && fail_bus.valid) entries.push_back(fail_bus.entry);
  end

  assign fail_bus.pop = fail_bus.valid;

  function automatic void report(input string message);
    if (errors < MAX_REPORTS) $error("%s", message);
    errors++;
  endfunction

  // Programs of selects 12 and 13; bit k of writes and inverts is op k
  function automatic element_t element(input order_e order, input logic signature,
                                       input int unsigned op_count, input logic [3:0] writes,
                                       input logic [3:0] inverts);
    element_t result;
    result.order     = order;
    result.signature = signature;
    result.op_count  = op_count;
    result.writes    = writes;
    result.inverts   = inverts;
    return result;
  endfunction

  task automatic build_program(input int select);
    program_elements.delete();
    program_elements.push_back(element(ORDER_UP, 1'b1, 1, 4'b0000, 4'b0000));
    program_elements.push_back(element(ORDER_DOWN, 1'b1, 1, 4'b0000, 4'b0000));
    if (select == 12) begin
      program_elements.push_back(element(ORDER_UP, 1'b0, 3, 4'b0010, 4'b0110));
      program_elements.push_back(element(ORDER_UP, 1'b0, 3, 4'b0010, 4'b0001));
      program_elements.push_back(element(ORDER_DOWN, 1'b0, 3, 4'b0010, 4'b0110));
      program_elements.push_back(element(ORDER_DOWN, 1'b0, 3, 4'b0010, 4'b0001));
    end else begin
      program_elements.push_back(element(ORDER_DOWN, 1'b0, 2, 4'b0010, 4'b0010));
      program_elements.push_back(element(ORDER_UP, 1'b0, 4, 4'b1010, 4'b1001));
      program_elements.push_back(element(ORDER_UP, 1'b0, 2, 4'b0010, 4'b0001));
      program_elements.push_back(element(ORDER_UP, 1'b0, 4, 4'b1010, 4'b0110));
    end
    program_elements.push_back(element(ORDER_UP, 1'b0, 1, 4'b0000, 4'b0000));
  endtask

  // The stream as a context issues it: each pass's descriptor in the cycle after the previous
  // pass's first op, passes back to back, and G idle cycles before the element's first write op
  // at each word
  task automatic build_stream();
    slot_t idle;
    int    first_slot[$];
    idle = '{op: '0, desc_valid: 1'b0, desc: '0, element: -1};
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
      for (int unsigned step = 0; step < DEPTH; step++) begin
        for (int op = 0; op < int'(el.op_count); op++) begin
          slot_t slot;
          if (op == first_write) repeat (GAP) stream.push_back(idle);
          slot             = idle;
          slot.op.valid    = 1'b1;
          slot.op.first    = (step == 0 && op == 0);
          slot.op.lead     = (op == 0);
          slot.op.last     = (op == int'(el.op_count) - 1);
          slot.op.write    = el.writes[op];
          slot.op.src      = el.inverts[op] ? SRC_ND : SRC_D;
          slot.op.op_index = 3'(op);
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
    desc_t desc;
    desc            = '0;
    desc.elem_index = ELEM_IDX_W'(index);
    desc.order      = program_elements[index].order;
    desc.walk       = WALK_FAST_COL;
    desc.bg_set     = BG_SOLID;
    desc.signature  = program_elements[index].signature;
    return desc;
  endfunction

  task automatic play();
    leads.delete();
    lead_words.delete();
    lead_elements.delete();
    @(posedge clk);
    op_bus.test_en <= 1'b1;
    foreach (stream[index]) begin
      slot_t slot;
      slot = stream[index];
      op_bus.op         <= slot.op;
      op_bus.desc_valid <= slot.desc_valid;
      op_bus.desc       <= slot.desc;
      if (slot.op.valid && slot.op.lead) begin
        leads.push_back('{due: cycle + INPUT_TO_PINS, element: slot.element,
                          invert: slot.op.src == SRC_ND});
      end
      @(posedge clk);
      if (index + LATENCY + 12 == stream.size()) op_bus.test_en <= 1'b0;
    end
    op_bus.op <= '0;
    repeat (LATENCY + 12) @(posedge clk);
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
    $display("%s: %0d read records, %0d signature records", what, reads_logged,
             signatures.size());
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
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    run("select 12, good", 12, DIAG_FULL_LOG, 1'b0);
    run("select 13, good", 13, DIAG_FULL_LOG, 1'b0);

    stuck_addr  = $urandom_range(DEPTH - 1);
    stuck_bit   = $urandom_range(WIDTH - 1);
    stuck_value = 1'($urandom());
    run("select 12, stuck bit, full log", 12, DIAG_FULL_LOG, 1'b1);
    run("select 13, stuck bit, full log", 13, DIAG_FULL_LOG, 1'b1);
    run("select 12, stuck bit, first fail", 12, DIAG_FIRST_FAIL, 1'b1);
    run("select 13, stuck bit, go/no-go", 13, DIAG_GONOGO, 1'b1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
