// Diagnosis log drained by APB and JTAG at the same time

// Per host (0 APB, 1 JTAG): records taken, pops refused
int        hosts_taken [2];
int        hosts_refused [2];
int        hosts_continues [2];
bit        hosts_stop;
bit [95:0] hosts_dropped [$];

// One register access by one host; refused tells a pslverr or JST_ERR
task automatic hosts_access(input int host, input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] data, output logic [31:0] rdata,
                            output bit refused);
  logic         error;
  jtag_status_e status;
  rdata = '0;
  if (host == 0) begin
    if (write) apb.write(addr, data, error);
    else apb.read(addr, rdata, error);
    refused = (error === 1'b1);
    if (error === 1'bx) fail($sformatf("APB %03h: unknown pslverr", addr));
  end else begin
    if (write) jtag.write(addr, data, status);
    else jtag.read(addr, rdata, status);
    if (status != JST_OK && status != JST_ERR) begin
      fail($sformatf("JTAG %03h: status %s", addr, status.name()));
    end
    refused = (status == JST_ERR);
  end
endtask

function automatic string host_name(input int host);
  return host == 0 ? "APB" : "JTAG";
endfunction

// One host's drain loop. APB now and then stops for a few thousand cycles,
// before a record or between its LOG_DATA0 read and the rest, so that JTAG
// (about 4,000 cycles a record) gets records and APB meets stale snapshots.
task automatic hosts_drain(input int host, input longint limit, input string what);
  logic [31:0] words [3];
  logic [31:0] log_status;
  logic [31:0] status;
  logic [31:0] unused;
  bit          refused;
  longint      start;
  start = cycle;
  while (!hosts_stop) begin
    if (host == 0 && $urandom_range(15) == 0) repeat ($urandom_range(12000, 3000)) @(posedge clk);

    hosts_access(host, 1'b0, REG_LOG_DATA0, '0, words[0], refused);
    if (refused) fail($sformatf("%s: %s read of LOG_DATA0 refused", what, host_name(host)));
    if (words[0][31] === 1'b1) begin
      if (host == 0 && $urandom_range(7) == 0) repeat ($urandom_range(6000, 200)) @(posedge clk);
      hosts_access(host, 1'b0, REG_LOG_DATA1, '0, words[1], refused);
      if (refused) fail($sformatf("%s: %s read of LOG_DATA1 refused", what, host_name(host)));
      hosts_access(host, 1'b0, REG_LOG_DATA2, '0, words[2], refused);
      if (refused) fail($sformatf("%s: %s read of LOG_DATA2 refused", what, host_name(host)));
      hosts_access(host, 1'b1, REG_LOG_POP, 32'h1, unused, refused);
      if (refused) begin
        hosts_refused[host]++;
        hosts_dropped.push_back({words[2], words[1], words[0]});
      end else begin
        hosts_taken[host]++;
        diag_take({words[2], words[1], words[0]});
      end
    end else begin
      if (words[0] !== '0) fail($sformatf("%s: %s read LOG_DATA0 %h without VALID", what, host_name(host), words[0]));
      hosts_access(host, 1'b0, REG_LOG_STATUS, '0, log_status, refused);
      if (log_status[9] && log_status[8]) begin
        hosts_access(host, 1'b1, REG_CTRL, CMD_CONTINUE, unused, refused);
        if (refused) fail($sformatf("%s: %s CONTINUE refused", what, host_name(host)));
        hosts_continues[host]++;
      end else if (log_status[8] && log_status[5:0] == 0) begin
        hosts_access(host, 1'b0, REG_STATUS, '0, status, refused);
        if (status[ST_DONE] === 1'b1) begin
          hosts_access(host, 1'b0, REG_LOG_STATUS, '0, log_status, refused);
          if (log_status[9:0] == 10'h100) hosts_stop = 1'b1;
        end
      end
    end
    if (cycle - start > limit) begin
      fail($sformatf("%s: %s still draining after %0d cycles", what, host_name(host), limit));
      hosts_stop = 1'b1;
    end
  end
endtask

// Every record the model predicts taken exactly once, and every record a
// host read, taken or dropped, whole
task automatic hosts_compare(input logic [NUM_MEMS-1:0] enables, input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] col_fail;
  bit   [95:0]       expected;
  int                predicted [bit [95:0]];
  int                taken [bit [95:0]];
  int                count;
  int                errors;
  int                total;

  cmb_model_set_diag_mode(int'(DIAG_FULL_LOG));
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, col_fail);
    cmb_model_set_session(m, int'(result[25:16]));
    count = enables[m] ? cmb_model_log_count(m) : 0;
    total += count;
    for (int r = 0; r < count; r++) begin
      void'(cmb_model_get_log(m, r, expected));
      if (predicted.exists(expected)) fail($sformatf("%s: model repeats record %s", what, record_text(expected)));
      predicted[expected] = r;
    end
  end

  errors = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      if (!predicted.exists(diag_seen[m][r])) begin
        if (errors++ < 5) fail($sformatf("%s: taken record %s is not in the model's log (torn?)", what,
                                         record_text(diag_seen[m][r])));
      end else if (taken.exists(diag_seen[m][r])) begin
        if (errors++ < 5) fail($sformatf("%s: record %s taken twice", what, record_text(diag_seen[m][r])));
      end
      taken[diag_seen[m][r]] = 1;
    end
  end
  foreach (predicted[record]) begin
    if (!taken.exists(record) && errors++ < 5) fail($sformatf("%s: record %s lost", what, record_text(record)));
  end
  foreach (hosts_dropped[d]) begin
    if (!taken.exists(hosts_dropped[d]) && errors++ < 5) begin
      fail($sformatf("%s: record %s read by a refused host is not a record taken by the other (torn?)", what,
                     record_text(hosts_dropped[d])));
    end
  end
  if (diag_records != total) fail($sformatf("%s: %0d records taken, model %0d", what, diag_records, total));
  $display("%s: %0d records, APB took %0d (%0d pops refused, %0d CONTINUE), JTAG took %0d (%0d refused, %0d CONTINUE)",
           what, total, hosts_taken[0], hosts_refused[0], hosts_continues[0], hosts_taken[1], hosts_refused[1],
           hosts_continues[1]);
  if (hosts_taken[0] == 0 || hosts_taken[1] == 0 || hosts_refused[0] == 0 || hosts_refused[1] == 0) begin
    fail($sformatf("%s: the hosts did not both take records and both meet a refused pop", what));
  end
endtask

// Every read fails, each at a word and iteration of its own, so that no two
// records of a memory are alike and a record made of two is seen
task automatic hosts_program(input int iterations);
  elem_t elem;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND));
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_count = 8'(iterations);
  program_add(elem);
  program_add(end_elem());
endtask

// Full-log run of the memories below 512 words, drained by both hosts at once
task automatic test_log_hosts(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [31:0]         word;
  longint              limit;
  int                  words;
  power_up();
  void'($urandom(seed));
  enables = '0;
  words   = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    enables[m] = MEM_TYPES[type_of(m)].depth < 512;
    if (enables[m]) words += int'(MEM_TYPES[type_of(m)].depth);
  end

  // About 2,000 records
  hosts_program(2200 / words);
  model_setup(0);
  predict_and_arm(enables, 1'b1);
  host_setup(0, enables);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  diag_forget();
  hosts_dropped.delete();
  hosts_taken     = '{0, 0};
  hosts_refused   = '{0, 0};
  hosts_continues = '{0, 0};
  hosts_stop      = 1'b0;
  reg_write(REG_CTRL, CMD_START);

  limit = 4 * model_total_ops(enables) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) if (enables[m]) limit += 2000 * cmb_model_fail_read_count(m);
  fork
    hosts_drain(0, limit, "two hosts");
    hosts_drain(1, limit, "two hosts");
  join

  check_results(enables, 1'b0, "two hosts");
  hosts_compare(enables, "two hosts");
  reg_read(REG_ERROR, word);
  if (word !== '0) fail($sformatf("two hosts: ERROR %h after refused pops", word));
  clear_irq();
endtask
