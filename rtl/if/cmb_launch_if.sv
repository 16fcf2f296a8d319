// Batch launch and control from the scheduler to one group
interface cmb_launch_if;
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;

  logic                       test_start;
  logic                       launch;
  logic [          CTX_W-1:0] launch_ctx;
  logic [    NUM_COLLARS-1:0] launch_collars;
  logic [      SESSION_W-1:0] launch_session;
  logic                       hold;
  logic                       abort;
  logic                       repair_mode;
  logic [         PASS_W-1:0] max_passes;
  logic                       golden;
  logic                       transparent;
  logic                       infield;
  logic [GRANT_TIMEOUT_W-1:0] grant_timeout;

  logic [   NUM_CONTEXTS-1:0] ctx_busy;
  logic [   NUM_CONTEXTS-1:0] ctx_done;
  logic                       held;
  logic                       any_fail;
  logic [    NUM_COLLARS-1:0] retest;
  logic [         COLLAR_W:0] grant_events;

  modport sched(
      output test_start,
      output launch,
      output launch_ctx,
      output launch_collars,
      output launch_session,
      output hold,
      output abort,
      output repair_mode,
      output max_passes,
      output golden,
      output transparent,
      output infield,
      output grant_timeout,
      input ctx_busy,
      input ctx_done,
      input held,
      input any_fail,
      input retest,
      input grant_events
  );

  modport group(
      input test_start,
      input launch,
      input launch_ctx,
      input launch_collars,
      input launch_session,
      input hold,
      input abort,
      input repair_mode,
      input max_passes,
      input golden,
      input transparent,
      input infield,
      input grant_timeout,
      output ctx_busy,
      output ctx_done,
      output held,
      output any_fail,
      output retest,
      output grant_events
  );
endinterface
