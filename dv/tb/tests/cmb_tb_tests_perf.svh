// Issue efficiency and scheduling figures

// Issue efficiency: March C- on one deep memory alone
task automatic test_issue_efficiency(input int seed);
  logic [31:0] word;
  longint      cycles;
  longint      ops;
  longint      allowed;
  power_up();
  for (int m = 0; m < NUM_MEMS; m++) begin
    int type_id;
    logic [NUM_MEMS-1:0] enables;
    type_id = int'(type_of(m));
    if (MEM_TYPES[type_id].depth < 1024) continue;
    enables = '0;
    enables[m] = 1'b1;
    model_setup(2);
    run_full(2, enables, 1'b0, $sformatf("March C- on mem %0d alone", m));
    reg_read(REG_CYCLES_LO, word);
    cycles = longint'(word);
    reg_read(REG_CYCLES_HI, word);
    cycles += longint'(word[7:0]) << 32;
    ops = cmb_model_ops_per_memory(type_id);
    allowed = ops + ops / 200 + 63;
    $display("FIGURE issue-efficiency mem %0d depth %0d: %0d cycles for %0d ops, fill %0d (%0.3f%% over ops), limit %0d: %s",
             m, MEM_TYPES[type_id].depth, cycles, ops, cycles - ops,
             100.0 * real'(cycles - ops) / real'(ops), allowed, cycles <= allowed ? "met" : "MISSED");
    if (cycles > allowed) fail($sformatf("issue efficiency missed on mem %0d", m));
  end
endtask

// Scheduling: measured cycles against the model's bound
task automatic test_scheduling(input int seed);
  string  budgets;
  int     budget_list [$];
  int     value;
  string  rest;
  longint cycles;
  longint bound;
  logic [31:0] word;
  if (!$value$plusargs("BUDGETS=%s", budgets)) budgets = "65535";
  power_up();
  rest = budgets;
  while (rest.len() > 0) begin
    int comma;
    comma = -1;
    for (int i = 0; i < rest.len(); i++) if (rest[i] == ",") begin comma = i; break; end
    if (comma < 0) begin
      budget_list.push_back(rest.atoi());
      rest = "";
    end else begin
      budget_list.push_back(rest.substr(0, comma - 1).atoi());
      rest = rest.substr(comma + 1, rest.len() - 1);
    end
  end
  foreach (budget_list[i]) begin
    value = budget_list[i];
    model_setup(2);
    run_full(2, ALL_MEMS, 1'b0, $sformatf("March C- at budget %0d", value), value);
    reg_read(REG_CYCLES_LO, word);
    cycles = longint'(word);
    reg_read(REG_CYCLES_HI, word);
    cycles += longint'(word[7:0]) << 32;
    bound = cmb_model_schedule_bound(value);
    $display("FIGURE scheduling budget %0d: %0d cycles, bound %0d, ratio %0.3f, peak weight %0d: %s",
             value, cycles, bound, real'(cycles) / real'(bound), budget_peak,
             real'(cycles) <= 1.15 * real'(bound) ? "met" : "MISSED (requirement is within 15%)");
    if (real'(cycles) > 1.15 * real'(bound)) begin
      fail($sformatf("scheduling at budget %0d is %0.3f of the bound", value,
                     real'(cycles) / real'(bound)));
    end
  end
endtask
