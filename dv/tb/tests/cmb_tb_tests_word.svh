// Word-oriented ROM programs: op streams, ops per word, organization rules, faults, issue efficiency

function automatic string rom_name(input int prog_sel);
  case (prog_sel)
    1:       return "MATS+";
    2:       return "March C-";
    3:       return "March LR";
    4:       return "March LR uCFdst";
    5:       return "March C- uCFst";
    6:       return "March C- rCFst";
    7:       return "March C- crCFst";
    8:       return "March C- cCFst";
    9:       return "March LR crCFdst";
    default: return $sformatf("select %0d", prog_sel);
  endcase
endfunction

function automatic string org_name(input org_e org);
  case (org)
    ORG_ADJACENT:    return "adjacent";
    ORG_INTERLEAVED: return "interleaved";
    default:         return "sub-array";
  endcase
endfunction

// Ops per word from the general column of the specification's table
function automatic int spec_ops_per_word(input int prog_sel, input int width, input org_e org);
  int levels;
  levels = $clog2(width);
  case (prog_sel)
    1:       return 5;
    2:       return 10;
    3:       return 14;
    4:       return org == ORG_SUBARRAY ? 16 : 16 + 7 * levels;
    5:       return org == ORG_SUBARRAY ? 10 : 10 + 4 * levels;
    6:       return org == ORG_ADJACENT ? 14 : 10;
    7:       return org == ORG_ADJACENT ? 22 : 10;
    8:       return org == ORG_SUBARRAY ? 10 : 10 + 4 * width;
    9:       return org == ORG_ADJACENT ? 37 : 16;
    11:      return 34;
    default: return 0;
  endcase
endfunction

// The formula against the specification's columns for spad, cache, buf, fifo, rf and B = 4, 8, 16
function automatic void check_ops_table();
  int table_values [9][8] = '{
    '{5, 5, 5, 5, 5, 5, 5, 5},
    '{10, 10, 10, 10, 10, 10, 10, 10},
    '{14, 14, 14, 14, 14, 14, 14, 14},
    '{72, 58, 65, 16, 72, 30, 37, 44},
    '{42, 34, 38, 10, 42, 18, 22, 26},
    '{10, 10, 10, 10, 14, 14, 14, 14},
    '{10, 10, 10, 10, 22, 22, 22, 22},
    '{586, 266, 522, 10, 1034, 26, 42, 74},
    '{16, 16, 16, 16, 37, 37, 37, 37}};
  int   widths [8] = '{144, 64, 128, 72, 256, 4, 8, 16};
  org_e orgs [8] = '{ORG_INTERLEAVED, ORG_INTERLEAVED, ORG_INTERLEAVED, ORG_SUBARRAY, ORG_ADJACENT,
                     ORG_ADJACENT, ORG_ADJACENT, ORG_ADJACENT};
  for (int s = 1; s <= 9; s++) begin
    for (int c = 0; c < 8; c++) begin
      if (spec_ops_per_word(s, widths[c], orgs[c]) != table_values[s-1][c]) begin
        fail($sformatf("ops per word of select %0d at B=%0d: formula %0d, table %0d", s, widths[c],
                       spec_ops_per_word(s, widths[c], orgs[c]), table_values[s-1][c]));
      end
    end
  end
endfunction

// Comma-separated integers from a plusarg
function automatic void parse_list(input string text, ref int values[$]);
  string rest;
  rest = text;
  values.delete();
  while (rest.len() > 0) begin
    int comma;
    comma = -1;
    for (int i = 0; i < rest.len(); i++) if (rest[i] == ",") begin comma = i; break; end
    if (comma < 0) begin
      values.push_back(rest.atoi());
      rest = "";
    end else begin
      values.push_back(rest.substr(0, comma - 1).atoi());
      rest = rest.substr(comma + 1, rest.len() - 1);
    end
  end
endfunction

function automatic void word_selects(ref int values[$]);
  string text;
  if (!$value$plusargs("SELECTS=%s", text)) text = "1,2,3,4,5,6,7,8,9";
  parse_list(text, values);
endfunction

