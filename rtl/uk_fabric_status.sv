// Region drain and multicast presence reduction over per-label link status.
module uk_fabric_status
  import uk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [ NumPorts-1:0] label_idle_i,
    input logic [ NumPorts-1:0] label_mcast_i,
    input logic [AddrWidth-1:0] region_base_i,
    input logic [AddrWidth-1:0] region_mask_i,

    output logic                region_drained_o,
    output logic [NumPorts-1:0] mcast_present_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NumPorts + GroupSize - 1) / GroupSize;

  // SAMPLE
  // Every label and the region are sampled in the same cycle, so the result below
  // always describes one instant of the fabric.
  logic [ NumPorts-1:0] label_idle_q;
  logic [ NumPorts-1:0] label_mcast_q;
  logic [ NumPorts-1:0] label_mcast_last_q;
  logic [AddrWidth-1:0] region_base_q;
  logic [AddrWidth-1:0] region_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      label_idle_q       <= '0;
      label_mcast_q      <= '1;
      label_mcast_last_q <= '1;
      region_base_q      <= '0;
      region_mask_q      <= '0;
    end else begin
      label_idle_q       <= label_idle_i;
      label_mcast_q      <= label_mcast_i;
      label_mcast_last_q <= label_mcast_q;
      region_base_q      <= region_base_i;
      region_mask_q      <= region_mask_i;
    end
  end

  // MULTICAST PRESENCE
  // Two samples are ORed, so a flit that a box reports one cycle late is still seen.
  assign mcast_present_o = label_mcast_q | label_mcast_last_q;

  // REGION MEMBERSHIP AND GROUP REDUCTION
  logic [ NumPorts-1:0] label_member;
  logic [NumGroups-1:0] group_drained_q;

  for (genvar label = 0; label < NumPorts; label++) begin : g_member
    localparam logic [AddrWidth-1:0] LabelValue = AddrWidth'(label);
    assign label_member[label] = (((LabelValue ^ region_base_q) & ~region_mask_q) == '0);
  end

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    localparam int unsigned First = group * GroupSize;
    localparam int unsigned Last = (First + GroupSize > NumPorts) ? NumPorts - 1 :
        First + GroupSize - 1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_drained_q[group] <= 1'b0;
      end else begin
        group_drained_q[group] <= &(label_idle_q[Last:First] | ~label_member[Last:First]);
      end
    end
  end

  // FINAL STAGE
  // Two consecutive samples must both be drained, for the same reason as above.
  logic all_drained_q;
  logic region_drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_drained_q    <= 1'b0;
      region_drained_q <= 1'b0;
    end else begin
      all_drained_q    <= &group_drained_q;
      region_drained_q <= (&group_drained_q) && all_drained_q;
    end
  end

  assign region_drained_o = region_drained_q;

endmodule
