// Process slot proof of fl_compress, bound into the compression engine.
module fl_compress_props
  import fl_pkg::*;
(
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic [NUM_PROC-1:0]                   live_r,
  input logic [NUM_PROC-1:0]                   pend_r,
  input logic [NUM_PROC-1:0][NUM_PROC-1:0]     ahead_r,
  input logic [NUM_PROC-1:0][MEMB_CNT_W-1:0]   cnt_r,
  input logic [NUM_PROC-1:0][NUM_SM-1:0]       memb_r,
  input logic [NUM_PROC-1:0][SM_IDX_W-1:0]     opener_r,
  input logic [NUM_PROC-1:0][4+CYCLE_W+63:0]   key_r,
  input logic [NUM_PROC-1:0]                   close,
  input logic [NUM_PROC-1:0]                   open_sel,
  input logic [NUM_PROC-1:0]                   drain_sel,
  input logic                                  need_open,
  input logic [NUM_PROC-1:0]                   bit_busy,
  input logic [NUM_PROC-1:0]                   join_pt,
  input logic [2:0]                            stage_rec,
  input logic [2:0][NUM_SM-1:0]                stage_memb,
  input logic [2:0][SM_IDX_W-1:0]              stage_bit
);

  function automatic int unsigned ones(logic [NUM_SM-1:0] bits);
    int unsigned count;
    count = 0;
    for (int i = 0; i < NUM_SM; i++) begin
      count += int'(bits[i]);
    end
    return count;
  endfunction

  // ONE-EXPRESSION FORM FOR THE PROOF
  // The unit checks all of these but the stage check in simulation, as the
  // fault signals named with each, under its single assertion a_compress.
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // both_states and too_many
  f_live_or_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_r & pend_r) == '0);
  f_proc_limit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ones(NUM_SM'(live_r)) + ones(NUM_SM'(pend_r)) <= NUM_PROC);

  // two_drains
  f_one_drain : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drain_sel & (drain_sel - 1'b1)) == '0);

  // refused
  // The sorter takes a slot in every cycle that has one pending or closing,
  // and at most one slot opens a cycle, so a record that needs a process
  // finds a slot whenever one is idle or closing, whatever P.
  f_drain_each_cycle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pend_r | close) == '0 || drain_sel != '0);
  f_free_at_close : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(need_open && bit_busy == '0 && (~live_r | close) != '0) || open_sel != '0);

  // Cycles each slot has been pending, this one included
  logic [NUM_PROC-1:0][2:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_PROC; j++) begin
      if (!i_rst_n || !((pend_r[j] || close[j]) && !drain_sel[j])) begin
        wait_r[j] <= '0;
      end else begin
        wait_r[j] <= wait_r[j] + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < 3; s++) begin : g_stage
    f_stage_bit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stage_rec[s] || stage_memb[s] == (NUM_SM'(1) << stage_bit[s]));
  end

  for (genvar j = 0; j < NUM_PROC; j++) begin : g_slot
    // A pending slot waits behind at most the others, one cycle each, and the
    // close order among pending slots is a strict total order.
    f_wait : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[j] ? (wait_r[j] + 3'(ones(NUM_SM'(ahead_r[j] & pend_r))) <= 3'(NUM_PROC - 1))
                : (wait_r[j] == '0));
    f_not_self : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pend_r[j] || !ahead_r[j][j]);

    // open_busy, join_full, count_wrong
    f_open_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !open_sel[j] || (!live_r[j] && !pend_r[j]) || drain_sel[j]);
    f_join_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !join_pt[j] || cnt_r[j] < MEMB_CNT_W'(NUM_SM));
    f_count_memb : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live_r[j] || cnt_r[j] == MEMB_CNT_W'(ones(memb_r[j])));

    for (genvar k = 0; k < NUM_PROC; k++) begin : g_order
      if (k != j) begin : g_other
        f_order_total : assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(pend_r[j] && pend_r[k]) || (ahead_r[j][k] != ahead_r[k][j]));
        for (genvar l = 0; l < NUM_PROC; l++) begin : g_third
          if (l != j && l != k) begin : g_cycle
            f_order_acyclic : assert property (@(posedge i_clk) disable iff (!i_rst_n)
              !(pend_r[j] && pend_r[k] && pend_r[l]
                && ahead_r[j][k] && ahead_r[k][l] && ahead_r[l][j]));
          end
        end
      end
    end

    // opener_same and key_same
    for (genvar k = j + 1; k < NUM_PROC; k++) begin : g_pair
      f_opener_unique : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(live_r[j] && live_r[k]) || opener_r[j] != opener_r[k]);
      f_key_unique : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(live_r[j] && live_r[k]) || key_r[j] != key_r[k]);
    end
  end

  c_four_live : cover property (@(posedge i_clk) disable iff (!i_rst_n) live_r == '1);
  c_reopen : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (open_sel & drain_sel) != '0 && pend_r == '0);
  c_wait_longest : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_r[NUM_PROC-1] == 3'(NUM_PROC - 1));

  // CONCURRENT FORM FOR SIMULATION
`else
  logic [2:0] stage_wrong;

  for (genvar s = 0; s < 3; s++) begin : g_stage
    assign stage_wrong[s] = stage_rec[s] && stage_memb[s] != (NUM_SM'(1) << stage_bit[s]);
  end

  a_stage_bit : assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_wrong == '0)
  else $error("fl_compress: record in stage %0d without exactly its SM bit",
              $sampled(stage_wrong[0]) ? 0 : $sampled(stage_wrong[1]) ? 1 : 2);
`endif

endmodule

bind fl_compress fl_compress_props u_compress_props (
  .stage_rec ({e2_rec_r, e1_rec_r, e0_rec_r}),
  .stage_memb({e2_r.memb, e1_r.memb, e0_r.memb}),
  .stage_bit ({e2_r.bit_index, e1_r.bit_index, e0_r.bit_index}),
  .*
);
