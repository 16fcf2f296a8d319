// Op timing at the macro pins

// Counts the macro ops of one memory and returns the idle cycles between its op
// number first and the op after it
task automatic watch_gap(input int mem, input int first, output longint gap);
  int     ops;
  longint idle;
  ops  = 0;
  idle = 0;
  gap  = -1;
  while (ops <= first) begin
    @(posedge clk);
    if (mem_test[mem] === 1'b1 && (mem_wr_en[mem] === 1'b1 || mem_rd_en[mem] === 1'b1)) begin
      ops++;
      if (ops == first + 1) gap = idle;
      idle = 0;
    end else begin
      idle++;
    end
  end
endtask

// A retention delay between two passes: on each memory alone, the idle cycles
// between the last write of the first pass and the first read of the second
// equal the delay, delay_count << delay_shift
task automatic test_delay_gap(input int seed);
  int count;
  int shift;
  power_up();
  count = 20 + seed % 17;
  shift = 1 + seed % 3;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(delay_elem(count, shift));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  for (int m = 0; m < NUM_MEMS; m++) begin
    logic [NUM_MEMS-1:0] enables;
    longint              gap;
    int                  depth;
    depth      = int'(MEM_TYPES[type_of(m)].depth);
    enables    = '0;
    enables[m] = 1'b1;
    model_setup(0);
    fork
      run_full(0, enables, 1'b0, $sformatf("delay gap on mem %0d", m));
      watch_gap(m, depth, gap);
    join
    $display("mem %0d: %0d idle cycles between the passes for a delay of %0d << %0d", m, gap,
             count, shift);
    if (gap != longint'(count << shift)) begin
      fail($sformatf("mem %0d: %0d idle cycles around a delay of %0d", m, gap, count << shift));
    end
  end
endtask
