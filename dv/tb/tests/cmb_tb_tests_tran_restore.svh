// Transparent ABORT and restore by pattern on tb_tran: plan, pin record and restore checks

// Passes of one memory's op stream, planned from the program's elements
typedef struct {
  int elem;
  int iteration;
  int first;
  int ops;
  bit write;
  bit down;
  bit rest_zero;
  bit last_zero;
} restore_pass_t;

elem_t         restore_program [$];
restore_pass_t restore_passes [NUM_MEMS][$];

// Ops at the pins from the edge after the ABORT on
typedef struct {
  bit              write;
  int              addr;
  bit [DATA_W-1:0] data;
  longint          at;
} restore_op_t;

restore_op_t restore_seen [NUM_MEMS][$];

always @(posedge clk) begin
  if (rst_n && tran_watch) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (monitor_released[m] && mem_test[m] === 1'b1 &&
          (mem_rd_en[m] === 1'b1 || mem_wr_en[m] === 1'b1)) begin
        restore_op_t op;
        op.write = mem_wr_en[m] === 1'b1;
        op.addr  = int'(op.write ? mem_wr_addr[m] : mem_rd_addr[m]);
        op.data  = mem_wr_data[m];
        op.at    = cycle;
        restore_seen[m].push_back(op);
      end
    end
  end
end

