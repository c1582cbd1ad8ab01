module tb_gls_rams;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  always #1000 clk = ~clk;

  // ONE-PORT WRAPPERS
  // Two rows of fakeram7_256x256 and one fakeram_256x64
  localparam int WIDE_DEPTH = 512;
  localparam int WIDE_WIDTH = 200;
  localparam int NARROW_DEPTH = 256;
  localparam int NARROW_WIDTH = 64;

  logic                            wide_en;
  logic                            wide_we;
  logic [  $clog2(WIDE_DEPTH)-1:0] wide_addr;
  logic [          WIDE_WIDTH-1:0] wide_wdata;
  logic [          WIDE_WIDTH-1:0] wide_rdata;
  logic [          WIDE_WIDTH-1:0] wide_ref      [  WIDE_DEPTH];
  logic [          WIDE_WIDTH-1:0] wide_expect;

  logic                            narrow_en;
  logic                            narrow_we;
  logic [$clog2(NARROW_DEPTH)-1:0] narrow_addr;
  logic [        NARROW_WIDTH-1:0] narrow_wdata;
  logic [        NARROW_WIDTH-1:0] narrow_rdata;
  logic [        NARROW_WIDTH-1:0] narrow_ref    [NARROW_DEPTH];
  logic [        NARROW_WIDTH-1:0] narrow_expect;

  fl_ram_sp #(
      .DEPTH(WIDE_DEPTH),
      .WIDTH(WIDE_WIDTH)
  ) u_wide (
      .i_clk  (clk),
      .i_en   (wide_en),
      .i_we   (wide_we),
      .i_addr (wide_addr),
      .i_wdata(wide_wdata),
      .o_rdata(wide_rdata)
  );

  fl_ram_sp #(
      .DEPTH(NARROW_DEPTH),
      .WIDTH(NARROW_WIDTH)
  ) u_narrow (
      .i_clk  (clk),
      .i_en   (narrow_en),
      .i_we   (narrow_we),
      .i_addr (narrow_addr),
      .i_wdata(narrow_wdata),
      .o_rdata(narrow_rdata)
  );

  // TWO-PORT WRAPPERS
  // Two rows by two columns of fakeregfile_128x64, and one fakeregfile_64x64
  localparam int TILE_DEPTH = 200;
  localparam int TILE_WIDTH = 74;
  localparam int SMALL_DEPTH = 64;
  localparam int SMALL_WIDTH = 64;

  logic                           tile_wr_en;
  logic [ $clog2(TILE_DEPTH)-1:0] tile_wr_addr;
  logic [         TILE_WIDTH-1:0] tile_wr_data;
  logic                           tile_rd_en;
  logic [ $clog2(TILE_DEPTH)-1:0] tile_rd_addr;
  logic [         TILE_WIDTH-1:0] tile_rd_data;
  logic [         TILE_WIDTH-1:0] tile_ref      [ TILE_DEPTH];
  logic [         TILE_WIDTH-1:0] tile_expect;

  logic                           small_wr_en;
  logic [$clog2(SMALL_DEPTH)-1:0] small_wr_addr;
  logic [        SMALL_WIDTH-1:0] small_wr_data;
  logic                           small_rd_en;
  logic [$clog2(SMALL_DEPTH)-1:0] small_rd_addr;
  logic [        SMALL_WIDTH-1:0] small_rd_data;
  logic [        SMALL_WIDTH-1:0] small_ref     [SMALL_DEPTH];
  logic [        SMALL_WIDTH-1:0] small_expect;

  fl_ram_1r1w #(
      .DEPTH(TILE_DEPTH),
      .WIDTH(TILE_WIDTH)
  ) u_tile (
      .i_clk    (clk),
      .i_wr_en  (tile_wr_en),
      .i_wr_addr(tile_wr_addr),
      .i_wr_data(tile_wr_data),
      .i_rd_en  (tile_rd_en),
      .i_rd_addr(tile_rd_addr),
      .o_rd_data(tile_rd_data)
  );

  fl_ram_1r1w #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(SMALL_WIDTH)
  ) u_small (
      .i_clk    (clk),
      .i_wr_en  (small_wr_en),
      .i_wr_addr(small_wr_addr),
      .i_wr_data(small_wr_data),
      .i_rd_en  (small_rd_en),
      .i_rd_addr(small_rd_addr),
      .o_rd_data(small_rd_data)
  );

  // RANDOM DATA
  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int i = 0; i < 8; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // STIMULUS AND REFERENCE
  // Inputs change on the falling edge and the references follow the wrapper contract: a
  // registered read that holds until the next read, and old data on a read of the word
  // being written. Each reference is filled before the first comparison.
  int errors = 0;
  int reads = 0;
  int seed;

  task automatic drive(int cycle);
    int address;
    bit sweep = cycle < WIDE_DEPTH;

    wide_en       = sweep || ($urandom_range(3) != 0);
    wide_we       = sweep || $urandom_range(1);
    wide_addr     = sweep ? cycle : $urandom_range(WIDE_DEPTH - 1);
    wide_wdata    = WIDE_WIDTH'(random_word());
    narrow_en     = sweep || ($urandom_range(3) != 0);
    narrow_we     = (sweep && cycle < NARROW_DEPTH) || $urandom_range(1);
    narrow_addr   = sweep ? cycle[7:0] : $urandom_range(NARROW_DEPTH - 1);
    narrow_wdata  = NARROW_WIDTH'(random_word());

    tile_wr_en    = sweep || $urandom_range(1);
    tile_wr_addr  = sweep ? cycle % TILE_DEPTH : $urandom_range(TILE_DEPTH - 1);
    tile_wr_data  = TILE_WIDTH'(random_word());
    tile_rd_en    = !sweep && $urandom_range(1);
    address       = $urandom_range(3) == 0 ? tile_wr_addr : $urandom_range(TILE_DEPTH - 1);
    tile_rd_addr  = address[$clog2(TILE_DEPTH)-1:0];
    small_wr_en   = sweep || $urandom_range(1);
    small_wr_addr = sweep ? cycle[5:0] : $urandom_range(SMALL_DEPTH - 1);
    small_wr_data = SMALL_WIDTH'(random_word());
    small_rd_en   = !sweep && $urandom_range(1);
    address       = $urandom_range(3) == 0 ? small_wr_addr : $urandom_range(SMALL_DEPTH - 1);
    small_rd_addr = address[$clog2(SMALL_DEPTH)-1:0];
  endtask

  always @(posedge clk) begin
    if (wide_en && wide_we) wide_ref[wide_addr] <= wide_wdata;
    if (wide_en && !wide_we) wide_expect <= wide_ref[wide_addr];
    if (narrow_en && narrow_we) narrow_ref[narrow_addr] <= narrow_wdata;
    if (narrow_en && !narrow_we) narrow_expect <= narrow_ref[narrow_addr];
    if (tile_wr_en) tile_ref[tile_wr_addr] <= tile_wr_data;
    if (tile_rd_en) tile_expect <= tile_ref[tile_rd_addr];
    if (small_wr_en) small_ref[small_wr_addr] <= small_wr_data;
    if (small_rd_en) small_expect <= small_ref[small_rd_addr];
    reads <= reads + (wide_en && !wide_we) + (narrow_en && !narrow_we) + tile_rd_en + small_rd_en;
  end

  // COMPARISON
  task automatic compare(string name, logic [255:0] seen, logic [255:0] expected, int cycle);
    if (seen !== expected) begin
      if (errors < 10)
        $display("ERROR %s cycle %0d: read %h, expected %h", name, cycle, seen, expected);
      errors++;
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle > WIDE_DEPTH + 2) begin
        compare("fakeram7_256x256", 256'(wide_rdata), 256'(wide_expect), cycle);
        compare("fakeram_256x64", 256'(narrow_rdata), 256'(narrow_expect), cycle);
        compare("fakeregfile_128x64", 256'(tile_rd_data), 256'(tile_expect), cycle);
        compare("fakeregfile_64x64", 256'(small_rd_data), 256'(small_expect), cycle);
      end
      drive(cycle);
    end
    $display("RAM models: %0d cycles, %0d reads, %0d mismatches", CYCLES, reads, errors);
    if (errors == 0 && reads > CYCLES) $display("TEST PASS gls_rams");
    else $display("TEST FAIL gls_rams");
    $finish;
  end
endmodule
