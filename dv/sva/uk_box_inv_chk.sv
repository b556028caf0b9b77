// Flit accounting, watched-flit delivery and firewall properties of uk_box.
module uk_box_inv_chk
  import uk_pkg::*;
#(
    localparam int unsigned NumSides   = 2,
    localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1)
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input logic         [StageWidth-1:0]                              stage_i,
    input uk_flit_t     [  NumSides-1:0]                              in_flit_i,
    input uk_flit_t     [  NumSides-1:0]                              out_flit_o,
    input logic                                                       forced_i,
    input logic         [  NumSides-1:0]                              in_dead_i,
    input logic         [  NumSides-1:0]                              out_dead_i,
    input logic         [  NumSides-1:0]                              out_resync_i,
    input logic         [  NumSides-1:0]                              in_parity_error_o,
    input logic         [  NumSides-1:0]                              in_misroute_o,
    input logic         [  NumSides-1:0]                              in_firewall_drop_o,
    input logic         [  NumSides-1:0][NumVcs-1:0][ CountWidth-1:0] in_fifo_count_o,
    input uk_link_rsp_t [  NumSides-1:0]                              in_rsp_o,
    input uk_link_rsp_t [  NumSides-1:0]                              out_rsp_i,
    input logic         [  NumSides-1:0][NumVcs-1:0]                  out_worm_open_o,
    input logic         [  NumSides-1:0][NumVcs-1:0]                  out_credits_home_o,
    input logic         [  NumSides-1:0][NumVcs-1:0][CreditWidth-1:0] out_credit_count_o
);

  // Start-up values before the first reset are no state of the design, so the checks
  // start at the first clock edge seen in reset. The flag's own start-up value is the
  // point of it, so it is initialized.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  // WATCH CHOICE
  // The proof picks the watched flit freely. Here the next accepted flit is watched once
  // the last one has left, and the preferred side alternates every cycle.
  logic                            prefer_q;
  logic [NumSides-1:0][NumVcs-1:0] pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_q <= 1'b0;
    end else begin
      prefer_q <= !prefer_q;
    end
  end

  assign pick = prefer_q ? {{NumVcs{1'b1}}, {NumVcs{1'b0}}} : {{NumVcs{1'b0}}, {NumVcs{1'b1}}};

  logic [NumSides-1:0][NumVcs-1:0] pop_legal;
  logic [NumSides-1:0]             out_plain;
  logic [NumSides-1:0]             out_explained;
  logic [NumSides-1:0]             out_straight;
  // Drain state and the check cycle feed only the proof's constraints and covers.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSides-1:0]             in_worm_open;
  logic                            watch_busy;
  logic                            watch_check;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumSides-1:0]             watch_expect;
  logic [NumSides-1:0]             watch_match;

  uk_box_watch u_watch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stage_i           (stage_i),
      .in_flit_i         (in_flit_i),
      .out_flit_o        (out_flit_o),
      .in_dead_i         (in_dead_i),
      .out_dead_i        (out_dead_i),
      .out_resync_i      (out_resync_i),
      .in_parity_error_o (in_parity_error_o),
      .in_misroute_o     (in_misroute_o),
      .in_firewall_drop_o(in_firewall_drop_o),
      .in_fifo_count_o   (in_fifo_count_o),
      .pick_i            (pick),
      .pop_legal_o       (pop_legal),
      .out_plain_o       (out_plain),
      .out_explained_o   (out_explained),
      .out_straight_o    (out_straight),
      .in_worm_open_o    (in_worm_open),
      .watch_busy_o      (watch_busy),
      .watch_check_o     (watch_check),
      .watch_expect_o    (watch_expect),
      .watch_match_o     (watch_match)
  );

  // PROPERTIES
  for (genvar side = 0; side < NumSides; side++) begin : g_side
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      a_pop_legal :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) pop_legal[side][vc]);
    end

    a_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) out_plain[side] |-> out_explained[side]);

    a_watched_delivered :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        watch_expect[side] |-> watch_match[side]);

    a_firewall_straight :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        (forced_i && out_plain[side]) |-> out_straight[side]);

    // Antecedents seen
    c_accounted :
    cover property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) out_plain[side]);

    c_firewall_checked :
    cover property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        forced_i && out_plain[side]);
  end

  // CONTRACT
  // The port rules that the fabric proof assumes of every box, sampled at the clock.
  uk_box_contract #(
      .Assume     (1'b0),
      .CheckCounts(1'b0),
      .CheckSource(1'b0)
  ) u_contract (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stage_i           (stage_i),
      .in_flit_i         (in_flit_i),
      .in_rsp_o          (in_rsp_o),
      .out_flit_o        (out_flit_o),
      .out_rsp_i         (out_rsp_i),
      .forced_i          (forced_i),
      .in_dead_i         (in_dead_i),
      .out_resync_i      (out_resync_i),
      .out_worm_open_o   (out_worm_open_o),
      .out_credits_home_o(out_credits_home_o),
      .in_fifo_count_o   (in_fifo_count_o),
      .out_credit_count_o(out_credit_count_o)
  );

  a_contract_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
      (&u_contract.rule) && (u_contract.side_rule[0][0] && u_contract.side_rule[1][0]));

  a_contract_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
      u_contract.side_rule[0][1] && u_contract.side_rule[1][1]);

  c_watched_delivered :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) |(watch_expect & watch_match));

endmodule

// A hierarchical simulation build compiles this unit as a block of its own. The parent's
// pass sees only the block's ports, so the bind is left to the block's pass.
`ifndef UK_HIER_PARENT
bind uk_box uk_box_inv_chk u_uk_box_inv_chk (.*);
`endif
