// Box input with the link checks, worm classification and the two VC receive FIFOs.
module uk_box_in
  import uk_pkg::*;
#(
    parameter  int unsigned InputIndex = 0,
    localparam int unsigned LogPorts   = $clog2(NumPorts)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [StageWidth-1:0] stage_i,  // a constant, LogPorts for stage m
    input logic [AddrWidth-1:0] box_index_i,  // box number within its stage, a constant

    // LINK
    input  uk_flit_t              link_flit_i,
    output logic     [NumVcs-1:0] link_credit_o,
    output logic     [NumVcs-1:0] link_empty_o,

    // CONTROL
    input logic forced_i,
    input logic dead_i,
    input logic [GenWidth-1:0] gen_i,  // current generation of the own label

    // FIFO HEADS
    input logic [NumVcs-1:0] pop_i,
    output logic [NumVcs-1:0] head_valid_o,
    output logic [NumVcs-1:0] head_head_o,  // flit is a head
    output logic [NumVcs-1:0] head_tail_o,
    output logic [NumVcs-1:0] head_poison_o,
    output logic [NumVcs-1:0] head_drop_o,  // discard with credit, never forward
    output logic [NumVcs-1:0] head_mcast_o,  // flit of a multicast worm
    output logic [NumVcs-1:0][1:0] head_route_o,  // outputs asked for by a head
    output logic [NumVcs-1:0][DataWidth-1:0] head_data_o,
    output logic [NumVcs-1:0][$clog2(DataFifoDepth+1)-1:0] fifo_count_o,

    // EVENTS
    output logic parity_error_o,
    output logic misroute_o,
    output logic overflow_o,
    output logic firewall_drop_o,
    output logic mcast_present_o,
    output logic stale_o  // a head of the previous generation was queued last cycle
);

  localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1);

  // Bit stage_i of the own link label is the input index. At stage m the pair differs
  // in bit 0 instead. Stage and box number are ports tied to constants, so every box
  // shares one module and synthesis folds the selects below.
  localparam int unsigned StageM = LogPorts;
  logic                 stage_m;
  logic [AddrWidth-1:0] stage_bit;  // one-hot bit of the stage, zero at stage m
  logic [AddrWidth-1:0] low_mask;
  logic [AddrWidth-1:0] input_label;

  assign stage_m = stage_i == StageWidth'(StageM);
  assign stage_bit = stage_m ? '0 : AddrWidth'(1) << stage_i;
  assign low_mask = stage_bit - 1'b1;

  assign input_label = stage_m ? ((box_index_i << 1) | AddrWidth'(InputIndex)) :
      (((box_index_i & ~low_mask) << 1) | (InputIndex != 0 ? stage_bit : '0) |
       (box_index_i & low_mask));

  typedef struct packed {
    logic                 drop;
    logic                 mcast;
    logic [1:0]           route;
    logic                 head;
    logic                 tail;
    logic                 poison;
    logic [DataWidth-1:0] data;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  // ARRIVAL CHECKS
  // A box reads only the routing fields of a header.
  /* verilator lint_off UNUSEDSIGNAL */
  uk_header_t                 header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       arrive;
  logic                       frame_bad;
  logic                       data_bad;
  logic       [AddrWidth-1:0] bcast_used;
  logic                       misrouted;
  logic                       exchange;
  logic       [          1:0] head_route;
  logic                       header_mcast;
  logic                       blocked_by_firewall;

  assign header = uk_header_t'(link_flit_i.data);
  assign arrive = link_flit_i.valid && !dead_i;
  assign frame_bad = link_flit_i.frame_parity != frame_parity(
      link_flit_i.vc, link_flit_i.head, link_flit_i.tail, link_flit_i.poison
  );
  assign data_bad = link_flit_i.data_parity != odd_parity32(link_flit_i.data);

  // The bcast field of an acknowledgment is a CRC, and acknowledgments never fork.
  assign bcast_used = (header.pkt_type == PKT_DATA && link_flit_i.vc == 1'(VcData)) ?
      header.bcast : '0;
  assign header_mcast = |bcast_used;

  // Below stage m, bits above the stage are routed already, bits from 1 up to it not
  // yet, and bit 0 was set by the stage-m path choice.
  logic dest_bit;
  logic bcast_bit;
  logic inner_misrouted;

  assign dest_bit  = |(header.dest & stage_bit);
  assign bcast_bit = |(bcast_used & stage_bit);

  always_comb begin
    inner_misrouted = 1'b0;
    for (int unsigned bit_index = 0; bit_index < LogPorts; bit_index++) begin
      if (bit_index > 32'(stage_i)) begin
        if (input_label[bit_index] != header.dest[bit_index] && !bcast_used[bit_index]) begin
          inner_misrouted = 1'b1;
        end
      end else if (bit_index >= 1) begin
        if (input_label[bit_index] != header.source[bit_index]) begin
          inner_misrouted = 1'b1;
        end
      end else if (input_label[0] != (header.source[0] ^ header.path)) begin
        inner_misrouted = 1'b1;
      end
    end
  end

  always_comb begin
    if (stage_m) begin
      misrouted  = header.source != input_label;
      exchange   = header.path;
      head_route = (header.path ^ 1'(InputIndex)) ? 2'b10 : 2'b01;
    end else begin
      misrouted = inner_misrouted;
      exchange  = dest_bit != 1'(InputIndex) || bcast_bit;
      if (bcast_bit) begin
        head_route = 2'b11;
      end else begin
        head_route = dest_bit ? 2'b10 : 2'b01;
      end
    end
  end

  assign blocked_by_firewall = forced_i && exchange;

  // The credit of an entry flushed in the last dead cycle comes out a cycle later and
  // must not reach the sender.
  logic dead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= 1'b0;
    end else begin
      dead_q <= dead_i;
    end
  end

  // WORM CLASSIFICATION AND FIFOS
  logic   [NumVcs-1:0] push;
  logic   [NumVcs-1:0] push_refused;
  logic   [NumVcs-1:0] fifo_credit;
  logic   [NumVcs-1:0] fifo_empty;
  logic   [NumVcs-1:0] fifo_head_valid;
  logic   [NumVcs-1:0] fifo_pop;
  entry_t [NumVcs-1:0] push_entry;
  entry_t [NumVcs-1:0] fifo_head;
  logic   [NumVcs-1:0] worm_open_q;
  logic   [NumVcs-1:0] worm_discard_q;
  logic   [NumVcs-1:0] worm_mcast_q;
  logic   [NumVcs-1:0] stale_vc;
  logic [GenWidth-1:0] gen_previous;

  assign gen_previous = gen_i - 1'b1;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    localparam int unsigned Depth = (vc == VcData) ? DataFifoDepth : AckFifoDepth;
    localparam logic VcBit = (vc != 0);
    localparam int unsigned FifoCountWidth = $clog2(Depth + 1);
    logic [FifoCountWidth-1:0] count;
    logic [EntryWidth-1:0] head_bits;
    logic head_dropped;

    assign push[vc] = arrive && !frame_bad && (link_flit_i.vc == VcBit);
    assign head_dropped = data_bad || misrouted || blocked_by_firewall;

    always_comb begin
      push_entry[vc] = '0;
      push_entry[vc].head = link_flit_i.head;
      push_entry[vc].tail = link_flit_i.tail;
      push_entry[vc].data = link_flit_i.data;
      if (link_flit_i.head) begin
        push_entry[vc].drop   = head_dropped;
        push_entry[vc].mcast  = header_mcast;
        push_entry[vc].route  = head_route;
        push_entry[vc].poison = link_flit_i.poison;
      end else begin
        push_entry[vc].drop   = !worm_open_q[vc] || worm_discard_q[vc];
        push_entry[vc].mcast  = worm_open_q[vc] && worm_mcast_q[vc];
        push_entry[vc].poison = link_flit_i.poison || data_bad;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        worm_open_q[vc] <= 1'b0;
        worm_discard_q[vc] <= 1'b0;
        worm_mcast_q[vc] <= 1'b0;
      end else if (dead_i) begin
        worm_open_q[vc] <= 1'b0;
        worm_discard_q[vc] <= 1'b0;
        worm_mcast_q[vc] <= 1'b0;
      end else if (push[vc] && !push_refused[vc]) begin
        if (link_flit_i.head) begin
          worm_open_q[vc] <= !link_flit_i.tail;
          worm_discard_q[vc] <= head_dropped && !link_flit_i.tail;
          worm_mcast_q[vc] <= header_mcast && !link_flit_i.tail;
        end else if (link_flit_i.tail) begin
          worm_open_q[vc] <= 1'b0;
          worm_discard_q[vc] <= 1'b0;
          worm_mcast_q[vc] <= 1'b0;
        end
      end
    end

    // A dead input is flushed one entry a cycle and returns no credit.
    assign fifo_pop[vc] = pop_i[vc] || dead_i;

    uk_fifo #(
        .Depth(Depth),
        .Width(EntryWidth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (push[vc]),
        .push_data_i (push_entry[vc]),
        .pop_i       (fifo_pop[vc]),
        .head_data_o (head_bits),
        .head_valid_o(fifo_head_valid[vc]),
        .overflow_o  (push_refused[vc]),
        .credit_o    (fifo_credit[vc]),
        .empty_o     (fifo_empty[vc]),
        .count_o     (count)
    );

    // PREVIOUS-GENERATION HEADS
    // A shadow queue keeps the head bit and generation of every entry in FIFO order, so
    // each one can be compared with the generation in force.
    logic [Depth-1:0]               shadow_head_q;
    logic [Depth-1:0]               shadow_head_d;
    logic [Depth-1:0][GenWidth-1:0] shadow_gen_q;
    logic [Depth-1:0][GenWidth-1:0] shadow_gen_d;
    logic                           shadow_push;
    logic                           shadow_pop;
    logic [FifoCountWidth-1:0]      shadow_write;

    assign shadow_push  = push[vc] && !push_refused[vc];
    assign shadow_pop   = fifo_pop[vc] && (count != '0);
    assign shadow_write = count - FifoCountWidth'(shadow_pop);

    always_comb begin
      shadow_head_d = shadow_head_q;
      shadow_gen_d  = shadow_gen_q;
      if (shadow_pop) begin
        shadow_head_d = shadow_head_q >> 1;
        shadow_gen_d  = shadow_gen_q >> GenWidth;
      end
      if (shadow_push) begin
        for (int unsigned slot = 0; slot < Depth; slot++) begin
          if (FifoCountWidth'(slot) == shadow_write) begin
            shadow_head_d[slot] = link_flit_i.head;
            shadow_gen_d[slot]  = link_flit_i.data[GenWidth-1:0];
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_head_q <= '0;
        shadow_gen_q  <= '0;
      end else if (shadow_push || shadow_pop) begin
        shadow_head_q <= shadow_head_d;
        shadow_gen_q  <= shadow_gen_d;
      end
    end

    logic [Depth-1:0] shadow_stale;

    for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
      assign shadow_stale[slot] = (FifoCountWidth'(slot) < count) && shadow_head_q[slot] &&
          (shadow_gen_q[slot] == gen_previous);
    end

    assign stale_vc[vc] = |shadow_stale;

    assign fifo_head[vc] = entry_t'(head_bits);
    if (FifoCountWidth == CountWidth) begin : g_count
      assign fifo_count_o[vc] = count;
    end else begin : g_count_extend
      assign fifo_count_o[vc] = CountWidth'(count);
    end

    assign head_valid_o[vc]  = fifo_head_valid[vc] && !dead_i;
    assign head_head_o[vc]   = fifo_head[vc].head;
    assign head_tail_o[vc]   = fifo_head[vc].tail;
    assign head_poison_o[vc] = fifo_head[vc].poison;
    assign head_drop_o[vc]   = fifo_head[vc].drop;
    assign head_mcast_o[vc]  = fifo_head[vc].mcast;
    assign head_route_o[vc]  = fifo_head[vc].route;
    assign head_data_o[vc]   = fifo_head[vc].data;

    assign link_credit_o[vc] = fifo_credit[vc] && !dead_i && !dead_q;
    assign link_empty_o[vc]  = fifo_empty[vc] || dead_i;
  end

  // MULTICAST PRESENCE
  logic [CountWidth-1:0] mcast_count_q;
  logic                  mcast_push;
  logic                  mcast_pop;

  assign mcast_push = push[VcData] && !push_refused[VcData] && push_entry[VcData].mcast;
  assign mcast_pop  = fifo_pop[VcData] && fifo_head_valid[VcData] && fifo_head[VcData].mcast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcast_count_q <= '0;
    end else if (mcast_push != mcast_pop) begin
      mcast_count_q <= mcast_push ? mcast_count_q + 1'b1 : mcast_count_q - 1'b1;
    end
  end

  assign mcast_present_o = !dead_i &&
      ((mcast_count_q != '0) || (worm_open_q[VcData] && worm_mcast_q[VcData]));

  // EVENTS
  logic parity_error_q;
  logic misroute_q;
  logic overflow_q;
  logic firewall_drop_q;
  logic accepted;

  assign accepted = |(push & ~push_refused);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_error_q <= 1'b0;
      misroute_q <= 1'b0;
      overflow_q <= 1'b0;
      firewall_drop_q <= 1'b0;
    end else begin
      parity_error_q <= arrive && (frame_bad || (data_bad && accepted));
      overflow_q <= |push_refused;
      misroute_q <= accepted && link_flit_i.head && !data_bad && misrouted;
      firewall_drop_q <= accepted && link_flit_i.head && !data_bad && !misrouted &&
          blocked_by_firewall;
    end
  end

  assign parity_error_o = parity_error_q;
  assign misroute_o = misroute_q;
  assign overflow_o = overflow_q;
  assign firewall_drop_o = firewall_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_o <= 1'b0;
    end else begin
      stale_o <= |stale_vc;
    end
  end

endmodule
