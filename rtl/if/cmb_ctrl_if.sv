// Commands and configuration from the register block to the scheduler, and status back
interface cmb_ctrl_if;
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;

  logic                             start;
  logic                             abort;
  logic                             abort_early;
  logic                             pause;
  logic                             resume;
  logic                             cont;
  logic       [       BUDGET_W-1:0] budget;
  logic       [       NUM_MEMS-1:0] mem_enable;
  logic       [     PROG_SEL_W-1:0] prog_sel;
  diag_mode_e                       diag_mode;
  logic                             repair_mode;
  logic       [                3:0] max_passes;
  logic                             transparent;
  logic                             infield;
  logic       [GRANT_TIMEOUT_W-1:0] grant_timeout;

  logic                             busy;
  logic                             paused;
  logic                             done;
  logic                             aborted;
  logic                             done_pulse;
  logic                             prog_err;
  logic                             budget_err;
  logic                             any_fail;
  logic       [     NUM_GROUPS-1:0] group_fail;
  logic       [        CYCLE_W-1:0] cycles;
  logic       [      SESSION_W-1:0] sessions;
  logic                             mode_err;
  logic       [            MEM_W:0] grant_events;

  modport regs(
      output start,
      output abort,
      output abort_early,
      output pause,
      output resume,
      output cont,
      output budget,
      output mem_enable,
      output prog_sel,
      output diag_mode,
      output repair_mode,
      output max_passes,
      output transparent,
      output infield,
      output grant_timeout,
      input busy,
      input paused,
      input done,
      input aborted,
      input done_pulse,
      input prog_err,
      input budget_err,
      input any_fail,
      input group_fail,
      input cycles,
      input sessions,
      input mode_err,
      input grant_events
  );

  modport sched(
      input start,
      input abort,
      input abort_early,
      input pause,
      input resume,
      input cont,
      input budget,
      input mem_enable,
      input prog_sel,
      input diag_mode,
      input repair_mode,
      input max_passes,
      input transparent,
      input infield,
      input grant_timeout,
      output busy,
      output paused,
      output done,
      output aborted,
      output done_pulse,
      output prog_err,
      output budget_err,
      output any_fail,
      output group_fail,
      output cycles,
      output sessions,
      output mode_err,
      output grant_events
  );
endinterface
