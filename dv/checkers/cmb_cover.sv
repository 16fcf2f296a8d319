// Cover points of the test plan, bound into the units; make coverage reports them by label

// Programs and latencies per type, log, fuse port and resets, at the top level
module cmb_cover_top
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  pin_rst_n,
  input logic                  trst_n,
  input logic [  NUM_MEMS-1:0] mem_rd_en,
  input logic                  done_pulse,
  input logic                  aborted,
  input logic [PROG_SEL_W-1:0] prog_sel,
  input logic [  NUM_MEMS-1:0] mem_enable,
  input logic                  pause,
  input logic                  abort,
  input logic                  efuse_rd,
  input logic                  efuse_pgm
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned NC = NUM_COLLARS;

  // Memories of each type and latency
  function automatic logic [NUM_MEMS-1:0] mems_of_type(input int unsigned type_id);
    logic [NUM_MEMS-1:0] result = '0;
    for (int m = 0; m < NUM_MEMS; m++) result[m] = mem_type(m / NC, m % NC) == type_id;
    return result;
  endfunction

  function automatic logic [NUM_MEMS-1:0] mems_of_latency(input int unsigned latency);
    logic [NUM_MEMS-1:0] result = '0;
    for (int m = 0; m < NUM_MEMS; m++) result[m] = MEM_TYPES[mem_type(m / NC, m % NC)].latency == latency;
    return result;
  endfunction

  localparam logic [NUM_MEMS-1:0] LATENCY_1 = mems_of_latency(1);
  localparam logic [NUM_MEMS-1:0] LATENCY_3 = mems_of_latency(3);

  // Compare results of every collar, through the group hierarchy
  logic [NUM_MEMS-1:0] read_fail;
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_fail_group
    for (genvar c = 0; c < NC; c++) begin : g_fail_collar
      if (is_rom(mem_type(g, c))) begin : g_rom
        assign read_fail[g*NC+c] = 1'b0;
      end else begin : g_sram
        assign read_fail[g*NC+c] = g_group[g].u_group.g_collar[c].g_sram.u_collar.result_valid
            && g_group[g].u_group.g_collar[c].g_sram.u_collar.result_fail;
      end
    end
  end

  // Session ends with each program on each type. Verilator merges the points of a
  // cover in a generate loop, so every type has its own lines.
`define CMB_COVER_PROGRAMS(NAME, TYPE_ID) \
  if (mems_of_type(TYPE_ID) != '0) begin : g_``NAME \
    c_program_ram_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && prog_sel == PROG_RAM && (mem_enable & mems_of_type(TYPE_ID)) != '0); \
    c_program_mats_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && prog_sel == PROG_MATS_PLUS && (mem_enable & mems_of_type(TYPE_ID)) != '0); \
    c_program_march_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && prog_sel == PROG_MARCH_CM && (mem_enable & mems_of_type(TYPE_ID)) != '0); \
  end

  logic session_end;
  assign session_end = done_pulse && !aborted;

  `CMB_COVER_PROGRAMS(spad, TYPE_SPAD)
  `CMB_COVER_PROGRAMS(cache, TYPE_CACHE)
  `CMB_COVER_PROGRAMS(buf, TYPE_BUF)
  `CMB_COVER_PROGRAMS(fifo, TYPE_FIFO)
  `CMB_COVER_PROGRAMS(rf, TYPE_RF)
  `CMB_COVER_PROGRAMS(ta, TYPE_TA)
  `CMB_COVER_PROGRAMS(tb, TYPE_TB)
  `CMB_COVER_PROGRAMS(tc, TYPE_TC)
  `CMB_COVER_PROGRAMS(td, TYPE_TD)
