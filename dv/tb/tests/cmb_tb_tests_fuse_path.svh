// Power-up load of a preloaded fuse image and one BURN, end to end

localparam int FUSE_KEEP = 0, FUSE_LOAD = 1, FUSE_RETIRE = 2;
localparam int FUSE_MAX_SPARES = MAX_SPARE_ROWS + MAX_SPARE_COLS;
localparam int BURN_GOOD = 1, BURN_NOTHING = 2;

typedef int fuse_plan_t [NUM_MEMS][FUSE_MAX_SPARES];

function automatic int spare_total(input int mem);
  return MEM_TYPES[type_of(mem)].spare_rows + MEM_TYPES[type_of(mem)].spare_cols;
endfunction

function automatic int spare_width(input int mem, input int spare);
  if (spare < MEM_TYPES[type_of(mem)].spare_rows) return clog2_of(MEM_TYPES[type_of(mem)].rows);
  return clog2_of(MEM_TYPES[type_of(mem)].width);
endfunction

// Image words from per-spare actions and addresses, as the specification lays them out
function automatic void fuse_image(input fuse_plan_t action, input fuse_plan_t address,
                                   output logic [31:0] words[$]);
  bit          payload[$];
  bit          present;
  logic [31:0] word;
  logic [31:0] check;
  int          length;

  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_total(m) == 0) continue;
    present = 1'b0;
    for (int k = 0; k < spare_total(m); k++) present |= action[m][k] != FUSE_KEEP;
    payload.push_back(present);
    if (!present) continue;
    for (int k = 0; k < spare_total(m); k++) begin
      payload.push_back(action[m][k] == FUSE_LOAD);
      payload.push_back(action[m][k] == FUSE_RETIRE);
      if (action[m][k] == FUSE_LOAD) begin
        for (int b = 0; b < spare_width(m, k); b++) payload.push_back(address[m][k][b]);
      end
    end
  end

  length = payload.size();
  words.delete();
  words.push_back(EFUSE_MARKER);
  words.push_back({~16'(length), 16'(length)});
  for (int w = 0; w < (length + 31) / 32; w++) begin
    word = '0;
    for (int b = 0; b < 32 && 32 * w + b < length; b++) word[b] = payload[32*w+b];
    words.push_back(word);
  end
  check = EFUSE_CHECK_SEED;
  foreach (words[i]) check = {check[30:0], check[31]} ^ words[i];
  words.push_back(check);
endfunction

