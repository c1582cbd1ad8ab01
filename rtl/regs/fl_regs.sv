// Register block: APB4 slave, configuration, status, table windows, drop counters and interrupt.
module fl_regs
  import fl_pkg::*;
#(
    // Smaller than the package value only in unit layout runs
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = fl_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    localparam int NUM_DROP_SRC = NUM_PORTS + 3  // ingress ports, egress, protocol, compression
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [APB_AW-1:0] i_paddr,
    input  logic [      31:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       2:0] i_pprot,    // ignored by specification
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [      31:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,

    // CONFIGURATION AND BANKS
    output fl_cfg_t o_cfg,
    input  logic    i_init_done,
    input  logic    i_cluster_start,
    output logic    o_bank,
    output logic    o_swap_pending,

    // TABLE OWNERS
    output logic               o_fwd_tbl_valid,
    output fl_tbl_req_t        o_fwd_tbl,
    input  logic               i_fwd_tbl_done,
    input  logic        [63:0] i_fwd_tbl_rdata,
    output logic               o_egr_tbl_valid,
    output fl_tbl_req_t        o_egr_tbl,
    input  logic               i_egr_tbl_done,
    input  logic        [63:0] i_egr_tbl_rdata,

    // EVENTS AND STATUS
    input  fl_drop_ev_t [NUM_DROP_SRC-1:0] i_drop,
    output logic                           o_rel_hold,
    input  logic        [             2:0] i_pstate,
    input  logic                           i_synced,
    input  logic signed [            31:0] i_last_corr,
    input  logic        [  MEMB_CNT_W-1:0] i_sync_count,
    input  logic        [  MEMB_CNT_W-1:0] i_async_count,
    input  logic                           i_clique,
    input  logic                           i_sync_loss,
    input  logic        [     CYCLE_W-1:0] i_cycle,
    input  logic        [        NS_W-1:0] i_sync_time,
    input  logic signed [            31:0] i_rate_trim,
    input  logic        [ CNT_CELLS_W-1:0] i_free_cells,

    // SOFTWARE STEP AND INTERRUPT
    output logic               o_sw_step_valid,
    output logic signed [31:0] o_sw_step,
    output logic               o_irq
);

  typedef logic [APB_AW-1:0] addr_t;

  localparam int NUM_IRQ = 6;
  localparam int IRQ_DROP = 0;
  localparam int IRQ_SWAP_DONE = 1;
  localparam int IRQ_SYNC_GAINED = 2;
  localparam int IRQ_SYNC_LOST = 3;
  localparam int IRQ_CLIQUE = 4;
  localparam int IRQ_INIT_DONE = 5;

  // APB STATE
  typedef enum logic [1:0] {
    TGT_FWD  = 2'd0,
    TGT_EGR  = 2'd1,
    TGT_LINK = 2'd2
  } target_e;

  typedef enum logic [1:0] {
    WIN_IDLE  = 2'd0,
    WIN_INIT  = 2'd1,  // waiting for the post-reset sweep
    WIN_OWNER = 2'd2,  // request held until the owner answers
    WIN_LINK  = 2'd3   // link counter access in the pipeline
  } win_state_e;

  logic              pready_r;
  logic              pslverr_r;
  logic       [31:0] prdata_r;
  win_state_e        win_state_r;
  logic              apb_start;
  logic              apb_fire;
  logic              plain_write;

  assign apb_start = i_psel && !pready_r && win_state_r == WIN_IDLE;
  assign apb_fire  = i_psel && i_penable && pready_r;

  // No transfer completes while the block is in reset.
  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r && pready_r && i_rst_n;
  assign o_prdata  = prdata_r;

  // REGISTERS
  logic [       31:0] config_rdata;
  logic               config_hit;
  logic [        5:0] irq_enable;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [       31:0] clique_count_r;
  logic [       31:0] loss_count_r;
  logic [       31:0] time_high_r;
  logic               bank_r;
  logic               swap_pending_r;
  logic               swap_armed_r;
  logic               init_ok;
  logic               link_sweep_done;

  assign init_ok = i_init_done && link_sweep_done;

  // ADDRESS DECODE
  logic           dec_mapped;
  logic           dec_read_only;
  logic           dec_window;
  target_e        dec_target;
  logic    [ 1:0] dec_tbl;
  logic    [15:0] dec_index;
  logic    [31:0] dec_rdata;
  logic           dec_aligned;
  logic           dec_drop_space;
  logic    [31:0] port_drop_rdata;

  assign dec_aligned    = i_paddr[1:0] == 2'b00;
  assign dec_drop_space = i_paddr[APB_AW-1:10] == REG_DROP_BASE[APB_AW-1:10];

  always_comb begin
    dec_mapped    = 1'b0;
    dec_read_only = 1'b0;
    dec_window    = 1'b0;
    dec_target    = TGT_FWD;
    dec_tbl       = TBL_FWD_VL;
    dec_index     = '0;
    dec_rdata     = '0;

    // configuration
    if (config_hit) begin
      dec_mapped = 1'b1;
      dec_rdata  = config_rdata;
    end

    // status
    unique case (i_paddr)
      REG_ID: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = ID_VALUE;
      end
      REG_VERSION: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = VERSION_VALUE;
      end
      REG_STATUS: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = {24'h0, bank_r, swap_pending_r, init_ok, i_synced, 1'b0, i_pstate};
      end
      REG_LAST_CORR: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = i_last_corr;
      end
      REG_MEMB_COUNTS: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = {18'h0, i_async_count, 2'b00, i_sync_count};
      end
      REG_CLIQUE_COUNT: begin
        dec_mapped = 1'b1;
        dec_rdata  = clique_count_r;
      end
      REG_LOSS_COUNT: begin
        dec_mapped = 1'b1;
        dec_rdata  = loss_count_r;
      end
      REG_CYCLE: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = 32'(i_cycle);
      end
      REG_TIME_LO: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = i_sync_time[31:0];
      end
      REG_TIME_HI: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = time_high_r;
      end
      REG_IRQ_STATUS: begin
        dec_mapped = 1'b1;
        dec_rdata  = 32'(irq_status_r);
      end
      REG_SWAP: begin
        dec_mapped = 1'b1;
        dec_rdata  = 32'(swap_pending_r);
      end
      REG_SW_STEP: begin
        dec_mapped = 1'b1;
      end
      REG_RATE_TRIM: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = i_rate_trim;
      end
      REG_FREE_CELLS: begin
        dec_mapped    = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata     = 32'(i_free_cells);
      end
      default: ;
    endcase

    // per-port drop counters
    if (dec_drop_space) begin
      dec_mapped = 1'b1;
      dec_rdata  = port_drop_rdata;
    end

    // table windows
    if (i_paddr[APB_AW-1:15] == WIN_VL[APB_AW-1:15]) begin
      dec_mapped = 1'b1;
      dec_window = 1'b1;
      dec_target = TGT_FWD;
      dec_tbl    = TBL_FWD_VL;
      dec_index  = 16'(i_paddr[14:3]);
    end else if (i_paddr[APB_AW-1:16] == WIN_SCHED[APB_AW-1:16]) begin
      dec_mapped = 1'b1;
      dec_window = 1'b1;
      dec_target = TGT_EGR;
      dec_tbl    = TBL_EGR_SCHED;
      dec_index  = 16'(i_paddr[15:3]);
    end else if (i_paddr[APB_AW-1:12] == WIN_SLOT[APB_AW-1:12]) begin
      dec_mapped = 1'b1;
      dec_window = 1'b1;
      dec_target = TGT_FWD;
      dec_tbl    = TBL_FWD_SLOT;
      dec_index  = 16'(i_paddr[11:3]);
    end else if (i_paddr[APB_AW-1:14] == WIN_POL[APB_AW-1:14]) begin
      dec_mapped = 1'b1;
      dec_window = 1'b1;
      dec_target = TGT_FWD;
      dec_tbl    = TBL_FWD_POL;
      dec_index  = 16'(i_paddr[13:3]);
    end else if (i_paddr[APB_AW-1:14] == WIN_LINK_DROP[APB_AW-1:14]) begin
      dec_mapped = 1'b1;
      dec_window = 1'b1;
      dec_target = TGT_LINK;
      dec_index  = 16'(i_paddr[13:2]);
    end

    if (!dec_aligned) begin
      dec_mapped = 1'b0;
    end
  end

  // TRANSFER CONTROL
  // Plain registers answer in the first access cycle; the read data and any
  // error are registered during the setup phase.
  fl_tbl_req_t        tbl_req_r;
  target_e            win_target_r;
  logic               win_write_r;
  logic               win_high_r;  // high word of an entry
  logic               win_strobes_r;  // all four strobes set
  logic        [31:0] win_wdata_r;
  logic        [31:0] holding_r;
  logic               fwd_valid_r;
  logic               egr_valid_r;
  logic               link_op_r;
  logic               link_done;
  logic        [31:0] link_rdata;
  logic        [63:0] owner_rdata;
  logic               owner_done;

  assign owner_done  = (win_target_r == TGT_FWD) ? i_fwd_tbl_done : i_egr_tbl_done;
  assign owner_rdata = (win_target_r == TGT_FWD) ? i_fwd_tbl_rdata : i_egr_tbl_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r    <= 1'b0;
      pslverr_r   <= 1'b0;
      prdata_r    <= '0;
      win_state_r <= WIN_IDLE;
      fwd_valid_r <= 1'b0;
      egr_valid_r <= 1'b0;
      link_op_r   <= 1'b0;
    end else begin
      link_op_r <= 1'b0;
      if (apb_fire) begin
        pready_r  <= 1'b0;
        pslverr_r <= 1'b0;
      end

      unique case (win_state_r)
        WIN_IDLE: begin
          if (apb_start) begin
            if (!dec_mapped || (i_pwrite && dec_read_only)) begin
              pready_r  <= 1'b1;
              pslverr_r <= 1'b1;
              prdata_r  <= '0;
            end else if (dec_window) begin
              win_state_r <= WIN_INIT;
            end else begin
              pready_r  <= 1'b1;
              pslverr_r <= 1'b0;
              prdata_r  <= i_pwrite ? '0 : dec_rdata;
            end
          end
        end

        WIN_INIT: begin
          if (init_ok) begin
            if (win_write_r && !win_strobes_r) begin
              pready_r    <= 1'b1;
              pslverr_r   <= 1'b1;
              prdata_r    <= '0;
              win_state_r <= WIN_IDLE;
            end else if (win_target_r == TGT_LINK) begin
              link_op_r   <= 1'b1;
              win_state_r <= WIN_LINK;
            end else if (win_write_r && !win_high_r) begin
              pready_r    <= 1'b1;
              pslverr_r   <= 1'b0;
              prdata_r    <= '0;
              win_state_r <= WIN_IDLE;
            end else begin
              fwd_valid_r <= win_target_r == TGT_FWD;
              egr_valid_r <= win_target_r == TGT_EGR;
              win_state_r <= WIN_OWNER;
            end
          end
        end

        WIN_OWNER: begin
          if (owner_done) begin
            fwd_valid_r <= 1'b0;
            egr_valid_r <= 1'b0;
            pready_r    <= 1'b1;
            pslverr_r   <= 1'b0;
            prdata_r    <= win_write_r ? '0 : (win_high_r ? owner_rdata[63:32] : owner_rdata[31:0]);
            win_state_r <= WIN_IDLE;
          end
        end

        default: begin
          if (link_done) begin
            pready_r    <= 1'b1;
            pslverr_r   <= 1'b0;
            prdata_r    <= win_write_r ? '0 : link_rdata;
            win_state_r <= WIN_IDLE;
          end
        end
      endcase
    end
  end

  // window request fields, captured when the transfer starts
  always_ff @(posedge i_clk) begin
    if (win_state_r == WIN_IDLE && apb_start) begin
      win_target_r    <= dec_target;
      win_write_r     <= i_pwrite;
      win_high_r      <= i_paddr[2];
      win_strobes_r   <= i_pstrb == 4'hF;
      win_wdata_r     <= i_pwdata;
      tbl_req_r.write <= i_pwrite;
      tbl_req_r.tbl   <= dec_tbl;
      tbl_req_r.index <= dec_index;
    end
    if (win_state_r == WIN_INIT) begin
      tbl_req_r.wdata <= {win_wdata_r, holding_r};
    end
  end

  // A low-word write lands in the holding register shared by every table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holding_r <= '0;
    end else if (win_state_r == WIN_INIT && init_ok && win_write_r && win_strobes_r
                 && !win_high_r && win_target_r != TGT_LINK) begin
      holding_r <= win_wdata_r;
    end
  end

  assign o_fwd_tbl_valid = fwd_valid_r;
  assign o_egr_tbl_valid = egr_valid_r;
  assign o_fwd_tbl       = tbl_req_r;
  assign o_egr_tbl       = tbl_req_r;

  // PLAIN REGISTER WRITES
  // Writes decode the address captured in the setup phase, which keeps the
  // wide register decode off the APB input path.
  addr_t addr_r;
  logic  plain_ok_r;
  logic  addr_drop_space;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plain_ok_r <= 1'b0;
    end else if (apb_start) begin
      plain_ok_r <= dec_mapped && !dec_window && !(i_pwrite && dec_read_only);
    end
  end

  always_ff @(posedge i_clk) begin
    if (apb_start) begin
      addr_r <= i_paddr;
    end
  end

  assign addr_drop_space = addr_r[APB_AW-1:10] == REG_DROP_BASE[APB_AW-1:10];
  assign plain_write     = apb_fire && i_pwrite && plain_ok_r;

  fl_regs_config #(
      .NUM_PORTS(NUM_PORTS)
  ) u_config (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_addr   (i_paddr),
      .o_rd_hit    (config_hit),
      .o_rd_data   (config_rdata),
      .i_write     (plain_write),
      .i_wr_addr   (addr_r),
      .i_wdata     (i_pwdata),
      .i_strb      (i_pstrb),
      .o_cfg       (o_cfg),
      .o_irq_enable(irq_enable)
  );

  // TIME CAPTURE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_high_r <= '0;
    end else if (apb_start && !i_pwrite && i_paddr == REG_TIME_LO) begin
      time_high_r <= i_sync_time[NS_W-1:32];
    end
  end

  // SOFTWARE STEP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sw_step_valid <= 1'b0;
      o_sw_step       <= '0;
    end else begin
      o_sw_step_valid <= plain_write && addr_r == REG_SW_STEP;
      if (plain_write && addr_r == REG_SW_STEP) begin
        o_sw_step <= i_pwdata;
      end
    end
  end

  // BANK SWAP
  // A request made in the last integration cycle of a cluster cycle waits for
  // the boundary after the next one, so it is armed only at the next boundary.
  logic swap_request;
  logic swap_done;
  logic last_cycle;

  assign swap_request = plain_write && addr_r == REG_SWAP && i_pstrb[0] && i_pwdata[0];
  assign last_cycle   = {1'b0, i_cycle} == o_cfg.cluster_len - 1'b1;
  assign swap_done    = swap_pending_r && swap_armed_r && i_cluster_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r         <= 1'b0;
      swap_pending_r <= 1'b0;
      swap_armed_r   <= 1'b0;
    end else if (swap_pending_r) begin
      if (i_cluster_start) begin
        swap_armed_r <= 1'b1;
        if (swap_armed_r) begin
          bank_r         <= ~bank_r;
          swap_pending_r <= 1'b0;
          swap_armed_r   <= 1'b0;
        end
      end
    end else if (swap_request) begin
      swap_pending_r <= 1'b1;
      swap_armed_r   <= !last_cycle;
    end
  end

  assign o_bank         = bank_r;
  assign o_swap_pending = swap_pending_r;

  // DROP EVENTS
  fl_drop_ev_t [NUM_DROP_SRC-1:0] drop_r;
  logic                           drop_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      drop_r <= i_drop;
    end
  end

  always_comb begin
    drop_any = 1'b0;
    for (int s = 0; s < NUM_DROP_SRC; s++) begin
      drop_any = drop_any | drop_r[s].valid;
    end
  end

  fl_regs_port_drops #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_SOURCES(NUM_DROP_SRC)
  ) u_port_drops (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_drop        (drop_r),
      .i_clear       (plain_write && addr_drop_space),
      .i_clear_port  (addr_r[9:7]),
      .i_clear_reason(addr_r[6:2]),
      .i_rd_port     (i_paddr[9:7]),
      .i_rd_reason   (i_paddr[6:2]),
      .o_rd_data     (port_drop_rdata)
  );

  fl_regs_link_drops #(
      .NUM_PORTS(NUM_PORTS)
  ) u_link_drops (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drop      (drop_r),
      .i_op_valid  (link_op_r),
      .i_op_clear  (win_write_r),
      .i_op_index  (tbl_req_r.index[VL_IDX_W-1:0]),
      .o_op_done   (link_done),
      .o_op_rdata  (link_rdata),
      .o_sweep_done(link_sweep_done),
      .o_rel_hold  (o_rel_hold)
  );

  // EVENT COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clique_count_r <= '0;
      loss_count_r   <= '0;
    end else begin
      if (plain_write && addr_r == REG_CLIQUE_COUNT) begin
        clique_count_r <= '0;
      end else if (i_clique && clique_count_r != '1) begin
        clique_count_r <= clique_count_r + 1'b1;
      end
      if (plain_write && addr_r == REG_LOSS_COUNT) begin
        loss_count_r <= '0;
      end else if (i_sync_loss && loss_count_r != '1) begin
        loss_count_r <= loss_count_r + 1'b1;
      end
    end
  end

  // INTERRUPT
  logic [        2:0] pstate_prev_r;
  logic               synced_prev_r;
  logic               init_prev_r;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DROP] = drop_any;
    irq_set[IRQ_SWAP_DONE] = swap_done;
    irq_set[IRQ_SYNC_GAINED] = (i_pstate == PST_SYNC && pstate_prev_r != PST_SYNC)
                             || (i_synced && !synced_prev_r && o_cfg.role != ROLE_STANDALONE);
    irq_set[IRQ_SYNC_LOST] = i_sync_loss;
    irq_set[IRQ_CLIQUE] = i_clique;
    irq_set[IRQ_INIT_DONE] = init_ok && !init_prev_r;
  end

  assign irq_clear = (plain_write && addr_r == REG_IRQ_STATUS && i_pstrb[0])
                   ? i_pwdata[NUM_IRQ-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pstate_prev_r <= PST_DISABLED;
      synced_prev_r <= 1'b0;
      init_prev_r   <= 1'b0;
      irq_status_r  <= '0;
    end else begin
      pstate_prev_r <= i_pstate;
      synced_prev_r <= i_synced;
      init_prev_r   <= init_ok;
      irq_status_r  <= (irq_status_r & ~irq_clear) | irq_set;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_apb_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $past(
      i_psel
  ) && (!$past(
      i_penable
  ) || !$past(
      o_pready
  )))
  else $error("fl_regs: APB access phase without a setup phase");

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && (!i_pwrite || ($stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))))
  else $error("fl_regs: APB address or data changed during the transfer");

  a_fwd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fwd_tbl_valid && !i_fwd_tbl_done |=> o_fwd_tbl_valid && $stable(
      o_fwd_tbl
  ))
  else $error("fl_regs: forwarding table request changed before done");

  a_fwd_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fwd_tbl_valid && i_fwd_tbl_done |=> !o_fwd_tbl_valid)
  else $error("fl_regs: forwarding table request without a gap after done");

  a_fwd_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_tbl_done |-> o_fwd_tbl_valid)
  else $error("fl_regs: forwarding table done without a request");

  a_egr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_egr_tbl_valid && !i_egr_tbl_done |=> o_egr_tbl_valid && $stable(
      o_egr_tbl
  ))
  else $error("fl_regs: egress table request changed before done");

  a_egr_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_egr_tbl_valid && i_egr_tbl_done |=> !o_egr_tbl_valid)
  else $error("fl_regs: egress table request without a gap after done");

  a_egr_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_egr_tbl_done |-> o_egr_tbl_valid)
  else $error("fl_regs: egress table done without a request");

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fwd_tbl_valid && o_egr_tbl_valid))
  else $error("fl_regs: two table requests at once");
`endif

endmodule
