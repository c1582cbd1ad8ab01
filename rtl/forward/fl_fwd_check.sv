// End-of-frame checks against the TT receive windows and the RC policers.
module fl_fwd_check
  import fl_pkg::*;
#(
    localparam int SLOT_AW = SLOT_W + 1,    // {bank, slot}
    localparam int POL_AW  = POL_IDX_W + 1  // {bank, policer}
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_hold,
    input  logic i_hold_tt,
    input  logic i_hold_rc,
    output logic o_slot_claim,
    output logic o_pol_claim,

    // CHECKS
    input  logic        [NUM_PORTS-1:0] i_chk_valid,
    output logic        [NUM_PORTS-1:0] o_chk_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The VL index and the fractions of both stamps play no part in the checks.
    input  fl_chk_req_t [NUM_PORTS-1:0] i_chk,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [NUM_PORTS-1:0] o_chk_rsp_valid,
    output fl_chk_rsp_t [NUM_PORTS-1:0] o_chk_rsp,

    // SWEEP AND TABLE ACCESS
    input  logic                i_init_we,
    input  logic [VL_IDX_W-1:0] i_init_addr,
    input  logic                i_slot_tbl_en,
    input  logic                i_pol_tbl_en,
    input  logic                i_tbl_we,
    input  logic [ SLOT_AW-1:0] i_slot_tbl_addr,
    input  logic [  POL_AW-1:0] i_pol_tbl_addr,
    input  logic [        63:0] i_tbl_wdata,
    output logic [        63:0] o_slot_rdata,
    output logic [        63:0] o_pol_rdata
);

  localparam int CTIME_NS_W = CTIME_W - FRAC_W;

  // ARBITRATION
  logic [NUM_PORTS-1:0] pending_r;
  logic [NUM_PORTS-1:0] is_tt;
  logic [NUM_PORTS-1:0] is_rc;
  logic [NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0] grant;
  logic [   PORT_W-1:0] grant_idx;
  logic                 grant_valid;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      is_tt[p] = (i_chk[p].cls == CLASS_TT);
      is_rc[p] = (i_chk[p].cls == CLASS_RC);
      request[p] = i_chk_valid[p] && !pending_r[p] && !i_hold && !(i_hold_tt && is_tt[p]) &&
          !(i_hold_rc && is_rc[p]);
    end
  end

  fl_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (request),
      .i_take     (1'b1),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign o_chk_ready  = grant;
  assign o_slot_claim = |(grant & is_tt);
  assign o_pol_claim  = |(grant & is_rc);

  // STAGE 1 TABLE READ
  logic                  s1_valid_r;
  logic [    PORT_W-1:0] s1_port_r;
  logic [           1:0] s1_cls_r;
  logic                  s1_synced_r;
  logic                  s1_bank_r;
  logic [    SLOT_W-1:0] s1_slot_r;
  logic [ POL_IDX_W-1:0] s1_policer_r;
  logic [CTIME_NS_W-1:0] s1_cycle_ns_r;
  logic [      NS_W-1:0] s1_free_ns_r;
  logic                  s1_tt;
  logic                  s1_rc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      s1_port_r     <= grant_idx;
      s1_cls_r      <= i_chk[grant_idx].cls;
      s1_synced_r   <= i_chk[grant_idx].synced;
      s1_bank_r     <= i_chk[grant_idx].bank;
      s1_slot_r     <= i_chk[grant_idx].slot;
      s1_policer_r  <= i_chk[grant_idx].policer;
      s1_cycle_ns_r <= i_chk[grant_idx].arr_ctime[CTIME_W-1:FRAC_W];
      s1_free_ns_r  <= i_chk[grant_idx].arr_free[TIME_W-1:FRAC_W];
    end
  end

  assign s1_tt = s1_valid_r && (s1_cls_r == CLASS_TT);
  assign s1_rc = s1_valid_r && (s1_cls_r == CLASS_RC);

  // Slot timing, 2 banks x 256
  logic               slot_init;
  logic               slot_en;
  logic               slot_we;
  logic [SLOT_AW-1:0] slot_addr;
  logic [       63:0] slot_rdata;

  assign slot_init = i_init_we && (i_init_addr < VL_IDX_W'(2 * NUM_SLOTS));
  assign slot_en   = slot_init || s1_tt || i_slot_tbl_en;
  assign slot_we   = slot_init || (i_slot_tbl_en && i_tbl_we);

  always_comb begin
    if (slot_init) begin
      slot_addr = i_init_addr[SLOT_AW-1:0];
    end else if (s1_tt) begin
      slot_addr = {s1_bank_r, s1_slot_r};
    end else begin
      slot_addr = i_slot_tbl_addr;
    end
  end

  fl_ram_sp #(
      .DEPTH(2 * NUM_SLOTS),
      .WIDTH(64)
  ) u_slot_ram (
      .i_clk  (i_clk),
      .i_en   (slot_en),
      .i_we   (slot_we),
      .i_addr (slot_addr),
      .i_wdata(slot_init ? '0 : i_tbl_wdata),
      .o_rdata(slot_rdata)
  );

  // Policer configuration, 2 banks x 1024
  logic              pol_init;
  logic              pol_en;
  logic              pol_we;
  logic [POL_AW-1:0] pol_addr;
  logic [      63:0] pol_rdata;

  assign pol_init = i_init_we && (i_init_addr < VL_IDX_W'(2 * NUM_POLICERS));
  assign pol_en   = pol_init || s1_rc || i_pol_tbl_en;
  assign pol_we   = pol_init || (i_pol_tbl_en && i_tbl_we);

  always_comb begin
    if (pol_init) begin
      pol_addr = i_init_addr[POL_AW-1:0];
    end else if (s1_rc) begin
      pol_addr = {s1_bank_r, s1_policer_r};
    end else begin
      pol_addr = i_pol_tbl_addr;
    end
  end

  fl_ram_sp #(
      .DEPTH(2 * NUM_POLICERS),
      .WIDTH(64)
  ) u_pol_ram (
      .i_clk  (i_clk),
      .i_en   (pol_en),
      .i_we   (pol_we),
      .i_addr (pol_addr),
      .i_wdata(pol_init ? '0 : i_tbl_wdata),
      .o_rdata(pol_rdata)
  );

  assign o_slot_rdata = slot_rdata;
  assign o_pol_rdata  = pol_rdata;

  // STAGE 2 WINDOW AND POLICER START
  logic                  s2_valid_r;
  logic [    PORT_W-1:0] s2_port_r;
  logic [           1:0] s2_cls_r;
  logic                  s2_synced_r;
  logic [ POL_IDX_W-1:0] s2_policer_r;
  logic [CTIME_NS_W-1:0] s2_cycle_ns_r;
  logic [      NS_W-1:0] s2_free_ns_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_port_r     <= s1_port_r;
    s2_cls_r      <= s1_cls_r;
    s2_synced_r   <= s1_synced_r;
    s2_policer_r  <= s1_policer_r;
    s2_cycle_ns_r <= s1_cycle_ns_r;
    s2_free_ns_r  <= s1_free_ns_r;
  end

  fl_slot_entry_t window;
  fl_pol_entry_t  contract;
  logic           after_open;
  logic           before_close;
  logic           in_window;

  assign window = fl_slot_entry_t'(slot_rdata);
  assign contract = fl_pol_entry_t'(pol_rdata);
  assign after_open = (s2_cycle_ns_r >= window.open_ns);
  assign before_close = (s2_cycle_ns_r <= window.close_ns);

  // A window with open after close wraps through the cycle start.
  assign in_window = (window.open_ns <= window.close_ns) ? (after_open && before_close) :
      (after_open || before_close);

  logic conform;

  fl_fwd_police u_police (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_we  (i_init_we && (i_init_addr < VL_IDX_W'(NUM_POLICERS))),
      .i_init_addr(i_init_addr[POL_IDX_W-1:0]),
      .i_valid    (s2_valid_r && (s2_cls_r == CLASS_RC)),
      .i_policer  (s2_policer_r),
      .i_time     (s2_free_ns_r),
      .i_limit    (contract.limit_ns),
      .i_incr     (contract.incr_ns),
      .o_conform  (conform)
  );

  // STAGES 3 AND 4
  logic              s3_valid_r;
  logic [PORT_W-1:0] s3_port_r;
  logic [       1:0] s3_cls_r;
  logic              s3_synced_r;
  logic              s3_in_window_r;
  logic              s4_valid_r;
  logic [PORT_W-1:0] s4_port_r;
  logic [       1:0] s4_cls_r;
  logic              s4_synced_r;
  logic              s4_in_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_port_r      <= s2_port_r;
    s3_cls_r       <= s2_cls_r;
    s3_synced_r    <= s2_synced_r;
    s3_in_window_r <= in_window;
    s4_port_r      <= s3_port_r;
    s4_cls_r       <= s3_cls_r;
    s4_synced_r    <= s3_synced_r;
    s4_in_window_r <= s3_in_window_r;
  end

  // STAGE 5 RESPONSE
  logic        [NUM_PORTS-1:0] rsp_valid_r;
  fl_chk_rsp_t                 rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      rsp_valid_r <= s4_valid_r ? (NUM_PORTS'(1) << s4_port_r) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r.ok     <= 1'b1;
    rsp_r.reason <= DROP_NONE;
    if (s4_cls_r == CLASS_TT) begin
      if (!s4_synced_r) begin
        rsp_r.ok     <= 1'b0;
        rsp_r.reason <= DROP_TT_UNSYNC;
      end else if (!s4_in_window_r) begin
        rsp_r.ok     <= 1'b0;
        rsp_r.reason <= DROP_TT_WINDOW;
      end
    end else if (s4_cls_r == CLASS_RC) begin
      if (!conform) begin
        rsp_r.ok     <= 1'b0;
        rsp_r.reason <= DROP_RC_CONTRACT;
      end
    end
  end

  assign o_chk_rsp_valid = rsp_valid_r;
  assign o_chk_rsp       = {NUM_PORTS{rsp_r}};

  // IN-FLIGHT TRACKING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r | grant) & ~rsp_valid_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Stalled checks are compared with a copy taken when the stall began, so that every port
  // and rule fits one single-cycle assertion.
  function automatic int lowest_index(logic [NUM_PORTS-1:0] bits);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (bits[p]) begin
        return p;
      end
    end
    return -1;
  endfunction

  logic        [NUM_PORTS-1:0] stall_r;
  fl_chk_req_t [NUM_PORTS-1:0] held_r;
  logic        [NUM_PORTS-1:0] moved;

  always_ff @(posedge i_clk) begin
    stall_r <= {NUM_PORTS{i_rst_n}} & i_chk_valid & ~o_chk_ready;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_chk_valid[p] && !o_chk_ready[p]) begin
        held_r[p] <= i_chk[p];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign moved[p] = stall_r[p] && (!i_chk_valid[p] || (i_chk[p] != held_r[p]));
  end

  logic grant_several;
  logic rsp_several;
  logic grant_twice;
  logic rsp_unasked;
  logic slot_ram_twice;
  logic pol_ram_twice;
  logic grant_held;

  assign grant_several = !$onehot0(o_chk_ready);
  assign rsp_several = !$onehot0(o_chk_rsp_valid);
  assign grant_twice = (o_chk_ready & pending_r) != '0;
  assign rsp_unasked = (o_chk_rsp_valid & ~pending_r) != '0;
  assign slot_ram_twice = !$onehot0({slot_init, s1_tt, i_slot_tbl_en});
  assign pol_ram_twice = !$onehot0({pol_init, s1_rc, i_pol_tbl_en});
  assign grant_held = (i_hold && (o_chk_ready != '0)) || (i_hold_tt && o_slot_claim) ||
      (i_hold_rc && o_pol_claim);

  a_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(grant_several || rsp_several || grant_twice || rsp_unasked || slot_ram_twice ||
      pol_ram_twice || grant_held || (moved != '0)))
  else begin
    if ($sampled(grant_several)) $error("fl_fwd_check: check grant not one-hot");
    if ($sampled(rsp_several)) $error("fl_fwd_check: more than one response in a cycle");
    if ($sampled(grant_twice)) begin
      $error("fl_fwd_check: second check accepted while one is in flight");
    end
    if ($sampled(rsp_unasked)) $error("fl_fwd_check: response without a check in flight");
    if ($sampled(slot_ram_twice)) $error("fl_fwd_check: slot-timing port used twice in a cycle");
    if ($sampled(pol_ram_twice)) begin
      $error("fl_fwd_check: policer configuration port used twice in a cycle");
    end
    if ($sampled(grant_held)) $error("fl_fwd_check: check accepted while held");
    if ($sampled(moved) != '0) begin
      $error("fl_fwd_check: check of port %0d changed while stalled", lowest_index($sampled(moved)
             ));
    end
  end
`endif

endmodule
