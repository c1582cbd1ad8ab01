// Engine PCF dispatch: request holders, one descriptor per cycle, transparent-clock base.
module fl_prot_dispatch
  import fl_pkg::*;
  import fl_prot_base_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared configuration bundle, only the PCF ports and Dmax are read here
    input  fl_cfg_t      i_cfg,
    input  fl_time_t     i_free_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_cancel,
    input  logic         i_relay_valid,
    input  fl_prot_req_t i_relay,
    input  logic         i_cmp_valid,
    input  fl_prot_req_t i_cmp,
    input  logic         i_ca_valid,     // goes once the free-running time reaches its reference
    input  fl_prot_req_t i_ca,
    input  logic         i_in_valid,
    input  fl_prot_req_t i_in,
    input  logic         i_cs_valid,
    input  fl_prot_req_t i_cs,
    output logic         o_desc_valid,
    output fl_pcf_desc_t o_desc
);

  localparam int REQ_W = $bits(fl_prot_req_t);
  localparam int CMP_FIFO_DEPTH = 4;

  // HOLDERS
  logic                                        relay_pend_r;
  fl_prot_req_t                                relay_r;
  logic                                        ca_pend_r;
  logic                                        ca_new_r;
  logic                                        ca_due_r;
  fl_prot_req_t                                ca_r;
  logic                                        in_pend_r;
  fl_prot_req_t                                in_r;
  logic                                        cs_pend_r;
  fl_prot_req_t                                cs_r;
  logic                                        cmp_empty;
  logic                                        cmp_full;
  logic         [                   REQ_W-1:0] cmp_head;
  logic         [$clog2(CMP_FIFO_DEPTH+1)-1:0] cmp_count;

  /* verilator lint_off UNUSEDSIGNAL */  // only the sign of the wrap-aware difference is read
  logic         [                   KEY_W-1:0] ca_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ca_wait = i_free_time[KEY_W-1:0] - ca_r.ref_time[KEY_W-1:0];

  // ARBITRATION
  logic         grant_relay;
  logic         grant_cmp;
  logic         grant_ca;
  logic         grant_in;
  logic         grant_cs;
  logic         grant;
  fl_prot_req_t chosen;

  assign grant_relay = relay_pend_r;
  assign grant_cmp   = !grant_relay && !cmp_empty;
  assign grant_ca    = !grant_relay && cmp_empty && ca_pend_r && ca_due_r && !ca_new_r;
  assign grant_in    = !grant_relay && cmp_empty && !grant_ca && in_pend_r;
  assign grant_cs    = !grant_relay && cmp_empty && !grant_ca && !in_pend_r && cs_pend_r;
  assign grant       = grant_relay || grant_cmp || grant_ca || grant_in || grant_cs;

  always_comb begin
    chosen = cs_r;
    if (grant_relay) begin
      chosen = relay_r;
    end else if (grant_cmp) begin
      chosen = fl_prot_req_t'(cmp_head);
    end else if (grant_ca) begin
      chosen = ca_r;
    end else if (grant_in) begin
      chosen = in_r;
    end
  end

  fl_fifo #(
      .DEPTH(CMP_FIFO_DEPTH),
      .WIDTH(REQ_W)
  ) u_cmp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_cancel),
      .i_push (i_cmp_valid && !cmp_full),
      .i_data (i_cmp),
      .i_pop  (grant_cmp),
      .o_data (cmp_head),
      .o_full (cmp_full),
      .o_empty(cmp_empty),
      .o_count(cmp_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      relay_pend_r <= 1'b0;
      ca_pend_r    <= 1'b0;
      ca_new_r     <= 1'b0;
      ca_due_r     <= 1'b0;
      in_pend_r    <= 1'b0;
      cs_pend_r    <= 1'b0;
    end else begin
      relay_pend_r <= i_relay_valid || (relay_pend_r && !grant_relay);
      ca_pend_r    <= i_ca_valid || (ca_pend_r && !grant_ca);
      ca_new_r     <= i_ca_valid;
      ca_due_r     <= !ca_wait[KEY_W-1];
      in_pend_r    <= i_in_valid || (in_pend_r && !grant_in);
      cs_pend_r    <= i_cs_valid || (cs_pend_r && !grant_cs);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_relay_valid) begin
      relay_r <= i_relay;
    end
    if (i_ca_valid) begin
      ca_r <= i_ca;
    end
    if (i_in_valid) begin
      in_r <= i_in;
    end
    if (i_cs_valid) begin
      cs_r <= i_cs;
    end
  end

  // TRANSPARENT-CLOCK BASE
  logic [1:0] out_valid_r;
  fl_prot_req_t out_r[2];
  logic [63:0] tc_stored;

  fl_prot_sum3 #(
      .W   (64),
      .SEGS(2)
  ) u_tc (
      .i_clk(i_clk),
      .i_a  (chosen.base),
      .i_b  (chosen.offset),
      .i_c  (chosen.ref_time),
      .o_sum(tc_stored)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= {out_valid_r[0], grant};
    end
  end

  always_ff @(posedge i_clk) begin
    out_r[0] <= chosen;
    out_r[1] <= out_r[0];
  end

  assign o_desc_valid        = out_valid_r[1];
  assign o_desc.pcf_type     = out_r[1].pcf_type;
  assign o_desc.cycle        = out_r[1].cycle;
  assign o_desc.membership   = out_r[1].membership;
  assign o_desc.cluster_time = out_r[1].cluster_time;
  assign o_desc.tc_stored    = tc_stored;
  assign o_desc.port_mask    = i_cfg.pcf_port_mask;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [63:0] tc_now;
  logic [63:0] tc_limit;

  assign tc_now = tc_stored + i_free_time[63:0];
  assign tc_limit = out_r[1].relay ? (64'(i_cfg.dmax) << (FRAC_W + 1)) : (64'(i_cfg.dmax) << FRAC_W);

  a_tc_sane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_valid |-> tc_now < tc_limit)
  else $error("fl_prot_dispatch: engine PCF leaves with a TC beyond its limit");
  a_cmp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_valid |-> !cmp_full && cmp_count < 3'(CMP_FIFO_DEPTH))
  else $error("fl_prot_dispatch: compressed PCF request lost");
`endif

endmodule