// Program elements
function automatic elem_t restore_elem(input order_e order, input bg_set_e set, input int index,
                                       input intra_e intra, input int count, input op_t op0,
                                       input op_t op1 = '0, input op_t op2 = '0,
                                       input op_t op3 = '0, input op_t op4 = '0);
  elem_t elem;
  elem       = march_elem(order, WALK_FAST_COL, 1'b0, set, index, count, op0, op1, op2, op3, op4);
  elem.intra = intra;
  return elem;
endfunction

// either(r P, w not D, r not D, w D, r D) on set 4, loop index 1, ceil(log2 B) + 1 iterations
function automatic elem_t restore_ucf_loop();
  elem_t elem;
  elem = restore_elem(ORDER_EITHER, BG_UCFST, 1, INTRA_UNRESTRICTED, 5, op_r(SRC_P), op_w(SRC_ND),
                      op_r(SRC_ND), op_w(SRC_D), op_r(SRC_D));
  elem.bg_mode    = BGM_LOOP;
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_mode  = LOOP_LOG2B;
  elem.loop_count = 8'd1;
  return elem;
endfunction

// Select 14 as the specification lists it, for the plan only
function automatic void restore_select14();
  restore_program.delete();
  restore_program.push_back(tran_sig(ORDER_UP));
  restore_program.push_back(tran_sig(ORDER_DOWN));
  restore_program.push_back(tran_march(ORDER_UP, 3, op_r(SRC_D), op_w(SRC_ND), op_r(SRC_ND)));
  restore_program.push_back(tran_march(ORDER_UP, 3, op_r(SRC_ND), op_w(SRC_D), op_r(SRC_D)));
  restore_program.push_back(tran_march(ORDER_DOWN, 2, op_r(SRC_D), op_w(SRC_ND)));
  restore_program.push_back(tran_march(ORDER_DOWN, 2, op_r(SRC_ND), op_w(SRC_D)));
  restore_program.push_back(tran_march(ORDER_EITHER, 1, op_r(SRC_D)));
  restore_program.push_back(restore_ucf_loop());
  restore_program.push_back(end_elem());
endfunction

// A user program goes to the program RAM image as well
function automatic void restore_user(input elem_t elems [$]);
  program_clear();
  restore_program = elems;
  foreach (elems[e]) program_add(elems[e]);
endfunction

// Whether a pattern is all zero at a width
function automatic bit restore_zero(input bg_set_e set, input int level, input bit inverse,
                                    input int width);
  if (inverse) return 1'b0;
  case (set)
    BG_SOLID:               return 1'b1;
    BG_UCFST, BG_UCFDST:    return level == 0 || level > $clog2(width);
    BG_RCFST:               return level == 0 || level > 1;
    BG_CRCFST, BG_CRCFDST:  return level == 0 || level > 3;
    BG_CCFST:               return level == 0 || level > width;
    default:                return 1'b0;
  endcase
endfunction

// Take-part rule of a transparent run, by the type's organization
function automatic bit restore_takes_part(input int mem, input elem_t elem);
  org_e org;
  bit   excluded;
  if (elem.signature) return 1'b1;
  org = MEM_TYPES[type_of(mem)].org;
  case (elem.intra)
    INTRA_UNRESTRICTED: excluded = org == ORG_SUBARRAY;
    INTRA_RESTRICTED:   excluded = org != ORG_ADJACENT;
    default:            excluded = 1'b0;
  endcase
  return elem.intra_invert ? excluded : !excluded;
endfunction

function automatic int restore_count(input int mem, input elem_t elem);
  int width;
  width = int'(MEM_TYPES[type_of(mem)].width);
  case (elem.loop_mode)
    LOOP_LOG2B: return $clog2(width) + int'(elem.loop_count);
    LOOP_B:     return width + int'(elem.loop_count);
    default:    return int'(elem.loop_count);
  endcase
endfunction

function automatic void restore_plan_pass(input int mem, input int index, input int iteration,
                                          inout int op, inout bit zero);
  elem_t         elem;
  restore_pass_t pass;
  int            level;
  int            width;
  int            depth;
  src_e          source;
  elem = restore_program[index];
  if (elem.kind != KIND_MARCH || !restore_takes_part(mem, elem)) return;
  width = int'(MEM_TYPES[type_of(mem)].width);
  depth = int'(MEM_TYPES[type_of(mem)].depth);
  level = int'(elem.bg_index) + (elem.bg_mode == BGM_LOOP ? iteration : 0);
  pass.elem      = index;
  pass.iteration = iteration;
  pass.first     = op;
  pass.ops       = int'(elem.op_count);
  pass.write     = 1'b0;
  pass.down      = elem.order == ORDER_DOWN;
  pass.rest_zero = zero;
  pass.last_zero = zero;
  for (int k = 0; k < int'(elem.op_count); k++) begin
    if (!elem.ops[k].write) continue;
    pass.write = 1'b1;
    source     = elem.ops[k].src;
  end
  if (pass.write) begin
    if (source == SRC_P || source == SRC_NP) level = level > 0 ? level - 1 : 0;
    pass.last_zero = restore_zero(elem.bg_set, level, source == SRC_ND || source == SRC_NP, width);
    zero = pass.last_zero;
  end
  op += pass.ops * depth;
  restore_passes[mem].push_back(pass);
endfunction

// One loop level at most; a memory runs its own count of iterations
function automatic void restore_plan(input int mem, input string what);
  int op;
  bit zero;
  int e;
  restore_passes[mem].delete();
  op   = 0;
  zero = 1'b1;
  e    = 0;
  while (e < restore_program.size() && restore_program[e].kind != KIND_END) begin
    if (restore_program[e].kind == KIND_MARCH && restore_program[e].loop_begin) begin
      int last;
      int count;
      last  = e;
      count = restore_count(mem, restore_program[e]);
      while (last < restore_program.size() - 1 &&
             !(restore_program[last].kind == KIND_MARCH && restore_program[last].loop_end)) begin
        last++;
      end
      for (int i = 0; i < count; i++) begin
        for (int k = e; k <= last; k++) restore_plan_pass(mem, k, i, op, zero);
      end
      e = last + 1;
    end else begin
      restore_plan_pass(mem, e, 0, op, zero);
      e++;
    end
  end
  if (op != cmb_model_op_count(mem)) begin
    fail($sformatf("%s: mem %0d planned %0d ops from the program, the model predicts %0d", what,
                   mem, op, cmb_model_op_count(mem)));
  end
endfunction

// Pass of the plan that holds an op, -1 past the end
function automatic int restore_pass_of(input int mem, input int index);
  int depth;
  depth = int'(MEM_TYPES[type_of(mem)].depth);
  for (int p = 0; p < restore_passes[mem].size(); p++) begin
    if (index >= restore_passes[mem][p].first &&
        index < restore_passes[mem][p].first + restore_passes[mem][p].ops * depth) begin
      return p;
    end
  end
  return -1;
endfunction

// First op of a pass of the plan, by element and iteration
function automatic int restore_first(input int mem, input int elem, input int iteration = 0);
  for (int p = 0; p < restore_passes[mem].size(); p++) begin
    if (restore_passes[mem][p].elem == elem && restore_passes[mem][p].iteration == iteration) begin
      return restore_passes[mem][p].first;
    end
  end
  fail($sformatf("mem %0d runs no pass of element %0d in iteration %0d", mem, elem, iteration));
  return 0;
endfunction

// First op of a step of a pass
function automatic int restore_step(input int mem, input int elem, input int step,
                                    input int iteration = 0);
  int first;
  first = restore_first(mem, elem, iteration);
  return first + step * restore_passes[mem][restore_pass_of(mem, first)].ops;
endfunction

// Ops a memory issues before a given element, by the plan
function automatic int restore_ops_before(input int mem, input int elem);
  for (int p = 0; p < restore_passes[mem].size(); p++) begin
    if (restore_passes[mem][p].elem >= elem) return restore_passes[mem][p].first;
  end
  return op_expected[mem];
endfunction

function automatic string restore_where(input int mem, input int seen);
  int p;
  int depth;
  int offset;
  if (seen == 0) return "before its first op";
  p = restore_pass_of(mem, seen - 1);
  if (p < 0) return "after its last op";
  depth  = int'(MEM_TYPES[type_of(mem)].depth);
  offset = seen - 1 - restore_passes[mem][p].first;
  return $sformatf("element %0d iteration %0d step %0d op %0d of %0d",
                   restore_passes[mem][p].elem, restore_passes[mem][p].iteration,
                   offset / restore_passes[mem][p].ops, offset % restore_passes[mem][p].ops,
                   restore_passes[mem][p].ops);
endfunction

// Where a context may stop after a memory's first stop ops, and what its words hold then:
// whether a restore is needed, its order, and whether that order is left open because
// the memory stands between passes, where its context's pass is not known here
function automatic bit restore_stand(input int mem, input int stop, output bit need,
                                     output bit down, output bit either);
  int            p;
  int            depth;
  int            offset;
  int            steps;
  restore_pass_t pass;
  need   = 1'b0;
  down   = 1'b0;
  either = 1'b1;
  if (stop == 0) return 1'b1;
  p = restore_pass_of(mem, stop - 1);
  if (p < 0) return 1'b0;
  pass   = restore_passes[mem][p];
  depth  = int'(MEM_TYPES[type_of(mem)].depth);
  offset = stop - pass.first;
  steps  = offset / pass.ops;
  if (!pass.write) begin
    need = !pass.rest_zero;
    return 1'b1;
  end
  if (offset % pass.ops != 0) return 1'b0;
  need = !pass.last_zero || (steps < depth && !pass.rest_zero);
  if (steps < depth) begin
    either = 1'b0;
    down   = pass.down;
  end
  return 1'b1;
endfunction

// Logical address of step s of an up pass, fast column, no complement
function automatic int restore_addr(input int mem, input int step);
  int mux;
  mux = int'(MEM_TYPES[type_of(mem)].mux);
  return cmb_model_address(int'(type_of(mem)), step / mux, step % mux);
endfunction

// The pins after a stop: a read and a write of every word in the order given, the write
// exactly G cycles after the read and driving the start content
function automatic string restore_pass_fault(input int mem, input int from, input bit down,
                                             input bit check_data);
  int              depth;
  int              gap;
  bit [DATA_W-1:0] mask;
  depth = int'(MEM_TYPES[type_of(mem)].depth);
  gap   = tran_gap(mem);
  mask  = (DATA_W'(1) << MEM_TYPES[type_of(mem)].width) - 1;
  if (restore_seen[mem].size() - from != 2 * depth) begin
    return $sformatf("%0d restore ops, expected %0d", restore_seen[mem].size() - from, 2 * depth);
  end
  for (int s = 0; s < depth; s++) begin
    restore_op_t     read;
    restore_op_t     write;
    int              addr;
    bit [DATA_W-1:0] word;
    addr  = restore_addr(mem, down ? depth - 1 - s : s);
    read  = restore_seen[mem][from + 2 * s];
    write = restore_seen[mem][from + 2 * s + 1];
    if (read.write || read.addr != addr || !write.write || write.addr != addr) begin
      return $sformatf("restore step %0d: %s at %0h then %s at %0h, expected a read and a write at %0h",
                       s, tran_text(read.write, "write", "read"), read.addr,
                       tran_text(write.write, "write", "read"), write.addr, addr);
    end
    if (write.at - read.at - 1 != gap) begin
      return $sformatf("restore step %0d: %0d idle cycles between the read and the write, G is %0d",
                       s, write.at - read.at - 1, gap);
    end
    void'(cmb_model_get_word(mem, addr, word));
    if (check_data && (write.data & mask) != (word & mask)) begin
      return $sformatf("restore step %0d: write of %h at %0h, the start content is %h", s,
                       write.data & mask, addr, word & mask);
    end
  end
  return "";
endfunction

// Whether the model has any word of a memory away from solid D after its first ops
function automatic bit restore_model_need(input int mem, input int ops);
  bit [DATA_W-1:0] pattern;
  bit [DATA_W-1:0] mask;
  mask = (DATA_W'(1) << MEM_TYPES[type_of(mem)].width) - 1;
  for (int addr = 0; addr < int'(MEM_TYPES[type_of(mem)].depth); addr++) begin
    if (cmb_model_held_pattern(mem, ops, addr, pattern) != 0) begin
      fail($sformatf("mem %0d: the model gives no held pattern at word %0d", mem, addr));
    end
    if ((pattern & mask) != '0) return 1'b1;
  end
  return 1'b0;
endfunction

// Ops after the ABORT on one SRAM: the model's next ops up to the end of a step, then one
// restore pass or nothing, as the words' patterns require. The pins lag the context, so the
// step that the context finishes can be the one after the step seen at the ABORT's edge.
function automatic void restore_check(input int mem, input bit faulty, input string what);
  int    seen;
  int    ops;
  string fault;
  string tried;
  bit    found;
  seen  = tran_abort_seen[mem];
  ops   = restore_seen[mem].size();
  found = 1'b0;
  tried = "";
  for (int k = 0; k <= ops && k <= 2 * MAX_OPS && !found; k++) begin
    bit need;
    bit down;
    bit either;
    if (k > 0) begin
      int              write;
      int              addr;
      bit [DATA_W-1:0] data;
      bit [31:0]       mask;
      restore_op_t     op;
      if (seen + k - 1 >= op_expected[mem]) break;
      op = restore_seen[mem][k - 1];
      cmb_model_get_op(mem, seen + k - 1, write, addr, data, mask);
      if (op.write != (write != 0) || op.addr != addr || (op.write && op.data != data)) break;
    end
    if (!restore_stand(mem, seen + k, need, down, either)) continue;
    if (!need) begin
      fault = ops == k ? "" : $sformatf("%0d restore ops with every word at solid D", ops - k);
    end else begin
      fault = restore_pass_fault(mem, k, down, !faulty);
      if (fault != "" && either) fault = restore_pass_fault(mem, k, !down, !faulty);
    end
    if (fault == "" && need != restore_model_need(mem, seen + k)) begin
      fail($sformatf("%s: mem %0d after %0d ops: the plan %s a restore, the model's held patterns %s",
                     what, mem, seen + k, tran_text(need, "needs", "needs no"),
                     tran_text(need, "are all zero", "are not")));
    end
    if (fault == "") begin
      found = 1'b1;
      $display("%s: mem %0d stopped %s, %0d ops to end its step, %s", what, mem,
               restore_where(mem, seen + k), k, tran_text(need, "restored", "no restore"));
    end else begin
      tried = {tried, $sformatf(" [%0d: %s]", k, fault)};
    end
  end
  if (!found) begin
    fail($sformatf("%s: mem %0d at op %0d (%s) at the ABORT, %0d ops after it fit no stop:%s",
                   what, mem, seen, restore_where(mem, seen), ops, tried));
  end
endfunction

// Run set-up: model prediction, plan, grants as set by the caller, START
task automatic restore_start(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                             input diag_mode_e mode, input logic [NUM_MEMS-1:0] faulty,
                             input string what);
  predict_and_arm(enables, faulty != '0);
  for (int m = 0; m < NUM_MEMS; m++) begin
    restore_passes[m].delete();
    restore_seen[m].delete();
    if (enables[m] && tran_srams()[m]) restore_plan(m, what);
  end
  monitor_exact_gaps = faulty == '0;
  grant_arm();
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, tran_mode(mode));
  tran_clear();
  diag_forget();
  for (int m = 0; m < NUM_MEMS; m++) tran_fail_issue[m].delete();
  tran_abort_cycle      = -1;
  tran_abort_taken      = 1'b0;
  tran_release_on_abort = enables & tran_srams();
  monitor_released      = '0;
  budget_peak           = 0;
  reg_write(REG_CTRL, CMD_START);
endtask

// Edges from a host call to the edge at which its CTRL write is accepted
// (measured on the APB, and taken again from every ABORT)
int restore_lag = 7;

task automatic restore_command_at(input longint at, input logic [31:0] command);
  longint called;
  while (cycle < at - restore_lag) @(posedge clk);
  called = cycle;
  reg_write(REG_CTRL, command);
  if (command == CMD_ABORT && tran_abort_cycle >= 0 && tran_abort_cycle - called != restore_lag) begin
    $display("ABORT accepted %0d edges after the call, %0d expected", tran_abort_cycle - called,
             restore_lag);
    restore_lag = int'(tran_abort_cycle - called);
  end
endtask

task automatic restore_wait_first(input int mem, input string what);
  longint waited;
  waited = 0;
  while (first_op_cycle[mem] < 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (first_op_cycle[mem] < 0) fail($sformatf("%s: mem %0d issued no op", what, mem));
endtask

// The op counts at the ABORT's edge are taken at the falling edge after it
task automatic restore_taken(input string what);
  repeat (2) @(negedge clk);
  if (!tran_abort_taken) fail($sformatf("%s: no ABORT seen at the APB", what));
endtask

// ABORT in the cycle in which the trigger has issued exactly target ops, extra cycles after
// the last of them; with pause_first a PAUSE goes there instead and the ABORT follows it
task automatic restore_abort_at(input int trigger, input int target, input int extra,
                                input bit pause_first, input string what);
  longint at;
  restore_wait_first(trigger, what);
  at = first_op_cycle[trigger] + tran_issue_offset(trigger, target - 1) + extra;
  if (pause_first) begin
    logic [31:0] status;
    restore_command_at(at, CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 2);
    repeat (20) @(posedge clk);
    reg_write(REG_CTRL, CMD_ABORT);
  end else begin
    restore_command_at(at, CMD_ABORT);
  end
  restore_taken(what);
  if (!pause_first && tran_abort_seen[trigger] != target) begin
    fail($sformatf("%s: ABORT found mem %0d at op %0d (%s), aimed at op %0d (%s)", what, trigger,
                   tran_abort_seen[trigger], restore_where(trigger, tran_abort_seen[trigger]),
                   target, restore_where(trigger, target)));
  end
endtask

// ABORT once every SRAM waits in the delay before element after, optionally after PAUSE
task automatic restore_abort_in_delay(input int after, input bit pause_first, input string what);
  bit in_delay;
  in_delay = 1'b0;
  for (int tries = 0; tries < 20000 && !in_delay; tries++) begin
    @(posedge clk);
    in_delay = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (tran_srams()[m] && op_seen[m] != restore_ops_before(m, after)) in_delay = 1'b0;
    end
  end
  if (!in_delay) fail({what, ": the SRAMs never waited in the delay together"});
  repeat (100) @(posedge clk);
  if (pause_first) begin
    logic [31:0] status;
    reg_write(REG_CTRL, CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 2);
  end
  reg_write(REG_CTRL, CMD_ABORT);
  restore_taken(what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (tran_srams()[m] && tran_abort_seen[m] != restore_ops_before(m, after)) begin
      fail($sformatf("%s: mem %0d stood %s at the ABORT, not in the delay", what, m,
                     restore_where(m, tran_abort_seen[m])));
    end
  end
endtask

// DONE with ABORTED within the restore's bound, then results, records, the pins after the
// ABORT and the content of every SRAM
task automatic restore_finish(input logic [NUM_MEMS-1:0] enables,
                              input logic [NUM_MEMS-1:0] faulty, input string what);
  logic [31:0] status;
  longint      bound;
  longint      elapsed;
  bound = tran_restore_bound(enables);
  wait_status(ST_DONE, 1'b1, bound + 10, status, 2);
  elapsed = cycle - tran_abort_cycle;
  $display("%s: ABORT at cycle %0d, DONE %0d cycles later, bound %0d", what, tran_abort_cycle,
           elapsed, bound);
  if (!tran_abort_taken) fail($sformatf("%s: no ABORT seen at the pins", what));
  if (elapsed > bound + 10) fail($sformatf("%s: DONE %0d cycles after ABORT, bound %0d", what, elapsed, bound));
  if (status[ST_ABORTED] !== 1'b1 || status[ST_PASS] !== 1'b0) begin
    fail($sformatf("%s: STATUS %h after ABORT", what, status));
  end
  if (mem_req !== '0) fail($sformatf("%s: requests %b after DONE", what, mem_req));

  diag_drain_now(what);
  monitor_released = '0;
  check_results(enables, 1'b1, what);
  tran_abort_records(enables, what);
  reg_expect(REG_LOG_STATUS, 32'h0, 32'h3F, {what, ": LOG_STATUS.COUNT"});
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS"});
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m] && tran_srams()[m]) restore_check(m, faulty[m], what);
  end
  content_check(enables & ~faulty, enables & faulty, what);
  monitor_exact_gaps = 1'b0;
  tran_clear();
  reg_write(REG_CTRL, CMD_CONTINUE);
endtask

`include "tests/cmb_tb_tests_tran_restore_cases.svh"
