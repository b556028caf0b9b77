// Cover point of a multicast member reached by a copy around a label.
module uk_ni_tx_cov
  import uk_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input uk_label_t [NumLabels-1:0] labels_i,
    input logic                      tree_q,
    input logic                      scan_copy
);

  // Start-up values before the first reset are no state of the design, so nothing is
  // counted before the first clock edge seen in reset.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  logic in_reset;

  assign in_reset = !rst_ni || !reset_seen;

  logic label_held;

  always_comb begin
    label_held = 1'b0;
    for (int label = 0; label < NumLabels; label++) begin
      if (labels_i[label].valid) label_held = 1'b1;
    end
  end

  // The tree is launched and a member takes a unicast copy on its own path.
  c_mcast_branch_behind_fault :
  cover property (@(posedge clk_i) disable iff (in_reset) tree_q && scan_copy && label_held);

endmodule

// uk_ni_tx is a hierarchical block in the top-level build, and the block's own pass
// carries this bind.
`ifndef UK_HIER_PARENT
bind uk_ni_tx_mcast uk_ni_tx_cov u_ni_tx_cov (.*);
`endif
