// Watched-head rule of the uk_box contract, asserted on the box and assumed for its abstraction.
module uk_box_watch_contract
  import uk_pkg::*;
#(
    parameter bit Assume = 1'b0,
    parameter bit Check = 1'b1,
    localparam int unsigned NumSides = 2,
    localparam int unsigned NumWatched = 2,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1)
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic     [StageWidth-1:0]                                stage_i,
    input logic     [ AddrWidth-1:0]                                box_index_i,
    input uk_flit_t [  NumSides-1:0]                                in_flit_i,
    input uk_flit_t [  NumSides-1:0]                                out_flit_o,
    input logic     [  NumSides-1:0]                                in_dead_i,
    input logic     [  NumSides-1:0][   NumVcs-1:0][CountWidth-1:0] in_fifo_count_o,
    input logic     [NumWatched-1:0][DataWidth-1:0]                 watch_header_i,   // constants

    output logic [NumSides-1:0][NumVcs-1:0][NumWatched-1:0][CountWidth:0] watch_held_o,
    output logic [NumSides-1:0][NumVcs-1:0][NumWatched-1:0][1:0] watch_route_o,
    output logic [NumSides-1:0][NumVcs-1:0][NumWatched-1:0][DataFifoDepth:0] watch_slot_o,
    output logic [NumSides-1:0] watch_out_o,  // a watched head is on that output
    output logic [NumSides-1:0] rule_o,
    output logic [NumSides-1:0][NumVcs-1:0] flush_o
);

  localparam int unsigned StageM = LogPorts;

  function automatic int unsigned depth_of(input int unsigned vc);
    return (vc == VcData) ? DataFifoDepth : AckFifoDepth;
  endfunction

  // ROUTE OF EACH WATCHED HEADER
  // Outputs that the tag selects on each input and VC, none where the box's own link
  // label shows the head as misrouted.
  logic                 stage_m;
  logic [AddrWidth-1:0] stage_bit;
  logic [AddrWidth-1:0] low_mask;

  assign stage_m   = stage_i == StageWidth'(StageM);
  assign stage_bit = stage_m ? '0 : AddrWidth'(1) << stage_i;
  assign low_mask  = stage_bit - 1'b1;

  logic [NumSides-1:0][NumVcs-1:0][NumWatched-1:0][1:0] tag_route;
  logic [NumSides-1:0][NumVcs-1:0][NumWatched-1:0]      misrouted;
  logic [NumSides-1:0][NumVcs-1:0][NumWatched-1:0][1:0] route;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      logic [AddrWidth-1:0] label;
      label = stage_m ? ((box_index_i << 1) | AddrWidth'(side)) :
          (((box_index_i & ~low_mask) << 1) | (side != 0 ? stage_bit : '0) |
           (box_index_i & low_mask));
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        for (int unsigned index = 0; index < NumWatched; index++) begin
          /* verilator lint_off UNUSEDSIGNAL */
          uk_header_t                 header;
          /* verilator lint_on UNUSEDSIGNAL */
          logic       [AddrWidth-1:0] bcast_used;
          header = uk_header_t'(watch_header_i[index]);
          bcast_used = (header.pkt_type == PKT_DATA && vc == VcData) ? header.bcast : '0;
          if (stage_m) begin
            misrouted[side][vc][index] = header.source != label;
            tag_route[side][vc][index] = (header.path ^ 1'(side)) ? 2'b10 : 2'b01;
          end else begin
            misrouted[side][vc][index] = 1'b0;
            for (int unsigned bit_index = 0; bit_index < LogPorts; bit_index++) begin
              if (bit_index > 32'(stage_i)) begin
                if (label[bit_index] != header.dest[bit_index] && !bcast_used[bit_index]) begin
                  misrouted[side][vc][index] = 1'b1;
                end
              end else if (bit_index >= 1) begin
                if (label[bit_index] != header.source[bit_index]) begin
                  misrouted[side][vc][index] = 1'b1;
                end
              end else if (label[0] != (header.source[0] ^ header.path)) begin
                misrouted[side][vc][index] = 1'b1;
              end
            end
            if (|(bcast_used & stage_bit)) begin
              tag_route[side][vc][index] = 2'b11;
            end else begin
              tag_route[side][vc][index] = (|(header.dest & stage_bit)) ? 2'b10 : 2'b01;
            end
          end
          route[side][vc][index] = misrouted[side][vc][index] ? 2'b00 : tag_route[side][vc][index];
        end
      end
    end
  end

  assign watch_route_o = route;

  // WATCH MARKS PER QUEUE
  // Pops are seen only in the occupancy, so each mark queue runs one cycle behind its
  // FIFO, as in uk_box_watch.
  typedef logic [NumWatched-1:0] mark_t;

  logic  [NumSides-1:0]                                in_dead_q;
  logic  [NumSides-1:0][NumVcs-1:0][   CountWidth-1:0] count_q;
  logic  [NumSides-1:0][NumVcs-1:0]                    accept_q;
  mark_t [NumSides-1:0][NumVcs-1:0]                    arrival_q;
  mark_t [NumSides-1:0][NumVcs-1:0][DataFifoDepth-1:0] mark_q;
  logic  [NumSides-1:0][NumVcs-1:0]                    accept;
  mark_t [NumSides-1:0][NumVcs-1:0]                    arrival;
  logic  [NumSides-1:0][NumVcs-1:0]                    pop_prev;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        accept[side][vc] = in_flit_i[side].valid && !in_dead_i[side] &&
            (in_flit_i[side].vc == 1'(vc)) &&
            (in_flit_i[side].frame_parity == frame_parity(
            in_flit_i[side].vc, in_flit_i[side].head, in_flit_i[side].tail, in_flit_i[side].poison))
            && (in_fifo_count_o[side][vc] < CountWidth'(depth_of(vc)));
        for (int unsigned index = 0; index < NumWatched; index++) begin
          arrival[side][vc][index] = in_flit_i[side].head &&
              (in_flit_i[side].data == watch_header_i[index]);
        end
        pop_prev[side][vc] = ({1'b0, count_q[side][vc]} + (CountWidth + 1)'(accept_q[side][vc])) !=
            {1'b0, in_fifo_count_o[side][vc]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_dead_q <= '0;
      count_q   <= '0;
      accept_q  <= '0;
      arrival_q <= '0;
      mark_q    <= '0;
    end else begin
      in_dead_q <= in_dead_i;
      count_q   <= in_fifo_count_o;
      accept_q  <= accept;
      arrival_q <= arrival;
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          mark_t [DataFifoDepth-1:0] next;
          next = mark_q[side][vc];
          if (pop_prev[side][vc]) begin
            for (int unsigned slot = 0; slot + 1 < DataFifoDepth; slot++) begin
              next[slot] = next[slot+1];
            end
            next[DataFifoDepth-1] = '0;
          end
          if (accept_q[side][vc]) begin
            for (int unsigned slot = 0; slot < DataFifoDepth; slot++) begin
              if (CountWidth'(slot) + 1'b1 == in_fifo_count_o[side][vc]) begin
                next[slot] = arrival_q[side][vc];
              end
            end
          end
          mark_q[side][vc] <= next;
        end
      end
    end
  end

  // Marks held now: the queue of last cycle and its arrival, less the entry popped then,
  // which is on its way out this cycle
  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        for (int unsigned index = 0; index < NumWatched; index++) begin
          watch_slot_o[side][vc][index] = '0;
          for (int unsigned slot = 0; slot < DataFifoDepth; slot++) begin
            watch_slot_o[side][vc][index][slot] = (CountWidth'(slot) < count_q[side][vc]) &&
                mark_q[side][vc][slot][index];
          end
          for (int unsigned slot = 0; slot <= DataFifoDepth; slot++) begin
            if (CountWidth'(slot) == count_q[side][vc]) begin
              watch_slot_o[side][vc][index][slot] = accept_q[side][vc] &&
                  arrival_q[side][vc][index];
            end
          end
          watch_held_o[side][vc][index] = '0;
          for (int unsigned slot = 0; slot <= DataFifoDepth; slot++) begin
            if (slot > 0 || !pop_prev[side][vc]) begin
              watch_held_o[side][vc][index] = watch_held_o[side][vc][index] +
                  (CountWidth + 1)'(watch_slot_o[side][vc][index][slot]);
            end
          end
        end
      end
    end
  end

  // RULES
  // A watched head on an output is the entry one of the inputs popped last cycle, on
  // the same VC, marked with that header, with the output in its route and the input
  // live then. A dead input drops one entry a cycle.
  logic [NumSides-1:0] rule;
  logic [NumSides-1:0][NumVcs-1:0] flush_rule;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        flush_rule[side][vc] = !in_dead_q[side] || count_q[side][vc] == '0 || pop_prev[side][vc];
      end
    end
  end

  always_comb begin
    for (int unsigned out_side = 0; out_side < NumSides; out_side++) begin
      logic vc;
      vc = out_flit_o[out_side].vc;
      rule[out_side] = 1'b1;
      watch_out_o[out_side] = 1'b0;
      for (int unsigned index = 0; index < NumWatched; index++) begin
        if (out_flit_o[out_side].valid && out_flit_o[out_side].head &&
            (out_flit_o[out_side].data == watch_header_i[index])) begin
          watch_out_o[out_side] = 1'b1;
          rule[out_side] = 1'b0;
          for (int unsigned side = 0; side < NumSides; side++) begin
            if (pop_prev[side][vc] && !in_dead_q[side] && watch_slot_o[side][vc][index][0] &&
                route[side][vc][index][out_side]) begin
              rule[out_side] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign rule_o  = rule;
  assign flush_o = flush_rule;

  for (genvar out_side = 0; out_side < NumSides; out_side++) begin : g_rule
    always_comb begin
      if (Assume) begin
        assume (!rst_ni || rule[out_side]);
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          assume (!rst_ni || flush_rule[out_side][vc]);
        end
      end else if (Check) begin
        assert (!rst_ni || rule[out_side]);
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          assert (!rst_ni || flush_rule[out_side][vc]);
        end
      end
    end
  end

endmodule
