// Reference count and head ownership proof of fl_buf_release for one symbolic cell.
module fl_buf_release_props
  import fl_pkg::*;
#(
  localparam int REF_W = $clog2(NUM_PORTS + 1),
  localparam int JOB_W = CELL_W + NCELLS_W + 2 + PORT_W + VL_IDX_W,
  localparam int META_W = LEN_W + 2 + PORT_W + VL_IDX_W + NCELLS_W
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input logic       [NUM_PORTS-1:0] i_cmt_valid,
  input logic       [NUM_PORTS-1:0] o_cmt_ready,
  input fl_commit_t [NUM_PORTS-1:0] i_cmt,
  input logic       [NUM_PORTS-1:0] i_rel_valid,
  input logic       [NUM_PORTS-1:0] o_rel_ready,
  input fl_cell_t   [NUM_PORTS-1:0] i_rel_head,
  input logic                       o_enq_valid,
  input fl_pmask_t                  o_enq_mask,
  input fl_desc_t                   o_enq_desc,
  input logic       [REF_W-1:0]     refcnt_r[NUM_CELLS],
  input logic                       c1_valid_r,
  input fl_commit_t                 c1_cmt_r,
  input logic                       c1_drop,
  input logic                       ref_set,
  input fl_cell_t                   ref_set_cell,
  input logic                       r1_valid_r,
  input fl_cell_t                   r1_head_r,
  input logic                       r2_valid_r,
  input fl_cell_t                   r2_head_r,
  input logic                       start,
  input fl_cell_t                   job_head,
  input logic       [NCELLS_W-1:0]  read_ncells,
  input logic       [META_W-1:0]    meta_mem[NUM_CELLS],
  input logic       [JOB_W-1:0]     drop_mem[4],
  input logic       [1:0]           drop_rd_ptr,
  input logic       [1:0]           drop_wr_ptr,
  input logic       [2:0]           drop_count,
  input logic       [JOB_W-1:0]     rel_mem[8],
  input logic       [2:0]           rel_rd_ptr,
  input logic       [2:0]           rel_wr_ptr,
  input logic       [3:0]           rel_count
);

  function automatic int unsigned ones(logic [NUM_PORTS-1:0] bits);
    int unsigned count;
    count = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      count += int'(bits[i]);
    end
    return count;
  endfunction

  // TRACKED CELL
`ifdef FORMAL
  (* anyconst *) wire [CELL_W-1:0] tracked;
`else
  fl_cell_t tracked;

  initial tracked = CELL_W'($urandom_range(0, NUM_CELLS - 1));
