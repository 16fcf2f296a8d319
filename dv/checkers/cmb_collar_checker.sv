// Collar assertions: macro bus rules, paired reads, read-to-result timing, busy and mode switch,
// the transparent datapath and its restore patterns, and the request and grant handshake
module cmb_collar_checker
  import cmb_pkg::*;
#(
  parameter int unsigned TYPE = 0
) (
  input logic              clk,
  input logic              rst_n,

  // Group side
  input logic              test_en,
  input logic              transparent,
  input logic              op_valid,
  input logic              op_first,
  input logic              desc_valid,
  input logic              clear,
  input logic              busy,

  // Collar internals
  input logic              op_accept,
  input logic              issue,
  input logic              issue_write,
  input logic              issue_lead,
  input src_e              issue_src,
  input logic              pass_start,
  input pair_e             pend_pair,
  input logic              pend_restore,
  input logic              restore_need,
  input logic              result_valid,
  input logic              log_valid,
  input logic              log_fail,
  input diag_mode_e        queue_mode,
  input logic              queue_push_read,
  input logic              mute,
  input logic              test_mode,

  // Functional side
  input logic              func_rd_en,
  input logic [ADDR_W-1:0] func_rd_addr,
  input logic              func_wr_en,
  input logic [ADDR_W-1:0] func_wr_addr,
  input logic [DATA_W-1:0] func_wr_data,
  input logic [MASK_W-1:0] func_wr_mask,
  input logic [DATA_W-1:0] func_rd_data,

  // Macro side
  input logic              mem_rd_en,
  input logic [ADDR_W-1:0] mem_rd_addr,
  input logic              mem_wr_en,
  input logic [ADDR_W-1:0] mem_wr_addr,
  input logic [DATA_W-1:0] mem_wr_data,
  input logic [MASK_W-1:0] mem_wr_mask,
  input logic [DATA_W-1:0] mem_rd_data,

  // Patterns from the collar's generators: the op at the issue stage, the read at its return
  input logic [MEM_TYPES[TYPE].width-1:0] issue_pattern,
  input logic [MEM_TYPES[TYPE].width-1:0] return_pattern
);

  localparam int unsigned LATENCY = MEM_TYPES[TYPE].latency;
  localparam bit SINGLE_PORT = MEM_TYPES[TYPE].kind != MEM_1R1W;
  localparam int unsigned MUX = MEM_TYPES[TYPE].mux;
  localparam int unsigned ROWS = MEM_TYPES[TYPE].rows;
  localparam int unsigned MUX_BITS = $clog2(MUX);

  // Cycles from a read at the macro pins to its registered result
  localparam int unsigned READ_TO_RESULT = LATENCY + 3;

  localparam int unsigned REQUEST_W = 2 + 2 * ADDR_W + DATA_W + MASK_W;

  localparam bit TRANSPARENT = is_transparent(TYPE);
  localparam bit ECC = has_ecc(TYPE);
  localparam int unsigned WIDTH = MEM_TYPES[TYPE].width;
  localparam logic [MASK_W-1:0] ALL_BYTES = MASK_W'((64'd1 << MEM_TYPES[TYPE].mask_bytes) - 64'd1);

  logic                      first_op;
  logic                      desc_seen;
  logic                      issue_q;
  logic                      busy_q;
  logic                      test_mode_q;
  logic [READ_TO_RESULT-1:0] read_history;
  logic [     REQUEST_W-1:0] func_request;
  logic [     REQUEST_W-1:0] mem_request;

  assign first_op = op_valid && op_first;

  // Transparent mode: the lead read at the pins, the pattern of the op at the pins, and our own
  // copy of the content that the last lead read returned (bit k of the history is k+1 cycles ago)
  logic             tran_mode;
  logic             pins_lead;
  logic [  WIDTH-1:0] pins_pattern;
  logic [LATENCY-1:0] lead_history;
  logic [  WIDTH-1:0] content;
  logic             restore_pass;
  logic             pins_restore;

  assign tran_mode = TRANSPARENT && transparent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pins_lead    <= 1'b0;
      pins_pattern <= '0;
      lead_history <= '0;
      restore_pass <= 1'b0;
      pins_restore <= 1'b0;
    end else begin
      pins_lead    <= tran_mode && issue && !issue_write && issue_lead;
      pins_pattern <= issue_pattern;
      lead_history <= LATENCY'({lead_history, pins_lead && mem_rd_en});
      if (pass_start) begin
        restore_pass <= pend_restore;
      end
      pins_restore <= restore_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (lead_history[LATENCY-1]) begin
      content <= mem_rd_data[WIDTH-1:0] ^ return_pattern;
    end
  end

  // Scramble of the type; it is its own inverse
  function automatic int unsigned scramble(input int unsigned address);
    int unsigned row_value;
    int unsigned col_value;
    int unsigned result_col;
    row_value = address / MUX;
    col_value = address % MUX;
    if (MEM_TYPES[TYPE].row_twist != 0 && ((row_value >> 1) & 1) == 1) row_value = row_value ^ 1;
    result_col = col_value;
    if (MEM_TYPES[TYPE].col_reverse != 0) begin
      result_col = 0;
      for (int b = 0; b < int'(MUX_BITS); b++) begin
        if (((col_value >> b) & 1) == 1) result_col |= 1 << (MUX_BITS - 1 - b);
      end
    end
    return row_value * MUX + result_col;
  endfunction

  // Relation of the op at the issue stage and at the pins
  pair_e       stage_pair;
  pair_e       pins_pair;
  logic        pins_write;
  logic        pins_pairs;
  int unsigned write_physical;
  int unsigned write_row;
  int unsigned write_col;
  logic        neighbour_exists;
  int unsigned neighbour_row;
  int unsigned neighbour_col;
  int unsigned neighbour_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_pair <= PAIR_OFF;
      pins_pair  <= PAIR_OFF;
      pins_write <= 1'b0;
    end else begin
      if (pass_start) stage_pair <= pend_pair;
      pins_pair  <= stage_pair;
      pins_write <= issue && issue_write;
    end
  end

  assign pins_pairs = pairs_reads(TYPE, pins_pair);

  // Neighbour of the written cell, from the pins
  always_comb begin
    write_physical   = scramble(int'(mem_wr_addr));
    write_row        = write_physical / MUX;
    write_col        = write_physical % MUX;
    neighbour_row    = write_row;
    neighbour_col    = write_col;
    neighbour_exists = 1'b0;
    case (pins_pair)
      PAIR_COL_NEXT: begin
        neighbour_col    = write_col + 1;
        neighbour_exists = (write_col + 1 < MUX);
      end
      PAIR_COL_PREV: begin
        neighbour_col    = write_col - 1;
        neighbour_exists = (write_col > 0);
      end
      PAIR_ROW_NEXT: begin
        neighbour_row    = write_row + 1;
        neighbour_exists = (write_row + 1 < ROWS);
      end
      PAIR_ROW_PREV: begin
        neighbour_row    = write_row - 1;
        neighbour_exists = (write_row > 0);
      end
      default: ;
    endcase
    neighbour_addr = scramble(neighbour_row * MUX + neighbour_col);
  end

  // A descriptor must arrive before each pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_seen <= 1'b0;
    end else if (desc_valid) begin
      desc_seen <= 1'b1;
    end else if (first_op) begin
      desc_seen <= 1'b0;
    end
  end

  // Last cycle's state, and the reads of the last cycles (bit k is k+1 cycles ago)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q      <= 1'b0;
      busy_q       <= 1'b0;
      test_mode_q  <= 1'b0;
      read_history <= '0;
    end else begin
      issue_q      <= issue;
      busy_q       <= busy;
      test_mode_q  <= test_mode;
      read_history <= {read_history[READ_TO_RESULT-2:0], test_mode && mem_rd_en};
    end
  end

  assign func_request = {
    func_rd_en, func_rd_addr, func_wr_en, func_wr_addr, func_wr_data, func_wr_mask
  };
  assign mem_request = {mem_rd_en, mem_rd_addr, mem_wr_en, mem_wr_addr, mem_wr_data, mem_wr_mask};

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Macro bus rules
  a_single_port :
  assert property (test_mode && SINGLE_PORT |-> !(mem_rd_en && mem_wr_en))
  else $error("collar: both enables on a single-port macro in test mode");

  a_one_op :
  assert property (test_mode && mem_rd_en && mem_wr_en |-> !SINGLE_PORT && pins_pairs
      && mem_rd_addr != mem_wr_addr && neighbour_exists && int'(mem_rd_addr) == neighbour_addr)
  else $error("collar: read beside a write that is not the write's paired read");

  a_paired_read_due :
  assert property (test_mode && mem_wr_en && pins_write && !SINGLE_PORT && pins_pairs
      && neighbour_exists |-> mem_rd_en)
  else $error("collar: write of a paired pass without its paired read");

  a_op_from_issue :
  assert property (test_mode && (mem_rd_en || mem_wr_en) |-> issue_q)
  else $error("collar: macro op without an issued op");

  a_issue_to_pins :
  assert property (issue |=> test_mode && (mem_rd_en || mem_wr_en))
  else $error("collar: issued op missing at the macro pins");

  // Read to compare result
  a_read_result :
  assert property (test_mode && mem_rd_en && !pins_lead |-> ##READ_TO_RESULT result_valid)
  else $error("collar: read result not %0d cycles after the read", READ_TO_RESULT);

  // Transparent mode
  a_lead_not_compared :
  assert property (test_mode && mem_rd_en && pins_lead |-> ##READ_TO_RESULT !result_valid)
  else $error("collar: lead read of a transparent pass compared");

  a_tran_write :
  assert property (tran_mode && test_mode && mem_wr_en && !pins_restore |->
      mem_wr_data == {{(DATA_W - WIDTH) {1'b0}}, content ^ pins_pattern}
      && mem_wr_mask == ALL_BYTES)
  else $error("collar: transparent write is not the content XOR its pattern with every byte");

  // Restore pass: solid D on the captured content, and only on a collar that needs it
  a_restore_write :
  assert property (tran_mode && test_mode && mem_wr_en && pins_restore |->
      mem_wr_data == {{(DATA_W - WIDTH) {1'b0}}, content} && mem_wr_mask == ALL_BYTES)
  else $error("collar: restore write is not the captured content");

  a_restore_needed :
  assert property (issue && restore_pass |-> restore_need)
  else $error("collar: op issued in a restore pass that this collar does not need");

  a_result_from_read :
  assert property (result_valid |-> read_history[READ_TO_RESULT-1])
  else $error("collar: read result without a read %0d cycles before", READ_TO_RESULT);

  // Functional mode
  a_passthrough :
  assert property (!test_mode |-> func_request == mem_request)
  else $error("collar: functional bus not passed through");

  a_read_data :
  assert property (func_rd_data === mem_rd_data)
  else $error("collar: read data not passed through");

  // Busy
  a_busy_accept :
  assert property (op_accept |=> busy)
  else $error("collar: accepted op not covered by busy");

  a_busy_read :
  assert property (test_mode && mem_rd_en |-> busy [* READ_TO_RESULT])
  else $error("collar: read in flight not covered by busy");

  a_busy_write :
  assert property (test_mode && mem_wr_en |-> busy)
  else $error("collar: write in flight not covered by busy");

  // ECC stage: the queue takes each read result a cycle after stage 6, which busy covers
  a_busy_ecc :
  assert property (ECC && result_valid |-> busy)
  else $error("collar: read result at the ECC stage not covered by busy");

  a_log_stage :
  assert property (log_valid == (ECC ? $past(result_valid) : result_valid))
  else $error("collar: read result not at the fail queue %0d cycles after stage 6", ECC);

  a_log_push :
  assert property (log_valid && log_fail && queue_mode == DIAG_FULL_LOG && !mute
      |-> queue_push_read)
  else $error("collar: failing read result not queued in full-log mode");

  // Mode and group protocol
  a_no_op_idle :
  assert property (op_valid |-> test_en)
  else $error("collar: op while test_en is low");

  a_mode_switch :
  assert property (test_mode != test_mode_q |-> !busy_q)
  else $error("collar: mode switched with an op in flight");

  // Functional mode after every edge in reset, checked through the reset itself
  a_reset_mode :
  assert property (disable iff (1'b0) !rst_n |=> !test_mode)
  else $error("collar: still in test mode after a clock edge in reset");

  a_desc_lead :
  assert property (desc_valid |-> !first_op ##1 !first_op)
  else $error("collar: descriptor less than two cycles before the first op");

  a_desc_before_pass :
  assert property (first_op && test_en |-> desc_seen)
  else $error("collar: pass started without a descriptor");

  a_clear_idle :
  assert property (clear |-> !busy)
  else $error("collar: results cleared with an op in flight");

endmodule

bind cmb_collar cmb_collar_checker #(
  .TYPE(TYPE)
) u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .test_en     (op.test_en),
  .transparent (op.transparent),
  .op_valid    (op.op.valid),
  .op_first    (op.op.first),
  .desc_valid  (op.desc_valid),
  .clear       (op.clear),
  .busy        (op.busy),
  .op_accept   (op_accept),
  .issue       (issue),
  .issue_write (op_q.write),
  .issue_lead  (op_q.lead),
  .issue_src   (op_q.src),
  .pass_start  (pass_start),
  .pend_pair   (pend_desc.pair),
  .pend_restore(pend_desc.restore),
  .restore_need(restore_need),
  .result_valid(result_valid),
  .log_valid   (log_valid),
  .log_fail    (log_fail),
  .queue_mode  (u_fail_fifo.mode),
  .queue_push_read(u_fail_fifo.push_read),
  .mute        (tran_mute),
  .test_mode   (test_mode),
  .func_rd_en  (func.rd_en),
  .func_rd_addr(func.rd_addr),
  .func_wr_en  (func.wr_en),
  .func_wr_addr(func.wr_addr),
  .func_wr_data(func.wr_data),
  .func_wr_mask(func.wr_mask),
  .func_rd_data(func.rd_data),
  .mem_rd_en   (mem.rd_en),
  .mem_rd_addr (mem.rd_addr),
  .mem_wr_en   (mem.wr_en),
  .mem_wr_addr (mem.wr_addr),
  .mem_wr_data (mem.wr_data),
  .mem_wr_mask (mem.wr_mask),
  .mem_rd_data (mem.rd_data),
  .issue_pattern(write_pattern),
  .return_pattern(expect_data)
);

// Request and grant handshake of a collar
module cmb_grant_ctl_checker (
  input logic clk,
  input logic rst_n,
  input logic infield,
  input logic mem_req,
  input logic mem_grant,
  input logic test_mode,
  input logic grant_wait,
  input logic grant_event
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_req_after_low_grant :
  assert property ($rose(mem_req) |-> !$past(mem_grant))
  else $error("grant: request rose after the grant was sampled high");

  a_take_with_grant :
  assert property (infield && $rose(test_mode) |-> $past(mem_req && mem_grant))
  else $error("grant: macro taken in INFIELD mode without request and grant");

  a_req_in_test :
  assert property (infield && test_mode |-> mem_req)
  else $error("grant: macro held with the request low");

  a_req_falls_with_mode :
  assert property ($fell(mem_req) |-> !test_mode)
  else $error("grant: request fell with the macro still taken");

  a_req_infield :
  assert property (!infield |-> !mem_req)
  else $error("grant: request high with INFIELD clear");

  a_wait_not_held :
  assert property (grant_wait |-> !test_mode)
  else $error("grant: waiting with the macro taken");

  a_event_pulse :
  assert property (grant_event |=> !grant_event)
  else $error("grant: event longer than one cycle");

endmodule

bind cmb_grant_ctl cmb_grant_ctl_checker u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .infield    (infield),
  .mem_req    (mem_req),
  .mem_grant  (mem_grant),
  .test_mode  (test_mode),
  .grant_wait (grant_wait),
  .grant_event(grant_event)
);

// Patterns of a transparent collar's words across the restore pass
module cmb_tran_path_checker
  import cmb_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  pass_start,
  input logic                  pend_restore,
  input logic                  written,
  input bg_set_e               cur_set,
  input logic [BG_INDEX_W-1:0] cur_index
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The restore pass reloads the set and index of the pass it follows, so P1 stays what the
  // aborted pass wrote
  a_restore_same_pattern :
  assert property (pass_start && pend_restore && written |=> $stable(cur_set) && $stable(cur_index))
  else $error("tran: restore pass changes the set or index of the aborted pass");

endmodule

bind cmb_tran_path cmb_tran_path_checker u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .pass_start  (pass_start),
  .pend_restore(pend_restore),
  .written     (written),
  .cur_set     (cur_set),
  .cur_index   (cur_index)
);
