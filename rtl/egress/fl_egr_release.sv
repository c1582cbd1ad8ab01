// Release queue of one egress port, one entry for every cell of the buffer.
module fl_egr_release
  import fl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // PUSH
    input  logic         i_push,
    input  fl_cell_t     i_cell,
    input  fl_rel_drop_e i_drop,
    output logic         o_full,

    // HEAD
    output logic         o_valid,
    output fl_cell_t     o_cell,
    output fl_rel_drop_e o_drop,
    input  logic         i_ready
);

  typedef struct packed {
    fl_rel_drop_e drop;
    fl_cell_t     head;
  } entry_t;

  localparam int LANES = 4;  // entries in a RAM word, so the queue fits one 128-word macro
  localparam int ENTRY_W = $bits(entry_t);
  localparam int WORDS = NUM_CELLS / LANES;
  localparam int WORD_AW = $clog2(WORDS);
  localparam int WORD_CW = WORD_AW + 1;
  localparam int LANE_CW = $clog2(LANES + 1);
  localparam int OUT_DEPTH = 3;  // the head can drain every cycle without looking at i_ready
  localparam int OUT_CW = 2;

  // Every entry names the head cell of a different frame that keeps its cells until the release
  // is taken, so the queue never holds more entries than the buffer has cells. Entries leave in
  // order: output stage, unpacked word, RAM, gather register.

  // STATE
  entry_t [        LANES-2:0] gather_r;
  logic   [      LANE_CW-1:0] gather_count_r;
  logic   [      WORD_AW-1:0] wr_ptr_r;
  logic   [      WORD_AW-1:0] rd_ptr_r;
  logic   [      WORD_CW-1:0] word_count_r;
  logic                       read_r;
  entry_t [        LANES-1:0] unpack_r;
  logic   [      LANE_CW-1:0] unpack_count_r;
  entry_t [    OUT_DEPTH-1:0] out_r;
  logic   [       OUT_CW-1:0] out_count_r;

  // MOVES
  logic                       out_room;
  logic                       behind_empty;
  logic                       take_unpack;
  logic                       take_gather;
  logic                       bypass;
  logic                       out_push;
  entry_t                     push_entry;
  entry_t                     out_push_entry;
  logic   [       OUT_CW-1:0] out_count_nxt;
  logic                       pop;
  logic                       push_gather;
  logic   [      LANE_CW-1:0] gather_left;
  logic                       word_write;
  logic                       word_read;
  logic   [LANES*ENTRY_W-1:0] word_wdata;
  logic   [LANES*ENTRY_W-1:0] word_rdata;

  assign pop = o_valid && i_ready;
  assign out_room = (out_count_r != OUT_CW'(OUT_DEPTH));
  assign behind_empty = (unpack_count_r == '0) && !read_r && (word_count_r == '0);
  assign take_unpack = (unpack_count_r != '0) && out_room;
  assign take_gather = behind_empty && (gather_count_r != '0) && out_room;
  assign bypass = i_push && behind_empty && (gather_count_r == '0) && out_room;
  assign out_push = take_unpack || take_gather || bypass;
  assign push_entry = '{drop: i_drop, head: i_cell};
  assign out_push_entry = take_unpack ? unpack_r[0] : (take_gather ? gather_r[0] : push_entry);
  assign out_count_nxt = out_count_r + OUT_CW'(out_push) - OUT_CW'(pop);

  assign push_gather = i_push && !bypass;
  assign gather_left = gather_count_r - LANE_CW'(take_gather);
  assign word_write = push_gather && (gather_left == LANE_CW'(LANES - 1));
  assign word_read = (word_count_r != '0) && !read_r && (unpack_count_r == '0);
  assign word_wdata = {push_entry, gather_r};

  // RAM
  fl_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(LANES * ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (word_write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(word_wdata),
      .i_rd_en  (word_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(word_rdata)
  );

  // COUNTS AND POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_count_r <= '0;
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      word_count_r   <= '0;
      read_r         <= 1'b0;
      unpack_count_r <= '0;
      out_count_r    <= '0;
    end else begin
      gather_count_r <= word_write ? '0 : gather_left + LANE_CW'(push_gather);
      if (word_write) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (word_read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      word_count_r <= word_count_r + WORD_CW'(word_write) - WORD_CW'(word_read);
      read_r <= word_read;
      if (read_r) begin
        unpack_count_r <= LANE_CW'(LANES);
      end else if (take_unpack) begin
        unpack_count_r <= unpack_count_r - 1'b1;
      end
      out_count_r <= out_count_nxt;
    end
  end

  // ENTRIES
  // Each group shifts towards entry 0 as it gives one up, and a new entry lands behind the rest.
  always_ff @(posedge i_clk) begin
    if (take_gather) begin
      for (int k = 0; k < LANES - 2; k++) begin
        gather_r[k] <= gather_r[k+1];
      end
    end
    if (push_gather && !word_write) begin
      gather_r[gather_left] <= push_entry;
    end

    if (read_r) begin
      unpack_r <= word_rdata;
    end else if (take_unpack) begin
      for (int k = 0; k < LANES - 1; k++) begin
        unpack_r[k] <= unpack_r[k+1];
      end
    end

    if (pop) begin
      for (int k = 0; k < OUT_DEPTH - 1; k++) begin
        out_r[k] <= out_r[k+1];
      end
    end
    if (out_push) begin
      out_r[out_count_nxt-1'b1] <= out_push_entry;
    end
  end

  assign o_valid = (out_count_r != '0);
  assign o_cell  = out_r[0].head;
  assign o_drop  = out_r[0].drop;
  assign o_full  = (word_count_r == WORD_CW'(WORDS));

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_push && o_full) && !(read_r && (unpack_count_r != '0)))
  else $error("fl_egr_release: release lost");
`endif

endmodule
