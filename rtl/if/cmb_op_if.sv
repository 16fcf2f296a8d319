// Op stream and descriptors from a group to one collar, and the collar's state back
interface cmb_op_if;
  import cmb_pkg::*;

  op_word_t                 op;
  logic                     desc_valid;
  desc_t                    desc;
  logic                     test_en;
  logic     [SESSION_W-1:0] session;
  logic                     clear;
  logic                     aborting;
  logic                     repair_mode;
  logic     [   PASS_W-1:0] max_passes;
  logic                     golden;
  logic                     transparent;
  logic                     infield;
  logic                     grant_expire;

  logic                     busy;
  logic                     fail;
  logic                     retest;
  result_t                  result;
  logic                     grant_wait;
  logic                     grant_event;
  logic                     restore_need;

  modport group(
      output op,
      output desc_valid,
      output desc,
      output test_en,
      output session,
      output clear,
      output aborting,
      output repair_mode,
      output max_passes,
      output golden,
      output transparent,
      output infield,
      output grant_expire,
      input busy,
      input fail,
      input retest,
      input result,
      input grant_wait,
      input grant_event,
      input restore_need
  );

  modport collar(
      input op,
      input desc_valid,
      input desc,
      input test_en,
      input session,
      input clear,
      input aborting,
      input repair_mode,
      input max_passes,
      input golden,
      input transparent,
      input infield,
      input grant_expire,
      output busy,
      output fail,
      output retest,
      output result,
      output grant_wait,
      output grant_event,
      output restore_need
  );
endinterface
