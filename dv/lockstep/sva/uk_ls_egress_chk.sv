// Assertions for the egress: AXI4-Stream rules, queue and sent pointer.
module uk_ls_egress_chk
  import uk_ls_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic            [BufferPtrWidth-1:0] epoch_egress_release_i,
    input logic            [BufferPtrWidth-1:0] egress_epoch_sent_o,
    input uk_ls_ram_read_t                      egress_ram_request_o,
    input logic                                 ls_sink_tvalid_o,
    input logic                                 sink_ls_tready_i,
    input logic            [     DataWidth-1:0] ls_sink_tdata_o,
    input logic                                 ls_sink_tlast_o,
    input logic            [     DestWidth-1:0] ls_sink_tdest_o,
    input logic            [     UserWidth-1:0] ls_sink_tuser_o,
    input logic            [BufferPtrWidth-1:0] read_ptr_q
);

  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // AXI4-STREAM
  a_valid_held :
  assert property (ls_sink_tvalid_o && !sink_ls_tready_i |=> ls_sink_tvalid_o);
  a_beat_stable :
  assert property (ls_sink_tvalid_o && !sink_ls_tready_i |=> $stable(
      {ls_sink_tdata_o, ls_sink_tlast_o, ls_sink_tdest_o, ls_sink_tuser_o}
  ));
  a_error_on_last :
  assert property (ls_sink_tvalid_o && ls_sink_tuser_o[MarkerBit] |-> ls_sink_tlast_o);

  // POINTERS
  a_read_released :
  assert property (egress_ram_request_o.enable |->
      read_ptr_q != epoch_egress_release_i &&
      egress_ram_request_o.addr == read_ptr_q[BufferAddrWidth-1:0]);
  a_read_behind_release :
  assert property (BufferPtrWidth'(epoch_egress_release_i - read_ptr_q) <=
      BufferPtrWidth'(BufferDepth));
  a_sent_behind_read :
  assert property (BufferPtrWidth'(read_ptr_q - egress_epoch_sent_o) <=
      BufferPtrWidth'(PrefetchDepth));
  a_sent_per_handshake :
  assert property (egress_epoch_sent_o == $past(
      egress_epoch_sent_o
  ) + BufferPtrWidth'($past(
      ls_sink_tvalid_o && sink_ls_tready_i
  )));

endmodule

bind uk_ls_egress uk_ls_egress_chk u_ls_egress_chk (.*);
