// VL table and the lookup pipeline shared by the eight ingress ports.
module fl_fwd_lookup
  import fl_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_hold,
    output logic o_claim,

    // LOOKUPS
    input  logic         [NUM_PORTS-1:0]              i_lkup_valid,
    output logic         [NUM_PORTS-1:0]              o_lkup_ready,
    input  logic         [NUM_PORTS-1:0][VL_ID_W-1:0] i_lkup_vl_id,
    output logic         [NUM_PORTS-1:0]              o_lkup_rsp_valid,
    output fl_lkup_rsp_t [NUM_PORTS-1:0]              o_lkup_rsp,

    // SWEEP AND TABLE ACCESS
    input  logic                i_init_we,
    input  logic [VL_IDX_W-1:0] i_init_addr,
    input  logic                i_tbl_en,
    input  logic                i_tbl_we,
    input  logic [VL_IDX_W-1:0] i_tbl_addr,
    input  logic [        63:0] i_tbl_wdata,
    output logic [        63:0] o_rdata
);

  localparam logic [1:0] CLASS_INVALID = 2'd3;
  localparam int ENTRY_W = $bits(fl_vl_entry_t);

  // ARBITRATION
  logic [NUM_PORTS-1:0] pending_r;
  logic [NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0] grant;
  logic [   PORT_W-1:0] grant_idx;
  logic                 grant_valid;

  assign request = i_lkup_valid & ~pending_r & {NUM_PORTS{!i_hold}};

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

  assign o_lkup_ready = grant;
  assign o_claim      = grant_valid;

  // READ STAGE
  logic               read_valid_r;
  logic [ PORT_W-1:0] read_port_r;
  logic [VL_ID_W-1:0] read_vl_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      read_port_r  <= grant_idx;
      read_vl_id_r <= i_lkup_vl_id[grant_idx];
    end
  end

  // VL TABLE
  logic                ram_en;
  logic                ram_we;
  logic [VL_IDX_W-1:0] ram_addr;
  logic [ ENTRY_W-1:0] ram_wdata;
  logic [ ENTRY_W-1:0] ram_rdata;

  assign ram_en = i_init_we || read_valid_r || i_tbl_en;
  assign ram_we = i_init_we || (i_tbl_en && i_tbl_we);

  always_comb begin
    if (i_init_we) begin
      ram_addr  = i_init_addr;
      ram_wdata = '0;
    end else if (read_valid_r) begin
      ram_addr  = read_vl_id_r[VL_IDX_W-1:0];
      ram_wdata = i_tbl_wdata;
    end else begin
      ram_addr  = i_tbl_addr;
      ram_wdata = i_tbl_wdata;
    end
  end

  fl_ram_sp #(
      .DEPTH(NUM_VLS),
      .WIDTH(ENTRY_W)
  ) u_vl_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  assign o_rdata = ram_rdata;

  // MATCH STAGE
  logic                        match_valid_r;
  logic         [  PORT_W-1:0] match_port_r;
  logic         [VL_TAG_W-1:0] match_tag_r;
  fl_vl_entry_t                entry;
  logic                        known;
  logic                        own_port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_valid_r <= 1'b0;
    end else begin
      match_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    match_port_r <= read_port_r;
    match_tag_r  <= read_vl_id_r[VL_ID_W-1-:VL_TAG_W];
  end

  assign entry    = fl_vl_entry_t'(ram_rdata);
  assign known    = entry.valid && (entry.cls != CLASS_INVALID) && (entry.tag == match_tag_r);
  assign own_port = (entry.in_port == match_port_r);

  // RESPONSE
  logic         [NUM_PORTS-1:0] rsp_valid_r;
  fl_lkup_rsp_t                 rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      rsp_valid_r <= match_valid_r ? (NUM_PORTS'(1) << match_port_r) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r.hit   <= known && own_port;
    rsp_r.entry <= entry;
    if (!known) begin
      rsp_r.reason <= DROP_UNKNOWN_VL;
    end else if (!own_port) begin
      rsp_r.reason <= DROP_WRONG_PORT;
    end else begin
      rsp_r.reason <= DROP_NONE;
    end
  end

  assign o_lkup_rsp_valid = rsp_valid_r;
  assign o_lkup_rsp       = {NUM_PORTS{rsp_r}};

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
  // Stalled lookups are compared with a copy taken when the stall began, so that every port
  // and rule fits one single-cycle assertion.
  function automatic int lowest_index(logic [NUM_PORTS-1:0] bits);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (bits[p]) begin
        return p;
      end
    end
    return -1;
  endfunction

  logic [NUM_PORTS-1:0]              stall_r;
  logic [NUM_PORTS-1:0][VL_ID_W-1:0] held_r;
  logic [NUM_PORTS-1:0]              moved;

  always_ff @(posedge i_clk) begin
    stall_r <= {NUM_PORTS{i_rst_n}} & i_lkup_valid & ~o_lkup_ready;
    held_r  <= i_lkup_vl_id;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign moved[p] = stall_r[p] && (!i_lkup_valid[p] || (i_lkup_vl_id[p] != held_r[p]));
  end

  logic grant_several;
  logic rsp_several;
  logic grant_twice;
  logic rsp_unasked;
  logic ram_twice;
  logic grant_held;

  assign grant_several = !$onehot0(o_lkup_ready);
  assign rsp_several = !$onehot0(o_lkup_rsp_valid);
  assign grant_twice = (o_lkup_ready & pending_r) != '0;
  assign rsp_unasked = (o_lkup_rsp_valid & ~pending_r) != '0;
  assign ram_twice = !$onehot0({i_init_we, read_valid_r, i_tbl_en});
  assign grant_held = i_hold && (o_lkup_ready != '0);

  a_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(grant_several || rsp_several || grant_twice || rsp_unasked || ram_twice || grant_held ||
      (moved != '0)))
  else begin
    if ($sampled(grant_several)) $error("fl_fwd_lookup: lookup grant not one-hot");
    if ($sampled(rsp_several)) $error("fl_fwd_lookup: more than one response in a cycle");
    if ($sampled(grant_twice)) begin
      $error("fl_fwd_lookup: second lookup accepted while one is in flight");
    end
    if ($sampled(rsp_unasked)) $error("fl_fwd_lookup: response without a lookup in flight");
    if ($sampled(ram_twice)) $error("fl_fwd_lookup: VL table port used twice in a cycle");
    if ($sampled(grant_held)) $error("fl_fwd_lookup: lookup accepted while held");
    if ($sampled(moved) != '0) begin
      $error("fl_fwd_lookup: lookup of port %0d changed while stalled", lowest_index(
             $sampled(moved)));
    end
  end
`endif

endmodule
