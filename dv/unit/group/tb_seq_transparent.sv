// Transparent runs of the group sequencer: write gap, lead bit, grant wait, ABORT and restore
// under every kind of pattern
module tb_seq_transparent;
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;

  localparam int unsigned STORE_LATENCY = 2;
  localparam int unsigned MAX_WORDS = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic test_start = 1'b0;
  logic launch = 1'b0;
  logic [CTX_W-1:0] launch_ctx = '0;
  logic [NUM_COLLARS-1:0] launch_collars = '0;
  logic [NUM_CONTEXTS-1:0] hold = '0;
  logic abort_req = 1'b0;
  logic transparent = 1'b0;
  logic infield = 1'b0;
  logic [GRANT_TIMEOUT_W-1:0] grant_timeout = '0;
  logic [NUM_COLLARS-1:0] collar_busy;
  logic [NUM_COLLARS-1:0] collar_test;
  logic [NUM_COLLARS-1:0] collar_wait;
  logic [NUM_COLLARS-1:0] collar_restore;

  op_word_t [NUM_CONTEXTS-1:0] ctx_op;
  logic [NUM_CONTEXTS-1:0] ctx_desc_valid;
  desc_t [NUM_CONTEXTS-1:0] ctx_desc;
  logic [NUM_CONTEXTS-1:0] ctx_test;
  logic [NUM_CONTEXTS-1:0] ctx_grant_expire;
  logic [NUM_CONTEXTS-1:0] ctx_busy;
  logic [NUM_CONTEXTS-1:0] ctx_done;
  logic held;
  logic stopped;

  cmb_prog_if prog ();

  cmb_group_seq #(
      .GROUP(0)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_start      (test_start),
      .launch          (launch),
      .launch_ctx      (launch_ctx),
      .launch_collars  (launch_collars),
      .hold            (hold),
      .abort_req       (abort_req),
      .transparent     (transparent),
      .infield         (infield),
      .grant_timeout   (grant_timeout),
      .collar_busy     (collar_busy),
      .collar_test     (collar_test),
      .collar_wait     (collar_wait),
      .collar_restore  (collar_restore),
      .prog            (prog.requester),
      .ctx_op          (ctx_op),
      .ctx_desc_valid  (ctx_desc_valid),
      .ctx_desc        (ctx_desc),
      .ctx_test        (ctx_test),
      .ctx_grant_expire(ctx_grant_expire),
      .ctx_busy        (ctx_busy),
      .ctx_done        (ctx_done),
      .held            (held),
      .stopped         (stopped)
  );

  // Program store with a fixed latency
  elem_t program_mem[64];
  logic [STORE_LATENCY-1:0] rsp_pipe;
  logic [STORE_LATENCY-1:0][ELEM_IDX_W-1:0] index_pipe;
  logic [STORE_LATENCY-1:0][CTX_W-1:0] tag_pipe;

  logic gnt_q = 1'b0;

  // The store grants one cycle after each request
  always_ff @(posedge clk) gnt_q <= prog.req && !prog.gnt;

  assign prog.gnt = gnt_q && prog.req;
  assign prog.rsp_valid = rsp_pipe[STORE_LATENCY-1];
  assign prog.rsp_tag = tag_pipe[STORE_LATENCY-1];
  assign prog.rsp_elem = program_mem[index_pipe[STORE_LATENCY-1]];

  always_ff @(posedge clk) begin
    rsp_pipe   <= {rsp_pipe[STORE_LATENCY-2:0], prog.req && prog.gnt};
    index_pipe <= {index_pipe[STORE_LATENCY-2:0], prog.index};
    tag_pipe   <= {tag_pipe[STORE_LATENCY-2:0], prog.tag};
  end

  // Collars of context 0: busy for three cycles after each op, test mode two cycles behind
  // test_en, and in INFIELD mode a grant after grant_delay cycles (never when negative)
  int grant_delay = 0;
  int cycle = 0;
  int start_cycle = 0;
  logic [NUM_COLLARS-1:0] member = '0;
  logic [NUM_COLLARS-1:0] granted = '0;
  logic [NUM_COLLARS-1:0] timed_out = '0;
  logic [2:0] test_pipe = '0;
  logic [2:0] busy_pipe = '0;
  logic [1:0] need_pipe = '0;
  logic words_moved;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    test_pipe <= {test_pipe[1:0], ctx_test[0]};
    busy_pipe <= {busy_pipe[1:0], ctx_op[0].valid};
    need_pipe <= {need_pipe[0], words_moved};
    if (launch) begin
      member <= launch_collars;
      granted <= '0;
      timed_out <= '0;
      start_cycle <= cycle + 1;
    end else begin
      for (int c = 0; c < NUM_COLLARS; c++) begin
        if (member[c] && infield && !granted[c] && !timed_out[c]) begin
          if (grant_delay >= 0 && cycle >= start_cycle + 3 + grant_delay) granted[c] <= 1'b1;
          else if (ctx_grant_expire[0]) timed_out[c] <= 1'b1;
        end
      end
      if (ctx_done[0]) member <= '0;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_COLLARS; c++) begin
      collar_busy[c] = member[c] && (busy_pipe != '0);
      collar_test[c] = member[c] && test_pipe[1] && (!infield || granted[c]);
      collar_wait[c] = member[c] && infield && test_pipe[0] && !granted[c] && !timed_out[c];
      collar_restore[c] = member[c] && need_pipe[1];
    end
  end

  // Patterns of the specification: (set, level, inverse), with the level of sets 1 to 3 and
  // every pattern that is zero on the collar's width written as solid D
  typedef struct packed {
    bg_set_e     set;
    logic [15:0] level;
    logic        invert;
  } pattern_t;

  localparam pattern_t SOLID_D = '{set: BG_SOLID, level: 0, invert: 1'b0};

  int width = 0;
  int rows = 0;

  function automatic bit is_zero(input bg_set_e set, input int level);
    case (set)
      BG_SOLID: return 1'b1;
      BG_CHECKER, BG_COL_STRIPE: return 1'b0;
      BG_ROW_STRIPE: return rows == 1;
      BG_UCFST, BG_UCFDST: return level == 0 || (1 << (level - 1)) >= width;
      BG_RCFST: return level == 0 || level > 1;
      BG_CRCFST, BG_CRCFDST: return level == 0 || level > 3;
      default: return level == 0 || level > width;
    endcase
  endfunction

  function automatic pattern_t pattern_of(input desc_t desc, input src_e src);
    pattern_t result;
    int index;
    index = (desc.bg_mode == BGM_LOOP) ? int'(desc.iteration) + int'(desc.bg_index)
                                       : int'(desc.bg_index);
    result.set = (desc.bg_set == BG_UCFDST) ? BG_UCFST : desc.bg_set;
    result.level = 16'((src == SRC_P || src == SRC_NP) ? ((index > 0) ? index - 1 : 0) : index);
    result.invert = (src == SRC_ND || src == SRC_NP);
    if (is_zero(result.set, int'(result.level))) begin
      result.set = BG_SOLID;
      result.level = 0;
    end
    if (result.set inside {BG_SOLID, BG_CHECKER, BG_ROW_STRIPE, BG_COL_STRIPE}) result.level = 0;
    return result;
  endfunction

  function automatic string show(input pattern_t pattern);
    return $sformatf("(%0d, %0d, %0d)", pattern.set, pattern.level, pattern.invert);
  endfunction

  // Op stream monitor of context 0: every read names its word's pattern, every write sets it,
  // a restore read is marked exactly where the aborted pass has written, and the idle cycles
  // before each op are those of the write gap
  int errors = 0;
  int depth = 0;
  int gap = 0;
  pattern_t word[MAX_WORDS];
  int written_in[MAX_WORDS];
  desc_t pending_desc;
  desc_t pass_desc;
  int step = 0;
  int idle = 0;
  int ops = 0;
  int passes = 0;
  int restores = 0;
  int restore_steps = 0;
  int restore_marked = 0;
  int pass_steps = 0;
  int open_pass = -1;
  int first_op_cycle = -1;
  int expire_cycle = -1;
  int done_cycle = -1;
  bit written = 1'b0;
  bit seen_op = 1'b0;
  bit lead_next = 1'b1;
  bit hold_seen = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  always_comb begin
    words_moved = 1'b0;
    for (int a = 0; a < MAX_WORDS; a++) begin
      if (a < depth && word[a] != SOLID_D) words_moved = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ctx_grant_expire[0] && expire_cycle < 0) expire_cycle = cycle;
    if (ctx_done[0]) done_cycle = cycle;
    if (hold != '0) hold_seen = 1'b1;
    if (ctx_desc_valid[0]) pending_desc = ctx_desc[0];
    if (rst_n && ctx_op[0].valid) begin
      int addr;
      if (first_op_cycle < 0) first_op_cycle = cycle;
      if (ctx_op[0].first) begin
        // A pass left short is the aborted one, and only a restore pass follows it
        if (pass_steps != depth && !pending_desc.restore && open_pass >= 0) begin
          fail("pass starts before the previous one has ended");
        end
        if (pending_desc.restore && pass_steps == depth) open_pass = -1;
        pass_desc = pending_desc;
        step = 0;
        pass_steps = 0;
        passes++;
        if (!pass_desc.restore) open_pass = passes;
        if (pass_desc.restore) restores++;
        if (!lead_next) fail("pass starts inside a step");
      end
      addr = (pass_desc.order == ORDER_DOWN) ? depth - 1 - step : step;
      if (ctx_op[0].lead != lead_next)
        fail($sformatf("lead %0b, expected %0b", ctx_op[0].lead, lead_next));
      if (ctx_op[0].written != (pass_desc.restore && ctx_op[0].lead && open_pass >= 0
                                && written_in[addr] == open_pass)) begin
        fail($sformatf("written mark %0b at word %0d", ctx_op[0].written, addr));
      end
      if (ctx_op[0].written) restore_marked++;
      if (ctx_op[0].write) begin
        if (!written && (hold_seen ? idle < gap : idle != (transparent ? gap : 0))) begin
          fail($sformatf("%0d idle cycles before the first write at step %0d", idle, step));
        end
        if (written && !hold_seen && idle != 0)
          fail($sformatf("bubble of %0d before a later write", idle));
        written = 1'b1;
        if (pass_desc.restore) begin
          if (ctx_op[0].src != SRC_D) fail("restore write of a source other than D");
          word[addr] = SOLID_D;
        end else begin
          word[addr] = pattern_of(pass_desc, ctx_op[0].src);
          written_in[addr] = passes;
        end
      end else begin
        pattern_t read;
        read = pattern_of(pass_desc, ctx_op[0].src);
        if (seen_op && !ctx_op[0].first && !hold_seen && idle != 0) begin
          fail($sformatf("bubble of %0d before a read at step %0d", idle, step));
        end
        if (transparent && !pass_desc.restore && !pass_desc.signature && read != word[addr]) begin
          fail($sformatf("read of word %0d under %s, word holds %s", addr, show(read),
                         show(word[addr])));
        end
      end
      if (pass_desc.restore && ctx_op[0].last) restore_steps++;
      if (ctx_op[0].last) begin
        step++;
        pass_steps++;
        written = 1'b0;
      end
      lead_next = ctx_op[0].last;
      ops++;
      idle = 0;
      seen_op = 1'b1;
      hold_seen = 1'b0;
    end else begin
      idle++;
    end
  end

  // Elements
  function automatic op_t make_op(input logic write, input src_e src);
    op_t op;
    op = '0;
    op.write = write;
    op.src = src;
    return op;
  endfunction

  function automatic elem_t march(input order_e order, input logic signature, input int count,
                                  input op_t op0, input op_t op1 = '0, input op_t op2 = '0,
                                  input op_t op3 = '0);
    elem_t elem;
    elem = '0;
    elem.kind = KIND_MARCH;
    elem.order = order;
    elem.signature = signature;
    elem.op_count = 4'(count);
    elem.ops[0] = op0;
    elem.ops[1] = op1;
    elem.ops[2] = op2;
    elem.ops[3] = op3;
    return elem;
  endfunction

  function automatic elem_t delay_elem(input int length);
    elem_t elem;
    elem = '0;
    elem.kind = KIND_DELAY;
    elem.delay_count = 24'(length);
    return elem;
  endfunction

  function automatic elem_t end_elem();
    elem_t elem;
    elem = '0;
    elem.kind = KIND_END;
    return elem;
  endfunction

  // Transparent March C- with verify reads (select 12)
  task automatic load_march_c();
    op_t rd = make_op(1'b0, SRC_D);
    op_t rn = make_op(1'b0, SRC_ND);
    op_t wd = make_op(1'b1, SRC_D);
    op_t wn = make_op(1'b1, SRC_ND);
    program_mem[0] = march(ORDER_UP, 1'b1, 1, rd);
    program_mem[1] = march(ORDER_DOWN, 1'b1, 1, rd);
    program_mem[2] = march(ORDER_UP, 1'b0, 3, rd, wn, rn);
    program_mem[3] = march(ORDER_UP, 1'b0, 3, rn, wd, rd);
    program_mem[4] = march(ORDER_DOWN, 1'b0, 3, rd, wn, rn);
    program_mem[5] = march(ORDER_DOWN, 1'b0, 3, rn, wd, rd);
    program_mem[6] = march(ORDER_EITHER, 1'b0, 1, rd);
    program_mem[7] = end_elem();
  endtask

  // Select 14's loop after its signature elements: uCFst levels 1 to ceil(log2 B) + 1
  task automatic load_loop_program();
    elem_t loop;
    program_mem[0] = march(ORDER_UP, 1'b1, 1, make_op(1'b0, SRC_D));
    program_mem[1] = march(ORDER_DOWN, 1'b1, 1, make_op(1'b0, SRC_D));
    loop = march(ORDER_EITHER, 1'b0, 5, make_op(1'b0, SRC_P), make_op(1'b1, SRC_ND),
                 make_op(1'b0, SRC_ND), make_op(1'b1, SRC_D));
    loop.ops[4] = make_op(1'b0, SRC_D);
    loop.bg_set = BG_UCFST;
    loop.bg_mode = BGM_LOOP;
    loop.bg_index = BG_INDEX_W'(1);
    loop.intra = INTRA_UNRESTRICTED;
    loop.loop_begin = 1'b1;
    loop.loop_end = 1'b1;
    loop.loop_mode = LOOP_LOG2B;
    loop.loop_count = 8'd1;
    program_mem[2] = loop;
    program_mem[3] = end_elem();
  endtask

  // P sources and patterns other than solid outside a loop: a fixed uCFst level, the inverse
  // of its level 0 (all ones), and the inverse of crCFst level 1 left by a P-led element. Sets 1
  // to 3 cannot follow solid D in a transparent program, so none is here.
  task automatic load_pattern_program();
    elem_t elem;
    program_mem[0] = march(ORDER_UP, 1'b1, 1, make_op(1'b0, SRC_D));
    program_mem[1] = march(ORDER_DOWN, 1'b1, 1, make_op(1'b0, SRC_D));
    elem = march(ORDER_UP, 1'b0, 2, make_op(1'b0, SRC_P), make_op(1'b1, SRC_D));
    elem.bg_set = BG_UCFST;
    elem.bg_index = BG_INDEX_W'(1);
    program_mem[2] = elem;
    elem = march(ORDER_DOWN, 1'b0, 3, make_op(1'b0, SRC_D), make_op(1'b1, SRC_NP),
                 make_op(1'b0, SRC_NP));
    elem.bg_set = BG_UCFST;
    elem.bg_index = BG_INDEX_W'(1);
    program_mem[3] = elem;
    program_mem[4] = march(ORDER_UP, 1'b0, 2, make_op(1'b0, SRC_ND), make_op(1'b1, SRC_D));
    elem = march(ORDER_DOWN, 1'b0, 2, make_op(1'b0, SRC_P), make_op(1'b1, SRC_ND));
    elem.bg_set = BG_CRCFST;
    elem.bg_index = BG_INDEX_W'(1);
    program_mem[5] = elem;
    elem = march(ORDER_UP, 1'b0, 3, make_op(1'b0, SRC_ND), make_op(1'b1, SRC_P),
                 make_op(1'b0, SRC_P));
    elem.bg_set = BG_CRCFST;
    elem.bg_index = BG_INDEX_W'(1);
    program_mem[6] = elem;
    program_mem[7] = end_elem();
  endtask

  // A writing element, a delay and the element that writes D back
  task automatic load_delay_program();
    program_mem[0] = march(ORDER_UP, 1'b1, 1, make_op(1'b0, SRC_D));
    program_mem[1] = march(ORDER_UP, 1'b0, 2, make_op(1'b0, SRC_D), make_op(1'b1, SRC_ND));
    program_mem[2] = delay_elem(200);
    program_mem[3] = march(ORDER_UP, 1'b0, 2, make_op(1'b0, SRC_ND), make_op(1'b1, SRC_D));
    program_mem[4] = end_elem();
  endtask

  // One launch of collar `collar` on context 0; abort_at counts cycles after the first op
  task automatic run(input string name, input int collar, input int abort_at = -1,
                     input int hold_at = -1);
    int t;
    depth = MEM_TYPES[GROUP_TYPES[collar]].depth;
    width = MEM_TYPES[GROUP_TYPES[collar]].width;
    rows  = MEM_TYPES[GROUP_TYPES[collar]].rows;
    gap   = write_gap(GROUP_TYPES[collar]);
    for (int a = 0; a < MAX_WORDS; a++) begin
      word[a] = SOLID_D;
      written_in[a] = -1;
    end
    pass_steps = 0;
    open_pass = -1;
    restore_marked = 0;
    ops = 0;
    passes = 0;
    restores = 0;
    restore_steps = 0;
    first_op_cycle = -1;
    expire_cycle = -1;
    done_cycle = -1;
    seen_op = 1'b0;
    lead_next = 1'b1;
    written = 1'b0;
    idle = 0;

    @(negedge clk);
    test_start = 1'b1;
    @(negedge clk);
    test_start = 1'b0;
    repeat (12) @(negedge clk);
    launch = 1'b1;
    launch_ctx = '0;
    launch_collars = NUM_COLLARS'(1) << collar;
    @(negedge clk);
    launch = 1'b0;
    t = 0;
    while (done_cycle < 0 && t < 20000) begin
      if (first_op_cycle >= 0 && abort_at >= 0 && cycle - first_op_cycle == hold_at) begin
        hold = '1;
      end
      if (first_op_cycle >= 0 && abort_at >= 0 && cycle - first_op_cycle == abort_at) begin
        abort_req = 1'b1;
      end
      @(negedge clk);
      t++;
    end
    abort_req = 1'b0;
    hold = '0;
    if (done_cycle < 0) fail($sformatf("%s: context not done", name));
    $display("%s: %0d ops in %0d passes, %0d restore passes of %0d steps (%0d marked), first op at %0d",
             name, ops, passes, restores, restore_steps, restore_marked,
             first_op_cycle - start_cycle);
    repeat (4) @(negedge clk);
  endtask

  task automatic expect_words_restored(input string name);
    for (int a = 0; a < depth; a++) begin
      if (word[a] != SOLID_D) fail($sformatf("%s: word %0d left under %s", name, a, show(word[a])));
    end
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Ordinary run: no gap, lead on each step's first op
    load_march_c();
    transparent = 1'b0;
    run("ordinary", 2);
    if (ops != 13 * MEM_TYPES[TYPE_TA].depth) fail($sformatf("ordinary: %0d ops", ops));

    // Transparent runs: signature passes on the SRAM, the gap of each type
    transparent = 1'b1;
    for (int collar = 0; collar < 2; collar++) begin
      run($sformatf("transparent collar %0d", collar), collar);
      if (ops != 15 * depth) fail($sformatf("transparent: %0d ops, expected %0d", ops, 15 * depth));
      if (restores != 0) fail("restore pass without an ABORT");
      expect_words_restored("transparent");
    end

    // Grant wait, then a grant before the deadline
    infield = 1'b1;
    grant_timeout = 16'd40;
    grant_delay = 6;
    run("grant", 0);
    if (first_op_cycle - start_cycle < 3 + grant_delay + 2) begin
      fail($sformatf("grant: first op %0d cycles after the start", first_op_cycle - start_cycle));
    end
    if (expire_cycle - start_cycle != 40) begin
      fail($sformatf("grant: deadline %0d cycles after the start", expire_cycle - start_cycle));
    end
    if (ops != 15 * depth) fail("grant: op count");

    // No grant: the batch ends at the deadline without an op
    grant_delay   = -1;
    grant_timeout = 16'd0;
    run("timeout 0", 0);
    if (expire_cycle - start_cycle != 1) fail("timeout 0: deadline not one cycle after start");
    if (ops != 0) fail("timeout 0: ops issued");
    grant_timeout = 16'd25;
    run("timeout 25", 0);
    if (expire_cycle - start_cycle != 25) fail("timeout 25: deadline");
    if (ops != 0) fail("timeout 25: ops issued");
    infield = 1'b0;

    // ABORT in the signature passes: stop at once, no restore
    load_march_c();
    run("abort in signature pass", 0, 10);
    if (restores != 0) fail("abort in signature pass: restore pass");

    // ABORT inside each writing element, under PAUSE for part of the time
    for (int at = 0; at < 10; at++) begin
      int abort_at = 2 * 32 + 3 + at * 13 * 5;
      run($sformatf("abort at %0d", abort_at), 0, abort_at, (at % 3 == 0) ? abort_at - 4 : -1);
      expect_words_restored("abort");
      if (restores > 1) fail("more than one restore pass");
      if (restores == 1 && restore_steps != depth) fail("restore pass of the wrong length");
    end
    for (int at = 0; at < 6; at++) begin
      int abort_at = 2 * 16 + 1 + at * 19;
      run($sformatf("abort th at %0d", abort_at), 1, abort_at);
      expect_words_restored("abort th");
    end

    // Select 14's loop on tf (B = 16, five iterations): whole run, then ABORTs spread over the
    // iterations, each inside a step or between steps
    load_loop_program();
    run("loop", 0);
    expect_words_restored("loop");
    if (restores != 0) fail("loop: restore pass without an ABORT");
    if (ops != 2 * depth + 5 * 5 * depth) fail($sformatf("loop: %0d ops", ops));
    for (int at = 0; at < 12; at++) begin
      int abort_at = 2 * 32 + 3 + at * 71;
      run($sformatf("loop abort at %0d", abort_at), 0, abort_at, (at % 4 == 1) ? abort_at - 3 : -1);
      expect_words_restored("loop abort");
      if (restores > 1) fail("loop abort: more than one restore pass");
      if (restores == 1 && restore_steps != depth) fail("loop abort: restore pass of the wrong length");
    end

    // The loop is sat out by a sub-array type, so an ABORT there has nothing to restore
    run("loop th abort", 1, 2 * 16 + 40);
    if (restores != 0) fail("loop th abort: restore pass");

    // P sources and patterns other than solid
    load_pattern_program();
    run("patterns", 0);
    expect_words_restored("patterns");
    for (int at = 0; at < 10; at++) begin
      int abort_at = 2 * 32 + 5 + at * 29;
      run($sformatf("patterns abort at %0d", abort_at), 0, abort_at);
      expect_words_restored("patterns abort");
      if (restores > 1) fail("patterns abort: more than one restore pass");
    end

    // ABORT in a retention delay after a writing element
    load_delay_program();
    run("abort in delay", 0, 32 + 32 * 3 + 50);
    expect_words_restored("abort in delay");
    if (restores != 1) fail("abort in delay: no restore pass");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
