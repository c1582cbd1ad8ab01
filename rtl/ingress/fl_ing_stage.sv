// Staging FIFO of one ingress port with first-beat arrival stamps.
module fl_ing_stage
  import fl_pkg::*;
  import fl_ing_defs_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_init_done,
    input fl_time_t  i_free_time,
    input fl_ctime_t i_ctime,
    input logic      i_bank,
    input logic      i_synced,

    // AXI4-STREAM SLAVE
    input  logic              i_rx_tvalid,
    output logic              o_rx_tready,
    input  logic [DATA_W-1:0] i_rx_tdata,
    input  logic [KEEP_W-1:0] i_rx_tkeep,
    input  logic              i_rx_tlast,
    input  logic              i_rx_tuser,

    // STAGED BEATS
    output logic          o_beat_valid,
    output fl_ing_beat_t  o_beat,
    output fl_ing_stamp_t o_stamp,
    input  logic          i_beat_pop
);

  localparam int BEAT_BITS = $bits(fl_ing_beat_t);
  localparam int STAMP_BITS = $bits(fl_ing_stamp_t);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SUM_W = OUT_CNT_W + 1;

  logic          [         STAGE_CNT_W-1:0] occupancy_r;  // RAM, read in flight and output
  logic          [         STAGE_CNT_W-1:0] ram_count_r;
  logic          [            STAGE_AW-1:0] wr_ptr_r;
  logic          [            STAGE_AW-1:0] rd_ptr_r;
  logic                                     in_frame_r;
  logic                                     rd_pending_r;

  logic                                     accept;
  logic                                     rd_issue;
  fl_ing_beat_t                             beat_in;
  fl_ing_stamp_t                            stamp_in;
  logic          [           BEAT_BITS-1:0] beat_ram_q;
  logic          [          STAMP_BITS-1:0] stamp_ram_q;
  logic                                     out_full;
  logic                                     out_empty;
  logic          [           OUT_CNT_W-1:0] out_count;
  logic          [BEAT_BITS+STAMP_BITS-1:0] out_data;

  // AXI SIDE
  // Ready is gated by the reset input so that no beat is taken while the unit resets.
  assign o_rx_tready = i_rst_n && i_init_done && (occupancy_r != STAGE_CNT_W'(STAGE_DEPTH));
  assign accept = i_rx_tvalid && o_rx_tready;

  assign beat_in.data = i_rx_tdata;
  assign beat_in.keep = i_rx_tkeep;
  assign beat_in.last = i_rx_tlast;
  assign beat_in.user = i_rx_tuser;
  assign beat_in.bank = i_bank;
  assign beat_in.synced = i_synced;
  assign stamp_in.free = i_free_time;
  assign stamp_in.ctime = i_ctime;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (accept) begin
      in_frame_r <= !i_rx_tlast;
    end
  end

  // STORAGE
  // The stamp RAM shares the beat address and is written only on first beats.
  fl_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(BEAT_BITS)
  ) u_beat_ram (
      .i_clk    (i_clk),
      .i_wr_en  (accept),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(beat_in),
      .i_rd_en  (rd_issue),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(beat_ram_q)
  );

  fl_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(STAMP_BITS)
  ) u_stamp_ram (
      .i_clk    (i_clk),
      .i_wr_en  (accept && !in_frame_r),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(stamp_in),
      .i_rd_en  (rd_issue),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(stamp_ram_q)
  );

  // READ SIDE
  // A read is issued only when the output FIFO will have room for its data next cycle.
  assign rd_issue = (ram_count_r != '0) &&
      (SUM_W'(out_count) + SUM_W'(rd_pending_r) < SUM_W'(OUT_DEPTH) + SUM_W'(i_beat_pop));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r  <= '0;
      ram_count_r  <= '0;
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      occupancy_r  <= occupancy_r + STAGE_CNT_W'(accept) - STAGE_CNT_W'(i_beat_pop);
      ram_count_r  <= ram_count_r + STAGE_CNT_W'(accept) - STAGE_CNT_W'(rd_issue);
      wr_ptr_r     <= wr_ptr_r + STAGE_AW'(accept);
      rd_ptr_r     <= rd_ptr_r + STAGE_AW'(rd_issue);
      rd_pending_r <= rd_issue;
    end
  end

  fl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(BEAT_BITS + STAMP_BITS)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd_pending_r),
      .i_data ({beat_ram_q, stamp_ram_q}),
      .i_pop  (i_beat_pop),
      .o_data (out_data),
      .o_full (out_full),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_beat_valid = !out_empty;
  assign {o_beat, o_stamp} = out_data;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic stage_over;
  logic stage_under;
  logic out_over;
  logic count_wrong;

  assign stage_over = accept && (occupancy_r >= STAGE_CNT_W'(STAGE_DEPTH));
  assign stage_under = i_beat_pop && !o_beat_valid;
  assign out_over = rd_pending_r && out_full;
  assign count_wrong = occupancy_r !=
      ram_count_r + STAGE_CNT_W'(rd_pending_r) + STAGE_CNT_W'(out_count);

  a_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(stage_over || stage_under || out_over || count_wrong))
  else begin
    if ($sampled(stage_over)) $error("fl_ing_stage: staging FIFO overflow");
    if ($sampled(stage_under)) $error("fl_ing_stage: pop while empty");
    if ($sampled(out_over)) $error("fl_ing_stage: output FIFO has no room for read data");
    if ($sampled(count_wrong)) $error("fl_ing_stage: occupancy out of step");
  end

  // Checked in reset too, so it cannot share the assertion above
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !i_init_done |-> !o_rx_tready)
  else $error("fl_ing_stage: ready during reset or initialization");
`endif

endmodule
