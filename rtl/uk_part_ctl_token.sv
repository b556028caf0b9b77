// Multicast token per partition, round-robin among the partition's requesters.
module uk_part_ctl_token
  import uk_pkg::*;
#(
    // Cycles that a partition's multicast presence must stay low after a release before
    // the token is granted again. It covers the fabric's presence lag (at most 4 cycles),
    // the two input stages here and a margin of 2.
    parameter int unsigned TokenQuietCycles = 8,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned QuietWidth = $clog2(TokenQuietCycles + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [NumPorts-1:0][AddrWidth-1:0] free_mask_i,
    input  logic [NumPorts-1:0]                request_i,
    input  logic [NumPorts-1:0]                release_i,
    input  logic [NumPorts-1:0]                present_i,
    input  logic [NumPorts-1:0]                block_i,      // port may not take a new grant
    output logic [NumPorts-1:0]                grant_o,
    output logic [NumPorts-1:0]                busy_o        // holding or cooling
);

  // INPUT STAGE
  logic [NumPorts-1:0] request_q;
  logic [NumPorts-1:0] present_q;
  logic [NumPorts-1:0] part_present_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q      <= '0;
      present_q      <= '0;
      part_present_q <= '0;
    end else begin
      request_q      <= request_i;
      present_q      <= present_i;
      part_present_q <= subcube_or(present_q, free_mask_i);
    end
  end

  // TOKEN STATE
  // A port holds the token from its grant to its release, then keeps it cooling until the
  // partition's presence has been low for TokenQuietCycles.
  logic [NumPorts-1:0]                 holder_q;
  logic [NumPorts-1:0]                 cooling_q;
  logic [NumPorts-1:0][QuietWidth-1:0] quiet_count_q;
  logic [NumPorts-1:0]                 holder_end;
  logic [NumPorts-1:0]                 part_busy;

  // The release is taken straight from the port, so the grant falls in the next cycle and
  // a port that asks again at once never sees its old grant.
  assign holder_end = holder_q & (release_i | ~request_q);
  assign part_busy  = subcube_or(holder_q | cooling_q, free_mask_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cooling_q     <= '0;
      quiet_count_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (holder_end[port]) begin
          cooling_q[port]     <= 1'b1;
          quiet_count_q[port] <= '0;
        end else if (cooling_q[port]) begin
          if (part_present_q[port]) begin
            quiet_count_q[port] <= '0;
          end else if (quiet_count_q[port] == QuietWidth'(TokenQuietCycles - 1)) begin
            cooling_q[port] <= 1'b0;
          end else begin
            quiet_count_q[port] <= quiet_count_q[port] + 1'b1;
          end
        end
      end
    end
  end

  // ARBITRATION
  // Every partition arbitrates on its own ports only, so no partition can delay another.
  logic [NumPorts-1:0] eligible;
  logic [NumPorts-1:0] favoured;
  logic [NumPorts-1:0] part_any_favoured;
  logic [NumPorts-1:0] lower_favoured;
  logic [NumPorts-1:0] lower_eligible;
  logic [NumPorts-1:0] win;
  logic [NumPorts-1:0] priority_q;  // ports after the partition's last winner

  assign eligible = request_q & ~holder_q & ~block_i;
  assign favoured = eligible & priority_q;

  assign part_any_favoured = subcube_or(favoured, free_mask_i);
  assign lower_favoured    = subcube_lower(favoured, free_mask_i);
  assign lower_eligible    = subcube_lower(eligible, free_mask_i);

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (part_any_favoured[port]) begin
        win[port] = !part_busy[port] && favoured[port] && !lower_favoured[port];
      end else begin
        win[port] = !part_busy[port] && eligible[port] && !lower_eligible[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holder_q <= '0;
    end else begin
      holder_q <= (holder_q & ~holder_end) | win;
    end
  end

  assign grant_o = holder_q;
  assign busy_o  = holder_q | cooling_q;

  // PRIORITY UPDATE
  // The winner's partition stays busy for more than a cycle, so its priority is updated
  // from the registered win to keep the scan off the arbitration path.
  logic [NumPorts-1:0] win_q;
  logic [NumPorts-1:0] part_won;
  logic [NumPorts-1:0] lower_won;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
    end else begin
      win_q <= win;
    end
  end

  assign part_won  = subcube_or(win_q, free_mask_i);
  assign lower_won = subcube_lower(win_q, free_mask_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (part_won[port]) begin
          priority_q[port] <= lower_won[port];
        end
      end
    end
  end

  // FUNCTIONS
  // Butterfly over the free bits of each port's partition. It relies on every port of a
  // partition holding the same free-bit mask.
  function automatic logic [NumPorts-1:0] subcube_or(
      input logic [NumPorts-1:0] value, input logic [NumPorts-1:0][AddrWidth-1:0] free_mask);
    logic [NumPorts-1:0] result;
    logic [NumPorts-1:0] next;
    result = value;
    for (int unsigned bit_index = 0; bit_index < LogPorts; bit_index++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        next[port] = result[port] | (free_mask[port][bit_index] & result[port^(1<<bit_index)]);
      end
      result = next;
    end
    return result;
  endfunction

  // Same butterfly, giving the OR over the lower-numbered ports of each partition.
  function automatic logic [NumPorts-1:0] subcube_lower(
      input logic [NumPorts-1:0] value, input logic [NumPorts-1:0][AddrWidth-1:0] free_mask);
    logic [NumPorts-1:0] any;
    logic [NumPorts-1:0] lower;
    logic [NumPorts-1:0] next_any;
    logic [NumPorts-1:0] next_lower;
    any   = value;
    lower = '0;
    for (int unsigned bit_index = 0; bit_index < LogPorts; bit_index++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        next_any[port]   = any[port];
        next_lower[port] = lower[port];
        if (free_mask[port][bit_index]) begin
          next_any[port] = any[port] | any[port^(1<<bit_index)];
          if (((port >> bit_index) & 1) == 1) begin
            next_lower[port] = lower[port] | any[port^(1<<bit_index)];
          end
        end
      end
      any   = next_any;
      lower = next_lower;
    end
    return lower;
  endfunction

endmodule
