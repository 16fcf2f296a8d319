// Fail queue of one collar, drained by its group's fail collector
interface cmb_fail_if;
  import cmb_pkg::*;

  diag_mode_e  diag_mode;
  logic        ecc_log;
  logic        valid;
  logic        more;
  fail_entry_t entry;
  logic        pop;
  logic        threshold;

  modport collar(
      input diag_mode,
      input ecc_log,
      output valid,
      output more,
      output entry,
      input pop,
      output threshold
  );

  modport collect(
      output diag_mode,
      output ecc_log,
      input valid,
      input more,
      input entry,
      output pop
  );
endinterface