`undef CMB_COVER_PROGRAMS

  // Session ends with each ROM program on each organization
  function automatic logic [NUM_MEMS-1:0] mems_of_org(input org_e org);
    logic [NUM_MEMS-1:0] result = '0;
    for (int m = 0; m < NUM_MEMS; m++) result[m] = MEM_TYPES[mem_type(m / NC, m % NC)].org == org;
    return result;
  endfunction

`define CMB_COVER_ROM(NAME, SEL) \
  c_rom_``NAME``_adjacent : cover property (@(posedge clk) disable iff (!rst_n) \
      session_end && prog_sel == SEL && (mem_enable & mems_of_org(ORG_ADJACENT)) != '0); \
  c_rom_``NAME``_interleaved : cover property (@(posedge clk) disable iff (!rst_n) \
      session_end && prog_sel == SEL && (mem_enable & mems_of_org(ORG_INTERLEAVED)) != '0); \
  c_rom_``NAME``_subarray : cover property (@(posedge clk) disable iff (!rst_n) \
      session_end && prog_sel == SEL && (mem_enable & mems_of_org(ORG_SUBARRAY)) != '0);

  `CMB_COVER_ROM(mats, PROG_MATS_PLUS)
  `CMB_COVER_ROM(march, PROG_MARCH_CM)
  `CMB_COVER_ROM(march_lr, PROG_MARCH_LR)
  `CMB_COVER_ROM(lr_ucfdst, PROG_LR_UCFDST)
  `CMB_COVER_ROM(cm_ucfst, PROG_CM_UCFST)
  `CMB_COVER_ROM(cm_rcfst, PROG_CM_RCFST)
  `CMB_COVER_ROM(cm_crcfst, PROG_CM_CRCFST)
  `CMB_COVER_ROM(cm_ccfst, PROG_CM_CCFST)
  `CMB_COVER_ROM(lr_crcfdst, PROG_LR_CRCFDST)
`undef CMB_COVER_ROM

  // Latency-1 and latency-3 collars in one cycle
  if (LATENCY_1 != '0 && LATENCY_3 != '0) begin : g_latency
    c_read_latency_1_3 :
    cover property (@(posedge clk) disable iff (!rst_n)
        (mem_rd_en & LATENCY_1) != '0 && (mem_rd_en & LATENCY_3) != '0);
    c_fail_latency_1_3 :
    cover property (@(posedge clk) disable iff (!rst_n)
        (read_fail & LATENCY_1) != '0 && (read_fail & LATENCY_3) != '0);
  end

  // PAUSE and ABORT in each March C- element, and system reset in mid-element. The
  // reset cover takes the elements running one cycle before the pin fell, and skips
  // the power-up reset, where that state is random.
  logic [5:0] running;
  logic [5:0] running_before;

  for (genvar e = 0; e < 6; e++) begin : g_running
    logic [NUM_GROUPS*NUM_CONTEXTS-1:0] in_element;
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_run_group
      for (genvar k = 0; k < NUM_CONTEXTS; k++) begin : g_run_context
        assign in_element[g*NUM_CONTEXTS+k] =
            g_group[g].u_group.u_seq.g_ctx[k].u_context.head_march
            && g_group[g].u_group.u_seq.g_ctx[k].u_context.slot[0].desc.elem_index == ELEM_IDX_W'(e);
      end
    end
    assign running[e] = prog_sel == PROG_MARCH_CM && in_element != '0;
  end

  always_ff @(posedge clk) running_before <= rst_n ? running : '0;

`define CMB_COVER_ELEMENT(E) \
  c_pause_in_element_``E : cover property (@(posedge clk) disable iff (!rst_n) pause && running[E]); \
  c_abort_in_element_``E : cover property (@(posedge clk) disable iff (!rst_n) abort && running[E]); \
  c_reset_in_element_``E : cover property (@(posedge clk) \
      !pin_rst_n && running_before[E] && $realtime > 1000.0);

  `CMB_COVER_ELEMENT(0)
  `CMB_COVER_ELEMENT(1)
  `CMB_COVER_ELEMENT(2)
  `CMB_COVER_ELEMENT(3)
  `CMB_COVER_ELEMENT(4)
  `CMB_COVER_ELEMENT(5)
`undef CMB_COVER_ELEMENT

  // Retention delay, and TRST during one
  logic delay_running;
  logic [NUM_GROUPS*NUM_CONTEXTS-1:0] in_delay;
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_delay_group
    for (genvar k = 0; k < NUM_CONTEXTS; k++) begin : g_delay_context
      assign in_delay[g*NUM_CONTEXTS+k] = g_group[g].u_group.u_seq.g_ctx[k].u_context.head_delay;
    end
  end
  assign delay_running = in_delay != '0;

  c_retention_delay :
  cover property (@(posedge clk) disable iff (!rst_n) delay_running);
  c_trst_in_delay :
  cover property (@(posedge clk) disable iff (!rst_n) delay_running && !trst_n);

  // eFuse port
  c_fuse_read :
  cover property (@(posedge clk) disable iff (!rst_n) efuse_rd);
  c_fuse_program :
  cover property (@(posedge clk) disable iff (!rst_n) efuse_pgm);

endmodule

bind cmb_top cmb_cover_top u_cover (
  .clk       (clk),
  .rst_n     (sys_rst_n),
  .pin_rst_n (rst_n),
  .trst_n    (trst_n),
  .mem_rd_en (mem_rd_en),
  .done_pulse(ctrl.done_pulse),
  .aborted   (ctrl.aborted),
  .prog_sel  (ctrl.prog_sel),
  .mem_enable(ctrl.mem_enable),
  .pause     (ctrl.pause),
  .abort     (ctrl.abort),
  .efuse_rd  (efuse_rd),
  .efuse_pgm (efuse_pgm)
);

// Per collar type: descending with complement, masked passes sat out, backgrounds, repair passes,
// paired reads
module cmb_cover_collar
  import cmb_pkg::*;
#(
  parameter int unsigned TYPE = 0
) (
  input logic    clk,
  input logic    rst_n,
  input logic    pass_start,
  input logic    take,
  input desc_t   desc,
  input logic    repair_mode,
  input logic    pass_begin,
  input logic    pass_end,
  input logic    pass_fail,
  input logic    soft_allowed,
  input logic [PASS_W-1:0] passes,
  input logic    pair_write,
  input logic    pair_read,
  input logic    paired_fail
);
  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam bit REPAIRABLE = (MT.spare_rows != 0) || (MT.spare_cols != 0);

  // Descending with complement on depths 1,536 (buf) and 40 (tb)
  if (TYPE == TYPE_BUF) begin : g_buf
    c_down_complement_buf :
    cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && take && desc.order == ORDER_DOWN && desc.complement);
  end
  if (TYPE == TYPE_TB) begin : g_tb
    c_down_complement_tb :
    cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && take && desc.order == ORDER_DOWN && desc.complement);
  end

  // Background sets
