// Free-list proof of fl_buf_free: tracked cell, count parts and ownership balance.
module fl_buf_free_props
  import fl_pkg::*;
#(
  localparam int PREFETCH_DEPTH = 4,
  localparam int PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1)
) (
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic                      i_push,
  input logic                      i_pop,
  input logic                      o_head_valid,
  input fl_cell_t                  o_head,
  input logic                      filled_r,
  input fl_cell_t                  fill_idx_r,
  input logic                      push,
  input fl_cell_t                  push_cell,
  input logic                      bypass,
  input logic                      body_push,
  input logic                      body_read,
  input fl_cell_t                  wr_ptr_r,
  input fl_cell_t                  rd_ptr_r,
  input logic [CNT_CELLS_W-1:0]    body_count_r,
  input logic                      inflight_r,
  input fl_cell_t                  ram_rdata,
  input logic [CNT_CELLS_W-1:0]    count_r,
  input fl_cell_t                  body_mem[NUM_CELLS],
  input fl_cell_t                  prefetch_mem[PREFETCH_DEPTH],
  input logic [1:0]                prefetch_rd_ptr,
  input logic [1:0]                prefetch_wr_ptr,
  input logic [PREFETCH_CNT_W-1:0] prefetch_count
);

  localparam logic [1:0] IN_BODY = 2'd0;
  localparam logic [1:0] IN_FLIGHT = 2'd1;
  localparam logic [1:0] IN_PREFETCH = 2'd2;

  logic pop;

  assign pop = i_pop && o_head_valid;

  // HELD CELLS
  // Cells popped and not yet returned. After the fill, free and held cells
  // always add up to NUM_CELLS.
  logic [CNT_CELLS_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + CNT_CELLS_W'(pop) - CNT_CELLS_W'(filled_r && i_push);
    end
  end

  // TRACKED CELL
  // Any push may be picked. Its place is followed through the RAM body, the
  // read in flight and the prefetch FIFO, with the number of cells ahead of it.
`ifdef FORMAL
  (* anyseq *) wire choose;
`else
  logic choose;
  always_ff @(negedge i_clk) choose <= ($urandom_range(0, 7) == 0);
`endif

  logic                   armed_r;
  logic [1:0]             where_r;
  fl_cell_t               body_slot_r;
  logic [1:0]             prefetch_slot_r;
  fl_cell_t               value_r;
  logic [CNT_CELLS_W-1:0] ahead_r;
  logic                   leave;
  logic                   arm;

  assign leave = armed_r && pop && (ahead_r == '0);
  assign arm   = !armed_r && push && choose;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
    end else if (arm) begin
      armed_r <= 1'b1;
      where_r <= bypass ? IN_PREFETCH : IN_BODY;
      ahead_r <= count_r - CNT_CELLS_W'(pop);
    end else if (armed_r) begin
      armed_r <= !leave;
      ahead_r <= ahead_r - CNT_CELLS_W'(pop && !leave);
      if (where_r == IN_BODY && body_read && rd_ptr_r == body_slot_r) begin
        where_r <= IN_FLIGHT;
      end
      if (where_r == IN_FLIGHT) begin
        where_r <= IN_PREFETCH;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (arm) begin
      value_r         <= push_cell;
      body_slot_r     <= wr_ptr_r;
      prefetch_slot_r <= prefetch_wr_ptr;
    end else if (armed_r && where_r == IN_FLIGHT) begin
      prefetch_slot_r <= prefetch_wr_ptr;
    end
  end

  // PLACE OF THE TRACKED CELL
  fl_cell_t   body_offset;
  logic [1:0] prefetch_offset;
  logic       place_ok;

  assign body_offset     = body_slot_r - rd_ptr_r;
  assign prefetch_offset = prefetch_slot_r - prefetch_rd_ptr;

  always_comb begin
    place_ok = 1'b1;
    if (armed_r) begin
      unique case (where_r)
        IN_BODY: begin
          place_ok = body_mem[body_slot_r] == value_r
              && CNT_CELLS_W'(body_offset) < body_count_r
              && ahead_r == CNT_CELLS_W'(prefetch_count) + CNT_CELLS_W'(inflight_r)
                            + CNT_CELLS_W'(body_offset);
        end
        IN_FLIGHT: begin
          place_ok = inflight_r && ram_rdata == value_r
              && ahead_r == CNT_CELLS_W'(prefetch_count);
        end
        IN_PREFETCH: begin
          place_ok = prefetch_mem[prefetch_slot_r] == value_r
              && PREFETCH_CNT_W'(prefetch_offset) < prefetch_count
              && ahead_r == CNT_CELLS_W'(prefetch_offset);
        end
        default: place_ok = 1'b0;
      endcase
    end
  end

  logic count_ok;

  assign count_ok = count_r == body_count_r + CNT_CELLS_W'(inflight_r)
                                + CNT_CELLS_W'(prefetch_count)
      && (count_r == '0 || o_head_valid || inflight_r)
      && (!o_head_valid || count_r != '0)
      && (CNT_CELLS_W + 1)'(count_r) + (CNT_CELLS_W + 1)'(held_r)
         == (filled_r ? (CNT_CELLS_W + 1)'(NUM_CELLS) : (CNT_CELLS_W + 1)'(fill_idx_r))
      && count_r <= CNT_CELLS_W'(NUM_CELLS) && body_count_r <= count_r
      && prefetch_count <= PREFETCH_CNT_W'(PREFETCH_DEPTH)
      && wr_ptr_r == rd_ptr_r + CELL_W'(body_count_r)
      && prefetch_wr_ptr == prefetch_rd_ptr + 2'(prefetch_count)
      && (PREFETCH_CNT_W + 1)'(prefetch_count) + (PREFETCH_CNT_W + 1)'(inflight_r)
         <= (PREFETCH_CNT_W + 1)'(PREFETCH_DEPTH);

  // ONE-EXPRESSION FORM FOR THE PROOF
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // ENVIRONMENT
  // Cells come back only after the fill and only while some are held, and a pop
  // waits for a head.
  m_return : assume property (@(posedge i_clk) !i_push || (filled_r && held_r != '0));
  m_pop : assume property (@(posedge i_clk) !i_pop || o_head_valid);

  f_head_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !leave || (where_r == IN_PREFETCH && o_head == value_r));
  f_place : assert property (@(posedge i_clk) disable iff (!i_rst_n) place_ok);
  f_counts : assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);

  logic via_ram_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      via_ram_r <= 1'b0;
    end else if (armed_r && where_r == IN_FLIGHT) begin
      via_ram_r <= 1'b1;
    end
  end

  c_through_ram : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    leave && via_ram_r && !inflight_r);

  // CONCURRENT FORM FOR SIMULATION
  // a_count_parts of the unit covers part of f_counts. The head may be missing
  // for a cycle while the last free cells are read from the RAM, which is why
  // f_counts allows a read in flight.
`else
  a_head_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leave |-> where_r == IN_PREFETCH && o_head == value_r)
  else $error("fl_buf_free: tracked cell left out of order or changed");
  a_place : assert property (@(posedge i_clk) disable iff (!i_rst_n) place_ok)
  else $error("fl_buf_free: tracked cell lost");
  a_counts : assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok)
  else $error("fl_buf_free: free and held cells do not add up");
`endif

endmodule

bind fl_buf_free fl_buf_free_props u_buf_free_props (
  .body_mem       (u_body.g_array.mem_r),
  .prefetch_mem   (u_prefetch.mem_r),
  .prefetch_rd_ptr(u_prefetch.rd_ptr_r),
  .prefetch_wr_ptr(u_prefetch.wr_ptr_r),
  .prefetch_count (prefetch_count),
  .*
);
