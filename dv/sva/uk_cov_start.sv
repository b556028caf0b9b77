// Clears the coverage counts at the first clock edge seen in reset.
module uk_cov_start (
    input logic clk_i,
    input logic rst_ni
);

`ifdef UK_COVERAGE
  // Random start-up values run every block once before reset and would count as
  // coverage. The counts of the whole model are cleared once, at the first edge in reset.
  /* verilator lint_off PROCASSINIT */
  bit started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni && !started) begin
      started <= 1'b1;
      $c("{ static bool cleared = false; if (!cleared) { cleared = true; ",
         "Verilated::threadContextp()->coveragep()->zero(); } }");
    end
  end
`endif

endmodule

bind uk_min uk_cov_start u_cov_start (.*);
bind uk_fabric uk_cov_start u_cov_start (.*);
bind uk_fault_mgr uk_cov_start u_cov_start (.*);
bind uk_part_ctl uk_cov_start u_cov_start (.*);
bind uk_csr uk_cov_start u_cov_start (.*);
// Hierarchical blocks of the top-level build, bound in their own passes
`ifndef UK_HIER_PARENT
bind uk_box uk_cov_start u_cov_start (.*);
bind uk_ni_tx uk_cov_start u_cov_start (.*);
bind uk_ni_rx uk_cov_start u_cov_start (.*);
`endif
