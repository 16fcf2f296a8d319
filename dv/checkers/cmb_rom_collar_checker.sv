// ROM collar assertions: read-only macro bus, signature record queue and verdict
module cmb_rom_collar_checker
  import cmb_pkg::*;
(
  input logic       clk,
  input logic       rst_n,

  // Group side
  input logic       test_en,
  input logic       clear,
  input logic       golden,
  input logic       busy,

  // Collar internals
  input logic       pass_begin,
  input logic       pass_end,
  input logic       pass_aborted,
  input logic       verdict_due,
  input logic       verdict_fail,
  input logic       record_push,
  input diag_mode_e diag_mode,
  input logic       fail_sticky,
  input logic       test_mode,
  input logic       issue,
  input logic       mac_rd_en,

  // Fail queue
  input logic       queue_valid,
  input logic       queue_more,
  input logic       queue_threshold,
  input logic       queue_pop,

  // Macro side
  input logic              mem_rd_en,
  input logic              mem_wr_en,
  input logic [ADDR_W-1:0] mem_wr_addr,
  input logic [DATA_W-1:0] mem_wr_data,
  input logic [MASK_W-1:0] mem_wr_mask
);

  logic verdict_seen;
  logic pass_open;
  logic issue_q;

  // Verdicts since the last launch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_seen <= 1'b0;
      pass_open    <= 1'b0;
      issue_q      <= 1'b0;
    end else begin
      issue_q <= issue;
      if (pass_begin) begin
        verdict_seen <= 1'b0;
        pass_open    <= 1'b1;
      end else if (verdict_due) begin
        verdict_seen <= 1'b1;
      end
      if (pass_end) begin
        pass_open <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Macro bus
  a_no_write :
  assert property (!mem_wr_en && mem_wr_addr == '0 && mem_wr_data == '0 && mem_wr_mask == '0)
  else $error("rom collar: write port of a ROM not held at 0");

  a_read_in_test :
  assert property (mac_rd_en |-> test_mode)
  else $error("rom collar: test read outside test mode");

  a_read_from_issue :
  assert property (test_mode && mem_rd_en |-> issue_q)
  else $error("rom collar: test read without an issued op");

  // Queue
  a_queue_one :
  assert property (!queue_more && !queue_threshold)
  else $error("rom collar: queue reports more than one entry");

  a_no_overflow :
  assert property (record_push |-> !queue_valid || queue_pop)
  else $error("rom collar: record pushed onto a full queue");

  a_pop_valid :
  assert property (queue_pop |-> queue_valid)
  else $error("rom collar: pop of an empty queue");

  // Verdict and record
  a_record_mode :
  assert property (record_push |-> diag_mode == DIAG_FIRST_FAIL || diag_mode == DIAG_FULL_LOG)
  else $error("rom collar: record outside first-fail and full-log modes");

  a_record_verdict :
  assert property (record_push |-> verdict_fail && golden && !pass_aborted)
  else $error("rom collar: record without a failing verdict");

  a_verdict_golden :
  assert property (verdict_due |-> golden && !pass_aborted)
  else $error("rom collar: verdict without golden or after an abort");

  a_verdict_after_end :
  assert property (verdict_due |-> $past(pass_end))
  else $error("rom collar: verdict not in the cycle after the pass end");

  a_one_verdict :
  assert property (verdict_due |-> !verdict_seen)
  else $error("rom collar: second verdict in one launch");

  a_verdict_busy :
  assert property (pass_end || verdict_due |-> busy)
  else $error("rom collar: verdict not covered by busy");

  a_fail_golden :
  assert property ($rose(fail_sticky) |-> $past(verdict_fail && golden))
  else $error("rom collar: FAIL set without a failing verdict");

  a_end_after_begin :
  assert property (pass_end |-> pass_open)
  else $error("rom collar: pass end without a launch");

  a_clear_idle :
  assert property (clear |-> !busy)
  else $error("rom collar: results cleared with a read in flight");

endmodule

bind cmb_rom_collar cmb_rom_collar_checker u_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .test_en        (op.test_en),
  .clear          (op.clear),
  .golden         (op.golden),
  .busy           (op.busy),
  .pass_begin     (pass_begin),
  .pass_end       (pass_end),
  .pass_aborted   (pass_aborted),
  .verdict_due    (verdict_due),
  .verdict_fail   (verdict_fail),
  .record_push    (record_push),
  .diag_mode      (diag_mode),
  .fail_sticky    (fail_sticky),
  .test_mode      (test_mode),
  .issue          (issue),
  .mac_rd_en      (mac_rd_en),
  .queue_valid    (fail.valid),
  .queue_more     (fail.more),
  .queue_threshold(fail.threshold),
  .queue_pop      (fail.pop),
  .mem_rd_en      (mem.rd_en),
  .mem_wr_en      (mem.wr_en),
  .mem_wr_addr    (mem.wr_addr),
  .mem_wr_data    (mem.wr_data),
  .mem_wr_mask    (mem.wr_mask)
);
