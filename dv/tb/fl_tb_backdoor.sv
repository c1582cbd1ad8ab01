module fl_tb_backdoor
  import fl_tb_tests_regs_pkg::*;
(
    input logic clk
);

  localparam int LINK_WORD_W = fl_pkg::VL_IDX_W - 1;

  logic [LINK_WORD_W-1:0] word;
  int                     half;
  int                     code;

  assign word = LINK_WORD_W'(backdoor_vl >> 1);
  assign half = backdoor_vl & 1;
  assign code = backdoor_reason - 1;

  initial backdoor_present = 1;

  // Writes land on the falling edge, between the design's own updates.
  always @(negedge clk) begin
    if (backdoor_pending) begin
      case (backdoor_target)
        BD_PORT: begin
          case (backdoor_port)
            0: tb_top.u_dut.u_regs.u_port_drops.g_port[0].count_r[code] <= backdoor_value;
            1: tb_top.u_dut.u_regs.u_port_drops.g_port[1].count_r[code] <= backdoor_value;
            2: tb_top.u_dut.u_regs.u_port_drops.g_port[2].count_r[code] <= backdoor_value;
            3: tb_top.u_dut.u_regs.u_port_drops.g_port[3].count_r[code] <= backdoor_value;
            4: tb_top.u_dut.u_regs.u_port_drops.g_port[4].count_r[code] <= backdoor_value;
            5: tb_top.u_dut.u_regs.u_port_drops.g_port[5].count_r[code] <= backdoor_value;
            6: tb_top.u_dut.u_regs.u_port_drops.g_port[6].count_r[code] <= backdoor_value;
            default: tb_top.u_dut.u_regs.u_port_drops.g_port[7].count_r[code] <= backdoor_value;
          endcase
        end
        BD_EGRESS_HALF: begin
          tb_top.u_dut.u_regs.u_link_drops.u_egress_bank.u_ram.g_array.mem_r[word][32*half+:32]
              <= backdoor_value;
        end
        default: begin
          tb_top.u_dut.u_regs.u_link_drops.u_other_bank.u_ram.g_array.mem_r[word][32*half+:32]
              <= backdoor_value;
        end
      endcase
      backdoor_pending = 0;
    end
  end

endmodule

bind tb_top fl_tb_backdoor u_backdoor (.clk(core_clk));
