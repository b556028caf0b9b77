// Cover points of the box states on each VC.
module uk_box_cov
  import uk_pkg::*;
#(
    localparam int unsigned NumSides = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [NumSides-1:0][NumVcs-1:0] flit_sent,
    input logic [NumSides-1:0][NumVcs-1:0] candidate_source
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

  // STATE PER VC
  // Taken from the flits each output sends, because a single-flit acknowledgment never
  // holds an output. One input sending on both outputs in one cycle is a broadcast.
  logic [NumVcs-1:0] straight;
  logic [NumVcs-1:0] exchange;
  logic [NumVcs-1:0] upper_bcast;
  logic [NumVcs-1:0] lower_bcast;

  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      upper_bcast[vc] = flit_sent[0][vc] && flit_sent[1][vc] &&
          !candidate_source[0][vc] && !candidate_source[1][vc];
      lower_bcast[vc] = flit_sent[0][vc] && flit_sent[1][vc] &&
          candidate_source[0][vc] && candidate_source[1][vc];
      straight[vc] = !upper_bcast[vc] && !lower_bcast[vc] &&
          ((flit_sent[0][vc] && !candidate_source[0][vc]) ||
           (flit_sent[1][vc] && candidate_source[1][vc]));
      exchange[vc] = !upper_bcast[vc] && !lower_bcast[vc] &&
          ((flit_sent[0][vc] && candidate_source[0][vc]) ||
           (flit_sent[1][vc] && !candidate_source[1][vc]));
    end
  end

  // Acknowledgments are single-flit unicasts, so the acknowledgment VC has no broadcast
  // state.
  c_straight_data :
  cover property (@(posedge clk_i) disable iff (in_reset) straight[VcData]);
  c_straight_ack :
  cover property (@(posedge clk_i) disable iff (in_reset) straight[VcAck]);
  c_exchange_data :
  cover property (@(posedge clk_i) disable iff (in_reset) exchange[VcData]);
  c_exchange_ack :
  cover property (@(posedge clk_i) disable iff (in_reset) exchange[VcAck]);
  c_upper_bcast_data :
  cover property (@(posedge clk_i) disable iff (in_reset) upper_bcast[VcData]);
  c_lower_bcast_data :
  cover property (@(posedge clk_i) disable iff (in_reset) lower_bcast[VcData]);

endmodule

// uk_box is a hierarchical block in the top-level build, and the block's own pass
// carries this bind.
`ifndef UK_HIER_PARENT
bind uk_box uk_box_cov u_box_cov (.*);
`endif
