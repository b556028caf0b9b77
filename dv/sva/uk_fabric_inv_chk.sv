// Link credit conservation and partition boundary properties of uk_fabric.
module uk_fabric_inv_chk
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned StageM   = LogPorts
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [LogPorts:0][NumBoxes-1:0] part_fabric_forced_i,
    input logic [LogPorts:0][NumPorts-1:0] fault_fabric_dead_i,
    input logic credit_check_enable,
    input logic [LogPorts:0][NumPorts-1:0] link_exempt,  // links that a test forces

    input uk_flit_t link_flit[LogPorts+1][NumPorts],
    input uk_link_rsp_t link_rsp[LogPorts+1][NumPorts],
    input logic box_out_resync[LogPorts+1][NumPorts],
    input logic box_in_parity_error[LogPorts+1][NumPorts],
    input logic box_out_watchdog[LogPorts+1][NumPorts],
    input logic [LogPorts:0][NumBoxes-1:0][1:0] box_overflow,
    input logic [NumVcs-1:0][$clog2(DataFifoDepth+1)-1:0] box_in_count[LogPorts+1][NumPorts],
    input logic [NumVcs-1:0][CreditWidth-1:0] box_out_credit[LogPorts+1][NumPorts],
    input logic [NumBoxes-1:0] stagem_in_path,
    input logic [NumBoxes-1:0] stagem_connect,
    input logic [NumBoxes-1:0] stage0_in_path,
    input logic [NumBoxes-1:0] stage0_connect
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

  function automatic int unsigned depth_of(input int unsigned vc);
    return (vc == VcData) ? DataFifoDepth : AckFifoDepth;
  endfunction

  function automatic int unsigned box_of(input int unsigned stage, input int unsigned label);
    if (stage == StageM) begin
      return label >> 1;
    end
    return ((label >> (stage + 1)) << stage) | (label & ((1 << stage) - 1));
  endfunction

  // CREDIT CONSERVATION
  // Every link whose both ends are boxes in the path: sender credits, flit on the link,
  // receiver FIFO and credit on its way back add up to the depth. The proof exempts a
  // link while it is dead, in the cycle after, and while its sender is in resync or has
  // just left it. Simulation also exempts a link from a parity, overflow or watchdog event
  // until it is next empty with its credits home, because tests corrupt links on purpose,
  // and a link that a test forces, as uk_fabric_chk tracks it.
  for (genvar level = 1; level <= StageM; level++) begin : g_level
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      localparam int unsigned Box = label / 2;
      localparam int unsigned RecvBox = box_of(level - 1, label);
      localparam int unsigned RecvSide = (label >> (level - 1)) & 1;
      logic connected;
      logic event_seen;
      logic tainted_q;
      logic dead_q;
      logic resync_q;
      logic live;

      if (level == StageM) begin : g_mux
        assign connected = stagem_connect[Box] && stagem_in_path[Box];
      end else if (level == 1) begin : g_demux
        assign connected = stage0_connect[Box] && stage0_in_path[Box];
      end else begin : g_wire
        assign connected = 1'b1;
      end

      assign event_seen = box_in_parity_error[level-1][label] ||
          box_overflow[level-1][RecvBox][RecvSide] || box_out_watchdog[level][label];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tainted_q <= 1'b0;
          dead_q    <= 1'b0;
          resync_q  <= 1'b0;
        end else begin
          dead_q   <= fault_fabric_dead_i[level][label];
          resync_q <= box_out_resync[level][label];
          if (event_seen) begin
            tainted_q <= 1'b1;
          end else if ((box_in_count[level-1][label] == '0) && !link_flit[level][label].valid &&
                       (link_rsp[level][label].credit == '0) &&
                       (box_out_credit[level][label] ==
                        {CreditWidth'(AckFifoDepth), CreditWidth'(DataFifoDepth)})) begin
            tainted_q <= 1'b0;
          end
        end
      end

      assign live = connected && !fault_fabric_dead_i[level][label] && !dead_q &&
          !box_out_resync[level][label] && !resync_q && !tainted_q && !event_seen &&
          !link_exempt[level][label];

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        int unsigned total;

        assign total = int'(box_out_credit[level][label][vc]) +
            int'(link_flit[level][label].valid && (link_flit[level][label].vc == 1'(vc))) +
            int'(box_in_count[level-1][label][vc]) + int'(link_rsp[level][label].credit[vc]);

        a_link_conserve :
        assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen || !credit_check_enable)
            live |-> (total == depth_of(
            vc
        )));

        c_link_checked :
        cover property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen || !credit_check_enable)
            live && link_flit[level][label].valid && (link_flit[level][label].vc == 1'(vc)));
      end
    end
  end

  // PARTITION BOUNDARY
  for (genvar stage = 1; stage < StageM; stage++) begin : g_part
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      uk_flit_t   flit;
      uk_header_t header;

      assign flit   = link_flit[stage][label];
      assign header = uk_header_t'(flit.data);

      a_forced_keeps_bit :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          (part_fabric_forced_i[stage][box_of(
          stage, label
      )] && flit.valid && flit.head) |-> (header.source[stage] == 1'((label >> stage) & 1)));

      c_forced_head :
      cover property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          part_fabric_forced_i[stage][box_of(
          stage, label
      )] && flit.valid && flit.head);
    end
  end

endmodule

bind uk_fabric uk_fabric_inv_chk u_fabric_inv_chk (
    .*,
    .credit_check_enable(u_fabric_chk.credit_check_enable),
    .link_exempt(u_fabric_chk.link_exempt)
);
