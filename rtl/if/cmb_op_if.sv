// Op stream and descriptors from a group to one collar, and the collar's state back
interface cmb_op_if;
  import cmb_pkg::*;

  op_word_t             op;
  logic                 desc_valid;
  desc_t                desc;
  logic                 test_en;
  logic [SESSION_W-1:0] session;
  logic                 clear;

  logic                 busy;
  logic                 fail;
  result_t              result;

  modport group(
    output op,
    output desc_valid,
    output desc,
    output test_en,
    output session,
    output clear,
    input  busy,
    input  fail,
    input  result
  );

  modport collar(
    input  op,
    input  desc_valid,
    input  desc,
    input  test_en,
    input  session,
    input  clear,
    output busy,
    output fail,
    output result
  );
endinterface
