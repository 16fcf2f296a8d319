// Program store: the 32-element program RAM (flops, written by the host one
// word at a time) and the built-in ROM, behind one read port per group plus one
// for the scheduler. One request is granted per cycle, the scheduler first and
// the groups in round-robin order. A group sees its grant one cycle after the
// decision and its element one cycle after that. The scheduler sits beside the
// store, so it sees its grant in the request cycle and can ask again in the
// next one, and its element comes two cycles after the grant.
module cmb_prog_store
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          cmb_prog_host_if.store host,
          cmb_prog_if.store      sched,
          cmb_prog_if.store      group[NUM_GROUPS]
);

  localparam int unsigned RAM_INDEX_W = $clog2(PROG_RAM_ELEMS);
  localparam int unsigned WORD_SEL_W = $clog2(ELEM_WORDS);
  localparam int unsigned HOST_ADDR_W = RAM_INDEX_W + WORD_SEL_W;

  logic [PROG_RAM_ELEMS-1:0][ELEM_WORDS-1:0][REG_DATA_W-1:0] ram;
  logic [HOST_ADDR_W-1:0] host_addr;
  logic [RAM_INDEX_W-1:0] host_elem;
  logic [WORD_SEL_W-1:0] host_word;
  logic [REG_DATA_W-1:0] host_rdata;

  logic [NUM_GROUPS-1:0] group_req;
  logic [NUM_GROUPS-1:0][ELEM_IDX_W-1:0] group_index;
  logic [NUM_GROUPS-1:0][CTX_W-1:0] group_tag;
  logic [NUM_GROUPS-1:0] group_gnt;
  logic [NUM_GROUPS-1:0] group_rsp_valid;

  logic sched_req;
  logic [ELEM_IDX_W-1:0] sched_index;
  logic [CTX_W-1:0] sched_tag;
  logic sched_gnt;
  logic sched_rsp_valid;
  logic [PROG_SEL_W-1:0] prog_sel;

  logic [NUM_GROUPS-1:0] group_eligible;
  logic [NUM_GROUPS-1:0] group_above_last;
  logic [NUM_GROUPS-1:0] group_ahead;
  logic [NUM_GROUPS-1:0] group_winner;
  logic [NUM_GROUPS-1:0] last_group;
  logic sched_wins;
  logic any_grant;

  logic [ELEM_IDX_W-1:0] read_index;
  logic [CTX_W-1:0] read_tag;
  logic [ELEM_IDX_W-1:0] next_index;
  logic [CTX_W-1:0] next_tag;

  elem_t rom_elem;
  elem_t read_elem;
  elem_t rsp_elem;
  logic [CTX_W-1:0] rsp_tag;

  // Flatten the group ports
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_port
    assign group_req[g] = group[g].req;
    assign group_index[g] = group[g].index;
    assign group_tag[g] = group[g].tag;
    assign group[g].gnt = group_gnt[g];
    assign group[g].rsp_valid = group_rsp_valid[g];
    assign group[g].rsp_tag = rsp_tag;
    assign group[g].rsp_elem = rsp_elem;
  end

  assign sched_req = sched.req;
  assign sched_index = sched.index;
  assign sched_tag = sched.tag;
  assign sched.gnt = sched_wins;
  assign sched.rsp_valid = sched_rsp_valid;
  assign sched.rsp_tag = rsp_tag;
  assign sched.rsp_elem = rsp_elem;

  // Host access
  assign prog_sel = host.prog_sel;
  assign host_addr = host.addr;
  assign host_elem = host_addr[HOST_ADDR_W-1:WORD_SEL_W];
  assign host_word = host_addr[WORD_SEL_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram <= '0;
    end else if (host.wr) begin
      ram[host_elem][host_word] <= host.wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_rdata <= '0;
    end else if (host.rd) begin
      host_rdata <= ram[host_elem][host_word];
    end
  end

  assign host.rdata = host_rdata;

  // Arbitration
  // A group still sees its own grant pulse while its request is high, so it
  // sits out that cycle to avoid a second grant for the same request.
  assign sched_wins = sched_req;
  assign group_eligible = group_req & ~group_gnt;

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_above_last[g] = 1'b0;
      for (int unsigned h = 0; h < g; h++) begin
        group_above_last[g] |= last_group[h];
      end
    end
  end

  assign group_ahead = group_eligible & group_above_last;

  function automatic logic [NUM_GROUPS-1:0] lowest_one(input logic [NUM_GROUPS-1:0] vector);
    logic [NUM_GROUPS-1:0] result;
    result = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (vector[g]) begin
        result = '0;
        result[g] = 1'b1;
      end
    end
    return result;
  endfunction

  always_comb begin
    if (sched_wins) begin
      group_winner = '0;
    end else if (group_ahead != '0) begin
      group_winner = lowest_one(group_ahead);
    end else begin
      group_winner = lowest_one(group_eligible);
    end
  end

  assign any_grant = sched_wins || (group_eligible != '0);

  always_comb begin
    next_index = sched_index;
    next_tag   = sched_tag;
    if (!sched_wins) begin
      next_index = '0;
      next_tag   = '0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        next_index |= group_winner[g] ? group_index[g] : '0;
        next_tag |= group_winner[g] ? group_tag[g] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_gnt <= 1'b0;
      group_gnt <= '0;
      last_group <= '0;
      last_group[NUM_GROUPS-1] <= 1'b1;
    end else begin
      sched_gnt <= sched_wins;
      group_gnt <= group_winner;
      if (group_winner != '0) begin
        last_group <= group_winner;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      read_tag   <= '0;
    end else if (any_grant) begin
      read_index <= next_index;
      read_tag   <= next_tag;
    end
  end

  // Element read
  cmb_prog_rom u_rom (
      .prog_sel(prog_sel),
      .index   (read_index),
      .elem    (rom_elem)
  );

  always_comb begin
    read_elem = rom_elem;
    if (prog_sel == PROG_RAM) begin
      if (read_index < ELEM_IDX_W'(PROG_RAM_ELEMS)) begin
        read_elem = elem_t'(ram[read_index[RAM_INDEX_W-1:0]]);
      end else begin
        read_elem = '0;
        read_elem.kind = KIND_END;
      end
    end
  end

  // Response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_rsp_valid <= 1'b0;
      group_rsp_valid <= '0;
      rsp_tag <= '0;
      rsp_elem <= '0;
    end else begin
      sched_rsp_valid <= sched_gnt;
      group_rsp_valid <= group_gnt;
      if (sched_gnt || (group_gnt != '0)) begin
        rsp_tag  <= read_tag;
        rsp_elem <= read_elem;
      end
    end
  end

endmodule
