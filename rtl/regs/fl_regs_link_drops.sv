// Per-link drop counters in a 1R1W RAM, updated by a read-modify-write pipeline.
module fl_regs_link_drops
  import fl_pkg::*;
#(
    parameter int NUM_SOURCES = 2 * NUM_PORTS + 2,
    parameter int FIFO_DEPTH  = 8
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input fl_drop_ev_t [NUM_SOURCES-1:0] i_drop,

    // REGISTER ACCESS
    input  logic                i_op_valid,   // one-cycle pulse
    input  logic                i_op_clear,
    input  logic [VL_IDX_W-1:0] i_op_index,
    output logic                o_op_done,
    output logic [        31:0] o_op_rdata,
    output logic                o_sweep_done
);

  localparam int SRC_W = $clog2(NUM_SOURCES);

  typedef enum logic [1:0] {
    OP_INC   = 2'd0,
    OP_READ  = 2'd1,
    OP_CLEAR = 2'd2
  } op_e;

  typedef logic [VL_IDX_W-1:0] vl_t;

  // EVENT QUEUES
  logic [NUM_SOURCES-1:0] fifo_push;
  logic [NUM_SOURCES-1:0] fifo_pop;
  logic [NUM_SOURCES-1:0] fifo_full;
  logic [NUM_SOURCES-1:0] fifo_empty;
  vl_t  [NUM_SOURCES-1:0] fifo_head;
  logic [NUM_SOURCES-1:0] arb_grant;
  logic [      SRC_W-1:0] arb_index;
  logic                   arb_valid;
  logic                   arb_take;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_queue
    /* verilator lint_off PINCONNECTEMPTY */
    // The occupancy is not needed; overflow is caught by assertion.
    fl_fifo #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH(VL_IDX_W)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (fifo_push[s]),
        .i_data (i_drop[s].vl_idx),
        .i_pop  (fifo_pop[s]),
        .o_data (fifo_head[s]),
        .o_full (fifo_full[s]),
        .o_empty(fifo_empty[s]),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign fifo_push[s] = i_drop[s].valid && i_drop[s].vl_known;
    assign fifo_pop[s]  = arb_take && arb_grant[s];
  end

  fl_rr_arb #(
      .N(NUM_SOURCES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (~fifo_empty),
      .i_take     (arb_take),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_index),
      .o_valid    (arb_valid)
  );

  // CLEARING SWEEP
  logic sweep_r;
  vl_t  sweep_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r       <= 1'b1;
      sweep_index_r <= '0;
    end else if (sweep_r) begin
      sweep_index_r <= sweep_index_r + 1'b1;
      if (sweep_index_r == '1) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_sweep_done = !sweep_r;

  // ISSUE
  // Sweep first, then register accesses, then queued increments.
  logic issue_valid;
  op_e  issue_op;
  vl_t  issue_index;
  logic issue_access;

  always_comb begin
    issue_valid  = 1'b0;
    issue_op     = OP_INC;
    issue_index  = fifo_head[arb_index];
    issue_access = 1'b0;
    arb_take     = 1'b0;
    if (sweep_r) begin
      issue_valid = 1'b1;
      issue_op    = OP_CLEAR;
      issue_index = sweep_index_r;
    end else if (i_op_valid) begin
      issue_valid  = 1'b1;
      issue_op     = i_op_clear ? OP_CLEAR : OP_READ;
      issue_index  = i_op_index;
      issue_access = 1'b1;
    end else if (arb_valid) begin
      issue_valid = 1'b1;
      arb_take    = 1'b1;
    end
  end

  // READ-MODIFY-WRITE PIPELINE
  logic        read_valid_r;  // RAM read in flight
  op_e         read_op_r;
  vl_t         read_index_r;
  logic        read_access_r;
  logic        update_valid_r;  // value resolved, write this cycle
  op_e         update_op_r;
  vl_t         update_index_r;
  logic        update_access_r;
  logic [31:0] update_value_r;
  logic        written_valid_r;  // write of the previous cycle
  vl_t         written_index_r;
  logic [31:0] written_value_r;
  logic [31:0] ram_rdata;
  logic        update_write;
  logic [31:0] update_wdata;
  logic [31:0] read_value;

  fl_ram_1r1w #(
      .DEPTH(NUM_VLS),
      .WIDTH(32)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (update_write),
      .i_wr_addr(update_index_r),
      .i_wr_data(update_wdata),
      .i_rd_en  (issue_valid),
      .i_rd_addr(issue_index),
      .o_rd_data(ram_rdata)
  );

  // A read misses the write of its own cycle and of the one before.
  always_comb begin
    read_value = ram_rdata;
    if (update_write && update_index_r == read_index_r) begin
      read_value = update_wdata;
    end else if (written_valid_r && written_index_r == read_index_r) begin
      read_value = written_value_r;
    end
  end

  always_comb begin
    update_write = update_valid_r && update_op_r != OP_READ;
    update_wdata = '0;
    if (update_op_r == OP_INC) begin
      update_wdata = (update_value_r == '1) ? update_value_r : update_value_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r    <= 1'b0;
      update_valid_r  <= 1'b0;
      written_valid_r <= 1'b0;
      o_op_done       <= 1'b0;
    end else begin
      read_valid_r    <= issue_valid;
      update_valid_r  <= read_valid_r;
      written_valid_r <= update_write;
      o_op_done       <= update_valid_r && update_access_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_op_r       <= issue_op;
    read_index_r    <= issue_index;
    read_access_r   <= issue_access;
    update_op_r     <= read_op_r;
    update_index_r  <= read_index_r;
    update_access_r <= read_access_r;
    update_value_r  <= read_value;
    written_index_r <= update_index_r;
    written_value_r <= update_wdata;
    o_op_rdata      <= update_value_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_assert
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push[s] |-> !fifo_full[s])
    else $error("fl_regs_link_drops: event queue %0d overflow", s);
  end

  a_access_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !sweep_r)
  else $error("fl_regs_link_drops: register access during the sweep");
`endif

endmodule
