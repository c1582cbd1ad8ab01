module tb_cluster;
  import fl_pkg::*;

  localparam int NODES = 6;
  localparam int PERIOD_PS = 2352;

  // LINK MODEL, TRAFFIC AND TESTS
  import "DPI-C" function void flk_init(string test, int seed, int verbosity);
  import "DPI-C" function void flk_tx(int n, int p, longint cycle_now, longint data, int keep,
                                      int last);
  import "DPI-C" function longint flk_rx_step(longint cycle_now, longint accepted);
  import "DPI-C" function void flk_rx_beat(int index, output longint data, output int keep,
                                           output int last);
  import "DPI-C" function longint flk_rx_next_due();
  import "DPI-C" function int flk_apb_request(int n, longint cycle_now, output int write,
                                              output int addr, output int data);
  import "DPI-C" function void flk_apb_done(int n, longint cycle_now, int rdata, int error);
  import "DPI-C" function int flk_reset_bits(longint cycle_now);
  import "DPI-C" function void flk_sample(int n, longint time_ns, int valid);
  import "DPI-C" function int flk_tick(longint cycle_now);
  import "DPI-C" function string flk_verdict();

  // CLOCK
  logic clk = 1'b0;
  always #(PERIOD_PS / 2) clk = ~clk;

  // CORE SIGNALS
  logic [NODES-1:0] rst_n = '0;
  logic [NODES-1:0][NUM_PORTS-1:0] rx_tvalid = '0;
  logic [NODES-1:0][NUM_PORTS-1:0] rx_tready;
  logic [NODES-1:0][NUM_PORTS-1:0][DATA_W-1:0] rx_tdata = '0;
  logic [NODES-1:0][NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep = '0;
  logic [NODES-1:0][NUM_PORTS-1:0] rx_tlast = '0;
  logic [NODES-1:0][NUM_PORTS-1:0] tx_tvalid;
  logic [NODES-1:0][NUM_PORTS-1:0][DATA_W-1:0] tx_tdata;
  logic [NODES-1:0][NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep;
  logic [NODES-1:0][NUM_PORTS-1:0] tx_tlast;
  logic [NODES-1:0] psel = '0;
  logic [NODES-1:0] penable = '0;
  logic [NODES-1:0] pwrite = '0;
  logic [NODES-1:0][APB_AW-1:0] paddr = '0;
  logic [NODES-1:0][31:0] pwdata = '0;
  logic [NODES-1:0][31:0] prdata;
  logic [NODES-1:0] pready;
  logic [NODES-1:0] pslverr;
  logic [NODES-1:0][NS_W-1:0] sync_time;
  logic [NODES-1:0] sync_valid;
  logic [NODES-1:0] irq;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    fl_tte u_core (
      .i_clk       (clk),
      .i_rst_n     (rst_n[n]),
      .i_rx_tvalid (rx_tvalid[n]),
      .o_rx_tready (rx_tready[n]),
      .i_rx_tdata  (rx_tdata[n]),
      .i_rx_tkeep  (rx_tkeep[n]),
      .i_rx_tlast  (rx_tlast[n]),
      .i_rx_tuser  ('0),
      .o_tx_tvalid (tx_tvalid[n]),
      .i_tx_tready ('1),
      .o_tx_tdata  (tx_tdata[n]),
      .o_tx_tkeep  (tx_tkeep[n]),
      .o_tx_tlast  (tx_tlast[n]),
      .i_psel      (psel[n]),
      .i_penable   (penable[n]),
      .i_pwrite    (pwrite[n]),
      .i_paddr     (paddr[n]),
      .i_pwdata    (pwdata[n]),
      .i_pstrb     (4'hF),
      .i_pprot     (3'b000),
      .o_prdata    (prdata[n]),
      .o_pready    (pready[n]),
      .o_pslverr   (pslverr[n]),
      .o_sync_time (sync_time[n]),
      .o_sync_valid(sync_valid[n]),
      .o_irq       (irq[n])
    );
  end

  // EVERY EDGE
  // Core outputs read here are the values the cores sampled at this edge, and
  // every core input is driven with a nonblocking assignment for the next one.
  longint cycle = 0;
  longint next_due = 64'h3FFF_FFFF_FFFF_FFFF;
  longint presenting = 0;

  always @(posedge clk) begin
    longint accepted;
    longint data;
    int keep;
    int last;
    int write;
    int addr;
    int wdata;
    bit sent;

    // egress capture
    sent = 1'b0;
    for (int n = 0; n < NODES; n++)
      if (|tx_tvalid[n])
        for (int p = 0; p < NUM_PORTS; p++)
          if (tx_tvalid[n][p]) begin
            flk_tx(n, p, cycle, tx_tdata[n][p], int'(tx_tkeep[n][p]), int'(tx_tlast[n][p]));
            sent = 1'b1;
          end
    if (sent) next_due = flk_rx_next_due();

    // ingress delivery
    if (presenting != 0 || cycle + 1 >= next_due) begin
      accepted = 0;
      for (int n = 0; n < NODES; n++)
        for (int p = 0; p < NUM_PORTS; p++)
          if (rx_tvalid[n][p] && rx_tready[n][p]) accepted[8*n+p] = 1'b1;
      presenting = flk_rx_step(cycle, accepted);
      for (int n = 0; n < NODES; n++)
        for (int p = 0; p < NUM_PORTS; p++)
          if (presenting[8*n+p]) begin
            flk_rx_beat(8 * n + p, data, keep, last);
            rx_tvalid[n][p] <= 1'b1;
            rx_tdata[n][p] <= data;
            rx_tkeep[n][p] <= KEEP_W'(keep);
            rx_tlast[n][p] <= last[0];
          end else begin
            rx_tvalid[n][p] <= 1'b0;
          end
      next_due = flk_rx_next_due();
    end

    // APB requesters, one access in flight per core
    for (int n = 0; n < NODES; n++) begin
      if (!rst_n[n]) begin
        if (psel[n]) flk_apb_done(n, cycle, 0, 2);
        psel[n] <= 1'b0;
        penable[n] <= 1'b0;
      end else if (!psel[n]) begin
        if (flk_apb_request(n, cycle, write, addr, wdata) != 0) begin
          psel[n] <= 1'b1;
          penable[n] <= 1'b0;
          pwrite[n] <= write[0];
          paddr[n] <= APB_AW'(addr);
          pwdata[n] <= wdata;
        end
      end else if (!penable[n]) begin
        penable[n] <= 1'b1;
      end else if (pready[n]) begin
        flk_apb_done(n, cycle, prdata[n], int'(pslverr[n]));
        psel[n] <= 1'b0;
        penable[n] <= 1'b0;
      end
    end

    // resets, samples and the test script
    rst_n <= NODES'(flk_reset_bits(cycle));
    for (int n = 0; n < NODES; n++) flk_sample(n, sync_time[n], int'(sync_valid[n] && rst_n[n]));
    if (flk_tick(cycle) != 0) begin
      $display("%s", flk_verdict());
      $finish;
    end
    cycle <= cycle + 1;
  end

  initial begin
    string test_name;
    int seed = 1;
    int verbosity = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "exp1";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("verbose=%d", verbosity));
    flk_init(test_name, seed, verbosity);
  end
endmodule
