// Commit, enqueue, reference counts and the chain walk that returns cells to the free list.
module fl_buf_release
  import fl_pkg::*;
#(
    // Smaller than the package value only in unit layout runs
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = fl_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMMITS
    input  logic       [NUM_PORTS-1:0] i_cmt_valid,
    output logic       [NUM_PORTS-1:0] o_cmt_ready,
    input  fl_commit_t [NUM_PORTS-1:0] i_cmt,

    // RELEASES
    input  logic     [NUM_PORTS-1:0] i_rel_valid,
    output logic     [NUM_PORTS-1:0] o_rel_ready,
    input  fl_cell_t [NUM_PORTS-1:0] i_rel_head,

    // ENQUEUE
    output logic      o_enq_valid,
    output fl_pmask_t o_enq_mask,
    output fl_desc_t  o_enq_desc,

    // LINK UPDATES
    input logic     i_link_we,
    input fl_cell_t i_link_addr,
    input fl_cell_t i_link_data,

    // RETURNED CELLS
    output logic                  o_free_push,
    output fl_cell_t              o_free_cell,
    output logic     [       1:0] o_ret_cls,
    output logic     [PORT_W-1:0] o_ret_port,

    // PER-LINK RETURNS
    output logic                o_vl_dec_valid,
    input  logic                i_vl_dec_ready,
    output logic [VL_IDX_W-1:0] o_vl_dec_idx,
    output logic [NCELLS_W-1:0] o_vl_dec_cells
);

  localparam int REF_W = $clog2(NUM_PORTS + 1);
  localparam int DROP_DEPTH = 4;
  localparam int REL_DEPTH = 8;
  localparam int DROP_CNT_W = $clog2(DROP_DEPTH + 1);
  localparam int REL_CNT_W = $clog2(REL_DEPTH + 1);

  typedef struct packed {
    fl_cell_t            head;
    logic [NCELLS_W-1:0] ncells;
    logic [1:0]          cls;
    logic [PORT_W-1:0]   port;
    logic [VL_IDX_W-1:0] vl_idx;
  } job_t;

  typedef struct packed {
    logic [LEN_W-1:0]    length;
    logic [1:0]          cls;
    logic [PORT_W-1:0]   in_port;
    logic [VL_IDX_W-1:0] vl_idx;
    logic [NCELLS_W-1:0] ncells;
  } meta_t;

  localparam int JOB_W = $bits(job_t);
  localparam int META_W = $bits(meta_t);

  // REFERENCE COUNTS
  logic     [REF_W-1:0] refcnt_r      [NUM_CELLS];
  logic                 ref_set;
  fl_cell_t             ref_set_cell;
  logic     [REF_W-1:0] ref_set_value;
  logic                 ref_dec;
  fl_cell_t             ref_dec_cell;
  logic     [REF_W-1:0] ref_dec_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        refcnt_r[c] <= '0;
      end
    end else begin
      if (ref_dec) begin
        refcnt_r[ref_dec_cell] <= ref_dec_value;
      end
      if (ref_set) begin
        refcnt_r[ref_set_cell] <= ref_set_value;
      end
    end
  end

  // HEAD-CELL METADATA
  logic  meta_we;
  meta_t meta_wdata;
  logic  meta_re;
  /* verilator lint_off UNUSEDSIGNAL */  // length is kept for the record, not read here
  meta_t meta_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  fl_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(META_W)
  ) u_meta (
      .i_clk    (i_clk),
      .i_wr_en  (meta_we),
      .i_wr_addr(ref_set_cell),
      .i_wr_data(meta_wdata),
      .i_rd_en  (meta_re),
      .i_rd_addr(ref_dec_cell),
      .o_rd_data(meta_rdata)
  );

  // CHAIN JOBS
  logic                  drop_push;
  job_t                  drop_job;
  logic                  drop_pop;
  job_t                  drop_head;
  logic                  drop_empty;
  logic                  drop_full;
  logic [DROP_CNT_W-1:0] drop_count;
  logic                  rel_push;
  job_t                  rel_job;
  logic                  rel_pop;
  job_t                  rel_head;
  logic                  rel_empty;
  logic                  rel_full;
  logic [ REL_CNT_W-1:0] rel_count;

  fl_fifo #(
      .DEPTH(DROP_DEPTH),
      .WIDTH(JOB_W)
  ) u_drop_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (drop_push),
      .i_data (drop_job),
      .i_pop  (drop_pop),
      .o_data (drop_head),
      .o_full (drop_full),
      .o_empty(drop_empty),
      .o_count(drop_count)
  );

  fl_fifo #(
      .DEPTH(REL_DEPTH),
      .WIDTH(JOB_W)
  ) u_rel_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rel_push),
      .i_data (rel_job),
      .i_pop  (rel_pop),
      .o_data (rel_head),
      .o_full (rel_full),
      .o_empty(rel_empty),
      .o_count(rel_count)
  );

  // COMMIT STAGE 0: ARBITRATION
  // A commit is taken only when its chain job, if any, is sure to find room.
  logic                       c1_valid_r;
  fl_commit_t                 c1_cmt_r;
  logic                       cmt_room;
  logic       [NUM_PORTS-1:0] cmt_grant;
  logic       [   PORT_W-1:0] cmt_idx;
  logic                       cmt_any;

  assign cmt_room = (DROP_CNT_W + 1)'(drop_count) + (DROP_CNT_W + 1)'(c1_valid_r)
                  < (DROP_CNT_W + 1)'(DROP_DEPTH);

  fl_rr_arb #(
      .N(NUM_PORTS)
  ) u_cmt_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_cmt_valid & {NUM_PORTS{cmt_room}}),
      .i_take     (1'b1),
      .o_grant    (cmt_grant),
      .o_grant_idx(cmt_idx),
      .o_valid    (cmt_any)
  );

  assign o_cmt_ready = cmt_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= cmt_any;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_cmt_r <= i_cmt[cmt_idx];
  end

  // COMMIT STAGE 1: QUEUE OR DROP
  logic c1_drop;

  // A reduced instance counts only its own ports, since no other port can release the frame.
  assign c1_drop = c1_cmt_r.drop || (c1_cmt_r.dest_mask[NUM_PORTS-1:0] == '0);

  assign drop_push = c1_valid_r && c1_drop && (c1_cmt_r.ncells != '0);
  assign drop_job = '{
          head: c1_cmt_r.desc.head,
          ncells: c1_cmt_r.ncells,
          cls: c1_cmt_r.desc.cls,
          port: c1_cmt_r.desc.in_port,
          vl_idx: c1_cmt_r.desc.vl_idx
      };

  assign ref_set = c1_valid_r && !c1_drop;
  assign ref_set_cell = c1_cmt_r.desc.head;
  assign ref_set_value = REF_W'($countones(c1_cmt_r.dest_mask[NUM_PORTS-1:0]));
  assign meta_we = ref_set;
  assign meta_wdata = '{
          length: c1_cmt_r.desc.length,
          cls: c1_cmt_r.desc.cls,
          in_port: c1_cmt_r.desc.in_port,
          vl_idx: c1_cmt_r.desc.vl_idx,
          ncells: c1_cmt_r.ncells
      };

  logic      enq_valid_r;
  fl_pmask_t enq_mask_r;
  fl_desc_t  enq_desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
    end else begin
      enq_valid_r <= ref_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ref_set) begin
      enq_mask_r <= c1_cmt_r.dest_mask;
      enq_desc_r <= c1_cmt_r.desc;
    end
  end

  assign o_enq_valid = enq_valid_r;
  assign o_enq_mask  = enq_mask_r;
  assign o_enq_desc  = enq_desc_r;

  // RELEASE STAGE 0: ARBITRATION
  logic                     r1_valid_r;
  fl_cell_t                 r1_head_r;
  logic                     r2_valid_r;
  fl_cell_t                 r2_head_r;
  logic                     rel_room;
  logic     [NUM_PORTS-1:0] rel_grant;
  logic     [   PORT_W-1:0] rel_idx;
  logic                     rel_any;

  assign rel_room = (REL_CNT_W + 1)'(rel_count) + (REL_CNT_W + 1)'(r1_valid_r)
                  + (REL_CNT_W + 1)'(r2_valid_r) < (REL_CNT_W + 1)'(REL_DEPTH);

  fl_rr_arb #(
      .N(NUM_PORTS)
  ) u_rel_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_rel_valid & {NUM_PORTS{rel_room}}),
      .i_take     (1'b1),
      .o_grant    (rel_grant),
      .o_grant_idx(rel_idx),
      .o_valid    (rel_any)
  );

  assign o_rel_ready = rel_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= rel_any;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_head_r <= i_rel_head[rel_idx];
  end

  // RELEASE STAGE 1: DECREMENT
  logic [REF_W-1:0] r1_count;
  logic             r1_last;

  assign r1_count      = refcnt_r[r1_head_r];
  assign r1_last       = r1_valid_r && (r1_count == REF_W'(1));
  assign ref_dec       = r1_valid_r;
  assign ref_dec_cell  = r1_head_r;
  assign ref_dec_value = r1_count - 1'b1;
  assign meta_re       = r1_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_last;
    end
  end

  always_ff @(posedge i_clk) begin
    r2_head_r <= r1_head_r;
  end

  // RELEASE STAGE 2: CHAIN JOB FROM THE METADATA
  assign rel_push = r2_valid_r && (meta_rdata.ncells != '0);
  assign rel_job = '{
          head: r2_head_r,
          ncells: meta_rdata.ncells,
          cls: meta_rdata.cls,
          port: meta_rdata.in_port,
          vl_idx: meta_rdata.vl_idx
      };

  // CHAIN WALK
  // One cell a cycle: the link read of this cycle's cell addresses the next.
  logic                    walk_active_r;
  logic     [NCELLS_W-1:0] walk_left_r;
  logic     [         1:0] walk_cls_r;
  logic     [  PORT_W-1:0] walk_port_r;
  logic                    prefer_rel_r;
  logic                    pick_rel;
  logic                    start;
  job_t                    job;
  fl_cell_t                link_rdata;

  assign pick_rel       = !rel_empty && (drop_empty || prefer_rel_r);
  assign job            = pick_rel ? rel_head : drop_head;
  assign start          = !walk_active_r && !(rel_empty && drop_empty) && i_vl_dec_ready;
  assign rel_pop        = start && pick_rel;
  assign drop_pop       = start && !pick_rel;

  assign o_free_push    = walk_active_r || start;
  assign o_free_cell    = walk_active_r ? link_rdata : job.head;
  assign o_ret_cls      = walk_active_r ? walk_cls_r : job.cls;
  assign o_ret_port     = walk_active_r ? walk_port_r : job.port;

  assign o_vl_dec_valid = start;
  assign o_vl_dec_idx   = job.vl_idx;
  assign o_vl_dec_cells = job.ncells;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r <= 1'b0;
      walk_left_r   <= '0;
      prefer_rel_r  <= 1'b0;
    end else if (walk_active_r) begin
      walk_active_r <= (walk_left_r != NCELLS_W'(1));
      walk_left_r   <= walk_left_r - 1'b1;
    end else if (start) begin
      walk_active_r <= (job.ncells != NCELLS_W'(1));
      walk_left_r   <= job.ncells - 1'b1;
      prefer_rel_r  <= !pick_rel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      walk_cls_r  <= job.cls;
      walk_port_r <= job.port;
    end
  end

  fl_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_link (
      .i_clk    (i_clk),
      .i_wr_en  (i_link_we),
      .i_wr_addr(i_link_addr),
      .i_wr_data(i_link_data),
      .i_rd_en  (o_free_push),
      .i_rd_addr(o_free_cell),
      .o_rd_data(link_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ref_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r1_valid_r |-> r1_count != '0)
  else $error("fl_buf_release: release of head %0d with no reference left", r1_head_r);

  a_ref_set_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_set |-> refcnt_r[ref_set_cell] == '0)
  else $error("fl_buf_release: commit of head %0d that is still referenced", ref_set_cell);

  a_ref_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ref_set && ref_dec |-> ref_set_cell != ref_dec_cell)
  else $error("fl_buf_release: commit and release of one head in one cycle");

  a_cells_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c1_valid_r |-> c1_cmt_r.ncells <= NCELLS_W'(MAX_FRAME_CELLS))
  else $error("fl_buf_release: commit of more than %0d cells", MAX_FRAME_CELLS);

  a_queued_has_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_set |-> c1_cmt_r.ncells != '0)
  else $error("fl_buf_release: frame queued without a cell");

  a_drop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_push |-> !drop_full)
  else $error("fl_buf_release: dropped chain found no room");

  a_rel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_push |-> !rel_full)
  else $error("fl_buf_release: released chain found no room");
`endif

endmodule
