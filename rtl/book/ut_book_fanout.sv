// Fan-out table: four (valid, pair) lanes per slot in one single-port RAM.
// The main path reads a word at a BBO's lookup result and always gets the
// port. A software write changes one lane, so it reads the word, merges the
// lane and writes it back, each access in a cycle the main path leaves free.
module ut_book_fanout
  import ut_pkg::*;
  import ut_book_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Initialisation walk
    input logic  i_walk,
    input slot_t i_walk_slot,

    // Main-path read, data the next cycle
    input  logic     i_fetch,
    input  slot_t    i_fetch_slot,
    output fo_word_t o_fetch_word,

    // Software lane write
    input  logic  i_wr_valid,
    input  slot_t i_wr_slot,
    input  lane_t i_wr_lane,
    input  pair_t i_wr_pair,
    input  logic  i_wr_enable,
    output logic  o_wr_done
);

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_READ,
    WR_MERGE,
    WR_WRITE,
    WR_DONE
  } wr_state_e;

  wr_state_e wr_state_r, wr_state_nxt;
  fo_word_t merged_r;

  logic ram_en;
  logic ram_we;
  slot_t ram_addr;
  fo_word_t ram_wdata;
  fo_word_t ram_rdata;
  logic [FO_WORD_W-1:0] ram_rdata_bits;

  // Port: walk, then fetch, then the software write
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = i_wr_slot;
    ram_wdata = merged_r;
    wr_state_nxt = wr_state_r;

    if (i_walk) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = i_walk_slot;
      ram_wdata = '0;
    end else if (i_fetch) begin
      ram_en   = 1'b1;
      ram_addr = i_fetch_slot;
    end

    case (wr_state_r)
      WR_IDLE: begin
        if (i_wr_valid && !i_walk) begin
          wr_state_nxt = WR_READ;
        end
      end
      WR_READ: begin
        if (!i_fetch) begin
          ram_en = 1'b1;
          wr_state_nxt = WR_MERGE;
        end
      end
      WR_MERGE: begin
        wr_state_nxt = WR_WRITE;
      end
      WR_WRITE: begin
        if (!i_fetch) begin
          ram_en = 1'b1;
          ram_we = 1'b1;
          wr_state_nxt = WR_DONE;
        end
      end
      WR_DONE: begin
        wr_state_nxt = WR_IDLE;
      end
      default: begin
        wr_state_nxt = WR_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
    end else begin
      wr_state_r <= wr_state_nxt;
    end
  end

  // The read data is taken the cycle it appears, before a fetch replaces it
  always_ff @(posedge i_clk) begin
    if (wr_state_r == WR_MERGE) begin
      merged_r <= ram_rdata;
      merged_r[i_wr_lane] <= '{valid: i_wr_enable, pair: i_wr_pair};
    end
  end

  ut_ram_1p #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH(FO_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(FO_WORD_W'(ram_wdata)),
      .o_rdata(ram_rdata_bits)
  );

  assign ram_rdata = fo_word_t'(ram_rdata_bits);
  assign o_fetch_word = ram_rdata;
  assign o_wr_done = (wr_state_r == WR_DONE);

`ifndef SYNTHESIS
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_state_r != WR_IDLE) |-> i_wr_valid)
  else $error("ut_book_fanout: write request dropped before done");

  a_no_walk_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_state_r != WR_IDLE) |-> !i_walk)
  else $error("ut_book_fanout: walk during a software write");
`endif

endmodule
