// Register stage for the published fault state and configuration near one user group.
module uk_fault_pipe #(
    parameter int unsigned Width = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] state_i,
    output logic [Width-1:0] state_o
);

  // The state follows its source every cycle, so the stage has no enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_o <= '0;
    end else begin
      state_o <= state_i;
    end
  end

endmodule
