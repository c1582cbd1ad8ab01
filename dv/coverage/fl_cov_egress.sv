module fl_cov_egress
  import fl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_bank,
    input logic i_tt_start,
    input logic i_tx_last,
    input logic i_tt_slots_busy,
    input logic i_pcf_queue_full,
    input logic i_release_full
);

  // TT FRAME ON THE WIRE
  logic bank_r;
  logic tt_wire_r;
  logic swap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r    <= 1'b0;
      tt_wire_r <= 1'b0;
    end else begin
      bank_r <= i_bank;
      if (i_tt_start) begin
        tt_wire_r <= 1'b1;
      end else if (i_tx_last) begin
        tt_wire_r <= 1'b0;
      end
    end
  end

  assign swap = (i_bank != bank_r);

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // SCHEDULE SWAP
  c_swap: cover property (swap);
  c_swap_tt_in_slot: cover property (swap && i_tt_slots_busy);
  c_swap_tt_on_wire: cover property (swap && tt_wire_r);

  // QUEUES
  c_full_pcf_queue: cover property (i_pcf_queue_full);
  c_full_egress_release: cover property (i_release_full);

endmodule

bind fl_egr_port fl_cov_egress u_cov_egress (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_bank          (i_bank),
    .i_tt_start      (start_tt),
    .i_tx_last       (o_tx_tvalid && i_tx_tready && o_tx_tlast),
    .i_tt_slots_busy (u_tt.slot_valid_r != '0),
    .i_pcf_queue_full(pcf_full),
    .i_release_full  (rel_full)
);
