// Port-level contract of uk_box, asserted on the box and assumed for its abstraction.
module uk_box_contract
  import uk_pkg::*;
#(
    parameter bit Assume = 1'b0,
    parameter bit CheckCounts = 1'b1,
    parameter bit CheckSource = 1'b1,
    localparam int unsigned NumSides = 2,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1)
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input logic         [StageWidth-1:0]                              stage_i,
    input uk_flit_t     [  NumSides-1:0]                              in_flit_i,
    input uk_link_rsp_t [  NumSides-1:0]                              in_rsp_o,
    input uk_flit_t     [  NumSides-1:0]                              out_flit_o,
    input uk_link_rsp_t [  NumSides-1:0]                              out_rsp_i,
    input logic                                                       forced_i,
    input logic         [  NumSides-1:0]                              in_dead_i,
    input logic         [  NumSides-1:0]                              out_resync_i,
    input logic         [  NumSides-1:0][NumVcs-1:0]                  out_worm_open_o,
    input logic         [  NumSides-1:0][NumVcs-1:0]                  out_credits_home_o,
    input logic         [  NumSides-1:0][NumVcs-1:0][ CountWidth-1:0] in_fifo_count_o,
    input logic         [  NumSides-1:0][NumVcs-1:0][CreditWidth-1:0] out_credit_count_o
);

  localparam int unsigned NumRules = 12;

  function automatic int unsigned depth_of(input int unsigned vc);
    return (vc == VcData) ? DataFifoDepth : AckFifoDepth;
  endfunction

  function automatic logic framed(input uk_flit_t flit);
    return flit.frame_parity == frame_parity(flit.vc, flit.head, flit.tail, flit.poison);
  endfunction

  // PREVIOUS CYCLE
  logic                                                     run_q;  // last cycle was out of reset
  uk_flit_t     [NumSides-1:0]                              in_flit_q;
  uk_link_rsp_t [NumSides-1:0]                              out_rsp_q;
  logic         [NumSides-1:0]                              in_dead_q;
  logic         [NumSides-1:0]                              out_resync_q;
  logic         [NumSides-1:0]                              out_resync_qq;
  logic         [NumSides-1:0][NumVcs-1:0]                  worm_open_q;
  logic         [NumSides-1:0][NumVcs-1:0][ CountWidth-1:0] fifo_count_q;
  logic         [NumSides-1:0][NumVcs-1:0][CreditWidth-1:0] credit_count_q;
  uk_flit_t     [NumSides-1:0]                              out_flit_q;

  always_ff @(posedge clk_i) begin
    run_q          <= rst_ni;
    in_flit_q      <= in_flit_i;
    out_rsp_q      <= out_rsp_i;
    in_dead_q      <= in_dead_i;
    out_resync_q   <= out_resync_i;
    out_resync_qq  <= out_resync_q;
    worm_open_q    <= out_worm_open_o;
    fifo_count_q   <= in_fifo_count_o;
    credit_count_q <= out_credit_count_o;
    out_flit_q     <= out_flit_o;
  end

  // RULES
  // Reset values hold in reset and in the first cycle after it, because the state is
  // registered. Every step rule relates this cycle to the last.
  logic [NumSides-1:0][NumVcs-1:0][NumRules-1:0] rule;
  logic [NumSides-1:0][       1:0]               side_rule;
  logic                                          step;
  logic                                          fresh;

  assign step  = rst_ni && run_q;
  assign fresh = !step;

  for (genvar side = 0; side < NumSides; side++) begin : g_side_check
    uk_header_t header;

    assign header = uk_header_t'(out_flit_o[side].data);

    // Framing and parity of every output flit
    assign side_rule[side][0] = !out_flit_o[side].valid || (framed(
        out_flit_o[side]
    ) && out_flit_o[side].data_parity == odd_parity32(
        out_flit_o[side].data
    ));

    // A head leaving a forced inner-stage box keeps its source bit of that stage.
    assign side_rule[side][1] = !(rst_ni && forced_i && stage_i != '0 &&
        stage_i < StageWidth'(LogPorts) && out_flit_o[side].valid && out_flit_o[side].head) ||
        (header.source[stage_i] == 1'(side));

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc_check
      localparam logic [CountWidth-1:0] Depth = CountWidth'(depth_of(vc));
      localparam logic [CreditWidth:0] Full = (CreditWidth + 1)'(depth_of(vc));
      logic [CountWidth:0] pushed;
      logic [CountWidth:0] pop;
      logic [CreditWidth:0] sum;
      logic send;
      logic sent_before;
      logic worm_next;

      assign send = out_flit_o[side].valid && (out_flit_o[side].vc == 1'(vc));
      assign sent_before = out_flit_q[side].valid && (out_flit_q[side].vc == 1'(vc));

      // RECEIVER
      assign pushed = {1'b0, fifo_count_q[side][vc]} + (CountWidth + 1)'(in_flit_q[side].valid &&
          (in_flit_q[side].vc == 1'(vc)) && !in_dead_q[side] && framed(
          in_flit_q[side]
      ) && (fifo_count_q[side][vc] < Depth));
      assign pop = pushed - {1'b0, in_fifo_count_o[side][vc]};

      assign rule[side][vc][0] = in_fifo_count_o[side][vc] <= Depth;
      assign rule[side][vc][1] = !step || (pushed >= {1'b0, in_fifo_count_o[side][vc]} &&
          pop <= (CountWidth + 1)'(1) && (pop == '0 || fifo_count_q[side][vc] != '0));
      assign rule[side][vc][2] = !step || (in_rsp_o[side].credit[vc] ==
          (pop == (CountWidth + 1)'(1) && !in_dead_i[side] && !in_dead_q[side]));
      assign rule[side][vc][3] = in_rsp_o[side].empty[vc] ==
          (in_fifo_count_o[side][vc] == '0 || in_dead_i[side]);
      assign rule[side][vc][4] = !fresh || (in_fifo_count_o[side][vc] == '0 &&
          !in_rsp_o[side].credit[vc]);

      // SENDER
      assign sum = {1'b0, credit_count_q[side][vc]} + (CreditWidth + 1)'(out_rsp_q[side].credit[vc]) -
          (CreditWidth + 1)'(send);
      assign rule[side][vc][5] = !(step && send) ||
          (credit_count_q[side][vc] != '0 && !out_resync_q[side]);
      assign rule[side][vc][6] = !step || out_resync_q[side] || out_resync_qq[side] ||
          ({1'b0, out_credit_count_o[side][vc]} == sum && sum <= Full) ||
          (sum > Full && {1'b0, out_credit_count_o[side][vc]} == Full) ||
          (out_rsp_q[side].empty[vc] && !sent_before && !out_rsp_q[side].credit[vc] &&
           {1'b0, credit_count_q[side][vc]} != Full &&
           {1'b0, out_credit_count_o[side][vc]} == Full - (CreditWidth + 1)'(send));
      assign rule[side][vc][7] = !step || !out_resync_q[side] || out_credit_count_o[side][vc] == '0;
      assign rule[side][vc][8] = !step || out_resync_q[side] || !out_resync_qq[side] ||
          {1'b0, out_credit_count_o[side][vc]} == Full;
      assign rule[side][vc][9] = out_credits_home_o[side][vc] ==
          ({1'b0, out_credit_count_o[side][vc]} == Full);
      assign rule[side][vc][10] = !fresh || ({1'b0, out_credit_count_o[side][vc]} == Full &&
          !out_flit_o[side].valid && !out_worm_open_o[side][vc]);

      // OUTPUT WORM
      assign worm_next = out_resync_q[side] ? 1'b0 : (send ? (!out_flit_o[side].tail &&
          (out_flit_o[side].head || worm_open_q[side][vc])) : worm_open_q[side][vc]);
      assign rule[side][vc][11] = !step || out_worm_open_o[side][vc] == worm_next;
    end
  end

  // Assumed for the abstraction, asserted on the box
  for (genvar side = 0; side < NumSides; side++) begin : g_side
    always_comb begin
      if (Assume) begin
        assume (side_rule[side][0]);
        assume (side_rule[side][1]);
      end else begin
        if (CheckCounts) assert (side_rule[side][0]);
        if (CheckSource) assert (side_rule[side][1]);
      end
    end
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      for (genvar index = 0; index < NumRules; index++) begin : g_rule
        always_comb begin
          if (Assume) begin
            assume (rule[side][vc][index]);
          end else if (CheckCounts) begin
            assert (rule[side][vc][index]);
          end
        end
      end
    end
  end

endmodule