`define CMB_COVER_SET(SET) \
  c_background_set_``SET : cover property (@(posedge clk) disable iff (!rst_n) \
      pass_start && take && desc.bg_set == bg_set_e'(SET));

  `CMB_COVER_SET(0)
  `CMB_COVER_SET(1)
  `CMB_COVER_SET(2)
  `CMB_COVER_SET(3)
  `CMB_COVER_SET(4)
  `CMB_COVER_SET(5)
  `CMB_COVER_SET(6)
  `CMB_COVER_SET(7)
  `CMB_COVER_SET(8)
  `CMB_COVER_SET(9)
`undef CMB_COVER_SET

  // Paired reads: issued, skipped at an edge of the array, failing
  if (is_two_port(TYPE)) begin : g_pair
    c_paired_read_issued :
    cover property (@(posedge clk) disable iff (!rst_n) pair_read);
    c_paired_read_edge_skip :
    cover property (@(posedge clk) disable iff (!rst_n) pair_write && !pair_read);
    c_paired_read_fail :
    cover property (@(posedge clk) disable iff (!rst_n) paired_fail);
  end

  if (REPAIRABLE) begin : g_repair
    c_repair_second_pass :
    cover property (@(posedge clk) disable iff (!rst_n) repair_mode && pass_begin && passes == PASS_W'(1));
    c_repair_third_pass :
    cover property (@(posedge clk) disable iff (!rst_n) repair_mode && pass_begin && passes == PASS_W'(2));
    c_repaired :
    cover property (@(posedge clk) disable iff (!rst_n)
        repair_mode && pass_end && !pass_fail && passes > PASS_W'(1));
    c_unrepairable_at_limit :
    cover property (@(posedge clk) disable iff (!rst_n)
        repair_mode && pass_end && pass_fail && !soft_allowed && passes > PASS_W'(1));
  end

endmodule

bind cmb_collar cmb_cover_collar #(
  .TYPE(TYPE)
) u_cover (
  .clk         (clk),
  .rst_n       (rst_n),
  .pass_start  (pass_start),
  .take        (pend_take),
  .desc        (pend_desc),
  .repair_mode (op.repair_mode),
  .pass_begin  (pass_begin),
  .pass_end    (pass_end),
  .pass_fail   (pass_fail),
  .soft_allowed(soft_allowed),
  .passes      (passes),
  .pair_write  (issue && op_q.write && cur_pairs),
  .pair_read   (pair_read),
  .paired_fail (result_valid && result_fail && result_log.paired)
);

// ROM collars: verdicts, signature records and aborted passes
module cmb_cover_rom_collar (
  input logic clk,
  input logic rst_n,
  input logic verdict_due,
  input logic verdict_fail,
  input logic record_push,
  input logic pass_end,
  input logic pass_aborted
);
  c_rom_verdict_pass :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_due && !verdict_fail);
  c_rom_verdict_fail :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fail);
  c_rom_fail_record :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fail && record_push);
  c_rom_aborted_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass_end && pass_aborted);
