// Repair registers and fuses: power-up load, BURN and their errors and resets

localparam int FUSE_PULSE_CYCLES = 20;

function automatic int spare_count(input int mem);
  return int'(MEM_TYPES[type_of(mem)].spare_rows + MEM_TYPES[type_of(mem)].spare_cols);
endfunction

// Model and eFuse macro hold the same words
function automatic void efuse_from_model();
  for (int w = 0; w < 256; w++) efuse.words[w] = cmb_fuse_get_word(w);
endfunction

function automatic void model_from_efuse();
  for (int w = 0; w < 256; w++) cmb_fuse_set_word(w, int'(efuse.words[w]));
endfunction

function automatic void efuse_compare(input string what);
  int prints;
  prints = 0;
  for (int w = 0; w < 256; w++) begin
    if (efuse.words[w] !== cmb_fuse_get_word(w) && prints < 6) begin
      fail($sformatf("%s: eFuse word %0d is %h, model %h", what, w, efuse.words[w],
                     cmb_fuse_get_word(w)));
      prints++;
    end
  end
endfunction

// The repair ports against the model's fused values
function automatic void repair_compare(input string what);
  int rows;
  int value;
  bit enable;
  int address;
  for (int m = 0; m < NUM_MEMS; m++) begin
    rows = int'(MEM_TYPES[type_of(m)].spare_rows);
    for (int s = 0; s < MAX_SPARE_ROWS + MAX_SPARE_COLS; s++) begin
      bit exists;
      exists = s < MAX_SPARE_ROWS ? s < rows : s - MAX_SPARE_ROWS < int'(MEM_TYPES[type_of(m)].spare_cols);
      if (!exists) begin
        value = 0;
      end else begin
        value = cmb_fuse_spare(m, s < MAX_SPARE_ROWS ? s : rows + s - MAX_SPARE_ROWS);
      end
      if (s < MAX_SPARE_ROWS) begin
        enable  = mem_rep_row_en[m][s];
        address = int'(mem_rep_row[m][s]);
      end else begin
        enable  = mem_rep_col_en[m][s - MAX_SPARE_ROWS];
        address = int'(mem_rep_col_io[m][s - MAX_SPARE_ROWS]);
      end
      if (enable !== value[16] || (value[16] && address != (value & 16'hFFFF))) begin
        fail($sformatf("%s: mem %0d spare %s%0d enable %b address %0d, model enable %b address %0d retired %b",
                       what, m, s < MAX_SPARE_ROWS ? "row " : "column ",
                       s < MAX_SPARE_ROWS ? s : s - MAX_SPARE_ROWS, enable, address, value[16],
                       value & 16'hFFFF, value[17]));
      end
    end
  end
endfunction

// System reset, then the load: FUSE_BUSY until repair_ready, then the
// results against the model's decode of the same array
// RESULT_REPAIR_ROW and RESULT_REPAIR_COL hold the live repair registers, so
// they show the fused spares with their retired bits after a load
task automatic repair_results_compare(input string what);
  logic [31:0] rows [2];
  logic [31:0] cols;
  logic [11:0] field;
  int          value;
  int          expected;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_count(m) == 0) continue;
    reg_write(REG_RESULT_SEL, 32'(m));
    reg_read(12'h088, rows[0]);
    reg_read(12'h08C, rows[1]);
    reg_read(12'h090, cols);
    for (int s = 0; s < spare_count(m); s++) begin
      bit is_row;
      is_row = s < int'(MEM_TYPES[type_of(m)].spare_rows);
      if (is_row) begin
        field = rows[s / 2][16 * (s % 2) +: 12];
        value = int'(field[9:0]) | int'(field[10]) << 16 | int'(field[11]) << 17;
      end else begin
        field = 12'(cols[16 * (s - int'(MEM_TYPES[type_of(m)].spare_rows)) +: 10]);
        value = int'(field[7:0]) | int'(field[8]) << 16 | int'(field[9]) << 17;
      end
      expected = cmb_fuse_spare(m, s);
      if (value != expected) begin
        fail($sformatf("%s: mem %0d spare %0d reads %h in the result window, model %h", what, m, s,
                       value, expected));
      end
    end
  end
endtask

task automatic fuse_reset_and_load(input string what);
  logic [31:0] status;
  logic [31:0] fuse_status;
  logic [31:0] error;
  int          images;
  longint      start;
  images = cmb_fuse_load();
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  start = cycle;
  reg_read(REG_STATUS, status);
  if (status[ST_FUSE_BUSY] !== 1'b1 || status[ST_REPAIR_READY] !== 1'b0) begin
    fail($sformatf("%s: STATUS %h during the load", what, status));
  end
  wait_repair_ready();
  $display("%s: load took %0d cycles", what, cycle - start);
  reg_read(REG_STATUS, status);
  if (status[ST_FUSE_BUSY] !== 1'b0 || status[ST_REPAIR_READY] !== 1'b1) begin
    fail($sformatf("%s: STATUS %h after the load", what, status));
  end
  reg_read(REG_FUSE_STATUS, fuse_status);
  if (fuse_status[7:0] != 8'(images) || fuse_status[15:8] != 8'(cmb_fuse_bad_images()) ||
      fuse_status[24:16] != 9'(cmb_fuse_next_word()) || fuse_status[27:25] != 3'(MODEL_BURN_NONE) ||
      fuse_status[31:28] != 0) begin
    fail($sformatf("%s: FUSE_STATUS %h, model images %0d bad %0d next word %0d", what, fuse_status,
                   images, cmb_fuse_bad_images(), cmb_fuse_next_word()));
  end
  reg_read(REG_ERROR, error);
  if (error[ERR_IMAGE] !== (cmb_fuse_bad_images() > 0)) begin
    fail($sformatf("%s: ERROR %h with %0d bad images", what, error, cmb_fuse_bad_images()));
  end
  repair_compare(what);
  repair_results_compare(what);
  reg_write(REG_ERROR, 32'h3F);
  reg_write(REG_IRQ_STATUS, 32'h7);
endtask

// Takes the loaded repair registers as the values a BURN must preserve
function automatic void present_from_loaded();
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) void'(cmb_fuse_set_present(m, s, cmb_fuse_spare(m, s)));
  end
endfunction

// BURN to its end: the result and the whole array against the model
task automatic fuse_burn(input int expected, input string what, input bit compare = 1'b1);
  logic [31:0] status;
  logic [31:0] fuse_status;
  logic [31:0] error;
  longint      start;
  reg_write(REG_FUSE_PULSE, FUSE_PULSE_CYCLES);
  reg_write(REG_ERROR, 32'h3F);
  reg_write(REG_CTRL, CMD_BURN);
  start = cycle;
  reg_read(REG_STATUS, status);
  if (status[ST_FUSE_BUSY] !== 1'b1) fail($sformatf("%s: FUSE_BUSY not set by BURN (%h)", what, status));
  reg_read(REG_FUSE_STATUS, fuse_status);
  if (fuse_status[27:25] != 0) fail($sformatf("%s: BURN_RESULT %0d while running", what, fuse_status[27:25]));
  wait_status(ST_FUSE_BUSY, 1'b0, 4000000, status, 200);
  reg_read(REG_FUSE_STATUS, fuse_status);
  $display("%s: burn took %0d cycles, FUSE_STATUS %h, %0d pulses so far", what, cycle - start,
           fuse_status, efuse.pulses);
  if (fuse_status[27:25] != 3'(expected)) begin
    fail($sformatf("%s: BURN_RESULT %0d, expected %0d", what, fuse_status[27:25], expected));
  end
  reg_read(REG_ERROR, error);
  if (error[ERR_BURN] !== (expected >= MODEL_BURN_NO_ROOM)) begin
    fail($sformatf("%s: ERROR %h after a burn ending %0d", what, error, expected));
  end
  if (compare) begin
    efuse_compare(what);
    if (fuse_status[24:16] != 9'(cmb_fuse_next_word())) begin
      fail($sformatf("%s: NEXT_WORD %0d, model %0d", what, fuse_status[24:16], cmb_fuse_next_word()));
    end
  end
  reg_write(REG_ERROR, 32'h3F);
  reg_write(REG_IRQ_STATUS, 32'h7);
endtask

// A random plan over every spare, written at word at
function automatic int random_image(input int at, input int density);
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) begin
      int roll;
      int width;
      roll  = $urandom_range(99);
      width = s < int'(MEM_TYPES[type_of(m)].spare_rows) ? clog2_of(MEM_TYPES[type_of(m)].rows)
                                                         : clog2_of(MEM_TYPES[type_of(m)].width);
      if (roll < density) void'(cmb_fuse_plan(m, s, MODEL_FUSE_LOAD, $urandom_range((1 << width) - 1)));
      else if (roll < density + 10) void'(cmb_fuse_plan(m, s, MODEL_FUSE_RETIRE, 0));
    end
  end
  return cmb_fuse_encode(at);
endfunction

// Power-up loads of hand-made arrays
task automatic test_fuse_load(input int seed);
  int at;
  int words;
  power_up();
  model_setup(2);

  cmb_fuse_clear();
  efuse.clear();
  fuse_reset_and_load("empty array");

  // Three images: loads, a retire and a later image overriding an earlier one
  void'(cmb_fuse_plan(0, 0, MODEL_FUSE_LOAD, 3));
  void'(cmb_fuse_plan(1, 1, MODEL_FUSE_LOAD, 19));
  at = cmb_fuse_encode(0);
  void'(cmb_fuse_plan(0, 0, MODEL_FUSE_RETIRE, 0));
  void'(cmb_fuse_plan(0, 3, MODEL_FUSE_LOAD, 1));
  at += cmb_fuse_encode(at);
  void'(cmb_fuse_plan(1, 1, MODEL_FUSE_LOAD, 7));
  at += cmb_fuse_encode(at + 2);
  efuse_from_model();
  fuse_reset_and_load("three images");

  // A LENGTH bit that did not blow, and a good image after it
  cmb_fuse_clear();
  void'(cmb_fuse_plan(0, 1, MODEL_FUSE_LOAD, 9));
  void'(cmb_fuse_plan(1, 0, MODEL_FUSE_LOAD, 4));
  words = cmb_fuse_encode(0);
  for (int b = 15; b >= 0; b--) begin
    if (cmb_fuse_get_word(1) & (1 << b)) begin
      cmb_fuse_set_word(1, cmb_fuse_get_word(1) & ~(1 << b));
      break;
    end
  end
  void'(cmb_fuse_plan(0, 2, MODEL_FUSE_LOAD, 5));
  void'(cmb_fuse_encode(words));
  efuse_from_model();
  fuse_reset_and_load("short LENGTH, then a good image");
  if (cmb_fuse_bad_images() != 1) fail("short LENGTH case: the model does not see one bad image");

  // A damaged check word and a stray marker
  cmb_fuse_clear();
  void'(cmb_fuse_plan(2, 0, MODEL_FUSE_LOAD, 2));
  words = cmb_fuse_encode(3);
  cmb_fuse_set_word(3 + words - 1, cmb_fuse_get_word(3 + words - 1) ^ 32'h0010_0000);
  cmb_fuse_set_word(20, 32'hC3A5_5A3C);
  void'(cmb_fuse_plan(2, 1, MODEL_FUSE_LOAD, 6));
  void'(cmb_fuse_encode(22));
  efuse_from_model();
  fuse_reset_and_load("bad check word and a stray marker");

  // Random arrays
  for (int round = 0; round < 4; round++) begin
    cmb_fuse_clear();
    at = $urandom_range(3);
    for (int image = 0; image < 3 + round; image++) begin
      words = random_image(at, 30 + 10 * round);
      if (words > 0) at += words + $urandom_range(2);
    end
    efuse_from_model();
    fuse_reset_and_load($sformatf("random array %0d", round));
  end

  // A test runs with the fused repairs in place
  run_full(2, ALL_MEMS, 1'b0, "March C- with fused repairs");
  repair_compare("after March C-");
endtask

// START and BURN refused with NOT_READY during the load, over APB and JTAG
task automatic test_fuse_not_ready(input int seed);
  logic [31:0] status;
  logic [31:0] error;
  logic        refused;
  int          tried;
  power_up();
  model_setup(2);
  cmb_fuse_clear();
  for (int image = 0, at = 0; image < 6; image++) at += random_image(at, 60);
  efuse_from_model();
  void'(cmb_fuse_load());
  apb.idle_max = 0;
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  tried = 0;
  // START by APB and by JTAG early in the load, then BURN by APB, which
  // does no harm if it lands just after repair_ready
  for (int attempt = 0; attempt < 6 && repair_ready !== 1'b1; attempt++) begin
    use_jtag = (attempt == 1);
    host_access(1'b1, REG_CTRL, attempt < 2 ? CMD_START : CMD_BURN, status, refused);
    use_jtag = 1'b0;
    if (repair_ready !== 1'b1) begin
      tried++;
      if (refused !== 1'b1) fail($sformatf("command %0d accepted before repair_ready", attempt));
      reg_read(REG_ERROR, error);
      if (error[ERR_NOT_READY] !== 1'b1) fail($sformatf("ERROR %h after a refused command", error));
      reg_write(REG_ERROR, 32'h3F);
      reg_read(REG_STATUS, status);
      if (status[ST_FUSE_BUSY] !== 1'b1 && repair_ready !== 1'b1) fail($sformatf("STATUS %h during the load", status));
    end
    repeat ($urandom_range(60)) @(posedge clk);
  end
  if (tried < 3) fail($sformatf("only %0d commands tried before the load ended", tried));
  wait_repair_ready();
  wait_status(ST_FUSE_BUSY, 1'b0, 100000, status, 20);
  reg_write(REG_ERROR, 32'h3F);
  reg_expect(REG_STATUS, 32'h0, 32'h1, "BUSY after refused STARTs");
  repair_compare("after the refused commands");
  run_full(2, ALL_MEMS, 1'b0, "March C- after the load");
endtask

// Repairs in the registers that the fuses do not hold yet. With no analysis
// in the build, the registers are loaded from the array with the planned
// image added, and the array is then put back as it was, which only a
// testbench can do.
int fuse_saved [256];

task automatic registers_with_plan(input string what);
  void'(cmb_fuse_load());
  for (int w = 0; w < 256; w++) fuse_saved[w] = cmb_fuse_get_word(w);
  if (cmb_fuse_encode(cmb_fuse_next_word()) < 0) fail($sformatf("%s: planned image does not fit", what));
  efuse_from_model();
  fuse_reset_and_load(what);
  present_from_loaded();
  for (int w = 0; w < 256; w++) cmb_fuse_set_word(w, fuse_saved[w]);
  efuse_from_model();
  void'(cmb_fuse_load());
endtask

// BURN: nothing to burn, repairs not fused yet, a second insertion that
// retires a fused spare, no room, a verify mismatch
task automatic test_fuse_burn(input int seed);
  int at;
  int header;
  int result;
  power_up();
  model_setup(2);
  cmb_fuse_clear();
  efuse.clear();
  efuse.pulse_required = FUSE_PULSE_CYCLES;
  fuse_reset_and_load("empty array");
  present_from_loaded();
  fuse_burn(cmb_fuse_burn(), "nothing to burn");

  // First insertion
  void'(cmb_fuse_plan(0, 0, MODEL_FUSE_LOAD, 3));
  void'(cmb_fuse_plan(0, 2, MODEL_FUSE_LOAD, 11));
  void'(cmb_fuse_plan(1, 1, MODEL_FUSE_LOAD, 19));
  void'(cmb_fuse_plan(2, 1, MODEL_FUSE_LOAD, 7));
  registers_with_plan("first insertion, repairs in the registers");
  result = cmb_fuse_burn();
  if (result != MODEL_BURN_GOOD) fail($sformatf("model burn gives %0d", result));
  fuse_burn(result, "first insertion burn");
  fuse_reset_and_load("after the first burn");

  // Second insertion: a fused spare row found bad and retired, new loads
  void'(cmb_fuse_plan(0, 0, MODEL_FUSE_RETIRE, 0));
  void'(cmb_fuse_plan(0, 1, MODEL_FUSE_LOAD, 3));
  void'(cmb_fuse_plan(0, 3, MODEL_FUSE_LOAD, 14));
  void'(cmb_fuse_plan(1, 0, MODEL_FUSE_LOAD, 2));
  registers_with_plan("second insertion, repairs in the registers");
  result = cmb_fuse_burn();
  if (result != MODEL_BURN_GOOD) fail($sformatf("model burn gives %0d", result));
  fuse_burn(result, "second insertion burn");
  fuse_reset_and_load("after the second burn, both images merged");
  present_from_loaded();
  fuse_burn(cmb_fuse_burn(), "nothing new after the second burn");

  // No room: programmed words up to 253 leave two words free
  void'(cmb_fuse_plan(2, 0, MODEL_FUSE_LOAD, 9));
  registers_with_plan("repairs for a full array");
  for (int w = cmb_fuse_next_word(); w < 254; w++) cmb_fuse_set_word(w, 32'h0000_0001);
  efuse_from_model();
  result = cmb_fuse_burn();
  if (result != MODEL_BURN_NO_ROOM) fail($sformatf("model burn gives %0d, expected no room", result));
  fuse_burn(result, "no room");

  // Verify mismatch: a LENGTH bit that does not blow stops the burn after
  // the header, the next burn appends after it, and a load skips the short
  // image and takes the good one
  cmb_fuse_clear();
  efuse.clear();
  void'(cmb_fuse_plan(0, 0, MODEL_FUSE_LOAD, 3));
  void'(cmb_fuse_encode(0));
  efuse_from_model();
  void'(cmb_fuse_plan(1, 2, MODEL_FUSE_LOAD, 5));
  void'(cmb_fuse_plan(2, 0, MODEL_FUSE_LOAD, 12));
  registers_with_plan("repairs for the verify case");
  result = cmb_fuse_burn();
  at     = cmb_fuse_burn_word();
  header = cmb_fuse_get_word(at + 1);
  for (int b = 0; b < 16; b++) begin
    if (header[b]) begin
      efuse.stick(at + 1, b);
      header[b] = 1'b0;
      break;
    end
  end
  for (int w = at + 2; w < 256; w++) cmb_fuse_set_word(w, 0);
  cmb_fuse_set_word(at + 1, header);
  void'(cmb_fuse_load());
  fuse_burn(MODEL_BURN_VERIFY, "verify mismatch in LENGTH", 1'b0);
  efuse_compare("verify mismatch in LENGTH");
  result = cmb_fuse_burn();
  fuse_burn(result, "burn after a verify mismatch");
  fuse_reset_and_load("short image skipped, good image after it");
  if (cmb_fuse_bad_images() != 1) fail("verify case: the model does not see one bad image");
  efuse.clear();
endtask

// System reset and TRST during a burn
task automatic test_fuse_burn_resets(input int seed);
  int result;
  power_up();
  model_setup(2);
  cmb_fuse_clear();
  efuse.clear();
  efuse.pulse_required = FUSE_PULSE_CYCLES;
  fuse_reset_and_load("empty array");

  // System reset after the marker and header are written, in the payload:
  // the partial image is skipped at the next load and the soft repairs are
  // gone
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) void'(cmb_fuse_plan(m, s, MODEL_FUSE_LOAD, 1 + s));
  end
  registers_with_plan("repairs for the reset case");
  reg_write(REG_FUSE_PULSE, FUSE_PULSE_CYCLES);
  reg_write(REG_CTRL, CMD_BURN);
  wait (efuse.pulses >= 40);
  @(posedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  if (efuse_pgm !== 1'b0 || efuse_rd !== 1'b0) fail("eFuse strobes during reset");
  model_from_efuse();
  fuse_reset_and_load("after a reset in a burn");
  if (cmb_fuse_bad_images() != 1) fail($sformatf("reset in a burn: %0d bad images", cmb_fuse_bad_images()));

  // The next burn appends after the last programmed word
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) void'(cmb_fuse_plan(m, s, MODEL_FUSE_LOAD, 2 + s));
  end
  registers_with_plan("repairs after the reset");
  result = cmb_fuse_burn();
  if (result != MODEL_BURN_GOOD) fail($sformatf("model burn gives %0d", result));
  fuse_burn(result, "burn after a reset in a burn");
  fuse_reset_and_load("after the burn that followed the reset");

  // TRST during a burn: the burn runs to its end
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) void'(cmb_fuse_plan(m, s, MODEL_FUSE_RETIRE, 0));
  end
  registers_with_plan("retires for the TRST case");
  result = cmb_fuse_burn();
  fork
    fuse_burn(result, "TRST in a burn");
    begin
      wait (efuse.pulses >= 5);
      jtag.pulse_trst(40.0);
      jtag.select_regacc();
    end
  join
  fuse_reset_and_load("after TRST in a burn");
  efuse.clear();
endtask

// The repair registers as RESULT_REPAIR_ROW and RESULT_REPAIR_COL show them,
// handed to the model as the values a BURN must preserve
task automatic present_from_results();
  logic [31:0] rows [2];
  logic [31:0] cols;
  logic [11:0] field;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_count(m) == 0) continue;
    reg_write(REG_RESULT_SEL, 32'(m));
    reg_read(12'h088, rows[0]);
    reg_read(12'h08C, rows[1]);
    reg_read(12'h090, cols);
    for (int s = 0; s < int'(MEM_TYPES[type_of(m)].spare_rows); s++) begin
      field = rows[s / 2][16 * (s % 2) +: 12];
      void'(cmb_fuse_set_present(m, s, int'(field[9:0]) | int'(field[10]) << 16 | int'(field[11]) << 17));
    end
    for (int s = 0; s < int'(MEM_TYPES[type_of(m)].spare_cols); s++) begin
      field = 12'(cols[16 * s +: 10]);
      void'(cmb_fuse_set_present(m, int'(MEM_TYPES[type_of(m)].spare_rows) + s,
                                 int'(field[7:0]) | int'(field[8]) << 16 | int'(field[9]) << 17));
    end
  end
endtask

// One March C- run in repair mode; memory 0 must end repaired
task automatic fuse_repair_run(input string what);
  logic [31:0] status;
  logic [31:0] result;
  logic [DATA_W-1:0] col_fail;
  predict_and_arm(ALL_MEMS, 1'b1);
  monitor_repeats = 1'b1;
  host_setup(2, ALL_MEMS);
  reg_write(REG_MODE, 32'h0000_0310);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  wait_done(4 * 3 * model_total_ops(ALL_MEMS) + 20000, status);
  monitor_repeats = 1'b0;
  read_result(0, result, col_fail);
  $display("%s: mem 0 RESULT_STATUS %h, STATUS %h", what, result, status);
  if (result[3:0] !== 4'b0111) fail($sformatf("%s: mem 0 not repaired (RESULT_STATUS %h)", what, result));
  reg_write(REG_MODE, 32'h0000_0300);
  clear_irq();
endtask

// March C- without repair mode: memory 0 must pass with the fused spares
task automatic fuse_clean_run(input string what);
  logic [31:0] status;
  logic [31:0] result;
  logic [DATA_W-1:0] col_fail;
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(2, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  read_result(0, result, col_fail);
  $display("%s: mem 0 RESULT_STATUS %h", what, result);
  if (result[1:0] !== 2'b01) fail($sformatf("%s: mem 0 fails with its fused repairs (RESULT_STATUS %h)", what, result));
  clear_irq();
endtask

// Test insertions on memory 0 (ta on tb_one): faults, repair passes, BURN,
// system reset, load and a clean run; then a second insertion with new
// faults and a faulty fused spare, whose repairs merge with the first
task automatic test_fuse_flow(input int seed);
  int result;
  power_up();
  cmb_fuse_clear();
  efuse.clear();
  efuse.pulse_required = FUSE_PULSE_CYCLES;
  model_setup(2);
  fuse_reset_and_load("empty array");

  // First insertion: one stuck cell
  void'(cmb_model_add_fault(0, FAULT_STUCK_AT, 5, 3, 0, 0, 1, 0));
  fuse_repair_run("first insertion");
  present_from_results();
  result = cmb_fuse_burn();
  if (result != MODEL_BURN_GOOD) fail($sformatf("first insertion: model burn gives %0d", result));
  fuse_burn(result, "first insertion burn");
  fuse_reset_and_load("first insertion, reloaded");
  fuse_clean_run("first insertion, clean run");

  // Second insertion: a new stuck cell elsewhere, and the fused spare of
  // the first insertion goes bad
  for (int s = 0; s < int'(MEM_TYPES[type_of(0)].spare_rows); s++) begin
    if (mem_rep_row_en[0][s] === 1'b1) g_mem[0].sram.bad_row_spare = s;
  end
  if (g_mem[0].sram.bad_row_spare < 0) begin
    for (int s = 0; s < int'(MEM_TYPES[type_of(0)].spare_cols); s++) begin
      if (mem_rep_col_en[0][s] === 1'b1) g_mem[0].sram.bad_col_spare = s;
    end
  end
  g_mem[0].sram.bad_row_io = 7;
  $display("second insertion: spare row %0d, spare column %0d made faulty",
           g_mem[0].sram.bad_row_spare, g_mem[0].sram.bad_col_spare);
  void'(cmb_model_add_fault(0, FAULT_STUCK_AT, 40, 12, 0, 0, 0, 0));
  fuse_repair_run("second insertion");
  present_from_results();
  result = cmb_fuse_burn();
  if (result != MODEL_BURN_GOOD) fail($sformatf("second insertion: model burn gives %0d", result));
  fuse_burn(result, "second insertion burn");
  fuse_reset_and_load("second insertion, reloaded with both images");
  if (cmb_fuse_load() != 2) fail("second insertion: the model does not see two images");
  fuse_clean_run("second insertion, clean run");
  g_mem[0].sram.bad_row_spare = -1;
  g_mem[0].sram.bad_col_spare = -1;
endtask
