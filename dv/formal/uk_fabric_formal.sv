// Proof harness for uk_fabric with credited ports, free dead links and fixed partitions.
module uk_fabric_formal
  import uk_pkg::*;
#(
    parameter bit FreeDeadMarks = 1'b1,
    parameter bit CheckLinks = 1'b1,
    parameter bit CheckPair = 1'b1,
    parameter bit FreeSwitch = 1'b0,
    parameter bit SinglePath = 1'b0,
    parameter bit CoverWorm = 1'b0,
    parameter bit OrderSamePath = 1'b0,
    parameter bit CheckHeads = 1'b0,
    parameter bit CheckHeadOrder = 1'b0,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned StageM = LogPorts,
    localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1)
) (
    input logic clk_i,
    input uk_flit_t [NumPorts-1:0] tx_fabric_flit_i,
    input logic [NumPorts-1:0] tx_fabric_exchange_i,
    input logic [NumPorts-1:0][NumVcs-1:0] rx_pop_i,
    input logic [NumPorts-1:0][NumVcs-1:0] rx_blocked_i,
    input logic [LogPorts:0][NumBoxes-1:0] part_fabric_forced_i,
    input logic [NumBoxes-1:0] fault_fabric_stagem_enable_i,
    input logic [NumBoxes-1:0] fault_fabric_stage0_bypass_i,
    input logic [NumBoxes-1:0] fault_fabric_stagem_fault_i,
    input logic [LogPorts:0][NumPorts-1:0] fault_fabric_dead_i,
    input logic [NumPorts-1:0][GenWidth-1:0] fault_fabric_gen_i,
    input logic [TimerWidth-1:0] csr_fabric_watchdog_limit_i,
    input logic [AddrWidth-1:0] part_fabric_region_base_i,
    input logic [AddrWidth-1:0] part_fabric_region_mask_i,
    input logic [DataWidth-1:0] watch_first_i,  // watched data words
    input logic [DataWidth-1:0] watch_second_i,
    input logic [LogPorts-1:0] watch_port_i,
    input logic watch_vc_i,
    input logic [1:0][DataWidth-1:0] watch_header_i  // watched heads
);

  function automatic int unsigned depth_of(input int unsigned vc);
    return (vc == VcData) ? DataFifoDepth : AckFifoDepth;
  endfunction

  // Box of stage `stage` that carries link `label` (the label without bit `stage`)
  function automatic int unsigned box_of(int unsigned stage, int unsigned label);
    if (stage == StageM) begin
      return label >> 1;
    end
    return ((label >> (stage + 1)) << stage) | (label & ((1 << stage) - 1));
  endfunction

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // The bypass state takes its target in the first cycle after reset with no sequence, so
  // the ports send nothing until it has settled.
  logic settle_q = 1'b1;

  always_ff @(posedge clk_i) settle_q <= init_q;

  // ENVIRONMENT
  // With SinglePath the fabric sees constants instead of free inputs, so the build drops
  // the logic they would drive. Only port 0 sends, on the data VC into one whole-network
  // partition, with every stage-m box enabled, every stage-0 box in the path, no stage-m
  // fault, dead mark or exchange request, link generations at zero, the worm watchdog
  // off, every receiver popping and none blocked. Port 0 sends at most three flits, none
  // poisoned and every one with good parity.
  uk_flit_t [  NumPorts-1:0]               env_flit;
  logic     [  NumPorts-1:0]               env_exchange;
  logic     [  NumPorts-1:0][  NumVcs-1:0] env_pop;
  logic     [  NumPorts-1:0][  NumVcs-1:0] env_blocked;
  logic     [    LogPorts:0][NumBoxes-1:0] env_forced;
  logic     [  NumBoxes-1:0]               env_stagem_enable;
  logic     [  NumBoxes-1:0]               env_stage0_bypass;
  logic     [  NumBoxes-1:0]               env_stagem_fault;
  logic     [    LogPorts:0][NumPorts-1:0] env_dead;
  logic     [  NumPorts-1:0][GenWidth-1:0] env_gen;
  logic     [TimerWidth-1:0]               env_watchdog_limit;
  logic     [ AddrWidth-1:0]               env_region_base;
  logic     [ AddrWidth-1:0]               env_region_mask;
  logic     [  LogPorts-1:0]               env_watch_port;
  logic                                    env_watch_vc;

  if (SinglePath) begin : g_single_path
    logic [1:0] sent_q;

    always_ff @(posedge clk_i) begin
      if (init_q) begin
        sent_q <= '0;
      end else if (env_flit[0].valid) begin
        sent_q <= sent_q + 1'b1;
      end
    end

    always_comb begin
      env_flit = '0;
      env_flit[0] = tx_fabric_flit_i[0];
      env_flit[0].valid = tx_fabric_flit_i[0].valid && (sent_q != '1);
      env_flit[0].vc = 1'(VcData);
      env_flit[0].poison = 1'b0;
      env_flit[0].frame_parity =
          frame_parity(1'(VcData), tx_fabric_flit_i[0].head, tx_fabric_flit_i[0].tail, 1'b0);
      env_flit[0].data_parity = odd_parity32(tx_fabric_flit_i[0].data);
    end
    assign env_exchange       = '0;
    assign env_pop            = '1;
    assign env_blocked        = '0;
    assign env_forced         = '0;
    assign env_stagem_enable  = '1;
    assign env_stage0_bypass  = '0;
    assign env_stagem_fault   = '0;
    assign env_dead           = '0;
    assign env_gen            = '0;
    assign env_watchdog_limit = '0;
    assign env_region_base    = '0;
    assign env_region_mask    = '0;
    assign env_watch_port     = '0;
    assign env_watch_vc       = 1'(VcData);
  end else begin : g_free
    assign env_flit           = tx_fabric_flit_i;
    assign env_exchange       = tx_fabric_exchange_i;
    assign env_pop            = rx_pop_i;
    assign env_blocked        = rx_blocked_i;
    assign env_forced         = part_fabric_forced_i;
    assign env_stagem_enable  = fault_fabric_stagem_enable_i;
    assign env_stage0_bypass  = fault_fabric_stage0_bypass_i;
    assign env_stagem_fault   = fault_fabric_stagem_fault_i;
    assign env_dead           = fault_fabric_dead_i;
    assign env_gen            = fault_fabric_gen_i;
    assign env_watchdog_limit = csr_fabric_watchdog_limit_i;
    assign env_region_base    = part_fabric_region_base_i;
    assign env_region_mask    = part_fabric_region_mask_i;
    assign env_watch_port     = watch_port_i;
    assign env_watch_vc       = watch_vc_i;
  end

  // DEVICE
  uk_link_rsp_t   [NumPorts-1:0]                    fabric_tx_rsp;
  logic           [NumPorts-1:0][  NumVcs-1:0]      fabric_tx_hold;
  logic           [NumPorts-1:0]                    fabric_tx_resync;
  uk_flit_t       [NumPorts-1:0]                    fabric_rx_flit;
  uk_link_rsp_t   [NumPorts-1:0]                    rx_fabric_rsp;
  logic           [NumPorts-1:0]                    fabric_fault_stale;
  logic           [NumBoxes-1:0]                    fabric_all_stagem_active;
  logic           [NumBoxes-1:0]                    fabric_all_stage0_active;
  logic                                             fabric_fault_switch_done;
  uk_link_event_t [  LogPorts:0][NumPorts-1:0]      fabric_fault_event;
  uk_link_event_t [NumPorts-1:0]                    fabric_fault_inject_event;
  uk_link_event_t [NumPorts-1:0]                    fabric_fault_eject_event;
  logic           [  LogPorts:0][NumBoxes-1:0][1:0] fabric_csr_firewall;
  logic           [  LogPorts:0][NumBoxes-1:0][1:0] fabric_csr_overflow;
  logic                                             fabric_part_drained;
  logic           [NumPorts-1:0]                    fabric_part_mcast_present;

  uk_fabric u_fabric (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_n),
      .tx_fabric_flit_i            (env_flit),
      .tx_fabric_exchange_i        (env_exchange),
      .fabric_tx_rsp_o             (fabric_tx_rsp),
      .fabric_tx_hold_o            (fabric_tx_hold),
      .fabric_tx_resync_o          (fabric_tx_resync),
      .fabric_rx_flit_o            (fabric_rx_flit),
      .rx_fabric_rsp_i             (rx_fabric_rsp),
      .part_fabric_forced_i        (env_forced),
      .fault_fabric_stagem_enable_i(env_stagem_enable),
      .fault_fabric_stage0_bypass_i(env_stage0_bypass),
      .fault_fabric_dead_i         (env_dead),
      .fault_fabric_stagem_fault_i (env_stagem_fault),
      .fault_fabric_gen_i          (env_gen),
      .fabric_fault_stale_o        (fabric_fault_stale),
      .fabric_all_stagem_active_o  (fabric_all_stagem_active),
      .fabric_all_stage0_active_o  (fabric_all_stage0_active),
      .fabric_fault_switch_done_o  (fabric_fault_switch_done),
      .csr_fabric_watchdog_limit_i ({((LogPorts + 1) * ((NumBoxes < 16) ? 1 : NumBoxes / 16)){env_watchdog_limit}}),
      .fabric_fault_event_o        (fabric_fault_event),
      .fabric_fault_inject_event_o (fabric_fault_inject_event),
      .fabric_fault_eject_event_o  (fabric_fault_eject_event),
      .fabric_csr_firewall_o       (fabric_csr_firewall),
      .fabric_csr_overflow_o       (fabric_csr_overflow),
      .part_fabric_region_base_i   (env_region_base),
      .part_fabric_region_mask_i   (env_region_mask),
      .fabric_part_drained_o       (fabric_part_drained),
      .fabric_part_mcast_present_o (fabric_part_mcast_present)
  );

  // CONFIGURATION
  // Partitions are set at reset and held. Stage-m enables, stage-m faults and stage-0
  // bypasses are held too, unless FreeSwitch leaves them free in every cycle so that the
  // switch sequences run. Dead marks are free at every level that has them.
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assume (env_forced == $past(env_forced));
      if (!FreeSwitch) begin
        assume (env_stagem_enable == $past(env_stagem_enable));
        assume (env_stage0_bypass == $past(env_stage0_bypass));
        assume (env_stagem_fault == $past(env_stagem_fault));
      end
      assume (watch_first_i == $past(watch_first_i));
      assume (watch_second_i == $past(watch_second_i));
      assume (env_watch_port == $past(env_watch_port));
      assume (env_watch_vc == $past(env_watch_vc));
    end
  end

  always_comb begin
    assume (env_dead[0] == '0);
    if (!FreeDeadMarks) begin
      assume (env_dead == '0);
    end
    assume (watch_first_i != '0 && watch_second_i != '0 && watch_first_i != watch_second_i);
  end

  // PORT SENDERS
  // Every port obeys its credits, hold and resync and sends good framing.
  logic [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] port_count_q;
  logic [NumPorts-1:0]                              port_resync_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      port_resync_q <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          port_count_q[port][vc] <= CreditWidth'(depth_of(vc));
        end
      end
    end else begin
      port_resync_q <= fabric_tx_resync;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          if (fabric_tx_resync[port]) begin
            port_count_q[port][vc] <= '0;
          end else if (port_resync_q[port]) begin
            port_count_q[port][vc] <= CreditWidth'(depth_of(vc));
          end else begin
            port_count_q[port][vc] <= port_count_q[port][vc] -
                CreditWidth'(env_flit[port].valid && (env_flit[port].vc == 1'(vc))) +
                CreditWidth'(fabric_tx_rsp[port].credit[vc]);
          end
        end
      end
    end
  end

  // A port's counter drops at the end of the cycle its flit is on the link, a box's when
  // the flit enters its output flop, so the link check takes the port's count less the
  // flit it is sending.
  logic [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] port_credits;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        port_credits[port][vc] = port_count_q[port][vc] -
            CreditWidth'(env_flit[port].valid && (env_flit[port].vc == 1'(vc)));
      end
    end
  end

  logic [NumPorts-1:0][NumVcs-1:0] port_worm_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      port_worm_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          if (env_flit[port].valid && (env_flit[port].vc == 1'(vc))) begin
            port_worm_q[port][vc] <= !env_flit[port].tail;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      uk_flit_t flit;
      flit = env_flit[port];
      if (init_q || settle_q || fabric_tx_resync[port] || port_resync_q[port]) begin
        assume (!flit.valid);
      end
      if (flit.valid) begin
        assume (port_count_q[port][flit.vc] != '0);
        assume (flit.frame_parity == frame_parity(flit.vc, flit.head, flit.tail, flit.poison));
        assume (!(flit.head && fabric_tx_hold[port][flit.vc] && !port_worm_q[port][flit.vc]));
      end
    end
  end

  // PORT RECEIVERS
  logic [NumPorts-1:0][NumVcs-1:0][CountWidth-1:0] rx_count_q;
  logic [NumPorts-1:0][NumVcs-1:0]                 rx_credit_q;
  logic [NumPorts-1:0][NumVcs-1:0]                 rx_push;
  logic [NumPorts-1:0][NumVcs-1:0]                 rx_pop;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        rx_push[port][vc] = fabric_rx_flit[port].valid && (fabric_rx_flit[port].vc == 1'(vc));
        rx_pop[port][vc] = (rx_count_q[port][vc] != '0) && env_pop[port][vc];
        rx_fabric_rsp[port].credit[vc] = rx_credit_q[port][vc];
        rx_fabric_rsp[port].empty[vc] = rx_count_q[port][vc] == '0;
        rx_fabric_rsp[port].blocked[vc] = env_blocked[port][vc];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      rx_count_q  <= '0;
      rx_credit_q <= '0;
    end else begin
      rx_credit_q <= rx_pop;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          rx_count_q[port][vc] <= rx_count_q[port][vc] + CountWidth'(rx_push[port][vc]) -
              CountWidth'(rx_pop[port][vc]);
        end
      end
    end
  end

  // CREDIT CONSERVATION
  // Every link from stage m down to the ejection links, with its sender's counter, the
  // flit on it, the receiver's FIFO and the credit on its way back. A link is left out
  // while it or the cycle before is dead and while its sender is in resync or has just
  // left it.
  logic [StageM:0][NumPorts-1:0] dead_q;

  always_ff @(posedge clk_i) begin
    dead_q <= env_dead;
  end

  for (genvar level = 0; level <= StageM; level++) begin : g_level
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      localparam int unsigned Box = label / 2;
      logic         [NumVcs-1:0][CreditWidth-1:0] sender_count;
      logic         [NumVcs-1:0][ CountWidth-1:0] receiver_count;
      logic                                       sender_resync;
      logic                                       sender_resync_q;
      logic                                       link_live;
      uk_flit_t                                   flit;
      uk_link_rsp_t                               rsp;

      // SENDER
      if (level == StageM) begin : g_sender_m
        assign sender_count  = u_fabric.stagem_in_path[Box] ?
            u_fabric.box_out_credit[StageM][label] : port_credits[label];
        assign sender_resync = u_fabric.stagem_in_path[Box] ?
            u_fabric.box_out_resync[StageM][label] : fabric_tx_resync[label];
      end else begin : g_sender_box
        assign sender_count  = u_fabric.box_out_credit[level][label];
        assign sender_resync = u_fabric.box_out_resync[level][label];
      end

      // RECEIVER
      if (level == 0) begin : g_receiver_port
        assign receiver_count = rx_count_q[label];
      end else if (level == 1) begin : g_receiver_0
        assign receiver_count = fabric_all_stage0_active[Box] ?
            u_fabric.box_in_count[0][label] : rx_count_q[label];
      end else begin : g_receiver_box
        assign receiver_count = u_fabric.box_in_count[level-1][label];
      end

      assign flit = u_fabric.link_flit[level][label];
      assign rsp  = u_fabric.link_rsp[level][label];

      // The resync of each possible sender is registered on its own, so a sender that
      // takes over the link just after leaving resync is still exempt.
      logic box_resync_q;

      always_ff @(posedge clk_i) begin
        box_resync_q <= u_fabric.box_out_resync[level][label];
      end

      if (level == StageM) begin : g_resync_m
        assign sender_resync_q = u_fabric.stagem_in_path[Box] ? box_resync_q :
            port_resync_q[label];
      end else begin : g_resync_box
        assign sender_resync_q = box_resync_q;
      end

      // Level 0 and the stage-0 side of level 1 exist only with that box in the path.
      always_comb begin
        link_live = !env_dead[level][label] && !dead_q[level][label] &&
            !sender_resync && !sender_resync_q;
        if (level == 0) begin
          link_live = link_live && fabric_all_stage0_active[Box];
        end
      end

      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        always_comb begin
          if (CheckLinks && !init_q && link_live) begin
            assert ((CountWidth + 1)'(sender_count[vc]) +
                    (CountWidth + 1)'(flit.valid && (flit.vc == 1'(vc))) +
                    (CountWidth + 1)'(receiver_count[vc]) + (CountWidth + 1)'(rsp.credit[vc]) ==
                    (CountWidth + 1)'(depth_of(vc)));
          end
        end
      end
    end
  end

  // Injection links into stage-m boxes in the path
  for (genvar port = 0; port < NumPorts; port++) begin : g_inject
    localparam int unsigned Box = port / 2;
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      always_comb begin
        if (CheckLinks && !init_q && u_fabric.stagem_in_path[Box] && !fabric_tx_resync[port] &&
            !port_resync_q[port]) begin
          assert ((CountWidth + 1)'(port_count_q[port][vc]) +
                  (CountWidth + 1)'(u_fabric.box_in_count[StageM][port][vc]) +
                  (CountWidth + 1)'(fabric_tx_rsp[port].credit[vc]) ==
                  (CountWidth + 1)'(depth_of(vc)));
        end
      end
    end
  end

  // SWITCH SEQUENCER STATE
  // Outputs of each sequencer state, so the link properties become inductive with the
  // enables free.
  function automatic logic switch_consistent(
      input logic [2:0] state, input logic init_done, input logic in_path, input logic connect,
      input logic [NumVcs-1:0] hold, input logic resync, input logic [1:0] abort);
    if (!init_done) begin
      return state == 3'd0 && connect && hold == '0 && !resync && abort == '0;
    end
    case (state)
      3'd0: return connect && hold == '0 && !resync && abort == '0;
      3'd1: return connect && hold == 2'b01 && !resync && abort == '0;
      3'd2: return connect && hold == 2'b11 && !resync && abort == '0;
      3'd3: return !connect && hold == 2'b11 && resync && abort == '0;
      3'd4: return connect && hold == 2'b11 && resync && abort == '0;
      3'd5: return !connect && !in_path && hold == 2'b11 && resync;
      default: return 1'b0;
    endcase
  endfunction

  for (genvar box = 0; box < NumBoxes; box++) begin : g_switch_state
    always_comb begin
      if (!init_q) begin
        assert (switch_consistent(
            u_fabric.g_stagem[box].u_switch.state_q,
            u_fabric.g_stagem[box].u_switch.init_done_q,
            u_fabric.g_stagem[box].u_switch.in_path_q,
            u_fabric.g_stagem[box].u_switch.connect_q,
            u_fabric.g_stagem[box].u_switch.hold_q,
            u_fabric.g_stagem[box].u_switch.resync_q,
            u_fabric.g_stagem[box].u_switch.abort_q
        ));
        assert (switch_consistent(
            u_fabric.g_stage0[box].u_switch.state_q,
            u_fabric.g_stage0[box].u_switch.init_done_q,
            u_fabric.g_stage0[box].u_switch.in_path_q,
            u_fabric.g_stage0[box].u_switch.connect_q,
            u_fabric.g_stage0[box].u_switch.hold_q,
            u_fabric.g_stage0[box].u_switch.resync_q,
            u_fabric.g_stage0[box].u_switch.abort_q
        ));
      end
    end
  end

  // PARTITION BOUNDARY
  // A head leaving a forced stage-i box keeps bit i of its link equal to bit i of its
  // source.
  logic [StageM-1:1][NumPorts-1:0] forced_head;

  for (genvar stage = 1; stage < StageM; stage++) begin : g_part
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      uk_flit_t   flit;
      uk_header_t header;
      assign flit = u_fabric.link_flit[stage][label];
      assign header = uk_header_t'(flit.data);
      assign forced_head[stage][label] = env_forced[stage][box_of(
          stage, label
      )] && flit.valid && flit.head;
      always_comb begin
        if (CheckLinks && !init_q && env_forced[stage][box_of(
                stage, label
            )] && flit.valid && flit.head) begin
          assert (header.source[stage] == 1'(label >> stage));
        end
      end
    end
  end

  // WATCHED PAIR
  // Two distinct data words on one port and VC, each sent at most once, the first before
  // the second. Each must reach every egress port at most once, only one of its packet's
  // destinations, only inside its partition, and never behind the second on a port.
  logic       [1:0][DataWidth-1:0] watch_data;
  logic       [1:0]                injected_q;
  uk_header_t                      worm_header_q;
  uk_header_t [1:0]                watch_header_q;
  logic       [1:0]                watch_inject;
  logic       [1:0][ NumPorts-1:0] delivered_q;
  logic       [1:0][ NumPorts-1:0] arrive;

  assign watch_data = {watch_second_i, watch_first_i};

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (env_flit[port].valid && (env_flit[port].vc == env_watch_vc) &&
            (env_flit[port].data == watch_data[index])) begin
          assume (LogPorts'(port) == env_watch_port);
          assume (!injected_q[index]);
        end
      end
      watch_inject[index] = env_flit[env_watch_port].valid &&
          (env_flit[env_watch_port].vc == env_watch_vc) &&
          (env_flit[env_watch_port].data == watch_data[index]);
      for (int unsigned port = 0; port < NumPorts; port++) begin
        arrive[index][port] = fabric_rx_flit[port].valid && (fabric_rx_flit[port].vc == env_watch_vc) &&
            (fabric_rx_flit[port].data == watch_data[index]);
      end
    end
    if (watch_inject[1]) begin
      assume (injected_q[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      injected_q     <= '0;
      worm_header_q  <= '0;
      watch_header_q <= '0;
      delivered_q    <= '0;
    end else begin
      if (env_flit[env_watch_port].valid && env_flit[env_watch_port].head &&
          (env_flit[env_watch_port].vc == env_watch_vc)) begin
        worm_header_q <= uk_header_t'(env_flit[env_watch_port].data);
      end
      for (int unsigned index = 0; index < 2; index++) begin
        if (watch_inject[index]) begin
          injected_q[index] <= 1'b1;
          watch_header_q[index] <= env_flit[env_watch_port].head ?
              uk_header_t'(env_flit[env_watch_port].data) : worm_header_q;
        end
        delivered_q[index] <= delivered_q[index] | arrive[index];
      end
    end
  end

  // Egress ports a header can reach: bits 1 and up follow dest outside the broadcast
  // mask (the mask is zero for an acknowledgment). Bit 0 is routed by the stage-0 box of
  // the egress port when that box is in the path, and otherwise it is the source bit
  // after the stage-m exchange.
  function automatic logic reaches(uk_header_t header, logic vc, logic [LogPorts-1:0] source,
                                   logic exchange, logic [LogPorts-1:0] port);
    logic [AddrWidth-1:0] mask;
    logic                 bit_ok;
    mask = (header.pkt_type == PKT_DATA && vc == 1'(VcData)) ? header.bcast : '0;
    if (fabric_all_stage0_active[port>>1]) begin
      bit_ok = mask[0] || (port[0] == header.dest[0]);
    end else begin
      bit_ok = port[0] == (source[0] ^ exchange);
    end
    return bit_ok &&
        ((((AddrWidth'(port) ^ header.dest) & ~mask) & AddrWidth'(NumPorts - 2)) == '0);
  endfunction

  // Partition: bit i of the egress port equals bit i of the source wherever the stage-i
  // box on the way is forced
  function automatic logic in_partition(logic [LogPorts-1:0] source, logic path_bit,
                                        logic [LogPorts-1:0] dest_port);
    logic [LogPorts-1:0] label;
    logic ok;
    ok = 1'b1;
    for (int unsigned stage = 1; stage < StageM; stage++) begin
      label = source;
      label[0] = source[0] ^ path_bit;
      for (int unsigned upper = stage + 1; upper < LogPorts; upper++) begin
        label[upper] = dest_port[upper];
      end
      if (env_forced[stage][box_of(stage, label)] && (dest_port[stage] != source[stage])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  logic [1:0] watch_exchange;

  assign watch_exchange[0] = u_fabric.stagem_in_path[env_watch_port>>1] && watch_header_q[0].path;
  assign watch_exchange[1] = u_fabric.stagem_in_path[env_watch_port>>1] && watch_header_q[1].path;

  always_comb begin
    if (CheckPair && !init_q) begin
      for (int unsigned index = 0; index < 2; index++) begin
        for (int unsigned port = 0; port < NumPorts; port++) begin
          if (arrive[index][port]) begin
            assert (injected_q[index]);
            assert (!delivered_q[index][port]);
            assert (reaches(
                watch_header_q[index],
                env_watch_vc,
                env_watch_port,
                watch_exchange[index],
                LogPorts'(port)
            ));
            assert (in_partition(env_watch_port, watch_exchange[index], LogPorts'(port)));
          end
        end
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (arrive[0][port] && (!OrderSamePath ||
            watch_header_q[0].path == watch_header_q[1].path)) begin
          assert (!delivered_q[1][port]);
        end
      end
      if (!SinglePath) begin
        cover (arrive[0] != '0);
      end
      if (!FreeDeadMarks && !SinglePath) begin
        cover ((arrive[1] & delivered_q[0]) != '0);
      end
    end
  end

  // WATCHED HEADS
  // Two distinct unicast headers, each sent at most once and only as a head on the
  // watched port and VC, the first before the second. Each box's contract follows them,
  // so their copies over all queues, output flops, injection links and egress ports
  // never add up to more than one.
  function automatic logic is_watched_head(uk_flit_t flit, logic [DataWidth-1:0] header);
    return flit.valid && flit.head && (flit.data == header);
  endfunction

  if (CheckHeads) begin : g_heads
    logic [1:0]               head_injected_q;
    logic [1:0]               head_inject;
    logic [1:0][NumPorts-1:0] head_arrive;
    logic [1:0][NumPorts-1:0] head_delivered_q;

    always_comb begin
      for (int unsigned index = 0; index < 2; index++) begin
        uk_header_t header;
        header = uk_header_t'(watch_header_i[index]);
        assume (header.pkt_type != PKT_DATA || header.bcast == '0);
        for (int unsigned port = 0; port < NumPorts; port++) begin
          if (is_watched_head(env_flit[port], watch_header_i[index])) begin
            assume (LogPorts'(port) == env_watch_port && env_flit[port].vc == env_watch_vc);
            assume (!head_injected_q[index]);
          end
          head_arrive[index][port] = is_watched_head(fabric_rx_flit[port], watch_header_i[index]);
        end
        head_inject[index] = is_watched_head(env_flit[env_watch_port], watch_header_i[index]);
      end
      assume (watch_header_i[0] != watch_header_i[1]);
      if (head_inject[1]) begin
        assume (head_injected_q[0]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!init_q) begin
        assume (watch_header_i == $past(watch_header_i));
      end
      if (init_q) begin
        head_injected_q  <= '0;
        head_delivered_q <= '0;
      end else begin
        head_injected_q  <= head_injected_q | head_inject;
        head_delivered_q <= head_delivered_q | head_arrive;
      end
    end

    // Places a copy can be: every input queue (once or more than once), every output flop
    // and the injection link
    localparam int unsigned NumQueues = (StageM + 1) * NumBoxes * 2 * NumVcs;
    localparam int unsigned NumFlops = (StageM + 1) * NumBoxes * 2;
    localparam int unsigned NumPlaces = NumQueues + NumFlops + 1;
    logic [1:0][NumPlaces-1:0] place;
    logic [1:0][NumQueues-1:0] place_twice;

    logic [StageM:0][NumBoxes-1:0][1:0][NumVcs-1:0][1:0] held_live;
    logic [StageM:0][NumBoxes-1:0][1:0][NumVcs-1:0][1:0][DataFifoDepth:0] held_slots;
    logic [StageM:0][NumBoxes-1:0][1:0][1:0] flop_live;

    for (genvar stage = 0; stage <= StageM; stage++) begin : g_stage
      for (genvar box = 0; box < NumBoxes; box++) begin : g_box
        logic flop_passes;

        if (stage == StageM) begin : g_flop_m
          assign flop_passes = u_fabric.stagem_connect[box] && u_fabric.stagem_in_path[box];
        end else if (stage == 0) begin : g_flop_0
          assign flop_passes = u_fabric.stage0_connect[box] && u_fabric.stage0_in_path[box];
        end else begin : g_flop_inner
          assign flop_passes = 1'b1;
        end

        always_comb begin
          for (int unsigned index = 0; index < 2; index++) begin
            for (int unsigned side = 0; side < 2; side++) begin
              flop_live[stage][box][side][index] = flop_passes && is_watched_head(
                  u_fabric.g_stage[stage].g_box[box].out_flit[side], watch_header_i[index]);
              for (int unsigned vc = 0; vc < NumVcs; vc++) begin
                held_live[stage][box][side][vc][index] =
                    u_fabric.g_stage[stage].g_box[box].u_box.watch_held[side][vc][index] != '0 &&
                    u_fabric.g_stage[stage].g_box[box].u_box.watch_route[side][vc][index] != '0 &&
                    !u_fabric.g_stage[stage].g_box[box].in_dead[side];
                held_slots[stage][box][side][vc][index] =
                    u_fabric.g_stage[stage].g_box[box].u_box.watch_slot[side][vc][index] &
                    ~(DataFifoDepth + 1)'(u_fabric.g_stage[stage].g_box[box].u_box.u_watch_contract.pop_prev[side][vc]);
              end
            end
          end
        end

        always_comb begin
          assume (u_fabric.g_stage[stage].g_box[box].u_box.watch_header == watch_header_i);
          for (int unsigned index = 0; index < 2; index++) begin
            for (int unsigned side = 0; side < 2; side++) begin
              place[index][NumQueues+(stage*NumBoxes+box)*2+side] = is_watched_head(
                  u_fabric.g_stage[stage].g_box[box].out_flit[side], watch_header_i[index]);
              for (int unsigned vc = 0; vc < NumVcs; vc++) begin
                place[index][((stage*NumBoxes+box)*2+side)*NumVcs+vc] =
                    u_fabric.g_stage[stage].g_box[box].u_box.watch_held[side][vc][index] != '0;
                place_twice[index][((stage*NumBoxes+box)*2+side)*NumVcs+vc] =
                    u_fabric.g_stage[stage].g_box[box].u_box.watch_held[side][vc][index] > 1;
              end
            end
          end
        end
      end
    end

    always_comb begin
      for (int unsigned index = 0; index < 2; index++) begin
        place[index][NumPlaces-1] = head_inject[index];
      end
    end

    // At most one copy of each header, and none once it has arrived
    always_comb begin
      if (!init_q) begin
        for (int unsigned index = 0; index < 2; index++) begin
          assert ((place[index] & (place[index] - 1'b1)) == '0 && place_twice[index] == '0);
          assert ((head_delivered_q[index] & (head_delivered_q[index] - 1'b1)) == '0);
          assert (head_delivered_q[index] == '0 || place[index] == '0);
          if (!head_injected_q[index]) begin
            assert (place[index] == NumPlaces'(head_inject[index]) << (NumPlaces - 1) &&
                    head_delivered_q[index] == '0);
          end
          for (int unsigned port = 0; port < NumPorts; port++) begin
            if (head_arrive[index][port]) begin
              assert (head_injected_q[index]);
              assert (!head_delivered_q[index][port]);
            end
          end
        end
        if (CheckHeadOrder) begin
          for (int unsigned port = 0; port < NumPorts; port++) begin
            if (head_arrive[0][port]) begin
              assert (!head_delivered_q[1][port]);
            end
          end
        end
      end
    end

    // ORDER OF THE PAIR
    // Both headers share every routing field, so their live copies follow one chain of
    // links. A copy's rank falls along the chain: injection, then per stage from m down
    // the input queue and the output flop. The first header stays strictly ahead, or
    // ahead in the same queue, and none of it is left once the second has arrived.
    if (CheckHeadOrder) begin : g_order
      localparam int unsigned RankWidth = 4;
      logic [1:0]                  live;
      logic [1:0][  RankWidth-1:0] rank;
      logic [1:0][            5:0] queue;  // stage, box, side and VC of a queued copy
      logic [1:0][DataFifoDepth:0] slots;
      logic [1:0]                  queued;
      logic                        first_ahead;

      always_comb begin
        uk_header_t first;
        uk_header_t second;
        first  = uk_header_t'(watch_header_i[0]);
        second = uk_header_t'(watch_header_i[1]);
        assume (first.pkt_type == second.pkt_type && first.dest == second.dest &&
                first.source == second.source && first.bcast == second.bcast &&
                first.path == second.path);
      end

      always_comb begin
        for (int unsigned index = 0; index < 2; index++) begin
          live[index]   = head_inject[index];
          rank[index]   = RankWidth'(2 * StageM + 2);
          queue[index]  = '0;
          slots[index]  = '0;
          queued[index] = 1'b0;
        end
        for (int unsigned stage = 0; stage <= StageM; stage++) begin
          for (int unsigned box = 0; box < NumBoxes; box++) begin
            for (int unsigned index = 0; index < 2; index++) begin
              for (int unsigned side = 0; side < 2; side++) begin
                for (int unsigned vc = 0; vc < NumVcs; vc++) begin
                  if (held_live[stage][box][side][vc][index]) begin
                    live[index]   = 1'b1;
                    rank[index]   = RankWidth'(2 * stage + 1);
                    queue[index]  = {2'(stage), 2'(box), 1'(side), 1'(vc)};
                    slots[index]  = held_slots[stage][box][side][vc][index];
                    queued[index] = 1'b1;
                  end
                end
                if (flop_live[stage][box][side][index]) begin
                  live[index] = 1'b1;
                  rank[index] = RankWidth'(2 * stage);
                end
              end
            end
          end
        end
        first_ahead = 1'b0;
        for (int unsigned slot = 0; slot <= DataFifoDepth; slot++) begin
          if (slots[0][slot] && (slots[1] & ((DataFifoDepth + 1)'(1) << slot)) == '0 &&
              (slots[1] & (((DataFifoDepth + 1)'(1) << slot) - 1'b1)) == '0) begin
            first_ahead = 1'b1;
          end
        end
      end

      always_comb begin
        if (!init_q) begin
          if (live == 2'b11) begin
            assert (rank[0] < rank[1] || (queued == 2'b11 && queue[0] == queue[1] &&
                    rank[0] == rank[1] && first_ahead));
          end
          assert (!head_injected_q[1] || head_injected_q[0]);
          if (head_delivered_q[1] != '0) begin
            assert (!live[0]);
          end
        end
      end
    end
  end

  // Two-flit worm through every stage
  // The first watched word is the tail right behind its head. Its arrival counts once
  // the stage-m box of its source and the stage-0 box of its egress port are in the
  // path, and the cover waits for every sender's credits to be home again.
  logic watch_head_last_q;
  logic worm_two_q;
  logic worm_through_q;
  logic worm_through;
  logic credits_home;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      watch_head_last_q <= 1'b0;
      worm_two_q        <= 1'b0;
      worm_through_q    <= 1'b0;
    end else begin
      if (env_flit[env_watch_port].valid && (env_flit[env_watch_port].vc == env_watch_vc)) begin
        watch_head_last_q <= env_flit[env_watch_port].head && !env_flit[env_watch_port].tail;
      end
      if (watch_inject[0]) begin
        worm_two_q <= watch_head_last_q && env_flit[env_watch_port].tail &&
            !env_flit[env_watch_port].head;
      end
      worm_through_q <= worm_through_q || worm_through;
    end
  end

  always_comb begin
    worm_through = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (arrive[0][port] && fabric_rx_flit[port].tail && worm_two_q &&
          u_fabric.stagem_in_path[env_watch_port>>1] && fabric_all_stage0_active[port>>1]) begin
        worm_through = 1'b1;
      end
    end
    credits_home = 1'b1;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        if (port_count_q[port][vc] != CreditWidth'(depth_of(vc))) credits_home = 1'b0;
      end
    end
  end

  logic [StageM:0][NumPorts-1:0][NumVcs-1:0] link_home;

  for (genvar level = 0; level <= StageM; level++) begin : g_home
    for (genvar label = 0; label < NumPorts; label++) begin : g_label
      for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
        assign link_home[level][label][vc] =
            g_level[level].g_label[label].sender_count[vc] == CreditWidth'(depth_of(
            vc
        ));
      end
    end
  end

  always_comb begin
    if ((SinglePath || CoverWorm) && !init_q) begin
      cover (worm_through);
    end
    if (SinglePath && !init_q) begin
      cover (worm_through_q && credits_home && (link_home == '1));
    end
  end

  // Links checked with a flit on them behind a box that has switched into the path
  logic [NumBoxes-1:0] stagem_link_seen;
  logic [NumBoxes-1:0] stage0_link_seen;

  for (genvar box = 0; box < NumBoxes; box++) begin : g_switch_seen
    logic stagem_switched_q;
    logic stage0_switched_q;

    always_ff @(posedge clk_i) begin
      if (init_q) begin
        stagem_switched_q <= 1'b0;
        stage0_switched_q <= 1'b0;
      end else begin
        if (u_fabric.g_stagem[box].u_switch.state_q == 3'd3) stagem_switched_q <= 1'b1;
        if (u_fabric.g_stage0[box].u_switch.state_q == 3'd3) stage0_switched_q <= 1'b1;
      end
    end

    assign stagem_link_seen[box] = stagem_switched_q && u_fabric.stagem_in_path[box] &&
        u_fabric.link_flit[StageM][2*box].valid && g_level[StageM].g_label[2*box].link_live;
    assign stage0_link_seen[box] = stage0_switched_q && fabric_all_stage0_active[box] &&
        u_fabric.link_flit[0][2*box].valid && g_level[0].g_label[2*box].link_live;
  end

  always_comb begin
    if (CheckLinks && !init_q) begin
      if (!SinglePath) begin
        cover (forced_head != '0);
      end
      if (FreeSwitch) begin
        cover (stagem_link_seen != '0);
        cover (stage0_link_seen != '0);
      end
    end
  end

endmodule
