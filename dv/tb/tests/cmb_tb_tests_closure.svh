// Fuse images, programs and command timings at the edges of the specification

localparam int BURN_NOT_FOUND = 5;

// Check word of the words before it, as the image format defines it
function automatic logic [31:0] image_check(input logic [31:0] words[$]);
  logic [31:0] check;
  check = EFUSE_CHECK_SEED;
  foreach (words[i]) check = {check[30:0], check[31]} ^ words[i];
  return check;
endfunction

// Image with a given LENGTH and payload words, and a correct check word
function automatic void raw_image(input int length, input logic [31:0] payload[$],
                                  output logic [31:0] words[$]);
  words.delete();
  words.push_back(EFUSE_MARKER);
  words.push_back({~16'(length), 16'(length)});
  foreach (payload[i]) words.push_back(payload[i]);
  words.push_back(image_check(words));
endfunction

function automatic void clear_plan(output fuse_plan_t plan);
  foreach (plan[m, k]) plan[m][k] = 0;
endfunction

// Bits that a load takes from a payload, or -1 when the payload is invalid
function automatic int payload_used(input bit bits[$]);
  int position;
  position = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_total(m) == 0) continue;
    if (position >= bits.size()) return -1;
    position++;
    if (!bits[position-1]) continue;
    for (int k = 0; k < spare_total(m); k++) begin
      bit load;
      if (position + 2 > bits.size()) return -1;
      load = bits[position];
      if (load && bits[position+1]) return -1;
      position += 2;
      if (load) begin
        if (position + spare_width(m, k) > bits.size()) return -1;
        position += spare_width(m, k);
      end
    end
  end
  return position;
endfunction

// Marker, header and two payload words of an image that is invalid while the
// word after it is blank and valid once that word holds the marker
function automatic void marker_checked_image(output logic [31:0] words[$]);
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] header;
  logic [31:0] check;
  bit          bits[$];
  first = 32'h1234_5678;
  for (int trial = 0; trial < 100000; trial++) begin
    first = first * 32'd1664525 + 32'd1013904223;
    for (int length = 33; length <= 64; length++) begin
      header = {~16'(length), 16'(length)};
      words.delete();
      words.push_back(EFUSE_MARKER);
      words.push_back(header);
      words.push_back(first);
      check = image_check(words);
      second = {check[30:0], check[31]} ^ EFUSE_MARKER;
      bits.delete();
      for (int b = 0; b < length; b++) bits.push_back(b < 32 ? first[b] : second[b-32]);
      if (payload_used(bits) == length) begin
        words.push_back(second);
        return;
      end
    end
  end
  words.delete();
endfunction

