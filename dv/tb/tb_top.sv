module tb_top;
  import fl_tb_pkg::*;
  import fl_tb_tests_carry_pkg::*;
  import fl_tb_tests_sync_pkg::*;
  import fl_tb_tests_bank_pkg::*;

  logic core_clk = 1'b0;
  logic line_clk = 1'b0;

  // CLOCKS, 425 MHz core and 156.25 MHz line, in ps
  initial
    forever begin
      #1176 core_clk = 1'b1;
      #1177 core_clk = 1'b0;
    end

  always #3200 line_clk = ~line_clk;

  fl_core_if core (.clk(core_clk));
  fl_apb_if apb (.clk(core_clk));

  // DESIGN
  fl_tte u_dut (
    .i_clk       (core_clk),
    .i_rst_n     (core.rst_n),
    .i_rx_tvalid (core.rx_tvalid),
    .o_rx_tready (core.rx_tready),
    .i_rx_tdata  (core.rx_tdata),
    .i_rx_tkeep  (core.rx_tkeep),
    .i_rx_tlast  (core.rx_tlast),
    .i_rx_tuser  (core.rx_tuser),
    .o_tx_tvalid (core.tx_tvalid),
    .i_tx_tready (core.tx_tready),
    .o_tx_tdata  (core.tx_tdata),
    .o_tx_tkeep  (core.tx_tkeep),
    .o_tx_tlast  (core.tx_tlast),
    .i_psel      (apb.psel),
    .i_penable   (apb.penable),
    .i_pwrite    (apb.pwrite),
    .i_paddr     (apb.paddr),
    .i_pwdata    (apb.pwdata),
    .i_pstrb     (apb.pstrb),
    .i_pprot     (apb.pprot),
    .o_prdata    (apb.prdata),
    .o_pready    (apb.pready),
    .o_pslverr   (apb.pslverr),
    .o_sync_time (core.sync_time),
    .o_sync_valid(core.sync_valid),
    .o_irq       (core.irq)
  );

  // TESTBENCH
  fl_tests_bank env;

  always @(negedge core_clk) if (env != null) env.tick();

  always @(posedge line_clk) if (env != null) env.line_tick();

  initial begin
    string  test;
    int     seed = 1;
    int     offset = 0;
    longint limit;
    if (!$value$plusargs("test=%s", test)) test = "tt_basic";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("seed_offset=%d", offset));
    void'($urandom(seed + offset));
    env = new(core, apb);
    env.name = test;
    env.seed = seed + offset;
    if ($value$plusargs("max_cycles=%d", limit)) env.max_ticks = limit;
    $display("test %s, seed %0d", test, seed + offset);
    env.run(test);
    env.verdict();
    $finish;
  end
endmodule
