// Per-memory results readback from one group to the register block
interface cmb_rb_if;
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;

  logic                   req;
  logic    [COLLAR_W-1:0] collar;
  logic                   rsp_valid;
  result_t                rsp;

  modport regs(output req, output collar, input rsp_valid, input rsp);

  modport group(input req, input collar, output rsp_valid, output rsp);
endinterface
