// End-of-frame checks, commit, PCF record and drop events of one ingress port.
module fl_ing_tail
  import fl_pkg::*;
  import fl_ing_defs_pkg::*;
#(
    parameter int PORT_INDEX = 0
) (
    input logic    i_clk,
    input logic    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the role selects a TC limit here
    input fl_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // FRAME
    input  logic          i_frame_valid,
    input  fl_ing_frame_t i_frame,
    input  logic          i_store_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the cell quota was spent by the writer
    input  fl_ing_store_t i_store,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          o_pop,

    // CHECK
    output logic        o_chk_valid,
    input  logic        i_chk_ready,
    output fl_chk_req_t o_chk,
    input  logic        i_chk_rsp_valid,
    input  fl_chk_rsp_t i_chk_rsp,

    // COMMIT
    output logic       o_cmt_valid,
    input  logic       i_cmt_ready,
    output fl_commit_t o_cmt,

    // PCF RECORD
    output logic        o_pcf_valid,
    input  logic        i_pcf_ready,
    output fl_pcf_rec_t o_pcf,

    // DROP EVENTS
    output fl_drop_ev_t o_drop
);

  typedef enum logic [1:0] {
    T_IDLE,   // waiting for a frame
    T_CHECK,  // check request out
    T_FINISH  // fate known, commit register busy
  } tail_state_e;

  localparam logic [PORT_W-1:0] PORT = PORT_W'(PORT_INDEX);

  // FATE BEFORE THE CHECK
  logic              pcf_frame;
  logic              source_bad;
  logic              tc_bad;
  logic [DROP_W-1:0] early_reason;

  assign pcf_frame = i_frame.lookup && i_store.vl.hit && (i_store.vl.pcf_kind != '0);

  always_comb begin
    unique case (i_store.vl.pcf_kind)
      PCF_KIND_SM: source_bad = (i_frame.membership != (32'd1 << i_store.vl.sm_bit));
      PCF_KIND_CM: source_bad = i_frame.outside_mask;
      default:     source_bad = 1'b0;
    endcase
  end

  // A CS at an SM or SC was relayed by a CM and has crossed two hops.
  assign tc_bad = (i_frame.is_cs && ((i_cfg.role == ROLE_SM) || (i_cfg.role == ROLE_SC))) ?
      i_frame.tc_over_double : i_frame.tc_over;

  always_comb begin
    if (i_frame.mac_error) begin
      early_reason = DROP_MAC_ERROR;
    end else if (i_frame.runt) begin
      early_reason = DROP_RUNT;
    end else if (i_frame.oversize) begin
      early_reason = DROP_OVERSIZE;
    end else if (!i_frame.lookup) begin
      early_reason = DROP_UNKNOWN_VL;
    end else if (!i_store.vl.hit) begin
      early_reason = i_store.vl.reason;
    end else if (pcf_frame && !i_frame.fields_ok) begin
      early_reason = DROP_PCF_INVALID;
    end else if (pcf_frame && source_bad) begin
      early_reason = DROP_PCF_SOURCE;
    end else if (pcf_frame && tc_bad) begin
      early_reason = DROP_PCF_TC;
    end else if (i_store.refused) begin
      early_reason = i_store.refuse_reason;
    end else begin
      early_reason = DROP_NONE;
    end
  end

  // STATE MACHINE
  // A frame is finished in the cycle its fate is known unless the commit register is busy.
  tail_state_e              state_r;
  logic        [DROP_W-1:0] reason_r;
  logic                     chk_valid_r;
  logic                     chk_out_r;
  fl_chk_req_t              chk_r;
  logic                     cmt_valid_r;
  fl_commit_t               cmt_r;
  logic                     pcf_valid_r;
  fl_pcf_rec_t              pcf_r;
  fl_drop_ev_t              drop_r;

  logic                     frame_ready;
  logic                     holds_cells;
  logic                     needs_check;
  logic                     check_start;
  logic                     decided;
  logic        [DROP_W-1:0] reason;
  logic                     dropped;
  logic                     finish;
  logic                     record_due;
  logic                     record_lost;
  logic                     chk_fire;

  assign frame_ready = i_frame_valid && i_store_valid;
  assign holds_cells = (i_store.ncells != '0);
  assign needs_check = (i_store.vl.cls == CLASS_TT) || (i_store.vl.cls == CLASS_RC);
  assign check_start = (state_r == T_IDLE) && frame_ready && (early_reason == DROP_NONE) &&
      needs_check;
  assign chk_fire = chk_valid_r && i_chk_ready;

  always_comb begin
    unique case (state_r)
      T_IDLE: begin
        decided = frame_ready && !check_start;
        reason  = early_reason;
      end
      T_CHECK: begin
        decided = i_chk_rsp_valid;
        reason  = i_chk_rsp.ok ? DROP_NONE : i_chk_rsp.reason;
      end
      default: begin
        decided = 1'b1;
        reason  = reason_r;
      end
    endcase
  end

  assign dropped = (reason != DROP_NONE);
  assign finish = decided && (!holds_cells || !cmt_valid_r);
  assign record_due = finish && !dropped && pcf_frame;
  assign record_lost = record_due && pcf_valid_r && !i_pcf_ready;
  assign o_pop = finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= T_IDLE;
      chk_valid_r <= 1'b0;
      chk_out_r   <= 1'b0;
    end else begin
      chk_out_r <= (chk_out_r || chk_fire) && !i_chk_rsp_valid;
      if (check_start) begin
        chk_valid_r <= 1'b1;
      end else if (chk_fire) begin
        chk_valid_r <= 1'b0;
      end
      if (check_start) begin
        state_r <= T_CHECK;
      end else if (finish) begin
        state_r <= T_IDLE;
      end else if (decided) begin
        state_r <= T_FINISH;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (decided) begin
      reason_r <= reason;
    end
  end

  // CHECK REQUEST
  always_ff @(posedge i_clk) begin
    if (check_start) begin
      chk_r.cls       <= i_store.vl.cls;
      chk_r.vl_idx    <= i_frame.vl_id[VL_IDX_W-1:0];
      chk_r.slot      <= i_store.vl.slot;
      chk_r.policer   <= i_store.vl.policer;
      chk_r.arr_ctime <= i_frame.stamp.ctime;
      chk_r.arr_free  <= i_frame.stamp.free;
      chk_r.bank      <= i_frame.bank;
      chk_r.synced    <= i_frame.synced;
    end
  end

  assign o_chk_valid = chk_valid_r;
  assign o_chk = chk_r;

  // COMMIT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmt_valid_r <= 1'b0;
    end else if (finish && holds_cells) begin
      cmt_valid_r <= 1'b1;
    end else if (i_cmt_ready) begin
      cmt_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish && holds_cells) begin
      cmt_r.drop         <= dropped;
      cmt_r.ncells       <= i_store.ncells;
      cmt_r.dest_mask    <= i_store.vl.dest_mask;
      cmt_r.desc.head    <= i_store.head;
      cmt_r.desc.length  <= i_frame.length;
      cmt_r.desc.cls     <= i_store.vl.cls;
      cmt_r.desc.in_port <= PORT;
      cmt_r.desc.vl_idx  <= i_frame.vl_id[VL_IDX_W-1:0];
      cmt_r.desc.pcf     <= (i_store.vl.pcf_kind != '0);
      cmt_r.desc.prio    <= i_store.vl.prio;
      cmt_r.desc.slot    <= i_store.vl.slot;
    end
  end

  assign o_cmt_valid = cmt_valid_r;
  assign o_cmt = cmt_r;

  // PCF RECORD
  // One register per port. A record that finds it still full is lost and counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pcf_valid_r <= 1'b0;
    end else if (record_due && !record_lost) begin
      pcf_valid_r <= 1'b1;
    end else if (i_pcf_ready) begin
      pcf_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_due && !record_lost) begin
      pcf_r.port         <= PORT;
      pcf_r.vl_idx       <= i_frame.vl_id[VL_IDX_W-1:0];
      pcf_r.pcf_type     <= i_frame.pcf_type;
      pcf_r.from_cm      <= (i_store.vl.pcf_kind == PCF_KIND_CM);
      pcf_r.cycle        <= i_frame.cycle;
      pcf_r.membership   <= i_frame.membership;
      pcf_r.cluster_time <= i_frame.cluster_time;
      pcf_r.tr           <= i_frame.stamp.free;
      pcf_r.tc           <= i_frame.tc;
    end
  end

  assign o_pcf_valid = pcf_valid_r;
  assign o_pcf = pcf_r;

  // DROP EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      drop_r.valid <= finish && (dropped || record_lost);
      if (finish) begin
        drop_r.port     <= PORT;
        drop_r.reason   <= dropped ? reason : DROP_PQ_FULL;
        drop_r.vl_known <= !dropped || (reason > DROP_UNKNOWN_VL);
        drop_r.vl_idx   <= i_frame.vl_id[VL_IDX_W-1:0];
      end
    end
  end

  assign o_drop = drop_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Multi-cycle checks use registers of their own, so that every check fits one single-cycle
  // assertion.
  logic        chk_stall_r;
  fl_chk_req_t chk_held_r;
  logic        cmt_stall_r;
  fl_commit_t  cmt_held_r;
  logic        pcf_stall_r;
  fl_pcf_rec_t pcf_held_r;
  logic        release_due_r;

  logic        committed;
  logic        consumed;

  assign committed = finish && holds_cells && !dropped;
  assign consumed  = finish && !holds_cells && !dropped;

  always_ff @(posedge i_clk) begin
    chk_stall_r   <= i_rst_n && o_chk_valid && !i_chk_ready;
    cmt_stall_r   <= i_rst_n && o_cmt_valid && !i_cmt_ready;
    pcf_stall_r   <= i_rst_n && o_pcf_valid && !i_pcf_ready;
    release_due_r <= i_rst_n && finish && dropped && holds_cells;
    if (o_chk_valid && !i_chk_ready) begin
      chk_held_r <= o_chk;
    end
    if (o_cmt_valid && !i_cmt_ready) begin
      cmt_held_r <= o_cmt;
    end
    if (o_pcf_valid && !i_pcf_ready) begin
      pcf_held_r <= o_pcf;
    end
  end

  logic check_twice;
  logic check_moved;
  logic check_unasked;
  logic commit_moved;
  logic record_moved;
  logic fate_wrong;
  logic release_missed;
  logic check_wrong;
  logic cells_wrong;

  assign check_twice = chk_valid_r && chk_out_r;
  assign check_moved = chk_stall_r && (!o_chk_valid || (o_chk != chk_held_r));
  assign check_unasked = i_chk_rsp_valid && !((state_r == T_CHECK) && (chk_out_r || chk_fire));
  assign commit_moved = cmt_stall_r && (!o_cmt_valid || (o_cmt != cmt_held_r));
  assign record_moved = pcf_stall_r && (!o_pcf_valid || (o_pcf != pcf_held_r));
  assign fate_wrong = finish && !$onehot({committed, dropped, consumed});
  assign release_missed = release_due_r && !(o_cmt_valid && o_cmt.drop && o_drop.valid);
  assign check_wrong = check_start && (chk_valid_r || chk_out_r || (early_reason != DROP_NONE));
  assign cells_wrong = (state_r != T_IDLE) && holds_cells &&
      !(i_store.vl.hit && (i_store.vl.dest_mask != '0));

  a_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(check_twice || check_moved || check_unasked || commit_moved || record_moved ||
      fate_wrong || release_missed || check_wrong || cells_wrong))
  else begin
    if ($sampled(check_twice)) $error("fl_ing_tail: more than one check outstanding");
    if ($sampled(check_moved)) $error("fl_ing_tail: check request changed while stalled");
    if ($sampled(check_unasked)) $error("fl_ing_tail: check response without a request");
    if ($sampled(commit_moved)) $error("fl_ing_tail: commit changed while stalled");
    if ($sampled(record_moved)) $error("fl_ing_tail: PCF record changed while stalled");
    if ($sampled(fate_wrong)) $error("fl_ing_tail: frame without exactly one fate");
    if ($sampled(release_missed)) begin
      $error("fl_ing_tail: dropped frame kept its cells or missed its event");
    end
    if ($sampled(check_wrong)) begin
      $error("fl_ing_tail: check sent for a dropped frame or while one is out");
    end
    if ($sampled(cells_wrong)) $error("fl_ing_tail: cells held by a frame that is not forwarded");
  end
`endif

endmodule
