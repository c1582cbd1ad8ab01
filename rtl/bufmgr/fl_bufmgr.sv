// Buffer manager: cell banks, free list, quotas, reference counts and enqueue fan-out.
module fl_bufmgr
  import fl_pkg::*;
#(
    // Smaller than the package value only in unit layout runs
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = fl_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic    i_clk,
    input logic    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the quota fields are used here
    input fl_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // ALLOCATION
    input  logic          [NUM_PORTS-1:0] i_alloc_valid,
    output logic          [NUM_PORTS-1:0] o_alloc_ready,
    input  fl_alloc_req_t [NUM_PORTS-1:0] i_alloc,
    output logic          [NUM_PORTS-1:0] o_alloc_rsp_valid,
    output fl_alloc_rsp_t [NUM_PORTS-1:0] o_alloc_rsp,

    // WORD WRITES
    input  logic       [NUM_PORTS-1:0] i_wr_valid,
    output logic       [NUM_PORTS-1:0] o_wr_ready,
    input  fl_wr_req_t [NUM_PORTS-1:0] i_wr,

    // COMMITS
    input  logic       [NUM_PORTS-1:0] i_cmt_valid,
    output logic       [NUM_PORTS-1:0] o_cmt_ready,
    input  fl_commit_t [NUM_PORTS-1:0] i_cmt,

    // WORD READS
    input  logic       [NUM_PORTS-1:0] i_rd_valid,
    output logic       [NUM_PORTS-1:0] o_rd_ready,
    input  fl_rd_req_t [NUM_PORTS-1:0] i_rd,
    output logic       [NUM_PORTS-1:0] o_rd_rsp_valid,
    output fl_rd_rsp_t [NUM_PORTS-1:0] o_rd_rsp,

    // RELEASES
    input  logic     [NUM_PORTS-1:0] i_rel_valid,
    output logic     [NUM_PORTS-1:0] o_rel_ready,
    input  fl_cell_t [NUM_PORTS-1:0] i_rel_head,

    // ENQUEUE
    output logic      o_enq_valid,
    output fl_pmask_t o_enq_mask,
    output fl_desc_t  o_enq_desc,

    // STATUS
    output logic [CNT_CELLS_W-1:0] o_free_cells,
    output logic                   o_init_done
);

  logic                       init_done_r;
  logic                       filled;
  logic                       swept;
  logic                       free_valid;
  fl_cell_t                   free_head;
  logic     [CNT_CELLS_W-1:0] free_count;
  logic                       free_pop;
  logic                       free_push;
  fl_cell_t                   free_cell;
  logic                       link_we;
  fl_cell_t                   link_addr;
  fl_cell_t                   link_data;
  logic     [            1:0] ret_cls;
  logic     [     PORT_W-1:0] ret_port;
  logic                       vl_dec_valid;
  logic                       vl_dec_ready;
  logic     [   VL_IDX_W-1:0] vl_dec_idx;
  logic     [   NCELLS_W-1:0] vl_dec_cells;

  // INITIALIZATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else if (filled && swept) begin
      init_done_r <= 1'b1;
    end
  end

  assign o_init_done  = init_done_r;
  assign o_free_cells = free_count;

  // BANKS
  fl_buf_banks #(
      .NUM_PORTS(NUM_PORTS)
  ) u_banks (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (o_wr_ready),
      .i_wr          (i_wr),
      .i_rd_valid    (i_rd_valid),
      .o_rd_ready    (o_rd_ready),
      .i_rd          (i_rd),
      .o_rd_rsp_valid(o_rd_rsp_valid),
      .o_rd_rsp      (o_rd_rsp),
      .i_link_we     (link_we),
      .i_link_addr   (link_addr),
      .i_link_data   (link_data)
  );

  // FREE LIST
  fl_buf_free u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (free_push),
      .i_push_cell (free_cell),
      .i_pop       (free_pop),
      .o_head_valid(free_valid),
      .o_head      (free_head),
      .o_count     (free_count),
      .o_filled    (filled)
  );

  // ALLOCATION AND QUOTAS
  fl_buf_quota #(
      .NUM_PORTS(NUM_PORTS)
  ) u_quota (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_init_done      (init_done_r),
      .i_alloc_valid    (i_alloc_valid),
      .o_alloc_ready    (o_alloc_ready),
      .i_alloc          (i_alloc),
      .o_alloc_rsp_valid(o_alloc_rsp_valid),
      .o_alloc_rsp      (o_alloc_rsp),
      .i_free_valid     (free_valid),
      .i_free_head      (free_head),
      .i_free_count     (free_count),
      .o_free_pop       (free_pop),
      .o_link_we        (link_we),
      .o_link_addr      (link_addr),
      .o_link_data      (link_data),
      .i_ret_valid      (free_push),
      .i_ret_cls        (ret_cls),
      .i_ret_port       (ret_port),
      .i_vl_dec_valid   (vl_dec_valid),
      .o_vl_dec_ready   (vl_dec_ready),
      .i_vl_dec_idx     (vl_dec_idx),
      .i_vl_dec_cells   (vl_dec_cells),
      .o_swept          (swept)
  );

  // COMMIT, RELEASE AND CHAIN WALK
  fl_buf_release #(
      .NUM_PORTS(NUM_PORTS)
  ) u_release (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmt_valid   (i_cmt_valid),
      .o_cmt_ready   (o_cmt_ready),
      .i_cmt         (i_cmt),
      .i_rel_valid   (i_rel_valid),
      .o_rel_ready   (o_rel_ready),
      .i_rel_head    (i_rel_head),
      .o_enq_valid   (o_enq_valid),
      .o_enq_mask    (o_enq_mask),
      .o_enq_desc    (o_enq_desc),
      .i_link_we     (link_we),
      .i_link_addr   (link_addr),
      .i_link_data   (link_data),
      .o_free_push   (free_push),
      .o_free_cell   (free_cell),
      .o_ret_cls     (ret_cls),
      .o_ret_port    (ret_port),
      .o_vl_dec_valid(vl_dec_valid),
      .i_vl_dec_ready(vl_dec_ready),
      .o_vl_dec_idx  (vl_dec_idx),
      .o_vl_dec_cells(vl_dec_cells)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Ownership of every cell, for checking only
  logic [NUM_CELLS-1:0] owned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      if (free_pop) begin
        owned_r[free_head] <= 1'b1;
      end
      if (free_push) begin
        owned_r[free_cell] <= 1'b0;
      end
    end
  end

  a_alloc_free_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_pop |-> !owned_r[free_head])
  else $error("fl_bufmgr: cell %0d allocated while held", free_head);

  a_free_held_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> owned_r[free_cell])
  else $error("fl_bufmgr: cell %0d freed while free", free_cell);

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_done_r |-> (CNT_CELLS_W + 1)'(free_count) + (CNT_CELLS_W + 1)'($countones(
      owned_r
  )) == (CNT_CELLS_W + 1)'(NUM_CELLS))
  else $error("fl_bufmgr: free cells and owned cells do not add up");

  a_init_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r)
  else $error("fl_bufmgr: initialization done dropped");

  a_no_walk_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !free_push)
  else $error("fl_bufmgr: cell returned before the initialization is done");

  // Payload held while a request waits
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stable
    a_alloc_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid[p] && !o_alloc_ready[p] |=> !i_alloc_valid[p] || $stable(
        i_alloc[p]
    ))
    else $error("fl_bufmgr: allocation request of port %0d changed while waiting", p);

    a_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[p] && !o_wr_ready[p] |=> !i_wr_valid[p] || $stable(
        i_wr[p]
    ))
    else $error("fl_bufmgr: write of port %0d changed while waiting", p);

    a_cmt_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmt_valid[p] && !o_cmt_ready[p] |=> !i_cmt_valid[p] || $stable(
        i_cmt[p]
    ))
    else $error("fl_bufmgr: commit of port %0d changed while waiting", p);

    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[p] && !o_rd_ready[p] |=> !i_rd_valid[p] || $stable(
        i_rd[p]
    ))
    else $error("fl_bufmgr: read of port %0d changed while waiting", p);

    a_rel_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid[p] && !o_rel_ready[p] |=> !i_rel_valid[p] || $stable(
        i_rel_head[p]
    ))
    else $error("fl_bufmgr: release of port %0d changed while waiting", p);
  end
`endif

endmodule
