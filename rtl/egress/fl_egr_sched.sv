// Schedule RAM of both banks, shared by the port blocks and the table window.
module fl_egr_sched
  import fl_pkg::*;
#(
    // Smaller than the package value only in unit layout runs
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = fl_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter int ENTRY_W   = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    // PORT READS
    input  logic [NUM_PORTS-1:0]               i_req_valid,
    input  logic [NUM_PORTS-1:0]               i_req_bank,
    input  logic [NUM_PORTS-1:0][SCHED_AW-1:0] i_req_addr,
    output logic [NUM_PORTS-1:0]               o_gnt,
    output logic [NUM_PORTS-1:0]               o_rsp_valid,
    output logic [NUM_PORTS-1:0][ ENTRY_W-1:0] o_rsp_entry,

    // TABLE WINDOW
    input  logic               i_tbl_valid,
    input  fl_tbl_req_t        i_tbl,
    output logic               o_tbl_done,
    output logic        [63:0] o_tbl_rdata,

    output logic o_init_done
);

  localparam int NUM_SCHED_BANKS = 2;
  localparam int SEL_W = $clog2(NUM_PORTS);  // zero for one port
  localparam int RAM_AW = SEL_W + SCHED_AW;
  localparam int RAM_DEPTH = NUM_PORTS << SCHED_AW;
  localparam int NUM_REQ = NUM_PORTS + 1;
  localparam int REQ_W = $clog2(NUM_REQ);
  localparam int TBL_REQ = NUM_PORTS;
  localparam int IDX_BANK = SCHED_AW;
  localparam int IDX_PORT = SCHED_AW + 1;
  localparam int IDX_PORT_W = 16 - IDX_PORT;
  localparam int PSEL_W = (NUM_PORTS > 1) ? SEL_W : 1;

  typedef logic [IDX_PORT_W-1:0] index_port_t;

  // Addresses are {port, entry}, and a port of zero width drops out of the cast.
  function automatic logic [RAM_AW-1:0] ram_address(input index_port_t port,
                                                    input logic [SCHED_AW-1:0] entry);
    return RAM_AW'({port, entry});
  endfunction

  // INITIALIZATION SWEEP
  logic              init_done_r;
  logic [RAM_AW-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == RAM_AW'(RAM_DEPTH - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // TABLE REQUEST
  // A request is served once, and the register block drops valid for a cycle after done.
  logic              tbl_busy_r;
  logic              tbl_hold_r;
  logic              tbl_pending;
  logic              tbl_legal;
  logic              tbl_bank;
  logic [RAM_AW-1:0] tbl_addr;
  logic              tbl_gnt;
  logic              tbl_refuse;
  logic              tbl_read_r;
  logic              tbl_rbank_r;
  logic              tbl_done_r;

  assign tbl_pending = init_done_r && i_tbl_valid && !tbl_busy_r && !tbl_hold_r;
  assign tbl_legal = (i_tbl.tbl == TBL_EGR_SCHED)
                   && (i_tbl.index[15:IDX_PORT] < index_port_t'(NUM_PORTS));
  assign tbl_bank = i_tbl.index[IDX_BANK];
  assign tbl_addr = ram_address(i_tbl.index[15:IDX_PORT], i_tbl.index[SCHED_AW-1:0]);
  assign tbl_refuse = tbl_pending && !tbl_legal;

  // BANKS
  logic [NUM_SCHED_BANKS-1:0][NUM_REQ-1:0] req;
  logic [NUM_SCHED_BANKS-1:0][NUM_REQ-1:0] gnt;
  logic [NUM_SCHED_BANKS-1:0][  REQ_W-1:0] gnt_idx;
  logic [NUM_SCHED_BANKS-1:0]              gnt_any;
  logic [NUM_SCHED_BANKS-1:0][ENTRY_W-1:0] ram_q;

  for (genvar b = 0; b < NUM_SCHED_BANKS; b++) begin : g_bank
    logic               ram_en;
    logic               ram_we;
    logic [ RAM_AW-1:0] ram_addr;
    logic [ENTRY_W-1:0] ram_wdata;
    logic [ PSEL_W-1:0] port_sel;

    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        req[b][p] = init_done_r && i_req_valid[p] && (i_req_bank[p] == 1'(b));
      end
      req[b][TBL_REQ] = tbl_pending && tbl_legal && (tbl_bank == 1'(b));
    end

    fl_rr_arb #(
        .N(NUM_REQ)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (req[b]),
        .i_take     (1'b1),
        .o_grant    (gnt[b]),
        .o_grant_idx(gnt_idx[b]),
        .o_valid    (gnt_any[b])
    );

    always_comb begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_addr_r;
      ram_wdata = '0;
      port_sel  = '0;
      if (init_done_r) begin
        ram_en = gnt_any[b];
        ram_we = gnt[b][TBL_REQ] && i_tbl.write;
        if (gnt[b][TBL_REQ]) begin
          ram_addr  = tbl_addr;
          ram_wdata = i_tbl.wdata[ENTRY_W-1:0];
        end else begin
          port_sel = PSEL_W'(gnt_idx[b]);
          ram_addr = ram_address(index_port_t'(port_sel), i_req_addr[port_sel]);
        end
      end
    end

    fl_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(ram_q[b])
    );
  end

  // PORT RESPONSES
  logic [NUM_PORTS-1:0] rsp_valid_r;
  logic [NUM_PORTS-1:0] rsp_bank_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_gnt[p] = gnt[0][p] || gnt[1][p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      rsp_valid_r <= o_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_bank_r <= i_req_bank;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_rsp_entry[p] = ram_q[rsp_bank_r[p]];
    end
  end

  assign o_rsp_valid = rsp_valid_r;

  // TABLE COMPLETION
  assign tbl_gnt = gnt[0][TBL_REQ] || gnt[1][TBL_REQ];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_busy_r <= 1'b0;
      tbl_hold_r <= 1'b0;
      tbl_done_r <= 1'b0;
      tbl_read_r <= 1'b0;
    end else begin
      tbl_done_r <= tbl_gnt || tbl_refuse;
      tbl_read_r <= tbl_gnt && !i_tbl.write;
      if (tbl_gnt || tbl_refuse) begin
        tbl_busy_r <= 1'b1;
      end else if (tbl_done_r) begin
        tbl_busy_r <= 1'b0;
      end
      if (tbl_done_r) begin
        tbl_hold_r <= 1'b1;
      end else if (!i_tbl_valid) begin
        tbl_hold_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tbl_rbank_r <= tbl_bank;
  end

  assign o_tbl_done  = tbl_done_r;
  assign o_tbl_rdata = tbl_read_r ? 64'(ram_q[tbl_rbank_r]) : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tbl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_valid && !o_tbl_done && $past(
      i_tbl_valid
  ) && !$past(
      o_tbl_done
  ) |-> $stable(
      i_tbl
  ))
  else $error("fl_egr_sched: table request changed while pending");
  a_rsp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt[0]) && $onehot0(gnt[1]))
  else $error("fl_egr_sched: more than one grant per bank");
  a_no_grant_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done_r |-> (o_gnt == '0) && !o_tbl_done)
  else $error("fl_egr_sched: access during the initialization sweep");
`endif

endmodule
