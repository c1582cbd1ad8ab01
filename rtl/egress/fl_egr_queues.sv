// RC and BE queues of one egress port, linked through the next-frame RAM, with the BE deficit round robin.
module fl_egr_queues
  import fl_pkg::*;
#(
    parameter int WT_W  = 24,
    parameter int NUM_Q = 12,
    parameter int QID_W = 4
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic [LEN_W:0] i_quantum,

    // ENQUEUE
    input logic                 i_enq_valid,
    input logic     [QID_W-1:0] i_enq_queue,
    input fl_cell_t             i_enq_cell,
    input logic     [LEN_W-1:0] i_enq_len,
    input logic                 i_enq_pcf,
    input logic     [ WT_W-1:0] i_enq_wt16,

    // DEQUEUE
    input logic             i_deq_valid,
    input logic [QID_W-1:0] i_deq_queue,

    // HEADS
    output logic     [NUM_Q-1:0]            o_head_valid,
    output fl_cell_t [NUM_Q-1:0]            o_head_cell,
    output logic     [NUM_Q-1:0][LEN_W-1:0] o_head_len,
    output logic     [NUM_Q-1:0]            o_head_pcf,
    output logic     [NUM_Q-1:0][ WT_W-1:0] o_head_wt16,

    // BE CANDIDATE
    output logic              o_be_valid,
    output logic [PORT_W-1:0] o_be_queue
);

  localparam int NUM_RC = 4;
  localparam int BE_BASE = NUM_RC;
  localparam int NUM_BE = NUM_PORTS;
  localparam int LINK_W = CELL_W + LEN_W + 1 + WT_W;
  localparam int DEF_W = LEN_W + 2;

  // QUEUE STATE
  logic     [CNT_CELLS_W-1:0]            count_r        [NUM_Q];
  fl_cell_t [      NUM_Q-1:0]            tail_r;
  logic     [      NUM_Q-1:0]            head_valid_r;
  fl_cell_t [      NUM_Q-1:0]            head_cell_r;
  logic     [      NUM_Q-1:0][LEN_W-1:0] head_len_r;
  logic     [      NUM_Q-1:0]            head_pcf_r;
  logic     [      NUM_Q-1:0][ WT_W-1:0] head_wt_r;
  logic                                  refill_r;
  logic     [      QID_W-1:0]            refill_queue_r;

  logic                                  enq_to_head;
  logic                                  same_queue;
  logic                                  deq_refill;
  logic     [     LINK_W-1:0]            link_wdata;
  logic     [     LINK_W-1:0]            link_rdata;
  fl_cell_t                              link_cell;
  logic     [      LEN_W-1:0]            link_len;
  logic                                  link_pcf;
  logic     [       WT_W-1:0]            link_wt;

  // A frame joining a queue that is empty, or whose only frame leaves in the same cycle,
  // becomes the head at once. Any other frame is linked behind the tail.
  assign enq_to_head = i_enq_valid &&
      ((count_r[i_enq_queue] == '0) ||
       (i_deq_valid && (i_deq_queue == i_enq_queue) && (count_r[i_enq_queue] == CNT_CELLS_W'(1))));
  assign same_queue = i_enq_valid && i_deq_valid && (i_enq_queue == i_deq_queue);
  assign deq_refill = i_deq_valid && (count_r[i_deq_queue] > CNT_CELLS_W'(1));
  assign link_wdata = {i_enq_cell, i_enq_len, i_enq_pcf, i_enq_wt16};
  assign {link_cell, link_len, link_pcf, link_wt} = link_rdata;

  // NEXT-FRAME RAM
  // Entry c holds the descriptor of the frame queued behind the frame whose head cell is c.
  fl_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_enq_valid && !enq_to_head),
      .i_wr_addr(tail_r[i_enq_queue]),
      .i_wr_data(link_wdata),
      .i_rd_en  (deq_refill),
      .i_rd_addr(head_cell_r[i_deq_queue]),
      .o_rd_data(link_rdata)
  );

  // COUNTS, TAILS AND HEADS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_Q; q++) begin
        count_r[q] <= '0;
      end
      head_valid_r   <= '0;
      refill_r       <= 1'b0;
      refill_queue_r <= '0;
    end else begin
      if (i_enq_valid && !same_queue) begin
        count_r[i_enq_queue] <= count_r[i_enq_queue] + 1'b1;
      end
      if (i_deq_valid && !same_queue) begin
        count_r[i_deq_queue] <= count_r[i_deq_queue] - 1'b1;
      end
      if (i_deq_valid) begin
        head_valid_r[i_deq_queue] <= 1'b0;
      end
      if (refill_r) begin
        head_valid_r[refill_queue_r] <= 1'b1;
      end
      if (enq_to_head) begin
        head_valid_r[i_enq_queue] <= 1'b1;
      end
      refill_r       <= deq_refill;
      refill_queue_r <= i_deq_queue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enq_valid) begin
      tail_r[i_enq_queue] <= i_enq_cell;
    end
    if (refill_r) begin
      head_cell_r[refill_queue_r] <= link_cell;
      head_len_r[refill_queue_r]  <= link_len;
      head_pcf_r[refill_queue_r]  <= link_pcf;
      head_wt_r[refill_queue_r]   <= link_wt;
    end
    if (enq_to_head) begin
      head_cell_r[i_enq_queue] <= i_enq_cell;
      head_len_r[i_enq_queue]  <= i_enq_len;
      head_pcf_r[i_enq_queue]  <= i_enq_pcf;
      head_wt_r[i_enq_queue]   <= i_enq_wt16;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head_cell  = head_cell_r;
  assign o_head_len   = head_len_r;
  assign o_head_pcf   = head_pcf_r;
  assign o_head_wt16  = head_wt_r;

  // DEFICIT ROUND ROBIN
  logic [PORT_W-1:0] drr_ptr_r;
  logic [ DEF_W-1:0] deficit_r    [NUM_BE];
  logic              be_valid_r;
  logic [PORT_W-1:0] be_queue_r;
  logic [PORT_W-1:0] drr_ptr_nxt;
  logic              clear_en;
  logic              credit_en;
  logic [PORT_W-1:0] credit_index;
  logic [ DEF_W-1:0] credit_value;
  logic              be_valid_nxt;
  logic [PORT_W-1:0] be_queue_nxt;
  logic [NUM_BE-1:0] be_busy;
  logic              be_deq;
  logic [PORT_W-1:0] be_deq_index;
  logic [PORT_W-1:0] next_busy;
  logic              next_found;
  logic [ QID_W-1:0] cur_queue;

  always_comb begin
    for (int j = 0; j < NUM_BE; j++) begin
      be_busy[j] = (count_r[BE_BASE+j] != '0);
    end
  end

  assign be_deq = i_deq_valid && (i_deq_queue >= QID_W'(BE_BASE));
  assign be_deq_index = PORT_W'(i_deq_queue - QID_W'(BE_BASE));
  assign cur_queue = QID_W'(BE_BASE) + QID_W'(drr_ptr_r);

  // Next non-empty queue after the pointer, the pointer's own queue last.
  always_comb begin
    next_busy  = drr_ptr_r;
    next_found = 1'b0;
    for (int k = 1; k <= NUM_BE; k++) begin
      logic [PORT_W-1:0] index;
      index = drr_ptr_r + PORT_W'(k);
      if (!next_found && be_busy[index]) begin
        next_found = 1'b1;
        next_busy  = index;
      end
    end
  end

  // At most two deficits change in a cycle: the pointer's own is cleared, and one gains a
  // quantum or pays for a frame.
  always_comb begin
    drr_ptr_nxt  = drr_ptr_r;
    be_valid_nxt = 1'b0;
    be_queue_nxt = be_queue_r;
    clear_en     = 1'b0;
    credit_en    = 1'b0;
    credit_index = next_busy;
    credit_value = deficit_r[next_busy] + DEF_W'(i_quantum);
    if (be_deq) begin
      credit_en    = 1'b1;
      credit_index = be_deq_index;
      credit_value = deficit_r[be_deq_index] - DEF_W'(head_len_r[i_deq_queue]);
    end else if (!be_busy[drr_ptr_r]) begin
      clear_en = 1'b1;
      if (next_found) begin
        drr_ptr_nxt = next_busy;
        credit_en   = 1'b1;
      end
    end else if (head_valid_r[cur_queue]) begin
      if (DEF_W'(head_len_r[cur_queue]) <= deficit_r[drr_ptr_r]) begin
        be_valid_nxt = 1'b1;
        be_queue_nxt = drr_ptr_r;
      end else begin
        drr_ptr_nxt = next_busy;
        credit_en   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drr_ptr_r  <= '0;
      be_valid_r <= 1'b0;
      be_queue_r <= '0;
    end else begin
      drr_ptr_r  <= drr_ptr_nxt;
      be_valid_r <= be_valid_nxt;
      be_queue_r <= be_queue_nxt;
    end
  end

  // An idle port clears the same deficit every cycle, so the write is skipped once it is zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_BE; j++) begin
        deficit_r[j] <= '0;
      end
    end else begin
      if (clear_en && (deficit_r[drr_ptr_r] != '0)) begin
        deficit_r[drr_ptr_r] <= '0;
      end
      if (credit_en) begin
        deficit_r[credit_index] <= credit_value;
      end
    end
  end

  assign o_be_valid = be_valid_r;
  assign o_be_queue = be_queue_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int QUEUE_CHECKS = 5;

  logic [       NUM_Q-1:0] head_bad;
  logic [QUEUE_CHECKS-1:0] queue_fault;

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      head_bad[q] = (head_valid_r[q] && (count_r[q] == '0))
                    || ((count_r[q] != '0) && !head_valid_r[q]
                        && !(refill_r && (refill_queue_r == QID_W'(q))));
    end
  end

  always_comb begin
    queue_fault = '0;
    queue_fault[0] = i_deq_valid && !(head_valid_r[i_deq_queue] && (count_r[i_deq_queue] != '0));
    queue_fault[1] = i_enq_valid && (count_r[i_enq_queue] >= CNT_CELLS_W'(NUM_CELLS));
    queue_fault[2] = (i_enq_valid && (i_enq_queue >= QID_W'(NUM_Q)))
                     || (i_deq_valid && (i_deq_queue >= QID_W'(NUM_Q)));
    queue_fault[3] = be_deq && !(be_valid_r && (be_queue_r == be_deq_index)
                                 && (DEF_W'(head_len_r[i_deq_queue]) <= deficit_r[be_deq_index]));
    queue_fault[4] = (head_bad != '0);
  end

  function automatic string queue_fault_text(input logic [QUEUE_CHECKS-1:0] fault,
                                             input logic [NUM_Q-1:0] bad);
    if (fault[0]) return "dequeue of an empty queue or a head not yet loaded";
    if (fault[1]) return "queue count beyond the cell count";
    if (fault[2]) return "queue index out of range";
    if (fault[3]) return "BE frame sent beyond its deficit";
    for (int q = 0; q < NUM_Q; q++) begin
      if (fault[4] && bad[q]) return $sformatf("head flag and count disagree in queue %0d", q);
    end
    return "no check failed";
  endfunction

  a_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_fault == '0)
  else $error("fl_egr_queues: %s", queue_fault_text(queue_fault, head_bad));
`endif

endmodule
