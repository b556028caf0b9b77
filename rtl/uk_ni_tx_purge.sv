// Purged links folded into per-port path flags for this port.
module uk_ni_tx_purge
  import uk_pkg::*;
  import uk_ni_tx_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits above the port count are unused in reduced builds. Level 0 is never
    // purged, a dead stage-0 output bypasses its box.
    input  logic          [AddrWidth-1:0]               port_index_i,
    input  logic          [   LogPorts:0][NumPorts-1:0] purged_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output uk_tx_purged_t [ NumPorts-1:0]               forward_o,     // own port to each port
    output uk_tx_purged_t [ NumPorts-1:0]               reverse_o      // each port to own port
);

  logic [LogPorts-1:0] own;

  assign own = port_index_i[LogPorts-1:0];

  // The stage-i link of the primary path is d[m-1..i] s[i-1..0], the secondary flips bit 0.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic [LogPorts-1:0] other;

      other = LogPorts'(port);
      forward_o[port] = '0;
      reverse_o[port] = '0;
      for (int level = 1; level <= LogPorts; level++) begin
        logic [LogPorts-1:0] low_mask;
        logic [LogPorts-1:0] forward_link;
        logic [LogPorts-1:0] reverse_link;

        for (int bit_index = 0; bit_index < LogPorts; bit_index++) begin
          low_mask[bit_index] = (bit_index < level);
        end
        forward_link = (other & ~low_mask) | (own & low_mask);
        reverse_link = (own & ~low_mask) | (other & low_mask);
        forward_o[port].primary |= purged_i[level][forward_link];
        forward_o[port].secondary |= purged_i[level][forward_link^LogPorts'(1)];
        reverse_o[port].primary |= purged_i[level][reverse_link];
        reverse_o[port].secondary |= purged_i[level][reverse_link^LogPorts'(1)];
      end
    end
  end

endmodule