// Ops per word of each memory, counted at the macro pins, against the specification
task automatic check_ops_per_word(input int prog_sel, input logic [NUM_MEMS-1:0] enables);
  for (int m = 0; m < NUM_MEMS; m++) begin
    mem_type_t mem_type;
    int        want;
    if (!enables[m]) continue;
    mem_type = MEM_TYPES[type_of(m)];
    want = spec_ops_per_word(prog_sel, int'(mem_type.width), mem_type.org);
    $display("FIGURE ops-per-word %s mem %0d (B=%0d, %s, %0d words): %0d ops, %0d per word, specification %0d",
             rom_name(prog_sel), m, mem_type.width, org_name(mem_type.org), mem_type.depth, op_seen[m],
             op_seen[m] / int'(mem_type.depth), want);
    if (op_seen[m] != want * int'(mem_type.depth)) begin
      fail($sformatf("%s: mem %0d issued %0d ops at its pins, specification %0d x %0d",
                     rom_name(prog_sel), m, op_seen[m], want, mem_type.depth));
    end
  end
endtask

// Every selected ROM program on every memory, op by op against the model
task automatic test_word_programs(input int seed);
  int selects[$];
  word_selects(selects);
  check_ops_table();
  power_up();
  apb.idle_max = 3;
  func_random  = 1'b1;
  foreach (selects[i]) begin
    model_setup(selects[i]);
    if (cmb_model_check_program() != 0) fail($sformatf("model refuses ROM select %0d", selects[i]));
    run_full(selects[i], ALL_MEMS, 1'b0, rom_name(selects[i]));
    check_ops_per_word(selects[i], ALL_MEMS);
  end
endtask

// Organization rules on a program with one element per class, plain and inverted
function automatic elem_t class_elem(input intra_e intra, input bit invert, input int count);
  elem_t            elem;
  logic [ELEM_W-1:0] bits;
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, count, op_r(SRC_D), op_w(SRC_D),
                    op_r(SRC_D), op_w(SRC_D), op_r(SRC_D));
  elem.intra = intra;
  bits = elem;
  bits[56] = invert;
  return elem_t'(bits);
endfunction

task automatic test_word_organization(input int seed);
  int per_word;
  int rom_selects[3] = '{4, 6, 9};
  power_up();
  apb.idle_max = 3;
  program_clear();
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(class_elem(INTRA_UNRESTRICTED, 1'b0, 2));
  program_add(class_elem(INTRA_RESTRICTED, 1'b0, 3));
  program_add(class_elem(INTRA_ALL, 1'b1, 1));
  program_add(class_elem(INTRA_UNRESTRICTED, 1'b1, 4));
  program_add(class_elem(INTRA_RESTRICTED, 1'b1, 5));
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("model refuses the class program");
  run_full(0, ALL_MEMS, 1'b0, "intra-word classes");

  // adjacent 1+2+3, interleaved 1+2+5, sub-array 1+4+5
  for (int m = 0; m < NUM_MEMS; m++) begin
    mem_type_t mem_type;
    mem_type = MEM_TYPES[type_of(m)];
    case (mem_type.org)
      ORG_ADJACENT:    per_word = 6;
      ORG_INTERLEAVED: per_word = 8;
      default:         per_word = 10;
    endcase
    $display("FIGURE intra-word classes mem %0d (%s): %0d ops per word, expected %0d", m,
             org_name(mem_type.org), op_seen[m] / int'(mem_type.depth), per_word);
    if (op_seen[m] != per_word * int'(mem_type.depth)) begin
      fail($sformatf("class program: mem %0d (%s) issued %0d ops, expected %0d per word", m,
                     org_name(mem_type.org), op_seen[m], per_word));
    end
  end

  // The same rules under the ROM programs that use classes 1 and 2 with invert
  foreach (rom_selects[i]) begin
    model_setup(rom_selects[i]);
    run_full(rom_selects[i], ALL_MEMS, 1'b0, rom_name(rom_selects[i]));
    check_ops_per_word(rom_selects[i], ALL_MEMS);
  end
endtask

// Classes a program is expected to catch on a type, from the model's fault simulation
function automatic void sample_classes(input int prog_sel, input org_e org, ref int classes[$]);
  bit unrestricted, restricted;
  classes = '{WC_SAF, WC_TF, WC_CFIN};
  unrestricted = org != ORG_SUBARRAY;
  restricted   = org == ORG_ADJACENT;
  case (prog_sel)
    1: classes = '{WC_SAF};
    4: if (unrestricted) classes = '{WC_UCFDST, WC_UCFID, WC_UCFST, WC_CFIN, WC_TF, WC_SAF, WC_RCFDST};
    5: if (unrestricted) classes = '{WC_UCFST, WC_RCFST, WC_SAF};
    6: if (restricted) classes = '{WC_RCFST, WC_TF};
    7: if (restricted) classes = '{WC_CRCFST, WC_RCFST};
    8: if (unrestricted) classes = '{WC_CCFST, WC_SAF};
    9: if (restricted) classes = '{WC_CRCFDST, WC_CRCFST};
    default: ;
  endcase
endfunction

// One fault from the model's intra-word list of a class, placed in the word at addr
task automatic add_word_fault(input int prog_sel, input int round, input int mem, input int fault_class,
                              input int addr);
  int type_id, number;
  int kind, bit_index, aggr_addr, aggr_bit, value, param;
  type_id = int'(type_of(mem));
  number = $urandom_range(cmb_model_word_fault_count(type_id, fault_class) - 1);
  if (cmb_model_word_fault(type_id, fault_class, number, addr, kind, bit_index, aggr_addr, aggr_bit, value,
                           param) != 0 ||
      cmb_model_add_fault(mem, kind, addr, bit_index, aggr_addr, aggr_bit, value, param) < 0) begin
    fail($sformatf("fault %0d of class %0d refused on mem %0d", number, fault_class, mem));
  end
  $display("%s round %0d: mem %0d class %0d fault %0d at %0h: kind %0d bit %0d aggressor bit %0d value %0d param %0d",
           rom_name(prog_sel), round, mem, fault_class, number, addr, kind, bit_index, aggr_bit, value, param);
endtask

// Sampled intra-word faults from the model's fault list, in the macro storage and the prediction
task automatic test_word_faults(input int seed);
  int selects[$];
  int rounds;
  word_selects(selects);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
  power_up();
  apb.idle_max = 2;
  foreach (selects[i]) begin
    for (int round = 0; round < rounds; round++) begin
      int failing;
      model_setup(selects[i]);
      for (int m = 0; m < NUM_MEMS; m++) begin
        int        classes[$];
        mem_type_t mem_type;
        int        addr;
        int        targeted;
        mem_type = MEM_TYPES[type_of(m)];
        sample_classes(selects[i], mem_type.org, classes);
        addr = $urandom_range(int'(mem_type.depth) - 1);
        targeted = classes[$urandom_range(classes.size() - 1)];
        add_word_fault(selects[i], round, m, targeted, addr);
        session_word_classes[m][targeted] = 1'b1;

        // a second fault of any class in another word, which the program may or may not catch
        add_word_fault(selects[i], round, m, $urandom_range(WC_CLASSES - 1),
                       (addr + 1 + $urandom_range(int'(mem_type.depth) - 2)) % int'(mem_type.depth));
      end
      run_full(selects[i], ALL_MEMS, 1'b1, $sformatf("%s faults round %0d", rom_name(selects[i]), round));

      // every memory holds a fault that its program targets, so the model must see it
      failing = 0;
      for (int m = 0; m < NUM_MEMS; m++) failing += cmb_model_fail(m) != 0;
      $display("%s round %0d: %0d of %0d memories fail in the model", rom_name(selects[i]), round,
               failing, NUM_MEMS);
      if (failing != NUM_MEMS) fail($sformatf("%s: a targeted fault escaped the model", rom_name(selects[i])));
    end
  end
endtask

// Issue efficiency: each selected program alone on every memory of 1,024 words and more (fill),
// on every chip type (gaps between passes) and, for the uCFdst word test, on each B=4 memory
task automatic test_word_efficiency(input int seed);
  int          selects[$];
  logic [31:0] word;
  longint      cycles;
  longint      ops;
  longint      gaps;
  word_selects(selects);
  power_up();
  foreach (selects[i]) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      int                  type_id;
      logic [NUM_MEMS-1:0] enables;
      bit                  deep;
      bit                  chip;
      type_id = int'(type_of(m));
      deep = MEM_TYPES[type_id].depth >= 1024;
      chip = type_id < int'(TYPE_TA);
      if (!chip && !(selects[i] == 4 && MEM_TYPES[type_id].width == 4)) continue;
      enables = '0;
      enables[m] = 1'b1;
      model_setup(selects[i]);
      run_full(selects[i], enables, 1'b0, $sformatf("%s on mem %0d alone", rom_name(selects[i]), m));
      reg_read(REG_CYCLES_LO, word);
      cycles = longint'(word);
      reg_read(REG_CYCLES_HI, word);
      cycles += longint'(word[7:0]) << 32;
      ops = cmb_model_ops_per_memory(type_id);
      gaps = last_op_cycle[m] - first_op_cycle[m] + 1 - ops;
      $display("FIGURE word-efficiency %s mem %0d (%0d x %0d): %0d cycles, %0d ops, fill %0d, %0d idle cycles between first and last op%s",
               rom_name(selects[i]), m, MEM_TYPES[type_id].depth, MEM_TYPES[type_id].width, cycles, ops,
               cycles - ops, gaps,
               deep ? (cycles - ops < 64 ? ", met" : ", MISSED (fill must be under 64)") : "");
      if (op_seen[m] != ops) fail($sformatf("mem %0d issued %0d ops, model %0d", m, op_seen[m], ops));
      if (deep && cycles - ops >= 64) begin
        fail($sformatf("%s on mem %0d: fill %0d cycles", rom_name(selects[i]), m, cycles - ops));
      end
      if (chip && gaps != 0) begin
        fail($sformatf("%s on mem %0d: %0d idle cycles between passes", rom_name(selects[i]), m, gaps));
      end
    end
  end
endtask
