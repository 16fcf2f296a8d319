// ECC stages of the SRAM collar against the testbench's own SECDED decoder
module tb_collar_ecc;
  import cmb_pkg::*;

  localparam int unsigned LANES = 5;
  localparam int unsigned WATCHDOG = 400000;

  logic              clk;
  logic              rst_n;
  logic [LANES-1:0]  done;
  int                errors [LANES];
  int unsigned       cycles;

  // Every error of weight 1 to 4 in each codeword of ea, with random reads over both codewords
  tb_collar_ecc_lane #(
      .TYPE        (TYPE_EA),
      .SWEEP_WEIGHT(4),
      .RANDOM_READS(3000),
      .SATURATE    (1'b0)
  ) u_ea (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  // Weight 1 to 3 on eb's one codeword
  tb_collar_ecc_lane #(
      .TYPE        (TYPE_EB),
      .SWEEP_WEIGHT(3),
      .RANDOM_READS(2000),
      .SATURATE    (1'b0)
  ) u_eb (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Random vectors on the (72, 64) shapes
  tb_collar_ecc_lane #(
      .TYPE        (TYPE_SPAD),
      .SWEEP_WEIGHT(0),
      .RANDOM_READS(6000),
      .SATURATE    (1'b0)
  ) u_spad (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_collar_ecc_lane #(
      .TYPE        (TYPE_FIFO),
      .SWEEP_WEIGHT(0),
      .RANDOM_READS(4000),
      .SATURATE    (1'b0)
  ) u_fifo (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Each counter run to its limit on ea, one or two codewords per read
  tb_collar_ecc_lane #(
      .TYPE        (TYPE_EA),
      .SWEEP_WEIGHT(0),
      .RANDOM_READS(200),
      .SATURATE    (1'b1)
  ) u_saturate (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    int total;
    rst_n  = 1'b0;
    cycles = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (done != '1 && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    total = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total += errors[lane];
    end
    if (done != '1) begin
      $error("watchdog: lanes %b not done after %0d cycles", done, WATCHDOG);
      total++;
    end
    $display("%0d cycles, %0d errors", cycles, total);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// One ECC block and its reference. The testbench plays the comparator's stage-6 result, predicts
// each stage-7 output and counter from its own decoder, and checks them every cycle.
module tb_collar_ecc_lane
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE         = TYPE_EA,
    parameter int unsigned SWEEP_WEIGHT = 0,
    parameter int unsigned RANDOM_READS = 100,
    parameter bit          SATURATE     = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned WIDTH = MEM_TYPES[TYPE].width;
  localparam int unsigned WORDS = MEM_TYPES[TYPE].ecc_words;
  localparam int unsigned N = MEM_TYPES[TYPE].ecc_n;
  localparam int unsigned K = MEM_TYPES[TYPE].ecc_k;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned COUNT_LIMIT = 65535;

  // Data columns of the (72, 64) code as the specification lists them; the smaller codes take
  // the first k of them
  localparam logic [7:0] DATA_COLUMNS[64] = '{
      8'h07, 8'h0b, 8'h0d, 8'h0e, 8'h13, 8'h15, 8'h16, 8'h19, 8'h1a, 8'h1c, 8'h23, 8'h25, 8'h26,
      8'h29, 8'h2a, 8'h2c, 8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49, 8'h4a, 8'h4c,
      8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62, 8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89,
      8'h8a, 8'h8c, 8'h91, 8'h92, 8'h94, 8'h98, 8'ha1, 8'ha2, 8'ha4, 8'ha8, 8'hb0, 8'hc1, 8'hc2,
      8'hc4, 8'hc8, 8'hd0, 8'he0, 8'h1f, 8'h2f, 8'h37, 8'h3b, 8'h3d, 8'h3e, 8'h4f, 8'h57
  };

  // Classes, as the record codes them
  localparam int unsigned CLEAN = 0;
  localparam int unsigned CE = 1;
  localparam int unsigned DUE = 2;
  localparam int unsigned SILENT = 3;

  typedef int unsigned counts_t[4];

  // Stimulus
  logic                     clear;
  logic                     ecc_log;
  logic                     vector_valid;
  logic        [WIDTH-1:0]  vector;
  logic                     record_valid;

  // Stage 6 as the comparator would give it
  logic                     result_valid;
  logic                     result_fail;
  fail_entry_t              result_entry;
  logic        [     19:0]  result_field;
  int unsigned              result_class [2];
  logic        [      7:0]  result_syndrome[2];

  // Outputs of the block
  logic                     log_valid;
  logic                     log_fail;
  fail_entry_t              log_entry;
  logic                     log_record;
  logic                     busy;
  ecc_count_t               counts;

  // Expected stage 7 and counters
  logic                     expect_valid;
  logic                     expect_fail;
  fail_entry_t              expect_entry;
  logic                     expect_record;
  counts_t                  model;
  counts_t                  seen;
  int unsigned              reported;

  cmb_collar_ecc #(
      .TYPE(TYPE)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .ecc_log     (ecc_log),
      .vector_valid(vector_valid),
      .vector      (vector),
      .result_valid(result_valid),
      .result_fail (result_fail),
      .result_entry(result_entry),
      .record_valid(record_valid),
      .log_valid   (log_valid),
      .log_fail    (log_fail),
      .log_entry   (log_entry),
      .log_record  (log_record),
      .busy        (busy),
      .counts      (counts)
  );

  // ---------------------------------------------------------------------------
  // Reference decoder

  function automatic logic [7:0] column_of(input int unsigned bit_index);
    if (bit_index < K) return DATA_COLUMNS[bit_index];
    return 8'(1 << (bit_index - K));
  endfunction

  function automatic logic [7:0] syndrome_of(input logic [N-1:0] error);
    logic [7:0] syndrome = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (error[i]) syndrome ^= column_of(i);
    end
    return syndrome;
  endfunction

  // What the decoder makes of the stored word: nothing to fix, a fix that leaves it right, a fix
  // that leaves it wrong, or no fix possible
  function automatic int unsigned class_of(input logic [N-1:0] error);
    logic [7:0] syndrome;
    logic [N-1:0] fixed;
    syndrome = syndrome_of(error);
    if (error == '0) return CLEAN;
    if (syndrome == '0) return SILENT;
    for (int unsigned i = 0; i < N; i++) begin
      if (column_of(i) == syndrome) begin
        fixed = error;
        fixed[i] = ~fixed[i];
        return (fixed == '0) ? CE : SILENT;
      end
    end
    return DUE;
  endfunction

  function automatic logic [N-1:0] codeword_of(input logic [WIDTH-1:0] value, input int unsigned w);
    return value[w*N+:N];
  endfunction

  function automatic int unsigned saturate(input int unsigned value);
    return (value > COUNT_LIMIT) ? COUNT_LIMIT : value;
  endfunction

  task automatic report(input string text);
    errors++;
    if (reported < MAX_REPORTS) $error("%s: %s", $sformatf("type %0d", TYPE), text);
    reported++;
  endtask

  // ---------------------------------------------------------------------------
  // Stage 6 and the expected stage 7

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid  <= 1'b0;
      expect_valid  <= 1'b0;
      expect_record <= 1'b0;
      model         <= '{default: 0};
      seen          <= '{default: 0};
    end else begin
      result_valid  <= vector_valid;
      expect_valid  <= result_valid;
      expect_record <= record_valid;

      if (vector_valid) begin
        result_fail <= vector != '0;
        result_entry <= fail_entry_t'($bits(fail_entry_t)'({$urandom, $urandom}));
        result_field <= '0;
        for (int unsigned w = 0; w < 2; w++) begin
          result_class[w]    <= (w < WORDS) ? class_of(codeword_of(vector, w)) : CLEAN;
          result_syndrome[w] <= (w < WORDS) ? syndrome_of(codeword_of(vector, w)) : '0;
        end
      end

      if (result_valid) begin
        expect_fail  <= result_fail;
        expect_entry <= result_entry;
        if (ecc_log) begin
          logic [19:0] word2;
          word2 = {
            2'(result_class[1]), result_syndrome[1], 2'(result_class[0]), result_syndrome[0]
          };
          expect_entry.syndrome <= '{
              low_bit: word2[7:0],
              high_bit: word2[15:8],
              count: word2[19:16]
          };
        end
      end

      if (clear) begin
        model <= '{default: 0};
      end else if (result_valid) begin
        counts_t next;
        next = model;
        for (int unsigned w = 0; w < 2; w++) begin
          case (result_class[w])
            CE:     next[0]++;
            DUE:    next[1]++;
            SILENT: next[(result_syndrome[w] != '0) ? 2 : 3]++;
            default: ;
          endcase
        end
        for (int c = 0; c < 4; c++) begin
          seen[c] <= seen[c] + (next[c] - model[c]);
          model[c] <= saturate(next[c]);
        end
      end
    end
  end

  // Checks in the middle of each cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (log_valid !== expect_valid) begin
        report($sformatf("log_valid %b, expected %b", log_valid, expect_valid));
      end else if (expect_valid && log_fail !== expect_fail) begin
        report($sformatf("log_fail %b, expected %b", log_fail, expect_fail));
      end else if (expect_valid && log_entry !== expect_entry) begin
        report($sformatf("entry %h, expected %h", log_entry, expect_entry));
      end
      if (log_record !== expect_record) begin
        report($sformatf("log_record %b, expected %b", log_record, expect_record));
      end
      if (busy !== (result_valid || expect_record)) begin
        report($sformatf("busy %b with result_valid %b and the record %b", busy, result_valid,
                         expect_record));
      end
      if (counts.ce !== 16'(model[0]) || counts.due !== 16'(model[1])
          || counts.mis !== 16'(model[2]) || counts.und !== 16'(model[3])) begin
        report($sformatf("counters %0d %0d %0d %0d, expected %0d %0d %0d %0d", counts.ce,
                         counts.due, counts.mis, counts.und, model[0], model[1], model[2],
                         model[3]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus, driven in the middle of each cycle

  task automatic drive(input logic valid, input logic [WIDTH-1:0] value);
    @(negedge clk);
    vector_valid = valid;
    vector       = valid ? value : {WIDTH{1'bx}};
    record_valid = ($urandom_range(0, 15) == 0);
    clear        = 1'b0;
  endtask

  task automatic idle(input int unsigned count);
    repeat (count) drive(1'b0, '0);
  endtask

  // A read, now and then after a gap
  task automatic read(input logic [WIDTH-1:0] value);
    if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 3));
    drive(1'b1, value);
  endtask

  task automatic clear_counters();
    idle(3);
    @(negedge clk);
    vector_valid = 1'b0;
    record_valid = 1'b0;
    clear        = 1'b1;
    idle(2);
  endtask

  // ECC_LOG changes only with the pipe empty, as MODE is refused while busy
  task automatic set_log(input logic value);
    idle(3);
    ecc_log = value;
    idle(3);
  endtask

  // Bits of the first combination of a weight, and the next combination in increasing order
  function automatic void first_bits(output int unsigned bits[4], input int unsigned weight);
    for (int unsigned i = 0; i < 4; i++) bits[i] = i;
  endfunction

  function automatic logic next_bits(inout int unsigned bits[4], input int unsigned weight);
    int i;
    i = int'(weight) - 1;
    while (i >= 0 && bits[i] == N - weight + i) i--;
    if (i < 0) return 1'b0;
    bits[i]++;
    for (int j = i + 1; j < int'(weight); j++) bits[j] = bits[j-1] + 1;
    return 1'b1;
  endfunction

  function automatic logic [N-1:0] error_of(input int unsigned bits[4], input int unsigned weight);
    logic [N-1:0] error;
    error = '0;
    for (int unsigned i = 0; i < weight; i++) error[bits[i]] = 1'b1;
    return error;
  endfunction

  // Every error pattern of weight 1 up to SWEEP_WEIGHT in each codeword, the others clean
  task automatic sweep();
    int unsigned bits[4];
    for (int unsigned w = 0; w < WORDS; w++) begin
      for (int unsigned weight = 1; weight <= SWEEP_WEIGHT; weight++) begin
        first_bits(bits, weight);
        do begin
          read(WIDTH'(error_of(bits, weight)) << (w * N));
        end while (next_bits(bits, weight));
      end
    end
  endtask

  // A random error for one codeword: clean, a few bits, many bits or every bit random
  function automatic logic [N-1:0] random_error();
    logic [N-1:0] error;
    int unsigned mode;
    int unsigned weight;
    mode  = $urandom_range(0, 7);
    error = '0;
    if (mode == 6 || mode == 7) begin
      for (int unsigned i = 0; i < N; i++) error[i] = 1'($urandom);
      return error;
    end
    weight = mode;
    while ($countones(error) < weight) error[$urandom_range(0, N - 1)] = 1'b1;
    return error;
  endfunction

  task automatic random_reads(input int unsigned count);
    repeat (count) begin
      logic [WIDTH-1:0] value;
      value = '0;
      for (int unsigned w = 0; w < WORDS; w++) begin
        value |= WIDTH'(random_error()) << (w * N);
      end
      read(value);
    end
  endtask

  // First error of weight 1 to 4 that the reference puts in a class, with a zero syndrome or not
  function automatic logic [N-1:0] example_of(input int unsigned wanted, input logic zero);
    int unsigned bits[4];
    logic [N-1:0] error;
    for (int unsigned weight = 1; weight <= 4; weight++) begin
      first_bits(bits, weight);
      do begin
        error = error_of(bits, weight);
        if (class_of(error) == wanted && (syndrome_of(error) == '0) == zero) return error;
      end while (next_bits(bits, weight));
    end
    return '0;
  endfunction

  // Runs one counter to its limit with steps of 2 (both codewords) and 1, over 65,533 to 65,535
  task automatic saturate_counter(input int unsigned counter);
    logic [N-1:0] error;
    logic [WIDTH-1:0] one;
    logic [WIDTH-1:0] both;
    int unsigned wanted;
    wanted = (counter == 0) ? CE : (counter == 1) ? DUE : SILENT;
    error = example_of(wanted, counter == 3);
    if (error == '0) begin
      report($sformatf("no example of counter %0d", counter));
      return;
    end
    one  = WIDTH'(error);
    both = one | (WIDTH'(error) << N);
    clear_counters();
    repeat ((COUNT_LIMIT - 3) / 2) drive(1'b1, both);
    drive(1'b1, one);
    drive(1'b1, one);
    drive(1'b1, both);
    drive(1'b1, one);
    drive(1'b1, both);
    idle(3);
    if (model[counter] != COUNT_LIMIT) report($sformatf("counter %0d not at its limit", counter));
  endtask

  initial begin
    errors       = 0;
    reported     = 0;
    done         = 1'b0;
    clear        = 1'b0;
    ecc_log      = 1'b0;
    vector_valid = 1'b0;
    vector       = '0;
    record_valid = 1'b0;
    @(posedge rst_n);

    // Counters count whatever ECC_LOG says, and START clears them
    set_log(1'b1);
    if (SWEEP_WEIGHT != 0) sweep();
    random_reads(RANDOM_READS / 2);
    clear_counters();
    set_log(1'b0);
    if (SWEEP_WEIGHT != 0) sweep();
    random_reads(RANDOM_READS / 2);

    if (SATURATE) begin
      for (int unsigned counter = 0; counter < 4; counter++) saturate_counter(counter);
    end

    idle(4);
    // A sweep must have met every class it can give
    if (SWEEP_WEIGHT != 0) begin
      if (seen[0] == 0 || seen[1] == 0 || seen[2] == 0) report("sweep missed a class");
      if (SWEEP_WEIGHT >= 4 && seen[3] == 0) report("sweep met no undetected error");
    end
    $display("type %0d: CE %0d, DUE %0d, miscorrected %0d, undetected %0d codeword reads", TYPE,
             seen[0], seen[1], seen[2], seen[3]);
    done = 1'b1;
  end

endmodule
