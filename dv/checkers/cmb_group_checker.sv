// Bound assertions on the group sequencer: program port, launch, descriptors and op streams
package cmb_group_checker_pkg;
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;

  localparam int unsigned STEP_W = ADDR_W + 1;

  // Steps of a pass: the deepest collar of the batch that takes part, 0 when none does
  function automatic logic [STEP_W-1:0] barrier_of(input int unsigned group,
                                                   input logic [NUM_COLLARS-1:0] collars,
                                                   input desc_t pass, input logic transparent = 1'b0);
    logic [STEP_W-1:0] result;
    int unsigned type_id;
    logic part;
    result = '0;
    for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
      type_id = mem_type(group, c);
      part = collars[c] &&
          elem_takes_part(type_id, pass.intra, pass.intra_invert, pass.has_mask, pass.signature,
                          transparent) &&
          (!pass.in_loop ||
           pass.iteration < loop_iterations(type_id, pass.loop_mode, pass.loop_count));
      if (part && STEP_W'(MEM_TYPES[type_id].depth) > result) begin
        result = STEP_W'(MEM_TYPES[type_id].depth);
      end
    end
    return result;
  endfunction

  // Write gap of a transparent batch: the largest of its types
  function automatic int unsigned gap_of(input int unsigned group,
                                         input logic [NUM_COLLARS-1:0] collars);
    int unsigned result;
    result = 0;
    for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
      if (collars[c] && write_gap(mem_type(group, c)) > result) begin
        result = write_gap(mem_type(group, c));
      end
    end
    return result;
  endfunction

endpackage

module cmb_group_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_group_checker_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                    launch,
    input logic [       CTX_W-1:0] launch_ctx,
    input logic [ NUM_COLLARS-1:0] launch_collars,
    input logic [NUM_CONTEXTS-1:0] hold,
    input logic                    abort,
    input logic                    transparent,
    input logic                    infield,
    input logic [ NUM_COLLARS-1:0] collar_busy,
    input logic [ NUM_COLLARS-1:0] collar_wait,
    input logic [ NUM_COLLARS-1:0] collar_restore,

    input logic                  prog_req,
    input logic [ELEM_IDX_W-1:0] prog_index,
    input logic [     CTX_W-1:0] prog_tag,
    input logic                  prog_gnt,

    input op_word_t [NUM_CONTEXTS-1:0] ctx_op,
    input logic     [NUM_CONTEXTS-1:0] ctx_desc_valid,
    input desc_t    [NUM_CONTEXTS-1:0] ctx_desc,
    input logic     [NUM_CONTEXTS-1:0] ctx_busy,
    input logic     [NUM_CONTEXTS-1:0] ctx_done,
    input logic                        held
);

  localparam int unsigned LEN_W = 16;
  localparam int unsigned IDLE_W = 4;

  default clocking cb @(posedge clk);
  endclocking

  bit reset_seen;

  cmb_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  default disable iff (!rst_n || !reset_seen);

  // Program port: request, index and tag held until the grant
  assert property (prog_req && !prog_gnt |=> prog_req && $stable(prog_index) && $stable(prog_tag))
  else $error("program request dropped or changed before its grant");

  assert property (prog_gnt |-> $past(prog_req))
  else $error("program grant without a request");

  // Held means nothing moves
  assert property (held |-> (collar_busy == '0))
  else $error("held while a collar has an op in flight");

  logic [NUM_CONTEXTS-1:0][NUM_COLLARS-1:0] batch;

  // In a transparent run an ABORT lifts every hold
  logic [NUM_CONTEXTS-1:0] live_hold;

  assign live_hold = (transparent && abort) ? '0 : hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch <= '0;
    end else if (launch) begin
      batch[launch_ctx] <= launch_collars;
    end
  end

  for (genvar k = 0; k < NUM_CONTEXTS; k++) begin : g_ctx
    logic desc_pending;
    logic [1:0] desc_age;
    desc_t last_desc;
    logic pass_open;
    logic [STEP_W-1:0] pass_barrier;
    logic pass_signature;
    logic [STEP_W-1:0] steps_done;
    logic [LEN_W-1:0] step_len;
    logic [LEN_W-1:0] first_step_len;
    logic prev_last;
    logic abort_seen;
    logic [1:0] hold_history;
    logic [IDLE_W-1:0] idle_run;
    logic held_in_run;
    logic step_written;
    logic pass_restore;
    logic pass_write;
    logic [STEP_W-1:0] restore_stop;
    logic first_write;
    logic [IDLE_W-1:0] gap;
    logic restore_written;
    logic aborted_write;
    logic [STEP_W-1:0] entry_stop;

    assign gap = transparent ? IDLE_W'(gap_of(GROUP, batch[k])) : '0;
    assign first_write = ctx_op[k].valid && ctx_op[k].write && !step_written;

    // A pass with a write left unfinished: its steps below the stop step are written
    assign aborted_write = pass_open && steps_done < pass_barrier && pass_write;
    assign entry_stop = aborted_write ? steps_done : '0;
    assign restore_written = ctx_op[k].first ? (entry_stop != '0) : (steps_done < restore_stop);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        desc_pending <= 1'b0;
        desc_age <= '0;
        last_desc <= '0;
        pass_open <= 1'b0;
        pass_barrier <= '0;
        pass_signature <= 1'b0;
        steps_done <= '0;
        step_len <= '0;
        first_step_len <= '0;
        prev_last <= 1'b1;
        abort_seen <= 1'b0;
        hold_history <= '0;
        idle_run <= '0;
        held_in_run <= 1'b0;
        step_written <= 1'b0;
        pass_restore <= 1'b0;
        pass_write <= 1'b0;
        restore_stop <= '0;
      end else begin
        hold_history <= {hold_history[0], live_hold[k]};

        // Idle cycles since the last op, and whether a hold reached the context meanwhile
        if (ctx_op[k].valid) begin
          idle_run <= '0;
          held_in_run <= 1'b0;
          step_written <= (step_written || ctx_op[k].write) && !ctx_op[k].last;
        end else begin
          if (idle_run != '1) begin
            idle_run <= idle_run + IDLE_W'(1);
          end
          held_in_run <= held_in_run || hold_history[1];
        end

        // Whether the pass has a write, learned from its first step, and where a restore
        // pass switches from written steps to the others
        if (launch && launch_ctx == CTX_W'(k)) begin
          pass_write <= 1'b0;
        end else if (ctx_op[k].valid) begin
          if (ctx_op[k].first) begin
            pass_restore <= last_desc.restore;
            pass_write <= ctx_op[k].write && !last_desc.signature;
            if (last_desc.restore) begin
              restore_stop <= entry_stop;
            end
          end else if (steps_done == '0 && ctx_op[k].write) begin
            pass_write <= !pass_signature;
          end
        end
        if (desc_age != 2'd3) begin
          desc_age <= desc_age + 2'd1;
        end
        if (launch && launch_ctx == CTX_W'(k)) begin
          desc_pending <= 1'b0;
          pass_open <= 1'b0;
          prev_last <= 1'b1;
          abort_seen <= 1'b0;
        end else if (ctx_busy[k] && abort) begin
          abort_seen <= 1'b1;
        end
        if (ctx_desc_valid[k]) begin
          desc_pending <= 1'b1;
          desc_age <= '0;
          last_desc <= ctx_desc[k];
        end
        if (ctx_op[k].valid) begin
          prev_last <= ctx_op[k].last;
          if (ctx_op[k].first) begin
            desc_pending <= 1'b0;
            pass_open <= 1'b1;
            pass_barrier <= barrier_of(GROUP, batch[k], last_desc, transparent);
            pass_signature <= last_desc.signature;
            steps_done <= ctx_op[k].last ? STEP_W'(1) : '0;
            step_len <= ctx_op[k].last ? '0 : LEN_W'(1);
            first_step_len <= ctx_op[k].last ? LEN_W'(1) : '0;
          end else if (ctx_op[k].last) begin
            steps_done <= steps_done + STEP_W'(1);
            step_len   <= '0;
            if (steps_done == '0) begin
              first_step_len <= step_len + LEN_W'(1);
            end
          end else begin
            step_len <= step_len + LEN_W'(1);
          end
        end
        if (pass_open && steps_done == pass_barrier) begin
          pass_open <= ctx_op[k].valid && ctx_op[k].first;
        end
      end
    end

    // Launch and completion
    assert property (launch && launch_ctx == CTX_W'(k) |-> !ctx_busy[k])
    else $error("launch on busy context %0d", k);

    for (genvar j = 0; j < NUM_CONTEXTS; j++) begin : g_other
      if (j != k) begin : g_check
        assert property (launch && launch_ctx == CTX_W'(k) && ctx_busy[j]
                         |-> (launch_collars & batch[j]) == '0)
        else $error("launch on context %0d takes a collar of running context %0d", k, j);
      end
    end

    assert property (launch && launch_ctx == CTX_W'(k) |=> ctx_busy[k])
    else $error("context %0d not busy after launch", k);

    assert property (ctx_done[k] |-> !ctx_busy[k] && $past(ctx_busy[k]))
    else $error("context %0d done without a busy period", k);

    assert property ($fell(ctx_busy[k]) |-> ctx_done[k])
    else $error("context %0d left busy without done", k);

    assert property (ctx_done[k] |-> !pass_open || abort_seen)
    else $error("context %0d done inside a pass", k);

    assert property (!ctx_busy[k] |-> !ctx_op[k].valid && !ctx_desc_valid[k])
    else $error("context %0d drives an op or descriptor while idle", k);

    // Descriptor after the previous pass's first op and two cycles before its own
    assert property (ctx_desc_valid[k] && !ctx_desc[k].restore |-> !desc_pending)
    else $error("context %0d sent a descriptor before the previous pass started", k);

    assert property (ctx_op[k].valid && ctx_op[k].first |-> desc_pending && desc_age >= 2'd1)
    else $error("context %0d first op without a descriptor two cycles ahead", k);

    // First and last marks and the pass length
    assert property (ctx_op[k].valid && ctx_op[k].first
                     |-> prev_last && (!pass_open || steps_done == pass_barrier || last_desc.restore))
    else $error("context %0d first op inside a step or pass", k);

    assert property (ctx_op[k].valid && !ctx_op[k].first |-> pass_open && steps_done < pass_barrier)
    else $error("context %0d op outside a pass", k);

    assert property (ctx_op[k].valid && ctx_op[k].first
                     |-> barrier_of(GROUP, batch[k], last_desc, transparent) != '0)
    else $error("context %0d runs a pass that no collar takes part in", k);

    // A signature pass is read only, so the ROM collars never see a write
    assert property (ctx_op[k].valid && (ctx_op[k].first ? last_desc.signature : pass_signature)
                     |-> !ctx_op[k].write && !ctx_op[k].mask)
    else $error("context %0d sends a write or masked op in a signature pass", k);

    assert property (ctx_op[k].valid && ctx_op[k].last && !ctx_op[k].first && steps_done != '0
                     |-> step_len + LEN_W'(1) == first_step_len)
    else $error("context %0d step length differs from the first step", k);

    // One op per cycle inside a pass unless held or aborted
    assert property (!transparent && pass_open && steps_done < pass_barrier && !abort_seen
                     && !hold_history[1] |-> ctx_op[k].valid)
    else $error("context %0d left a bubble inside a pass", k);

    // No op while held
    assert property (hold_history[1] |-> !ctx_op[k].valid)
    else $error("context %0d issued an op two cycles after hold", k);

    assert property (held |-> !ctx_op[k].valid)
    else $error("context %0d issued an op while held", k);

    // Transparent runs: exactly G idle cycles before the first write of each step, at least G
    // under a hold, and no other bubble inside a pass
    a_gap_least :
    assert property (transparent && first_write |-> idle_run >= gap)
    else $error("context %0d: %0d idle cycles before a first write, gap %0d", k, $sampled(idle_run),
                $sampled(gap));

    a_gap_exact :
    assert property (transparent && first_write && !held_in_run && !hold_history[1]
                     |-> idle_run == gap)
    else $error("context %0d: %0d idle cycles before a first write, gap %0d", k, $sampled(idle_run),
                $sampled(gap));

    a_no_other_bubble :
    assert property (transparent && pass_open && steps_done < pass_barrier && ctx_op[k].valid
                     && !ctx_op[k].first && !first_write && !held_in_run && !hold_history[1]
                     |-> idle_run == '0)
    else $error("context %0d: bubble of %0d cycles inside a transparent pass", k,
                $sampled(idle_run));

    // No op while a collar of the batch waits for its grant
    a_grant_wait :
    assert property (infield && ctx_op[k].valid |-> (collar_wait & batch[k]) == '0)
    else $error("context %0d issued an op while a collar of its batch waits for its grant", k);

    // A restore pass goes on under every hold: the only idle cycles are the gap before its write
    a_restore_no_hold :
    assert property (pass_restore && pass_open && steps_done < pass_barrier && !ctx_op[k].valid
                     |-> !prev_last && idle_run < gap)
    else $error("context %0d stopped inside its restore pass", k);

    // Restore ops: a read, marked written below the stop step, then a write of D
    a_restore_ops :
    assert property (ctx_op[k].valid && (ctx_op[k].first ? last_desc.restore : pass_restore)
                     |-> (ctx_op[k].lead ? !ctx_op[k].write && !ctx_op[k].last
                          && ctx_op[k].src == SRC_D && ctx_op[k].written == restore_written
                          : ctx_op[k].write && ctx_op[k].last && ctx_op[k].src == SRC_D
                          && !ctx_op[k].written))
    else $error("context %0d: restore op at step %0d out of rule", k, $sampled(steps_done));

    a_written_restore_only :
    assert property (ctx_op[k].valid && !(ctx_op[k].first ? last_desc.restore : pass_restore)
                     |-> !ctx_op[k].written)
    else $error("context %0d: written mark outside a restore pass", k);

    // A restore pass runs only when a collar of the batch needs it, and a transparent run ends
    // with no collar of its batch needing one
    a_restore_needed :
    assert property (ctx_op[k].valid && ctx_op[k].first && last_desc.restore
                     |-> (collar_restore & batch[k]) != '0)
    else $error("context %0d ran a restore pass that no collar needs", k);

    a_words_restored :
    assert property (transparent && ctx_done[k] |-> (collar_restore & batch[k]) == '0)
    else $error("context %0d done with a collar that needs a restore", k);

    // A collar's soft repair is over before its context reports done
    assert property (ctx_done[k] |-> (collar_busy & batch[k]) == '0)
    else $error("context %0d done while a collar of its batch is busy", k);
  end

endmodule

bind cmb_group_seq cmb_group_checker #(
    .GROUP(GROUP)
) u_group_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .launch        (launch),
    .launch_ctx    (launch_ctx),
    .launch_collars(launch_collars),
    .hold          (hold),
    .abort         (abort_req),
    .transparent   (transparent),
    .infield       (infield),
    .collar_busy   (collar_busy_q),
    .collar_wait   (collar_wait_q),
    .collar_restore(collar_restore_q),
    .prog_req      (prog.req),
    .prog_index    (prog.index),
    .prog_tag      (prog.tag),
    .prog_gnt      (prog.gnt),
    .ctx_op        (ctx_op),
    .ctx_desc_valid(ctx_desc_valid),
    .ctx_desc      (ctx_desc),
    .ctx_busy      (ctx_busy),
    .ctx_done      (ctx_done),
    .held          (held)
);

// Holds of the contexts seen from their sources in cmb_group: the scheduler's
// hold, the log's hold and the queue thresholds of each context's own collars
module cmb_group_hold_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_group_checker_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                                    sched_hold,
    input logic                                    abort,
    input logic                                    transparent,
    input logic                                    log_hold,
    input logic [ NUM_COLLARS-1:0]                 collar_threshold,
    input logic [ NUM_COLLARS-1:0]                 member,
    input logic [ NUM_COLLARS-1:0][     CTX_W-1:0] select,
    input logic [NUM_CONTEXTS-1:0]                 ctx_busy,
    input op_word_t [NUM_CONTEXTS-1:0]             ctx_op,
    input logic [NUM_CONTEXTS-1:0]                 ctx_desc_valid,
    input desc_t [NUM_CONTEXTS-1:0]                ctx_desc
);

  default clocking cb @(posedge clk);
  endclocking

  bit reset_seen;

  cmb_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  default disable iff (!rst_n || !reset_seen);

  logic [NUM_CONTEXTS-1:0][NUM_COLLARS-1:0] batch;
  logic [NUM_CONTEXTS-1:0] own_threshold;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CONTEXTS; k++) begin
      own_threshold[k] = 1'b0;
      for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
        batch[k][c] = member[c] && (select[c] == CTX_W'(k));
        own_threshold[k] |= collar_threshold[c] && batch[k][c];
      end
    end
  end

  // Source history: bit i is the source i+1 cycles ago
  logic [2:0] shared_history;
  logic [NUM_CONTEXTS-1:0][2:0] threshold_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shared_history <= '0;
      threshold_history <= '0;
    end else begin
      shared_history <= {shared_history[1:0], sched_hold || log_hold};
      for (int unsigned k = 0; k < NUM_CONTEXTS; k++) begin
        threshold_history[k] <= {threshold_history[k][1:0], own_threshold[k]};
      end
    end
  end

  for (genvar k = 0; k < NUM_CONTEXTS; k++) begin : g_ctx
    desc_t last_desc;
    logic pass_open;
    logic [STEP_W-1:0] pass_barrier;
    logic [STEP_W-1:0] steps_done;
    logic abort_seen;
    logic other_held;
    logic own_quiet;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_desc <= '0;
        pass_open <= 1'b0;
        pass_barrier <= '0;
        steps_done <= '0;
        abort_seen <= 1'b0;
      end else begin
        if (!ctx_busy[k]) begin
          pass_open  <= 1'b0;
          abort_seen <= 1'b0;
        end else if (abort) begin
          abort_seen <= 1'b1;
        end
        if (ctx_desc_valid[k]) begin
          last_desc <= ctx_desc[k];
        end
        if (ctx_op[k].valid && ctx_op[k].first) begin
          pass_open <= 1'b1;
          pass_barrier <= barrier_of(GROUP, batch[k], last_desc);
          steps_done <= ctx_op[k].last ? STEP_W'(1) : '0;
        end else if (ctx_op[k].valid && ctx_op[k].last) begin
          steps_done <= steps_done + STEP_W'(1);
        end
        if (pass_open && steps_done == pass_barrier && !(ctx_op[k].valid && ctx_op[k].first)) begin
          pass_open <= 1'b0;
        end
      end
    end

    // Another context of the group stopped by a threshold of its own collars
    always_comb begin
      other_held = 1'b0;
      for (int unsigned j = 0; j < NUM_CONTEXTS; j++) begin
        if (j != k) other_held |= threshold_history[j][1];
      end
    end

    // None of this context's sources high two or three cycles ago. The window
    // takes one cycle more than the hold path, so that it holds wherever the
    // shared holds are registered on their way to the contexts.
    assign own_quiet = threshold_history[k][2:1] == '0 && shared_history[2:1] == '0;

    a_others_issue :
    assert property (!transparent && other_held && own_quiet && pass_open
                     && steps_done < pass_barrier && !abort_seen |-> ctx_op[k].valid)
    else $error("context %0d stopped while only another context held on its queue threshold", k);

    c_others_issue :
    cover property (other_held && own_quiet && pass_open && steps_done < pass_barrier && ctx_op[k].valid);
  end

endmodule

bind cmb_group cmb_group_hold_checker #(
    .GROUP(GROUP)
) u_group_hold_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sched_hold      (launch.hold),
    .abort           (launch.abort),
    .transparent     (transparent),
    .log_hold        (log_hold),
    .collar_threshold(collar_threshold),
    .member          (member),
    .select          (select),
    .ctx_busy        (launch.ctx_busy),
    .ctx_op          (ctx_op),
    .ctx_desc_valid  (ctx_desc_valid),
    .ctx_desc        (ctx_desc)
);

// Signature passes seen at the macro pins of the group's collars: an SRAM collar issues
// nothing for an op of a signature pass, and a ROM collar never writes
module cmb_group_signature_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                                  transparent,
    input logic     [ NUM_COLLARS-1:0]           member,
    input logic     [ NUM_COLLARS-1:0][CTX_W-1:0] select,
    input logic     [NUM_CONTEXTS-1:0]           ctx_busy,
    input op_word_t [NUM_CONTEXTS-1:0]           ctx_op,
    input logic     [NUM_CONTEXTS-1:0]           ctx_desc_valid,
    input desc_t    [NUM_CONTEXTS-1:0]           ctx_desc,
    input logic     [ NUM_COLLARS-1:0]           mem_test,
    input logic     [ NUM_COLLARS-1:0]           mem_rd_en,
    input logic     [ NUM_COLLARS-1:0]           mem_wr_en
);

  // Cycles from an op word at the collar's input to its macro enable: the collar's op
  // register, then its macro input register
  localparam int unsigned OP_TO_MACRO = 2;

  default clocking cb @(posedge clk);
  endclocking

  bit reset_seen;

  cmb_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  default disable iff (!rst_n || !reset_seen);

  // Signature flag of each context's current pass, taken with its first op
  logic [NUM_CONTEXTS-1:0] desc_signature;
  logic [NUM_CONTEXTS-1:0] pass_signature;
  logic [NUM_CONTEXTS-1:0] op_signature;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_signature <= '0;
      pass_signature <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_CONTEXTS; k++) begin
        if (!ctx_busy[k]) begin
          pass_signature[k] <= 1'b0;
        end else if (ctx_op[k].valid && ctx_op[k].first) begin
          pass_signature[k] <= desc_signature[k];
        end
        if (ctx_desc_valid[k]) begin
          desc_signature[k] <= ctx_desc[k].signature;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NUM_CONTEXTS; k++) begin
      op_signature[k] = ctx_op[k].valid
          && (ctx_op[k].first ? desc_signature[k] : pass_signature[k]);
    end
  end

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_collar
    localparam int unsigned TYPE = mem_type(GROUP, c);

    if (is_rom(TYPE)) begin : g_rom
      a_rom_no_write :
      assert property (!mem_wr_en[c])
      else $error("ROM collar %0d drives a macro write", c);
    end else begin : g_sram
      logic [OP_TO_MACRO-1:0] sent;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          sent <= '0;
        end else begin
          sent <= {sent[OP_TO_MACRO-2:0], member[c] && op_signature[select[c]]};
        end
      end

      // A transparent-capable SRAM reads its content in the signature passes of a transparent run
      a_sram_sits_out :
      assert property (sent[OP_TO_MACRO-1] && mem_test[c] && !(transparent && is_transparent(TYPE))
                       |-> !mem_rd_en[c] && !mem_wr_en[c])
      else $error("SRAM collar %0d issued a macro op in a signature pass", c);
    end
  end

endmodule

bind cmb_group cmb_group_signature_checker #(
    .GROUP(GROUP)
) u_group_signature_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .transparent   (transparent),
    .member        (member),
    .select        (select),
    .ctx_busy      (launch.ctx_busy),
    .ctx_op        (ctx_op),
    .ctx_desc_valid(ctx_desc_valid),
    .ctx_desc      (ctx_desc),
    .mem_test      (mem_test),
    .mem_rd_en     (mem_rd_en),
    .mem_wr_en     (mem_wr_en)
);
