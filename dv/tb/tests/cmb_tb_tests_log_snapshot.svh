// Log snapshots: directed interleavings of APB and JTAG on one log, with every
// record taken by an accepted pop checked against the model afterwards

task automatic snap_read(input bit jtag, input logic [REG_ADDR_W-1:0] addr,
                         output logic [31:0] data);
  use_jtag = jtag;
  reg_read(addr, data);
  use_jtag = 1'b0;
endtask

task automatic snap_pop(input bit jtag, input bit refused, input string what);
  logic [31:0] unused;
  logic        error;
  use_jtag = jtag;
  host_access(1'b1, REG_LOG_POP, 32'h1, unused, error);
  use_jtag = 1'b0;
  if (error !== refused) begin
    fail($sformatf("%s: %s pop %s", what, jtag ? "JTAG" : "APB",
                   refused ? "accepted, expected refused" : "refused, expected accepted"));
  end
endtask

task automatic snap_keep(input log_words_t record);
  int mem;
  mem = int'(record.word0[17:10]);
  if (!record.word0[31] || mem >= NUM_MEMS) begin
    fail($sformatf("snapshot: kept record %h", record));
    return;
  end
  log_seen[mem].push_back(record);
endtask

task automatic test_log_snapshot(input int seed);
  log_words_t  apb_record;
  log_words_t  jtag_record;
  logic [31:0] word;
  logic [31:0] log_status;
  longint      start;

  power_up();
  apb.idle_max = 1;
  model_setup(2);
  for (int m = 0; m < NUM_MEMS; m++) begin
    cmb_model_random_faults(m, FAULT_STUCK_AT, 12, seed * 37 + m);
  end
  for (int m = 0; m < NUM_MEMS; m++) log_seen[m].delete();
  log_full_count = 0;
  log_continues  = 0;
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(2, ALL_MEMS);
  reg_write(REG_MODE, 32'h302);
  clear_irq();

  // Before any record, a pop has no snapshot behind it
  snap_pop(1'b0, 1'b1, "empty log");
  snap_pop(1'b1, 1'b1, "empty log");

  // Let the log fill, so every record below waits at the head
  reg_write(REG_CTRL, CMD_START);
  start = cycle;
  do begin
    reg_read(REG_LOG_STATUS, log_status);
    if (cycle - start > 200000) begin
      fail($sformatf("snapshot: log never filled (LOG_STATUS %h)", log_status));
      return;
    end
  end while (log_status[9] !== 1'b1);

  // APB takes its snapshot, JTAG reads the same record whole and pops it
  snap_read(1'b0, REG_LOG_DATA0, apb_record.word0);
  snap_read(1'b1, REG_LOG_DATA0, jtag_record.word0);
  snap_read(1'b1, REG_LOG_DATA1, jtag_record.word1);
  snap_read(1'b1, REG_LOG_DATA2, jtag_record.word2);
  if (apb_record.word0 !== jtag_record.word0) begin
    fail($sformatf("snapshot: head word 0 %h by APB, %h by JTAG", apb_record.word0,
                   jtag_record.word0));
  end
  snap_pop(1'b1, 1'b0, "JTAG first");
  snap_keep(jtag_record);

  // APB still reads the rest of its own snapshot, and its pop is stale
  snap_read(1'b0, REG_LOG_DATA1, apb_record.word1);
  snap_read(1'b0, REG_LOG_DATA2, apb_record.word2);
  if (apb_record !== jtag_record) begin
    fail($sformatf("snapshot: APB read %h after the JTAG pop, expected %h", apb_record,
                   jtag_record));
  end
  snap_pop(1'b0, 1'b1, "APB after the JTAG pop");

  // Both snapshot the next record; APB pops it, twice, and JTAG is then stale
  snap_read(1'b0, REG_LOG_DATA0, apb_record.word0);
  snap_read(1'b1, REG_LOG_DATA0, jtag_record.word0);
  snap_read(1'b0, REG_LOG_DATA1, apb_record.word1);
  snap_read(1'b0, REG_LOG_DATA2, apb_record.word2);
  snap_pop(1'b0, 1'b0, "APB second");
  snap_keep(apb_record);
  snap_pop(1'b0, 1'b1, "APB second pop without a read");
  snap_read(1'b1, REG_LOG_DATA1, jtag_record.word1);
  snap_read(1'b1, REG_LOG_DATA2, jtag_record.word2);
  if (jtag_record !== apb_record) begin
    fail($sformatf("snapshot: JTAG read %h after the APB pop, expected %h", jtag_record,
                   apb_record));
  end
  snap_pop(1'b1, 1'b1, "JTAG after the APB pop");

  // A fresh read renews the snapshot
  snap_read(1'b1, REG_LOG_DATA0, jtag_record.word0);
  snap_read(1'b1, REG_LOG_DATA1, jtag_record.word1);
  snap_read(1'b1, REG_LOG_DATA2, jtag_record.word2);
  snap_pop(1'b1, 1'b0, "JTAG after a fresh read");
  snap_keep(jtag_record);

  // The rest by APB as usual, then every memory's records against the model
  log_drain_until_done(40 * model_total_ops(ALL_MEMS) + 200000, "snapshot");
  check_results(ALL_MEMS, 1'b0, "snapshot");
  log_check(ALL_MEMS, 2, 2, "snapshot");

  // An accepted START ends a live snapshot
  clear_irq();
  predict_and_arm(ALL_MEMS, 1'b1);
  reg_write(REG_CTRL, CMD_START);
  start = cycle;
  do begin
    reg_read(REG_LOG_STATUS, log_status);
    if (cycle - start > 200000) begin
      fail($sformatf("snapshot: log never filled again (LOG_STATUS %h)", log_status));
      return;
    end
  end while (log_status[9] !== 1'b1);
  snap_read(1'b1, REG_LOG_DATA0, word);
  reg_write(REG_CTRL, CMD_ABORT);
  wait_done(20000, word);
  check_results(ALL_MEMS, 1'b1, "snapshot, aborted");
  clear_irq();
  reg_write(REG_MODE, 32'h300);
  predict_and_arm(ALL_MEMS, 1'b1);
  reg_write(REG_CTRL, CMD_START);
  snap_pop(1'b1, 1'b1, "JTAG after START");
  reg_expect(REG_LOG_STATUS, 32'h0, 32'h23F, "LOG_STATUS after START");
  wait_done(200000, word);
  check_results(ALL_MEMS, 1'b0, "snapshot, go/no-go");
endtask
