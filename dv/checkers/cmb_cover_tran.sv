// Transparent test: element compares, restore compares and signature records of one collar,
// patterns other than solid, and the restore pass as this collar sees it
module cmb_cover_tran (
    input logic clk,
    input logic rst_n,
    input logic verdict_due,
    input logic verdict_fail,
    input logic verdict_restore,
    input logic record_valid,
    input logic write_now,
    input logic write_solid,
    input logic lead_now,
    input logic lead_previous,
    input logic restore_read,
    input logic restore_written,
    input logic restore_start,
    input logic restore_need
);

  c_tran_sig_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_due && verdict_fail && !verdict_restore);
  c_tran_restore_compare :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_due && verdict_restore);
  c_tran_sig_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid);
  c_tran_write_pattern :
  cover property (@(posedge clk) disable iff (!rst_n) write_now && !write_solid);
  c_tran_lead_previous :
  cover property (@(posedge clk) disable iff (!rst_n) lead_now && lead_previous);
  c_tran_restore_latest :
  cover property (@(posedge clk) disable iff (!rst_n) restore_read && restore_written);
  c_tran_restore_resting :
  cover property (@(posedge clk) disable iff (!rst_n) restore_read && !restore_written);
  c_tran_restore_sit_out :
  cover property (@(posedge clk) disable iff (!rst_n) restore_start && !restore_need);

endmodule

bind cmb_tran_path cmb_cover_tran u_cover (
  .clk            (clk),
  .rst_n          (rst_n),
  .verdict_due    (verdict_due),
  .verdict_fail   (verdict_fail),
  .verdict_restore(verdict_restore),
  .record_valid   (record_valid),
  .write_now      (write_now),
  .write_solid    (write_pattern == '0),
  .lead_now       (enable && issue && op_q.lead && !pass_restore),
  .lead_previous  (op_q.src == SRC_P || op_q.src == SRC_NP),
  .restore_read   (enable && issue && pass_restore && !op_q.write),
  .restore_written(written && op_q.written),
  .restore_start  (pass_start && pend_restore),
  .restore_need   (restore_need)
);
