// Diagnosis records from one group to the central log, and the log's hold back
interface cmb_log_if;
  import cmb_pkg::*;

  diag_mode_e  diag_mode;
  logic        ecc_log;
  logic        hold;
  logic        valid;
  logic        more;
  log_record_t record;
  logic        ready;
  logic        pending;

  modport log(
      output diag_mode,
      output ecc_log,
      output hold,
      input valid,
      input more,
      input record,
      output ready,
      input pending
  );

  modport group(
      input diag_mode,
      input ecc_log,
      input hold,
      output valid,
      output more,
      output record,
      input ready,
      output pending
  );
endinterface
