// One cmb_ra of one type with its driver, monitor and model checks
module tb_ra_lane
  import cmb_pkg::*;
  import cmb_model_dpi_pkg::*;
#(
  parameter int unsigned TYPE = 0,
  parameter int          SLOT = 0
) (
  input  logic clk,
  input  bit   run,
  output bit   finished,
  output int   errors
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam mem_type_t KIND      = MEM_TYPES[TYPE];
  localparam int        WIDTH     = KIND.width;
  localparam int        ROWS      = KIND.rows;
  localparam int        DONE_DELAY = 2 * KIND.spare_cols + 4;
  localparam int        MAX_PASSES = 3;

  logic              rst_n;
  logic              start;
  repair_t           live;
  logic              fail_valid;
  logic [ROW_W-1:0]  fail_row;
  logic [DATA_W-1:0] fail_vector;
  logic              finish;
  logic              done;
  logic              new_alloc;
  logic              unrepairable;
  repair_t           solution;

  cmb_ra #(
    .TYPE(TYPE)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .live        (live),
    .fail_valid  (fail_valid),
    .fail_row    (fail_row),
    .fail_vector (fail_vector),
    .finish      (finish),
    .done        (done),
    .new_alloc   (new_alloc),
    .unrepairable(unrepairable),
    .solution    (solution)
  );

  string name;
  int    gap_percent = 20;
  bit    verbose = $test$plusargs("verbose");

  initial begin
    case (TYPE)
      TYPE_SPAD:  name = "spad";
      TYPE_CACHE: name = "cache";
      TYPE_BUF:   name = "buf";
      TYPE_FIFO:  name = "fifo";
      TYPE_TA:    name = "ta";
      TYPE_TB:    name = "tb";
      TYPE_TC:    name = "tc";
      default:    name = $sformatf("type%0d", TYPE);
    endcase
  end

  // Done timing and output hold
  longint  cycle = 0;
  longint  done_due[$];
  int      dones = 0;
  repair_t held_solution = '0;
  bit      held_new_alloc = 1'b0;
  bit      held_unrepairable = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      done_due.delete();
      held_solution    = '0;
      held_new_alloc   = 1'b0;
      held_unrepairable = 1'b0;
    end else begin
      if (done === 1'b1) begin
        dones++;
        if (done_due.size() == 0 || done_due[0] != cycle) begin
          $error("%s: done at cycle %0d, expected at %0d", name, cycle,
                 done_due.size() ? done_due[0] : -1);
          errors++;
        end
        if (done_due.size()) void'(done_due.pop_front());
        held_solution    = solution;
        held_new_alloc   = new_alloc;
        held_unrepairable = unrepairable;
      end else begin
        if (done !== 1'b0) begin
          $error("%s: done unknown", name);
          errors++;
        end
        if (done_due.size() && done_due[0] <= cycle) begin
          $error("%s: no done at cycle %0d", name, done_due[0]);
          errors++;
          void'(done_due.pop_front());
        end
        if (solution !== held_solution || new_alloc !== held_new_alloc ||
            unrepairable !== held_unrepairable) begin
          $error("%s: outputs changed outside done at cycle %0d", name, cycle);
          errors++;
          held_solution    = solution;
          held_new_alloc   = new_alloc;
          held_unrepairable = unrepairable;
        end
      end
      if (finish === 1'b1) done_due.push_back(cycle + DONE_DELAY);
      if (verbose && (finish === 1'b1 || start === 1'b1 || done === 1'b1 || fail_valid === 1'b1))
        $display("  cycle %0d at %0t: start %b finish %b fail %b done %b", cycle, $time, start, finish, fail_valid, done);
    end
  end

  // Stimulus helpers
  function automatic repair_t random_repair();
    repair_t value;
    for (int word = 0; word < 3; word++) value[word*32 +: 32] = $urandom;
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W / 32; word++) value[word*32 +: 32] = $urandom;
    return value;
  endfunction

  task automatic idle_inputs();
    start       = 1'b0;
    finish      = 1'b0;
    fail_valid  = 1'b0;
    live        = random_repair();
    fail_row    = ROW_W'($urandom);
    fail_vector = random_data();
  endtask

  // Inputs change at the falling edge, by blocking assignment so that the last write wins
  task automatic tick();
    @(negedge clk);
  endtask

  task automatic idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      idle_inputs();
      tick();
    end
  endtask

  task automatic wait_done();
    int guard = 0;
    idle_inputs();
    while (done !== 1'b1) begin
      tick();
      idle_inputs();
      guard++;
      if (guard > 100) begin
        $error("%s: no done after finish", name);
        errors++;
        return;
      end
    end
    tick();
  endtask

  task automatic compare(string what, repair_t want_solution, int want_new_alloc, int want_unrepairable);
    if (held_solution !== want_solution || held_new_alloc !== 1'(want_new_alloc) ||
        held_unrepairable !== 1'(want_unrepairable)) begin
      $error("%s %s: solution %h new_alloc %b unrepairable %b, model %h %0d %0d", name, what, held_solution,
             held_new_alloc, held_unrepairable, want_solution, want_new_alloc, want_unrepairable);
      errors++;
    end
  endtask

  // One pass from a list of fails. The first fail may share the cycle of start
  // and the last one the cycle of finish; fails keep coming at full rate with
  // occasional gaps.
  int                queue_row[$];
  logic [DATA_W-1:0] queue_vector[$];

  task automatic drive_pass(repair_t start_value, bit from_map, int count);
    bit with_start = ($urandom_range(0, 3) == 0);
    bit with_finish = ($urandom_range(0, 3) == 0);
    int number     = 0;
    int forced;

    if ($value$plusargs("start_with_fail=%d", forced)) with_start = forced[0];
    if ($value$plusargs("finish_with_fail=%d", forced)) with_finish = forced[0];

    idle_inputs();
    start = 1'b1;
    live  = start_value;
    if ($test$plusargs("verbose")) $display("  start with fail %b, finish with fail %b", with_start, with_finish);
    if (!with_start || count == 0) begin
      tick();
      idle_inputs();
    end
    while (number < count) begin
      bit [255:0] vector;
      int row;

      if (from_map) begin
        row = cmb_ra_map_get(SLOT, number, vector);
      end else begin
        row   = queue_row[number];
        vector = queue_vector[number];
      end
      fail_valid  = 1'b1;
      fail_row    = ROW_W'(row);
      fail_vector = vector;
      number++;
      if (verbose) $display("  drive %0d of %0d at %0t", number, count, $time);
      if (number == count && with_finish) finish = 1'b1;
      tick();
      idle_inputs();
      if (number < count && $urandom_range(0, 99) < gap_percent) idle($urandom_range(1, 3));
    end
    if (!with_finish || count == 0) begin
      finish = 1'b1;
      tick();
    end
    wait_done();
  endtask

  // A pass from the SystemVerilog queue, checked against the model fed the same fails
  task automatic queue_pass(string what, repair_t start_value);
    bit [67:0] want;
    int want_new_alloc, want_unrepairable;

    cmb_ra_begin(SLOT, TYPE, start_value);
    foreach (queue_row[n]) cmb_ra_fail(SLOT, queue_row[n], queue_vector[n]);
    void'(cmb_ra_end(SLOT, want, want_new_alloc, want_unrepairable));
    if ($test$plusargs("verbose")) begin
      $display("%s %s: live %h", name, what, start_value);
      foreach (queue_row[n]) $display("  fail row %0d vector %h", queue_row[n], queue_vector[n][WIDTH-1:0]);
    end
    drive_pass(start_value, 1'b0, queue_row.size());
    compare(what, repair_t'(want), want_new_alloc, want_unrepairable);
  endtask

  function automatic void push(int row, int io0, int io1 = -1, int io2 = -1);
    logic [DATA_W-1:0] vector = '0;
    vector[io0] = 1'b1;
    if (io1 >= 0) vector[io1] = 1'b1;
    if (io2 >= 0) vector[io2] = 1'b1;
    queue_row.push_back(row);
    queue_vector.push_back(vector);
  endfunction

  task automatic expect_spare_row(string what, int index, bit enable, bit retired, int row);
    if (held_solution.rows[index].enable !== enable || held_solution.rows[index].retired !== retired ||
        ((enable || retired) && held_solution.rows[index].row !== ROW_W'(row))) begin
      $error("%s %s: spare row %0d is %b/%b/%0d, expected %b/%b/%0d", name, what, index,
             held_solution.rows[index].enable, held_solution.rows[index].retired, held_solution.rows[index].row,
             enable, retired, row);
      errors++;
    end
  endtask

  task automatic expect_spare_col(string what, int index, bit enable, bit retired, int io);
    if (held_solution.cols[index].enable !== enable || held_solution.cols[index].retired !== retired ||
        ((enable || retired) && held_solution.cols[index].io !== IO_W'(io))) begin
      $error("%s %s: spare column %0d is %b/%b/%0d, expected %b/%b/%0d", name, what, index,
             held_solution.cols[index].enable, held_solution.cols[index].retired, held_solution.cols[index].io,
             enable, retired, io);
      errors++;
    end
  endtask

  task automatic expect_flags(string what, bit want_new_alloc, bit want_unrepairable);
    if (held_new_alloc !== want_new_alloc || held_unrepairable !== want_unrepairable) begin
      $error("%s %s: new_alloc %b unrepairable %b, expected %b %b", name, what, held_new_alloc,
             held_unrepairable, want_new_alloc, want_unrepairable);
      errors++;
    end
  endtask

  task automatic reset_dut();
    idle_inputs();
    rst_n = 1'b0;
    tick();
    tick();
    rst_n = 1'b1;
    if (done !== 1'b0 || solution !== '0 || new_alloc !== 1'b0 || unrepairable !== 1'b0) begin
      $error("%s: outputs not 0 after reset", name);
      errors++;
    end
  endtask

  `include "tb_ra_cases.svh"

  // Random fault maps, each through up to MAX_PASSES passes like the scheduler's repair passes
  task automatic random_maps(int maps, int seed);
    int repairable = 0, repaired = 0, misses = 0;

    for (int index = 0; index < maps; index++) begin
      bit [67:0] register;
      bit clean = 1'b0;
      int provable;

      cmb_ra_map_new(SLOT, TYPE, seed, index);
      cmb_ra_map_live(SLOT, register);
      provable = cmb_ra_map_repairable(SLOT);
      gap_percent = ($urandom_range(0, 3) == 0) ? 0 : 20;

      for (int pass = 1; pass <= MAX_PASSES; pass++) begin
        bit [67:0] want;
        int want_new_alloc, want_unrepairable;
        int count = cmb_ra_map_pass(SLOT, register);

        if (count == 0) begin
          clean = 1'b1;
          break;
        end
        void'(cmb_ra_map_predict(SLOT, register, want, want_new_alloc, want_unrepairable));
        drive_pass(repair_t'(register), 1'b1, count);
        compare($sformatf("map %0d pass %0d", index, pass), repair_t'(want), want_new_alloc,
                want_unrepairable);
        if (held_unrepairable || !held_new_alloc) break;
        register = 68'(held_solution);
      end

      if (clean && !cmb_ra_map_check(SLOT, register)) begin
        $error("%s map %0d: clean pass with a failing cell left", name, index);
        errors++;
      end
      if (provable) begin
        repairable++;
        if (clean) repaired++;
        else begin
          misses++;
          $display("MISS %s map %0d: repairable, not repaired in %0d passes", name, index, MAX_PASSES);
          cmb_ra_map_print(SLOT);
        end
      end else if (clean) begin
        $error("%s map %0d: repaired although the search finds no repair", name, index);
        errors++;
      end
    end

    $display("REPAIR %s: %0d of %0d repairable maps repaired (%0.2f%%), %0d maps, seed %0d, target 99%%",
             name, repaired, repairable, repairable ? 100.0 * repaired / repairable : 100.0, maps, seed);
    if ($test$plusargs("enforce_target") && (repairable == 0 || repaired * 100 < repairable * 99)) begin
      $error("%s: repair figure below 99%%", name);
      errors++;
    end
  endtask

  initial begin
    string test;
    int    maps, seed;

    finished = 1'b0;
    errors  = 0;
    rst_n   = 1'b0;
    idle_inputs();
    wait (run === 1'b1);
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("maps=%d", maps)) maps = 10000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();

    case (test)
      "random":   random_maps(maps, seed);
      "directed": directed_cases();
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase
    idle(DONE_DELAY + 2);
    finished = 1'b1;
  end

endmodule
