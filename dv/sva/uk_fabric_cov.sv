// Cover point of a link fault that cuts an open worm.
module uk_fabric_cov
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [LogPorts:0][NumPorts-1:0] fault_fabric_dead_i,
    input logic [NumVcs-1:0]               box_out_worm_open  [LogPorts+1][NumPorts]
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

  logic [LogPorts:0][NumPorts-1:0] dead_q;
  logic                            cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      dead_q <= fault_fabric_dead_i;
    end
  end

  // Stage-0 outputs are ejection links and carry no label.
  always_comb begin
    cut = 1'b0;
    for (int level = 1; level <= LogPorts; level++) begin
      for (int link = 0; link < NumPorts; link++) begin
        if (fault_fabric_dead_i[level][link] && !dead_q[level][link] &&
            box_out_worm_open[level][link][VcData]) begin
          cut = 1'b1;
        end
      end
    end
  end

  c_fault_cuts_worm :
  cover property (@(posedge clk_i) disable iff (in_reset) cut);

endmodule

bind uk_fabric uk_fabric_cov u_fabric_cov (.*);
