// Cell banks of the buffer manager with per-bank arbitration of the writers and readers.
module fl_buf_banks
  import fl_pkg::*;
#(
    // Smaller than the package value only in unit layout runs
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = fl_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // INGRESS WRITES
    input  logic       [NUM_PORTS-1:0] i_wr_valid,
    output logic       [NUM_PORTS-1:0] o_wr_ready,
    input  fl_wr_req_t [NUM_PORTS-1:0] i_wr,

    // EGRESS READS
    input  logic       [NUM_PORTS-1:0] i_rd_valid,
    output logic       [NUM_PORTS-1:0] o_rd_ready,
    input  fl_rd_req_t [NUM_PORTS-1:0] i_rd,
    output logic       [NUM_PORTS-1:0] o_rd_rsp_valid,
    output fl_rd_rsp_t [NUM_PORTS-1:0] o_rd_rsp,

    // LINK UPDATES
    input logic     i_link_we,
    input fl_cell_t i_link_addr,
    input fl_cell_t i_link_data
);

  localparam int BANK_W = $clog2(NUM_BANKS);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_AW-1:0] bank_addr_t;

  function automatic bank_t bank_of(input bank_t index_low, input bank_t word_low);
    return index_low + word_low;
  endfunction

  function automatic bank_addr_t addr_of(input fl_cell_t index, input logic [WORD_IDX_W-1:0] word);
    return {index, word[WORD_IDX_W-1]};
  endfunction

  // REQUEST DECODE
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] tt_req;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] rd_req;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] wr_req;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] rd_grant;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] wr_grant;

  always_comb begin
    tt_req = '0;
    rd_req = '0;
    wr_req = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_rd_valid[p]) begin
        if (i_rd[p].tt) begin
          tt_req[bank_of(i_rd[p].cell_idx[BANK_W-1:0], i_rd[p].word[BANK_W-1:0])][p] = 1'b1;
        end else begin
          rd_req[bank_of(i_rd[p].cell_idx[BANK_W-1:0], i_rd[p].word[BANK_W-1:0])][p] = 1'b1;
        end
      end
      if (i_wr_valid[p]) begin
        wr_req[bank_of(i_wr[p].cell_idx[BANK_W-1:0], i_wr[p].word[BANK_W-1:0])][p] = 1'b1;
      end
    end
  end

  always_comb begin
    o_rd_ready = '0;
    o_wr_ready = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_rd_ready = o_rd_ready | rd_grant[b];
      o_wr_ready = o_wr_ready | wr_grant[b];
    end
  end

  // BANKS
  logic [NUM_BANKS-1:0][WORD_W-1:0] bank_rdata;
  logic [NUM_BANKS-1:0][CELL_W-1:0] link_rdata;
  logic [NUM_BANKS-1:0]             rsp_valid_r;
  logic [NUM_BANKS-1:0][PORT_W-1:0] rsp_port_r;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic       [NUM_PORTS-1:0] tt_win;
    logic       [NUM_PORTS-1:0] rd_win;
    logic       [NUM_PORTS-1:0] wr_win;
    logic       [   PORT_W-1:0] tt_idx;
    logic       [   PORT_W-1:0] rd_idx;
    logic       [   PORT_W-1:0] wr_idx;
    logic                       tt_any;
    logic                       rd_any;
    logic                       wr_any;
    logic       [   PORT_W-1:0] read_port;

    logic                       acc_valid_r;
    logic                       acc_we_r;
    bank_addr_t                 acc_addr_r;
    logic       [   WORD_W-1:0] acc_wdata_r;
    logic       [   PORT_W-1:0] acc_port_r;

    // Arbitration: TT reads, other reads, then writes
    fl_rr_arb #(
        .N(NUM_PORTS)
    ) u_tt_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (tt_req[b]),
        .i_take     (1'b1),
        .o_grant    (tt_win),
        .o_grant_idx(tt_idx),
        .o_valid    (tt_any)
    );

    fl_rr_arb #(
        .N(NUM_PORTS)
    ) u_rd_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (rd_req[b]),
        .i_take     (!tt_any),
        .o_grant    (rd_win),
        .o_grant_idx(rd_idx),
        .o_valid    (rd_any)
    );

    fl_rr_arb #(
        .N(NUM_PORTS)
    ) u_wr_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (wr_req[b]),
        .i_take     (!tt_any && !rd_any),
        .o_grant    (wr_win),
        .o_grant_idx(wr_idx),
        .o_valid    (wr_any)
    );

    assign rd_grant[b] = tt_any ? tt_win : rd_win;
    assign wr_grant[b] = (tt_any || rd_any) ? '0 : wr_win;
    assign read_port   = tt_any ? tt_idx : rd_idx;

    // Access stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        acc_valid_r <= 1'b0;
      end else begin
        acc_valid_r <= tt_any || rd_any || wr_any;
      end
    end

    always_ff @(posedge i_clk) begin
      if (tt_any || rd_any) begin
        acc_we_r   <= 1'b0;
        acc_addr_r <= addr_of(i_rd[read_port].cell_idx, i_rd[read_port].word);
        acc_port_r <= read_port;
      end else begin
        acc_we_r    <= 1'b1;
        acc_addr_r  <= addr_of(i_wr[wr_idx].cell_idx, i_wr[wr_idx].word);
        acc_wdata_r <= i_wr[wr_idx].data;
        acc_port_r  <= wr_idx;
      end
    end

    fl_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (acc_valid_r),
        .i_we   (acc_we_r),
        .i_addr (acc_addr_r),
        .i_wdata(acc_wdata_r),
        .o_rdata(bank_rdata[b])
    );

    // Each bank keeps its own copy of the links so that four reads can return a link together.
    fl_ram_1r1w #(
        .DEPTH(NUM_CELLS),
        .WIDTH(CELL_W)
    ) u_link (
        .i_clk    (i_clk),
        .i_wr_en  (i_link_we),
        .i_wr_addr(i_link_addr),
        .i_wr_data(i_link_data),
        .i_rd_en  (acc_valid_r && !acc_we_r),
        .i_rd_addr(acc_addr_r[BANK_AW-1:1]),
        .o_rd_data(link_rdata[b])
    );

    // Response stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rsp_valid_r[b] <= 1'b0;
      end else begin
        rsp_valid_r[b] <= acc_valid_r && !acc_we_r;
      end
    end

    always_ff @(posedge i_clk) begin
      rsp_port_r[b] <= acc_port_r;
    end
  end

  // READ RESPONSES
  always_comb begin
    o_rd_rsp_valid = '0;
    o_rd_rsp       = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rsp_valid_r[b]) begin
        o_rd_rsp_valid[rsp_port_r[b]] = 1'b1;
        o_rd_rsp[rsp_port_r[b]].data  = bank_rdata[b];
        o_rd_rsp[rsp_port_r[b]].next  = link_rdata[b];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (BUF_RD_LAT != 2) begin
      $fatal(1, "fl_buf_banks: pipeline built for a read latency of 2");
    end
  end

  logic [NUM_BANKS-1:0] multi_grant;
  logic [NUM_PORTS-1:0] rd_fire;
  logic [NUM_PORTS-1:0] rd_fire_1_r;
  logic [NUM_PORTS-1:0] rd_fire_2_r;
  logic [NUM_PORTS-1:0] late_rsp;
  logic [NUM_PORTS-1:0] stray_rsp;
  logic [NUM_PORTS-1:0] idle_grant;

  function automatic int first_set(input logic [NUM_PORTS-1:0] vector);
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (vector[i]) return i;
    end
    return -1;
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_grant_check
    assign multi_grant[b] = !$onehot0({rd_grant[b], wr_grant[b]});
  end

  // The read grants two cycles back, one bit per port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_fire_1_r <= '0;
      rd_fire_2_r <= '0;
    end else begin
      rd_fire_1_r <= rd_fire;
      rd_fire_2_r <= rd_fire_1_r;
    end
  end

  assign rd_fire    = i_rd_valid & o_rd_ready;
  assign late_rsp   = rd_fire_2_r & ~o_rd_rsp_valid;
  assign stray_rsp  = o_rd_rsp_valid & ~rd_fire_2_r;
  assign idle_grant = (o_rd_ready & ~i_rd_valid) | (o_wr_ready & ~i_wr_valid);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) multi_grant == '0)
  else $error("fl_buf_banks: more than one grant in bank %0d", first_set(NUM_PORTS'(multi_grant)));

  a_rd_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_rsp == '0)
  else $error("fl_buf_banks: read response of port %0d not on time", first_set(late_rsp));

  a_rsp_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stray_rsp == '0)
  else $error("fl_buf_banks: read response of port %0d without a grant", first_set(stray_rsp));

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_grant == '0)
  else $error("fl_buf_banks: port %0d granted without a request", first_set(idle_grant));
`endif

endmodule
