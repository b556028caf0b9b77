// Assertions for the flop FIFO of the ingress and the egress queue.
module uk_ls_fifo_chk #(
    parameter int unsigned Depth = 4,
    parameter int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  push_i,
    input logic                  pop_i,
    input logic                  head_valid_q,
    input logic [CountWidth-1:0] count_q,
    input logic                  full_o
);

  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // OVERFLOW AND UNDERFLOW
  a_no_overflow :
  assert property (push_i && full_o && !flush_i |-> pop_i && head_valid_q);
  a_no_underflow :
  assert property (pop_i && !flush_i |-> head_valid_q);
  a_count_bound :
  assert property (count_q <= CountWidth'(Depth));
  a_head_with_count :
  assert property (head_valid_q == (count_q != '0));

  // COUNT
  a_count_step :
  assert property (!flush_i |=> count_q == $past(
      count_q
  ) + CountWidth'($past(
      push_i
  )) - CountWidth'($past(
      pop_i && head_valid_q
  )));
  a_flush_empties :
  assert property (flush_i |=> count_q == '0);

endmodule

bind uk_ls_fifo uk_ls_fifo_chk #(
    .Depth     (Depth),
    .CountWidth(CountWidth)
) u_ls_fifo_chk (.*);