// Repair port of every memory against the expected spares
task automatic expect_repair_ports(input fuse_plan_t enable, input fuse_plan_t address,
                                   input string what);
  int rows;
  for (int m = 0; m < NUM_MEMS; m++) begin
    rows = MEM_TYPES[type_of(m)].spare_rows;
    for (int k = 0; k < FUSE_MAX_SPARES; k++) begin
      logic en;
      int   value;
      if (k < MAX_SPARE_ROWS) begin
        en    = mem_rep_row_en[m][k];
        value = mem_rep_row[m][k];
      end else begin
        en    = mem_rep_col_en[m][k-MAX_SPARE_ROWS];
        value = mem_rep_col_io[m][k-MAX_SPARE_ROWS];
      end
      // Spare k of the plan is row k or column k - rows
      if (k < rows || (k >= MAX_SPARE_ROWS && k - MAX_SPARE_ROWS < spare_total(m) - rows)) begin
        int plan_index;
        plan_index = (k < rows) ? k : rows + k - MAX_SPARE_ROWS;
        if (en !== 1'(enable[m][plan_index]) ||
            (en === 1'b1 && value != address[m][plan_index])) begin
          fail($sformatf("%s: memory %0d %s %0d is %b/%0d, expected %0d/%0d", what, m,
                         k < MAX_SPARE_ROWS ? "row" : "column",
                         k < MAX_SPARE_ROWS ? k : k - MAX_SPARE_ROWS, en, value,
                         enable[m][plan_index], address[m][plan_index]));
        end
      end else if (en !== 1'b0) begin
        fail($sformatf("%s: memory %0d unused spare %0d enabled", what, m, k));
      end
    end
  end
endtask

task automatic expect_fuse_status(input int images, input int bad, input int next_word,
                                  input int result, input string what);
  reg_expect(REG_FUSE_STATUS, (32'(result) << 25) | (32'(next_word) << 16) | (32'(bad) << 8) |
             32'(images), '1, what);
endtask

task automatic wait_fuse_idle(input string what);
  logic [31:0] status;
  wait_status(ST_FUSE_BUSY, 1'b0, 400000, status, 20);
  if (status[ST_REPAIR_READY] !== 1'b1) fail($sformatf("%s: repair_ready low", what));
endtask

task automatic test_fuse_path(input int seed);
  fuse_plan_t  action;
  fuse_plan_t  address;
  fuse_plan_t  fused_enable;
  fuse_plan_t  fused_address;
  fuse_plan_t  fused_retired;
  fuse_plan_t  soft_enable;
  fuse_plan_t  soft_retired;
  fuse_plan_t  soft_address;
  logic [31:0] image[$];
  logic [31:0] first_image[$];
  repair_t     value;
  int          base;
  int          first_end;
  int          second_end;
  int          rows;
  int          repairable[$];

  for (int m = 0; m < NUM_MEMS; m++) if (spare_total(m) > 0) repairable.push_back(m);
  if (repairable.size() < 2) begin
    fail("fuse_path needs two repairable memories");
    return;
  end

  // Image A: first spare row and last spare of the first memory, a column of the last
  foreach (action[m, k]) begin
    action[m][k]  = FUSE_KEEP;
    address[m][k] = 0;
  end
  action[repairable[0]][0] = FUSE_LOAD;
  address[repairable[0]][0] = 5;
  action[repairable[0]][spare_total(repairable[0]) - 1] = FUSE_LOAD;
  address[repairable[0]][spare_total(repairable[0]) - 1] = 3;
  action[repairable[$]][spare_total(repairable[$]) - 1] = FUSE_LOAD;
  address[repairable[$]][spare_total(repairable[$]) - 1] = 2;
  fuse_image(action, address, image);
  first_image = image;

  base = 2;
  efuse.clear();
  foreach (image[i]) efuse.preload(base + i, image[i]);
  first_end = base + image.size();

  foreach (action[m, k]) begin
    fused_enable[m][k]  = action[m][k] == FUSE_LOAD;
    fused_retired[m][k] = 0;
    fused_address[m][k] = address[m][k];
  end

  // Power-up load
  power_up();
  expect_repair_ports(fused_enable, fused_address, "after loading image A");
  expect_fuse_status(1, 0, first_end, 0, "FUSE_STATUS after loading image A");

  // Soft repairs: a new row, a fused column retired, a column on the second memory
  soft_enable   = fused_enable;
  soft_retired  = fused_retired;
  soft_address  = fused_address;
  rows = MEM_TYPES[type_of(repairable[0])].spare_rows;
  soft_enable[repairable[0]][1]  = 1;
  soft_address[repairable[0]][1] = 7;
  soft_enable[repairable[0]][spare_total(repairable[0]) - 1]  = 0;
  soft_retired[repairable[0]][spare_total(repairable[0]) - 1] = 1;
  soft_enable[repairable[1]][spare_total(repairable[1]) - 1]  = 1;
  soft_address[repairable[1]][spare_total(repairable[1]) - 1] = 6;
  for (int i = 0; i < 2; i++) begin
    int m;
    m = repairable[i];
    rows = MEM_TYPES[type_of(m)].spare_rows;
    value = '0;
    for (int k = 0; k < spare_total(m); k++) begin
      if (k < rows) begin
        value.rows[k].enable  = soft_enable[m][k][0];
        value.rows[k].retired = soft_retired[m][k][0];
        value.rows[k].row     = ROW_W'(soft_address[m][k]);
      end else begin
        value.cols[k-rows].enable  = soft_enable[m][k][0];
        value.cols[k-rows].retired = soft_retired[m][k][0];
        value.cols[k-rows].io      = IO_W'(soft_address[m][k]);
      end
    end
    soft_poke_value[m] = value;
    soft_poke[m] = 1'b1;
  end
  repeat (4) @(posedge clk);
  expect_repair_ports(soft_enable, soft_address, "after the soft repairs");

  // Delta of the burn, from the rules of the specification
  foreach (action[m, k]) begin
    action[m][k]  = FUSE_KEEP;
    address[m][k] = 0;
    if (k >= spare_total(m)) continue;
    if (soft_retired[m][k]) begin
      if (!fused_retired[m][k]) action[m][k] = FUSE_RETIRE;
    end else if (soft_enable[m][k]) begin
      if (!fused_enable[m][k] || fused_retired[m][k] ||
          fused_address[m][k] != soft_address[m][k]) begin
        action[m][k]  = FUSE_LOAD;
        address[m][k] = soft_address[m][k];
      end
    end
  end
  fuse_image(action, address, image);
  second_end = first_end + image.size();

  // BURN with a pulse of three cycles
  reg_write(REG_FUSE_PULSE, 32'd3);
  efuse.pulse_required = 3;
  reg_write(REG_CTRL, CMD_BURN);
  wait_fuse_idle("BURN");
  expect_fuse_status(1, 0, second_end, BURN_GOOD, "FUSE_STATUS after BURN");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after BURN");
  for (int w = 0; w < 256; w++) begin
    logic [31:0] expected;
    expected = '0;
    if (w >= base && w < first_end) expected = first_image[w-base];
    if (w >= first_end && w < second_end) expected = image[w-first_end];
    if (efuse.peek(w) !== expected) begin
      fail($sformatf("eFuse word %0d is %h after BURN, expected %h", w, efuse.peek(w), expected));
    end
  end
  if (efuse.short_pulses != 0) fail("short program pulses");
  $display("BURN wrote %0d words at word %0d with %0d pulses, ready at cycle %0d", image.size(),
           first_end, efuse.pulses, cycle);

  // Power-up again: both images merge
  power_up();
  expect_repair_ports(soft_enable, soft_address, "after loading both images");
  expect_fuse_status(2, 0, second_end, 0, "FUSE_STATUS after loading both images");

  // Nothing left to burn
  reg_write(REG_CTRL, CMD_BURN);
  wait_fuse_idle("second BURN");
  expect_fuse_status(2, 0, second_end, BURN_NOTHING, "FUSE_STATUS after an empty BURN");
endtask

// Soft repair values of the repairable memories, through the soft-load stand-in
task automatic soft_repair(input fuse_plan_t enable, input fuse_plan_t retired,
                           input fuse_plan_t address);
  repair_t value;
  int      rows;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_total(m) == 0) continue;
    rows = MEM_TYPES[type_of(m)].spare_rows;
    value = '0;
    for (int k = 0; k < spare_total(m); k++) begin
      if (k < rows) begin
        value.rows[k].enable  = enable[m][k][0];
        value.rows[k].retired = retired[m][k][0];
        value.rows[k].row     = ROW_W'(address[m][k]);
      end else begin
        value.cols[k-rows].enable  = enable[m][k][0];
        value.cols[k-rows].retired = retired[m][k][0];
        value.cols[k-rows].io      = IO_W'(address[m][k]);
      end
    end
    soft_poke_value[m] = value;
    soft_poke[m] = 1'b1;
  end
  repeat (4) @(posedge clk);
endtask

// Next free word of the model's array after an image that ends at image_end
function automatic int next_free(input int image_end);
  int next;
  next = image_end;
  for (int w = 0; w < 256; w++) if (efuse.peek(w) != '0 && w + 1 > next) next = w + 1;
  return next;
endfunction

// A bad length field before a good image, a verify mismatch, a retry and a
// burn that does not fit
task automatic test_fuse_errors(input int seed);
  fuse_plan_t  action;
  fuse_plan_t  address;
  fuse_plan_t  zero;
  fuse_plan_t  fused_enable;
  fuse_plan_t  soft_enable;
  fuse_plan_t  soft_address;
  logic [31:0] image[$];
  logic [31:0] bad[$];
  int          repairable[$];
  int          good_base;
  int          good_end;
  int          next;
  int          stuck_word;
  int          stuck_bit;
  int          pulses;

  for (int m = 0; m < NUM_MEMS; m++) if (spare_total(m) > 0) repairable.push_back(m);
  foreach (action[m, k]) begin
    action[m][k]  = FUSE_KEEP;
    address[m][k] = 0;
    zero[m][k]    = 0;
  end

  // Bad image: every spare loaded, one LENGTH bit not blown
  foreach (repairable[i]) begin
    for (int k = 0; k < spare_total(repairable[i]); k++) begin
      action[repairable[i]][k]  = FUSE_LOAD;
      address[repairable[i]][k] = k + 1;
    end
  end
  fuse_image(action, address, bad);
  for (int b = 0; b < 16; b++) begin
    if (bad[1][b]) begin
      bad[1][b] = 1'b0;
      break;
    end
  end

  // Good image right after it: one spare row
  foreach (action[m, k]) begin
    action[m][k]  = FUSE_KEEP;
    address[m][k] = 0;
  end
  action[repairable[$]][0]  = FUSE_LOAD;
  address[repairable[$]][0] = 9;
  fuse_image(action, address, image);
  fused_enable = zero;
  fused_enable[repairable[$]][0] = 1;

  efuse.clear();
  foreach (bad[i]) efuse.preload(i, bad[i]);
  good_base = bad.size();
  foreach (image[i]) efuse.preload(good_base + i, image[i]);
  good_end = good_base + image.size();

  power_up();
  expect_repair_ports(fused_enable, address, "after a bad length and a good image");
  expect_fuse_status(1, 1, good_end, 0, "FUSE_STATUS after a bad length and a good image");
  reg_expect(REG_ERROR, 32'h20, '1, "ERROR.IMAGE_ERR after a bad image");
  reg_write(REG_ERROR, 32'h3F);

  // Verify mismatch: a 1 bit of the first payload word that does not blow
  soft_enable  = fused_enable;
  soft_address = address;
  soft_enable[repairable[0]][1]  = 1;
  soft_address[repairable[0]][1] = 3;
  soft_repair(soft_enable, zero, soft_address);
  foreach (action[m, k]) begin
    action[m][k]  = FUSE_KEEP;
    address[m][k] = 0;
  end
  action[repairable[0]][1]  = FUSE_LOAD;
  address[repairable[0]][1] = 3;
  fuse_image(action, address, image);
  stuck_word = good_end + 2;
  stuck_bit  = -1;
  for (int b = 31; b >= 0; b--) if (image[2][b]) stuck_bit = b;
  efuse.stick(stuck_word, stuck_bit);
  reg_write(REG_FUSE_PULSE, 32'd2);
  efuse.pulse_required = 2;
  reg_write(REG_CTRL, CMD_BURN);
  wait_fuse_idle("BURN with a stuck bit");
  next = next_free(good_end);
  expect_fuse_status(1, 1, next, 4, "FUSE_STATUS after a verify mismatch");
  reg_expect(REG_ERROR, 32'h10, '1, "ERROR.BURN_ERR after a verify mismatch");
  for (int w = stuck_word + 1; w < 256; w++) begin
    if (efuse.peek(w) != '0) fail($sformatf("word %0d programmed after a verify mismatch", w));
  end
  reg_write(REG_ERROR, 32'h3F);

  // The partial image is skipped at power-up, and a retry appends after it
  power_up();
  expect_repair_ports(fused_enable, soft_address, "after loading past a partial image");
  expect_fuse_status(1, 2, next, 0, "FUSE_STATUS after loading past a partial image");
  reg_write(REG_ERROR, 32'h3F);
  soft_repair(soft_enable, zero, soft_address);
  reg_write(REG_FUSE_PULSE, 32'd2);
  reg_write(REG_CTRL, CMD_BURN);
  wait_fuse_idle("retry BURN");
  expect_fuse_status(1, 2, next + image.size(), 1, "FUSE_STATUS after the retry");
  for (int i = 0; i < image.size(); i++) begin
    if (efuse.peek(next + i) !== image[i]) begin
      fail($sformatf("retry word %0d is %h, expected %h", next + i, efuse.peek(next + i), image[i]));
    end
  end
  power_up();
  expect_repair_ports(soft_enable, soft_address, "after loading the retry");
  expect_fuse_status(2, 2, next + image.size(), 0, "FUSE_STATUS after loading the retry");

  // No room: a programmed word near the end leaves fewer words than the image
  efuse.preload(253, 32'h1);
  power_up();
  expect_fuse_status(2, 2, 254, 0, "FUSE_STATUS with word 253 programmed");
  reg_write(REG_ERROR, 32'h3F);
  soft_enable[repairable[$]][1]  = 1;
  soft_address[repairable[$]][1] = 4;
  soft_repair(soft_enable, zero, soft_address);
  pulses = efuse.pulses;
  reg_write(REG_CTRL, CMD_BURN);
  wait_fuse_idle("BURN without room");
  expect_fuse_status(2, 2, 254, 3, "FUSE_STATUS after a burn without room");
  reg_expect(REG_ERROR, 32'h10, '1, "ERROR.BURN_ERR after a burn without room");
  if (efuse.pulses != pulses) fail("program pulses in a burn without room");
endtask

// TRST during a burn, which goes on to its end, and a system reset during a
// burn, after which the partly written image is skipped and a retry appends
task automatic test_fuse_resets(input int seed);
  fuse_plan_t  action;
  fuse_plan_t  address;
  fuse_plan_t  zero;
  fuse_plan_t  soft_enable;
  fuse_plan_t  soft_address;
  logic [31:0] image[$];
  int          repairable[$];
  int          start;
  int          next;
  int          bad;
  int          pulses;

  for (int m = 0; m < NUM_MEMS; m++) if (spare_total(m) > 0) repairable.push_back(m);
  foreach (zero[m, k]) zero[m][k] = 0;
  efuse.clear();
  efuse.pulse_required = 2;
  power_up();
  expect_fuse_status(0, 0, 0, 0, "FUSE_STATUS with an empty array");

  // TRST halfway through a burn
  soft_enable  = zero;
  soft_address = zero;
  soft_enable[repairable[0]][0]  = 1;
  soft_address[repairable[0]][0] = 6;
  soft_repair(soft_enable, zero, soft_address);
  action  = zero;
  address = zero;
  action[repairable[0]][0]  = FUSE_LOAD;
  address[repairable[0]][0] = 6;
  fuse_image(action, address, image);
  reg_write(REG_FUSE_PULSE, 32'd2);
  pulses = efuse.pulses;
  reg_write(REG_CTRL, CMD_BURN);
  wait (efuse.pulses >= pulses + 20);
  jtag.pulse_trst(40.0);
  jtag.reset_tap();
  jtag.select_regacc();
  wait_fuse_idle("BURN with TRST");
  expect_fuse_status(0, 0, image.size(), 1, "FUSE_STATUS after a burn with TRST");
  for (int i = 0; i < image.size(); i++) begin
    if (efuse.peek(i) !== image[i]) begin
      fail($sformatf("word %0d is %h after a burn with TRST, expected %h", i, efuse.peek(i),
                     image[i]));
    end
  end

  // System reset halfway through the next burn
  start = image.size();
  soft_enable[repairable[$]][0]  = 1;
  soft_address[repairable[$]][0] = 2;
  soft_repair(soft_enable, zero, soft_address);
  action  = zero;
  address = zero;
  action[repairable[$]][0]  = FUSE_LOAD;
  address[repairable[$]][0] = 2;
  fuse_image(action, address, image);
  pulses = efuse.pulses;
  reg_write(REG_CTRL, CMD_BURN);
  wait (efuse.pulses >= pulses + 20);
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  if (efuse_pgm !== 1'b0) fail("efuse_pgm high during system reset");
  for (int w = start + 3; w < 256; w++) begin
    if (efuse.peek(w) != '0) fail($sformatf("word %0d programmed before the reset hit", w));
  end
  bad = (efuse.peek(start) == EFUSE_MARKER) ? 1 : 0;
  next = next_free(start);
  power_up();

  // Only the first image loads; the soft repair of the second memory is gone
  soft_enable[repairable[$]][0] = 0;
  expect_repair_ports(soft_enable, soft_address, "after a reset during a burn");
  expect_fuse_status(1, bad, next, 0, "FUSE_STATUS after a reset during a burn");
  reg_write(REG_ERROR, 32'h3F);

  // The retry appends after the partly written image
  soft_enable[repairable[$]][0] = 1;
  soft_repair(soft_enable, zero, soft_address);
  reg_write(REG_FUSE_PULSE, 32'd2);
  reg_write(REG_CTRL, CMD_BURN);
  wait_fuse_idle("retry after a reset");
  expect_fuse_status(1, bad, next + image.size(), 1, "FUSE_STATUS after the retry");
  for (int i = 0; i < image.size(); i++) begin
    if (efuse.peek(next + i) !== image[i]) begin
      fail($sformatf("retry word %0d is %h, expected %h", next + i, efuse.peek(next + i),
                     image[i]));
    end
  end
  power_up();
  expect_repair_ports(soft_enable, soft_address, "after loading the retry");
  expect_fuse_status(2, bad, next + image.size(), 0, "FUSE_STATUS after loading the retry");
  $display("reset during a burn: %0d words written before it, bad images %0d, retry at word %0d",
           next - start, bad, next);
endtask
