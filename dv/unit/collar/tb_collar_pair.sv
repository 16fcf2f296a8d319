// Paired reads of a two-port collar at the macro pins and in the fail queue
module tb_collar_pair;
  import cmb_pkg::*;
  import cmb_dv_pkg::*;

  // Two-port type te: 48 x 10, mux 4, 12 rows, latency 2, row twist and column reverse
  localparam int unsigned TYPE = TYPE_TE;
  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam int unsigned DEPTH = MT.depth;
  localparam int unsigned WIDTH = MT.width;
  localparam int unsigned MUX = MT.mux;
  localparam int unsigned ROWS = MT.rows;
  localparam int unsigned LATENCY = MT.latency;
  localparam geometry_t GEOMETRY = type_geometry(TYPE);

  // Single-port type tb on the same op stream
  localparam int unsigned SINGLE_TYPE = TYPE_TB;

  // Edges from an op at the collar input to the edge that samples it at the pins
  localparam int unsigned INPUT_TO_PINS = 3;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned MAX_REPORTS = 10;

  typedef struct {
    int unsigned due;
    logic        write;
    int unsigned write_addr;
    logic        read;
    int unsigned read_addr;
  } pins_t;

  typedef struct {
    order_e      order;
    int unsigned op_count;
    logic [1:0]  ops_write;
    src_e        ops_src[2];
    pair_e       pair;
    src_e        pair_src;
  } element_t;

  logic        clk;
  logic        rst_n;
  logic        test_mode;
  logic        single_test_mode;
  int unsigned cycle;
  int          errors;
  int unsigned paired_seen;
  int unsigned single_both;

  cmb_op_if op_bus ();
  cmb_mem_if func_bus ();
  cmb_mem_if mem_bus ();
  cmb_fail_if fail_bus ();
  cmb_op_if single_op_bus ();
  cmb_mem_if single_func_bus ();
  cmb_mem_if single_mem_bus ();
  cmb_fail_if single_fail_bus ();

  pins_t       expected    [$];
  fail_entry_t entries     [$];

  // Fault on the two-port macro: a read of victim_addr beside a write returns victim_bit inverted
  logic        fault_on;
  int unsigned victim_addr;
  int unsigned victim_bit;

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

  cmb_collar #(
      .TYPE(SINGLE_TYPE)
  ) u_single (
      .clk         (clk),
      .rst_n       (rst_n),
      .op          (single_op_bus.collar),
      .func        (single_func_bus.slave),
      .mem         (single_mem_bus.master),
      .fail        (single_fail_bus.collar),
      .test_mode   (single_test_mode),
      .mem_req     (),
      .mem_grant   (1'b0),
      .chain_update(1'b0),
      .chain_value ('0),
      .repair_value()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Functional sides idle
  assign func_bus.rd_en             = 1'b0;
  assign func_bus.rd_addr           = '0;
  assign func_bus.wr_en             = 1'b0;
  assign func_bus.wr_addr           = '0;
  assign func_bus.wr_data           = '0;
  assign func_bus.wr_mask           = '0;
  assign func_bus.rep_row_en        = '0;
  assign func_bus.rep_row           = '0;
  assign func_bus.rep_col_en        = '0;
  assign func_bus.rep_col_io        = '0;
  assign single_func_bus.rd_en      = 1'b0;
  assign single_func_bus.rd_addr    = '0;
  assign single_func_bus.wr_en      = 1'b0;
  assign single_func_bus.wr_addr    = '0;
  assign single_func_bus.wr_data    = '0;
  assign single_func_bus.wr_mask    = '0;
  assign single_func_bus.rep_row_en = '0;
  assign single_func_bus.rep_row    = '0;
  assign single_func_bus.rep_col_en = '0;
  assign single_func_bus.rep_col_io = '0;
  assign single_mem_bus.rd_data     = '0;

  // Both collars see the same op stream
  assign single_op_bus.op           = op_bus.op;
  assign single_op_bus.desc         = op_bus.desc;
  assign single_op_bus.desc_valid   = op_bus.desc_valid;
  assign single_op_bus.test_en      = op_bus.test_en;
  assign single_op_bus.session      = op_bus.session;
  assign single_op_bus.clear        = op_bus.clear;
  assign single_op_bus.aborting     = op_bus.aborting;
  assign single_op_bus.repair_mode  = op_bus.repair_mode;
  assign single_op_bus.max_passes   = op_bus.max_passes;
  assign single_op_bus.golden       = 1'b0;
  assign single_op_bus.transparent  = 1'b0;
  assign single_op_bus.infield      = 1'b0;
  assign single_op_bus.grant_expire = 1'b0;
  assign op_bus.transparent         = 1'b0;
  assign op_bus.infield             = 1'b0;
  assign op_bus.grant_expire        = 1'b0;
  assign single_fail_bus.diag_mode  = DIAG_GONOGO;
  assign single_fail_bus.pop        = single_fail_bus.valid;

  // Two-port macro model, read before write in a cycle
  logic [WIDTH-1:0] storage  [  DEPTH];
  logic [WIDTH-1:0] read_pipe[LATENCY];

  always @(posedge clk) begin
    logic [WIDTH-1:0] data;
    for (int stage = int'(LATENCY) - 1; stage > 0; stage--) read_pipe[stage] <= read_pipe[stage-1];
    data = 'x;
    if (mem_bus.rd_en === 1'b1 && mem_bus.rd_addr < DEPTH) begin
      data = storage[mem_bus.rd_addr];
      if (fault_on && mem_bus.wr_en === 1'b1 && int'(mem_bus.rd_addr) == victim_addr) begin
        data[victim_bit] = !data[victim_bit];
      end
    end
    read_pipe[0] <= data;
    if (mem_bus.wr_en === 1'b1 && mem_bus.wr_addr < DEPTH) begin
      storage[mem_bus.wr_addr] <= mem_bus.wr_data[WIDTH-1:0];
    end
  end

  assign mem_bus.rd_data = {{(DATA_W - WIDTH) {1'b0}}, read_pipe[LATENCY-1]};

  // Pins against the expected ops, one a cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $finish;
    end

    if (rst_n && single_test_mode && single_mem_bus.rd_en && single_mem_bus.wr_en) single_both++;
    if (rst_n && test_mode && mem_bus.rd_en && mem_bus.wr_en) paired_seen++;

    if (rst_n && test_mode) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        pins_t due_op;
        due_op = expected.pop_front();
        if (mem_bus.wr_en !== due_op.write || mem_bus.rd_en !== due_op.read ||
            (due_op.write && int'(mem_bus.wr_addr) != due_op.write_addr) ||
            (due_op.read && int'(mem_bus.rd_addr) != due_op.read_addr)) begin
          report($sformatf(
                 "cycle %0d: pins wr %b %0d rd %b %0d, expected wr %b %0d rd %b %0d",
                 cycle,
                 mem_bus.wr_en,
                 mem_bus.wr_addr,
                 mem_bus.rd_en,
                 mem_bus.rd_addr,
                 due_op.write,
                 due_op.write_addr,
                 due_op.read,
                 due_op.read_addr
                 ));
        end
      end else if (mem_bus.wr_en || mem_bus.rd_en) begin
        report($sformatf("cycle %0d: macro op with none expected", cycle));
      end
    end

    if (rst_n && fail_bus.valid) entries.push_back(fail_bus.entry);
  end

  assign fail_bus.pop = fail_bus.valid;

  function automatic void report(input string message);
    if (errors < MAX_REPORTS) $error("%s", message);
    errors++;
  endfunction

  // Reference walk
  function automatic int unsigned walk_index(input int unsigned step, input logic down);
    return down ? DEPTH - 1 - step : step;
  endfunction

  function automatic int unsigned logical_addr(input int unsigned row, input int unsigned col);
    return scramble(GEOMETRY, row * MUX + col);
  endfunction

  // One element pass: descriptor, then every address with its ops
  task automatic run_element(input int unsigned index, input element_t element, input walk_e walk);
    desc_t    desc;
    op_word_t word;
    logic     down;

    desc            = '0;
    desc.elem_index = ELEM_IDX_W'(index);
    desc.order      = element.order;
    desc.walk       = walk;
    desc.bg_set     = BG_CHECKER;
    desc.pair       = element.pair;
    desc.pair_src   = element.pair_src;
    down            = (element.order == ORDER_DOWN);

    @(posedge clk);
    op_bus.desc       <= desc;
    op_bus.desc_valid <= 1'b1;
    @(posedge clk);
    op_bus.desc_valid <= 1'b0;
    repeat (2) @(posedge clk);

    for (int unsigned step = 0; step < DEPTH; step++) begin
      int unsigned position;
      int unsigned row;
      int unsigned col;
      position = walk_index(step, down);
      if (walk == WALK_FAST_COL) begin
        row = position / MUX;
        col = position % MUX;
      end else begin
        row = position % ROWS;
        col = position / ROWS;
      end
      for (int unsigned op = 0; op < element.op_count; op++) begin
        pins_t      pins;
        neighbour_t neighbour;
        word          = '0;
        word.valid    = 1'b1;
        word.first    = (step == 0 && op == 0);
        word.last     = (op == element.op_count - 1);
        word.write    = element.ops_write[op];
        word.src      = element.ops_src[op];
        word.op_index = 3'(op);
        op_bus.op <= word;

        pins.due        = cycle + INPUT_TO_PINS;
        pins.write      = word.write;
        pins.write_addr = logical_addr(row, col);
        pins.read       = !word.write;
        pins.read_addr  = logical_addr(row, col);
        if (word.write) begin
          neighbour      = neighbour_at(GEOMETRY, element.pair, row, col);
          pins.read      = neighbour.exists;
          pins.read_addr = neighbour.addr;
        end
        expected.push_back(pins);
        @(posedge clk);
      end
    end
    op_bus.op <= '0;
    repeat (2) @(posedge clk);
  endtask

  // Inter-port march: (wD), then up and down passes of (rD, w~D) and (r~D, wD) at each relation,
  // each with the source that the walk order gives its neighbour, then (rD)
  element_t elements[$];

  task automatic build_program();
    element_t element;
    elements.delete();
    element = '{ORDER_UP, 1, 2'b01, '{SRC_D, SRC_D}, PAIR_OFF, SRC_D};
    elements.push_back(element);
    for (int relation = 1; relation <= 4; relation++) begin
      logic next;
      next = (relation == 1 || relation == 3);
      for (int pass = 0; pass < 4; pass++) begin
        logic down;
        logic inverse;
        logic reached;
        down               = (pass >= 2);
        inverse            = (pass % 2 == 1);
        element.order      = down ? ORDER_DOWN : ORDER_UP;
        element.op_count   = 2;
        element.ops_write  = 2'b10;
        element.ops_src[0] = inverse ? SRC_ND : SRC_D;
        element.ops_src[1] = inverse ? SRC_D : SRC_ND;
        element.pair       = pair_e'(relation);
        // A neighbour the walk has passed holds the element's written value
        reached            = (next == down);
        element.pair_src   = (reached != inverse) ? SRC_ND : SRC_D;
        elements.push_back(element);
      end
    end
    element = '{ORDER_UP, 1, 2'b00, '{SRC_D, SRC_D}, PAIR_OFF, SRC_D};
    elements.push_back(element);
  endtask

  task automatic run_program(input walk_e walk);
    foreach (elements[index]) run_element(index, elements[index], walk);
    repeat (LATENCY + 8) @(posedge clk);
  endtask

  task automatic check_pins_done(input string what);
    if (expected.size() != 0) begin
      report($sformatf("%s: %0d expected ops never reached the pins", what, expected.size()));
      expected.delete();
    end
  endtask

  initial begin
    int unsigned paired_expected;
    neighbour_t  neighbour;

    errors             = 0;
    cycle              = 0;
    paired_seen        = 0;
    single_both        = 0;
    fault_on           = 1'b0;
    victim_addr        = 0;
    victim_bit         = 0;
    rst_n              = 1'b0;
    op_bus.op          = '0;
    op_bus.desc        = '0;
    op_bus.desc_valid  = 1'b0;
    op_bus.test_en     = 1'b0;
    op_bus.session     = 10'd5;
    op_bus.clear       = 1'b0;
    op_bus.aborting    = 1'b0;
    op_bus.repair_mode = 1'b0;
    op_bus.max_passes  = '0;
    fail_bus.diag_mode = DIAG_FULL_LOG;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    op_bus.test_en <= 1'b1;
    repeat (4) @(posedge clk);
    build_program();

    // Paired reads of each write where the neighbour exists: 16 passes of 48 writes, less the
    // writes at an edge (12 rows on the column relations, 4 columns on the row relations)
    paired_expected = 2 * (4 * (DEPTH - ROWS) * 2 + 4 * (DEPTH - MUX) * 2);

    // Good macro, both walks: no fail, and every paired read at its cycle and address
    run_program(WALK_FAST_COL);
    check_pins_done("fast column");
    run_program(WALK_FAST_ROW);
    check_pins_done("fast row");
    if (paired_seen != paired_expected) begin
      report($sformatf("%0d paired reads at the pins, expected %0d", paired_seen, paired_expected));
    end
    if (single_both != 0) report("the single-port collar paired a read");
    if (entries.size() != 0 || op_bus.fail) begin
      report($sformatf("good macro: %0d fail entries, fail %b", entries.size(), op_bus.fail));
    end

    // Faulty macro: only the paired read of the victim fails. Physical (5, 2) is logical
    // row 5 and column 1 under the column reverse.
    fault_on    = 1'b1;
    victim_bit  = 3;
    victim_addr = logical_addr(5, 2);
    run_element(0, elements[0], WALK_FAST_COL);
    run_element(1, elements[1], WALK_FAST_COL);
    repeat (LATENCY + 8) @(posedge clk);
    check_pins_done("faulty macro");
    neighbour = neighbour_at(GEOMETRY, PAIR_COL_NEXT, 5, 1);
    if (!neighbour.exists || neighbour.addr != victim_addr) begin
      report("reference neighbour of (5, 1) is not the victim");
    end
    if (entries.size() != 1) begin
      report($sformatf("faulty macro: %0d fail entries, expected 1", entries.size()));
    end else begin
      fail_entry_t entry;
      entry = entries[0];
      if (int'(entry.addr) != victim_addr || entry.paired !== 1'b1 || entry.op_index != 3'd1 ||
          entry.elem != ELEM_IDX_W'(1) || entry.iteration != '0 || entry.session != 10'd5 ||
          entry.syndrome.low_bit != IO_W'(victim_bit) || entry.syndrome.count != 1) begin
        report($sformatf(
               "fail entry addr %0d paired %b op %0d elem %0d session %0d low bit %0d count %0d",
               entry.addr,
               entry.paired,
               entry.op_index,
               entry.elem,
               entry.session,
               entry.syndrome.low_bit,
               entry.syndrome.count
               ));
      end
    end
    if (!op_bus.fail || op_bus.result.col_fail[victim_bit] !== 1'b1) begin
      report("faulty macro: no FAIL or column fail at the victim bit");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
