// Cell allocation with class, port and per-link quotas and the reserved TT pool.
module fl_buf_quota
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
    input logic    i_init_done,

    // ALLOCATION REQUESTS
    input  logic          [NUM_PORTS-1:0] i_alloc_valid,
    output logic          [NUM_PORTS-1:0] o_alloc_ready,
    input  fl_alloc_req_t [NUM_PORTS-1:0] i_alloc,
    output logic          [NUM_PORTS-1:0] o_alloc_rsp_valid,
    output fl_alloc_rsp_t [NUM_PORTS-1:0] o_alloc_rsp,

    // FREE CELLS
    input  logic                       i_free_valid,
    input  fl_cell_t                   i_free_head,
    input  logic     [CNT_CELLS_W-1:0] i_free_count,
    output logic                       o_free_pop,

    // LINK UPDATES
    output logic     o_link_we,
    output fl_cell_t o_link_addr,
    output fl_cell_t o_link_data,

    // RETURNED CELLS, ONE A CYCLE
    input logic              i_ret_valid,
    input logic [       1:0] i_ret_cls,
    input logic [PORT_W-1:0] i_ret_port,

    // PER-LINK RETURNS, ONE PER CHAIN
    input  logic                i_vl_dec_valid,
    output logic                o_vl_dec_ready,
    input  logic [VL_IDX_W-1:0] i_vl_dec_idx,
    input  logic [NCELLS_W-1:0] i_vl_dec_cells,

    // STATUS
    output logic o_swept
);

  localparam int NUM_CLASSES = 3;
  localparam int SLOT_TT = 0;
  localparam int SLOT_RC = 1;
  localparam int SLOT_BE = 2;
  localparam int DEC_DEPTH = 4;
  localparam int DEC_W = VL_IDX_W + NCELLS_W;

  typedef logic [CNT_CELLS_W-1:0] count_t;

  // Class 3 is counted with BE.
  function automatic logic [1:0] class_slot(input logic [1:0] cls);
    case (cls)
      CLASS_TT: return 2'(SLOT_TT);
      CLASS_RC: return 2'(SLOT_RC);
      default:  return 2'(SLOT_BE);
    endcase
  endfunction

  // SWEEP OF THE PER-LINK COUNTERS
  logic [VL_IDX_W-1:0] sweep_idx_r;
  logic                swept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_idx_r <= '0;
      swept_r     <= 1'b0;
    end else if (!swept_r) begin
      sweep_idx_r <= sweep_idx_r + 1'b1;
      swept_r     <= (sweep_idx_r == VL_IDX_W'(NUM_VLS - 1));
    end
  end

  assign o_swept = swept_r;

  // PENDING PER-LINK RETURNS
  logic                dec_empty;
  logic                dec_full;
  logic                dec_pop;
  logic [   DEC_W-1:0] dec_head;
  logic [VL_IDX_W-1:0] dec_vl;
  logic [NCELLS_W-1:0] dec_cells;

  fl_fifo #(
      .DEPTH(DEC_DEPTH),
      .WIDTH(DEC_W)
  ) u_dec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_vl_dec_valid),
      .i_data ({i_vl_dec_idx, i_vl_dec_cells}),
      .i_pop  (dec_pop),
      .o_data (dec_head),
      .o_full (dec_full),
      .o_empty(dec_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // the count is not needed
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_vl_dec_ready      = !dec_full;
  assign {dec_vl, dec_cells} = dec_head;

  // STAGE 0: PICK ONE OPERATION
  // A pending return takes the counter pipeline ahead of allocations. Returns
  // come at most one per released frame, so allocations keep nearly every slot.
  logic [NUM_PORTS-1:0] arb_grant;
  logic [   PORT_W-1:0] arb_idx;
  logic                 arb_valid;

  assign dec_pop = !dec_empty;

  fl_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_alloc_valid & {NUM_PORTS{i_init_done && dec_empty}}),
      .i_take     (1'b1),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx),
      .o_valid    (arb_valid)
  );

  assign o_alloc_ready = arb_grant;

  // STAGE 1: COUNTER READ
  logic                         op1_valid_r;
  logic                         op1_dec_r;
  logic          [  PORT_W-1:0] op1_port_r;
  fl_alloc_req_t                op1_req_r;
  logic          [NCELLS_W-1:0] op1_cells_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op1_valid_r <= 1'b0;
    end else begin
      op1_valid_r <= dec_pop || arb_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    op1_dec_r <= dec_pop;
    op1_port_r <= arb_idx;
    op1_req_r <= i_alloc[arb_idx];
    op1_req_r.vl_idx <= dec_pop ? dec_vl : i_alloc[arb_idx].vl_idx;
    op1_cells_r <= dec_cells;
  end

  logic                  vl_we;
  logic   [VL_IDX_W-1:0] vl_waddr;
  count_t                vl_wdata;
  count_t                vl_rdata;

  fl_ram_1r1w #(
      .DEPTH(NUM_VLS),
      .WIDTH(CNT_CELLS_W)
  ) u_vl_count (
      .i_clk    (i_clk),
      .i_wr_en  (vl_we),
      .i_wr_addr(vl_waddr),
      .i_wr_data(vl_wdata),
      .i_rd_en  (op1_valid_r),
      .i_rd_addr(op1_req_r.vl_idx),
      .o_rd_data(vl_rdata)
  );

  // STAGE 2: DECISION AND COUNTER WRITE
  logic                         op2_valid_r;
  logic                         op2_dec_r;
  logic          [  PORT_W-1:0] op2_port_r;
  fl_alloc_req_t                op2_req_r;
  logic          [NCELLS_W-1:0] op2_cells_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op2_valid_r <= 1'b0;
    end else begin
      op2_valid_r <= op1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    op2_dec_r   <= op1_dec_r;
    op2_port_r  <= op1_port_r;
    op2_req_r   <= op1_req_r;
    op2_cells_r <= op1_cells_r;
  end

  // The counter read in stage 1 misses the write made in the same cycle, so
  // the last write is kept and forwarded.
  logic                  last_valid_r;
  logic   [VL_IDX_W-1:0] last_vl_r;
  count_t                last_count_r;
  count_t                vl_count;

  assign vl_count = (last_valid_r && (last_vl_r == op2_req_r.vl_idx)) ? last_count_r : vl_rdata;

  count_t [NUM_CLASSES-1:0] held_class_r;
  count_t [  NUM_PORTS-1:0] held_rc_r;
  count_t [  NUM_PORTS-1:0] held_be_r;
  logic   [            1:0] slot;
  logic                     is_alloc;
  logic                     over_class;
  logic                     over_port;
  logic                     over_vl;
  logic                     no_cell;
  logic                     grant;

  assign slot     = class_slot(op2_req_r.cls);
  assign is_alloc = op2_valid_r && !op2_dec_r;

  always_comb begin
    case (slot)
      2'(SLOT_TT): over_class = held_class_r[SLOT_TT] >= i_cfg.quota_tt;
      2'(SLOT_RC): over_class = held_class_r[SLOT_RC] >= i_cfg.quota_rc;
      default:     over_class = held_class_r[SLOT_BE] >= i_cfg.quota_be;
    endcase
  end

  assign over_port = ((slot == 2'(SLOT_RC))
                      && (held_rc_r[op2_port_r] >= i_cfg.port_quota_rc[op2_port_r]))
                   || ((slot == 2'(SLOT_BE))
                      && (held_be_r[op2_port_r] >= i_cfg.port_quota_be[op2_port_r]));
  assign over_vl = (op2_req_r.cell_quota != '0) && (vl_count >= op2_req_r.cell_quota);
  assign no_cell = !i_free_valid || ((slot != 2'(SLOT_TT)) && (i_free_count <= i_cfg.tt_reserve));
  assign grant = is_alloc && !over_class && !over_port && !over_vl && !no_cell;

  assign o_free_pop = grant;

  // Counter write: sweep, a chain's return, or a granted cell
  always_comb begin
    vl_we    = 1'b0;
    vl_waddr = op2_req_r.vl_idx;
    vl_wdata = vl_count + 1'b1;
    if (!swept_r) begin
      vl_we    = 1'b1;
      vl_waddr = sweep_idx_r;
      vl_wdata = '0;
    end else if (op2_valid_r && op2_dec_r) begin
      vl_we    = 1'b1;
      vl_wdata = vl_count - CNT_CELLS_W'(op2_cells_r);
    end else if (grant) begin
      vl_we = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else begin
      last_valid_r <= vl_we && swept_r;
    end
  end

  always_ff @(posedge i_clk) begin
    last_vl_r    <= vl_waddr;
    last_count_r <= vl_wdata;
  end

  // HELD CELLS
  logic [1:0] ret_slot;

  assign ret_slot = class_slot(i_ret_cls);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_class_r <= '0;
      held_rc_r    <= '0;
      held_be_r    <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        held_class_r[c] <= held_class_r[c]
                         + count_t'(grant && (slot == 2'(c)))
                         - count_t'(i_ret_valid && (ret_slot == 2'(c)));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        held_rc_r[p] <= held_rc_r[p]
                      + count_t'(grant && (slot == 2'(SLOT_RC)) && (op2_port_r == PORT_W'(p)))
                      - count_t'(i_ret_valid && (ret_slot == 2'(SLOT_RC))
                                 && (i_ret_port == PORT_W'(p)));
        held_be_r[p] <= held_be_r[p]
                      + count_t'(grant && (slot == 2'(SLOT_BE)) && (op2_port_r == PORT_W'(p)))
                      - count_t'(i_ret_valid && (ret_slot == 2'(SLOT_BE))
                                 && (i_ret_port == PORT_W'(p)));
      end
    end
  end

  // RESPONSE
  // The payload is shared by all ports; only the valid is per port.
  logic          [NUM_PORTS-1:0] rsp_valid_r;
  fl_alloc_rsp_t                 rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      rsp_valid_r <= is_alloc ? (NUM_PORTS'(1) << op2_port_r) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (is_alloc) begin
      rsp_r.ok <= grant;
      rsp_r.cell_idx <= i_free_head;
      rsp_r.reason   <= (over_class || over_port || over_vl) ? DROP_QUOTA
                      : grant ? DROP_NONE : DROP_BUFFER_FULL;
    end
  end

  assign o_alloc_rsp_valid = rsp_valid_r;
  assign o_alloc_rsp       = {NUM_PORTS{rsp_r}};

  // LINK WRITE
  // Registered for timing; the link is read only after the frame's commit.
  logic     link_we_r;
  fl_cell_t link_addr_r;
  fl_cell_t link_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_we_r <= 1'b0;
    end else begin
      link_we_r <= grant && !op2_req_r.first;
    end
  end

  always_ff @(posedge i_clk) begin
    link_addr_r <= op2_req_r.prev;
    link_data_r <= i_free_head;
  end

  assign o_link_we   = link_we_r;
  assign o_link_addr = link_addr_r;
  assign o_link_data = link_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  count_t held_total;

  assign held_total = held_class_r[SLOT_TT] + held_class_r[SLOT_RC] + held_class_r[SLOT_BE];

  // Own limits of the request in stage 2
  count_t       own_class_held;
  count_t       own_class_quota;
  logic         own_port_counted;
  count_t       own_port_held;
  count_t       own_port_quota;
  logic         own_reserve_barred;
  logic   [3:0] own_limit;  // class, port, VL, pool

  always_comb begin
    own_port_counted   = 1'b1;
    own_reserve_barred = 1'b1;
    case (op2_req_r.cls)
      CLASS_TT: begin
        own_class_held     = held_class_r[SLOT_TT];
        own_class_quota    = i_cfg.quota_tt;
        own_port_counted   = 1'b0;
        own_port_held      = '0;
        own_port_quota     = '0;
        own_reserve_barred = 1'b0;
      end
      CLASS_RC: begin
        own_class_held  = held_class_r[SLOT_RC];
        own_class_quota = i_cfg.quota_rc;
        own_port_held   = held_rc_r[op2_port_r];
        own_port_quota  = i_cfg.port_quota_rc[op2_port_r];
      end
      default: begin
        own_class_held  = held_class_r[SLOT_BE];
        own_class_quota = i_cfg.quota_be;
        own_port_held   = held_be_r[op2_port_r];
        own_port_quota  = i_cfg.port_quota_be[op2_port_r];
      end
    endcase
  end

  assign own_limit[0] = own_class_held >= own_class_quota;
  assign own_limit[1] = own_port_counted && (own_port_held >= own_port_quota);
  assign own_limit[2] = (op2_req_r.cell_quota != '0)
                      && (vl_count >= count_t'(op2_req_r.cell_quota));
  assign own_limit[3] = !i_free_valid || (i_free_count == '0)
                      || (own_reserve_barred && (i_free_count <= i_cfg.tt_reserve));

  a_cells_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_done |-> (CNT_CELLS_W + 1)'(i_free_count) + (CNT_CELLS_W + 1)'(held_total)
                    == (CNT_CELLS_W + 1)'(NUM_CELLS))
  else $error("fl_buf_quota: free cells and held cells do not add up to %0d", NUM_CELLS);

  a_refusal_own_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_alloc && !grant |-> own_limit != '0)
  else $error("fl_buf_quota: port %0d refused below its own limits", op2_port_r);

  a_no_grant_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> o_alloc_ready == '0)
  else $error("fl_buf_quota: allocation before the initialization is done");

  a_no_op_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !swept_r |-> !op2_valid_r)
  else $error("fl_buf_quota: counter operation during the sweep");

  a_dec_push_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vl_dec_valid |-> !dec_full)
  else $error("fl_buf_quota: per-link return pushed while full");

  a_vl_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op2_valid_r && op2_dec_r |-> vl_count >= count_t'(op2_cells_r))
  else $error("fl_buf_quota: per-link count below zero");

  a_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ret_valid |-> held_class_r[ret_slot] != '0)
  else $error("fl_buf_quota: cell returned by a class that holds none");
`endif

endmodule
