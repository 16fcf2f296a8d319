// ECC-aware testing as one group sees it: records of coded types taken by the central log,
// and the counters of the results it returns
module cmb_cover_ecc
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        take,
  input log_record_t record,
  input logic        ecc_log,
  input logic        transparent,
  input logic        result_valid,
  input ecc_count_t  counts
);

  logic        coded;
  logic        two_words;
  logic        read_record;
  logic [19:0] field;
  logic [ 1:0] class0;
  logic [ 1:0] class1;
  logic [ 7:0] syndrome0;
  logic [ 7:0] syndrome1;
  logic        logged;

  function automatic int unsigned words_of(input logic [MEM_NUM_W-1:0] mem);
    if (int'(mem) >= NUM_MEMS) return 0;
    return MEM_TYPES[mem_type(int'(mem) / NUM_COLLARS, int'(mem) % NUM_COLLARS)].ecc_words;
  endfunction

  // A transparent run has no paired reads, so PAIRED there marks a signature record
  assign coded       = words_of(record.mem) != 0;
  assign two_words   = words_of(record.mem) == 2;
  assign read_record = !(transparent && record.entry.paired);
  assign field       = {record.entry.syndrome.count, record.entry.syndrome.high_bit,
                        record.entry.syndrome.low_bit};
  assign syndrome0   = field[7:0];
  assign class0      = field[9:8];
  assign syndrome1   = field[17:10];
  assign class1      = field[19:18];
  assign logged      = take && coded && read_record && ecc_log;

  c_ecc_record_log :
  cover property (@(posedge clk) disable iff (!rst_n) logged);
  c_ecc_record_plain :
  cover property (@(posedge clk) disable iff (!rst_n) take && coded && read_record && !ecc_log);
  c_ecc_class_ce :
  cover property (@(posedge clk) disable iff (!rst_n)
      logged && ((class0 == ECC_CE && syndrome0 != 0) || (class1 == ECC_CE && syndrome1 != 0)));
  c_ecc_class_due :
  cover property (@(posedge clk) disable iff (!rst_n)
      logged && ((class0 == ECC_DUE && syndrome0 != 0) || (class1 == ECC_DUE && syndrome1 != 0)));
  c_ecc_class_miscorrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      logged && ((class0 == ECC_SILENT && syndrome0 != 0) || (class1 == ECC_SILENT && syndrome1 != 0)));
  c_ecc_class_undetected :
  cover property (@(posedge clk) disable iff (!rst_n)
      logged && ((class0 == ECC_SILENT && syndrome0 == 0) || (class1 == ECC_SILENT && syndrome1 == 0)));
  c_ecc_paired_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      logged && record.entry.paired && (class0 != ECC_CLEAN || class1 != ECC_CLEAN));
  c_ecc_both_words :
  cover property (@(posedge clk) disable iff (!rst_n) logged && class0 != ECC_CLEAN && class1 != ECC_CLEAN);
  c_ecc_one_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      logged && two_words && (class0 == ECC_CLEAN) != (class1 == ECC_CLEAN));
  c_ecc_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && (counts.ce == '1 || counts.due == '1 || counts.mis == '1 || counts.und == '1));

endmodule

bind cmb_group cmb_cover_ecc u_cover_ecc (
  .clk         (clk),
  .rst_n       (rst_n),
  .take        (log.valid && log.ready),
  .record      (log.record),
  .ecc_log     (log.ecc_log),
  .transparent (launch.transparent),
  .result_valid(readback.rsp_valid),
  .counts      (readback.rsp.ecc)
);