`endif

  // HOLDERS AND OWNERSHIP
  // holders_r marks the egress ports that still owe a release of the cell.
  // busy_r is set when a commit of the cell with cells held is taken and
  // cleared when the chain walk returns the cell to the free list.
  logic [NUM_PORTS-1:0] holders_r;
  logic [NUM_PORTS-1:0] releasing;
  logic [NUM_PORTS-1:0] committing;
  logic                 enq_cell;
  logic                 taken;
  logic                 freed;
  logic                 busy_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      releasing[p]  = o_rel_ready[p] && i_rel_head[p] == tracked;
      committing[p] = i_cmt_valid[p] && i_cmt[p].desc.head == tracked
          && !((i_cmt[p].drop || i_cmt[p].dest_mask == '0) && i_cmt[p].ncells == '0);
    end
  end

  assign enq_cell = o_enq_valid && o_enq_desc.head == tracked;
  assign taken    = (committing & o_cmt_ready) != '0;
  assign freed    = start && job_head == tracked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holders_r <= '0;
      busy_r    <= 1'b0;
    end else begin
      holders_r <= (holders_r & ~releasing) | (enq_cell ? o_enq_mask : '0);
      if (taken) begin
        busy_r <= 1'b1;
      end else if (freed) begin
        busy_r <= 1'b0;
      end
    end
  end

  // TOKENS
  // A busy cell is held by exactly one stage: the commit register, its
  // reference count, the metadata read after the last release, or a chain job.
  // Only the head is tracked. The links behind it are written by fl_buf_quota,
  // so following a chain would need the quota, free list and release units
  // together with their 512-entry RAMs, which this harness leaves out.
  logic       c1_token;
  logic       ref_token;
  logic       read_token;
  logic [4:0] job_tokens;

  assign c1_token   = c1_valid_r && c1_cmt_r.desc.head == tracked
      && !(c1_drop && c1_cmt_r.ncells == '0);
  assign ref_token  = refcnt_r[tracked] != '0;
  assign read_token = r2_valid_r && r2_head_r == tracked;

  always_comb begin
    job_tokens = '0;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < drop_count && drop_mem[drop_rd_ptr+2'(i)][JOB_W-1-:CELL_W] == tracked) begin
        job_tokens = job_tokens + 1'b1;
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < rel_count && rel_mem[rel_rd_ptr+3'(i)][JOB_W-1-:CELL_W] == tracked) begin
        job_tokens = job_tokens + 1'b1;
      end
    end
  end

  logic count_ok;
  logic token_ok;
  logic room_ok;

  assign count_ok = int'(refcnt_r[tracked]) == ones(holders_r) + (enq_cell ? ones(o_enq_mask) : 0)
      + int'(r1_valid_r && r1_head_r == tracked);

  assign token_ok = int'(c1_token) + int'(ref_token) + int'(read_token) + int'(job_tokens)
      == int'(busy_r)
      && (!ref_token || meta_mem[tracked][NCELLS_W-1:0] != '0)
      && (!read_token || read_ncells != '0)
      && (!enq_cell || ref_token);

  assign room_ok = 5'(drop_count) + 5'(c1_valid_r) <= 5'd4
      && drop_wr_ptr == drop_rd_ptr + 2'(drop_count)
      && 5'(rel_count) + 5'(r1_valid_r) + 5'(r2_valid_r) <= 5'd8
      && rel_wr_ptr == rel_rd_ptr + 3'(rel_count);

  // ONE-EXPRESSION FORM FOR THE PROOF
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // ENVIRONMENT
  // A port releases the cell only while it holds a reference. The cell is
  // committed again only after the walk has returned it. A queued frame holds
  // between one and MAX_FRAME_CELLS cells.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_env
    m_release : assume property (@(posedge i_clk)
      !(i_rel_valid[p] && i_rel_head[p] == tracked) || holders_r[p]);
    m_commit : assume property (@(posedge i_clk) !committing[p] || !busy_r);
    m_cells : assume property (@(posedge i_clk)
      !i_cmt_valid[p] || (i_cmt[p].ncells <= NCELLS_W'(MAX_FRAME_CELLS)
      && (i_cmt[p].drop || i_cmt[p].dest_mask == '0 || i_cmt[p].ncells != '0)));
  end

  // The checks are immediate, so the induction needs one unrolled cycle of the
  // 512-entry count array less than with sampled checks.
  always_comb begin
    if (i_rst_n) begin
      f_no_underflow : assert (!(r1_valid_r && r1_head_r == tracked) || refcnt_r[tracked] != '0);
      f_set_free : assert (!(ref_set && ref_set_cell == tracked) || refcnt_r[tracked] == '0);
      f_freed_once : assert (!freed || busy_r);
      f_count : assert (count_ok);
      f_tokens : assert (token_ok);
      f_room : assert (room_ok);
    end
  end

  logic shared_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || taken) begin
      shared_r <= 1'b0;
    end else if (enq_cell && ones(o_enq_mask) >= 2) begin
      shared_r <= 1'b1;
    end
  end

  c_shared_freed : cover property (@(posedge i_clk) disable iff (!i_rst_n) freed && shared_r);

  // CONCURRENT FORM FOR SIMULATION
  // a_ref_no_underflow, a_ref_set_free, a_drop_room and a_rel_room of the unit
  // are the twins of the first two and of part of the last.
`else
  a_freed_once : assert property (@(posedge i_clk) disable iff (!i_rst_n) freed |-> busy_r)
  else $error("fl_buf_release: head %0d returned while not in use", tracked);
  a_count : assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok)
  else $error("fl_buf_release: reference count of head %0d out of step", tracked);
  a_tokens : assert property (@(posedge i_clk) disable iff (!i_rst_n) token_ok)
  else $error("fl_buf_release: head %0d held by no stage or by two", tracked);
  a_room : assert property (@(posedge i_clk) disable iff (!i_rst_n) room_ok)
  else $error("fl_buf_release: chain job queue room out of step");
`endif

endmodule

bind fl_buf_release fl_buf_release_props u_buf_release_props (
  .job_head   (job.head),
  .read_ncells(meta_rdata.ncells),
  .meta_mem   (u_meta.g_array.mem_r),
  .drop_mem   (u_drop_jobs.mem_r),
  .drop_rd_ptr(u_drop_jobs.rd_ptr_r),
  .drop_wr_ptr(u_drop_jobs.wr_ptr_r),
  .drop_count (drop_count),
  .rel_mem    (u_rel_jobs.mem_r),
  .rel_rd_ptr (u_rel_jobs.rd_ptr_r),
  .rel_wr_ptr (u_rel_jobs.wr_ptr_r),
  .rel_count  (rel_count),
  .*
);
