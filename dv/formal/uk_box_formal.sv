// Proof harness for one uk_box with credited link partners and free faults.
module uk_box_formal
  import uk_pkg::*;
#(
    parameter bit CheckCredits = 1'b1,
    parameter bit CheckDelivery = 1'b1,
    parameter bit CheckShadow = 1'b1,
    parameter bit CheckContract = 1'b1,
    parameter bit FreeInputs = 1'b0,
    parameter bit CheckWatch = 1'b0,
    localparam int unsigned NumSides = 2,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1)
) (
    input logic                                         clk_i,
    input logic         [StageWidth-1:0]                stage_i,
    input logic         [ AddrWidth-1:0]                box_index_i,
    input uk_flit_t     [  NumSides-1:0]                in_flit_i,
    input logic                                         forced_i,
    input logic         [  NumSides-1:0]                in_dead_i,
    input logic         [  NumSides-1:0]                out_dead_i,
    input logic         [  NumSides-1:0][   NumVcs-1:0] out_hold_i,
    input logic         [  NumSides-1:0]                out_resync_i,
    input logic         [TimerWidth-1:0]                watchdog_limit_i,
    input logic         [  NumSides-1:0][ GenWidth-1:0] in_gen_i,
    input logic         [  NumSides-1:0][   NumVcs-1:0] rx_pop_i,          // downstream FIFO pops
    input logic         [  NumSides-1:0][   NumVcs-1:0] rx_blocked_i,
    input logic         [  NumSides-1:0][   NumVcs-1:0] pick_i,
    input uk_link_rsp_t [  NumSides-1:0]                out_rsp_free_i,    // with free inputs
    input logic         [           1:0][DataWidth-1:0] watch_header_i     // watched heads
);

  function automatic int unsigned depth_of(input int unsigned vc);
    return (vc == VcData) ? DataFifoDepth : AckFifoDepth;
  endfunction

  // RESET
  // One reset cycle at the start, then none.
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // DEVICE
  uk_link_rsp_t [NumSides-1:0]                              in_rsp;
  uk_flit_t     [NumSides-1:0]                              out_flit;
  uk_link_rsp_t [NumSides-1:0]                              out_rsp;
  logic         [NumSides-1:0]                              in_parity_error;
  logic         [NumSides-1:0]                              in_misroute;
  logic         [NumSides-1:0]                              in_overflow;
  logic         [NumSides-1:0]                              in_firewall_drop;
  logic         [NumSides-1:0]                              out_watchdog;
  logic         [NumSides-1:0][NumVcs-1:0]                  out_worm_open;
  logic         [NumSides-1:0][NumVcs-1:0]                  out_credits_home;
  logic         [NumSides-1:0]                              in_mcast_present;
  logic         [NumSides-1:0]                              in_stale;
  logic         [NumSides-1:0][NumVcs-1:0][ CountWidth-1:0] in_fifo_count;
  logic         [NumSides-1:0][NumVcs-1:0][CreditWidth-1:0] out_credit_count;

  uk_box u_box (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .stage_i           (stage_i),
      .box_index_i       (box_index_i),
      .in_flit_i         (in_flit_i),
      .in_rsp_o          (in_rsp),
      .out_flit_o        (out_flit),
      .out_rsp_i         (out_rsp),
      .forced_i          (forced_i),
      .in_dead_i         (in_dead_i),
      .out_dead_i        (out_dead_i),
      .out_hold_i        (out_hold_i),
      .out_resync_i      (out_resync_i),
      .watchdog_limit_i  (watchdog_limit_i),
      .in_gen_i          (in_gen_i),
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

  // CONTRACT
  // Proved with free inputs (FreeInputs), where only the firewall bit keeps its rule.
  uk_box_contract #(
      .Assume     (1'b0),
      .CheckCounts(CheckContract),
      .CheckSource(CheckContract)
  ) u_contract (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .stage_i           (stage_i),
      .in_flit_i         (in_flit_i),
      .in_rsp_o          (in_rsp),
      .out_flit_o        (out_flit),
      .out_rsp_i         (out_rsp),
      .forced_i          (forced_i),
      .in_dead_i         (in_dead_i),
      .out_resync_i      (out_resync_i),
      .out_worm_open_o   (out_worm_open),
      .out_credits_home_o(out_credits_home),
      .in_fifo_count_o   (in_fifo_count),
      .out_credit_count_o(out_credit_count)
  );

  // WATCHED-HEAD RULE
  logic [NumSides-1:0][NumVcs-1:0][1:0][CountWidth:0] watch_held;
  logic [NumSides-1:0][NumVcs-1:0][1:0][1:0] watch_route;
  logic [NumSides-1:0][NumVcs-1:0][1:0][DataFifoDepth:0] watch_slot;
  logic [NumSides-1:0] watch_out;
  logic [NumSides-1:0] watch_rule;
  logic [NumSides-1:0][NumVcs-1:0] watch_flush;

  uk_box_watch_contract #(
      .Assume(1'b0),
      .Check (CheckWatch)
  ) u_watch_contract (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .stage_i        (stage_i),
      .box_index_i    (box_index_i),
      .in_flit_i      (in_flit_i),
      .out_flit_o     (out_flit),
      .in_dead_i      (in_dead_i),
      .in_fifo_count_o(in_fifo_count),
      .watch_header_i (watch_header_i),
      .watch_held_o   (watch_held),
      .watch_route_o  (watch_route),
      .watch_slot_o   (watch_slot),
      .watch_out_o    (watch_out),
      .rule_o         (watch_rule),
      .flush_o        (watch_flush)
  );

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assume (watch_header_i == $past(watch_header_i));
    end
  end

  // WATCHED FLIT AND ACCOUNTING
  logic [NumSides-1:0][NumVcs-1:0] pop_legal;
  logic [NumSides-1:0]             out_plain;
  logic [NumSides-1:0]             out_explained;
  logic [NumSides-1:0]             out_straight;
  logic [NumSides-1:0]             in_worm_open;
  logic                            watch_busy;
  logic                            watch_check;
  logic [NumSides-1:0]             watch_expect;
  logic [NumSides-1:0]             watch_match;

  uk_box_watch u_watch (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .stage_i           (stage_i),
      .in_flit_i         (in_flit_i),
      .out_flit_o        (out_flit),
      .in_dead_i         (in_dead_i),
      .out_dead_i        (out_dead_i),
      .out_resync_i      (out_resync_i),
      .in_parity_error_o (in_parity_error),
      .in_misroute_o     (in_misroute),
      .in_firewall_drop_o(in_firewall_drop),
      .in_fifo_count_o   (in_fifo_count),
      .pick_i            (pick_i),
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

  // CONFIGURATION
  // Stage and box number are constants of the instance.
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assume (stage_i == $past(stage_i));
      assume (box_index_i == $past(box_index_i));
    end
  end

  always_comb begin
    assume (stage_i <= StageWidth'(LogPorts));
    assume (box_index_i < AddrWidth'(NumPorts / 2));
  end

  // The firewall bit changes only while the box is drained.
  logic box_drained;

  always_comb begin
    box_drained = (in_fifo_count == '0) && (out_worm_open == '0) && !out_flit[0].valid &&
        !out_flit[1].valid && (in_worm_open == '0);
  end

  logic forced_q;
  logic box_drained_q;

  always_ff @(posedge clk_i) begin
    forced_q      <= forced_i;
    box_drained_q <= box_drained;
    if (!init_q && forced_i != forced_q) begin
      assume (box_drained_q && box_drained);
    end
  end

  // UPSTREAM SENDERS
  // Each input link has a sender that spends a credit per flit. While the link is dead the
  // sender purges and may put anything on it. After the mark falls it stays in resync,
  // sending nothing, until the box reports both FIFOs empty with the link idle for two
  // cycles, and then starts full. A flit that fails framing parity is lost with its credit.
  logic [NumSides-1:0][NumVcs-1:0][CreditWidth-1:0] sender_count_q;
  logic [NumSides-1:0][NumVcs-1:0][CreditWidth-1:0] sender_lost_q;
  logic [NumSides-1:0]                              sender_dead_q;
  logic [NumSides-1:0]                              sender_revive_q;
  logic [NumSides-1:0]                              sender_quiet_q;
  logic [NumSides-1:0]                              sender_live;
  logic [NumSides-1:0]                              sender_quiet;
  logic [NumSides-1:0][NumVcs-1:0]                  sender_send;
  logic [NumSides-1:0]                              sender_frame_bad;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      sender_live[side] = !in_dead_i[side] && !sender_dead_q[side] && !sender_revive_q[side];
      sender_quiet[side] = (in_rsp[side].empty == '1) && !in_flit_i[side].valid;
      sender_frame_bad[side] = in_flit_i[side].frame_parity != frame_parity(
          in_flit_i[side].vc, in_flit_i[side].head, in_flit_i[side].tail, in_flit_i[side].poison);
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        sender_send[side][vc] = in_flit_i[side].valid && (in_flit_i[side].vc == 1'(vc));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          sender_count_q[side][vc] <= CreditWidth'(depth_of(vc));
        end
      end
      sender_lost_q   <= '0;
      sender_dead_q   <= '0;
      sender_revive_q <= '0;
      sender_quiet_q  <= '0;
    end else begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        sender_dead_q[side]  <= in_dead_i[side];
        sender_quiet_q[side] <= sender_quiet[side];
        if (sender_dead_q[side] && !in_dead_i[side]) begin
          sender_revive_q[side] <= 1'b1;
        end else if (sender_quiet[side] && sender_quiet_q[side]) begin
          sender_revive_q[side] <= 1'b0;
        end
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          if (!sender_live[side]) begin
            sender_count_q[side][vc] <= CreditWidth'(depth_of(vc));
            sender_lost_q[side][vc]  <= '0;
          end else begin
            sender_count_q[side][vc] <= sender_count_q[side][vc] -
                CreditWidth'(sender_send[side][vc]) + CreditWidth'(in_rsp[side].credit[vc]);
            if (sender_send[side][vc] && sender_frame_bad[side]) begin
              sender_lost_q[side][vc] <= sender_lost_q[side][vc] + 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      if (!FreeInputs && (init_q || sender_revive_q[side])) begin
        assume (!in_flit_i[side].valid);
      end
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        if (!FreeInputs && sender_live[side] && sender_send[side][vc]) begin
          assume (sender_count_q[side][vc] != '0);
        end
      end
    end
  end

  // DOWNSTREAM RECEIVERS
  // Each output link ends in a credited FIFO of the box's depth that pops at will. A dead
  // link's receiver ignores the link, flushes one entry a cycle and returns no credit.
  logic [NumSides-1:0][NumVcs-1:0][CountWidth-1:0] rx_count_q;
  logic [NumSides-1:0][NumVcs-1:0]                 rx_credit_q;
  logic [NumSides-1:0]                             rx_dead_q;
  logic [NumSides-1:0][NumVcs-1:0]                 rx_push;
  logic [NumSides-1:0][NumVcs-1:0]                 rx_pop;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        rx_push[side][vc] = out_flit[side].valid && (out_flit[side].vc == 1'(vc)) &&
            !out_dead_i[side];
        rx_pop[side][vc] = (rx_count_q[side][vc] != '0) && (rx_pop_i[side][vc] || out_dead_i[side]);
        out_rsp[side].credit[vc] = rx_credit_q[side][vc] && !out_dead_i[side] && !rx_dead_q[side];
        out_rsp[side].empty[vc] = (rx_count_q[side][vc] == '0) || out_dead_i[side];
        out_rsp[side].blocked[vc] = rx_blocked_i[side][vc] && !out_dead_i[side];
        if (FreeInputs) begin
          out_rsp[side] = out_rsp_free_i[side];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      rx_count_q  <= '0;
      rx_credit_q <= '0;
      rx_dead_q   <= '0;
    end else begin
      rx_dead_q <= out_dead_i;
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          rx_credit_q[side][vc] <= rx_pop[side][vc];
          rx_count_q[side][vc] <= rx_count_q[side][vc] + CountWidth'(rx_push[side][vc]) -
              CountWidth'(rx_pop[side][vc]);
        end
      end
    end
  end

  // Output resync follows the fabric's rules: raised from the cycle after a dead mark
  // falls until the receiver is quiet, and it falls only after two quiet cycles.
  logic [NumSides-1:0] rx_quiet;
  logic [NumSides-1:0] rx_quiet_q;
  logic [NumSides-1:0] rx_quiet_qq;
  logic [NumSides-1:0] out_revive_q;
  logic [NumSides-1:0] out_resync_q;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      rx_quiet[side] = (out_rsp[side].empty == '1) && !out_flit[side].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      rx_quiet_q   <= '0;
      rx_quiet_qq  <= '0;
      out_revive_q <= '0;
      out_resync_q <= '0;
    end else begin
      rx_quiet_q   <= rx_quiet;
      rx_quiet_qq  <= rx_quiet_q;
      out_resync_q <= out_resync_i;
      for (int unsigned side = 0; side < NumSides; side++) begin
        if (rx_dead_q[side] && !out_dead_i[side]) begin
          out_revive_q[side] <= 1'b1;
        end else if (rx_quiet[side] && rx_quiet_q[side]) begin
          out_revive_q[side] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      if (!FreeInputs && !init_q && out_revive_q[side]) begin
        assume (out_resync_i[side]);
      end
      if (!FreeInputs && !init_q && out_resync_q[side] && !out_resync_i[side]) begin
        assume (rx_quiet_q[side] && rx_quiet_qq[side]);
      end
    end
  end

  // CREDIT CONSERVATION
  // Input link: sender credits, flit on the link (still in the sender count), FIFO entries,
  // credit on its way back and credits lost to framing errors add up to the depth.
  always_comb begin
    if (CheckCredits && !init_q) begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          if (sender_live[side]) begin
            assert ((CountWidth + 1)'(sender_count_q[side][vc]) +
                    (CountWidth + 1)'(in_fifo_count[side][vc]) +
                    (CountWidth + 1)'(in_rsp[side].credit[vc]) +
                    (CountWidth + 1)'(sender_lost_q[side][vc]) ==
                    (CountWidth + 1)'(depth_of(vc)));
          end
        end
      end
    end
  end

  // Pops seen at the ports move the occupancy by 0 or 1 a cycle.
  always_comb begin
    if (CheckCredits && !init_q) begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          assert (pop_legal[side][vc]);
        end
      end
    end
  end

  // Output link: box credits, flit in the output flop, receiver entries and credit on its
  // way back add up to the depth, outside a dead mark, its revival and resync.
  logic [NumSides-1:0] out_live;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      out_live[side] = !out_dead_i[side] && !rx_dead_q[side] && !out_revive_q[side] &&
          !out_resync_i[side] && !out_resync_q[side];
    end
  end

  always_comb begin
    if (CheckCredits && !init_q) begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          if (out_live[side]) begin
            assert ((CountWidth + 1)'(out_credit_count[side][vc]) +
                    (CountWidth + 1)'(out_flit[side].valid && (out_flit[side].vc == 1'(vc))) +
                    (CountWidth + 1)'(rx_count_q[side][vc]) +
                    (CountWidth + 1)'(rx_credit_q[side][vc]) ==
                    (CountWidth + 1)'(depth_of(vc)));
          end
        end
      end
    end
  end

  // EXACTLY ONCE AND IN ORDER
  always_comb begin
    if (CheckDelivery && !init_q) begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        assert (!out_plain[side] || out_explained[side]);
        assert (!watch_expect[side] || watch_match[side]);
      end
    end
  end

  // PARTITION FIREWALL
  always_comb begin
    if (CheckDelivery && !init_q && forced_i) begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        assert (!out_plain[side] || out_straight[side]);
      end
    end
  end

  // INDUCTION STRENGTHENING
  // The shadow queues of the tracker run one cycle behind the FIFOs. The entries still
  // queued now are the shadow slots after the pop seen last cycle, then the arrival
  // waiting to be written. Each is tied to its FIFO slot and to the worm and output
  // ownership state of the box, so the delivery properties become inductive. The slots of
  // the cycle before sit from the read pointer less that pop. Both depths are powers of
  // two, so the pointer wraps by itself.
  localparam int unsigned QueueSlots = DataFifoDepth + 1;

  // Bit positions of the FIFO entry of uk_box_in
  localparam int unsigned EntryPoisonBit = DataWidth;
  localparam int unsigned EntryTailBit = DataWidth + 1;
  localparam int unsigned EntryHeadBit = DataWidth + 2;
  localparam int unsigned EntryRouteLow = DataWidth + 3;
  localparam int unsigned EntryDropBit = DataWidth + 6;
  localparam int unsigned SourceLow = 18;  // header.source in the data word

  typedef struct packed {
    logic       head;
    logic       drop;
    logic       watched;
    logic [1:0] route;
  } shadow_entry_t;

  logic [NumSides-1:0] event_drop;

  assign event_drop = in_parity_error | in_misroute | in_firewall_drop;

  // Watched marks over all queues, popped entry of last cycle included
  logic [NumSides-1:0][NumVcs-1:0][2:0] watched_count;

  always_comb begin
    if (CheckShadow && !init_q) begin
      assert (u_box.owner_valid_q == (u_box.owner_valid_q & u_box.worm_open_q));
      assert ((u_box.abort_pending_q & (u_box.owner_valid_q | u_box.worm_open_q)) == '0);
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          if (u_watch.busy_q && side == 32'(u_watch.watch_side_q) &&
              vc == 32'(u_watch.watch_vc_q)) begin
            assert (watched_count[side][vc] == 3'd1);
          end else begin
            assert (watched_count[side][vc] == 3'd0);
          end
        end
      end
      if (u_watch.busy_q) begin
        assert (u_watch.watch_flit_q.vc == u_watch.watch_vc_q);
      end
    end
  end

  for (genvar side = 0; side < NumSides; side++) begin : g_shadow
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      localparam int unsigned Depth = (vc == VcData) ? DataFifoDepth : AckFifoDepth;
      localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
      logic          [  PtrWidth-1:0]               read_ptr_last;
      logic          [QueueSlots-1:0]               lag_valid;  // shadow slots and arrival
      shadow_entry_t [QueueSlots-1:0]               lag_entry;
      logic          [QueueSlots-1:0][PtrWidth-1:0] lag_slot;
      logic          [QueueSlots-1:0]               cur_valid;  // entries queued now
      shadow_entry_t [QueueSlots-1:0]               cur_entry;
      logic          [QueueSlots-1:0]               cur_front_run;  // no head ahead
      logic                                         worm_live;
      logic                                         any_queued;
      logic                                         head_queued;
      shadow_entry_t                                last_entry;
      logic          [  PtrWidth-1:0]               last_slot;

      assign read_ptr_last = u_box.g_in[side].u_in.g_vc[vc].u_fifo.read_ptr_q -
          PtrWidth'(u_watch.pop_prev[side][vc]);

      always_comb begin
        for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
          lag_slot[slot] = PtrWidth'(read_ptr_last + slot);
          if (slot < Depth && CountWidth'(slot) < u_watch.count_q[side][vc]) begin
            lag_valid[slot] = 1'b1;
            lag_entry[slot] = u_watch.shadow_q[side][vc][slot];
          end else if (CountWidth'(slot) == u_watch.count_q[side][vc]) begin
            lag_valid[slot] = u_watch.accept_q[side][vc];
            lag_entry[slot] = u_watch.arrival_q[side][vc];
            if (lag_entry[slot].head) begin
              lag_entry[slot].drop = event_drop[side];
            end
          end else begin
            lag_valid[slot] = 1'b0;
            lag_entry[slot] = '0;
          end
        end

        cur_valid = '0;
        cur_entry = '0;
        for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
          if (slot + 32'(u_watch.pop_prev[side][vc]) < QueueSlots) begin
            cur_valid[slot] = lag_valid[slot+32'(u_watch.pop_prev[side][vc])];
            cur_entry[slot] = lag_entry[slot+32'(u_watch.pop_prev[side][vc])];
          end
        end

        cur_front_run[0] = 1'b1;
        for (int unsigned slot = 1; slot < QueueSlots; slot++) begin
          cur_front_run[slot] = cur_front_run[slot-1] && !cur_entry[slot-1].head;
        end

        watched_count[side][vc] = '0;
        for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
          if (lag_valid[slot] && lag_entry[slot].watched) begin
            watched_count[side][vc] = watched_count[side][vc] + 1'b1;
          end
        end

        any_queued  = |cur_valid;
        head_queued = 1'b0;
        last_entry  = '0;
        last_slot   = '0;
        for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
          if (cur_valid[slot]) begin
            last_entry  = cur_entry[slot];
            last_slot   = PtrWidth'(read_ptr_last + slot + 32'(u_watch.pop_prev[side][vc]));
            head_queued = head_queued || cur_entry[slot].head;
          end
        end
      end

      assign worm_live = u_watch.worm_open_q[side][vc] && !u_watch.worm_discard[side][vc];

      always_comb begin
        if (CheckShadow && !init_q) begin
          // FIFO slots and counts
          assert (in_fifo_count[side][vc] <= CountWidth'(Depth));
          assert (u_watch.count_q[side][vc] <= CountWidth'(Depth));
          assert (u_box.g_in[side].u_in.g_vc[vc].u_fifo.write_ptr_q ==
                  PtrWidth'(u_box.g_in[side].u_in.g_vc[vc].u_fifo.read_ptr_q + in_fifo_count[side][vc]));
          assert (pop_legal[side][vc]);
          assert (!u_watch.pop_prev[side][vc] || u_watch.count_q[side][vc] != '0);
          assert (!u_watch.arrival_q[side][vc].watched || u_watch.accept_q[side][vc]);
          for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
            if (lag_valid[slot]) begin
              assert (lag_entry[slot].head ==
                  u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot]][EntryHeadBit]);
              assert (lag_entry[slot].drop ==
                  u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot]][EntryDropBit]);
              if (lag_entry[slot].head) begin
                assert (lag_entry[slot].route ==
                    u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot]][EntryRouteLow+:2]);
              end
              if (lag_entry[slot].watched) begin
                assert (u_watch.watch_flit_q.data ==
                    u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot]][DataWidth-1:0]);
                assert (u_watch.watch_flit_q.head ==
                    u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot]][EntryHeadBit]);
                assert (u_watch.watch_flit_q.tail ==
                    u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot]][EntryTailBit]);
                assert (u_watch.watch_flit_q.poison ==
                    u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot]][EntryPoisonBit]);
              end
            end
          end

          // Input worms
          assert (u_watch.worm_open_q[side][vc] == u_box.g_in[side].u_in.worm_open_q[vc]);
          assert (u_box.g_in[side].u_in.worm_discard_q[vc] == u_watch.worm_discard[side][vc]);
          assert (!u_watch.worm_pending_q[side][vc] || u_watch.worm_open_q[side][vc]);

          // Worm routes along the queue
          if (worm_live && any_queued) begin
            assert (!last_entry.drop && last_entry.route == u_watch.worm_route_q[side][vc]);
          end
          if (worm_live && any_queued) begin
            assert (!u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[last_slot][EntryTailBit]);
          end
          for (int unsigned slot = 1; slot < QueueSlots; slot++) begin
            if (lag_valid[slot] && !lag_entry[slot].head && !lag_entry[slot].drop) begin
              assert (lag_valid[slot-1] && !lag_entry[slot-1].drop &&
                      lag_entry[slot-1].route == lag_entry[slot].route);
              assert (!u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot-1]][EntryTailBit]);
            end
          end

          // Output ownership against the front of the queue
          for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
            if (u_box.held[side][vc][out_side]) begin
              if (cur_valid[0] && !cur_entry[0].head && !cur_entry[0].drop) begin
                assert (cur_entry[0].route[out_side]);
              end
              if (!any_queued && worm_live) begin
                assert (u_watch.worm_route_q[side][vc][out_side]);
              end
            end
            if (worm_live && !head_queued) begin
              if (u_watch.worm_route_q[side][vc][out_side] &&
                  !u_watch.worm_fault_q[side][vc][out_side]) begin
                assert (u_box.held[side][vc][out_side]);
              end
            end
            for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
              if (cur_valid[slot] && cur_front_run[slot] && cur_entry[slot].watched &&
                  !cur_entry[slot].head && !cur_entry[slot].drop &&
                  cur_entry[slot].route[out_side] && !u_watch.watch_exempt_q[out_side]) begin
                assert (u_box.held[side][vc][out_side]);
              end
            end
          end

          // Source bit of every queued head that goes on, for the contract's source rule
          if (stage_i != '0 && stage_i < StageWidth'(LogPorts)) begin
            for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
              if (lag_valid[slot] && lag_entry[slot].head && !lag_entry[slot].drop) begin
                assert (u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[lag_slot[slot]][SourceLow+stage_i] ==
                        1'(side));
              end
            end
          end

          // Firewall
          if (forced_i) begin
            for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
              if (lag_valid[slot] && lag_entry[slot].head && !lag_entry[slot].drop) begin
                assert (lag_entry[slot].route == (side == 0 ? 2'b01 : 2'b10));
              end
            end
            assert (!u_box.held[side][vc][1-side]);
            if (worm_live) begin
              assert (u_watch.worm_route_q[side][vc] == (side == 0 ? 2'b01 : 2'b10));
            end
          end
        end
      end
    end
  end

  // WATCH MARKS AGAINST THE FIFO SLOTS
  // Each mark of the watched-head rule sits on the FIFO slot it stands for, with the
  // route and drop bits the box stored for that head, so the rule becomes inductive.
  for (genvar side = 0; side < NumSides; side++) begin : g_watch_slot
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      localparam int unsigned Depth = (vc == VcData) ? DataFifoDepth : AckFifoDepth;
      localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
      logic [PtrWidth-1:0] read_ptr_last;
      logic                slot_valid    [DataFifoDepth+1];
      logic [PtrWidth-1:0] slot_ptr      [DataFifoDepth+1];

      assign read_ptr_last = u_box.g_in[side].u_in.g_vc[vc].u_fifo.read_ptr_q -
          PtrWidth'(u_watch_contract.pop_prev[side][vc]);

      always_comb begin
        for (int unsigned slot = 0; slot <= DataFifoDepth; slot++) begin
          slot_ptr[slot] = PtrWidth'(read_ptr_last + slot);
          slot_valid[slot] = slot <= Depth &&
              (CountWidth'(slot) < u_watch_contract.count_q[side][vc] ||
               (CountWidth'(slot) == u_watch_contract.count_q[side][vc] &&
                u_watch_contract.accept_q[side][vc]));
        end
      end

      always_comb begin
        if (CheckWatch && !init_q) begin
          assert (in_fifo_count[side][vc] <= CountWidth'(Depth));
          assert (u_watch_contract.count_q[side][vc] <= CountWidth'(Depth));
          assert (u_box.g_in[side].u_in.g_vc[vc].u_fifo.write_ptr_q ==
                  PtrWidth'(u_box.g_in[side].u_in.g_vc[vc].u_fifo.read_ptr_q + in_fifo_count[side][vc]));
          assert (pop_legal[side][vc]);
          assert (!u_watch_contract.pop_prev[side][vc] || u_watch_contract.count_q[side][vc] != '0);
          assert (!u_watch_contract.accept_q[side][vc] ||
                  u_watch_contract.count_q[side][vc] < CountWidth'(Depth));
          for (int unsigned slot = 0; slot <= DataFifoDepth; slot++) begin
            for (int unsigned index = 0; index < 2; index++) begin
              if (slot_valid[slot]) begin
                assert (watch_slot[side][vc][index][slot] == (
                    u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[slot_ptr[slot]][EntryHeadBit] &&
                    u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[slot_ptr[slot]][DataWidth-1:0] ==
                    watch_header_i[index]));
                if (watch_slot[side][vc][index][slot]) begin
                  assert (u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[slot_ptr[slot]][EntryRouteLow+:2] ==
                          u_watch_contract.tag_route[side][vc][index]);
                  if (u_watch_contract.misrouted[side][vc][index]) begin
                    assert (u_box.g_in[side].u_in.g_vc[vc].u_fifo.storage_q[slot_ptr[slot]][EntryDropBit]);
                  end
                end
              end else begin
                assert (!watch_slot[side][vc][index][slot]);
              end
            end
          end
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (CheckDelivery && !init_q) begin
      cover (watch_expect == 2'b11 && watch_match == 2'b11);
      cover (forced_i && watch_expect != '0 && watch_match == watch_expect);
      cover (watch_check && !(|watch_expect));
      cover (watch_out == 2'b11);
    end
  end

endmodule