endmodule

bind cmb_rom_collar cmb_cover_rom_collar u_cover (
  .clk         (clk),
  .rst_n       (rst_n),
  .verdict_due (verdict_due),
  .verdict_fail(verdict_fail),
  .record_push (record_push),
  .pass_end    (pass_end),
  .pass_aborted(pass_aborted)
);

// Hammer counts as planned by a context's walker, and masked elements that the
// walker drops for the types without a write mask (buf and tb). A batch holds one
// type, so the collars of such a batch never see the pass.
module cmb_cover_context
  import cmb_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 planned,
  input logic                 hammer,
  input logic [          7:0] hammer_count,
  input logic                 masked_arrival,
  input logic [NUM_TYPES-1:0] counted,
  input intra_e               intra,
  input logic                 intra_invert,
  input logic                 signature
);
  // Types that would take part but for the element's byte-mask flag
  logic [NUM_TYPES-1:0] mask_sat_out;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      mask_sat_out[t] = masked_arrival && counted[t]
          && elem_takes_part(t, intra, intra_invert, 1'b0, signature)
          && !elem_takes_part(t, intra, intra_invert, 1'b1, signature);
    end
  end

  c_hammer_count_0 :
  cover property (@(posedge clk) disable iff (!rst_n) planned && hammer && hammer_count == 8'd0);
  c_hammer_count_3 :
  cover property (@(posedge clk) disable iff (!rst_n) planned && hammer && hammer_count == 8'd3);

  c_mask_sat_out_buf :
  cover property (@(posedge clk) disable iff (!rst_n) mask_sat_out[TYPE_BUF]);
  c_mask_sat_out_tb :
  cover property (@(posedge clk) disable iff (!rst_n) mask_sat_out[TYPE_TB]);
endmodule

bind cmb_seq_walker cmb_cover_context u_cover (
  .clk         (clk),
  .rst_n       (rst_n),
  .planned     (push && plan_march),
  .hammer      ((op_used & {work_elem.ops[7].hammer, work_elem.ops[6].hammer,
                            work_elem.ops[5].hammer, work_elem.ops[4].hammer,
                            work_elem.ops[3].hammer, work_elem.ops[2].hammer,
                            work_elem.ops[1].hammer, work_elem.ops[0].hammer}) != '0),
  .hammer_count(work_elem.hammer_count),
  .masked_arrival(!launch && !prefetching && arrival.kind == KIND_MARCH && fresh_mask
                  && ((walk_state == WALK_WAIT && elem_valid) || walk_state == WALK_REPLAY)),
  .counted     (present & in_count),
  .intra       (arrival.intra),
  .intra_invert(arrival.intra_invert),
  .signature   (arrival.signature)
);

// Refused commands and errors
module cmb_cover_regs (
  input logic clk,
  input logic rst_n,
  input logic prog_err,
  input logic budget_err,
  input logic not_ready,
  input logic command_err,
  input logic start_busy
);
  c_error_program :
  cover property (@(posedge clk) disable iff (!rst_n) prog_err);
  c_error_budget :
  cover property (@(posedge clk) disable iff (!rst_n) budget_err);
  c_error_not_ready :
  cover property (@(posedge clk) disable iff (!rst_n) not_ready);
  c_error_command :
  cover property (@(posedge clk) disable iff (!rst_n) command_err);
  c_start_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) start_busy);
endmodule

bind cmb_regs cmb_cover_regs u_cover (
  .clk        (clk),
  .rst_n      (rst_n),
  .prog_err   (ctrl.prog_err),
  .budget_err (ctrl.budget_err),
  .not_ready  (access_start && error_event[ERR_NOT_READY]),
  .command_err(access_start && error_event[ERR_CMD]),
  .start_busy (access_start && access_write && target == REG_CTRL && command_valid
               && command[CMD_START] && busy_view)
);

// REGACC captures
module cmb_cover_tap (
  input logic tck,
  input logic trst_n,
  input logic capture_pending,
  input logic capture_not_done
);
  c_regacc_pending :
  cover property (@(posedge tck) disable iff (!trst_n) capture_pending);
  c_regacc_not_done :
  cover property (@(posedge tck) disable iff (!trst_n) capture_not_done);
endmodule

bind cmb_tap cmb_cover_tap u_cover (
  .tck             (tck),
  .trst_n          (trst_n),
  .capture_pending (state == CAPTURE_DR && select_regacc && capture_word.code == JST_PENDING),
  .capture_not_done(state == CAPTURE_DR && select_regacc && capture_word.code == JST_NONE)
);

// APB transfer that waits in the first cycles after reset
module cmb_cover_apb (
  input logic clk,
  input logic rst_n,
  input logic waiting
);
  logic [1:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != '1) since_reset <= since_reset + 2'd1;
  end

  c_apb_wait_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && since_reset != '1);
endmodule

bind cmb_apb_slave cmb_cover_apb u_cover (
  .clk    (clk),
  .rst_n  (rst_n),
  .waiting(psel && penable && !pready)
);

// Log modes, log full and CONTINUE
module cmb_cover_diag_log
  import cmb_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input diag_mode_e mode,
  input diag_mode_e start_mode,
  input logic       start,
  input logic       push,
  input logic       full_event,
  input logic       resume
);
  c_log_go_no_go :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_mode == DIAG_GONOGO);
  c_log_first_fail :
  cover property (@(posedge clk) disable iff (!rst_n) push && mode == DIAG_FIRST_FAIL);
  c_log_full_log :
  cover property (@(posedge clk) disable iff (!rst_n) push && mode == DIAG_FULL_LOG);
  c_log_full :
  cover property (@(posedge clk) disable iff (!rst_n) full_event);
  c_log_continue :
  cover property (@(posedge clk) disable iff (!rst_n) resume);
endmodule

bind cmb_diag_log cmb_cover_diag_log u_cover (
  .clk       (clk),
  .rst_n     (rst_n),
  .mode      (mode),
  .start_mode(host.diag_mode),
  .start     (host.start),
  .push      (push),
  .full_event(full_event),
  .resume    (full && resume)
);

// Faults that the tests placed in the memories of a session that ended without ABORT:
// every fault kind on every type, and each intra-word class that a program targets
module cmb_cover_faults
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input logic                      done_pulse,
  input logic                      aborted,
  input logic [  NUM_MEMS-1:0]     mem_enable,
  input logic [NUM_MEMS-1:0][15:0] fault_kinds,
  input logic [NUM_MEMS-1:0][15:0] word_classes
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned NC = NUM_COLLARS;

  logic session_end;
  assign session_end = done_pulse && !aborted;

  // Memories enabled in the session that hold a fault of each kind, and of each class
  logic [15:0][NUM_MEMS-1:0] with_kind;
  logic [15:0][NUM_MEMS-1:0] with_class;
  for (genvar k = 0; k < 16; k++) begin : g_kind
    for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
      assign with_kind[k][m]  = mem_enable[m] && fault_kinds[m][k];
      assign with_class[k][m] = mem_enable[m] && word_classes[m][k];
    end
  end

  function automatic logic [NUM_MEMS-1:0] mems_of_type(input int unsigned type_id);
    logic [NUM_MEMS-1:0] result = '0;
    for (int m = 0; m < NUM_MEMS; m++) result[m] = mem_type(m / NC, m % NC) == type_id;
    return result;
  endfunction

  // Kind numbers as in the model's fault list
`define CMB_COVER_FAULTS(NAME, TYPE_ID) \
  if (mems_of_type(TYPE_ID) != '0) begin : g_``NAME \
    localparam logic [NUM_MEMS-1:0] MEMS = mems_of_type(TYPE_ID); \
    c_fault_stuck_at_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[0] & MEMS) != '0); \
    c_fault_transition_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[1] & MEMS) != '0); \
    c_fault_addr_none_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[2] & MEMS) != '0); \
    c_fault_addr_multi_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[3] & MEMS) != '0); \
    c_fault_addr_alias_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[4] & MEMS) != '0); \
    c_fault_state_cpl_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[5] & MEMS) != '0); \
    c_fault_idem_cpl_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[6] & MEMS) != '0); \
    c_fault_disturb_cpl_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[7] & MEMS) != '0); \
    c_fault_read_disturb_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[8] & MEMS) != '0); \
    c_fault_retention_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[9] & MEMS) != '0); \
    c_fault_cr_state_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[10] & MEMS) != '0); \
    c_fault_cr_disturb_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[11] & MEMS) != '0); \
    c_fault_c_state_``NAME : cover property (@(posedge clk) disable iff (!rst_n) \
        session_end && (with_kind[12] & MEMS) != '0); \
  end

  `CMB_COVER_FAULTS(spad, TYPE_SPAD)
  `CMB_COVER_FAULTS(cache, TYPE_CACHE)
  `CMB_COVER_FAULTS(buf, TYPE_BUF)
  `CMB_COVER_FAULTS(fifo, TYPE_FIFO)
  `CMB_COVER_FAULTS(rf, TYPE_RF)
  `CMB_COVER_FAULTS(ta, TYPE_TA)
  `CMB_COVER_FAULTS(tb, TYPE_TB)
  `CMB_COVER_FAULTS(tc, TYPE_TC)
  `CMB_COVER_FAULTS(td, TYPE_TD)
`undef CMB_COVER_FAULTS

  // Class numbers as in the model's intra-word fault list. No ROM program targets rCFid.
`define CMB_COVER_CLASS(NAME, CLASS) \
  c_word_``NAME : cover property (@(posedge clk) disable iff (!rst_n) session_end && with_class[CLASS] != '0);

  `CMB_COVER_CLASS(saf, 0)
  `CMB_COVER_CLASS(tf, 1)
  `CMB_COVER_CLASS(cfin, 2)
  `CMB_COVER_CLASS(ucfst, 3)
  `CMB_COVER_CLASS(ucfid, 4)
  `CMB_COVER_CLASS(ucfdst, 5)
  `CMB_COVER_CLASS(rcfst, 6)
  `CMB_COVER_CLASS(rcfdst, 8)
  `CMB_COVER_CLASS(crcfst, 9)
  `CMB_COVER_CLASS(crcfdst, 10)
  `CMB_COVER_CLASS(ccfst, 11)
`undef CMB_COVER_CLASS

endmodule

bind tb_top cmb_cover_faults u_cover_faults (
  .clk         (clk),
  .rst_n       (dut.sys_rst_n),
  .done_pulse  (dut.ctrl.done_pulse),
  .aborted     (dut.ctrl.aborted),
  .mem_enable  (dut.ctrl.mem_enable),
  .fault_kinds (session_fault_kinds),
  .word_classes(session_word_classes)
);

// Request and grant of one collar
module cmb_cover_grant (
    input logic clk,
    input logic rst_n,
    input logic test_en,
    input logic infield,
    input logic mem_grant,
    input logic mem_req,
    input logic test_mode,
    input logic grant_timeout,
    input logic grant_lost
);

  c_grant_stale_wait :
  cover property (@(posedge clk) disable iff (!rst_n) test_en && infield && mem_grant && !mem_req && !test_mode);
  c_grant_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(grant_timeout));
  c_grant_lost :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(grant_lost));

endmodule

bind cmb_grant_ctl cmb_cover_grant u_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .test_en      (test_en),
  .infield      (infield),
  .mem_grant    (mem_grant),
  .mem_req      (mem_req),
  .test_mode    (test_mode),
  .grant_timeout(grant_timeout),
  .grant_lost   (grant_lost)
);

// Period timer: an expiry that starts a run and one that is an overrun
module cmb_cover_timer (
    input logic clk,
    input logic rst_n,
    input logic expiry,
    input logic idle
);

  c_timer_run :
  cover property (@(posedge clk) disable iff (!rst_n) expiry && idle);
  c_timer_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) expiry && !idle);

endmodule

bind cmb_period_timer cmb_cover_timer u_cover (
  .clk   (clk),
  .rst_n (rst_n),
  .expiry(expiry),
  .idle  (idle)
);
