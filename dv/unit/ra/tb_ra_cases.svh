// Directed RA cases, included in tb_ra_lane

function automatic repair_t no_spares();
  return '0;
endfunction

// Random register of valid spare states for this type; sometimes two live spares share an address
function automatic repair_t random_live();
  repair_t value = '0;
  for (int k = 0; k < KIND.spare_rows; k++) begin
    int state = $urandom_range(0, 2);
    value.rows[k].enable = (state == 1);
    value.rows[k].retired = (state == 2);
    value.rows[k].row    = ROW_W'($urandom_range(0, 7));
  end
  for (int k = 0; k < KIND.spare_cols; k++) begin
    int state = $urandom_range(0, 2);
    value.cols[k].enable = (state == 1);
    value.cols[k].retired = (state == 2);
    value.cols[k].io     = IO_W'($urandom_range(0, 7));
  end
  return value;
endfunction

task automatic clear_queue();
  queue_row.delete();
  queue_vector.delete();
endtask

// Fails packed into a few rows and IOs, so that the orders meet and spares run out
task automatic small_region_fails(int count);
  clear_queue();
  for (int n = 0; n < count; n++) begin
    logic [DATA_W-1:0] vector = '0;
    int bits = ($urandom_range(0, 5) == 0) ? $urandom_range(2, 5) : 1;
    for (int b = 0; b < bits; b++) vector[$urandom_range(0, 7)] = 1'b1;
    queue_row.push_back($urandom_range(0, 7));
    queue_vector.push_back(vector);
  end
endtask

