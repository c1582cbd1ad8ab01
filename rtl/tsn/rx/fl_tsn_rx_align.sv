// Receive XGMII realignment to lane 0 and sequence ordered set detection.
module fl_tsn_rx_align
  import fl_tsn_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_rx_valid,
    input  logic         [XW-1:0] i_rx_data,
    input  logic         [XC-1:0] i_rx_ctrl,
    output logic                  o_valid,
    output logic         [XW-1:0] o_data,
    output logic         [XC-1:0] o_ctrl,
    output fl_tsn_link_e          o_seq        // fault sequence seen in this raw word
);

  localparam int HALF = XW / 2;
  localparam int HALF_C = XC / 2;

  logic                      mode4_r;  // frames start on lane 4
  logic                      in_r;  // output stream is inside an mPacket
  logic         [  HALF-1:0] hi_data_r;
  logic         [HALF_C-1:0] hi_ctrl_r;
  logic                      start0;
  logic                      start4;
  fl_tsn_link_e              seq0;
  fl_tsn_link_e              seq4;
  logic                      valid_r;
  logic         [    XW-1:0] data_r;
  logic         [    XC-1:0] ctrl_r;
  fl_tsn_link_e              seq_r;

  assign start0 = i_rx_ctrl[0] && (i_rx_data[7:0] == XG_START);
  assign start4 = i_rx_ctrl[4] && (i_rx_data[39:32] == XG_START);

  // SEQUENCE ORDERED SETS
  function automatic fl_tsn_link_e seq_type(input logic [31:0] data, input logic [3:0] ctrl);
    if (ctrl == 4'b0001 && data[7:0] == XG_SEQ && data[23:8] == 16'h0) begin
      if (data[31:24] == XG_LF_CODE) return LINK_LOCAL;
      if (data[31:24] == XG_RF_CODE) return LINK_REMOTE;
    end
    return LINK_OK;
  endfunction

  assign seq0 = seq_type(i_rx_data[31:0], i_rx_ctrl[3:0]);
  assign seq4 = seq_type(i_rx_data[63:32], i_rx_ctrl[7:4]);

  // MPACKET TRACKING
  logic [    XC-1:0] raw_close;  // control character other than /E/
  logic [HALF_C-1:0] held_close;
  logic              held_start;
  logic              held_outside;  // held half lies outside every mPacket
  logic              realign;
  logic              shifted;
  logic              out_start;
  logic [    XC-1:0] out_close;
  logic              in_nxt;
  logic              start4_inside;
  logic              mode4_nxt;
  logic              stray_start;  // lane-0 /S/ inside an mPacket
  logic [    XW-1:0] out_data;
  logic [    XC-1:0] out_ctrl;

  always_comb begin
    for (int i = 0; i < XC; i++) begin
      raw_close[i] = i_rx_ctrl[i] && (i_rx_data[8*i+:8] != XG_ERROR);
    end
    for (int i = 0; i < HALF_C; i++) begin
      held_close[i] = hi_ctrl_r[i] && (hi_data_r[8*i+:8] != XG_ERROR);
    end
  end

  assign held_start    = hi_ctrl_r[0] && (hi_data_r[7:0] == XG_START);
  assign held_outside  = !in_r && !held_start;

  // Take a lane-0 start only when the held half lies outside every mPacket. Otherwise the
  // word keeps lane-4 alignment, so the start reaches the decoder inside the mPacket (a
  // fault) or after its end (ignored).
  assign realign       = mode4_r && start0 && held_outside;
  assign shifted       = mode4_r && !realign;

  // Only lane 0 of an output word can open an mPacket, so the state after the word is the
  // lane-0 step followed by any close in lanes 1 to 7.
  assign out_start     = shifted ? held_start : start0;
  assign out_close     = shifted ? {raw_close[HALF_C-1:0], held_close} : raw_close;
  assign in_nxt        = (in_r ? !out_close[0] : out_start) && !(|out_close[XC-1:1]);

  // The decoder takes any lane-0 /S/ once it has dropped an mPacket early (at a header fault,
  // /E/ or OVERSIZE), so an /S/ inside an mPacket goes on as /E/. Both are the same fault to
  // the decoder inside an mPacket.
  assign stray_start   = in_r && out_start;

  // lane-4 start after lanes 0 to 3
  assign start4_inside = (in_r ? !raw_close[0] : start0) && !(|raw_close[HALF_C-1:1]);
  assign mode4_nxt     = shifted || (start4 && !start4_inside);

  // REALIGNMENT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode4_r   <= 1'b0;
      in_r      <= 1'b0;
      hi_data_r <= {4{XG_IDLE}};
      hi_ctrl_r <= '1;
      valid_r   <= 1'b0;
      seq_r     <= LINK_OK;
    end else begin
      valid_r <= i_rx_valid;
      if (i_rx_valid) begin
        hi_data_r <= i_rx_data[XW-1:HALF];
        hi_ctrl_r <= i_rx_ctrl[XC-1:HALF_C];
        seq_r     <= (seq0 != LINK_OK) ? seq0 : seq4;
        mode4_r   <= mode4_nxt;
        in_r      <= in_nxt;
      end
    end
  end

  always_comb begin
    if (shifted) begin
      out_data = {i_rx_data[HALF-1:0], hi_data_r};
      out_ctrl = {i_rx_ctrl[HALF_C-1:0], hi_ctrl_r};
    end else begin
      out_data = i_rx_data;
      out_ctrl = i_rx_ctrl;
    end
    if (stray_start) out_data[7:0] = XG_ERROR;
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_valid) begin
      data_r <= out_data;
      ctrl_r <= out_ctrl;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_ctrl  = ctrl_r;
  assign o_seq   = seq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic start_other_lane;

  always_comb begin
    start_other_lane = 1'b0;
    for (int i = 0; i < XC; i++) begin
      if (i != 0 && i != HALF_C && i_rx_ctrl[i] && i_rx_data[8*i+:8] == XG_START) begin
        start_other_lane = 1'b1;
      end
    end
  end

  a_start_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid |-> !start_other_lane)
  else $error("start character outside lanes 0 and 4");

  a_realign_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_valid && realign |-> !in_r && !held_start)
  else $error("realigned to lane 0 while the held half is in an mPacket");

  a_mode4_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_valid && !mode4_r && mode4_nxt |=> mode4_r && held_start)
  else $error("lane-4 mode entered without a start in the held half");

  a_stray_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_valid && in_r |=> !(o_ctrl[0] && o_data[7:0] == XG_START))
  else $error("start character passed on inside an mPacket");

  a_mode4_start_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_valid && !shifted && start4 && start4_inside |=> !mode4_r)
  else $error("lane-4 mode entered on a start inside an mPacket");
`endif

endmodule
