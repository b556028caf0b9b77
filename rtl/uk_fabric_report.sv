// Link events and bypass state of the fabric, as reported to the fault manager.
module uk_fabric_report
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // BYPASS TARGETS AND STATE
    input logic [NumBoxes-1:0] stagem_enable_i,
    input logic [NumBoxes-1:0] stagem_fault_i,
    input logic [NumBoxes-1:0] stage0_bypass_i,
    input logic [NumBoxes-1:0] stagem_in_path_i,
    input logic [NumBoxes-1:0] stagem_connect_i,
    input logic [NumBoxes-1:0] stagem_settled_i,
    input logic [NumBoxes-1:0] stage0_in_path_i,
    input logic [NumBoxes-1:0] stage0_connect_i,
    input logic [NumBoxes-1:0] stage0_settled_i,
    input logic [NumPorts-1:0] inject_resync_i,   // injection link senders in resync

    // BOX EVENTS BY STAGE AND LABEL
    input logic                                 box_in_parity_error_i[LogPorts+1][NumPorts],
    input logic                                 box_in_misroute_i    [LogPorts+1][NumPorts],
    input logic                                 box_in_overflow_i    [LogPorts+1][NumPorts],
    input logic                                 box_out_watchdog_i   [LogPorts+1][NumPorts],
    input logic                                 box_out_resync_i     [LogPorts+1][NumPorts],
    input logic [LogPorts:0][NumBoxes-1:0][1:0] box_firewall_drop_i,
    input logic [LogPorts:0][NumBoxes-1:0][1:0] box_overflow_i,

    output logic                                             switch_done_o,
    output uk_link_event_t [  LogPorts:0][NumPorts-1:0]      link_event_o,
    output uk_link_event_t [NumPorts-1:0]                    inject_event_o,
    output uk_link_event_t [NumPorts-1:0]                    eject_event_o,
    output logic           [  LogPorts:0][NumBoxes-1:0][1:0] firewall_o,
    output logic           [  LogPorts:0][NumBoxes-1:0][1:0] overflow_o
);

  localparam int unsigned StageM = LogPorts;

  // SWITCH DONE
  // A healthy stage-m box whose enable fell is left out of switch done. No port uses it
  // once the enable is low, and it finishes its leave on its own, so a leave that waits
  // for its partition's traffic does not hold up the updates of other partitions.
  // The flag is registered like every signal that leaves the fabric, so it describes the
  // previous cycle. The fault manager's minimum wait covers the extra cycle.
  logic [NumBoxes-1:0] stagem_done;
  logic switch_done;

  assign stagem_done = (~stagem_enable_i & ~stagem_fault_i) |
      (stagem_settled_i & ~(stagem_in_path_i ^ stagem_enable_i));

  assign switch_done = (&stagem_done) && (&stage0_settled_i) &&
      (stage0_in_path_i == ~stage0_bypass_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_done_o <= 1'b0;
    end else begin
      switch_done_o <= switch_done;
    end
  end

  // LINK EVENTS
  // Parity, misroute and overflow come from the link's receiver and the watchdog from its
  // sender. Box events are registered, so a receiver event is gated with the bypass state
  // of the cycle in which its flit arrived. A box out of the path, a cut link and a sender
  // in resync report nothing.
  logic [NumBoxes-1:0] stagem_path_q;  // box in the path and connected
  logic [NumBoxes-1:0] stagem_direct_q;  // injection link straight to stage m-1
  logic [NumBoxes-1:0] stage0_path_q;
  logic [NumBoxes-1:0] stage0_direct_q;  // stage-1 output straight to the port
  logic [NumPorts-1:0] inject_resync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stagem_path_q   <= '0;
      stagem_direct_q <= '0;
      stage0_path_q   <= '0;
      stage0_direct_q <= '0;
      inject_resync_q <= '1;
    end else begin
      stagem_path_q   <= stagem_in_path_i & stagem_connect_i;
      stagem_direct_q <= ~stagem_in_path_i & stagem_connect_i;
      stage0_path_q   <= stage0_in_path_i & stage0_connect_i;
      stage0_direct_q <= ~stage0_in_path_i & stage0_connect_i;
      inject_resync_q <= inject_resync_i;
    end
  end

  uk_link_event_t [  LogPorts:0][NumPorts-1:0] link_event;
  uk_link_event_t [NumPorts-1:0]               inject_event;
  uk_link_event_t [NumPorts-1:0]               eject_event;

  for (genvar label = 0; label < NumPorts; label++) begin : g_event
    localparam int unsigned Box = label / 2;
    logic inject_via_box;
    logic inject_direct;

    assign link_event[0][label] = '{
            parity: 1'b0,
            misroute: 1'b0,
            watchdog: box_out_watchdog_i[0][label] && !box_out_resync_i[0][label],
            overflow: 1'b0
        };

    for (genvar level = 1; level < StageM; level++) begin : g_level
      logic receiver_in_path;
      if (level == 1) begin : g_stage0_receiver
        assign receiver_in_path = stage0_path_q[Box];
      end else begin : g_box_receiver
        assign receiver_in_path = 1'b1;
      end
      assign link_event[level][label] = '{
              parity: box_in_parity_error_i[level-1][label] && receiver_in_path,
              misroute: box_in_misroute_i[level-1][label] && receiver_in_path,
              watchdog: box_out_watchdog_i[level][label] && !box_out_resync_i[level][label],
              overflow: box_in_overflow_i[level-1][label] && receiver_in_path
          };
    end

    assign link_event[StageM][label] = '{
            parity: box_in_parity_error_i[StageM-1][label] && stagem_path_q[Box],
            misroute: box_in_misroute_i[StageM-1][label] && stagem_path_q[Box],
            watchdog: box_out_watchdog_i[StageM][label] && !box_out_resync_i[StageM][label],
            overflow: box_in_overflow_i[StageM-1][label] && stagem_path_q[Box]
        };

    // Injection link receiver: the stage-m box, or stage m-1 behind a bypassed box
    assign inject_via_box = stagem_path_q[Box] && !inject_resync_q[label];
    assign inject_direct = stagem_direct_q[Box] && !inject_resync_q[label];
    assign inject_event[label] = '{
            parity: (box_in_parity_error_i[StageM][label] && inject_via_box) ||
                    (box_in_parity_error_i[StageM-1][label] && inject_direct),
            misroute: (box_in_misroute_i[StageM][label] && inject_via_box) ||
                      (box_in_misroute_i[StageM-1][label] && inject_direct),
            watchdog: 1'b0,
            overflow: (box_in_overflow_i[StageM][label] && inject_via_box) ||
                      (box_in_overflow_i[StageM-1][label] && inject_direct)
        };

    // Ejection link sender: the stage-0 box, or stage 1 behind a bypassed box
    assign eject_event[label] = '{
            parity: 1'b0,
            misroute: 1'b0,
            watchdog: (box_out_watchdog_i[0][label] && stage0_path_q[Box]) ||
                      (box_out_watchdog_i[1][label] && stage0_direct_q[Box]),
            overflow: 1'b0
        };
  end

  // EVENT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_event_o   <= '0;
      inject_event_o <= '0;
      eject_event_o  <= '0;
      firewall_o     <= '0;
      overflow_o     <= '0;
    end else begin
      link_event_o   <= link_event;
      inject_event_o <= inject_event;
      eject_event_o  <= eject_event;
      firewall_o     <= box_firewall_drop_i;
      overflow_o     <= box_overflow_i;
    end
  end

endmodule
