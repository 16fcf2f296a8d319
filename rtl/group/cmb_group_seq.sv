// Group sequencer: four contexts, each running one batch, and the arbiter that shares the group's
// program port among them. Requests are granted round-robin into a register that holds the port
// until the store's grant, and responses come back in order tagged with the context number.
// Control and collar flags are registered here on their way in; the element is registered in
// the context that asked for it.
module cmb_group_seq
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                    test_start,
    input logic                    launch,
    input logic [       CTX_W-1:0] launch_ctx,
    input logic [ NUM_COLLARS-1:0] launch_collars,
    input logic [NUM_CONTEXTS-1:0] hold,
    input logic                    abort_req,

    input logic                       transparent,
    input logic                       infield,
    input logic [GRANT_TIMEOUT_W-1:0] grant_timeout,

    input logic [NUM_COLLARS-1:0] collar_busy,
    input logic [NUM_COLLARS-1:0] collar_restore,
    input logic [NUM_COLLARS-1:0] collar_test,
    input logic [NUM_COLLARS-1:0] collar_wait,

    cmb_prog_if.requester prog,

    output op_word_t [NUM_CONTEXTS-1:0] ctx_op,
    output logic     [NUM_CONTEXTS-1:0] ctx_desc_valid,
    output desc_t    [NUM_CONTEXTS-1:0] ctx_desc,
    output logic     [NUM_CONTEXTS-1:0] ctx_test,
    output logic     [NUM_CONTEXTS-1:0] ctx_grant_expire,
    output logic     [NUM_CONTEXTS-1:0] ctx_busy,
    output logic     [NUM_CONTEXTS-1:0] ctx_done,
    output logic                        held,
    output logic                        stopped
);

  logic launch_q;
  logic [CTX_W-1:0] launch_ctx_q;
  logic [NUM_COLLARS-1:0] launch_collars_q;
  logic [NUM_CONTEXTS-1:0] starting;
  logic [NUM_CONTEXTS-1:0] ctx_running;
  logic [NUM_CONTEXTS-1:0] hold_live;
  logic [NUM_CONTEXTS-1:0] hold_q;
  logic abort_q;
  logic restore_q;
  logic [NUM_COLLARS-1:0] collar_busy_q;
  logic [NUM_COLLARS-1:0] collar_restore_q;
  logic [NUM_COLLARS-1:0] collar_test_q;
  logic [NUM_COLLARS-1:0] collar_wait_q;

  logic [NUM_CONTEXTS-1:0] fetch_req;
  logic [NUM_CONTEXTS-1:0][ELEM_IDX_W-1:0] fetch_index;
  logic [NUM_CONTEXTS-1:0] fetch_take;
  logic [NUM_CONTEXTS-1:0] ctx_held;
  logic [NUM_CONTEXTS-1:0] ctx_stopped;

  logic port_req;
  logic [ELEM_IDX_W-1:0] port_index;
  logic [CTX_W-1:0] port_tag;
  logic port_free;
  logic [CTX_W-1:0] last_tag;
  logic [NUM_CONTEXTS-1:0] after_last;
  logic [NUM_CONTEXTS-1:0] ahead;
  logic [NUM_CONTEXTS-1:0] winner;
  logic [CTX_W-1:0] winner_tag;

  // In a transparent run an ABORT lifts every hold, its own included, and the contexts take
  // it as a restore request instead
  assign hold_live = (transparent && abort_req) ? '0 : hold;

  // Input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_q <= 1'b0;
      launch_ctx_q <= '0;
      launch_collars_q <= '0;
      hold_q <= '0;
      abort_q <= 1'b0;
      restore_q <= 1'b0;
      collar_busy_q <= '0;
      collar_restore_q <= '0;
      collar_test_q <= '0;
      collar_wait_q <= '0;
    end else begin
      launch_q <= launch;
      launch_ctx_q <= launch_ctx;
      launch_collars_q <= launch_collars;
      hold_q <= hold_live;
      abort_q <= abort_req && !transparent;
      restore_q <= abort_req && transparent;
      collar_busy_q <= collar_busy;
      collar_restore_q <= collar_restore;
      collar_test_q <= collar_test;
      collar_wait_q <= collar_wait;
    end
  end

  // A launch spends one cycle in the input register, so the context reads busy
  // from that register too and the scheduler never sees the context free meanwhile.
  for (genvar k = 0; k < NUM_CONTEXTS; k++) begin : g_start
    assign starting[k] = launch_q && (launch_ctx_q == CTX_W'(k));
  end

  assign ctx_busy = ctx_running | starting;

  // Contexts
  for (genvar k = 0; k < NUM_CONTEXTS; k++) begin : g_ctx
    cmb_seq_context #(
        .GROUP(GROUP)
    ) u_context (
        .clk           (clk),
        .rst_n         (rst_n),
        .test_start    (test_start),
        .start         (starting[k]),
        .start_collars (launch_collars_q),
        .hold          (hold_q[k]),
        .abort_req     (abort_q),
        .restore_req   (restore_q),
        .transparent   (transparent),
        .infield       (infield),
        .grant_timeout (grant_timeout),
        .collar_busy   (collar_busy_q),
        .collar_restore(collar_restore_q),
        .collar_test   (collar_test_q),
        .collar_wait   (collar_wait_q),
        .fetch_req     (fetch_req[k]),
        .fetch_index   (fetch_index[k]),
        .fetch_take    (fetch_take[k]),
        .elem_valid    (prog.rsp_valid && (prog.rsp_tag == CTX_W'(k))),
        .elem          (prog.rsp_elem),
        .op            (ctx_op[k]),
        .desc_valid    (ctx_desc_valid[k]),
        .desc          (ctx_desc[k]),
        .test_active   (ctx_test[k]),
        .grant_expire  (ctx_grant_expire[k]),
        .busy          (ctx_running[k]),
        .done          (ctx_done[k]),
        .held          (ctx_held[k]),
        .stopped       (ctx_stopped[k])
    );
  end

  // Program port arbiter, round-robin from the context after the last winner
  assign port_free = !port_req || prog.gnt;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CONTEXTS; k++) begin
      after_last[k] = (CTX_W'(k) > last_tag);
    end
  end

  assign ahead = fetch_req & after_last;

  always_comb begin
    winner = '0;
    winner_tag = '0;
    for (int k = NUM_CONTEXTS - 1; k >= 0; k--) begin
      if ((ahead != '0) ? ahead[k] : fetch_req[k]) begin
        winner = '0;
        winner[k] = 1'b1;
        winner_tag = CTX_W'(k);
      end
    end
  end

  assign fetch_take = port_free ? winner : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_req   <= 1'b0;
      port_index <= '0;
      port_tag   <= '0;
      last_tag   <= CTX_W'(NUM_CONTEXTS - 1);
    end else if (port_free) begin
      port_req <= (fetch_req != '0);
      if (fetch_req != '0) begin
        port_index <= fetch_index[winner_tag];
        port_tag   <= winner_tag;
        last_tag   <= winner_tag;
      end
    end
  end

  assign prog.req   = port_req;
  assign prog.index = port_index;
  assign prog.tag   = port_tag;

  // Held once every context waits at an op and no collar has an op in flight. Stopped is the
  // same with contexts that still count a retention delay under hold, which issue nothing either.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b1;
      stopped <= 1'b1;
    end else begin
      held <= (&ctx_held) && (collar_busy_q == '0);
      stopped <= (&ctx_stopped) && (collar_busy_q == '0);
    end
  end

endmodule
