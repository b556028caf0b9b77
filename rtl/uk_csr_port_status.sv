// Per-port ingress report counts and injection and ejection link event bits.
module uk_csr_port_status
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts   = $clog2(NumPorts),
    localparam int unsigned EventWidth = 2 * $bits(uk_link_event_t)  // injection, ejection
) (
    input logic clk_i,
    input logic rst_ni,

    // REPORTS AND EVENTS
    input logic           [NumPorts-1:0]                      tx_status_valid_i,
    input logic           [NumPorts-1:0][StatusCodeWidth-1:0] tx_status_code_i,
    input uk_link_event_t [NumPorts-1:0]                      tx_event_i,
    input uk_link_event_t [NumPorts-1:0]                      rx_event_i,

    // SOFTWARE ACCESS
    input  logic [  LogPorts-1:0] port_index_i,
    input  logic                  count_clear_i,       // clearing read of STATUS_COUNT
    input  logic                  event_clear_i,       // write of LINK_EVENT
    input  logic [EventWidth-1:0] event_clear_bits_i,
    output logic [ DataWidth-1:0] count_word_o,
    output logic [ DataWidth-1:0] event_word_o,
    output logic [  NumPorts-1:0] event_ports_o,       // port has a link event bit set
    output logic                  event_any_o          // some link event this cycle
);

  localparam int unsigned CountWidth = 16;
  localparam logic [CountWidth-1:0] CountMax = '1;

  // REPORT CLASSES
  // Codes 1 and 2 are refusals at the ingress. Every other code reports a packet that
  // was accepted and then given up.
  logic [NumPorts-1:0] report_refused;
  logic [NumPorts-1:0] report_aborted;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      report_refused[port] = tx_status_valid_i[port] &&
          ((tx_status_code_i[port] == STATUS_OUTSIDE) ||
           (tx_status_code_i[port] == STATUS_UNREACHABLE));
      report_aborted[port] = tx_status_valid_i[port] && !report_refused[port];
    end
  end

  // COUNTS
  // A report in the cycle of the clearing read starts the new count at one.
  logic [NumPorts-1:0][CountWidth-1:0] refused_count_q;
  logic [NumPorts-1:0][CountWidth-1:0] aborted_count_q;
  logic [NumPorts-1:0]                 count_clear;

  always_comb begin
    count_clear = '0;
    count_clear[port_index_i] = count_clear_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_count_q <= '0;
      aborted_count_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (count_clear[port]) begin
          refused_count_q[port] <= CountWidth'(report_refused[port]);
          aborted_count_q[port] <= CountWidth'(report_aborted[port]);
        end else begin
          if (report_refused[port] && (refused_count_q[port] != CountMax)) begin
            refused_count_q[port] <= refused_count_q[port] + 1'b1;
          end
          if (report_aborted[port] && (aborted_count_q[port] != CountMax)) begin
            aborted_count_q[port] <= aborted_count_q[port] + 1'b1;
          end
        end
      end
    end
  end

  assign count_word_o = {aborted_count_q[port_index_i], refused_count_q[port_index_i]};

  // LINK EVENT BITS
  // Bits 3:0 hold the injection link and bits 7:4 the ejection link, each as parity,
  // misroute, watchdog and overflow from bit 0 up. An event in the cycle of a
  // write-one-to-clear keeps its bit set.
  logic [NumPorts-1:0][EventWidth-1:0] event_bits_q;
  logic [NumPorts-1:0][EventWidth-1:0] event_new;
  logic [NumPorts-1:0][EventWidth-1:0] event_clear;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      event_new[port]   = {event_bits(rx_event_i[port]), event_bits(tx_event_i[port])};
      event_clear[port] = '0;
    end
    event_clear[port_index_i] = event_clear_i ? event_clear_bits_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_bits_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if ((event_new[port] != '0) || (event_clear[port] != '0)) begin
          event_bits_q[port] <= (event_bits_q[port] & ~event_clear[port]) | event_new[port];
        end
      end
    end
  end

  always_comb begin
    event_word_o = '0;
    event_word_o[3:0] = event_bits_q[port_index_i][3:0];
    event_word_o[11:8] = event_bits_q[port_index_i][7:4];
    for (int unsigned port = 0; port < NumPorts; port++) begin
      event_ports_o[port] = (event_bits_q[port] != '0);
    end
  end

  assign event_any_o = (event_new != '0);

  function automatic logic [3:0] event_bits(input uk_link_event_t link_event);
    return {link_event.overflow, link_event.watchdog, link_event.misroute, link_event.parity};
  endfunction

endmodule