// Invalid images of every kind ahead of a valid one, a burn whose payload
// fills whole words with a pulse width of 0, a burn whose marker turns an
// invalid image valid, and an array full of markers
task automatic test_closure_fuse(input int seed);
  fuse_plan_t  zero;
  fuse_plan_t  action;
  fuse_plan_t  address;
  fuse_plan_t  fused_enable;
  fuse_plan_t  soft_enable;
  fuse_plan_t  soft_address;
  fuse_plan_t  delta;
  fuse_plan_t  delta_address;
  logic [31:0] payload[$];
  logic [31:0] image[$];
  logic [31:0] good[$];
  logic [31:0] burned[$];
  logic [31:0] array[$];
  int          repairable[$];
  int          options_mem[$];
  int          options_spare[$];
  int          good_base;
  int          good_end;
  int          burn_end;
  int          chosen;

  for (int m = 0; m < NUM_MEMS; m++) if (spare_total(m) > 0) repairable.push_back(m);
  if (repairable.size() < 2) begin
    fail("closure_fuse needs two repairable memories");
    return;
  end
  clear_plan(zero);

  // LENGTH 0: the first presence bit is past the end
  payload.delete();
  raw_image(0, payload, image);
  foreach (image[i]) array.push_back(image[i]);

  // LENGTH 1 with the first memory present: its first action bit is past the end
  payload.push_back(32'h1);
  raw_image(1, payload, image);
  foreach (image[i]) array.push_back(image[i]);

  // A spare with both action bits set
  action = zero;
  address = zero;
  action[repairable[0]][0] = FUSE_LOAD;
  address[repairable[0]][0] = 5;
  fuse_image(action, address, image);
  image[2][2] = 1'b1;
  image.pop_back();
  image.push_back(image_check(image));
  foreach (image[i]) array.push_back(image[i]);

  // A wrong check word
  action = zero;
  action[repairable[1]][0] = FUSE_LOAD;
  address[repairable[1]][0] = 3;
  fuse_image(action, address, image);
  image[image.size()-1] ^= 32'h0000_0100;
  foreach (image[i]) array.push_back(image[i]);

  // The valid image: a row of the first memory and the first spare of the last
  action = zero;
  address = zero;
  action[repairable[0]][1] = FUSE_LOAD;
  address[repairable[0]][1] = 9;
  action[repairable[$]][0] = FUSE_LOAD;
  address[repairable[$]][0] = 4;
  fuse_image(action, address, good);
  good_base = array.size();
  foreach (good[i]) array.push_back(good[i]);
  good_end = array.size();
  foreach (action[m, k]) fused_enable[m][k] = action[m][k] == FUSE_LOAD;

  efuse.clear();
  foreach (array[i]) efuse.preload(i, array[i]);
  power_up();
  expect_repair_ports(fused_enable, address, "after a load past four invalid images");
  expect_fuse_status(1, 4, good_end, 0, "FUSE_STATUS after a load past four invalid images");
  reg_expect(REG_ERROR, 32'(1) << ERR_IMAGE, '1, "ERROR after invalid images");
  reg_write(REG_ERROR, 32'(1) << ERR_IMAGE);

  // New loads whose image payload is exactly one word long
  for (int i = 0; i < repairable.size(); i++) begin
    for (int k = 0; k < spare_total(repairable[i]); k++) begin
      if (fused_enable[repairable[i]][k] == 0) begin
        options_mem.push_back(repairable[i]);
        options_spare.push_back(k);
      end
    end
  end
  chosen = -1;
  for (int subset = 1; subset < (1 << options_mem.size()) && chosen < 0; subset++) begin
    delta = zero;
    delta_address = zero;
    foreach (options_mem[i]) begin
      if (subset[i]) begin
        delta[options_mem[i]][options_spare[i]] = FUSE_LOAD;
        delta_address[options_mem[i]][options_spare[i]] = i % 4 + 1;
      end
    end
    fuse_image(delta, delta_address, burned);
    if (burned[1][15:0] == 16'd32) chosen = subset;
  end
  if (chosen < 0) begin
    fail("no set of new loads gives a payload of 32 bits");
    return;
  end

  soft_enable  = fused_enable;
  soft_address = address;
  foreach (delta[m, k]) begin
    if (delta[m][k] == FUSE_LOAD) begin
      soft_enable[m][k]  = 1;
      soft_address[m][k] = delta_address[m][k];
    end
  end
  soft_repair(soft_enable, zero, soft_address);

  // BURN with FUSE_PULSE 0, which programs pulses of one cycle
  reg_write(REG_FUSE_PULSE, 32'd0);
  efuse.pulse_required = 1;
  reg_write(REG_CTRL, CMD_BURN);
  reg_write(REG_FUSE_PULSE, 32'd7, 1'b1);
  reg_expect(REG_FUSE_PULSE, 32'd0, '1, "FUSE_PULSE after a write during BURN");
  wait_fuse_idle("BURN of a one-word payload");
  burn_end = good_end + burned.size();
  expect_fuse_status(1, 4, burn_end, BURN_GOOD, "FUSE_STATUS after BURN");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after BURN");
  for (int w = 0; w < 256; w++) begin
    logic [31:0] expected;
    expected = '0;
    if (w < good_end) expected = array[w];
    else if (w < burn_end) expected = burned[w-good_end];
    if (efuse.peek(w) !== expected) begin
      fail($sformatf("eFuse word %0d is %h after BURN, expected %h", w, efuse.peek(w), expected));
    end
  end
  if (efuse.short_pulses != 0) fail("short program pulses with FUSE_PULSE 0");

  power_up();
  expect_repair_ports(soft_enable, soft_address, "after loading the burned image");
  expect_fuse_status(2, 4, burn_end, 0, "FUSE_STATUS after loading the burned image");

  // BURN whose marker completes the check of an invalid image just before
  // it: the search after the burn takes that image and steps over the new one
  marker_checked_image(array);
  if (array.size() != 4) begin
    fail("no payload makes the burned marker a check word");
    return;
  end
  efuse.clear();
  foreach (array[i]) efuse.preload(i, array[i]);
  power_up();
  expect_fuse_status(0, 1, 4, 0, "FUSE_STATUS before the overlapping BURN");
  reg_write(REG_ERROR, 32'(1) << ERR_IMAGE);
  soft_enable = zero;
  soft_address = zero;
  soft_enable[repairable[0]][0] = 1;
  soft_address[repairable[0]][0] = 1;
  soft_repair(soft_enable, zero, soft_address);
  delta = zero;
  delta[repairable[0]][0] = FUSE_LOAD;
  fuse_image(delta, soft_address, burned);
  reg_write(REG_FUSE_PULSE, 32'd1);
  reg_write(REG_CTRL, CMD_BURN);
  wait_fuse_idle("overlapping BURN");
  burn_end = 4 + burned.size();
  expect_fuse_status(0, 1, burn_end, BURN_NOT_FOUND, "FUSE_STATUS after the overlapping BURN");
  reg_expect(REG_ERROR, 32'(1) << ERR_BURN, '1, "ERROR after the overlapping BURN");
  foreach (burned[i]) begin
    if (efuse.peek(4 + i) !== burned[i]) begin
      fail($sformatf("eFuse word %0d is %h, expected %h", 4 + i, efuse.peek(4 + i), burned[i]));
    end
  end
  power_up();
  expect_fuse_status(1, 0, burn_end, 0, "FUSE_STATUS after loading past the overlapping BURN");

  // Every word a marker: 256 invalid images, the last two without room for a header
  efuse.clear();
  for (int w = 0; w < 256; w++) efuse.preload(w, EFUSE_MARKER);
  power_up();
  expect_repair_ports(zero, zero, "after an array of markers");
  expect_fuse_status(0, 255, 256, 0, "FUSE_STATUS after an array of markers");
  reg_expect(REG_ERROR, 32'(1) << ERR_IMAGE, '1, "ERROR after an array of markers");
endtask

// User programs: a loop on the first element, loop marks on END, a full RAM,
// and retention delays longer than the cycle counter
task automatic test_closure_program(input int seed);
  elem_t       elem;
  logic [31:0] status;
  int          deepest;

  power_up();
  func_random = 1'b1;

  // Loop of two on element 0, and END with loop begin set
  program_clear();
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_w(SRC_D), op_r(SRC_D));
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_count = 8'd2;
  program_add(elem);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  elem = end_elem();
  elem.loop_begin = 1'b1;
  program_add(elem);
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("model refuses a loop on element 0");
  run_full(0, ALL_MEMS, 1'b0, "loop on element 0");

  // Every element of the RAM used, END in element 31
  program_clear();
  for (int e = 0; e < PROG_RAM_ELEMS - 1; e++) begin
    program_add(march_elem(e % 2 ? ORDER_DOWN : ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1,
                           e % 2 ? op_r(SRC_D) : op_w(SRC_D)));
  end
  program_add(end_elem());
  model_setup(0);
  run_full(0, ALL_MEMS, 1'b0, "END in the last element of the RAM");

  // Three maximum delays: the planned length saturates the cycle counter
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  for (int d = 0; d < 3; d++) program_add(delay_elem(24'hFF_FFFF, 15));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(0, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  deepest = 0;
  for (int m = 1; m < NUM_MEMS; m++) begin
    if (MEM_TYPES[type_of(m)].depth > MEM_TYPES[type_of(deepest)].depth) deepest = m;
  end
  for (int tries = 0; tries < 20000 && op_seen[deepest] < MEM_TYPES[type_of(deepest)].depth;
       tries++) begin
    @(posedge clk);
  end
  repeat (200) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b1) fail($sformatf("STATUS %h in the long delay", status));
  reg_write(REG_CTRL, CMD_ABORT);
  wait_done(20000, status);
  check_results(ALL_MEMS, 1'b1, "ABORT in a delay longer than the cycle counter");
  clear_irq();

  // ABORT at each cycle of a run of one-cycle delays
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  for (int d = 0; d < 24; d++) program_add(delay_elem(1, 0));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  for (int lag = 0; lag < 12; lag++) begin
    model_setup(0);
    predict_and_arm(ALL_MEMS, 1'b0);
    host_setup(0, ALL_MEMS);
    clear_irq();
    reg_write(REG_CTRL, CMD_START);
    for (int tries = 0; tries < 20000 && op_seen[deepest] < MEM_TYPES[type_of(deepest)].depth;
         tries++) begin
      @(posedge clk);
    end
    repeat (lag) @(posedge clk);
    reg_write(REG_CTRL, CMD_ABORT);
    wait_done(20000, status);
    check_results(ALL_MEMS, 1'b1, $sformatf("ABORT %0d cycles into one-cycle delays", lag));
    clear_irq();
  end
endtask

// A delay element with loop begin set, ahead of a march loop. Loop marks are
// read on march elements only, so the loop is the march element's alone.
task automatic test_closure_delay_mark(input int seed);
  elem_t elem;
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = delay_elem(4, 0);
  elem.loop_begin = 1'b1;
  elem.loop_count = 8'd3;
  program_add(elem);
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_count = 8'd2;
  program_add(elem);
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("model refuses loop begin on a delay");
  run_full(0, ALL_MEMS, 1'b0, "loop begin on a delay element");
endtask

// Launches that meet a context still fetching its first element. Every group
// prefetches at START behind the program check, and the store then serves the
// groups in turn. With four groups, the last prefetch of the group served first
// lands in the cycle of the first launch and those of the other groups after it,
// so each group runs alone, first the one after the last group to run and then
// ones further on. Every memory runs first, so that where each group holds one
// type, context 0 was the last to fetch in its group and is prefetched last.
task automatic test_closure_first_fetch(input int seed);
  logic [NUM_MEMS-1:0] enables;
  int                  last_group;
  int                  group;
  int                  steps[$] = '{0, 0, 1, 2, 3};

  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());
  model_setup(0);
  run_full(0, ALL_MEMS, 1'b0, "first fetch: every memory");

  // The first group alone only settles the store's turn
  last_group = NUM_GROUPS - 1;
  foreach (steps[i]) begin
    group = (last_group + 1 + steps[i]) % NUM_GROUPS;
    enables = NUM_MEMS'((1 << NUM_COLLARS) - 1) << (group * NUM_COLLARS);
    model_setup(0);
    run_full(0, enables, 1'b0, $sformatf("first fetch: group %0d alone", group));
    last_group = group;
  end
endtask
