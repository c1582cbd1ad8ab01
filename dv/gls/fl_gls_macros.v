// ONE-PORT RAM
// Read data holds across idle and write cycles, as in the array branch of fl_ram_sp. An
// unknown enable or address corrupts what it could have written and the read data.
module fl_gls_sram #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    parameter int AW    = 8
) (
    input  wire             clk,
    input  wire             ce_in,
    input  wire             we_in,
    input  wire [   AW-1:0] addr_in,
    input  wire [WIDTH-1:0] wd_in,
    output reg  [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (int i = 0; i < DEPTH; i++) mem[i] <= {WIDTH{1'bx}};
        end else begin
          mem[addr_in] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule

// ONE-READ ONE-WRITE REGISTER FILE
// A mask bit of one writes its data bit. A read of the address being written returns the old
// word, because both ports sample on the same edge.
module fl_gls_regfile #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int AW    = 6
) (
    input  wire             rclk,
    input  wire             wclk,
    input  wire             ren_in,
    input  wire             wen_in,
    input  wire [   AW-1:0] raddr_in,
    input  wire [   AW-1:0] waddr_in,
    input  wire [WIDTH-1:0] wdata_in,
    input  wire [WIDTH-1:0] wmask_in,
    output reg  [WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[DEPTH];

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (int i = 0; i < DEPTH; i++) mem[i] <= {WIDTH{1'bx}};
      end else begin
        mem[waddr_in] <= {WIDTH{1'bx}};
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// MACRO SHELLS
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  fl_gls_sram #(
      .DEPTH(256),
      .WIDTH(256),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram_256x128 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [127:0] wd_in,
    output wire [127:0] rd_out
);
  fl_gls_sram #(
      .DEPTH(256),
      .WIDTH(128),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);
  fl_gls_sram #(
      .DEPTH(256),
      .WIDTH(64),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);
  fl_gls_sram #(
      .DEPTH(2048),
      .WIDTH(39),
      .AW   (11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);
  fl_gls_sram #(
      .DEPTH(256),
      .WIDTH(32),
      .AW   (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);
  fl_gls_regfile #(
      .DEPTH(128),
      .WIDTH(64),
      .AW   (7)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .wen_in   (wen_in),
      .raddr_in (raddr_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);
  fl_gls_regfile #(
      .DEPTH(64),
      .WIDTH(64),
      .AW   (6)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .wen_in   (wen_in),
      .raddr_in (raddr_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );
endmodule
