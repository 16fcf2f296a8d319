// Walk over the repair chain for the fuse controller. We visit the repairable
// memories in memory-number order and, per spare, its enable, retired and
// address bits, one step per bit. A step can read or emit one image bit
// through the controller's bit port and shift the chain once; after a shift we
// wait until its effect has come back on so. The burn's per-spare flags rotate
// with the walk, so the current spare's flags always sit at position 0.
module cmb_fuse_walk
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input logic start,
    input logic [2:0] mode,
    input logic commit,
    output logic running,
    output logic dead,

    // Image bits
    output logic bit_req,
    output logic bit_write,
    output logic bit_wdata,
    input  logic bit_ack,
    input  logic bit_fail,
    input  logic bit_rdata,

    // Chain
    output logic chain_shift,
    output logic chain_si,
    input  logic chain_so
);

  // Modes
  localparam logic [2:0] MODE_LOAD = 3'd0;
  localparam logic [2:0] MODE_CHECK = 3'd1;
  localparam logic [2:0] MODE_INIT = 3'd2;
  localparam logic [2:0] MODE_MATCH = 3'd3;
  localparam logic [2:0] MODE_SIZE = 3'd4;
  localparam logic [2:0] MODE_ENCODE = 3'd5;

  localparam int unsigned SHIFT_WAIT = 3;
  localparam int unsigned MAX_SPARES = MAX_SPARE_ROWS + MAX_SPARE_COLS;
  localparam int unsigned SPARE_IDX_W = 3;
  localparam int unsigned FIELD_IDX_W = 4;
  localparam int unsigned ADDR_FIELD_W = 4;

  function automatic int unsigned count_spares();
    int unsigned total;
    total = 0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      total += MEM_TYPES[mem_type(m/NUM_COLLARS, m%NUM_COLLARS)].spare_rows;
      total += MEM_TYPES[mem_type(m/NUM_COLLARS, m%NUM_COLLARS)].spare_cols;
    end
    return total;
  endfunction

  localparam int unsigned FLAG_W = (count_spares() > 2) ? count_spares() : 2;
  localparam int unsigned WINDOW = (FLAG_W < MAX_SPARES) ? FLAG_W : MAX_SPARES;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_MEM,
    WALK_PRESENCE,
    WALK_FIELD,
    WALK_WAIT,
    WALK_NEXT
  } walk_e;

  // Type constants per memory and per type
  logic [TYPE_W-1:0] type_table[NUM_MEMS];
  logic [SPARE_IDX_W-1:0] rows_of[NUM_TYPES];
  logic [SPARE_IDX_W-1:0] cols_of[NUM_TYPES];
  logic [ADDR_FIELD_W-1:0] row_width_of[NUM_TYPES];
  logic [ADDR_FIELD_W-1:0] io_width_of[NUM_TYPES];

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_type_table
    assign type_table[m] = TYPE_W'(mem_type(m / NUM_COLLARS, m % NUM_COLLARS));
  end

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_type_consts
    assign rows_of[t] = SPARE_IDX_W'(MEM_TYPES[t].spare_rows);
    assign cols_of[t] = SPARE_IDX_W'(MEM_TYPES[t].spare_cols);
    assign row_width_of[t] = ADDR_FIELD_W'(clog2_of(MEM_TYPES[t].rows));
    assign io_width_of[t] = ADDR_FIELD_W'(clog2_of(MEM_TYPES[t].width));
  end

  walk_e state;
  logic [2:0] walk_mode;
  logic [MEM_W-1:0] mem;
  logic [SPARE_IDX_W-1:0] mem_rows;
  logic [SPARE_IDX_W-1:0] mem_spares;
  logic [ADDR_FIELD_W-1:0] mem_row_width;
  logic [ADDR_FIELD_W-1:0] mem_io_width;
  logic [SPARE_IDX_W-1:0] spare;
  logic [FIELD_IDX_W-1:0] field_bit;
  logic [1:0] wait_count;
  logic present;
  logic act_load;
  logic act_retire;
  logic value_enable;
  logic value_retired;
  logic addr_match;
  logic fields_done;
  logic so_q;

  // Per-spare flags of a burn, two at least so that a build without spares elaborates
  logic [FLAG_W-1:0] need;
  logic [FLAG_W-1:0] need_work;
  logic [FLAG_W-1:0] retired;

  // Step decode
  logic reads;
  logic emits;
  logic shifts;
  logic [FIELD_IDX_W-1:0] field_last;
  logic last_spare;
  logic last_mem;
  logic window_need;
  logic [MAX_SPARES-1:0] window_mask;
  logic step_read;
  logic step_emit;
  logic step_go;
  logic in_bit;
  logic load_now;
  logic retire_now;
  logic step_value;
  logic spare_match;
  logic bad_now;

  assign reads = walk_mode == MODE_LOAD || walk_mode == MODE_CHECK || walk_mode == MODE_MATCH;
  assign emits = walk_mode == MODE_SIZE || walk_mode == MODE_ENCODE;
  assign shifts = walk_mode == MODE_LOAD || walk_mode == MODE_INIT || walk_mode == MODE_MATCH ||
      walk_mode == MODE_ENCODE;

  assign field_last = FIELD_IDX_W'(1) +
      ((spare < mem_rows) ? FIELD_IDX_W'(mem_row_width) : FIELD_IDX_W'(mem_io_width));
  assign last_spare = spare == mem_spares - SPARE_IDX_W'(1);
  assign last_mem = mem == MEM_W'(NUM_MEMS - 1);

  // A memory is present in a new image when any of its spares needs an action
  always_comb begin
    window_mask = '0;
    for (int unsigned k = 0; k < MAX_SPARES; k++) begin
      window_mask[k] = SPARE_IDX_W'(k) < mem_spares;
    end
    window_need = |(need[WINDOW-1:0] & window_mask[WINDOW-1:0]);
  end

  // Actions of the current spare in a new image
  assign load_now   = need[0] && !retired[0];
  assign retire_now = need[0] && retired[0];

  // Which image bit this step moves
  always_comb begin
    step_read = 1'b0;
    step_emit = 1'b0;
    if (state == WALK_PRESENCE) begin
      step_read = reads && !dead;
      step_emit = emits;
    end else if (state == WALK_FIELD && present) begin
      if (field_bit < FIELD_IDX_W'(2)) begin
        step_read = reads && !dead;
        step_emit = emits;
      end else begin
        step_read = reads && !dead && act_load;
        step_emit = emits && load_now;
      end
    end
  end

  assign bit_req = step_read || step_emit;
  assign bit_write = step_emit;
  assign step_go = !bit_req || bit_ack;
  assign in_bit = bit_ack && !bit_fail && bit_rdata;

  always_comb begin
    bit_wdata = 1'b0;
    if (state == WALK_PRESENCE) begin
      bit_wdata = window_need;
    end else if (field_bit == FIELD_IDX_W'(0)) begin
      bit_wdata = load_now;
    end else if (field_bit == FIELD_IDX_W'(1)) begin
      bit_wdata = retire_now;
    end else begin
      bit_wdata = walk_mode == MODE_ENCODE && so_q;
    end
  end

  // Bit shifted into the chain: the decoded spare in a load, else so again
  always_comb begin
    if (walk_mode == MODE_LOAD) begin
      if (field_bit < FIELD_IDX_W'(2)) begin
        step_value = step_read && in_bit;
      end else begin
        step_value = act_load && step_read && in_bit;
      end
    end else begin
      step_value = so_q;
    end
  end

  // A load matches an enabled spare at the same address, a retire a retired one
  assign spare_match = act_load ? (value_enable && !value_retired && addr_match &&
                                   (field_bit < FIELD_IDX_W'(2) || in_bit == so_q)) :
      value_retired;

  assign fields_done = field_bit == field_last && last_spare;

  // An image bit beyond LENGTH, or a reserved action
  assign bad_now = (step_read && bit_ack && bit_fail) ||
      (state == WALK_FIELD && field_bit == FIELD_IDX_W'(1) && step_read && in_bit && act_load);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      so_q <= 1'b0;
    end else begin
      so_q <= chain_so;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
      walk_mode <= MODE_LOAD;
      running <= 1'b0;
      dead <= 1'b0;
      mem <= '0;
      mem_rows <= '0;
      mem_spares <= '0;
      mem_row_width <= '0;
      mem_io_width <= '0;
      spare <= '0;
      field_bit <= '0;
      wait_count <= '0;
      present <= 1'b0;
      act_load <= 1'b0;
      act_retire <= 1'b0;
      value_enable <= 1'b0;
      value_retired <= 1'b0;
      addr_match <= 1'b0;
      chain_shift <= 1'b0;
      chain_si <= 1'b0;
      need <= '0;
      need_work <= '0;
      retired <= '0;
    end else begin
      chain_shift <= 1'b0;

      if (commit) begin
        need <= need_work;
      end

      case (state)
        WALK_IDLE: begin
          if (start) begin
            walk_mode <= mode;
            running <= 1'b1;
            dead <= 1'b0;
            mem <= '0;
            need_work <= need;
            state <= WALK_MEM;
          end
        end

        // Type of the memory; memories without spares take one cycle
        WALK_MEM: begin
          mem_rows <= rows_of[type_table[mem]];
          mem_spares <= rows_of[type_table[mem]] + cols_of[type_table[mem]];
          mem_row_width <= row_width_of[type_table[mem]];
          mem_io_width <= io_width_of[type_table[mem]];
          spare <= '0;
          field_bit <= '0;
          if (rows_of[type_table[mem]] + cols_of[type_table[mem]] == '0) begin
            state <= WALK_NEXT;
          end else begin
            state <= WALK_PRESENCE;
          end
        end

        WALK_PRESENCE: begin
          if (step_go) begin
            if (reads) begin
              present <= in_bit;
            end else begin
              present <= emits && window_need;
            end
            state <= WALK_FIELD;
            if (bad_now) begin
              dead <= 1'b1;
              if (walk_mode != MODE_MATCH) begin
                running <= 1'b0;
                state   <= WALK_IDLE;
              end
            end
          end
        end

        WALK_FIELD: begin
          if (step_go) begin
            // Enable and retired bits
            if (field_bit == FIELD_IDX_W'(0)) begin
              value_enable <= so_q;
              act_load <= step_read && in_bit;
              addr_match <= 1'b1;
            end else if (field_bit == FIELD_IDX_W'(1)) begin
              value_retired <= so_q;
              act_retire <= step_read && in_bit;
            end else if (act_load && in_bit != so_q) begin
              addr_match <= 1'b0;
            end

            if (shifts) begin
              chain_shift <= 1'b1;
              chain_si <= step_value;
            end

            // End of a spare: flags of the burn, then rotate them
            if (field_bit == field_last) begin
              if (walk_mode == MODE_INIT) begin
                need <= {value_enable || value_retired, need[FLAG_W-1:1]};
                retired <= {value_retired, retired[FLAG_W-1:1]};
              end else if (walk_mode == MODE_MATCH) begin
                if (!dead && (act_load || act_retire)) begin
                  need_work <= {
                    (value_enable || value_retired) && !spare_match, need_work[FLAG_W-1:1]
                  };
                end else begin
                  need_work <= {need_work[0], need_work[FLAG_W-1:1]};
                end
                need <= {need[0], need[FLAG_W-1:1]};
                retired <= {retired[0], retired[FLAG_W-1:1]};
              end else begin
                need <= {need[0], need[FLAG_W-1:1]};
                retired <= {retired[0], retired[FLAG_W-1:1]};
              end
              field_bit <= '0;
              spare <= spare + SPARE_IDX_W'(1);
            end else begin
              field_bit <= field_bit + FIELD_IDX_W'(1);
            end

            if (shifts) begin
              wait_count <= 2'(SHIFT_WAIT - 1);
              state <= WALK_WAIT;
            end else if (fields_done) begin
              state <= WALK_NEXT;
            end

            // A bad image stops a load or check at once; a match finishes the
            // rotation so that the chain and the flags stay aligned
            if (bad_now) begin
              dead <= 1'b1;
              if (walk_mode != MODE_MATCH) begin
                running <= 1'b0;
                state   <= WALK_IDLE;
              end
            end
          end
        end

        WALK_WAIT: begin
          wait_count <= wait_count - 2'd1;
          if (wait_count == '0) begin
            state <= (field_bit == '0 && spare == mem_spares) ? WALK_NEXT : WALK_FIELD;
          end
        end

        WALK_NEXT: begin
          if (last_mem) begin
            running <= 1'b0;
            state   <= WALK_IDLE;
          end else begin
            mem   <= mem + MEM_W'(1);
            state <= WALK_MEM;
          end
        end

        default: state <= WALK_IDLE;
      endcase
    end
  end

endmodule
