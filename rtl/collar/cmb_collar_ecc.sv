// ECC classification of an SRAM collar whose type carries a SECDED code. Stage 6 forms each
// codeword's syndrome and error weight (saturating at 3) from the fail vector, beside the
// comparator's reduction. Stage 7 matches each syndrome against the columns of H, classes the
// codeword and counts it, and hands the read result to the fail queue a cycle later than a collar
// without a code, with the syndromes and classes in the record when ECC_LOG is set.
module cmb_collar_ecc
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = TYPE_EA
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic                                    ecc_log,
    // Stage 5 fail vector
    input  logic                                    vector_valid,
    input  logic        [MEM_TYPES[TYPE].width-1:0] vector,
    // Stage 6 read result, and the signature record of a transparent element compare
    input  logic                                    result_valid,
    input  logic                                    result_fail,
    input  fail_entry_t                             result_entry,
    input  logic                                    record_valid,
    // Stage 7, towards the fail queue
    output logic                                    log_valid,
    output logic                                    log_fail,
    output fail_entry_t                             log_entry,
    output logic                                    log_record,
    output logic                                    busy,
    output ecc_count_t                              counts
);

  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam int unsigned WORDS = MT.ecc_words;
  localparam int unsigned N = MT.ecc_n;
  localparam int unsigned K = MT.ecc_k;
  localparam int unsigned R = ecc_r(TYPE);
  localparam int unsigned LEAVES = 1 << clog2_of(N);
  localparam int unsigned FIELD_W = 10;
  localparam logic [ECC_COUNT_W-1:0] COUNT_MAX = '1;

  // Counter order
  localparam int unsigned COUNT_CE = 0;
  localparam int unsigned COUNT_DUE = 1;
  localparam int unsigned COUNT_MIS = 2;
  localparam int unsigned COUNT_UND = 3;
  localparam int unsigned COUNTERS = 4;

  localparam bit FITS = MT.ecc_words != 0 && WORDS <= ECC_MAX_WORDS && R <= ECC_MAX_R
      && WORDS * N <= MT.width;

  if (!FITS) begin : g_bad_type
    $error("cmb_collar_ecc: TYPE must carry a code of at most two codewords within its width");
  end

  // Columns of H, and its rows over the codeword's bits
  logic       [       N-1:0][R-1:0] columns;
  logic       [       R-1:0][N-1:0] rows;

  // Stage 6
  logic       [   WORDS-1:0][R-1:0] syndrome_next;
  logic       [   WORDS-1:0][  1:0] weight_next;
  logic       [   WORDS-1:0][R-1:0] syndrome;
  logic       [   WORDS-1:0][  1:0] weight;

  // Stage 7
  ecc_class_e [   WORDS-1:0]        word_class;
  logic       [   WORDS-1:0]        word_zero;
  logic       [        19:0]        field;
  logic                             ecc_log_q;
  logic       [COUNTERS-1:0][  1:0] step;

  // ---------------------------------------------------------------------------
  // Parity-check matrix

  // One constant per column keeps each evaluation of the package function short for the linters
  for (genvar i = 0; i < N; i++) begin : g_column
    localparam logic [ECC_MAX_R-1:0] COLUMN = ecc_column(R, K, i);

    assign columns[i] = COLUMN[R-1:0];
    for (genvar j = 0; j < R; j++) begin : g_row
      assign rows[j][i] = COLUMN[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: syndrome and weight of each codeword

  for (genvar w = 0; w < WORDS; w++) begin : g_word
    logic [N-1:0] bits;
    // Heap-ordered adder tree: node 1 is the root, nodes LEAVES and up are the bits
    logic [  1:0] node [2*LEAVES]  /* verilator split_var */;

    assign bits = vector[w*N+:N];

    for (genvar j = 0; j < R; j++) begin : g_row
      assign syndrome_next[w][j] = ^(bits & rows[j]);
    end

    assign node[0] = '0;
    for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
      if (leaf < N) begin : g_bit
        assign node[LEAVES+leaf] = {1'b0, bits[leaf]};
      end else begin : g_pad
        assign node[LEAVES+leaf] = '0;
      end
    end

    for (genvar index = 1; index < LEAVES; index++) begin : g_node
      logic [2:0] sum;
      assign sum = {1'b0, node[2*index]} + {1'b0, node[2*index+1]};
      assign node[index] = sum[2] ? 2'd3 : sum[1:0];
    end

    assign weight_next[w] = node[1];
  end

  always_ff @(posedge clk) begin
    if (vector_valid) begin
      syndrome <= syndrome_next;
      weight   <= weight_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: class of each codeword

  for (genvar w = 0; w < WORDS; w++) begin : g_class
    logic [N-1:0] hit;

    for (genvar i = 0; i < N; i++) begin : g_column
      assign hit[i] = syndrome[w] == columns[i];
    end

    assign word_zero[w] = syndrome[w] == '0;

    // Weight 1 always meets its own column and weight 2 never meets one, so only 3 and up look
    assign word_class[w] = (weight[w] == 2'd0) ? ECC_CLEAN
                         : (weight[w] == 2'd1) ? ECC_CE
                         : (weight[w] == 2'd2) ? ECC_DUE
                         : (word_zero[w] || (|hit)) ? ECC_SILENT : ECC_DUE;
  end

  // Record field {class 1, s1, class 0, s0}, zero above r and for a missing codeword
  always_comb begin
    field = '0;
    for (int unsigned w = 0; w < WORDS; w++) begin
      field[FIELD_W*w+:8]   = 8'(syndrome[w]);
      field[FIELD_W*w+8+:2] = word_class[w];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_log_q  <= 1'b0;
      log_valid  <= 1'b0;
      log_record <= 1'b0;
    end else begin
      ecc_log_q  <= ecc_log;
      log_valid  <= result_valid;
      log_record <= record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      log_fail           <= result_fail;
      log_entry          <= result_entry;
      log_entry.syndrome <= ecc_log_q ? ecc_record_field(field) : result_entry.syndrome;
    end
  end

  // The signature record waits a cycle as the reads do, so it keeps the slot of the next pass's
  // lead read. Its entry is read live, which is safe because the verdict registers and the
  // session hold until the next launch.
  assign busy = result_valid | log_record;

  // ---------------------------------------------------------------------------
  // Counters

  always_comb begin
    step = '0;
    for (int unsigned w = 0; w < WORDS; w++) begin
      step[COUNT_CE] += 2'(word_class[w] == ECC_CE);
      step[COUNT_DUE] += 2'(word_class[w] == ECC_DUE);
      step[COUNT_MIS] += 2'(word_class[w] == ECC_SILENT && !word_zero[w]);
      step[COUNT_UND] += 2'(word_class[w] == ECC_SILENT && word_zero[w]);
    end
  end

  // Both sums come from the counter alone, so the late class only picks one of them
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    logic [ECC_COUNT_W-1:0] count;
    logic [ECC_COUNT_W-1:0] plus_one;
    logic [ECC_COUNT_W-1:0] plus_two;

    assign plus_one = (count == COUNT_MAX) ? COUNT_MAX : count + ECC_COUNT_W'(1);
    assign plus_two = (count >= COUNT_MAX - ECC_COUNT_W'(1)) ? COUNT_MAX : count + ECC_COUNT_W'(2);

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        count <= '0;
      end else if (result_valid && step[c] == 2'd1) begin
        count <= plus_one;
      end else if (result_valid && step[c] == 2'd2) begin
        count <= plus_two;
      end
    end
  end

  assign counts = '{
          ce: g_counter[COUNT_CE].count,
          due: g_counter[COUNT_DUE].count,
          mis: g_counter[COUNT_MIS].count,
          und: g_counter[COUNT_UND].count
      };

endmodule
