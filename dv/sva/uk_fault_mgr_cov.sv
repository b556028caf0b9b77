// Cover point of a label that finds the table full.
module uk_fault_mgr_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic fault_csr_overflow_o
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

  c_ninth_label :
  cover property (@(posedge clk_i) disable iff (in_reset) fault_csr_overflow_o);

endmodule

bind uk_fault_mgr uk_fault_mgr_cov u_fault_mgr_cov (.*);
