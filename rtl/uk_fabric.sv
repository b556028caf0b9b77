// Extra Stage Cube fabric: the box stages, stage-m and stage-0 bypass, link switching.
module uk_fabric
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned LimitBoxes = (NumBoxes < 16) ? NumBoxes : 16,  // boxes per limit copy
    localparam int unsigned LimitCopies = NumBoxes / LimitBoxes
) (
    input logic clk_i,
    input logic rst_ni,

    // INJECTION AND EJECTION LINKS
    input  uk_flit_t     [NumPorts-1:0]             tx_fabric_flit_i,
    input  logic         [NumPorts-1:0]             tx_fabric_exchange_i,  // head on exchange path
    output uk_link_rsp_t [NumPorts-1:0]             fabric_tx_rsp_o,
    output logic         [NumPorts-1:0][NumVcs-1:0] fabric_tx_hold_o,
    output logic         [NumPorts-1:0]             fabric_tx_resync_o,
    output uk_flit_t     [NumPorts-1:0]             fabric_rx_flit_o,
    input  uk_link_rsp_t [NumPorts-1:0]             rx_fabric_rsp_i,

    // CONFIGURATION
    // Stage-m and stage-0 entries of the forced bits and level-0 dead bits are unused
    // because those boxes are never forced and level-0 links carry no label.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    LogPorts:0][NumBoxes-1:0] part_fabric_forced_i,
    input  logic [  NumBoxes-1:0]               fault_fabric_stagem_enable_i,
    input  logic [  NumBoxes-1:0]               fault_fabric_stage0_bypass_i,
    input  logic [    LogPorts:0][NumPorts-1:0] fault_fabric_dead_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  NumBoxes-1:0]               fault_fabric_stagem_fault_i,
    input  logic [  NumPorts-1:0][GenWidth-1:0] fault_fabric_gen_i,
    output logic [  NumPorts-1:0]               fabric_fault_stale_o,
    output logic [  NumBoxes-1:0]               fabric_all_stagem_active_o,
    output logic [  NumBoxes-1:0]               fabric_all_stage0_active_o,
    output logic                                fabric_fault_switch_done_o,
    input  logic [    LogPorts:0][LimitCopies-1:0][TimerWidth-1:0] csr_fabric_watchdog_limit_i,

    // EVENTS
    output uk_link_event_t [  LogPorts:0][NumPorts-1:0]      fabric_fault_event_o,
    output uk_link_event_t [NumPorts-1:0]                    fabric_fault_inject_event_o,
    output uk_link_event_t [NumPorts-1:0]                    fabric_fault_eject_event_o,
    output logic           [  LogPorts:0][NumBoxes-1:0][1:0] fabric_csr_firewall_o,
    output logic           [  LogPorts:0][NumBoxes-1:0][1:0] fabric_csr_overflow_o,

    // DRAIN AND MULTICAST PRESENCE
    input  logic [AddrWidth-1:0] part_fabric_region_base_i,
    input  logic [AddrWidth-1:0] part_fabric_region_mask_i,
    output logic                 fabric_part_drained_o,
    output logic [ NumPorts-1:0] fabric_part_mcast_present_o
);

  localparam int unsigned StageM = LogPorts;
  localparam int unsigned FifoCountWidth = $clog2(DataFifoDepth + 1);
  localparam logic [NumVcs-1:0][CreditWidth-1:0] CreditsFull = {
    CreditWidth'(AckFifoDepth), CreditWidth'(DataFifoDepth)
  };
  localparam uk_flit_t IdleFlit = '0;
  localparam uk_link_rsp_t IdleRsp = '{credit: '0, empty: '1, blocked: '0};
  localparam uk_flit_t AbortFlit = make_flit(1'(VcData), 1'b0, 1'b1, 1'b1, '0);

  // Label carried by input or output `side` of box `box` at stage `stage`
  function automatic int unsigned box_label(int unsigned stage, int unsigned box,
                                            int unsigned side);
    int unsigned low_mask;
    if (stage == StageM) begin
      return (box << 1) | side;
    end
    low_mask = (1 << stage) - 1;
    return ((box >> stage) << (stage + 1)) | (side << stage) | (box & low_mask);
  endfunction

  // LINKS
  // link_flit[i][j] is stage-i output link j as its receiver sees it, and link_rsp[i][j]
  // is that link's response as its sender sees it. Level m is the stage-m multiplexer
  // output and level 0 the ejection link. Levels 0 and 1 feed each other through the
  // stage-0 demultiplexer, which Verilator reports as a loop over the whole array although
  // no bit depends on itself.
  /* verilator lint_off UNOPTFLAT */
  uk_flit_t link_flit[LogPorts+1][NumPorts];
  uk_link_rsp_t link_rsp[LogPorts+1][NumPorts];
  uk_flit_t link_flit_driven[LogPorts+1][NumPorts];
  uk_link_rsp_t link_rsp_driven[LogPorts+1][NumPorts];
  /* verilator lint_on UNOPTFLAT */

  // Each link passes through a signal of its own, which the testbench forces to inject
  // faults. A simulator that can force a whole array recomputes all of it after every
  // write, so the arrays are not forced.
  for (genvar level = 0; level <= LogPorts; level++) begin : g_tap
    for (genvar link = 0; link < NumPorts; link++) begin : g_link
      uk_flit_t     tap_flit;
      uk_link_rsp_t tap_rsp;

      assign tap_flit = link_flit_driven[level][link];
      assign tap_rsp = link_rsp_driven[level][link];
      assign link_flit[level][link] = tap_flit;
      assign link_rsp[level][link] = tap_rsp;
    end
  end

  // BOX PORTS BY STAGE AND LABEL
  uk_flit_t box_in_flit[LogPorts+1][NumPorts];
  uk_link_rsp_t box_in_rsp[LogPorts+1][NumPorts];
  uk_flit_t box_out_flit[LogPorts+1][NumPorts];
  uk_link_rsp_t box_out_rsp[LogPorts+1][NumPorts];
  logic box_in_dead[LogPorts+1][NumPorts];
  logic box_out_dead[LogPorts+1][NumPorts];
  logic [NumVcs-1:0] box_out_hold[LogPorts+1][NumPorts];
  logic box_out_resync[LogPorts+1][NumPorts];
  logic box_in_parity_error[LogPorts+1][NumPorts];
  logic box_in_misroute[LogPorts+1][NumPorts];
  logic box_in_overflow[LogPorts+1][NumPorts];
  logic box_out_watchdog[LogPorts+1][NumPorts];
  logic [NumVcs-1:0] box_out_worm_open[LogPorts+1][NumPorts];
  logic [NumVcs-1:0] box_out_credits_home[LogPorts+1][NumPorts];
  logic box_in_mcast_present[LogPorts+1][NumPorts];
  logic box_in_stale[LogPorts+1][NumPorts];
  logic [NumVcs-1:0][FifoCountWidth-1:0] box_in_count[LogPorts+1][NumPorts];
  logic [NumVcs-1:0][CreditWidth-1:0] box_out_credit[LogPorts+1][NumPorts];

  logic [LogPorts:0][NumBoxes-1:0][1:0] box_firewall_drop;
  logic [LogPorts:0][NumBoxes-1:0][1:0] box_overflow;

  // BYPASS STATE PER BOX
  logic [NumBoxes-1:0] stagem_in_path;
  logic [NumBoxes-1:0] stagem_active;
  logic [NumBoxes-1:0] stagem_connect;
  logic [NumBoxes-1:0][NumVcs-1:0] stagem_hold;
  // The port's resync register replaces this signal, which only the bound checker reads.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBoxes-1:0] stagem_resync;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumBoxes-1:0] stagem_box_resync;
  logic [NumBoxes-1:0][1:0] stagem_abort;
  logic [NumBoxes-1:0] stagem_settled;
  logic [NumBoxes-1:0] stage0_in_path;
  logic [NumBoxes-1:0] stage0_active;
  logic [NumBoxes-1:0] stage0_connect;
  logic [NumBoxes-1:0][NumVcs-1:0] stage0_hold;
  logic [NumBoxes-1:0] stage0_resync;
  logic [NumBoxes-1:0] stage0_box_resync;
  logic [NumBoxes-1:0][1:0] stage0_abort;
  logic [NumBoxes-1:0] stage0_settled;

  // BOXES
  for (genvar stage = 0; stage <= StageM; stage++) begin : g_stage
    for (genvar box = 0; box < NumBoxes; box++) begin : g_box
      uk_flit_t     [1:0]             in_flit;
      uk_link_rsp_t [1:0]             in_rsp;
      uk_flit_t     [1:0]             out_flit;
      uk_link_rsp_t [1:0]             out_rsp;
      logic         [1:0]             in_dead;
      logic         [1:0]             out_dead;
      logic         [1:0][NumVcs-1:0] out_hold;
      logic         [1:0]             out_resync;
      logic         [1:0]             in_parity_error;
      logic         [1:0]             in_misroute;
      logic         [1:0]             in_overflow;
      logic         [1:0]             in_firewall_drop;
      logic         [1:0]             out_watchdog;
      logic         [1:0][NumVcs-1:0] out_worm_open;
      logic         [1:0][NumVcs-1:0] out_credits_home;
      logic         [1:0]             in_mcast_present;
      logic         [1:0][GenWidth-1:0] in_gen;
      logic         [1:0]             in_stale;
      logic         [1:0][NumVcs-1:0][FifoCountWidth-1:0] in_fifo_count;
      logic         [1:0][NumVcs-1:0][CreditWidth-1:0] out_credit_count;
      logic                           forced;

      for (genvar side = 0; side < 2; side++) begin : g_side
        localparam int unsigned Label = box_label(stage, box, side);

        assign in_flit[side]                      = box_in_flit[stage][Label];
        assign out_rsp[side]                      = box_out_rsp[stage][Label];
        assign in_dead[side]                      = box_in_dead[stage][Label];
        assign out_dead[side]                     = box_out_dead[stage][Label];
        assign out_hold[side]                     = box_out_hold[stage][Label];
        assign out_resync[side]                   = box_out_resync[stage][Label];
        assign in_gen[side]                       = fault_fabric_gen_i[Label];

        assign box_in_rsp[stage][Label]           = in_rsp[side];
        assign box_out_flit[stage][Label]         = out_flit[side];
        assign box_in_parity_error[stage][Label]  = in_parity_error[side];
        assign box_in_misroute[stage][Label]      = in_misroute[side];
        assign box_in_overflow[stage][Label]      = in_overflow[side];
        assign box_out_watchdog[stage][Label]     = out_watchdog[side];
        assign box_out_worm_open[stage][Label]    = out_worm_open[side];
        assign box_out_credits_home[stage][Label] = out_credits_home[side];
        assign box_in_mcast_present[stage][Label] = in_mcast_present[side];
        assign box_in_stale[stage][Label]         = in_stale[side];
        assign box_in_count[stage][Label]         = in_fifo_count[side];
        assign box_out_credit[stage][Label]       = out_credit_count[side];
      end

      // Stages m and 0 join partitions only through bit 0, which is never fixed.
      if (stage > 0 && stage < StageM) begin : g_forced
        assign forced = part_fabric_forced_i[stage][box];
      end else begin : g_free
        assign forced = 1'b0;
      end

      assign box_firewall_drop[stage][box] = in_firewall_drop;
      assign box_overflow[stage][box]      = in_overflow;

      uk_box u_box (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .stage_i           (StageWidth'(stage)),
          .box_index_i       (AddrWidth'(box)),
          .in_flit_i         (in_flit),
          .in_rsp_o          (in_rsp),
          .out_flit_o        (out_flit),
          .out_rsp_i         (out_rsp),
          .forced_i          (forced),
          .in_dead_i         (in_dead),
          .out_dead_i        (out_dead),
          .out_hold_i        (out_hold),
          .out_resync_i      (out_resync),
          .watchdog_limit_i  (csr_fabric_watchdog_limit_i[stage][box/LimitBoxes]),
          .in_gen_i          (in_gen),
          .in_parity_error_o (in_parity_error),
          .in_misroute_o     (in_misroute),
          .in_overflow_o     (in_overflow),
          .in_firewall_drop_o(in_firewall_drop),
          .out_watchdog_o    (out_watchdog),
          .out_worm_open_o   (out_worm_open),
          .out_credits_home_o(out_credits_home),
          .in_mcast_present_o(in_mcast_present),
          .in_stale_o        (in_stale),
          .in_fifo_count_o   (in_fifo_count),
          .out_credit_count_o(out_credit_count)
      );
    end
  end

  // INJECTION LINK WORM TRACKING
  // The port's sender hides its counters, so the fabric follows worms and multicast
  // worms on the injection links itself.
  logic [NumPorts-1:0][NumVcs-1:0] inject_worm_open_q;
  logic [NumPorts-1:0]             inject_mcast_open_q;
  logic [NumPorts-1:0]             inject_mcast_flit;

  for (genvar port = 0; port < NumPorts; port++) begin : g_inject
    // Only framing, the packet type and the broadcast mask are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    uk_flit_t   flit;
    uk_header_t header;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       mcast_head;

    assign flit = tx_fabric_flit_i[port];
    assign header = uk_header_t'(flit.data);
    assign mcast_head = flit.valid && flit.head && (flit.vc == 1'(VcData)) &&
        (header.pkt_type == PKT_DATA) && (header.bcast != '0);
    assign inject_mcast_flit[port] = mcast_head ||
        (flit.valid && (flit.vc == 1'(VcData)) && inject_mcast_open_q[port]);

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inject_worm_open_q[port][vc] <= 1'b0;
        end else if (flit.valid && (flit.vc == vc[0])) begin
          inject_worm_open_q[port][vc] <= flit.tail ? 1'b0 :
              (flit.head ? 1'b1 : inject_worm_open_q[port][vc]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inject_mcast_open_q[port] <= 1'b0;
      end else if (flit.valid && (flit.vc == 1'(VcData))) begin
        inject_mcast_open_q[port] <= flit.tail ? 1'b0 :
            (flit.head ? mcast_head : inject_mcast_open_q[port]);
      end
    end
  end

  // LINKS RETURNING FROM DEAD
  // A dead receiver flushes its FIFOs without credits and the purging sender may still
  // put an aborted tail on the link, so the sender's counters are wrong when the mark
  // clears. The sender is kept in resync until its receiver has been empty with the link
  // idle for two cycles, and then starts full.
  logic [StageM:1][NumPorts-1:0] revive_resync;

  logic [StageM:1][NumPorts-1:0] revive_resync_next;

  for (genvar level = 1; level <= StageM; level++) begin : g_revive
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      logic dead_q;
      logic revive_q;
      logic revive_d;
      logic quiet_now;
      logic quiet_q;

      assign quiet_now = (link_rsp[level][label].empty == '1) && !link_flit[level][label].valid;

      always_comb begin
        revive_d = revive_q;
        if (dead_q && !fault_fabric_dead_i[level][label]) begin
          revive_d = 1'b1;
        end else if (quiet_now && quiet_q) begin
          revive_d = 1'b0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          dead_q   <= 1'b0;
          revive_q <= 1'b0;
          quiet_q  <= 1'b0;
        end else begin
          dead_q   <= fault_fabric_dead_i[level][label];
          quiet_q  <= quiet_now;
          revive_q <= revive_d;
        end
      end

      assign revive_resync[level][label] = revive_q;
      assign revive_resync_next[level][label] = revive_d;
    end
  end

  // STAGE-M LEAVE TARGET
  // A healthy stage-m box whose enable fell stays in the path while either port has a
  // head committed to the exchange path. The port sees the enable fall in the same cycle
  // as the fabric and may have committed such a head in the cycle before, so its flag
  // counts only from the second cycle after the fall. A flag that rises again before the
  // switch makes the sequencer revert, with nothing switched.
  logic [NumBoxes-1:0] stagem_enable_q;
  logic [NumBoxes-1:0] stagem_enable_past_q;
  logic [NumPorts-1:0] exchange_q;
  logic [NumBoxes-1:0] stagem_leave_clear;
  logic [NumBoxes-1:0] stagem_target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stagem_enable_q      <= '1;
      stagem_enable_past_q <= '1;
      exchange_q           <= '1;
    end else begin
      stagem_enable_q      <= fault_fabric_stagem_enable_i;
      stagem_enable_past_q <= stagem_enable_q;
      exchange_q           <= tx_fabric_exchange_i;
    end
  end

  for (genvar box = 0; box < NumBoxes; box++) begin : g_stagem_target
    assign stagem_leave_clear[box] = !fault_fabric_stagem_enable_i[box] &&
        !stagem_enable_q[box] && !stagem_enable_past_q[box] &&
        (tx_fabric_exchange_i[2*box+:2] == '0) && (exchange_q[2*box+:2] == '0);
    assign stagem_target[box] = fault_fabric_stagem_enable_i[box] ||
        (stagem_in_path[box] && !fault_fabric_stagem_fault_i[box] && !stagem_leave_clear[box]);
  end

  // STAGE-M MULTIPLEXERS
  // The port's resync is rebuilt from the next states of the sequencer, the dead-link
  // return and the flush, so it leaves the fabric from a register with the timing of
  // those registers.
  logic [NumBoxes-1:0]             stagem_in_path_next;
  logic [NumBoxes-1:0]             stagem_resync_next;
  logic [NumPorts-1:0]             inject_resync_q;

  // Dead level-m link behind a bypassed box
  logic [NumPorts-1:0]             inject_purge;
  logic [NumPorts-1:0][NumVcs-1:0] purge_credit_q;
  // Only the bound checker reads the flush state, which the port's resync register holds.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPorts-1:0]             flush_resync;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar box = 0; box < NumBoxes; box++) begin : g_stagem
    logic [1:0][NumVcs-1:0] upstream_drained;
    logic [1:0]             box_quiet;
    logic [1:0]             downstream_quiet;
    logic [1:0]             downstream_data_idle;

    for (genvar side = 0; side < 2; side++) begin : g_side
      localparam int unsigned Port = 2 * box + side;

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        // A box leaving the path also needs its own output worm closed and sent.
        assign upstream_drained[side][vc] = !inject_worm_open_q[Port][vc] &&
            !(tx_fabric_flit_i[Port].valid && (tx_fabric_flit_i[Port].vc == vc[0])) &&
            fabric_tx_rsp_o[Port].empty[vc] && !fabric_tx_rsp_o[Port].credit[vc] &&
            !box_out_worm_open[StageM][Port][vc] &&
            !(box_out_flit[StageM][Port].valid && (box_out_flit[StageM][Port].vc == vc[0]));
      end

      assign box_quiet[side] = (box_in_rsp[StageM][Port].empty == '1) &&
          !box_in_flit[StageM][Port].valid;
      assign downstream_quiet[side] = (link_rsp[StageM][Port].empty == '1) &&
          !link_flit[StageM][Port].valid;
      assign downstream_data_idle[side] = link_rsp[StageM][Port].empty[VcData] &&
          !link_flit[StageM][Port].valid;

      // Purge
      // Behind a bypassed box the port is the sender of a dead level-m link. It purges as
      // a box output would: each flit is dropped here and its credit returned a cycle
      // later, so a worm ends and the port's watchdog stays quiet.
      assign inject_purge[Port] = fault_fabric_dead_i[StageM][Port] && !stagem_in_path[box];

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_purge_vc
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            purge_credit_q[Port][vc] <= 1'b0;
          end else begin
            purge_credit_q[Port][vc] <= inject_purge[Port] && stagem_connect[box] &&
                tx_fabric_flit_i[Port].valid && (tx_fabric_flit_i[Port].vc == vc[0]);
          end
        end
      end

      // Flush
      // The stage m-1 input drops what it holds without credits when its mark rises, or
      // when the box leaves with the mark set. The port is kept in resync from the next
      // cycle until that input has been empty with both links idle for two cycles.
      logic mark_q;
      logic flush_q;
      logic flush_d;
      logic flush_quiet_now;
      logic flush_quiet_q;

      assign flush_quiet_now = (box_in_count[StageM-1][Port] == '0) &&
          !link_flit[StageM][Port].valid && !tx_fabric_flit_i[Port].valid;

      always_comb begin
        flush_d = flush_q;
        if (stagem_in_path_next[box]) begin
          flush_d = 1'b0;
        end else if (fault_fabric_dead_i[StageM][Port] && (!mark_q || stagem_in_path[box])) begin
          flush_d = 1'b1;
        end else if (flush_quiet_now && flush_quiet_q) begin
          flush_d = 1'b0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          mark_q        <= 1'b0;
          flush_q       <= 1'b0;
          flush_quiet_q <= 1'b0;
        end else begin
          mark_q        <= fault_fabric_dead_i[StageM][Port];
          flush_q       <= flush_d;
          flush_quiet_q <= flush_quiet_now;
        end
      end

      assign flush_resync[Port] = flush_q;

      // Forward
      assign box_in_flit[StageM][Port] = (stagem_connect[box] && stagem_in_path[box]) ?
          tx_fabric_flit_i[Port] : IdleFlit;
      always_comb begin
        if (stagem_abort[box][side]) begin
          link_flit_driven[StageM][Port] = AbortFlit;
        end else if (!stagem_connect[box]) begin
          link_flit_driven[StageM][Port] = IdleFlit;
        end else if (stagem_in_path[box]) begin
          link_flit_driven[StageM][Port] = box_out_flit[StageM][Port];
        end else if (inject_purge[Port]) begin
          link_flit_driven[StageM][Port] = IdleFlit;
        end else begin
          link_flit_driven[StageM][Port] = tx_fabric_flit_i[Port];
        end
      end

      // Backward
      assign box_out_rsp[StageM][Port] = (stagem_connect[box] && stagem_in_path[box]) ?
          link_rsp[StageM][Port] : IdleRsp;
      always_comb begin
        if (!stagem_connect[box]) begin
          fabric_tx_rsp_o[Port] = IdleRsp;
        end else if (stagem_in_path[box]) begin
          fabric_tx_rsp_o[Port] = box_in_rsp[StageM][Port];
        end else if (inject_purge[Port]) begin
          fabric_tx_rsp_o[Port] = '{credit: purge_credit_q[Port], empty: '1, blocked: '0};
        end else begin
          fabric_tx_rsp_o[Port] = link_rsp[StageM][Port];
        end
      end

      // Sender controls
      assign fabric_tx_hold_o[Port] = stagem_hold[box];
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inject_resync_q[Port] <= 1'b0;
        end else begin
          inject_resync_q[Port] <= stagem_resync_next[box] ||
              ((revive_resync_next[StageM][Port] || flush_d) && !stagem_in_path_next[box]);
        end
      end

      assign fabric_tx_resync_o[Port] = inject_resync_q[Port];
      assign box_in_dead[StageM][Port] = !stagem_in_path[box];
      assign box_out_dead[StageM][Port] = !stagem_in_path[box] || fault_fabric_dead_i[StageM][Port];
      assign box_out_hold[StageM][Port] = '0;
      assign box_out_resync[StageM][Port] = stagem_box_resync[box] ||
          revive_resync[StageM][Port];
    end

    uk_fabric_switch #(
        .ResetInPath(1'b0)
    ) u_switch (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .target_in_path_i      (stagem_target[box]),
        .target_fault_i        (fault_fabric_stagem_fault_i[box]),
        .upstream_drained_i    (upstream_drained),
        .box_quiet_i           (box_quiet),
        .downstream_quiet_i    (downstream_quiet),
        .downstream_data_idle_i(downstream_data_idle),
        .in_path_o             (stagem_in_path[box]),
        .in_path_next_o        (stagem_in_path_next[box]),
        .active_o              (stagem_active[box]),
        .connect_o             (stagem_connect[box]),
        .upstream_hold_o       (stagem_hold[box]),
        .upstream_resync_o     (stagem_resync[box]),
        .upstream_resync_next_o(stagem_resync_next[box]),
        .box_resync_o          (stagem_box_resync[box]),
        .abort_o               (stagem_abort[box]),
        .settled_o             (stagem_settled[box])
    );
  end

  // INNER STAGES
  for (genvar stage = 1; stage < StageM; stage++) begin : g_inner
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      assign link_flit_driven[stage][label]    = box_out_flit[stage][label];
      assign box_in_flit[stage][label]  = link_flit[stage+1][label];
      assign link_rsp_driven[stage+1][label]   = box_in_rsp[stage][label];
      assign box_out_rsp[stage][label]  = link_rsp[stage][label];
      assign box_in_dead[stage][label]  = fault_fabric_dead_i[stage+1][label];
      assign box_out_dead[stage][label] = fault_fabric_dead_i[stage][label];
      if (stage == 1) begin : g_feeds_stage0
        assign box_out_hold[stage][label]   = stage0_hold[label/2];
        assign box_out_resync[stage][label] = stage0_resync[label/2] ||
            revive_resync[stage][label];
      end else begin : g_plain
        assign box_out_hold[stage][label]   = '0;
        assign box_out_resync[stage][label] = revive_resync[stage][label];
      end
    end
  end

  // STAGE-0 DEMULTIPLEXERS
  // No port register is built from the stage-0 next states.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBoxes-1:0] stage0_in_path_next;
  logic [NumBoxes-1:0] stage0_resync_next;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar box = 0; box < NumBoxes; box++) begin : g_stage0
    logic [1:0][NumVcs-1:0] upstream_drained;
    logic [1:0]             box_quiet;
    logic [1:0]             downstream_quiet;
    logic [1:0]             downstream_data_idle;

    for (genvar side = 0; side < 2; side++) begin : g_side
      localparam int unsigned Port = 2 * box + side;

      assign upstream_drained[side] = ~box_out_worm_open[1][Port] & box_out_credits_home[1][Port];
      assign box_quiet[side] = (box_in_rsp[0][Port].empty == '1) && !box_in_flit[0][Port].valid;
      assign downstream_quiet[side] = (link_rsp[0][Port].empty == '1) && !link_flit[0][Port].valid;
      assign downstream_data_idle[side] = link_rsp[0][Port].empty[VcData] &&
          !link_flit[0][Port].valid;

      // Forward
      assign box_in_flit[0][Port] = (stage0_connect[box] && stage0_in_path[box]) ?
          link_flit[1][Port] : IdleFlit;
      always_comb begin
        if (stage0_abort[box][side]) begin
          link_flit_driven[0][Port] = AbortFlit;
        end else if (!stage0_connect[box]) begin
          link_flit_driven[0][Port] = IdleFlit;
        end else if (stage0_in_path[box]) begin
          link_flit_driven[0][Port] = box_out_flit[0][Port];
        end else begin
          link_flit_driven[0][Port] = link_flit[1][Port];
        end
      end
      assign fabric_rx_flit_o[Port] = link_flit[0][Port];

      // Backward
      assign link_rsp_driven[0][Port] = rx_fabric_rsp_i[Port];
      assign box_out_rsp[0][Port] = (stage0_connect[box] && stage0_in_path[box]) ?
          link_rsp[0][Port] : IdleRsp;
      always_comb begin
        if (!stage0_connect[box]) begin
          link_rsp_driven[1][Port] = IdleRsp;
        end else if (stage0_in_path[box]) begin
          link_rsp_driven[1][Port] = box_in_rsp[0][Port];
        end else begin
          link_rsp_driven[1][Port] = link_rsp[0][Port];
        end
      end

      // Box controls
      assign box_in_dead[0][Port]    = !stage0_in_path[box] || fault_fabric_dead_i[1][Port];
      assign box_out_dead[0][Port]   = !stage0_in_path[box];
      assign box_out_hold[0][Port]   = '0;
      assign box_out_resync[0][Port] = stage0_box_resync[box];
    end

    uk_fabric_switch #(
        .ResetInPath(1'b1)
    ) u_switch (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .target_in_path_i      (!fault_fabric_stage0_bypass_i[box]),
        .target_fault_i        (1'b1),
        .upstream_drained_i    (upstream_drained),
        .box_quiet_i           (box_quiet),
        .downstream_quiet_i    (downstream_quiet),
        .downstream_data_idle_i(downstream_data_idle),
        .in_path_o             (stage0_in_path[box]),
        .in_path_next_o        (stage0_in_path_next[box]),
        .active_o              (stage0_active[box]),
        .connect_o             (stage0_connect[box]),
        .upstream_hold_o       (stage0_hold[box]),
        .upstream_resync_o     (stage0_resync[box]),
        .upstream_resync_next_o(stage0_resync_next[box]),
        .box_resync_o          (stage0_box_resync[box]),
        .abort_o               (stage0_abort[box]),
        .settled_o             (stage0_settled[box])
    );
  end

  // BYPASS STATE AND LINK EVENTS OUT
  assign fabric_all_stagem_active_o = stagem_active;
  assign fabric_all_stage0_active_o = stage0_active;

  uk_fabric_report u_report (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .stagem_enable_i      (fault_fabric_stagem_enable_i),
      .stagem_fault_i       (fault_fabric_stagem_fault_i),
      .stage0_bypass_i      (fault_fabric_stage0_bypass_i),
      .stagem_in_path_i     (stagem_in_path),
      .stagem_connect_i     (stagem_connect),
      .stagem_settled_i     (stagem_settled),
      .stage0_in_path_i     (stage0_in_path),
      .stage0_connect_i     (stage0_connect),
      .stage0_settled_i     (stage0_settled),
      .inject_resync_i      (fabric_tx_resync_o),
      .box_in_parity_error_i(box_in_parity_error),
      .box_in_misroute_i    (box_in_misroute),
      .box_in_overflow_i    (box_in_overflow),
      .box_out_watchdog_i   (box_out_watchdog),
      .box_out_resync_i     (box_out_resync),
      .box_firewall_drop_i  (box_firewall_drop),
      .box_overflow_i       (box_overflow),
      .switch_done_o        (fabric_fault_switch_done_o),
      .link_event_o         (fabric_fault_event_o),
      .inject_event_o       (fabric_fault_inject_event_o),
      .eject_event_o        (fabric_fault_eject_event_o),
      .firewall_o           (fabric_csr_firewall_o),
      .overflow_o           (fabric_csr_overflow_o)
  );

  // DRAIN AND MULTICAST STATUS PER LABEL
  logic [NumPorts-1:0] label_idle;
  logic [NumPorts-1:0] label_mcast;

  for (genvar label = 0; label < NumPorts; label++) begin : g_status
    localparam int unsigned Box = label / 2;
    logic [StageM:0] stage_idle;
    logic [StageM:0] stage_mcast;

    for (genvar stage = 0; stage <= StageM; stage++) begin : g_level
      logic box_idle;
      logic out_link_dead;
      logic box_counted;

      if (stage == StageM) begin : g_bypass_m
        assign box_counted   = stagem_in_path[Box];
        assign out_link_dead = fault_fabric_dead_i[StageM][label];
      end else if (stage == 0) begin : g_bypass_0
        assign box_counted   = stage0_in_path[Box];
        assign out_link_dead = 1'b0;
      end else begin : g_fixed
        assign box_counted   = 1'b1;
        assign out_link_dead = fault_fabric_dead_i[stage][label];
      end

      // A dead output purges, so its counter is not waited on.
      assign box_idle = (box_in_count[stage][label] == '0) && (out_link_dead ||
          (!box_out_flit[stage][label].valid && (box_out_credit[stage][label] == CreditsFull)));
      assign stage_idle[stage] = box_idle || !box_counted;
      assign stage_mcast[stage] = box_in_mcast_present[stage][label] && box_counted;
    end

    assign label_idle[label] = (&stage_idle) && !tx_fabric_flit_i[label].valid &&
        (fabric_tx_rsp_o[label].credit == '0) && !link_flit[StageM][label].valid &&
        !link_flit[0][label].valid && (rx_fabric_rsp_i[label].empty == '1);
    assign label_mcast[label] = (|stage_mcast) || inject_mcast_flit[label] ||
        inject_mcast_open_q[label];
  end

  uk_fabric_status u_status (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .label_idle_i    (label_idle),
      .label_mcast_i   (label_mcast),
      .region_base_i   (part_fabric_region_base_i),
      .region_mask_i   (part_fabric_region_mask_i),
      .region_drained_o(fabric_part_drained_o),
      .mcast_present_o (fabric_part_mcast_present_o)
  );

  // PREVIOUS-GENERATION PRESENCE
  // Box FIFOs and links are compared one cycle late and ORed per label in a second
  // cycle. The injection link is also compared in the cycle it carries the head, so the
  // bit follows the port's own one-cycle-late report without a gap. The two cycles after
  // a generation change read high, because the late compares still used the old value.
  logic [NumPorts-1:0][GenWidth-1:0] gen_q;
  logic [NumPorts-1:0]               gen_moved_q;
  logic [NumPorts-1:0]               inject_stale;
  logic [NumPorts-1:0]               inject_stale_q;
  logic [NumPorts-1:0]               link_stale_q;
  logic [NumPorts-1:0]               label_stale;
  logic [NumPorts-1:0]               label_stale_q;
  logic [NumPorts-1:0]               label_stale_last_q;

  for (genvar label = 0; label < NumPorts; label++) begin : g_stale
    logic [GenWidth-1:0] gen_previous;
    logic [  StageM:0] level_stale;
    logic [  StageM:0] fifo_stale;

    assign gen_previous = fault_fabric_gen_i[label] - 1'b1;
    assign inject_stale[label] = tx_fabric_flit_i[label].valid && tx_fabric_flit_i[label].head &&
        (tx_fabric_flit_i[label].data[GenWidth-1:0] == gen_previous);

    for (genvar level = 0; level <= StageM; level++) begin : g_level
      assign level_stale[level] = link_flit[level][label].valid && link_flit[level][label].head &&
          (link_flit[level][label].data[GenWidth-1:0] == gen_previous);
      assign fifo_stale[level] = box_in_stale[level][label];
    end

    assign label_stale[label] = (|fifo_stale) || link_stale_q[label] || inject_stale[label] ||
        inject_stale_q[label];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_stale_q[label] <= 1'b0;
      end else begin
        link_stale_q[label] <= |level_stale;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q              <= '0;
      gen_moved_q        <= '0;
      inject_stale_q     <= '0;
      label_stale_q      <= '0;
      label_stale_last_q <= '0;
    end else begin
      gen_q              <= fault_fabric_gen_i;
      inject_stale_q     <= inject_stale;
      label_stale_q      <= label_stale;
      label_stale_last_q <= label_stale_q;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        gen_moved_q[port] <= fault_fabric_gen_i[port] != gen_q[port];
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      fabric_fault_stale_o[port] = label_stale_q[port] || label_stale_last_q[port] ||
          gen_moved_q[port] || (fault_fabric_gen_i[port] != gen_q[port]);
    end
  end

endmodule
