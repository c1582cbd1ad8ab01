// Cell allocator and word writer of one ingress port.
module fl_ing_write
  import fl_pkg::*;
  import fl_ing_defs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // WORDS
    input  logic         i_word_valid,
    input  fl_ing_word_t i_word,
    output logic         o_word_pop,

    // LOOKUP RESULTS
    input  logic       i_vl_valid,
    input  fl_ing_vl_t i_vl,
    output logic       o_vl_pop,

    // ALLOCATION
    output logic          o_alloc_valid,
    input  logic          i_alloc_ready,
    output fl_alloc_req_t o_alloc,
    input  logic          i_alloc_rsp_valid,
    input  fl_alloc_rsp_t i_alloc_rsp,

    // CELL WRITES
    output logic       o_wr_valid,
    input  logic       i_wr_ready,
    output fl_wr_req_t o_wr,

    // STORE RESULT
    output logic          o_store_push,
    output fl_ing_store_t o_store,
    input  logic          i_store_full
);

  typedef enum logic [1:0] {
    W_START,  // wait for the first word and its lookup result
    W_ALLOC,  // cell requested
    W_DATA,   // writing words
    W_SKIP    // discarding words
  } write_state_e;

  localparam int WR_QUEUE_DEPTH = 2;

  write_state_e                           state_r;
  write_state_e                           state_nxt;
  fl_ing_vl_t                             vl_r;
  logic                                   refused_r;
  logic                                   refused_nxt;
  logic          [            DROP_W-1:0] refuse_reason_r;
  logic          [            DROP_W-1:0] refuse_reason_nxt;
  fl_cell_t                               head_r;
  fl_cell_t                               head_nxt;
  fl_cell_t                               cell_r;
  fl_cell_t                               cell_nxt;
  logic          [          NCELLS_W-1:0] ncells_r;
  logic          [          NCELLS_W-1:0] ncells_nxt;
  logic          [      FRAME_WORD_W-1:0] word_r;  // word index within the frame
  logic          [      FRAME_WORD_W-1:0] word_nxt;
  logic                                   alloc_valid_r;
  logic                                   alloc_valid_nxt;
  fl_alloc_req_t                          alloc_r;
  logic                                   alloc_out_r;
  logic                                   result_valid_r;
  fl_ing_store_t                          result_r;

  fl_ing_vl_t                             vl_none;
  logic                                   vl_load;
  logic                                   alloc_start;
  logic                                   alloc_more;
  logic                                   alloc_fire;
  logic                                   frame_done;
  logic                                   result_push;
  logic                                   queue_push;
  fl_wr_req_t                             queue_data;
  logic                                   queue_full;
  logic                                   queue_empty;
  logic          [$bits(fl_wr_req_t)-1:0] queue_head;

  assign alloc_fire = alloc_valid_r && i_alloc_ready;

  always_comb begin
    vl_none        = '0;
    vl_none.reason = DROP_UNKNOWN_VL;
  end

  // STATE MACHINE
  // Words go through a small write queue, so bank stalls never reach the word FIFO. A frame's
  // result is held until the queue has drained, and the next frame may allocate meanwhile but
  // writes nothing, so a commit never overtakes its data.
  always_comb begin
    state_nxt         = state_r;
    refused_nxt       = refused_r;
    refuse_reason_nxt = refuse_reason_r;
    head_nxt          = head_r;
    cell_nxt          = cell_r;
    ncells_nxt        = ncells_r;
    word_nxt          = word_r;
    alloc_valid_nxt   = alloc_valid_r && !i_alloc_ready;
    vl_load           = 1'b0;
    alloc_start       = 1'b0;
    alloc_more        = 1'b0;
    queue_push        = 1'b0;
    o_word_pop        = 1'b0;
    o_vl_pop          = 1'b0;
    frame_done        = 1'b0;

    unique case (state_r)
      W_START: begin
        if (i_word_valid && (!i_word.lookup || i_vl_valid)) begin
          vl_load           = 1'b1;
          o_vl_pop          = i_word.lookup;
          refused_nxt       = 1'b0;
          refuse_reason_nxt = DROP_NONE;
          ncells_nxt        = '0;
          word_nxt          = '0;
          if (i_word.lookup && i_vl.hit && (i_vl.dest_mask != '0)) begin
            alloc_valid_nxt = 1'b1;
            alloc_start     = 1'b1;
            state_nxt       = W_ALLOC;
          end else begin
            state_nxt = W_SKIP;
          end
        end
      end

      W_ALLOC: begin
        if (i_alloc_rsp_valid) begin
          if (i_alloc_rsp.ok) begin
            cell_nxt   = i_alloc_rsp.cell_idx;
            ncells_nxt = ncells_r + 1'b1;
            if (ncells_r == '0) begin
              head_nxt = i_alloc_rsp.cell_idx;
            end
            state_nxt = W_DATA;
          end else begin
            refused_nxt       = 1'b1;
            refuse_reason_nxt = i_alloc_rsp.reason;
            state_nxt         = W_SKIP;
          end
        end
      end

      W_DATA: begin
        if (i_word_valid) begin
          if (!i_word.has_data) begin
            if (!result_valid_r) begin
              o_word_pop = 1'b1;
              frame_done = 1'b1;
            end
          end else if (NCELLS_W'(word_r[FRAME_WORD_W-1:WORD_IDX_W]) == ncells_r) begin
            alloc_valid_nxt = 1'b1;
            alloc_more      = 1'b1;
            state_nxt       = W_ALLOC;
          end else if (!queue_full && !result_valid_r) begin
            queue_push = 1'b1;
            o_word_pop = 1'b1;
            word_nxt   = word_r + 1'b1;
            frame_done = i_word.last;
          end
        end
      end

      W_SKIP: begin
        if (i_word_valid && (!i_word.last || !result_valid_r)) begin
          o_word_pop = 1'b1;
          frame_done = i_word.last;
        end
      end

      default: begin
        state_nxt = W_START;
      end
    endcase

    if (frame_done) begin
      state_nxt = W_START;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= W_START;
      ncells_r      <= '0;
      word_r        <= '0;
      refused_r     <= 1'b0;
      alloc_valid_r <= 1'b0;
      alloc_out_r   <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      ncells_r      <= ncells_nxt;
      word_r        <= word_nxt;
      refused_r     <= refused_nxt;
      alloc_valid_r <= alloc_valid_nxt;
      alloc_out_r   <= (alloc_out_r || alloc_fire) && !i_alloc_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    refuse_reason_r <= refuse_reason_nxt;
    head_r          <= head_nxt;
    cell_r          <= cell_nxt;
  end

  // Frame VL and allocation request
  always_ff @(posedge i_clk) begin
    if (vl_load) begin
      vl_r <= i_word.lookup ? i_vl : vl_none;
    end
    if (alloc_start) begin
      alloc_r.cls        <= i_vl.cls;
      alloc_r.vl_idx     <= {i_word.data[35:32], i_word.data[47:40]};
      alloc_r.cell_quota <= i_vl.cell_quota;
      alloc_r.first      <= 1'b1;
      alloc_r.prev       <= '0;
    end else if (alloc_more) begin
      alloc_r.first <= 1'b0;
      alloc_r.prev  <= cell_r;
    end
  end

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc = alloc_r;

  // WRITE QUEUE
  // Forwarded PCFs carry TC - tr in the buffer; egress adds its own stamp.
  assign queue_data.cell_idx = cell_r;
  assign queue_data.word = word_r[WORD_IDX_W-1:0];
  assign queue_data.data = ((word_r == FRAME_WORD_W'(1)) && (vl_r.pcf_kind != '0)) ?
      {i_word.data[WORD_W-1:64], i_word.tc_lane} : i_word.data;

  fl_fifo #(
      .DEPTH(WR_QUEUE_DEPTH),
      .WIDTH($bits(fl_wr_req_t))
  ) u_wr_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (queue_data),
      .i_pop  (o_wr_valid && i_wr_ready),
      .o_data (queue_head),
      .o_full (queue_full),
      .o_empty(queue_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_wr_valid = !queue_empty;
  assign o_wr = queue_head;

  // RESULT
  assign result_push = result_valid_r && queue_empty && !i_store_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else if (frame_done) begin
      result_valid_r <= 1'b1;
    end else if (result_push) begin
      result_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_done) begin
      result_r.vl            <= vl_r;
      result_r.refused       <= refused_r;
      result_r.refuse_reason <= refuse_reason_r;
      result_r.head          <= head_r;
      result_r.ncells        <= ncells_r;
    end
  end

  assign o_store_push = result_push;
  assign o_store = result_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Stalled requests are compared with a copy taken when the stall began, so that every check
  // fits one single-cycle assertion.
  logic          alloc_stall_r;
  fl_alloc_req_t alloc_held_r;
  logic          wr_stall_r;
  fl_wr_req_t    wr_held_r;

  always_ff @(posedge i_clk) begin
    alloc_stall_r <= i_rst_n && o_alloc_valid && !i_alloc_ready;
    wr_stall_r    <= i_rst_n && o_wr_valid && !i_wr_ready;
    if (o_alloc_valid && !i_alloc_ready) begin
      alloc_held_r <= o_alloc;
    end
    if (o_wr_valid && !i_wr_ready) begin
      wr_held_r <= o_wr;
    end
  end

  logic alloc_twice;
  logic alloc_moved;
  logic alloc_unasked;
  logic wr_moved;
  logic bad_start;
  logic cells_over;
  logic result_busy;
  logic store_over;

  assign alloc_twice = alloc_valid_r && alloc_out_r;
  assign alloc_moved = alloc_stall_r && (!o_alloc_valid || (o_alloc != alloc_held_r));
  assign alloc_unasked = i_alloc_rsp_valid &&
      !((state_r == W_ALLOC) && (alloc_out_r || alloc_fire));
  assign wr_moved = wr_stall_r && (!o_wr_valid || (o_wr != wr_held_r));
  assign bad_start = (state_r == W_START) && i_word_valid && !i_word.first;
  assign cells_over = ncells_r > NCELLS_W'(MAX_FRAME_CELLS);
  assign result_busy = frame_done && result_valid_r;
  assign store_over = o_store_push && i_store_full;

  a_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(alloc_twice || alloc_moved || alloc_unasked || wr_moved || bad_start || cells_over ||
      result_busy || store_over))
  else begin
    if ($sampled(alloc_twice)) $error("fl_ing_write: more than one allocation outstanding");
    if ($sampled(alloc_moved)) $error("fl_ing_write: allocation request changed while stalled");
    if ($sampled(alloc_unasked)) $error("fl_ing_write: allocation response without a request");
    if ($sampled(wr_moved)) $error("fl_ing_write: write request changed while stalled");
    if ($sampled(bad_start)) $error("fl_ing_write: frame does not start with word 0");
    if ($sampled(cells_over)) $error("fl_ing_write: more cells than the longest frame");
    if ($sampled(result_busy)) begin
      $error("fl_ing_write: frame finished while the previous result is held");
    end
    if ($sampled(store_over)) $error("fl_ing_write: store result FIFO overflow");
  end
`endif

endmodule
