// Link switch sequencer for one bypassable box (stage m or stage 0).
module uk_fabric_switch
  import uk_pkg::*;
#(
    parameter bit ResetInPath = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic target_in_path_i,
    input logic target_fault_i,    // a box leaving the path is cut, not drained

    input logic [1:0][NumVcs-1:0] upstream_drained_i,     // worm boundary, credits home
    input logic [1:0]             box_quiet_i,            // box input empty, link idle
    input logic [1:0]             downstream_quiet_i,     // receiver empty, link idle
    input logic [1:0]             downstream_data_idle_i, // receiver data FIFO empty, link idle

    output logic              in_path_o,
    output logic              in_path_next_o,
    output logic              active_o,           // in the path and staying there, registered
    output logic              connect_o,
    output logic [NumVcs-1:0] upstream_hold_o,
    output logic              upstream_resync_o,
    output logic              upstream_resync_next_o,
    output logic              box_resync_o,
    output logic [       1:0] abort_o,
    output logic              settled_o
);

  typedef enum logic [2:0] {
    StSteady,
    StHoldData,
    StHoldAck,
    StSwitch,
    StResync,
    StAbort
  } switch_state_e;

  switch_state_e state_q;
  switch_state_e state_d;
  logic init_done_q;
  logic in_path_q;
  logic in_path_d;
  logic connect_q;
  logic connect_d;
  logic [NumVcs-1:0] hold_q;
  logic [NumVcs-1:0] hold_d;
  logic resync_q;
  logic resync_d;
  logic [1:0] abort_q;
  logic [1:0] abort_d;
  logic [1:0] abort_done_q;
  logic [1:0] abort_done_d;
  logic active_q;
  logic active_d;

  // STATUS QUALIFIERS
  // Every status must hold for two cycles in a row, so a receiver that reports empty
  // one cycle late or a sender that sees its hold one cycle late is still safe.
  logic data_drained_now;
  logic ack_drained_now;
  logic quiet_now;
  logic [1:0] data_idle_now;
  logic data_drained_q;
  logic ack_drained_q;
  logic quiet_q;
  logic [1:0] data_idle_q;
  logic data_drained;
  logic ack_drained;
  logic quiet;
  logic [1:0] data_idle;

  assign data_drained_now = upstream_drained_i[0][VcData] && upstream_drained_i[1][VcData];
  assign ack_drained_now  = upstream_drained_i[0][VcAck] && upstream_drained_i[1][VcAck];
  assign quiet_now        = (&downstream_quiet_i) && (!in_path_q || (&box_quiet_i));
  assign data_idle_now    = downstream_data_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_drained_q <= 1'b0;
      ack_drained_q  <= 1'b0;
      quiet_q        <= 1'b0;
      data_idle_q    <= '0;
    end else begin
      data_drained_q <= data_drained_now;
      ack_drained_q  <= ack_drained_now;
      quiet_q        <= quiet_now;
      data_idle_q    <= data_idle_now;
    end
  end

  assign data_drained = data_drained_now && data_drained_q;
  assign ack_drained  = ack_drained_now && ack_drained_q;
  assign quiet        = quiet_now && quiet_q;
  assign data_idle    = data_idle_now & data_idle_q;

  // NEXT STATE
  // A faulty box that is leaving the path cannot drain, so it is cut in any state but
  // the switch cycle and the abort sequence.
  logic cut;

  assign cut = in_path_q && !target_in_path_i && target_fault_i &&
      (state_q != StSwitch) && (state_q != StAbort);

  always_comb begin
    state_d      = state_q;
    in_path_d    = in_path_q;
    connect_d    = connect_q;
    hold_d       = hold_q;
    resync_d     = resync_q;
    abort_d      = '0;
    abort_done_d = abort_done_q;

    case (state_q)
      StSteady: begin
        if (target_in_path_i != in_path_q) begin
          state_d = StHoldData;
          hold_d[VcData] = 1'b1;
        end
      end

      StHoldData: begin
        if (target_in_path_i == in_path_q) begin
          state_d = StSteady;
          hold_d  = '0;
        end else if (data_drained) begin
          state_d = StHoldAck;
          hold_d  = '1;
        end
      end

      StHoldAck: begin
        if (target_in_path_i == in_path_q) begin
          state_d = StSteady;
          hold_d  = '0;
        end else if (data_drained && ack_drained) begin
          state_d   = StSwitch;
          connect_d = 1'b0;
          resync_d  = 1'b1;
        end
      end

      // One cycle with both paths cut, so nothing launched before the resync was seen
      // reaches the new receiver.
      StSwitch: begin
        state_d   = StResync;
        in_path_d = !in_path_q;
        connect_d = 1'b1;
      end

      StResync: begin
        if (quiet) begin
          state_d  = StSteady;
          hold_d   = '0;
          resync_d = 1'b0;
        end
      end

      // The box has left the path as faulty. Each receiver it fed may hold an open worm,
      // so it gets one aborted tail once its data FIFO is empty, then the new sender is
      // connected and kept in resync until the receiver is quiet.
      StAbort: begin
        for (int side = 0; side < 2; side++) begin
          if (!abort_done_q[side] && data_idle[side]) begin
            abort_d[side]      = 1'b1;
            abort_done_d[side] = 1'b1;
          end
        end
        if ((&abort_done_q) && !(|abort_q)) begin
          state_d   = StResync;
          connect_d = 1'b1;
        end
      end

      default: begin
        state_d = StSteady;
      end
    endcase

    if (cut) begin
      state_d      = StAbort;
      in_path_d    = 1'b0;
      connect_d    = 1'b0;
      hold_d       = '1;
      resync_d     = 1'b1;
      abort_done_d = '0;
    end

    // First cycle after reset: take the target directly, no sequence
    if (!init_done_q) begin
      state_d   = StSteady;
      in_path_d = target_in_path_i;
      connect_d = 1'b1;
      hold_d    = '0;
      resync_d  = 1'b0;
    end
  end

  // ACTIVITY FLAG
  // Ports read the flag one cycle late, beside an enable of the current cycle. It
  // therefore falls in the cycle before a leave can switch, while a returning target can
  // still revert it, so a port that sees it high never commits a head to a box that is
  // switching out. The acknowledgment VC is held then, so no head is sent meanwhile.
  assign active_d = in_path_d && (state_d != StHoldAck) && (state_d != StSwitch);

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StSteady;
      init_done_q  <= 1'b0;
      in_path_q    <= ResetInPath;
      connect_q    <= 1'b1;
      hold_q       <= '0;
      resync_q     <= 1'b0;
      abort_q      <= '0;
      abort_done_q <= '0;
      active_q     <= ResetInPath;
    end else begin
      state_q      <= state_d;
      init_done_q  <= 1'b1;
      in_path_q    <= in_path_d;
      connect_q    <= connect_d;
      hold_q       <= hold_d;
      resync_q     <= resync_d;
      abort_q      <= abort_d;
      abort_done_q <= abort_done_d;
      active_q     <= active_d;
    end
  end

  // OUTPUTS
  assign in_path_o         = in_path_q;
  assign in_path_next_o    = in_path_d;
  assign connect_o         = connect_q;
  assign upstream_hold_o   = hold_q;
  assign upstream_resync_o = resync_q;
  assign upstream_resync_next_o = resync_d;
  assign box_resync_o      = resync_q || !in_path_q;
  assign abort_o           = abort_q;
  assign settled_o         = (state_q == StSteady) && init_done_q;
  assign active_o          = active_q;

endmodule
