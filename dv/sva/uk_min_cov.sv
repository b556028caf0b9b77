// Cover points of the test plan seen at the block's ports and between its units.
module uk_min_cov
  import uk_pkg::*;
#(
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0]                      tile_tx_tvalid_i,
    input logic [NumPorts-1:0]                      tx_tile_tready_o,
    input logic [NumPorts-1:0]                      tile_tx_tlast_i,
    input logic [NumPorts-1:0][      AddrWidth-1:0] tile_tx_tuser_i,
    input logic [NumPorts-1:0]                      tx_tile_status_valid_o,
    input logic [NumPorts-1:0][StatusCodeWidth-1:0] tx_tile_status_code_o,
    input logic [NumPorts-1:0]                      rx_tile_tvalid_o,
    input logic [NumPorts-1:0]                      tile_rx_tready_i,
    input logic [NumPorts-1:0]                      rx_tile_tlast_o,

    input uk_flit_t  [                 NumPorts-1:0]                tx_fabric_flit,
    input logic      [                 NumPorts-1:0][AddrWidth-1:0] part_all_free_mask,
    input logic                                                     part_csr_busy,
    input logic                                                     part_csr_done,
    input logic                                                     part_csr_error,
    input logic      [                          1:0]                part_csr_error_code,
    input logic      [                 NumPorts-1:0]                tx_part_idle,
    input uk_label_t [                NumLabels-1:0]                fault_all_labels,
    input logic      [                 NumBoxes-1:0]                fault_all_stage0_bypass,
    input logic      [NumLabels*(NumLabels-1)/2-1:0]                fault_csr_criterion_fail
);

  // Start-up values before the first reset are no state of the design, so nothing is
  // counted before the first clock edge seen in reset.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  logic in_reset;

  assign in_reset = !rst_ni || !reset_seen;

  // PORT EVENTS
  logic [NumPorts-1:0] ingress_fire;
  logic [NumPorts-1:0] egress_fire;
  logic [NumPorts-1:0] ingress_open_q;  // between a first and a last beat
  logic [NumPorts-1:0] egress_open_q;
  logic [NumPorts-1:0] behind_bypass;

  assign ingress_fire = tile_tx_tvalid_i & tx_tile_tready_o;
  assign egress_fire  = rx_tile_tvalid_o & tile_rx_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_open_q <= '0;
      egress_open_q  <= '0;
    end else begin
      ingress_open_q <= (ingress_open_q | ingress_fire) & ~(ingress_fire & tile_tx_tlast_i);
      egress_open_q  <= (egress_open_q | egress_fire) & ~(egress_fire & rx_tile_tlast_o);
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      behind_bypass[port] = fault_all_stage0_bypass[port/2];
    end
  end

  // STATUS CODES
  logic [7:0] status_seen;  // one bit per code on any port

  always_comb begin
    status_seen = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (tx_tile_status_valid_o[port]) status_seen[tx_tile_status_code_o[port]] = 1'b1;
    end
  end

  // MULTICAST MEMBER SETS
  // Member count 2^k from the free bits left in the broadcast mask of a first beat
  logic [AddrWidth:0] mcast_size_seen;

  always_comb begin
    mcast_size_seen = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (ingress_fire[port] && !ingress_open_q[port] && (tile_tx_tuser_i[port] != '0)) begin
        mcast_size_seen[$countones(tile_tx_tuser_i[port]&part_all_free_mask[port])] = 1'b1;
      end
    end
  end

  // INJECTED HEADS
  logic unicast_primary;
  logic unicast_secondary;
  logic ack_secondary;
  logic label_held;

  always_comb begin
    uk_header_t header;
    unicast_primary   = 1'b0;
    unicast_secondary = 1'b0;
    ack_secondary     = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      header = uk_header_t'(tx_fabric_flit[port].data);
      if (tx_fabric_flit[port].valid && tx_fabric_flit[port].head) begin
        if (tx_fabric_flit[port].vc == 1'(VcData) && header.space == SPACE_UNICAST) begin
          if (header.path) unicast_secondary = 1'b1;
          else unicast_primary = 1'b1;
        end
        if (tx_fabric_flit[port].vc == 1'(VcAck) && header.path) ack_secondary = 1'b1;
      end
    end
    label_held = 1'b0;
    for (int label = 0; label < NumLabels; label++) begin
      if (fault_all_labels[label].valid) label_held = 1'b1;
    end
  end

  logic traffic;
  assign traffic = (|tile_tx_tvalid_i) || !(&tx_part_idle);

  // CORNER CASES
  c_stage0_fault_delivery :
  cover property (@(posedge clk_i) disable iff (in_reset)
      |(egress_fire & rx_tile_tlast_o & behind_bypass));
  c_ack_across_fault :
  cover property (@(posedge clk_i) disable iff (in_reset) label_held && ack_secondary);
  c_criterion_fail_refusal :
  cover property (@(posedge clk_i) disable iff (in_reset)
      (|fault_csr_criterion_fail) && status_seen[STATUS_UNREACHABLE]);

  // PARTITION COMMAND OUTCOMES
  c_part_done :
  cover property (@(posedge clk_i) disable iff (in_reset) part_csr_done && !part_csr_error);
  c_part_error_region :
  cover property (@(posedge clk_i) disable iff (in_reset)
      part_csr_error && part_csr_error_code == 2'd1);
  c_part_error_timeout :
  cover property (@(posedge clk_i) disable iff (in_reset)
      part_csr_error && part_csr_error_code == 2'd2);
  c_part_error_abort :
  cover property (@(posedge clk_i) disable iff (in_reset)
      part_csr_error && part_csr_error_code == 2'd3);

  // RESETS
  // Sampled one edge before the reset is seen, so no disable here
  c_reset_in_traffic :
  cover property (@(posedge clk_i) reset_seen && rst_ni && traffic ##1 !rst_ni);
  c_reset_in_command :
  cover property (@(posedge clk_i) reset_seen && rst_ni && part_csr_busy ##1 !rst_ni);
  c_reset_in_recovery :
  cover property (@(posedge clk_i)
      reset_seen && rst_ni && label_held && !(&tx_part_idle) ##1 !rst_ni);
  c_reset_packets_open :
  cover property (@(posedge clk_i)
      reset_seen && rst_ni && (|(ingress_open_q | egress_open_q)) ##1 !rst_ni);

  // STATUS REPORTS
  c_status_outside :
  cover property (@(posedge clk_i) disable iff (in_reset) status_seen[STATUS_OUTSIDE]);
  c_status_unreachable :
  cover property (@(posedge clk_i) disable iff (in_reset) status_seen[STATUS_UNREACHABLE]);
  c_status_overlength :
  cover property (@(posedge clk_i) disable iff (in_reset) status_seen[STATUS_OVERLENGTH]);
  c_status_retry_limit :
  cover property (@(posedge clk_i) disable iff (in_reset) status_seen[STATUS_UNDELIVERABLE]);

  // MULTICAST SIZES
  c_mcast_2_members :
  cover property (@(posedge clk_i) disable iff (in_reset) mcast_size_seen[1]);
  c_mcast_4_members :
  cover property (@(posedge clk_i) disable iff (in_reset) mcast_size_seen[2]);
  c_mcast_8_members :
  cover property (@(posedge clk_i) disable iff (in_reset) mcast_size_seen[3]);
  c_mcast_16_members :
  cover property (@(posedge clk_i) disable iff (in_reset) mcast_size_seen[4]);
  c_mcast_32_members :
  cover property (@(posedge clk_i) disable iff (in_reset) mcast_size_seen[5]);
  c_mcast_64_members :
  cover property (@(posedge clk_i) disable iff (in_reset) mcast_size_seen[6]);

  // PATHS AND FLOW CONTROL
  c_unicast_primary :
  cover property (@(posedge clk_i) disable iff (in_reset) unicast_primary);
  c_unicast_secondary :
  cover property (@(posedge clk_i) disable iff (in_reset) unicast_secondary);
  c_egress_backpressure :
  cover property (@(posedge clk_i) disable iff (in_reset) |(rx_tile_tvalid_o & ~tile_rx_tready_i));
  c_ingress_gap :
  cover property (@(posedge clk_i) disable iff (in_reset) |(ingress_open_q & ~tile_tx_tvalid_i));

endmodule

bind uk_min uk_min_cov u_min_cov (.*);
