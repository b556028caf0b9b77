// Port-level flit accounting and watched-flit tracker for one uk_box.
module uk_box_watch
  import uk_pkg::*;
#(
    localparam int unsigned NumSides   = 2,
    localparam int unsigned LogPorts   = $clog2(NumPorts),
    localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [StageWidth-1:0] stage_i,
    input uk_flit_t [NumSides-1:0] in_flit_i,
    input uk_flit_t [NumSides-1:0] out_flit_o,
    input logic [NumSides-1:0] in_dead_i,
    input logic [NumSides-1:0] out_dead_i,
    input logic [NumSides-1:0] out_resync_i,
    input logic [NumSides-1:0] in_parity_error_o,
    input logic [NumSides-1:0] in_misroute_o,
    input logic [NumSides-1:0] in_firewall_drop_o,
    input logic [NumSides-1:0][NumVcs-1:0][CountWidth-1:0] in_fifo_count_o,
    input logic [NumSides-1:0][NumVcs-1:0] pick_i,  // watch this arrival

    // POP AND ACCOUNTING
    output logic [NumSides-1:0][NumVcs-1:0] pop_legal_o,      // occupancy moved by push less 0 or 1
    output logic [NumSides-1:0]             out_plain_o,      // output flit that is no aborted tail
    output logic [NumSides-1:0]             out_explained_o,  // a pop last cycle routed here
    output logic [NumSides-1:0]             out_straight_o,   // explained by the same-side input
    output logic [NumSides-1:0]             in_worm_open_o,   // input worm open on either VC

    // WATCHED FLIT
    output logic                watch_busy_o,
    output logic                watch_check_o,   // watched flit left its FIFO last cycle
    output logic [NumSides-1:0] watch_expect_o,  // it must be on that output now
    output logic [NumSides-1:0] watch_match_o    // that output carries it now
);

  localparam int unsigned StageM = LogPorts;

  typedef struct packed {
    logic       head;
    logic       drop;
    logic       watched;
    logic [1:0] route;
  } entry_t;

  function automatic int unsigned depth_of(input int unsigned vc);
    return (vc == VcData) ? DataFifoDepth : AckFifoDepth;
  endfunction

  function automatic logic is_abort_flit(input uk_flit_t flit);
    return flit.valid && !flit.head && flit.tail && flit.poison && (flit.data == '0);
  endfunction

  // ROUTE OF A HEAD
  logic [NumSides-1:0][1:0] head_route;
  logic                     stage_m;

  assign stage_m = stage_i == StageWidth'(StageM);

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      uk_header_t                 header;
      logic       [AddrWidth-1:0] bcast_used;
      header = uk_header_t'(in_flit_i[side].data);
      bcast_used = (header.pkt_type == PKT_DATA && in_flit_i[side].vc == 1'(VcData)) ?
          header.bcast : '0;
      if (stage_m) begin
        head_route[side] = (header.path ^ 1'(side)) ? 2'b10 : 2'b01;
      end else if (bcast_used[stage_i]) begin
        head_route[side] = 2'b11;
      end else begin
        head_route[side] = header.dest[stage_i] ? 2'b10 : 2'b01;
      end
    end
  end

  // ARRIVALS
  logic [NumSides-1:0]             event_drop;
  logic [NumSides-1:0][NumVcs-1:0] accept;
  logic [NumSides-1:0][NumVcs-1:0] arm;
  logic [NumSides-1:0][       1:0] fault_now;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      logic frame_good;
      frame_good = in_flit_i[side].frame_parity == frame_parity(
          in_flit_i[side].vc, in_flit_i[side].head, in_flit_i[side].tail, in_flit_i[side].poison);
      event_drop[side] = in_parity_error_o[side] || in_misroute_o[side] || in_firewall_drop_o[side];
      fault_now[side] = out_dead_i | out_resync_i | {2{in_dead_i[side]}};
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        accept[side][vc] = in_flit_i[side].valid && !in_dead_i[side] && frame_good &&
            (in_flit_i[side].vc == 1'(vc)) &&
            (in_fifo_count_o[side][vc] < CountWidth'(depth_of(vc)));
      end
    end

    // One watched flit at a time, side 0 first
    arm = '0;
    if (!watch_busy_o) begin
      for (int side = NumSides - 1; side >= 0; side--) begin
        for (int vc = NumVcs - 1; vc >= 0; vc--) begin
          if (accept[side][vc] && pick_i[side][vc]) begin
            arm = '0;
            arm[side][vc] = 1'b1;
          end
        end
      end
    end
  end

  // INPUT WORMS
  logic   [NumSides-1:0][NumVcs-1:0]      worm_open_q;
  logic   [NumSides-1:0][NumVcs-1:0]      worm_discard_q;
  logic   [NumSides-1:0][NumVcs-1:0]      worm_pending_q;  // head arrived last cycle
  logic   [NumSides-1:0][NumVcs-1:0][1:0] worm_route_q;
  logic   [NumSides-1:0][NumVcs-1:0][1:0] worm_fault_q;
  logic   [NumSides-1:0][NumVcs-1:0]      worm_discard;
  entry_t [NumSides-1:0][NumVcs-1:0]      arrival;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        worm_discard[side][vc] = worm_discard_q[side][vc] ||
            (worm_pending_q[side][vc] && event_drop[side]);
        arrival[side][vc].head = in_flit_i[side].head;
        arrival[side][vc].watched = arm[side][vc];
        if (in_flit_i[side].head) begin
          arrival[side][vc].drop  = 1'b0;  // settled by the event next cycle
          arrival[side][vc].route = head_route[side];
        end else begin
          arrival[side][vc].drop  = !worm_open_q[side][vc] || worm_discard[side][vc];
          arrival[side][vc].route = worm_route_q[side][vc];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      worm_open_q    <= '0;
      worm_discard_q <= '0;
      worm_pending_q <= '0;
      worm_route_q   <= '0;
      worm_fault_q   <= '0;
    end else begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          worm_discard_q[side][vc] <= worm_discard[side][vc];
          worm_pending_q[side][vc] <= 1'b0;
          worm_fault_q[side][vc]   <= worm_fault_q[side][vc] | fault_now[side];
          if (in_dead_i[side]) begin
            worm_open_q[side][vc]    <= 1'b0;
            worm_discard_q[side][vc] <= 1'b0;
          end else if (accept[side][vc]) begin
            if (in_flit_i[side].head) begin
              worm_open_q[side][vc]    <= !in_flit_i[side].tail;
              worm_discard_q[side][vc] <= 1'b0;
              worm_pending_q[side][vc] <= !in_flit_i[side].tail;
              worm_route_q[side][vc]   <= head_route[side];
              worm_fault_q[side][vc]   <= fault_now[side];
            end else if (in_flit_i[side].tail) begin
              worm_open_q[side][vc]    <= 1'b0;
              worm_discard_q[side][vc] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      in_worm_open_o[side] = |worm_open_q[side];
    end
  end

  // SHADOW QUEUES
  // Pops are not seen at the ports. The pop of cycle t is the occupancy at t plus the push
  // at t less the occupancy at t+1, so each shadow queue runs one cycle behind its FIFO and
  // holds the route, drop mark and watch mark of every entry.
  logic   [NumSides-1:0][NumVcs-1:0][   CountWidth-1:0] count_q;
  logic   [NumSides-1:0][NumVcs-1:0]                    accept_q;
  entry_t [NumSides-1:0][NumVcs-1:0]                    arrival_q;
  logic   [NumSides-1:0][NumVcs-1:0]                    pop_prev;
  entry_t [NumSides-1:0][NumVcs-1:0]                    popped;
  entry_t [NumSides-1:0][NumVcs-1:0][DataFifoDepth-1:0] shadow_q;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        logic [CountWidth:0] count_expected;
        logic [CountWidth:0] count_seen;
        count_expected = {1'b0, count_q[side][vc]} + (CountWidth + 1)'(accept_q[side][vc]);
        count_seen = {1'b0, in_fifo_count_o[side][vc]};
        pop_legal_o[side][vc] = (count_expected == count_seen) || (count_expected == count_seen + 1'b1);
        pop_prev[side][vc] = count_expected != count_seen;
        popped[side][vc] = shadow_q[side][vc][0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      accept_q  <= '0;
      arrival_q <= '0;
      shadow_q  <= '0;
    end else begin
      count_q   <= in_fifo_count_o;
      accept_q  <= accept;
      arrival_q <= arrival;
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          entry_t [DataFifoDepth-1:0] next;
          entry_t written;
          next = shadow_q[side][vc];
          if (pop_prev[side][vc]) begin
            for (int unsigned slot = 0; slot + 1 < DataFifoDepth; slot++) begin
              next[slot] = next[slot+1];
            end
            next[DataFifoDepth-1] = '0;
          end
          written = arrival_q[side][vc];
          if (written.head) begin
            written.drop = event_drop[side];
          end
          if (accept_q[side][vc]) begin
            for (int unsigned slot = 0; slot < DataFifoDepth; slot++) begin
              if (CountWidth'(slot) + 1'b1 == in_fifo_count_o[side][vc]) begin
                next[slot] = written;
              end
            end
          end
          shadow_q[side][vc] <= next;
        end
      end
    end
  end

  // ACCOUNTING
  // A flit on output k must be an entry popped last cycle whose route holds k and that
  // was not dropped. The box's own aborted tails are left out.
  always_comb begin
    for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
      logic vc;
      vc = out_flit_o[out_side].vc;
      out_plain_o[out_side] = out_flit_o[out_side].valid && !is_abort_flit(out_flit_o[out_side]);
      out_explained_o[out_side] = 1'b0;
      out_straight_o[out_side] = 1'b0;
      for (int unsigned side = 0; side < NumSides; side++) begin
        if (pop_prev[side][vc] && !popped[side][vc].drop && popped[side][vc].route[out_side]) begin
          out_explained_o[out_side] = 1'b1;
          if (side == out_side) begin
            out_straight_o[out_side] = 1'b1;
          end
        end
      end
    end
  end

  // WATCHED FLIT
  logic           busy_q;
  logic           watch_side_q;
  logic           watch_vc_q;
  uk_flit_t       watch_flit_q;
  logic     [1:0] watch_exempt_q;
  logic     [1:0] watch_exempt_d;
  entry_t         watch_entry;

  assign watch_busy_o  = busy_q;
  assign watch_entry   = popped[watch_side_q][watch_vc_q];
  assign watch_check_o = busy_q && pop_prev[watch_side_q][watch_vc_q] && watch_entry.watched;

  always_comb begin
    for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
      watch_expect_o[out_side] = watch_check_o && !watch_entry.drop &&
          watch_entry.route[out_side] && !watch_exempt_q[out_side];
      watch_match_o[out_side] = out_flit_o[out_side].valid &&
          (out_flit_o[out_side].vc == watch_flit_q.vc) &&
          (out_flit_o[out_side].head == watch_flit_q.head) &&
          (out_flit_o[out_side].tail == watch_flit_q.tail) &&
          (out_flit_o[out_side].poison == watch_flit_q.poison) &&
          (out_flit_o[out_side].data == watch_flit_q.data);
    end
  end

  always_comb begin
    watch_exempt_d = watch_exempt_q | fault_now[watch_side_q];
    for (int unsigned side = 0; side < NumSides; side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        if (arm[side][vc]) begin
          watch_exempt_d = fault_now[side] |
              (in_flit_i[side].head ? 2'b00 : worm_fault_q[side][vc]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      watch_side_q   <= 1'b0;
      watch_vc_q     <= 1'b0;
      watch_flit_q   <= '0;
      watch_exempt_q <= '0;
    end else begin
      watch_exempt_q <= watch_exempt_d;
      if (watch_check_o) begin
        busy_q <= 1'b0;
      end
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          if (arm[side][vc]) begin
            busy_q       <= 1'b1;
            watch_side_q <= 1'(side);
            watch_vc_q   <= 1'(vc);
            watch_flit_q <= in_flit_i[side];
            // A body with bad data parity goes on poisoned.
            if (!in_flit_i[side].head && in_flit_i[side].data_parity != odd_parity32(
                    in_flit_i[side].data
                )) begin
              watch_flit_q.poison <= 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
