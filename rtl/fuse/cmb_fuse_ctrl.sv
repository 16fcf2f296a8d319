// Fuse controller. After every system reset it finds the images in the eFuse array and loads
// each one with a good check word into the repair registers through the chain. BURN programs
// what changed since those images as a new image after the last programmed word, reads every
// word back and searches the array again. The chain walk itself is in cmb_fuse_walk.
module cmb_fuse_ctrl
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_fuse_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           cmb_fuse_if.ctrl                     host,
           cmb_chain_if.ctrl                    chain,
    output logic             [EFUSE_ADDR_W-1:0] efuse_addr,
    output logic                                efuse_rd,
    input  logic             [EFUSE_DATA_W-1:0] efuse_rdata,
    output logic                                efuse_pgm,
    output logic             [ EFUSE_BIT_W-1:0] efuse_bit
);

  localparam logic [EFUSE_DATA_W-1:0] MARKER = EFUSE_MARKER;
  localparam logic [EFUSE_DATA_W-1:0] CHECK_SEED = EFUSE_CHECK_SEED;
  localparam int unsigned WORD_W = EFUSE_ADDR_W + 1;
  localparam int unsigned LENGTH_W = 16;
  localparam int unsigned PAYLOAD_W = LENGTH_W - 5 + 1;
  localparam int unsigned FILL_W = 6;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(EFUSE_WORDS - 1);
  localparam logic [WORD_W-1:0] ARRAY_END = WORD_W'(EFUSE_WORDS);
  localparam int unsigned READ_WAIT = 2;
  localparam int unsigned CHAIN_WAIT = 4;

  // Burn results
  localparam logic [2:0] RESULT_NONE = 3'd0;
  localparam logic [2:0] RESULT_GOOD = 3'd1;
  localparam logic [2:0] RESULT_NOTHING = 3'd2;
  localparam logic [2:0] RESULT_NO_ROOM = 3'd3;
  localparam logic [2:0] RESULT_VERIFY = 3'd4;
  localparam logic [2:0] RESULT_NOT_FOUND = 3'd5;

  typedef enum logic [4:0] {
    ST_LOAD_START,
    ST_IDLE,
    ST_READ,
    ST_SCAN,
    ST_MARKER,
    ST_HEADER,
    ST_WALK,
    ST_FETCHED,
    ST_CHECK,
    ST_GOOD,
    ST_BAD,
    ST_SETTLE,
    ST_SCAN_END,
    ST_INIT,
    ST_SIZE,
    ST_FIT,
    ST_PROG_SCAN,
    ST_PROG_SET,
    ST_PROG_PULSE,
    ST_PROG_GAP,
    ST_VERIFY,
    ST_ENCODE,
    ST_FINISH
  } state_e;

  // What a programmed word is followed by
  typedef enum logic [1:0] {
    NEXT_HEADER,
    NEXT_PAYLOAD,
    NEXT_CHECK,
    NEXT_DONE
  } prog_next_e;

  state_e state;
  logic ready;
  logic busy;
  logic burning;
  state_e read_return;
  state_e settle_return;
  prog_next_e prog_next;
  logic [1:0] read_wait;
  logic [2:0] settle_wait;
  logic [EFUSE_DATA_W-1:0] word;

  // Search
  walk_mode_e scan_mode;
  logic [WORD_W-1:0] scan_addr;
  logic [WORD_W-1:0] image_addr;
  logic [WORD_W-1:0] fetch_addr;
  logic [WORD_W-1:0] high_next;
  logic [WORD_W-1:0] valid_end;
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] consumed;
  logic [WORD_W-1:0] payload_words;
  logic [EFUSE_DATA_W-1:0] check;
  logic found;

  // Word buffer
  logic [EFUSE_DATA_W-1:0] buffer;
  logic [FILL_W-1:0] fill;

  // Burn
  logic [WORD_W-1:0] burn_start;
  logic [WORD_W-1:0] prog_addr;
  logic [EFUSE_DATA_W-1:0] prog_word;
  logic [EFUSE_BIT_W:0] prog_bit;
  logic [LENGTH_W-1:0] pulse_left;
  logic [LENGTH_W-1:0] size_bits;
  logic any_set;
  logic verify_fail;

  // Walker
  logic walk_start;
  walk_mode_e walk_mode;
  logic walk_commit;
  logic walk_running;
  logic walk_dead;
  logic bit_req;
  logic bit_write;
  logic bit_wdata;
  logic bit_ack;
  logic bit_fail;
  logic bit_rdata;
  logic walk_shift;
  logic walk_si;
  logic capture;
  logic update;

  // Decode of the word just read
  logic [LENGTH_W-1:0] header_length;
  logic header_ok;
  logic [PAYLOAD_W-1:0] header_words;
  logic [PAYLOAD_W:0] header_check_addr;
  logic [WORD_W-1:0] word_after;
  logic [EFUSE_DATA_W-1:0] check_next;
  logic [PAYLOAD_W-1:0] size_words;
  logic [PAYLOAD_W:0] burn_end;

  function automatic logic [EFUSE_DATA_W-1:0] check_step(input logic [EFUSE_DATA_W-1:0] value,
                                                         input logic [EFUSE_DATA_W-1:0] data);
    return {value[EFUSE_DATA_W-2:0], value[EFUSE_DATA_W-1]} ^ data;
  endfunction

  assign header_length = word[LENGTH_W-1:0];
  assign header_ok = word[EFUSE_DATA_W-1:LENGTH_W] == ~header_length;
  assign header_words = PAYLOAD_W'((32'(header_length) + 32'd31) >> 5);
  assign header_check_addr = (PAYLOAD_W + 1)'(image_addr) + (PAYLOAD_W + 1)'(2) +
      (PAYLOAD_W + 1)'(header_words);
  assign word_after = image_addr + WORD_W'(3) + payload_words;
  assign check_next = check_step(check, word);
  assign size_words = PAYLOAD_W'((32'(size_bits) + 32'd31) >> 5);
  assign burn_end = (PAYLOAD_W + 1)'(host.next_word) + (PAYLOAD_W + 1)'(size_words) +
      (PAYLOAD_W + 1)'(3);

  // Image bits for the walker: reads from the payload, emits into the buffer
  always_comb begin
    bit_ack  = 1'b0;
    bit_fail = 1'b0;
    if (bit_req) begin
      if (state == ST_WALK && !bit_write) begin
        bit_fail = consumed == length;
        bit_ack  = bit_fail || fill != '0;
      end else if (state == ST_SIZE && bit_write) begin
        bit_ack = 1'b1;
      end else if (state == ST_ENCODE && bit_write) begin
        bit_ack = fill != FILL_W'(EFUSE_DATA_W);
      end
    end
  end

  assign bit_rdata = buffer[0];

  cmb_fuse_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (walk_start),
      .mode       (walk_mode),
      .commit     (walk_commit),
      .running    (walk_running),
      .dead       (walk_dead),
      .bit_req    (bit_req),
      .bit_write  (bit_write),
      .bit_wdata  (bit_wdata),
      .bit_ack    (bit_ack),
      .bit_fail   (bit_fail),
      .bit_rdata  (bit_rdata),
      .chain_shift(walk_shift),
      .chain_si   (walk_si),
      .chain_so   (chain.so)
  );

  assign host.ready = ready;
  assign host.busy = busy;
  assign host.burning = burning;

  assign chain.shift = walk_shift;
  assign chain.si = walk_si;
  assign chain.capture = capture;
  assign chain.update = update;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_LOAD_START;
      read_return <= ST_IDLE;
      settle_return <= ST_IDLE;
      prog_next <= NEXT_DONE;
      read_wait <= '0;
      settle_wait <= '0;
      word <= '0;
      scan_mode <= MODE_LOAD;
      scan_addr <= '0;
      image_addr <= '0;
      fetch_addr <= '0;
      high_next <= '0;
      valid_end <= '0;
      length <= '0;
      consumed <= '0;
      payload_words <= '0;
      check <= '0;
      found <= 1'b0;
      buffer <= '0;
      fill <= '0;
      burn_start <= '0;
      prog_addr <= '0;
      prog_word <= '0;
      prog_bit <= '0;
      pulse_left <= '0;
      size_bits <= '0;
      any_set <= 1'b0;
      verify_fail <= 1'b0;
      walk_start <= 1'b0;
      walk_mode <= MODE_LOAD;
      walk_commit <= 1'b0;
      capture <= 1'b0;
      update <= 1'b0;
      efuse_addr <= '0;
      efuse_rd <= 1'b0;
      efuse_pgm <= 1'b0;
      efuse_bit <= '0;
      ready <= 1'b0;
      busy <= 1'b1;
      burning <= 1'b0;
      host.images <= '0;
      host.bad_images <= '0;
      host.next_word <= '0;
      host.burn_result <= RESULT_NONE;
      host.burn_err <= 1'b0;
      host.image_err <= 1'b0;
    end else begin
      efuse_rd <= 1'b0;
      walk_start <= 1'b0;
      walk_commit <= 1'b0;
      capture <= 1'b0;
      update <= 1'b0;
      host.burn_err <= 1'b0;
      host.image_err <= 1'b0;

      // Image bits
      if (bit_ack && !bit_fail) begin
        if (bit_write) begin
          if (state == ST_SIZE) begin
            size_bits <= size_bits + LENGTH_W'(1);
            any_set   <= any_set || bit_wdata;
          end else begin
            buffer[fill[4:0]] <= bit_wdata;
            fill <= fill + FILL_W'(1);
          end
        end else begin
          buffer <= buffer >> 1;
          fill <= fill - FILL_W'(1);
          consumed <= consumed + LENGTH_W'(1);
        end
      end

      case (state)
        // Power-up load
        ST_LOAD_START: begin
          scan_mode <= MODE_LOAD;
          scan_addr <= '0;
          high_next <= '0;
          valid_end <= '0;
          state <= ST_SCAN;
        end

        ST_IDLE: begin
          if (host.burn) begin
            busy <= 1'b1;
            burning <= 1'b1;
            host.burn_result <= RESULT_NONE;
            verify_fail <= 1'b0;
            capture <= 1'b1;
            settle_wait <= 3'(CHAIN_WAIT);
            settle_return <= ST_INIT;
            state <= ST_SETTLE;
          end
        end

        // One word read: strobe, two cycles of latency, then the data
        ST_READ: begin
          read_wait <= read_wait - 2'd1;
          if (read_wait == '0) begin
            word <= efuse_rdata;
            if (efuse_rdata != '0 && efuse_addr + WORD_W'(1) > high_next) begin
              high_next <= efuse_addr + WORD_W'(1);
            end
            state <= read_return;
          end
        end

        // Marker search
        ST_SCAN: begin
          if (scan_addr == ARRAY_END) begin
            state <= ST_SCAN_END;
          end else begin
            efuse_rd <= 1'b1;
            efuse_addr <= scan_addr[EFUSE_ADDR_W-1:0];
            read_wait <= 2'(READ_WAIT);
            read_return <= ST_MARKER;
            state <= ST_READ;
          end
        end

        ST_MARKER: begin
          image_addr <= scan_addr;
          if (word != MARKER) begin
            scan_addr <= scan_addr + WORD_W'(1);
            state <= ST_SCAN;
          end else if (scan_addr + WORD_W'(2) > LAST_WORD) begin
            state <= ST_BAD;
          end else begin
            check <= check_step(CHECK_SEED, word);
            efuse_rd <= 1'b1;
            efuse_addr <= scan_addr[EFUSE_ADDR_W-1:0] + EFUSE_ADDR_W'(1);
            read_wait <= 2'(READ_WAIT);
            read_return <= ST_HEADER;
            state <= ST_READ;
          end
        end

        ST_HEADER: begin
          length <= header_length;
          payload_words <= WORD_W'(header_words);
          consumed <= '0;
          fill <= '0;
          fetch_addr <= image_addr + WORD_W'(2);
          check <= check_next;
          if (!header_ok || header_check_addr > (PAYLOAD_W + 1)'(LAST_WORD)) begin
            state <= ST_BAD;
          end else begin
            walk_start <= 1'b1;
            walk_mode <= scan_mode;
            state <= ST_WALK;
          end
        end

        // Payload: fetch a word whenever the walker wants a bit and none is left
        ST_WALK: begin
          if (!walk_start && !walk_running) begin
            if (walk_dead || consumed != length) begin
              state <= ST_BAD;
            end else begin
              efuse_rd <= 1'b1;
              efuse_addr <= fetch_addr[EFUSE_ADDR_W-1:0];
              read_wait <= 2'(READ_WAIT);
              read_return <= ST_CHECK;
              state <= ST_READ;
            end
          end else if (bit_req && !bit_write && !bit_ack) begin
            efuse_rd <= 1'b1;
            efuse_addr <= fetch_addr[EFUSE_ADDR_W-1:0];
            read_wait <= 2'(READ_WAIT);
            read_return <= ST_FETCHED;
            state <= ST_READ;
          end
        end

        ST_FETCHED: begin
          buffer <= word;
          fill <= FILL_W'(EFUSE_DATA_W);
          check <= check_next;
          fetch_addr <= fetch_addr + WORD_W'(1);
          state <= ST_WALK;
        end

        ST_CHECK: begin
          state <= (word == check) ? ST_GOOD : ST_BAD;
        end

        ST_GOOD: begin
          scan_addr <= word_after;
          if (word_after > valid_end) begin
            valid_end <= word_after;
          end
          state <= ST_SCAN;
          if (scan_mode == MODE_LOAD) begin
            update <= 1'b1;
            if (host.images != '1) begin
              host.images <= host.images + 8'd1;
            end
            settle_wait <= 3'(CHAIN_WAIT);
            settle_return <= ST_SCAN;
            state <= ST_SETTLE;
          end else if (scan_mode == MODE_MATCH) begin
            walk_commit <= 1'b1;
          end else if (image_addr == burn_start) begin
            found <= 1'b1;
          end
        end

        // A bad image: the search goes on at the word after its marker
        ST_BAD: begin
          scan_addr <= image_addr + WORD_W'(1);
          state <= ST_SCAN;
          if (scan_mode == MODE_LOAD) begin
            host.image_err <= 1'b1;
            if (host.bad_images != '1) begin
              host.bad_images <= host.bad_images + 8'd1;
            end
          end
        end

        // Chain commands take effect through the group registers
        ST_SETTLE: begin
          settle_wait <= settle_wait - 3'd1;
          if (settle_wait == '0) begin
            if (settle_return == ST_INIT) begin
              walk_start <= 1'b1;
              walk_mode  <= MODE_INIT;
            end
            state <= settle_return;
          end
        end

        ST_SCAN_END: begin
          host.next_word <= (high_next > valid_end) ? high_next : valid_end;
          if (scan_mode == MODE_LOAD) begin
            ready <= 1'b1;
            busy  <= 1'b0;
            state <= ST_IDLE;
          end else if (scan_mode == MODE_MATCH) begin
            size_bits <= '0;
            any_set <= 1'b0;
            fill <= '0;
            walk_start <= 1'b1;
            walk_mode <= MODE_SIZE;
            state <= ST_SIZE;
          end else begin
            state <= ST_FINISH;
          end
        end

        // Burn: present values, then the existing images against them
        ST_INIT: begin
          if (!walk_start && !walk_running) begin
            scan_mode <= MODE_MATCH;
            scan_addr <= '0;
            high_next <= '0;
            valid_end <= '0;
            state <= ST_SCAN;
          end
        end

        ST_SIZE: begin
          if (!walk_start && !walk_running) begin
            state <= ST_FIT;
          end
        end

        ST_FIT: begin
          fill <= '0;
          if (!any_set) begin
            host.burn_result <= RESULT_NOTHING;
            state <= ST_FINISH;
          end else if (burn_end > (PAYLOAD_W + 1)'(ARRAY_END)) begin
            host.burn_result <= RESULT_NO_ROOM;
            host.burn_err <= 1'b1;
            state <= ST_FINISH;
          end else begin
            burn_start <= host.next_word;
            prog_addr <= host.next_word;
            prog_word <= MARKER;
            prog_bit <= '0;
            check <= check_step(CHECK_SEED, MARKER);
            prog_next <= NEXT_HEADER;
            state <= ST_PROG_SCAN;
          end
        end

        // Programming: one pulse per 1 bit, ascending, then a read-back
        ST_PROG_SCAN: begin
          if (prog_bit == (EFUSE_BIT_W + 1)'(EFUSE_DATA_W)) begin
            efuse_rd <= 1'b1;
            efuse_addr <= prog_addr[EFUSE_ADDR_W-1:0];
            read_wait <= 2'(READ_WAIT);
            read_return <= ST_VERIFY;
            state <= ST_READ;
          end else if (prog_word[prog_bit[EFUSE_BIT_W-1:0]]) begin
            efuse_addr <= prog_addr[EFUSE_ADDR_W-1:0];
            efuse_bit <= prog_bit[EFUSE_BIT_W-1:0];
            state <= ST_PROG_SET;
          end else begin
            prog_bit <= prog_bit + (EFUSE_BIT_W + 1)'(1);
          end
        end

        ST_PROG_SET: begin
          efuse_pgm <= 1'b1;
          pulse_left <= (host.pulse_width == '0) ? LENGTH_W'(1) : host.pulse_width;
          state <= ST_PROG_PULSE;
        end

        ST_PROG_PULSE: begin
          pulse_left <= pulse_left - LENGTH_W'(1);
          if (pulse_left == LENGTH_W'(1)) begin
            efuse_pgm <= 1'b0;
            state <= ST_PROG_GAP;
          end
        end

        ST_PROG_GAP: begin
          prog_bit <= prog_bit + (EFUSE_BIT_W + 1)'(1);
          state <= ST_PROG_SCAN;
        end

        ST_VERIFY: begin
          prog_bit  <= '0;
          prog_addr <= prog_addr + WORD_W'(1);
          if (word != prog_word) begin
            verify_fail <= 1'b1;
            state <= ST_SCAN;
            scan_mode <= MODE_CHECK;
            scan_addr <= '0;
            high_next <= '0;
            valid_end <= '0;
            found <= 1'b0;
          end else begin
            case (prog_next)
              NEXT_HEADER: begin
                prog_word <= {~size_bits, size_bits};
                check <= check_step(check, {~size_bits, size_bits});
                prog_next <= NEXT_PAYLOAD;
                state <= ST_PROG_SCAN;
              end
              NEXT_PAYLOAD: begin
                if (fill == '0) begin
                  walk_start <= 1'b1;
                  walk_mode  <= MODE_ENCODE;
                end
                fill  <= '0;
                state <= ST_ENCODE;
              end
              NEXT_CHECK: begin
                prog_word <= check;
                prog_next <= NEXT_DONE;
                state <= ST_PROG_SCAN;
              end
              default: begin
                scan_mode <= MODE_CHECK;
                scan_addr <= '0;
                high_next <= '0;
                valid_end <= '0;
                found <= 1'b0;
                state <= ST_SCAN;
              end
            endcase
          end
        end

        // Payload words from the encode walk
        ST_ENCODE: begin
          if (fill == FILL_W'(EFUSE_DATA_W)) begin
            prog_word <= buffer;
            check <= check_step(check, buffer);
            prog_next <= NEXT_PAYLOAD;
            state <= ST_PROG_SCAN;
          end else if (!walk_start && !walk_running) begin
            if (fill != '0) begin
              prog_word <= buffer & ((32'd1 << fill[4:0]) - 32'd1);
              check <= check_step(check, buffer & ((32'd1 << fill[4:0]) - 32'd1));
              prog_next <= NEXT_CHECK;
            end else begin
              prog_word <= check;
              prog_next <= NEXT_DONE;
            end
            state <= ST_PROG_SCAN;
          end
        end

        ST_FINISH: begin
          busy <= 1'b0;
          burning <= 1'b0;
          if (scan_mode == MODE_CHECK) begin
            if (verify_fail) begin
              host.burn_result <= RESULT_VERIFY;
              host.burn_err <= 1'b1;
            end else if (found) begin
              host.burn_result <= RESULT_GOOD;
            end else begin
              host.burn_result <= RESULT_NOT_FOUND;
              host.burn_err <= 1'b1;
            end
          end
          state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
