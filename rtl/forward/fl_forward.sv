// Forwarding and policing unit with the VL table, TT receive windows and RC policers.
module fl_forward
  import fl_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The configuration bundle goes to every unit and this one needs none of it.
    input fl_cfg_t  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // Checks carry their own arrival stamps, so the running timer is not needed.
    input fl_time_t i_free_time,
    /* verilator lint_on UNUSEDSIGNAL */

    // LOOKUPS
    input  logic         [NUM_PORTS-1:0]              i_lkup_valid,
    output logic         [NUM_PORTS-1:0]              o_lkup_ready,
    input  logic         [NUM_PORTS-1:0][VL_ID_W-1:0] i_lkup_vl_id,
    output logic         [NUM_PORTS-1:0]              o_lkup_rsp_valid,
    output fl_lkup_rsp_t [NUM_PORTS-1:0]              o_lkup_rsp,

    // CHECKS
    input  logic        [NUM_PORTS-1:0] i_chk_valid,
    output logic        [NUM_PORTS-1:0] o_chk_ready,
    input  fl_chk_req_t [NUM_PORTS-1:0] i_chk,
    output logic        [NUM_PORTS-1:0] o_chk_rsp_valid,
    output fl_chk_rsp_t [NUM_PORTS-1:0] o_chk_rsp,

    // TABLES
    input  logic               i_tbl_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Index bits above the largest table are not decoded.
    input  fl_tbl_req_t        i_tbl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               o_tbl_done,
    output logic        [63:0] o_tbl_rdata,
    output logic               o_init_done
);

  localparam int SLOT_AW = SLOT_W + 1;
  localparam int POL_AW = POL_IDX_W + 1;
  localparam int TBL_WAIT_MAX = 16;  // cycles a table access yields before it takes priority
  localparam int TBL_WAIT_W = 5;

  // INITIALIZATION SWEEP
  // One pass over the VL table clears the smaller RAMs on the way, each in its first cycles.
  logic                init_done_r;
  logic [VL_IDX_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == VL_IDX_W'(NUM_VLS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // TABLE ARBITRATION
  // A table access takes its RAM in any cycle that no lookup or check claims, and claims it
  // outright once it has yielded more than TBL_WAIT_MAX cycles.
  logic                  tbl_is_vl;
  logic                  tbl_is_slot;
  logic                  tbl_is_pol;
  logic                  tbl_busy;
  logic                  tbl_req;
  logic                  tbl_prio;
  logic                  tbl_claimed;
  logic                  tbl_go;
  logic                  tbl_access_r;
  logic                  tbl_data_r;
  logic                  tbl_done_r;
  logic [TBL_WAIT_W-1:0] tbl_wait_r;
  logic [          63:0] tbl_rdata_r;

  logic                  vl_claim;
  logic                  slot_claim;
  logic                  pol_claim;
  logic [          63:0] vl_rdata;
  logic [          63:0] slot_rdata;
  logic [          63:0] pol_rdata;

  assign tbl_is_vl = (i_tbl.tbl == TBL_FWD_VL);
  assign tbl_is_slot = (i_tbl.tbl == TBL_FWD_SLOT);
  assign tbl_is_pol = (i_tbl.tbl == TBL_FWD_POL);

  assign tbl_busy = tbl_access_r || tbl_data_r || tbl_done_r;
  assign tbl_req = i_tbl_valid && !tbl_busy && init_done_r;
  assign tbl_prio = tbl_req && (tbl_wait_r > TBL_WAIT_W'(TBL_WAIT_MAX));
  assign tbl_claimed = (tbl_is_vl && vl_claim) || (tbl_is_slot && slot_claim) ||
      (tbl_is_pol && pol_claim);
  assign tbl_go = tbl_req && !tbl_claimed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_access_r <= 1'b0;
      tbl_data_r   <= 1'b0;
      tbl_done_r   <= 1'b0;
      tbl_wait_r   <= '0;
    end else begin
      tbl_access_r <= tbl_go;
      tbl_data_r   <= tbl_access_r;
      tbl_done_r   <= tbl_data_r;
      tbl_wait_r   <= (tbl_req && !tbl_go) ? tbl_wait_r + 1'b1 : '0;
    end
  end

  // The request is held until done, so the access stage reads it straight from the port.
  always_ff @(posedge i_clk) begin
    if (tbl_data_r) begin
      if (i_tbl.write) begin
        tbl_rdata_r <= '0;
      end else if (tbl_is_vl) begin
        tbl_rdata_r <= vl_rdata;
      end else if (tbl_is_slot) begin
        tbl_rdata_r <= slot_rdata;
      end else if (tbl_is_pol) begin
        tbl_rdata_r <= pol_rdata;
      end else begin
        tbl_rdata_r <= '0;
      end
    end
  end

  assign o_tbl_done  = tbl_done_r;
  assign o_tbl_rdata = tbl_rdata_r;

  // LOOKUP
  // Ready stays low while in reset, before the state behind it is cleared.
  fl_fwd_lookup u_lookup (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hold          (!i_rst_n || !init_done_r || (tbl_prio && tbl_is_vl)),
      .o_claim         (vl_claim),
      .i_lkup_valid    (i_lkup_valid),
      .o_lkup_ready    (o_lkup_ready),
      .i_lkup_vl_id    (i_lkup_vl_id),
      .o_lkup_rsp_valid(o_lkup_rsp_valid),
      .o_lkup_rsp      (o_lkup_rsp),
      .i_init_we       (!init_done_r),
      .i_init_addr     (init_addr_r),
      .i_tbl_en        (tbl_access_r && tbl_is_vl),
      .i_tbl_we        (i_tbl.write),
      .i_tbl_addr      (i_tbl.index[VL_IDX_W-1:0]),
      .i_tbl_wdata     (i_tbl.wdata),
      .o_rdata         (vl_rdata)
  );

  // CHECK
  fl_fwd_check u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hold         (!i_rst_n || !init_done_r),
      .i_hold_tt      (tbl_prio && tbl_is_slot),
      .i_hold_rc      (tbl_prio && tbl_is_pol),
      .o_slot_claim   (slot_claim),
      .o_pol_claim    (pol_claim),
      .i_chk_valid    (i_chk_valid),
      .o_chk_ready    (o_chk_ready),
      .i_chk          (i_chk),
      .o_chk_rsp_valid(o_chk_rsp_valid),
      .o_chk_rsp      (o_chk_rsp),
      .i_init_we      (!init_done_r),
      .i_init_addr    (init_addr_r),
      .i_slot_tbl_en  (tbl_access_r && tbl_is_slot),
      .i_pol_tbl_en   (tbl_access_r && tbl_is_pol),
      .i_tbl_we       (i_tbl.write),
      .i_slot_tbl_addr(i_tbl.index[SLOT_AW-1:0]),
      .i_pol_tbl_addr (i_tbl.index[POL_AW-1:0]),
      .i_tbl_wdata    (i_tbl.wdata),
      .o_slot_rdata   (slot_rdata),
      .o_pol_rdata    (pol_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Multi-cycle rules use registers of their own, so that every rule fits one single-cycle
  // assertion.
  logic        tbl_open_r;
  logic        tbl_done_last_r;
  fl_tbl_req_t tbl_held_r;
  logic        init_done_last_r;

  always_ff @(posedge i_clk) begin
    tbl_open_r <= i_rst_n && i_tbl_valid && !o_tbl_done;
    tbl_done_last_r <= i_rst_n && o_tbl_done;
    init_done_last_r <= i_rst_n && init_done_r;
    tbl_held_r <= i_tbl;
  end

  logic done_unasked;
  logic tbl_moved;
  logic tbl_kept;
  logic tbl_starved;
  logic sweep_access;
  logic init_lost;

  assign done_unasked = o_tbl_done && !i_tbl_valid;
  assign tbl_moved = tbl_open_r && (!i_tbl_valid || (i_tbl != tbl_held_r));
  assign tbl_kept = tbl_done_last_r && i_tbl_valid;
  assign tbl_starved = tbl_prio && !tbl_go;
  assign sweep_access = !init_done_r && ((o_lkup_ready != '0) || (o_chk_ready != '0) || tbl_go);
  assign init_lost = init_done_last_r && !init_done_r;

  a_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(done_unasked || tbl_moved || tbl_kept || tbl_starved || sweep_access || init_lost))
  else begin
    if ($sampled(done_unasked)) $error("fl_forward: table done without a request");
    if ($sampled(tbl_moved)) $error("fl_forward: table request changed before done");
    if ($sampled(tbl_kept)) $error("fl_forward: table request not dropped after done");
    if ($sampled(tbl_starved)) $error("fl_forward: table access starved past its limit");
    if ($sampled(sweep_access)) $error("fl_forward: access accepted during the sweep");
    if ($sampled(init_lost)) $error("fl_forward: init done dropped without a reset");
  end
`endif

endmodule
