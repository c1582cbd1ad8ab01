// Ingress parser and timestamper of one switch port.
module fl_ingress
  import fl_pkg::*;
  import fl_ing_defs_pkg::*;
#(
    parameter int PORT_INDEX = 0
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input fl_cfg_t   i_cfg,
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

    // LOOKUP
    output logic                       o_lkup_valid,
    input  logic                       i_lkup_ready,
    output logic         [VL_ID_W-1:0] o_lkup_vl_id,
    input  logic                       i_lkup_rsp_valid,
    input  fl_lkup_rsp_t               i_lkup_rsp,

    // CHECK
    output logic        o_chk_valid,
    input  logic        i_chk_ready,
    output fl_chk_req_t o_chk,
    input  logic        i_chk_rsp_valid,
    input  fl_chk_rsp_t i_chk_rsp,

    // BUFFER
    output logic          o_alloc_valid,
    input  logic          i_alloc_ready,
    output fl_alloc_req_t o_alloc,
    input  logic          i_alloc_rsp_valid,
    input  fl_alloc_rsp_t i_alloc_rsp,
    output logic          o_wr_valid,
    input  logic          i_wr_ready,
    output fl_wr_req_t    o_wr,
    output logic          o_cmt_valid,
    input  logic          i_cmt_ready,
    output fl_commit_t    o_cmt,

    // PCF RECORD
    output logic        o_pcf_valid,
    input  logic        i_pcf_ready,
    output fl_pcf_rec_t o_pcf,

    // DROP EVENTS
    output fl_drop_ev_t o_drop
);

  localparam int WORD_FIFO_DEPTH = 4;
  localparam int FRAME_FIFO_DEPTH = 4;
  localparam int STORE_FIFO_DEPTH = 2;

  localparam int WORD_BITS = $bits(fl_ing_word_t);
  localparam int FRAME_BITS = $bits(fl_ing_frame_t);
  localparam int STORE_BITS = $bits(fl_ing_store_t);

  // STAGING FIFO
  logic          beat_valid;
  fl_ing_beat_t  beat;
  fl_ing_stamp_t stamp;
  logic          beat_pop;

  fl_ing_stage u_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (i_init_done),
      .i_free_time (i_free_time),
      .i_ctime     (i_ctime),
      .i_bank      (i_bank),
      .i_synced    (i_synced),
      .i_rx_tvalid (i_rx_tvalid),
      .o_rx_tready (o_rx_tready),
      .i_rx_tdata  (i_rx_tdata),
      .i_rx_tkeep  (i_rx_tkeep),
      .i_rx_tlast  (i_rx_tlast),
      .i_rx_tuser  (i_rx_tuser),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .o_stamp     (stamp),
      .i_beat_pop  (beat_pop)
  );

  // PARSER
  logic          vl_valid;
  fl_ing_vl_t    vl;
  logic          vl_pop;
  logic          word_push;
  fl_ing_word_t  word_in;
  logic          word_full;
  logic          frame_push;
  fl_ing_frame_t frame_in;
  logic          frame_full;

  fl_ing_parse u_parse (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_stamp         (stamp),
      .o_beat_pop      (beat_pop),
      .o_lkup_valid    (o_lkup_valid),
      .i_lkup_ready    (i_lkup_ready),
      .o_lkup_vl_id    (o_lkup_vl_id),
      .i_lkup_rsp_valid(i_lkup_rsp_valid),
      .i_lkup_rsp      (i_lkup_rsp),
      .o_vl_valid      (vl_valid),
      .o_vl            (vl),
      .i_vl_pop        (vl_pop),
      .o_word_push     (word_push),
      .o_word          (word_in),
      .i_word_full     (word_full),
      .o_frame_push    (frame_push),
      .o_frame         (frame_in),
      .i_frame_full    (frame_full)
  );

  // HEAD TO WRITER
  logic                 word_empty;
  logic                 word_pop;
  logic [WORD_BITS-1:0] word_q;

  fl_fifo #(
      .DEPTH(WORD_FIFO_DEPTH),
      .WIDTH(WORD_BITS)
  ) u_word_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (word_push),
      .i_data (word_in),
      .i_pop  (word_pop),
      .o_data (word_q),
      .o_full (word_full),
      .o_empty(word_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // CELL WRITER
  logic          store_push;
  fl_ing_store_t store_in;
  logic          store_full;

  fl_ing_write u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_word_valid     (!word_empty),
      .i_word           (word_q),
      .o_word_pop       (word_pop),
      .i_vl_valid       (vl_valid),
      .i_vl             (vl),
      .o_vl_pop         (vl_pop),
      .o_alloc_valid    (o_alloc_valid),
      .i_alloc_ready    (i_alloc_ready),
      .o_alloc          (o_alloc),
      .i_alloc_rsp_valid(i_alloc_rsp_valid),
      .i_alloc_rsp      (i_alloc_rsp),
      .o_wr_valid       (o_wr_valid),
      .i_wr_ready       (i_wr_ready),
      .o_wr             (o_wr),
      .o_store_push     (store_push),
      .o_store          (store_in),
      .i_store_full     (store_full)
  );

  // HEAD TO TAIL
  logic                  frame_empty;
  logic [FRAME_BITS-1:0] frame_q;
  logic                  store_empty;
  logic [STORE_BITS-1:0] store_q;
  logic                  tail_pop;

  fl_fifo #(
      .DEPTH(FRAME_FIFO_DEPTH),
      .WIDTH(FRAME_BITS)
  ) u_frame_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (frame_push),
      .i_data (frame_in),
      .i_pop  (tail_pop),
      .o_data (frame_q),
      .o_full (frame_full),
      .o_empty(frame_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fl_fifo #(
      .DEPTH(STORE_FIFO_DEPTH),
      .WIDTH(STORE_BITS)
  ) u_store_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (store_push),
      .i_data (store_in),
      .i_pop  (tail_pop),
      .o_data (store_q),
      .o_full (store_full),
      .o_empty(store_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // TAIL
  fl_ing_tail #(
      .PORT_INDEX(PORT_INDEX)
  ) u_tail (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_frame_valid  (!frame_empty),
      .i_frame        (frame_q),
      .i_store_valid  (!store_empty),
      .i_store        (store_q),
      .o_pop          (tail_pop),
      .o_chk_valid    (o_chk_valid),
      .i_chk_ready    (i_chk_ready),
      .o_chk          (o_chk),
      .i_chk_rsp_valid(i_chk_rsp_valid),
      .i_chk_rsp      (i_chk_rsp),
      .o_cmt_valid    (o_cmt_valid),
      .i_cmt_ready    (i_cmt_ready),
      .o_cmt          (o_cmt),
      .o_pcf_valid    (o_pcf_valid),
      .i_pcf_ready    (i_pcf_ready),
      .o_pcf          (o_pcf),
      .o_drop         (o_drop)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Frames whose last beat was accepted and that have not yet reached their fate
  localparam int FLIGHT_W = 8;
  logic [FLIGHT_W-1:0] in_flight_r;
  logic                frame_in_axi;

  assign frame_in_axi = i_rx_tvalid && o_rx_tready && i_rx_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + FLIGHT_W'(frame_in_axi) - FLIGHT_W'(tail_pop);
    end
  end

  logic fate_unknown;
  logic flight_over;
  logic store_ahead;

  assign fate_unknown = tail_pop && (in_flight_r == '0);
  assign flight_over  = in_flight_r > FLIGHT_W'(STAGE_DEPTH);
  assign store_ahead  = store_push && frame_empty && !frame_push;

  a_ingress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(fate_unknown || flight_over || store_ahead))
  else begin
    if ($sampled(fate_unknown)) $error("fl_ingress: fate given to a frame that was never received");
    if ($sampled(flight_over)) $error("fl_ingress: more frames in flight than staged beats");
    if ($sampled(store_ahead)) $error("fl_ingress: store result ahead of its frame summary");
  end
`endif

endmodule
