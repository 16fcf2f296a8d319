// Repair chain through the repairable collars of one group, in table order
interface cmb_chain_if;
  logic shift;
  logic capture;
  logic update;
  logic si;
  logic so;

  modport ctrl(output shift, output capture, output update, output si, input so);

  modport group(input shift, input capture, input update, input si, output so);
endinterface
