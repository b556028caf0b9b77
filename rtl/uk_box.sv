// Two-by-two interchange box with two VCs, multicast and cut-through switching.
module uk_box
  import uk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [StageWidth-1:0] stage_i,  // 0 .. log2 of NumPorts, the top value is stage m
    input logic [AddrWidth-1:0] box_index_i,  // 0 .. NumPorts/2-1, tied to a constant
    input uk_flit_t [1:0] in_flit_i,
    output uk_link_rsp_t [1:0] in_rsp_o,
    output uk_flit_t [1:0] out_flit_o,  // flops
    input uk_link_rsp_t [1:0] out_rsp_i,
    input logic forced_i,  // partition firewall: straight only
    input logic [1:0] in_dead_i,  // close open worms as aborted, then ignore the input
    input logic [1:0] out_dead_i,  // purge
    input logic [1:0][NumVcs-1:0] out_hold_i,  // start no new worm on that output VC
    input logic [1:0] out_resync_i,  // counters held at 0, full again after the falling edge
    input logic [TimerWidth-1:0] watchdog_limit_i,
    input logic [1:0][GenWidth-1:0] in_gen_i,  // current generation of each input label
    output logic [1:0] in_parity_error_o,  // one-cycle event per error on input k
    output logic [1:0] in_misroute_o,
    output logic [1:0] in_overflow_o,
    output logic [1:0] in_firewall_drop_o,
    output logic [1:0] out_watchdog_o,  // watchdog event on output k (either VC)
    output logic [1:0][NumVcs-1:0] out_worm_open_o,  // output VC is between a head and its tail
    output logic [1:0][NumVcs-1:0] out_credits_home_o,  // output VC counter is full
    output logic [1:0] in_mcast_present_o,  // multicast flit queued or multicast worm open
    output logic [1:0] in_stale_o,  // previous-generation head queued, one cycle late
    output logic [1:0][NumVcs-1:0][$clog2(DataFifoDepth+1)-1:0] in_fifo_count_o,
    output logic [1:0][NumVcs-1:0][CreditWidth-1:0] out_credit_count_o
);

  localparam int unsigned NumSides = 2;
  localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1);

  // INPUTS
  logic [NumSides-1:0][NumVcs-1:0]                 fifo_valid;
  logic [NumSides-1:0][NumVcs-1:0]                 fifo_head;
  logic [NumSides-1:0][NumVcs-1:0]                 fifo_tail;
  logic [NumSides-1:0][NumVcs-1:0]                 fifo_poison;
  logic [NumSides-1:0][NumVcs-1:0]                 fifo_drop;
  logic [NumSides-1:0][NumVcs-1:0]                 fifo_mcast;
  logic [NumSides-1:0][NumVcs-1:0][           1:0] fifo_route;
  logic [NumSides-1:0][NumVcs-1:0][ DataWidth-1:0] fifo_data;
  logic [NumSides-1:0][NumVcs-1:0][CountWidth-1:0] fifo_count;
  logic [NumSides-1:0][NumVcs-1:0]                 fifo_pop;
  logic [NumSides-1:0][NumVcs-1:0]                 in_credit;
  logic [NumSides-1:0][NumVcs-1:0]                 in_empty;
  logic [NumSides-1:0][NumVcs-1:0]                 in_blocked_q;
  logic [NumSides-1:0]                             in_fifo_mcast;

  for (genvar side = 0; side < NumSides; side++) begin : g_in
    uk_box_in #(
        .InputIndex(side)
    ) u_in (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .stage_i        (stage_i),
        .box_index_i    (box_index_i),
        .link_flit_i    (in_flit_i[side]),
        .link_credit_o  (in_credit[side]),
        .link_empty_o   (in_empty[side]),
        .forced_i       (forced_i),
        .dead_i         (in_dead_i[side]),
        .gen_i          (in_gen_i[side]),
        .pop_i          (fifo_pop[side]),
        .head_valid_o   (fifo_valid[side]),
        .head_head_o    (fifo_head[side]),
        .head_tail_o    (fifo_tail[side]),
        .head_poison_o  (fifo_poison[side]),
        .head_drop_o    (fifo_drop[side]),
        .head_mcast_o   (fifo_mcast[side]),
        .head_route_o   (fifo_route[side]),
        .head_data_o    (fifo_data[side]),
        .fifo_count_o   (fifo_count[side]),
        .parity_error_o (in_parity_error_o[side]),
        .misroute_o     (in_misroute_o[side]),
        .overflow_o     (in_overflow_o[side]),
        .firewall_drop_o(in_firewall_drop_o[side]),
        .mcast_present_o(in_fifo_mcast[side]),
        .stale_o        (in_stale_o[side])
    );

    assign in_rsp_o[side].credit  = in_credit[side];
    assign in_rsp_o[side].empty   = in_empty[side];
    assign in_rsp_o[side].blocked = in_dead_i[side] ? '0 : in_blocked_q[side];
  end

  // OUTPUT CREDITS AND WATCHDOG
  logic [NumSides-1:0][NumVcs-1:0]                  credit_ok;
  logic [NumSides-1:0][NumVcs-1:0]                  credit_reload;
  logic [NumSides-1:0][NumVcs-1:0][CreditWidth-1:0] credit_count;
  logic [NumSides-1:0][NumVcs-1:0]                  out_sent;
  logic [NumSides-1:0][NumVcs-1:0]                  out_on_link;

  for (genvar side = 0; side < NumSides; side++) begin : g_out
    uk_box_out u_out (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rsp_i           (out_rsp_i[side]),
        .resync_i        (out_resync_i[side]),
        .dead_i          (out_dead_i[side]),
        .watchdog_limit_i(watchdog_limit_i),
        .send_i          (out_sent[side]),
        .on_link_i       (out_on_link[side]),
        .credit_ok_o     (credit_ok[side]),
        .credits_home_o  (out_credits_home_o[side]),
        .reload_o        (credit_reload[side]),
        .credit_count_o  (credit_count[side]),
        .watchdog_o      (out_watchdog_o[side])
    );
  end

  assign in_fifo_count_o    = fifo_count;
  assign out_credit_count_o = credit_count;

  // OUTPUT VC STATE
  logic [NumSides-1:0][NumVcs-1:0] owner_valid_q;  // an input feeds this output VC
  logic [NumSides-1:0][NumVcs-1:0] owner_q;  // that input, kept after release
  logic [NumSides-1:0][NumVcs-1:0] worm_open_q;  // downstream worm between head and tail
  logic [NumSides-1:0][NumVcs-1:0] worm_mcast_q;
  logic [NumSides-1:0][NumVcs-1:0] abort_pending_q;  // watchdog asked for an aborted tail

  // CLASSIFY FIFO HEADS
  logic [NumSides-1:0][NumVcs-1:0][NumSides-1:0] held;
  logic [NumSides-1:0][NumVcs-1:0] is_abort;
  logic [NumSides-1:0][NumVcs-1:0] is_drop;
  logic [NumSides-1:0][NumVcs-1:0] is_head;
  logic [NumSides-1:0][NumVcs-1:0] is_body;
  logic [NumSides-1:0][NumVcs-1:0][NumSides-1:0] target;
  logic [NumSides-1:0] bcast_request;

  always_comb begin
    for (int unsigned in_side = 0; in_side < NumSides; in_side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
          held[in_side][vc][out_side] = owner_valid_q[out_side][vc] &&
              (owner_q[out_side][vc] == 1'(in_side));
        end

        // A head that finds its own input's worm still open closes it first.
        is_abort[in_side][vc] = fifo_valid[in_side][vc] && fifo_head[in_side][vc] &&
            (|held[in_side][vc]);
        is_drop[in_side][vc] = fifo_valid[in_side][vc] && !is_abort[in_side][vc] &&
            fifo_drop[in_side][vc];
        is_head[in_side][vc] = fifo_valid[in_side][vc] && fifo_head[in_side][vc] &&
            !fifo_drop[in_side][vc] && !(|held[in_side][vc]);
        is_body[in_side][vc] = fifo_valid[in_side][vc] && !fifo_head[in_side][vc] &&
            !fifo_drop[in_side][vc];

        // A dead output is taken out of every route (purge).
        if (fifo_head[in_side][vc]) begin
          target[in_side][vc] = fifo_route[in_side][vc] & ~out_dead_i;
        end else begin
          target[in_side][vc] = held[in_side][vc] & ~out_dead_i;
        end
      end
      bcast_request[in_side] = is_head[in_side][VcData] && (&target[in_side][VcData]);
    end
  end

  // BROADCAST CHOICE
  // Only one broadcast head at a time competes for the outputs, and while it waits
  // every data VC is reserved for it, so unicast heads cannot starve it.
  logic [NumSides-1:0] bcast_grant;
  logic                bcast_waiting;
  logic                bcast_sent;

  uk_rr_arb #(
      .NumRequests(NumSides)
  ) u_bcast_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (bcast_request),
      .update_i     (bcast_sent),
      .grant_o      (bcast_grant),
      .grant_valid_o(bcast_waiting)
  );

  // HEAD ARBITRATION PER OUTPUT VC
  logic [NumSides-1:0][NumVcs-1:0]               out_free;
  logic [NumSides-1:0][NumVcs-1:0][NumSides-1:0] head_request;
  logic [NumSides-1:0][NumVcs-1:0][NumSides-1:0] head_grant;
  logic [NumSides-1:0][NumVcs-1:0]               head_sent;
  // The grant vectors alone are used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSides-1:0][NumVcs-1:0]               head_any;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        out_free[out_side][vc] = !worm_open_q[out_side][vc] && !abort_pending_q[out_side][vc] &&
            !out_hold_i[out_side][vc];
        for (int unsigned in_side = 0; in_side < NumSides; in_side++) begin
          head_request[out_side][vc][in_side] = is_head[in_side][vc] &&
              target[in_side][vc][out_side] && out_free[out_side][vc];
          if (vc == VcData) begin
            if (bcast_request[in_side]) begin
              head_request[out_side][vc][in_side] &= bcast_grant[in_side];
            end else begin
              head_request[out_side][vc][in_side] &= !bcast_waiting;
            end
          end
        end
      end
    end
  end

  for (genvar out_side = 0; out_side < NumSides; out_side++) begin : g_head_arb
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      uk_rr_arb #(
          .NumRequests(NumSides)
      ) u_head_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .request_i    (head_request[out_side][vc]),
          .update_i     (head_sent[out_side][vc]),
          .grant_o      (head_grant[out_side][vc]),
          .grant_valid_o(head_any[out_side][vc])
      );
    end
  end

  // READINESS
  // A flit is ready when every output it goes to has a credit and, for a head, has
  // granted it. A broadcast flit therefore asks for both outputs or neither.
  logic [NumSides-1:0][NumVcs-1:0] ready;

  always_comb begin
    for (int unsigned in_side = 0; in_side < NumSides; in_side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        ready[in_side][vc] = (is_head[in_side][vc] || is_body[in_side][vc]) &&
            (|target[in_side][vc]);
        for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
          if (target[in_side][vc][out_side]) begin
            if (!credit_ok[out_side][vc]) begin
              ready[in_side][vc] = 1'b0;
            end
            if (is_head[in_side][vc] && !head_grant[out_side][vc][in_side]) begin
              ready[in_side][vc] = 1'b0;
            end
          end
        end
      end
    end
  end

  // VC CHOICE PER OUTPUT
  // Aborted tails are rare and go first, then the two VCs take turns.
  logic [NumSides-1:0][NumVcs-1:0] candidate;
  logic [NumSides-1:0][NumVcs-1:0] candidate_source;
  logic [NumSides-1:0][NumVcs-1:0] abort_request;
  logic [NumSides-1:0][NumVcs-1:0] abort_send;
  logic [NumSides-1:0][NumVcs-1:0] vc_request;
  logic [NumSides-1:0][NumVcs-1:0] vc_grant;
  logic [NumSides-1:0][NumVcs-1:0] chosen;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSides-1:0]             vc_any;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        if (owner_valid_q[out_side][vc]) begin
          candidate_source[out_side][vc] = owner_q[out_side][vc];
          candidate[out_side][vc] = is_body[owner_q[out_side][vc]][vc] &&
              ready[owner_q[out_side][vc]][vc] &&
              target[owner_q[out_side][vc]][vc][out_side];
        end else begin
          candidate_source[out_side][vc] = head_grant[out_side][vc][1];
          candidate[out_side][vc] = |(head_grant[out_side][vc] &
              {ready[1][vc], ready[0][vc]} & {is_head[1][vc], is_head[0][vc]});
        end

        abort_request[out_side][vc] = credit_ok[out_side][vc] &&
            ((worm_open_q[out_side][vc] && !owner_valid_q[out_side][vc]) ||
             abort_pending_q[out_side][vc]);
      end

      abort_send[out_side][VcData] = abort_request[out_side][VcData];
      abort_send[out_side][VcAck] = abort_request[out_side][VcAck] &&
          !abort_request[out_side][VcData];
      vc_request[out_side] = (|abort_request[out_side]) ? '0 : candidate[out_side];
    end
  end

  for (genvar out_side = 0; out_side < NumSides; out_side++) begin : g_vc_arb
    uk_rr_arb #(
        .NumRequests(NumVcs)
    ) u_vc_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .request_i    (vc_request[out_side]),
        .update_i     (|(out_sent[out_side] & ~abort_send[out_side])),
        .grant_o      (vc_grant[out_side]),
        .grant_valid_o(vc_any[out_side])
    );

    assign chosen[out_side] = vc_grant[out_side] & vc_request[out_side];
  end

  // SEND AND POP
  logic [NumSides-1:0][NumVcs-1:0] go;
  logic [NumSides-1:0][NumVcs-1:0] flit_sent;
  logic [NumSides-1:0]             flit_source;
  logic [NumSides-1:0]             flit_vc;

  always_comb begin
    for (int unsigned in_side = 0; in_side < NumSides; in_side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        go[in_side][vc] = ready[in_side][vc];
        for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
          if (target[in_side][vc][out_side] && !(chosen[out_side][vc] &&
              candidate_source[out_side][vc] == 1'(in_side))) begin
            go[in_side][vc] = 1'b0;
          end
        end
        fifo_pop[in_side][vc] = is_drop[in_side][vc] || go[in_side][vc] ||
            ((is_head[in_side][vc] || is_body[in_side][vc]) && !(|target[in_side][vc]));
      end
    end

    for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
      flit_vc[out_side] = chosen[out_side][VcAck];
      flit_source[out_side] = candidate_source[out_side][flit_vc[out_side]];
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        flit_sent[out_side][vc] = chosen[out_side][vc] && go[candidate_source[out_side][vc]][vc];
        head_sent[out_side][vc] = flit_sent[out_side][vc] &&
            fifo_head[candidate_source[out_side][vc]][vc];
        out_sent[out_side][vc] = flit_sent[out_side][vc] || abort_send[out_side][vc];
      end
    end

    bcast_sent = |({go[1][VcData], go[0][VcData]} & bcast_request);
  end

  // OUTPUT VC STATE UPDATE
  logic [NumSides-1:0][NumVcs-1:0] owner_valid_d;
  logic [NumSides-1:0][NumVcs-1:0] owner_d;
  logic [NumSides-1:0][NumVcs-1:0] worm_open_d;
  logic [NumSides-1:0][NumVcs-1:0] worm_mcast_d;
  logic [NumSides-1:0][NumVcs-1:0] abort_pending_d;

  always_comb begin
    owner_valid_d = owner_valid_q;
    owner_d = owner_q;
    worm_open_d = worm_open_q;
    worm_mcast_d = worm_mcast_q;
    abort_pending_d = abort_pending_q;

    for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        if (abort_send[out_side][vc]) begin
          worm_open_d[out_side][vc] = 1'b0;
          abort_pending_d[out_side][vc] = 1'b0;
        end

        if (flit_sent[out_side][vc]) begin
          if (fifo_tail[candidate_source[out_side][vc]][vc]) begin
            owner_valid_d[out_side][vc] = 1'b0;
            worm_open_d[out_side][vc]   = 1'b0;
          end else if (fifo_head[candidate_source[out_side][vc]][vc]) begin
            owner_valid_d[out_side][vc] = 1'b1;
            owner_d[out_side][vc] = candidate_source[out_side][vc];
            worm_open_d[out_side][vc] = 1'b1;
            worm_mcast_d[out_side][vc] = fifo_mcast[candidate_source[out_side][vc]][vc];
          end
        end

        // Release leaves the worm open, so an aborted tail follows.
        if (owner_valid_q[out_side][vc] && (out_dead_i[out_side] ||
            in_dead_i[owner_q[out_side][vc]] || is_abort[owner_q[out_side][vc]][vc])) begin
          owner_valid_d[out_side][vc] = 1'b0;
        end

        if (credit_reload[out_side][vc] && !worm_open_d[out_side][vc]) begin
          abort_pending_d[out_side][vc] = 1'b1;
        end

        if (out_resync_i[out_side]) begin
          owner_valid_d[out_side][vc] = 1'b0;
          worm_open_d[out_side][vc] = 1'b0;
          abort_pending_d[out_side][vc] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= '0;
      owner_q <= '0;
      worm_open_q <= '0;
      worm_mcast_q <= '0;
      abort_pending_q <= '0;
    end else begin
      owner_valid_q <= owner_valid_d;
      owner_q <= owner_d;
      worm_open_q <= worm_open_d;
      worm_mcast_q <= worm_mcast_d;
      abort_pending_q <= abort_pending_d;
    end
  end

  assign out_worm_open_o = worm_open_q;

  // OUTPUT LINK FLOPS
  uk_flit_t [NumSides-1:0] out_flit_d;
  uk_flit_t [NumSides-1:0] out_flit_q;

  always_comb begin
    for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
      if (|abort_send[out_side]) begin
        out_flit_d[out_side] = make_flit(abort_send[out_side][VcAck], 1'b0, 1'b1, 1'b1, '0);
      end else if (|flit_sent[out_side]) begin
        out_flit_d[out_side] = make_flit(
          flit_vc[out_side],
          fifo_head[flit_source[out_side]][flit_vc[out_side]],
          fifo_tail[flit_source[out_side]][flit_vc[out_side]],
          fifo_poison[flit_source[out_side]][flit_vc[out_side]],
          fifo_data[flit_source[out_side]][flit_vc[out_side]]
        );
      end else begin
        out_flit_d[out_side] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_flit_q <= '0;
    end else begin
      out_flit_q <= out_flit_d;
    end
  end

  assign out_flit_o = out_flit_q;

  for (genvar side = 0; side < NumSides; side++) begin : g_on_link
    assign out_on_link[side][VcData] = out_flit_q[side].valid && !out_flit_q[side].vc;
    assign out_on_link[side][VcAck]  = out_flit_q[side].valid && out_flit_q[side].vc;
  end

  // INPUT STATUS
  // Blocked means a legitimate wait (no credit, output held, reserved or on hold), so a
  // head that is ready but loses the VC turn for a cycle is not reported.
  logic [NumSides-1:0][NumVcs-1:0] in_blocked_d;

  always_comb begin
    for (int unsigned in_side = 0; in_side < NumSides; in_side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        in_blocked_d[in_side][vc] = (is_head[in_side][vc] || is_body[in_side][vc]) &&
            (|target[in_side][vc]) && !ready[in_side][vc];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_blocked_q <= '0;
    end else begin
      in_blocked_q <= in_blocked_d;
    end
  end

  // MULTICAST PRESENCE
  always_comb begin
    for (int unsigned in_side = 0; in_side < NumSides; in_side++) begin
      in_mcast_present_o[in_side] = in_fifo_mcast[in_side];
      for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
        if (worm_open_q[out_side][VcData] && worm_mcast_q[out_side][VcData] &&
            owner_q[out_side][VcData] == 1'(in_side) && !out_dead_i[out_side]) begin
          in_mcast_present_o[in_side] = 1'b1;
        end
      end
    end
  end

endmodule
