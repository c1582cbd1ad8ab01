// First two buffer words of an engine PCF, built from its descriptor and the node registers.
module fl_egr_pcf
  import fl_pkg::*;
(
    input  logic [       31:0] i_marker,
    input  logic [       15:0] i_vl_id,
    input  logic [       47:0] i_src_mac,
    input  logic [       15:0] i_ethertype,
    input  logic [        7:0] i_sync_priority,
    input  logic [        7:0] i_domain,
    input  logic [        3:0] i_pcf_type,
    input  logic [CYCLE_W-1:0] i_cycle,
    input  logic [       31:0] i_membership,
    input  logic [       63:0] i_cluster_time,
    input  logic [       63:0] i_tc_stored,
    output logic [ WORD_W-1:0] o_word0,
    output logic [ WORD_W-1:0] o_word1
);

  localparam int FRAME_BYTES = 2 * WORD_W / 8;

  // FIELD OFFSETS
  localparam int DA_AT = 0;
  localparam int VL_AT = 4;
  localparam int SA_AT = 6;
  localparam int ETYPE_AT = 12;
  localparam int CYCLE_AT = 14;
  localparam int MEMB_AT = 18;
  localparam int PRIO_AT = 22;
  localparam int DOMAIN_AT = 23;
  localparam int TYPE_AT = 24;
  localparam int TC_AT = 32;
  localparam int CTIME_AT = 40;

  logic [FRAME_BYTES-1:0][7:0] bytes;
  logic [           31:0]      cycle_field;

  assign cycle_field = 32'(i_cycle);

  // Fields are big-endian, byte 0 of the frame in bits 7:0 of the first word.
  // The TC bytes carry the stored value, which egress turns into the sent value at the first beat.
  always_comb begin
    bytes = '0;
    for (int i = 0; i < 4; i++) begin
      bytes[DA_AT+i]    = i_marker[31-8*i-:8];
      bytes[CYCLE_AT+i] = cycle_field[31-8*i-:8];
      bytes[MEMB_AT+i]  = i_membership[31-8*i-:8];
    end
    for (int i = 0; i < 2; i++) begin
      bytes[VL_AT+i]    = i_vl_id[15-8*i-:8];
      bytes[ETYPE_AT+i] = i_ethertype[15-8*i-:8];
    end
    for (int i = 0; i < 6; i++) begin
      bytes[SA_AT+i] = i_src_mac[47-8*i-:8];
    end
    for (int i = 0; i < 8; i++) begin
      bytes[TC_AT+i]    = i_tc_stored[63-8*i-:8];
      bytes[CTIME_AT+i] = i_cluster_time[63-8*i-:8];
    end
    bytes[PRIO_AT]   = i_sync_priority;
    bytes[DOMAIN_AT] = i_domain;
    bytes[TYPE_AT]   = {i_pcf_type, 4'h0};
  end

  assign o_word0 = bytes[FRAME_BYTES/2-1:0];
  assign o_word1 = bytes[FRAME_BYTES-1:FRAME_BYTES/2];

endmodule
