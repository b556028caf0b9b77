// Stream check of the lockstep controller: every released beat leaves once and in order.
module uk_lockstep_chk
  import uk_ls_pkg::*;
// A checker reads only the fields that it checks.
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                                     clk_i,
    input logic                                     rst_sync_n,
    input uk_ls_ram_request_t                       epoch_ram_request,
    input logic                [BufferPtrWidth-1:0] epoch_egress_release,
    input logic                [BufferPtrWidth-1:0] egress_epoch_sent,
    input uk_ls_memory_event_t                      egress_csr_memory,
    input logic                                     ls_sink_tvalid_o,
    input logic                                     sink_ls_tready_i,
    input logic                [     DataWidth-1:0] ls_sink_tdata_o,
    input logic                                     ls_sink_tlast_o,
    input logic                [     DestWidth-1:0] ls_sink_tdest_o,
    input logic                [     UserWidth-1:0] ls_sink_tuser_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  // RELEASED BEATS
  // A step of the release pointer releases the beat written on port A in the cycle before.
  // The beats wait here until the sink takes them, and a reset drops them with the buffer.
  uk_ls_stored_beat_t released_q[$];
  uk_ls_stored_beat_t sent;
  logic [BufferAddrWidth-1:0] sent_slot;
  logic [BufferDepth-1:0] uncorrected_q;  // slots read by the egress with a double error
  logic sent_uncorrected;
  logic sent_unreleased_q;
  logic sent_wrong_q;
  uk_ls_stored_beat_t written_q;
  logic [BufferPtrWidth-1:0] release_before_q;

  assign sent = {
    ls_sink_tuser_o[PassUserWidth-1:0], ls_sink_tdest_o, ls_sink_tlast_o, ls_sink_tdata_o
  };
  assign sent_slot = egress_epoch_sent[BufferAddrWidth-1:0];
  assign sent_uncorrected = uncorrected_q[sent_slot] ||
      (egress_csr_memory.uncorrected && egress_csr_memory.slot == sent_slot);

  always @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      released_q.delete();
      release_before_q  <= '0;
      uncorrected_q     <= '0;
      sent_unreleased_q <= 1'b0;
      sent_wrong_q      <= 1'b0;
    end else begin
      sent_unreleased_q <= 1'b0;
      sent_wrong_q      <= 1'b0;
      if (ls_sink_tvalid_o && sink_ls_tready_i) begin
        if (released_q.size() == 0) begin
          sent_unreleased_q <= 1'b1;
        end else begin
          // A beat with an uncorrectable memory error is sent as read.
          if (!sent_uncorrected && sent != released_q[0]) begin
            sent_wrong_q <= 1'b1;
          end
          void'(released_q.pop_front());
        end
      end
      if (egress_csr_memory.uncorrected) begin
        uncorrected_q[egress_csr_memory.slot] <= 1'b1;
      end
      release_before_q <= epoch_egress_release;
      if (epoch_egress_release != release_before_q) begin
        released_q.push_back(written_q);
      end
      if (epoch_ram_request.enable && epoch_ram_request.write) begin
        written_q <= epoch_ram_request.data[StoredWidth-1:0];
        uncorrected_q[epoch_ram_request.addr] <= 1'b0;
      end
    end
  end

  a_sent_was_released :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) !sent_unreleased_q);
  a_sent_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) !sent_wrong_q);

endmodule

bind uk_lockstep uk_lockstep_chk u_lockstep_chk (.*);
