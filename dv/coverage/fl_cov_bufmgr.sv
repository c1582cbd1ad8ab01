module fl_cov_bufmgr
  import fl_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [CNT_CELLS_W-1:0] i_free_cells,
    input logic                   i_quota_dec_full,
    input logic                   i_drop_jobs_full,
    input logic                   i_release_jobs_full
);

  // The free count is zero during the free-list initialization, so the buffer counts as
  // full only after it has once held a free cell.
  logic filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= 1'b0;
    end else if (i_free_cells != '0) begin
      filled_r <= 1'b1;
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // QUEUES AND BUFFER
  c_full_buffer: cover property (filled_r && (i_free_cells == '0));
  c_full_quota_updates: cover property (i_quota_dec_full);
  c_full_drop_jobs: cover property (i_drop_jobs_full);
  c_full_release_jobs: cover property (i_release_jobs_full);

endmodule

bind fl_bufmgr fl_cov_bufmgr u_cov_bufmgr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_free_cells       (o_free_cells),
    .i_quota_dec_full   (u_quota.dec_full),
    .i_drop_jobs_full   (u_release.drop_full),
    .i_release_jobs_full(u_release.rel_full)
);
