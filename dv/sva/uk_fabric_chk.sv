// Assertions for uk_fabric: credit conservation, partition isolation, link switching.
module uk_fabric_chk
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned StageM   = LogPorts
) (
    input logic clk_i,
    input logic rst_ni,

    input uk_flit_t     [NumPorts-1:0]               tx_fabric_flit_i,
    input logic         [NumPorts-1:0]               tx_fabric_exchange_i,
    input uk_link_rsp_t [NumPorts-1:0]               fabric_tx_rsp_o,
    input logic         [NumPorts-1:0]               fabric_tx_resync_o,
    input logic         [NumPorts-1:0][NumVcs-1:0]   fabric_tx_hold_o,
    input uk_link_rsp_t [NumPorts-1:0]               rx_fabric_rsp_i,
    input logic         [  LogPorts:0][NumBoxes-1:0] part_fabric_forced_i,

    input uk_flit_t                                     link_flit           [LogPorts+1][NumPorts],
    input uk_flit_t                                     box_in_flit         [LogPorts+1][NumPorts],
    input uk_link_rsp_t                                 box_in_rsp          [LogPorts+1][NumPorts],
    input uk_flit_t                                     box_out_flit        [LogPorts+1][NumPorts],
    input uk_link_rsp_t                                 box_out_rsp         [LogPorts+1][NumPorts],
    input logic                                         box_in_dead         [LogPorts+1][NumPorts],
    input logic                                         box_out_dead        [LogPorts+1][NumPorts],
    input logic                                         box_out_resync      [LogPorts+1][NumPorts],
    input logic         [NumVcs-1:0]                    box_out_hold        [LogPorts+1][NumPorts],
    input logic                                         box_in_parity_error [LogPorts+1][NumPorts],
    input logic                                         box_out_watchdog    [LogPorts+1][NumPorts],
    input logic         [NumVcs-1:0]                    box_out_worm_open   [LogPorts+1][NumPorts],
    input logic         [NumVcs-1:0]                    box_out_credits_home[LogPorts+1][NumPorts],
    input logic         [LogPorts:0][NumBoxes-1:0][1:0] box_overflow,
    input logic [NumVcs-1:0][$clog2(DataFifoDepth+1)-1:0] box_in_count[LogPorts+1][NumPorts],
    input logic [NumVcs-1:0][CreditWidth-1:0] box_out_credit[LogPorts+1][NumPorts],

    input logic [NumBoxes-1:0]      fault_fabric_stagem_enable_i,
    input logic [NumBoxes-1:0]      fault_fabric_stage0_bypass_i,
    input logic                     fabric_fault_switch_done_o,
    input logic [NumBoxes-1:0]      fault_fabric_stagem_fault_i,
    input uk_link_event_t [NumPorts-1:0] fabric_fault_inject_event_o,
    input uk_link_event_t [NumPorts-1:0] fabric_fault_eject_event_o,
    input logic [NumPorts-1:0][GenWidth-1:0] fault_fabric_gen_i,
    input logic [NumPorts-1:0]      fabric_fault_stale_o,
    input logic                     box_in_stale[LogPorts+1][NumPorts],
    input logic [NumBoxes-1:0]      fabric_all_stagem_active_o,
    input logic [NumBoxes-1:0]      stagem_in_path,
    input logic [NumBoxes-1:0]      stagem_resync,
    input logic [StageM:1][NumPorts-1:0] revive_resync,
    input logic [NumPorts-1:0]      flush_resync,
    input logic [NumBoxes-1:0]      stagem_connect,
    input logic [NumBoxes-1:0][1:0] stagem_abort,
    input logic [NumBoxes-1:0]      stage0_in_path,
    input logic [NumBoxes-1:0]      stage0_connect,
    input logic [NumBoxes-1:0][1:0] stage0_abort
);

  // Start-up values before the first reset are no state of the design, so the checks
  // start at the first clock edge seen in reset. The checker's own start-up value is the
  // point of this flag, so it is initialized.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  // Clearing this stops every credit check until the next reset. Only a bench whose own
  // transmitter sends beyond its credits on purpose clears it, and a forced link is exempt
  // on its own below instead.
  /* verilator lint_off PROCASSINIT */
  bit credit_check_enable  /* verilator public_flat_rw */ = 1'b1;

  always @(posedge clk_i) begin
    if (!rst_ni) credit_check_enable <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  // FORCED LINKS
  // A test sets the bit of tap g_tap[level].g_link[link] from the first cycle it forces
  // that link's flit or response until it releases the force. The link's own credit checks
  // are off from then until its credits are home, which after a lost flit or credit takes
  // the watchdog or a resync. Every other link stays checked. Row 0 of the exemptions is
  // the ejection link, rows 1 to m the box-to-box links.
  bit   [    StageM:0][NumPorts-1:0] forced_flit  /* verilator public_flat_rw */ = '0;
  bit   [    StageM:0][NumPorts-1:0] forced_rsp  /* verilator public_flat_rw */ = '0;
  logic [    StageM:0][NumPorts-1:0] link_forced;
  logic [    StageM:0][NumPorts-1:0] link_exempt;
  logic [NumPorts-1:0]               inject_exempt;
  logic [NumBoxes-1:0]               stagem_in_path_last_q;
  logic [NumBoxes-1:0]               stage0_in_path_last_q;

  // Exemptions still open on a live link that nobody forces, read by the drain check
  logic [    StageM:0][NumPorts-1:0] link_unsettled  /* verilator public_flat_rd */;
  logic [NumPorts-1:0]               inject_unsettled  /* verilator public_flat_rd */;

  assign link_forced = forced_flit | forced_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stagem_in_path_last_q <= '0;
      stage0_in_path_last_q <= '0;
    end else begin
      stagem_in_path_last_q <= stagem_in_path;
      stage0_in_path_last_q <= stage0_in_path;
    end
  end

  function automatic int unsigned depth_of(input int unsigned vc);
    return (vc == VcData) ? DataFifoDepth : AckFifoDepth;
  endfunction

  function automatic int unsigned box_of(input int unsigned stage, input int unsigned label);
    int unsigned low_mask;
    if (stage == StageM) return label >> 1;
    low_mask = (1 << stage) - 1;
    return ((label >> (stage + 1)) << stage) | (label & low_mask);
  endfunction

  function automatic int unsigned side_of(input int unsigned stage, input int unsigned label);
    if (stage == StageM) return label & 1;
    return (label >> stage) & 1;
  endfunction

  function automatic logic flit_on(input uk_flit_t flit, input int unsigned vc);
    return flit.valid && (flit.vc == vc[0]);
  endfunction

  // BOX TO BOX LINKS
  // Every stage-i output link whose receiver is a box, while both ends are in the path:
  // sender credits + flit on the link + receiver FIFO + credit pulse = depth.
  for (genvar level = 1; level <= StageM; level++) begin : g_level
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      localparam int unsigned RecvBox = box_of(level - 1, label);
      localparam int unsigned RecvSide = side_of(level - 1, label);
      logic connected;
      logic event_seen;
      logic tainted_q;
      logic dead_q;
      logic resync_q;

      if (level == StageM) begin : g_mux
        assign connected = stagem_connect[label/2] && stagem_in_path[label/2];
      end else if (level == 1) begin : g_demux
        assign connected = stage0_connect[label/2] && stage0_in_path[label/2];
      end else begin : g_wire
        assign connected = 1'b1;
      end

      assign event_seen = box_in_parity_error[level-1][label] ||
          box_overflow[level-1][RecvBox][RecvSide] || box_out_watchdog[level][label];

      // Forced link exemption
      logic home;
      logic exempt_q;

      assign home = (box_out_credit[level][label] ==
                     {CreditWidth'(AckFifoDepth), CreditWidth'(DataFifoDepth)}) &&
          (box_in_count[level-1][label] == '0) && !link_flit[level][label].valid &&
          !box_in_flit[level-1][label].valid && (box_in_rsp[level-1][label].credit == '0) &&
          (box_out_rsp[level][label].credit == '0);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          exempt_q <= 1'b0;
        end else if (link_forced[level][label]) begin
          exempt_q <= 1'b1;
        end else if (home) begin
          exempt_q <= 1'b0;
        end
      end

      assign link_exempt[level][label] = link_forced[level][label] || exempt_q;
      assign link_unsettled[level][label] = exempt_q && !link_forced[level][label] && connected &&
          !box_in_dead[level-1][label] && !box_out_dead[level][label];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tainted_q <= 1'b0;
          dead_q    <= 1'b0;
          resync_q  <= 1'b0;
        end else begin
          dead_q   <= box_in_dead[level-1][label] || box_out_dead[level][label];
          resync_q <= box_out_resync[level][label];
          if (event_seen) begin
            tainted_q <= 1'b1;
          end else if ((box_out_credits_home[level][label] == '1) &&
                       (box_in_rsp[level-1][label].empty == '1) &&
                       !box_in_flit[level-1][label].valid &&
                       (box_in_rsp[level-1][label].credit == '0)) begin
            tainted_q <= 1'b0;
          end
        end
      end

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        localparam int unsigned Depth = depth_of(vc);
        int unsigned sender_credits;
        int unsigned receiver_count;
        int unsigned total;

        assign sender_credits = int'(box_out_credit[level][label][vc]);
        assign receiver_count = int'(box_in_count[level-1][label][vc]);
        assign total = sender_credits + receiver_count +
            int'(box_in_flit[level-1][label].valid && (box_in_flit[level-1][label].vc == vc[0])) +
            int'(box_in_rsp[level-1][label].credit[vc]);

        a_conserve :
        assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen || !credit_check_enable)
            (connected && !tainted_q && !event_seen && !dead_q && !resync_q &&
             !box_in_dead[level-1][label] && !box_out_dead[level][label] &&
             !box_out_resync[level][label] && !link_exempt[level][label]) |-> (total == Depth))
        else
          $error(
              "credit conservation broken on level %0d link %0d vc %0d: %0d",
              level,
              label,
              vc,
              total
          );
      end
    end
  end

  // INJECTION LINKS
  // The port's counter is hidden, so it is replaced by its ideal value, the depth less
  // the flits sent and plus the credits seen since the last resync.
  for (genvar port = 0; port < NumPorts; port++) begin : g_inject
    localparam int unsigned Box = port / 2;
    logic forced_now;
    logic home;
    logic exempt_q;

    // The level-m tap carries the injection link while the stage-m box is out of the
    // path. The cycle of a switch counts as out, because the tap changes meaning then.
    assign forced_now = link_forced[StageM][port] &&
        !(stagem_in_path[Box] && stagem_in_path_last_q[Box]);
    assign home = !tx_fabric_flit_i[port].valid && (fabric_tx_rsp_o[port].credit == '0) &&
        (stagem_in_path[Box] ?
         ((box_in_count[StageM][port] == '0) && !box_in_flit[StageM][port].valid &&
          (box_in_rsp[StageM][port].credit == '0)) :
         ((box_in_count[StageM-1][port] == '0) && !link_flit[StageM][port].valid &&
          !box_in_flit[StageM-1][port].valid && (box_in_rsp[StageM-1][port].credit == '0)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        exempt_q <= 1'b0;
      end else if (forced_now) begin
        exempt_q <= 1'b1;
      end else if (home) begin
        exempt_q <= 1'b0;
      end
    end

    assign inject_exempt[port] = forced_now || exempt_q;
    assign inject_unsettled[port] = exempt_q && !forced_now && stagem_connect[Box] &&
        (stagem_in_path[Box] || !box_in_dead[StageM-1][port]);

    // A dead level-m link behind a bypassed box is purged at the multiplexer, which
    // holds nothing and returns each flit's credit in the next cycle.
    logic purge;
    logic purge_q;
    logic mark_q;
    logic mark_rise;
    logic mark_rise_q;
    logic [NumVcs-1:0] sent_q;

    assign purge = box_in_dead[StageM-1][port] && !stagem_in_path[Box] && stagem_connect[Box];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        purge_q     <= 1'b0;
        mark_q      <= 1'b0;
        mark_rise_q <= 1'b0;
        sent_q      <= '0;
      end else begin
        purge_q     <= purge;
        mark_q      <= box_in_dead[StageM-1][port];
        mark_rise_q <= mark_rise;
        for (int vc = 0; vc < NumVcs; vc++) begin
          sent_q[vc] <= flit_on(tx_fabric_flit_i[port], vc);
        end
      end
    end

    a_inject_purge_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        (purge && purge_q) |-> ((fabric_tx_rsp_o[port].credit == sent_q) &&
        (fabric_tx_rsp_o[port].empty == '1) && (fabric_tx_rsp_o[port].blocked == '0)))
    else $error("injection link %0d: purged flit without its credit", port);

    a_inject_purge_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        (purge && !link_forced[StageM][port]) |-> !link_flit[StageM][port].valid)
    else $error("injection link %0d: flit passed onto its dead level-m link", port);

    // The stage m-1 input flushes what it held without credits when its mark rises, so
    // behind a bypassed box the port is in resync from the next cycle.
    assign mark_rise = box_in_dead[StageM-1][port] && !mark_q && !stagem_in_path[Box];

    a_inject_flush_resync :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        mark_rise_q |-> fabric_tx_resync_o[port])
    else $error("injection link %0d: not in resync after its level-m mark rose", port);

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      int   outstanding_q;
      int   held;
      logic resync_q;
      logic tainted_q;
      logic event_seen;
      logic clean;
      logic direct_dead_q;

      // A lost flit or credit leaves the port's counter short until its watchdog
      // reloads it, so after an error the comparison waits for an empty link.
      assign event_seen = stagem_in_path[Box] ?
          (box_in_parity_error[StageM][port] || box_overflow[StageM][Box][port%2]) :
          (box_in_parity_error[StageM-1][port] ||
           box_overflow[StageM-1][box_of(
          StageM-1, port
      )][side_of(
          StageM-1, port
      )]);
      assign clean = (held == 0) && !flit_on(tx_fabric_flit_i[port], vc);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          outstanding_q <= 0;
          resync_q      <= 1'b0;
          tainted_q     <= 1'b0;
          direct_dead_q <= 1'b0;
        end else begin
          resync_q      <= fabric_tx_resync_o[port];
          direct_dead_q <= box_in_dead[StageM-1][port];
          if (event_seen) begin
            tainted_q <= 1'b1;
          end else if (clean) begin
            tainted_q <= 1'b0;
          end
          if (fabric_tx_resync_o[port] || ((tainted_q || inject_exempt[port]) && clean)) begin
            outstanding_q <= 0;
          end else begin
            outstanding_q <= outstanding_q + int'(flit_on(tx_fabric_flit_i[port], vc)) -
                int'(fabric_tx_rsp_o[port].credit[vc]);
          end
        end
      end

      // Receiver holdings as seen from the port, through the multiplexer
      always_comb begin
        if (stagem_in_path[Box]) begin
          held = int'(box_in_count[StageM][port][vc]) + int'(fabric_tx_rsp_o[port].credit[vc]);
        end else begin
          held = int'(box_in_count[StageM-1][port][vc]) + int'(fabric_tx_rsp_o[port].credit[vc]);
        end
      end

      localparam int Depth = int'(depth_of(vc));
      logic sending;

      assign sending = tx_fabric_flit_i[port].valid && (tx_fabric_flit_i[port].vc == vc[0]);

      a_inject_depth :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen || !credit_check_enable)
          (!fabric_tx_resync_o[port] && !inject_exempt[port]) |->
          (outstanding_q + int'(sending) <= Depth))
      else $error("injection link %0d vc %0d sends beyond its credits", port, vc);

      // A level-m mark that rises or falls behind a bypassed box puts the port in resync
      // only from the next cycle, so the cycle of the change is exempt as well.
      a_inject_conserve :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen || !credit_check_enable)
          (stagem_connect[Box] && !fabric_tx_resync_o[port] && !resync_q && !tainted_q &&
           !event_seen && !inject_exempt[port] &&
           (stagem_in_path[Box] || (!box_in_dead[StageM-1][port] && !direct_dead_q) ||
            (purge && purge_q))) |->
          (outstanding_q == held))
      else
        $error(
            "injection link %0d vc %0d: %0d outstanding but %0d held", port, vc, outstanding_q, held
        );

      // Release from resync finds the receiver empty, so the full counter is true.
      a_inject_release :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen || !credit_check_enable)
          (resync_q && !fabric_tx_resync_o[port] && stagem_connect[Box] && !inject_exempt[port]) |->
          (held == 0))
      else $error("injection link %0d released from resync with %0d held", port, held);
    end
  end

  // EJECTION AND STAGE-1 LINKS
  // The port's FIFO is hidden, so a sender with every credit home must see it empty.
  for (genvar port = 0; port < NumPorts; port++) begin : g_eject
    localparam int unsigned Box = port / 2;
    logic forced_now;
    logic home;
    logic exempt_q;
    uk_link_rsp_t sender_rsp;
    logic [NumVcs-1:0][CreditWidth-1:0] sender_credit;

    // Behind a bypassed stage-0 box the level-1 tap feeds the ejection link.
    assign forced_now = link_forced[0][port] ||
        (link_forced[1][port] && !(stage0_in_path[Box] && stage0_in_path_last_q[Box]));
    assign sender_rsp = stage0_in_path[Box] ? box_out_rsp[0][port] : box_out_rsp[1][port];
    assign sender_credit = stage0_in_path[Box] ? box_out_credit[0][port] : box_out_credit[1][port];
    assign home = (sender_credit == {CreditWidth'(AckFifoDepth), CreditWidth'(DataFifoDepth)}) &&
        (sender_rsp.credit == '0) && (rx_fabric_rsp_i[port].empty == '1) &&
        (rx_fabric_rsp_i[port].credit == '0) && !link_flit[0][port].valid &&
        (stage0_in_path[Box] || !link_flit[1][port].valid);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        exempt_q <= 1'b0;
      end else if (forced_now) begin
        exempt_q <= 1'b1;
      end else if (home) begin
        exempt_q <= 1'b0;
      end
    end

    assign link_exempt[0][port] = forced_now || exempt_q;
    assign link_unsettled[0][port] = exempt_q && !forced_now && stage0_connect[Box];

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      logic sender_home;
      logic resync_past_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          resync_past_q <= 1'b0;
        end else begin
          resync_past_q <= box_out_resync[0][port] || box_out_resync[1][port];
        end
      end

      assign sender_home = stage0_in_path[Box] ? box_out_credits_home[0][port][vc] :
          box_out_credits_home[1][port][vc];

      a_eject_home :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen || !credit_check_enable)
          (stage0_connect[Box] && sender_home && !box_out_resync[0][port] &&
           !box_out_resync[1][port] && !resync_past_q && !link_exempt[0][port]) |->
          rx_fabric_rsp_i[port].empty[vc])
      else $error("ejection link %0d vc %0d: credits home while the port holds flits", port, vc);
    end
  end

  // PORT LINK EVENTS
  // The injection link has no sender check in the fabric and the ejection link no
  // receiver check. A receiver event on the injection link needs a flit two cycles
  // before, one cycle in the box and one in the output register, at the stage-m box input
  // or on the level-m link that a bypass feeds from the injection link.
  for (genvar port = 0; port < NumPorts; port++) begin : g_port_event
    logic inject_flit_q;
    logic inject_flit_past_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inject_flit_q      <= 1'b0;
        inject_flit_past_q <= 1'b0;
      end else begin
        inject_flit_q      <= box_in_flit[StageM][port].valid || link_flit[StageM][port].valid;
        inject_flit_past_q <= inject_flit_q;
      end
    end

    a_inject_event_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        !fabric_fault_inject_event_o[port].watchdog)
    else $error("watchdog reported on injection link %0d by the fabric", port);

    a_inject_event_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        (fabric_fault_inject_event_o[port] != '0) |-> inject_flit_past_q)
    else $error("injection link %0d event without a flit on the link", port);

    a_eject_event_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        !fabric_fault_eject_event_o[port].parity && !fabric_fault_eject_event_o[port].misroute &&
        !fabric_fault_eject_event_o[port].overflow)
    else $error("receiver event reported on ejection link %0d by the fabric", port);
  end

  // PARTITION ISOLATION
  // A head leaving a forced stage-i box keeps bit i of its link equal to its source bit,
  // which is the label bit it arrived on.
  for (genvar level = 1; level < StageM; level++) begin : g_isolate
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      localparam int unsigned Box = box_of(level, label);
      uk_header_t header;
      assign header = uk_header_t'(box_out_flit[level][label].data);

      a_no_crossing :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          (part_fabric_forced_i[level][Box] && box_out_flit[level][label].valid &&
           box_out_flit[level][label].head) |-> (header.source[level] == 1'((label >> level) & 1)))
      else
        $error(
            "head from source %0d crossed forced box at stage %0d onto link %0d",
            header.source,
            level,
            label
        );
    end
  end

  // PREVIOUS-GENERATION PRESENCE
  // A previous-generation head on the injection link is reported in the next two cycles,
  // one on any other link two cycles later, and one in a box FIFO (reported by the box a
  // cycle late) in the cycle after the box reports it.
  for (genvar label = 0; label < NumPorts; label++) begin : g_stale
    logic [StageM:0] link_held;
    logic            inject_held;
    logic            fifo_held;
    logic            inject_q;
    logic            inject_past_q;
    logic            link_q;
    logic            link_past_q;
    logic            fifo_q;

    for (genvar level = 0; level <= StageM; level++) begin : g_level
      assign link_held[level] = link_flit[level][label].valid && link_flit[level][label].head &&
          (link_flit[level][label].data[GenWidth-1:0] ==
           GenWidth'(fault_fabric_gen_i[label] - 1));
      end
    assign inject_held = tx_fabric_flit_i[label].valid && tx_fabric_flit_i[label].head &&
        (tx_fabric_flit_i[label].data[GenWidth-1:0] == GenWidth'(fault_fabric_gen_i[label] - 1));

    always_comb begin
      fifo_held = 1'b0;
      for (int level = 0; level <= StageM; level++) begin
        fifo_held |= box_in_stale[level][label];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inject_q      <= 1'b0;
        inject_past_q <= 1'b0;
        link_q        <= 1'b0;
        link_past_q   <= 1'b0;
        fifo_q        <= 1'b0;
      end else begin
        inject_q      <= inject_held;
        inject_past_q <= inject_q;
        link_q        <= |link_held;
        link_past_q   <= link_q;
        fifo_q        <= fifo_held;
      end
    end

    a_stale_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        (inject_q || inject_past_q || link_past_q || fifo_q) |-> fabric_fault_stale_o[label])
    else $error("previous-generation head for label %0d not reported", label);
  end

  // LINK SWITCHING
  // Switch done means every box is settled where the fabric's own inputs ask for in that
  // cycle, except a healthy stage-m box whose enable is low, which may still be leaving.
  // The fault manager is one register stage ahead of those inputs and relies on this.
  logic [NumBoxes-1:0] stagem_settled_at_target;
  logic [NumBoxes-1:0] stage0_settled_at_target;

  for (genvar box = 0; box < NumBoxes; box++) begin : g_done
    assign stagem_settled_at_target[box] = stagem_connect[box] &&
        (fabric_tx_hold_o[2*box] == '0) && (fabric_tx_hold_o[2*box+1] == '0) &&
        (fault_fabric_stagem_enable_i[box] ? stagem_in_path[box] :
         (!fault_fabric_stagem_fault_i[box] || !stagem_in_path[box]));
    assign stage0_settled_at_target[box] = stage0_connect[box] &&
        (box_out_hold[1][2*box] == '0) && (box_out_hold[1][2*box+1] == '0) &&
        (stage0_in_path[box] == !fault_fabric_stage0_bypass_i[box]);
  end

  // Switch done is registered, so it describes the previous cycle.
  logic switch_done_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_done_due_q <= 1'b0;
    end else begin
      switch_done_due_q <= ((stagem_settled_at_target | (~fault_fabric_stagem_enable_i &
          ~fault_fabric_stagem_fault_i)) == '1) && (stage0_settled_at_target == '1);
    end
  end

  a_switch_done_targets :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
      fabric_fault_switch_done_o |-> switch_done_due_q)
  else $error("switch done while a box differed from its target");

  for (genvar box = 0; box < NumBoxes; box++) begin : g_switch
    logic [1:0][NumVcs-1:0] inject_open_q;
    logic [1:0] stagem_aborted_q;
    logic [1:0] stage0_aborted_q;
    logic stagem_cut_q;  // the box left the path as faulty and is not yet reconnected
    logic stagem_leave_drained;
    logic stagem_leave_cut;

    logic stagem_in_path_q;
    logic stagem_connect_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stagem_in_path_q <= 1'b0;
        stagem_connect_q <= 1'b1;
      end else begin
        stagem_in_path_q <= stagem_in_path[box];
        stagem_connect_q <= stagem_connect[box];
      end
    end

    // A drained leave cuts the links for one cycle with the box still in the path, a
    // faulty one cuts them in the same cycle as it leaves.
    assign stagem_leave_drained = stagem_in_path_q && !stagem_in_path[box] &&
        !stagem_connect_q && stagem_connect[box];
    assign stagem_leave_cut = stagem_in_path_q && !stagem_in_path[box] &&
        stagem_connect_q && !stagem_connect[box];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stagem_cut_q <= 1'b0;
      end else if (stagem_leave_cut) begin
        stagem_cut_q <= 1'b1;
      end else if (stagem_connect[box]) begin
        stagem_cut_q <= 1'b0;
      end
    end

    // A port commits a head to the exchange path only while the box is enabled and
    // reported active, so the box must still be in the path in the next cycle.
    a_stagem_active_stays :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        (fabric_all_stagem_active_o[box] && fault_fabric_stagem_enable_i[box]) |=>
        stagem_in_path[box])
    else $error("stage-m box %0d reported active and enabled, then left the path", box);

    // Ports read the flag through a register stage, beside the enable of the current
    // cycle. A box whose flag was high in the previous cycle and whose enable is high now
    // must still be in the path in the next cycle, and a flag is never high for a box
    // that is out.
    logic stagem_active_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stagem_active_q <= 1'b0;
      end else begin
        stagem_active_q <= fabric_all_stagem_active_o[box];
      end
    end

    a_stagem_flag_pair_stays :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        (stagem_active_q && fault_fabric_stagem_enable_i[box]) |=> stagem_in_path[box])
    else $error("stage-m box %0d left the path with its flag of the last cycle and its enable high",
                box);

    a_stagem_flag_in_path :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        fabric_all_stagem_active_o[box] |-> stagem_in_path[box])
    else $error("stage-m box %0d reported active while out of the path", box);

    // The port's resync is registered from next states and must equal the sequencer's
    // resync, or the return from a dead level-m link or the flush behind it of the same
    // cycle.
    for (genvar side = 0; side < 2; side++) begin : g_resync
      a_inject_resync_register :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          fabric_tx_resync_o[2*box+side] == (stagem_resync[box] ||
          ((revive_resync[StageM][2*box+side] || flush_resync[2*box+side]) &&
           !stagem_in_path[box])))
      else $error("port %0d resync differs from its sources", 2 * box + side);
    end

    a_stagem_cut_faulty :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        stagem_leave_cut |-> $past(fault_fabric_stagem_fault_i[box]))
    else $error("healthy stage-m box %0d cut out of the path", box);

    a_stagem_drained_healthy :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        stagem_leave_drained |-> !$past(fault_fabric_stagem_fault_i[box], 2))
    else $error("faulty stage-m box %0d drained out of the path", box);

    a_stagem_abort_cut :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        (stagem_abort[box] != '0) |-> (stagem_cut_q && !stagem_connect[box]))
    else $error("aborted tail from stage-m box %0d without a cut", box);

    for (genvar side = 0; side < 2; side++) begin : g_side
      localparam int unsigned Port = 2 * box + side;
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            inject_open_q[side][vc] <= 1'b0;
          end else if (flit_on(tx_fabric_flit_i[Port], vc)) begin
            inject_open_q[side][vc] <= !tx_fabric_flit_i[Port].tail &&
                (tx_fabric_flit_i[Port].head || inject_open_q[side][vc]);
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stagem_aborted_q[side] <= 1'b0;
          stage0_aborted_q[side] <= 1'b0;
        end else begin
          if (!stagem_connect[box] && link_flit[StageM][Port].valid &&
              link_flit[StageM][Port].tail && link_flit[StageM][Port].poison) begin
            stagem_aborted_q[side] <= 1'b1;
          end else if (stagem_connect[box]) begin
            stagem_aborted_q[side] <= 1'b0;
          end
          if (!stage0_connect[box] && link_flit[0][Port].valid && link_flit[0][Port].tail &&
              link_flit[0][Port].poison) begin
            stage0_aborted_q[side] <= 1'b1;
          end else if (stage0_connect[box]) begin
            stage0_aborted_q[side] <= 1'b0;
          end
        end
      end

      // A box entering the path takes over only at worm boundaries.
      a_stagem_boundary :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) ($rose(
          stagem_in_path[box]
      ) && $past(
          rst_ni
      )) |-> (inject_open_q[side] == '0))
      else $error("stage-m box %0d switched in while port %0d was inside a worm", box, Port);

      a_stage0_boundary :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) ($rose(
          stage0_in_path[box]
      ) && $past(
          rst_ni
      )) |-> (box_out_worm_open[1][Port] == '0))
      else $error("stage-0 box %0d switched in inside a worm on link %0d", box, Port);

      // A box leaving the path is dead, so each receiver it fed gets an aborted tail
      // before the new sender is connected.
      a_stagem_abort :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) ($rose(
          stagem_connect[box]
      ) && !stagem_in_path[box] && stagem_cut_q) |-> stagem_aborted_q[side])
      else $error("stage-m box %0d bypassed without an aborted tail on link %0d", box, Port);

      // The acknowledgment VC is held only with the data VC, and a drained switch holds
      // it only once the data VC is outside a worm.
      logic inject_ack_hold_q;
      logic stage1_ack_hold_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inject_ack_hold_q <= 1'b0;
          stage1_ack_hold_q <= 1'b0;
        end else begin
          inject_ack_hold_q <= fabric_tx_hold_o[Port][VcAck];
          stage1_ack_hold_q <= box_out_hold[1][Port][VcAck];
        end
      end

      a_inject_ack_hold :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          fabric_tx_hold_o[Port][VcAck] |-> fabric_tx_hold_o[Port][VcData])
      else $error("port %0d held on acknowledgments alone", Port);

      a_inject_ack_hold_drained :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          (fabric_tx_hold_o[Port][VcAck] && !inject_ack_hold_q && !fabric_tx_resync_o[Port]) |->
          !inject_open_q[side][VcData])
      else $error("port %0d acknowledgments held inside a data worm", Port);

      a_stage1_ack_hold_drained :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          (box_out_hold[1][Port][VcAck] && !stage1_ack_hold_q && !box_out_resync[1][Port]) |->
          (box_out_hold[1][Port][VcData] && !box_out_worm_open[1][Port][VcData]))
      else $error("stage-1 link %0d acknowledgments held inside a data worm", Port);

      // A healthy box leaves the path only at a worm boundary on both sides.
      logic [NumVcs-1:0] out_open_last_q;
      logic [NumVcs-1:0] out_open_past_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          out_open_last_q <= '0;
          out_open_past_q <= '0;
        end else begin
          out_open_last_q <= box_out_worm_open[StageM][Port];
          out_open_past_q <= out_open_last_q;
        end
      end

      a_stagem_leave_boundary :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          stagem_leave_drained |-> ((inject_open_q[side] == '0) && (out_open_past_q == '0)))
      else $error("stage-m box %0d switched out inside a worm on port %0d", box, Port);

      // The decision to leave is taken two cycles before the box is out. The exchange
      // flag must read low then and in the cycle before, with the enable low since at
      // least two cycles before the decision.
      a_stagem_leave_exchange :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
          stagem_leave_drained |-> (!$past(tx_fabric_exchange_i[Port], 2) &&
          !$past(tx_fabric_exchange_i[Port], 3) && !$past(fault_fabric_stagem_enable_i[box], 2) &&
          !$past(fault_fabric_stagem_enable_i[box], 3) &&
          !$past(fault_fabric_stagem_enable_i[box], 4)))
      else $error("stage-m box %0d left while port %0d had an exchange head committed", box, Port);

      a_stage0_abort :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) ($rose(
          stage0_connect[box]
      ) && !stage0_in_path[box]) |-> stage0_aborted_q[side])
      else $error("stage-0 box %0d bypassed without an aborted tail on link %0d", box, Port);
    end

    // Nothing but the aborted tails reaches a receiver while its link is cut.
    a_stagem_cut :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        !stagem_connect[box] |-> (stagem_abort[box] == '0 ? (!link_flit[StageM][2*box].valid &&
        !link_flit[StageM][2*box+1].valid) : 1'b1))
    else $error("flit on a cut stage-m link of box %0d", box);
  end

endmodule

bind uk_fabric uk_fabric_chk u_fabric_chk (.*);
