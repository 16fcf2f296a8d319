// Log window between the register block and the central diagnosis log
interface cmb_diag_if;
  import cmb_pkg::*;

  localparam int unsigned COUNT_W = 6;

  diag_mode_e                diag_mode;
  logic                      ecc_log;
  logic                      start;
  logic                      pop;
  logic                      cont;

  log_record_t               head;
  logic        [COUNT_W-1:0] count;
  logic                      drained;
  logic                      full;
  logic                      full_event;
  logic                      clearing;

  modport regs(
      output diag_mode,
      output ecc_log,
      output start,
      output pop,
      output cont,
      input head,
      input count,
      input drained,
      input full,
      input full_event,
      input clearing
  );

  modport log(
      input diag_mode,
      input ecc_log,
      input start,
      input pop,
      input cont,
      output head,
      output count,
      output drained,
      output full,
      output full_event,
      output clearing
  );
endinterface