task automatic protocol_cases();
  bit [67:0] want;
  int want_new_alloc, want_unrepairable;
  repair_t start_value;

  // Clean pass keeps the register
  start_value = random_live();
  clear_queue();
  queue_pass("clean pass", start_value);
  expect_flags("clean pass", 1'b0, 1'b0);

  // Bits at and above the width are ignored
  clear_queue();
  push(1, WIDTH - 1);
  queue_vector[0][DATA_W-1:WIDTH] = '1;
  cmb_ra_begin(SLOT, TYPE, no_spares());
  cmb_ra_fail(SLOT, 1, queue_vector[0]);
  void'(cmb_ra_end(SLOT, want, want_new_alloc, want_unrepairable));
  drive_pass(no_spares(), 1'b0, 1);
  compare("bits above the width", repair_t'(want), want_new_alloc, want_unrepairable);
  expect_spare_row("bits above the width", 0, 1'b1, 1'b0, 1);

  // Fails after finish and before the next start belong to no pass
  clear_queue();
  push(2, 0);
  cmb_ra_begin(SLOT, TYPE, no_spares());
  cmb_ra_fail(SLOT, 2, queue_vector[0]);
  void'(cmb_ra_end(SLOT, want, want_new_alloc, want_unrepairable));
  idle_inputs();
  start = 1'b1;
  live  = no_spares();
  tick();
  idle_inputs();
  fail_valid  = 1'b1;
  fail_row    = ROW_W'(2);
  fail_vector = queue_vector[0];
  finish      = 1'b1;
  tick();
  for (int n = 0; n < DONE_DELAY - 1; n++) begin
    idle_inputs();
    fail_valid  = 1'b1;
    fail_row    = ROW_W'(3 + n % 4);
    fail_vector = random_data();
    tick();
  end
  wait_done();
  compare("fails after finish", repair_t'(want), want_new_alloc, want_unrepairable);
  for (int n = 0; n < 6; n++) begin
    idle_inputs();
    fail_valid  = 1'b1;
    fail_row    = ROW_W'(n);
    fail_vector = random_data();
    tick();
  end
  clear_queue();
  queue_pass("fails before start", no_spares());
  expect_flags("fails before start", 1'b0, 1'b0);

  // A second start abandons the open pass
  idle_inputs();
  start = 1'b1;
  live  = no_spares();
  tick();
  for (int n = 0; n < 8; n++) begin
    idle_inputs();
    fail_valid  = 1'b1;
    fail_row    = ROW_W'(n);
    fail_vector = random_data();
    tick();
  end
  start_value = random_live();
  small_region_fails(12);
  queue_pass("second start", start_value);

  // Reset in mid-pass
  idle_inputs();
  start = 1'b1;
  live  = random_live();
  tick();
  for (int n = 0; n < 5; n++) begin
    idle_inputs();
    fail_valid  = 1'b1;
    fail_row    = ROW_W'(n);
    fail_vector = random_data();
    tick();
  end
  reset_dut();
  small_region_fails(10);
  queue_pass("after reset", random_live());

  // Reset in the cycles between finish and done
  small_region_fails(6);
  idle_inputs();
  start = 1'b1;
  live  = no_spares();
  tick();
  foreach (queue_row[n]) begin
    idle_inputs();
    fail_valid  = 1'b1;
    fail_row    = ROW_W'(queue_row[n]);
    fail_vector = queue_vector[n];
    tick();
  end
  idle_inputs();
  finish = 1'b1;
  tick();
  idle(2);
  reset_dut();
  idle(DONE_DELAY + 2);
  if (held_solution !== '0) begin
    $error("%s: a pass cut by reset gave a result", name);
    errors++;
  end
  small_region_fails(10);
  queue_pass("after reset before done", random_live());
endtask

task automatic random_region_cases(int count);
  for (int n = 0; n < count; n++) begin
    small_region_fails($urandom_range(1, 14));
    queue_pass($sformatf("region case %0d", n), random_live());
  end
endtask

// Cases from the design review and the analysis chapter, worked by hand from it
task automatic review_cases();
  repair_t start_value;

  case (TYPE)
    TYPE_SPAD: begin
      // Faulty spare row repaired by a column
      start_value = '0;
      start_value.rows[0].enable = 1'b1;
      start_value.rows[0].row   = 5;
      start_value.rows[1].enable = 1'b1;
      start_value.rows[1].row   = 9;
      clear_queue();
      push(9, 9);
      push(9, 9);
      queue_pass("faulty spare row", start_value);
      expect_flags("faulty spare row", 1'b1, 1'b0);
      expect_spare_row("faulty spare row", 0, 1'b1, 1'b0, 5);
      expect_spare_row("faulty spare row", 1, 1'b1, 1'b0, 9);
      expect_spare_col("faulty spare row", 0, 1'b1, 1'b0, 9);
      expect_spare_col("faulty spare row", 1, 1'b0, 1'b0, 0);

      // Faulty spare row failing in more bits than free columns: retired and replaced
      start_value = '0;
      start_value.rows[0].enable = 1'b1;
      start_value.rows[0].row   = 5;
      clear_queue();
      push(5, 1, 2, 3);
      queue_pass("retire and replace", start_value);
      expect_spare_row("retire and replace", 0, 1'b0, 1'b1, 5);
      expect_spare_row("retire and replace", 1, 1'b1, 1'b0, 5);

      // Must-repair row, and a column whose fails outnumber the rows
      clear_queue();
      for (int row = 40; row < 44; row++) push(row, 7);
      push(600, 1, 50, 140);
      queue_pass("must-repair", no_spares());
      expect_spare_row("must-repair", 0, 1'b1, 1'b0, 40);
      expect_spare_row("must-repair", 1, 1'b1, 1'b0, 600);
      expect_spare_col("must-repair", 0, 1'b1, 1'b0, 7);
      expect_spare_col("must-repair", 1, 1'b0, 1'b0, 0);

      // Three word lines and a bit line: spares exhausted
      clear_queue();
      for (int k = 0; k < 3; k++) push(100 * k + 1, 0, 1, 2);
      push(900, 30);
      queue_pass("spares exhausted", no_spares());
      expect_flags("spares exhausted", 1'b0, 1'b1);
      if (held_solution !== no_spares()) begin
        $error("%s spares exhausted: solution is not live", name);
        errors++;
      end
    end

    TYPE_CACHE: begin
      // IO 10 failing everywhere plus IO 20 in rows 100 to 105
      clear_queue();
      for (int row = 0; row < ROWS; row++)
        for (int column = 0; column < KIND.mux; column++) push(row, 10, (row >= 100 && row <= 105) ? 20 : -1);
      queue_pass("IO 10 and IO 20", no_spares());
      expect_flags("IO 10 and IO 20", 1'b1, 1'b0);
      expect_spare_col("IO 10 and IO 20", 0, 1'b1, 1'b0, 10);
      expect_spare_col("IO 10 and IO 20", 1, 1'b1, 1'b0, 20);
      for (int k = 0; k < 4; k++) expect_spare_row("IO 10 and IO 20", k, 1'b1, 1'b0, k);
    end

    TYPE_TB: begin
      // A retired spare row is not allocated again
      start_value = '0;
      start_value.rows[0].retired = 1'b1;
      start_value.rows[0].row    = 2;
      start_value.rows[1].enable = 1'b1;
      start_value.rows[1].row    = 4;
      clear_queue();
      push(4, 3);
      queue_pass("retired spare", start_value);
      expect_spare_row("retired spare", 0, 1'b0, 1'b1, 2);
      expect_spare_row("retired spare", 1, 1'b1, 1'b0, 4);
      expect_spare_col("retired spare", 0, 1'b1, 1'b0, 3);
      clear_queue();
      push(2, 1, 2);
      queue_pass("retired spare, two bits", start_value);
      expect_flags("retired spare, two bits", 1'b0, 1'b1);
    end

    TYPE_TA: begin
      // The two examples of the analysis chapter
      clear_queue();
      push(3, 5);
      push(9, 5);
      push(12, 1, 2, 3);
      queue_pass("fresh memory", no_spares());
      expect_spare_row("fresh memory", 0, 1'b1, 1'b0, 3);
      expect_spare_row("fresh memory", 1, 1'b1, 1'b0, 12);
      expect_spare_col("fresh memory", 0, 1'b1, 1'b0, 5);
      expect_spare_col("fresh memory", 1, 1'b0, 1'b0, 0);

      start_value = '0;
      start_value.rows[0].enable = 1'b1;
      start_value.rows[0].row   = 4;
      start_value.cols[0].enable = 1'b1;
      start_value.cols[0].io    = 6;
      clear_queue();
      push(4, 2, 7, 8);
      push(10, 6);
      queue_pass("faulty live spares", start_value);
      expect_spare_row("faulty live spares", 0, 1'b0, 1'b1, 4);
      expect_spare_row("faulty live spares", 1, 1'b1, 1'b0, 4);
      expect_spare_col("faulty live spares", 0, 1'b0, 1'b1, 6);
      expect_spare_col("faulty live spares", 1, 1'b1, 1'b0, 6);
    end

    TYPE_TC: begin
      // Retired column: two rows with one spare row left
      start_value = '0;
      start_value.cols[0].retired = 1'b1;
      start_value.cols[0].io     = 2;
      clear_queue();
      push(3, 2);
      push(5, 2);
      queue_pass("retired column", start_value);
      expect_flags("retired column", 1'b0, 1'b1);
    end

    default: ;
  endcase
endtask

task automatic directed_cases();
  review_cases();
  protocol_cases();
  random_region_cases(300);
endtask
