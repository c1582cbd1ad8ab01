// One bank of per-link drop counters, two to a RAM word, with its read-modify-write pipeline.
module fl_regs_link_bank
  import fl_pkg::*;
#(
    localparam int PAIR_IDX_W = VL_IDX_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // ISSUE
    input logic                  i_valid,
    input logic [           1:0] i_op,
    input logic [PAIR_IDX_W-1:0] i_word,
    input logic                  i_half,

    // RESOLVED VALUE
    output logic        o_update_valid,
    output logic [31:0] o_update_value   // selected counter before the operation
);

  localparam logic [1:0] OP_INC = 2'd0;
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_CLEAR = 2'd2;  // one counter
  localparam logic [1:0] OP_SWEEP = 2'd3;  // both counters of the word

  typedef logic [PAIR_IDX_W-1:0] word_t;

  // PIPELINE STATE
  logic              read_valid_r;  // RAM read in flight
  logic  [1:0]       read_op_r;
  word_t             read_word_r;
  logic              read_half_r;
  logic              update_valid_r;  // value resolved, write this cycle
  logic  [1:0]       update_op_r;
  word_t             update_word_r;
  logic              update_half_r;
  logic  [1:0][31:0] update_value_r;
  logic              written_valid_r;  // write of the previous cycle
  word_t             written_word_r;
  logic  [1:0][31:0] written_value_r;
  logic  [1:0][31:0] ram_rdata;
  logic  [1:0][31:0] read_value;
  logic              update_write;
  logic  [1:0][31:0] update_wdata;

  fl_ram_1r1w #(
      .DEPTH(NUM_VLS / 2),
      .WIDTH(64)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (update_write),
      .i_wr_addr(update_word_r),
      .i_wr_data(update_wdata),
      .i_rd_en  (i_valid),
      .i_rd_addr(i_word),
      .o_rd_data(ram_rdata)
  );

  // FORWARDING
  // A read misses the write of its own cycle and of the one before.
  always_comb begin
    read_value = ram_rdata;
    if (update_write && update_word_r == read_word_r) begin
      read_value = update_wdata;
    end else if (written_valid_r && written_word_r == read_word_r) begin
      read_value = written_value_r;
    end
  end

  // UPDATE
  always_comb begin
    logic [31:0] selected;

    selected     = update_value_r[update_half_r];
    update_write = update_valid_r && update_op_r != OP_READ;
    update_wdata = update_value_r;
    unique case (update_op_r)
      OP_INC:   update_wdata[update_half_r] = (selected == '1) ? selected : selected + 1'b1;
      OP_CLEAR: update_wdata[update_half_r] = '0;
      OP_SWEEP: update_wdata = '0;
      default:  ;
    endcase
  end

  assign o_update_valid = update_valid_r;
  assign o_update_value = update_value_r[update_half_r];

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r    <= 1'b0;
      update_valid_r  <= 1'b0;
      written_valid_r <= 1'b0;
    end else begin
      read_valid_r    <= i_valid;
      update_valid_r  <= read_valid_r;
      written_valid_r <= update_write;
    end
  end

  // Each stage loads only with its valid, and its fields are not read without it.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      read_op_r   <= i_op;
      read_word_r <= i_word;
      read_half_r <= i_half;
    end
    if (read_valid_r) begin
      update_op_r    <= read_op_r;
      update_word_r  <= read_word_r;
      update_half_r  <= read_half_r;
      update_value_r <= read_value;
    end
    if (update_write) begin
      written_word_r  <= update_word_r;
      written_value_r <= update_wdata;
    end
  end

endmodule
