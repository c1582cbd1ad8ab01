// Per-link drop counters in two RAM banks, each updated by a read-modify-write pipeline.
module fl_regs_link_drops
  import fl_pkg::*;
#(
    // Smaller than the package value only in unit layout runs
    /* verilator lint_off VARHIDDEN */
    parameter  int NUM_PORTS   = fl_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    localparam int NUM_SOURCES = NUM_PORTS + 3
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input fl_drop_ev_t [NUM_SOURCES-1:0] i_drop,

    // REGISTER ACCESS
    input  logic                i_op_valid,    // one-cycle pulse
    input  logic                i_op_clear,
    input  logic [VL_IDX_W-1:0] i_op_index,
    output logic                o_op_done,
    output logic [        31:0] o_op_rdata,
    output logic                o_sweep_done,
    output logic                o_rel_hold     // egress ports make no new release offer
);

  localparam int SRC_EGRESS = NUM_PORTS;
  localparam int NUM_OTHER = NUM_SOURCES - 1;
  localparam int PAIR_IDX_W = VL_IDX_W - 1;

  // Egress drops arrive one a cycle at most, because each is counted as the buffer manager takes
  // its release. The egress bank retires one a cycle, and a register access takes its slot only
  // when nothing is queued, so one update can be queued when the next arrives. The other sources
  // see frames of eight beats or more, one beat a cycle per port, and the other bank loses at most
  // one cycle in eight to register accesses.
  localparam int EGRESS_DEPTH = 2;
  localparam int OTHER_ROWS = 7;  // 70 updates at eight ports

  localparam logic [1:0] OP_INC = 2'd0;
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_CLEAR = 2'd2;
  localparam logic [1:0] OP_SWEEP = 2'd3;

  typedef logic [VL_IDX_W-1:0] vl_t;
  typedef logic [PAIR_IDX_W-1:0] pair_t;

  // SOURCE GROUPS
  // The egress ports update one bank and the ingress ports, protocol and compression the
  // other. A counter reads as the sum of its two halves.
  logic                 egress_push;
  logic [NUM_OTHER-1:0] other_push;
  vl_t  [NUM_OTHER-1:0] other_vl;

  assign egress_push = i_drop[SRC_EGRESS].valid && i_drop[SRC_EGRESS].vl_known;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_group
    if (s < SRC_EGRESS) begin : g_ingress
      assign other_push[s] = i_drop[s].valid && i_drop[s].vl_known;
      assign other_vl[s]   = i_drop[s].vl_idx;
    end else if (s > SRC_EGRESS) begin : g_engine
      assign other_push[s-1] = i_drop[s].valid && i_drop[s].vl_known;
      assign other_vl[s-1]   = i_drop[s].vl_idx;
    end
  end

  // UPDATE QUEUES
  logic egress_pop;
  logic egress_full;
  logic egress_empty;
  vl_t  egress_head;
  logic other_pop;
  logic other_empty;
  vl_t  other_head;

  /* verilator lint_off PINCONNECTEMPTY */
  // The occupancy is not needed; overflow is caught by assertion.
  fl_fifo #(
      .DEPTH(EGRESS_DEPTH),
      .WIDTH(VL_IDX_W)
  ) u_egress_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (egress_push),
      .i_data (i_drop[SRC_EGRESS].vl_idx),
      .i_pop  (egress_pop),
      .o_data (egress_head),
      .o_full (egress_full),
      .o_empty(egress_empty),
      .o_count()
  );

  fl_regs_drop_queue #(
      .NUM_INPUTS(NUM_OTHER),
      .ROWS      (OTHER_ROWS)
  ) u_other_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (other_push),
      .i_data (other_vl),
      .i_pop  (other_pop),
      .o_head (other_head),
      .o_empty(other_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CLEARING SWEEP
  logic  sweep_r;
  pair_t sweep_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r      <= 1'b1;
      sweep_word_r <= '0;
    end else if (sweep_r) begin
      sweep_word_r <= sweep_word_r + 1'b1;
      if (sweep_word_r == '1) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_sweep_done = !sweep_r;

  // REGISTER ACCESS
  // An access is held until the egress queue is empty and then goes to both banks
  // together. It never takes an egress slot from a queued update. While it waits, the
  // egress ports are held from offering new releases, so the queue empties within a
  // few cycles.
  logic access_pending_r;
  logic access_clear_r;
  vl_t  access_index_r;
  logic access_request;
  logic access_clear;
  vl_t  access_index;
  logic access_issue;

  assign access_request = i_op_valid || access_pending_r;
  assign access_clear   = access_pending_r ? access_clear_r : i_op_clear;
  assign access_index   = access_pending_r ? access_index_r : i_op_index;
  assign access_issue   = access_request && !sweep_r && egress_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_pending_r <= 1'b0;
    end else begin
      access_pending_r <= access_request && !access_issue;
    end
  end

  assign o_rel_hold = access_pending_r;

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      access_clear_r <= i_op_clear;
      access_index_r <= i_op_index;
    end
  end

  // ISSUE
  // Sweep first, then the register access, then queued updates. The choice is
  // registered before it addresses the RAMs.
  logic       egress_valid_nxt;
  logic       other_valid_nxt;
  logic [1:0] issue_op_nxt;
  vl_t        egress_vl_nxt;
  vl_t        other_vl_nxt;
  logic       egress_valid_r;
  logic       other_valid_r;
  logic [1:0] egress_op_r;
  logic [1:0] other_op_r;
  vl_t        egress_vl_r;
  vl_t        other_vl_r;
  logic       issue_access_r;

  always_comb begin
    egress_valid_nxt = 1'b0;
    other_valid_nxt  = 1'b0;
    issue_op_nxt     = OP_INC;
    egress_vl_nxt    = egress_head;
    other_vl_nxt     = other_head;
    egress_pop       = 1'b0;
    other_pop        = 1'b0;
    if (sweep_r) begin
      egress_valid_nxt = 1'b1;
      other_valid_nxt  = 1'b1;
      issue_op_nxt     = OP_SWEEP;
      egress_vl_nxt    = {sweep_word_r, 1'b0};
      other_vl_nxt     = {sweep_word_r, 1'b0};
    end else if (access_issue) begin
      egress_valid_nxt = 1'b1;
      other_valid_nxt  = 1'b1;
      issue_op_nxt     = access_clear ? OP_CLEAR : OP_READ;
      egress_vl_nxt    = access_index;
      other_vl_nxt     = access_index;
    end else begin
      egress_valid_nxt = !egress_empty;
      other_valid_nxt  = !other_empty;
      egress_pop       = !egress_empty;
      other_pop        = !other_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egress_valid_r <= 1'b0;
      other_valid_r  <= 1'b0;
      issue_access_r <= 1'b0;
    end else begin
      egress_valid_r <= egress_valid_nxt;
      other_valid_r  <= other_valid_nxt;
      issue_access_r <= access_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    egress_op_r <= issue_op_nxt;
    other_op_r  <= issue_op_nxt;
    egress_vl_r <= egress_vl_nxt;
    other_vl_r  <= other_vl_nxt;
  end

  // COUNTER BANKS
  logic        egress_update_valid;
  logic [31:0] egress_update_value;
  logic        other_update_valid;
  logic [31:0] other_update_value;

  fl_regs_link_bank u_egress_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (egress_valid_r),
      .i_op          (egress_op_r),
      .i_word        (egress_vl_r[VL_IDX_W-1:1]),
      .i_half        (egress_vl_r[0]),
      .o_update_valid(egress_update_valid),
      .o_update_value(egress_update_value)
  );

  fl_regs_link_bank u_other_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (other_valid_r),
      .i_op          (other_op_r),
      .i_word        (other_vl_r[VL_IDX_W-1:1]),
      .i_half        (other_vl_r[0]),
      .o_update_valid(other_update_valid),
      .o_update_value(other_update_value)
  );

  // ACCESS RESULT
  logic        read_access_r;
  logic        update_access_r;
  logic [32:0] access_sum;

  assign access_sum = {1'b0, egress_update_value} + {1'b0, other_update_value};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_access_r   <= 1'b0;
      update_access_r <= 1'b0;
      o_op_done       <= 1'b0;
    end else begin
      read_access_r   <= issue_access_r;
      update_access_r <= read_access_r;
      o_op_done       <= update_access_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_access_r) begin
      o_op_rdata <= access_sum[32] ? '1 : access_sum[31:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_access_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !sweep_r)
  else $error("fl_regs_link_drops: register access during the sweep");

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !access_pending_r)
  else $error("fl_regs_link_drops: register access while another is pending");

  a_egress_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) egress_push |-> !egress_full)
  else $error("fl_regs_link_drops: egress update lost, queue full");

  a_banks_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update_access_r |-> egress_update_valid && other_update_valid)
  else $error("fl_regs_link_drops: register access missing from a bank");
`endif

endmodule
