// One read port of the program store
interface cmb_prog_if;
  import cmb_pkg::*;

  logic                   req;
  logic  [ELEM_IDX_W-1:0] index;
  logic  [     CTX_W-1:0] tag;
  logic                   gnt;
  logic                   rsp_valid;
  logic  [     CTX_W-1:0] rsp_tag;
  elem_t                  rsp_elem;

  modport requester(
      output req,
      output index,
      output tag,
      input gnt,
      input rsp_valid,
      input rsp_tag,
      input rsp_elem
  );

  modport store(
      input req,
      input index,
      input tag,
      output gnt,
      output rsp_valid,
      output rsp_tag,
      output rsp_elem
  );
endinterface
