`timescale 1ps / 1ps
module tb_gls_x;
  localparam int NUM_PORTS = 8;
  localparam int DATA_W = 64;
  localparam int KEEP_W = 8;
  localparam int NS_W = 64;

  int                               reset_cycles = 20;  // as in the top-level testbench
  int                               check_cycles = 6000;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic [NUM_PORTS-1:0]             rx_tready;
  logic [NUM_PORTS-1:0]             tx_tvalid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] tx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep;
  logic [NUM_PORTS-1:0]             tx_tlast;
  logic [         31:0]             prdata;
  logic                             pready;
  logic                             pslverr;
  logic [     NS_W-1:0]             sync_time;
  logic                             sync_valid;
  logic                             irq;

  // CLOCK, 425 MHz
  initial
    forever begin
      #1176 clk = 1'b1;
      #1177 clk = 1'b0;
    end

  // DESIGN
  // MAC streams and APB stay idle for the whole run.
  fl_tte u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rx_tvalid ('0),
      .o_rx_tready (rx_tready),
      .i_rx_tdata  ('0),
      .i_rx_tkeep  ('0),
      .i_rx_tlast  ('0),
      .i_rx_tuser  ('0),
      .o_tx_tvalid (tx_tvalid),
      .i_tx_tready ('1),
      .o_tx_tdata  (tx_tdata),
      .o_tx_tkeep  (tx_tkeep),
      .o_tx_tlast  (tx_tlast),
      .i_psel      (1'b0),
      .i_penable   (1'b0),
      .i_pwrite    (1'b0),
      .i_paddr     ('0),
      .i_pwdata    ('0),
      .i_pstrb     ('0),
      .i_pprot     ('0),
      .o_prdata    (prdata),
      .o_pready    (pready),
      .o_pslverr   (pslverr),
      .o_sync_time (sync_time),
      .o_sync_valid(sync_valid),
      .o_irq       (irq)
  );

  // CHECK
  int errors = 0;
  int unknown_cycles[6];
  int unknown_at_start = 0;
  string names[6] = '{
      "o_rx_tready",
      "o_tx_tvalid",
      "o_pready",
      "o_pslverr",
      "o_sync_valid",
      "o_irq"
  };
  logic [NUM_PORTS-1:0] values[6];

  function automatic void sample ();
    values[0] = rx_tready;
    values[1] = tx_tvalid;
    values[2] = {{(NUM_PORTS - 1) {1'b0}}, pready};
    values[3] = {{(NUM_PORTS - 1) {1'b0}}, pslverr};
    values[4] = {{(NUM_PORTS - 1) {1'b0}}, sync_valid};
    values[5] = {{(NUM_PORTS - 1) {1'b0}}, irq};
  endfunction

  function automatic void check_known(int cycle);
    sample ();
    for (int i = 0; i < 6; i++) begin
      if (^values[i] === 1'bx) begin
        if (unknown_cycles[i] == 0) begin
          $display("ERROR %s = %b in cycle %0d after reset", names[i], values[i], cycle);
        end
        unknown_cycles[i]++;
        errors++;
      end
    end
  endfunction

  initial begin
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("check_cycles=%d", check_cycles));

    // A run in which no output starts at X shows nothing about reset, so it fails.
    #1;
    sample ();
    for (int i = 0; i < 6; i++) begin
      if (^values[i] === 1'bx) unknown_at_start++;
    end
    $display("%0d of 6 control outputs unknown before the first clock edge", unknown_at_start);

    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
    $display("reset released after %0d cycles, checking %0d cycles", reset_cycles, check_cycles);

    // Outputs are sampled just before each rising edge, from the first edge that sees the
    // reset released.
    #1170;
    check_known(0);
    for (int cycle = 1; cycle <= check_cycles; cycle++) begin
      @(posedge clk);
      #2300;
      check_known(cycle);
      if (cycle % 250 == 0) begin
        $display(
            "cycle %0d, rx_tready %b, tx_tvalid %b, pready %b, pslverr %b, sync_valid %b, irq %b",
            cycle, rx_tready, tx_tvalid, pready, pslverr, sync_valid, irq);
      end
    end

    for (int i = 0; i < 6; i++) begin
      $display("%-12s unknown in %0d of %0d samples", names[i], unknown_cycles[i],
               check_cycles + 1);
    end
    if (errors == 0 && unknown_at_start > 0) $display("TEST PASS gls_x");
    else $display("TEST FAIL gls_x, %0d unknown samples", errors);
    $finish;
  end
endmodule
