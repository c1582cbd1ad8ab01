// Foula-TTE top level: eight-port time-triggered Ethernet switch with its synchronization engine.
module fl_tte
  import fl_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,

  // INGRESS STREAMS
  input  logic [NUM_PORTS-1:0]               i_rx_tvalid,
  output logic [NUM_PORTS-1:0]               o_rx_tready,
  input  logic [NUM_PORTS-1:0][DATA_W-1:0]   i_rx_tdata,
  input  logic [NUM_PORTS-1:0][KEEP_W-1:0]   i_rx_tkeep,
  input  logic [NUM_PORTS-1:0]               i_rx_tlast,
  input  logic [NUM_PORTS-1:0]               i_rx_tuser,

  // EGRESS STREAMS
  output logic [NUM_PORTS-1:0]               o_tx_tvalid,
  input  logic [NUM_PORTS-1:0]               i_tx_tready,
  output logic [NUM_PORTS-1:0][DATA_W-1:0]   o_tx_tdata,
  output logic [NUM_PORTS-1:0][KEEP_W-1:0]   o_tx_tkeep,
  output logic [NUM_PORTS-1:0]               o_tx_tlast,

  // APB4
  input  logic                               i_psel,
  input  logic                               i_penable,
  input  logic                               i_pwrite,
  input  logic [APB_AW-1:0]                  i_paddr,
  input  logic [31:0]                        i_pwdata,
  input  logic [3:0]                         i_pstrb,
  input  logic [2:0]                         i_pprot,
  output logic [31:0]                        o_prdata,
  output logic                               o_pready,
  output logic                               o_pslverr,

  // TIME AND INTERRUPT
  output logic [NS_W-1:0]                    o_sync_time,
  output logic                               o_sync_valid,
  output logic                               o_irq
);

  localparam int NUM_DROP_SRC = NUM_PORTS + 3;
  localparam int DROP_SRC_EGRESS = NUM_PORTS;
  localparam int DROP_SRC_PROTOCOL = NUM_PORTS + 1;
  localparam int DROP_SRC_COMPRESS = NUM_PORTS + 2;

  // CONFIGURATION AND STATUS
  fl_cfg_t                          cfg;
  logic                             bank;
  logic                             swap_pending;
  logic                             init_done;
  logic                             fwd_init_done;
  logic                             buf_init_done;
  logic                             egr_init_done;
  fl_drop_ev_t [NUM_DROP_SRC-1:0]   drop_ev;

  logic                             fwd_tbl_valid;
  fl_tbl_req_t                      fwd_tbl;
  logic                             fwd_tbl_done;
  logic [63:0]                      fwd_tbl_rdata;
  logic                             egr_tbl_valid;
  fl_tbl_req_t                      egr_tbl;
  logic                             egr_tbl_done;
  logic [63:0]                      egr_tbl_rdata;

  logic                             sw_step_valid;
  logic signed [31:0]               sw_step;

  // TIME
  fl_time_t                         free_time;
  logic [CYCLE_W-1:0]               cycle;
  fl_ctime_t                        ctime;
  logic [63:0]                      cluster_time;
  logic                             cycle_start;
  logic                             cluster_start;
  logic signed [31:0]               rate_trim;

  // SYNCHRONIZATION ENGINE
  logic                             synced;
  logic [2:0]                       pstate;
  logic signed [31:0]               last_corr;
  logic [MEMB_CNT_W-1:0]            sync_count;
  logic [MEMB_CNT_W-1:0]            async_count;
  logic                             clique_pulse;
  logic                             loss_pulse;
  logic                             step_valid;
  fl_toff_t                         step;
  logic                             rate_valid;
  logic signed [31:0]               rate;
  logic                             load_valid;
  fl_clk_load_t                     load;
  logic                             rec_valid;
  fl_perm_rec_t                     rec;
  logic                             cmp_valid;
  fl_cmp_pcf_t                      cmp;
  logic                             pcf_desc_valid;
  fl_pcf_desc_t                     pcf_desc;

  // INGRESS TO FORWARDING
  logic [NUM_PORTS-1:0]             lkup_valid;
  logic [NUM_PORTS-1:0]             lkup_ready;
  logic [NUM_PORTS-1:0][VL_ID_W-1:0] lkup_vl_id;
  logic [NUM_PORTS-1:0]             lkup_rsp_valid;
  fl_lkup_rsp_t [NUM_PORTS-1:0]     lkup_rsp;
  logic [NUM_PORTS-1:0]             chk_valid;
  logic [NUM_PORTS-1:0]             chk_ready;
  fl_chk_req_t [NUM_PORTS-1:0]      chk;
  logic [NUM_PORTS-1:0]             chk_rsp_valid;
  fl_chk_rsp_t [NUM_PORTS-1:0]      chk_rsp;

  // INGRESS TO BUFFER
  logic [NUM_PORTS-1:0]             alloc_valid;
  logic [NUM_PORTS-1:0]             alloc_ready;
  fl_alloc_req_t [NUM_PORTS-1:0]    alloc;
  logic [NUM_PORTS-1:0]             alloc_rsp_valid;
  fl_alloc_rsp_t [NUM_PORTS-1:0]    alloc_rsp;
  logic [NUM_PORTS-1:0]             wr_valid;
  logic [NUM_PORTS-1:0]             wr_ready;
  fl_wr_req_t [NUM_PORTS-1:0]       wr;
  logic [NUM_PORTS-1:0]             cmt_valid;
  logic [NUM_PORTS-1:0]             cmt_ready;
  fl_commit_t [NUM_PORTS-1:0]       cmt;

  // INGRESS TO PROTOCOL
  logic [NUM_PORTS-1:0]             pcf_valid;
  logic [NUM_PORTS-1:0]             pcf_ready;
  fl_pcf_rec_t [NUM_PORTS-1:0]      pcf;

  // BUFFER AND EGRESS
  logic                             enq_valid;
  fl_pmask_t                        enq_mask;
  fl_desc_t                         enq_desc;
  logic [NUM_PORTS-1:0]             rd_valid;
  logic [NUM_PORTS-1:0]             rd_ready;
  fl_rd_req_t [NUM_PORTS-1:0]       rd;
  logic [NUM_PORTS-1:0]             rd_rsp_valid;
  fl_rd_rsp_t [NUM_PORTS-1:0]       rd_rsp;
  logic [NUM_PORTS-1:0]             rel_valid;
  logic [NUM_PORTS-1:0]             rel_ready;
  fl_cell_t [NUM_PORTS-1:0]         rel_head;
  logic                             rel_hold;
  logic [CNT_CELLS_W-1:0]           free_cells;

  assign init_done = fwd_init_done & buf_init_done & egr_init_done;

  // REGISTERS
  fl_regs u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .i_pstrb          (i_pstrb),
    .i_pprot          (i_pprot),
    .o_prdata         (o_prdata),
    .o_pready         (o_pready),
    .o_pslverr        (o_pslverr),
    .o_cfg            (cfg),
    .i_init_done      (init_done),
    .i_cluster_start  (cluster_start),
    .o_bank           (bank),
    .o_swap_pending   (swap_pending),
    .o_fwd_tbl_valid  (fwd_tbl_valid),
    .o_fwd_tbl        (fwd_tbl),
    .i_fwd_tbl_done   (fwd_tbl_done),
    .i_fwd_tbl_rdata  (fwd_tbl_rdata),
    .o_egr_tbl_valid  (egr_tbl_valid),
    .o_egr_tbl        (egr_tbl),
    .i_egr_tbl_done   (egr_tbl_done),
    .i_egr_tbl_rdata  (egr_tbl_rdata),
    .i_drop           (drop_ev),
    .o_rel_hold       (rel_hold),
    .i_pstate         (pstate),
    .i_synced         (synced),
    .i_last_corr      (last_corr),
    .i_sync_count     (sync_count),
    .i_async_count    (async_count),
    .i_clique         (clique_pulse),
    .i_sync_loss      (loss_pulse),
    .i_cycle          (cycle),
    .i_sync_time      (o_sync_time),
    .i_rate_trim      (rate_trim),
    .i_free_cells     (free_cells),
    .o_sw_step_valid  (sw_step_valid),
    .o_sw_step        (sw_step),
    .o_irq            (o_irq)
  );

  // LOCAL CLOCK
  fl_clock u_clock (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .i_step_valid     (step_valid),
    .i_step           (step),
    .i_rate_valid     (rate_valid),
    .i_rate           (rate),
    .i_load_valid     (load_valid),
    .i_load           (load),
    .i_sw_step_valid  (sw_step_valid),
    .i_sw_step        (sw_step),
    .i_synced         (synced),
    .o_free_time      (free_time),
    .o_cycle          (cycle),
    .o_ctime          (ctime),
    .o_cluster_time   (cluster_time),
    .o_cycle_start    (cycle_start),
    .o_cluster_start  (cluster_start),
    .o_sync_time      (o_sync_time),
    .o_sync_valid     (o_sync_valid),
    .o_rate_trim      (rate_trim)
  );

  // INGRESS PORTS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ingress
    fl_ingress #(
      .PORT_INDEX (p)
    ) u_ingress (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_init_done      (init_done),
      .i_free_time      (free_time),
      .i_ctime          (ctime),
      .i_bank           (bank),
      .i_synced         (synced),
      .i_rx_tvalid      (i_rx_tvalid[p]),
      .o_rx_tready      (o_rx_tready[p]),
      .i_rx_tdata       (i_rx_tdata[p]),
      .i_rx_tkeep       (i_rx_tkeep[p]),
      .i_rx_tlast       (i_rx_tlast[p]),
      .i_rx_tuser       (i_rx_tuser[p]),
      .o_lkup_valid     (lkup_valid[p]),
      .i_lkup_ready     (lkup_ready[p]),
      .o_lkup_vl_id     (lkup_vl_id[p]),
      .i_lkup_rsp_valid (lkup_rsp_valid[p]),
      .i_lkup_rsp       (lkup_rsp[p]),
      .o_chk_valid      (chk_valid[p]),
      .i_chk_ready      (chk_ready[p]),
      .o_chk            (chk[p]),
      .i_chk_rsp_valid  (chk_rsp_valid[p]),
      .i_chk_rsp        (chk_rsp[p]),
      .o_alloc_valid    (alloc_valid[p]),
      .i_alloc_ready    (alloc_ready[p]),
      .o_alloc          (alloc[p]),
      .i_alloc_rsp_valid(alloc_rsp_valid[p]),
      .i_alloc_rsp      (alloc_rsp[p]),
      .o_wr_valid       (wr_valid[p]),
      .i_wr_ready       (wr_ready[p]),
      .o_wr             (wr[p]),
      .o_cmt_valid      (cmt_valid[p]),
      .i_cmt_ready      (cmt_ready[p]),
      .o_cmt            (cmt[p]),
      .o_pcf_valid      (pcf_valid[p]),
      .i_pcf_ready      (pcf_ready[p]),
      .o_pcf            (pcf[p]),
      .o_drop           (drop_ev[p])
    );
  end

  // FORWARDING AND POLICING
  fl_forward u_forward (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .i_free_time      (free_time),
    .i_lkup_valid     (lkup_valid),
    .o_lkup_ready     (lkup_ready),
    .i_lkup_vl_id     (lkup_vl_id),
    .o_lkup_rsp_valid (lkup_rsp_valid),
    .o_lkup_rsp       (lkup_rsp),
    .i_chk_valid      (chk_valid),
    .o_chk_ready      (chk_ready),
    .i_chk            (chk),
    .o_chk_rsp_valid  (chk_rsp_valid),
    .o_chk_rsp        (chk_rsp),
    .i_tbl_valid      (fwd_tbl_valid),
    .i_tbl            (fwd_tbl),
    .o_tbl_done       (fwd_tbl_done),
    .o_tbl_rdata      (fwd_tbl_rdata),
    .o_init_done      (fwd_init_done)
  );

  // BUFFER MANAGER
  fl_bufmgr u_bufmgr (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .i_alloc_valid    (alloc_valid),
    .o_alloc_ready    (alloc_ready),
    .i_alloc          (alloc),
    .o_alloc_rsp_valid(alloc_rsp_valid),
    .o_alloc_rsp      (alloc_rsp),
    .i_wr_valid       (wr_valid),
    .o_wr_ready       (wr_ready),
    .i_wr             (wr),
    .i_cmt_valid      (cmt_valid),
    .o_cmt_ready      (cmt_ready),
    .i_cmt            (cmt),
    .i_rd_valid       (rd_valid),
    .o_rd_ready       (rd_ready),
    .i_rd             (rd),
    .o_rd_rsp_valid   (rd_rsp_valid),
    .o_rd_rsp         (rd_rsp),
    .i_rel_valid      (rel_valid),
    .o_rel_ready      (rel_ready),
    .i_rel_head       (rel_head),
    .o_enq_valid      (enq_valid),
    .o_enq_mask       (enq_mask),
    .o_enq_desc       (enq_desc),
    .o_free_cells     (free_cells),
    .o_init_done      (buf_init_done)
  );

  // EGRESS SCHEDULER
  fl_egress u_egress (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .i_bank           (bank),
    .i_swap_pending   (swap_pending),
    .i_synced         (synced),
    .i_free_time      (free_time),
    .i_cycle          (cycle),
    .i_ctime          (ctime),
    .i_cycle_start    (cycle_start),
    .i_cluster_start  (cluster_start),
    .i_enq_valid      (enq_valid),
    .i_enq_mask       (enq_mask),
    .i_enq_desc       (enq_desc),
    .o_rd_valid       (rd_valid),
    .i_rd_ready       (rd_ready),
    .o_rd             (rd),
    .i_rd_rsp_valid   (rd_rsp_valid),
    .i_rd_rsp         (rd_rsp),
    .o_rel_valid      (rel_valid),
    .i_rel_ready      (rel_ready),
    .o_rel_head       (rel_head),
    .i_rel_hold       (rel_hold),
    .i_pcf_desc_valid (pcf_desc_valid),
    .i_pcf_desc       (pcf_desc),
    .i_tbl_valid      (egr_tbl_valid),
    .i_tbl            (egr_tbl),
    .o_tbl_done       (egr_tbl_done),
    .o_tbl_rdata      (egr_tbl_rdata),
    .o_tx_tvalid      (o_tx_tvalid),
    .i_tx_tready      (i_tx_tready),
    .o_tx_tdata       (o_tx_tdata),
    .o_tx_tkeep       (o_tx_tkeep),
    .o_tx_tlast       (o_tx_tlast),
    .o_drop           (drop_ev[DROP_SRC_EGRESS]),
    .o_init_done      (egr_init_done)
  );

  // PROTOCOL STATE MACHINE
  fl_protocol u_protocol (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .i_pcf_valid      (pcf_valid),
    .o_pcf_ready      (pcf_ready),
    .i_pcf            (pcf),
    .i_free_time      (free_time),
    .i_cycle          (cycle),
    .i_ctime          (ctime),
    .i_cluster_time   (cluster_time),
    .i_cycle_start    (cycle_start),
    .o_rec_valid      (rec_valid),
    .o_rec            (rec),
    .i_cmp_valid      (cmp_valid),
    .i_cmp            (cmp),
    .o_pcf_desc_valid (pcf_desc_valid),
    .o_pcf_desc       (pcf_desc),
    .o_step_valid     (step_valid),
    .o_step           (step),
    .o_rate_valid     (rate_valid),
    .o_rate           (rate),
    .o_load_valid     (load_valid),
    .o_load           (load),
    .o_synced         (synced),
    .o_state          (pstate),
    .o_last_corr      (last_corr),
    .o_sync_count     (sync_count),
    .o_async_count    (async_count),
    .o_clique         (clique_pulse),
    .o_sync_loss      (loss_pulse),
    .o_drop           (drop_ev[DROP_SRC_PROTOCOL])
  );

  // COMPRESSION ENGINE
  fl_compress u_compress (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .i_free_time      (free_time),
    .i_synced         (synced),
    .i_cycle          (cycle),
    .i_rec_valid      (rec_valid),
    .i_rec            (rec),
    .o_cmp_valid      (cmp_valid),
    .o_cmp            (cmp),
    .o_drop           (drop_ev[DROP_SRC_COMPRESS])
  );

endmodule
