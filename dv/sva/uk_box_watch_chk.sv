// Watched-head rule of the box contract as concurrent SVA, bound to every uk_box.
module uk_box_watch_chk
  import uk_pkg::*;
#(
    localparam int unsigned NumSides   = 2,
    localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1)
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic     [StageWidth-1:0]                             stage_i,
    input logic     [ AddrWidth-1:0]                             box_index_i,
    input uk_flit_t [  NumSides-1:0]                             in_flit_i,
    input uk_flit_t [  NumSides-1:0]                             out_flit_o,
    input logic     [  NumSides-1:0]                             in_dead_i,
    input logic     [  NumSides-1:0][NumVcs-1:0][CountWidth-1:0] in_fifo_count_o
);

  // WATCH CHOICE
  // The proof takes two free constant headers. Here each input's next head becomes its
  // watched header whenever the box holds no entry, so the marks never straddle a change.
  logic [NumSides-1:0][DataWidth-1:0] header_q;
  logic [NumSides-1:0][DataWidth-1:0] header;
  logic                               box_empty;

  assign box_empty = (in_fifo_count_o == '0) && (u_contract.count_q == '0) &&
      (u_contract.accept_q == '0);

  always_comb begin
    header = header_q;
    for (int unsigned side = 0; side < NumSides; side++) begin
      if (box_empty && in_flit_i[side].valid && in_flit_i[side].head) begin
        header[side] = in_flit_i[side].data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
    end else begin
      header_q <= header;
    end
  end

  // CONTRACT STATE
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSides-1:0][NumVcs-1:0][1:0][CountWidth:0] watch_held;
  logic [NumSides-1:0][NumVcs-1:0][1:0][1:0] watch_route;
  logic [NumSides-1:0][NumVcs-1:0][1:0][DataFifoDepth:0] watch_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumSides-1:0] watch_out;
  logic [NumSides-1:0] rule;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSides-1:0][NumVcs-1:0] watch_flush;
  /* verilator lint_on UNUSEDSIGNAL */

  uk_box_watch_contract #(
      .Assume(1'b0),
      .Check (1'b0)
  ) u_contract (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_i        (stage_i),
      .box_index_i    (box_index_i),
      .in_flit_i      (in_flit_i),
      .out_flit_o     (out_flit_o),
      .in_dead_i      (in_dead_i),
      .in_fifo_count_o(in_fifo_count_o),
      .watch_header_i (header),
      .watch_held_o   (watch_held),
      .watch_route_o  (watch_route),
      .watch_slot_o   (watch_slot),
      .watch_out_o    (watch_out),
      .rule_o         (rule),
      .flush_o        (watch_flush)
  );

  // WATCHED HEAD LEAVES ON ITS ROUTE
  for (genvar side = 0; side < NumSides; side++) begin : g_side
    a_watched_head_explained :
    assert property (@(posedge clk_i) disable iff (!rst_ni) watch_out[side] |-> rule[side]);
    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      a_dead_input_flushed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          in_dead_i[side] && in_fifo_count_o[side][vc] != '0 |=>
          in_fifo_count_o[side][vc] == $past(
          in_fifo_count_o[side][vc]
      ) - 1'b1);
    end
    c_watched_head_out :
    cover property (@(posedge clk_i) disable iff (!rst_ni) watch_out[side]);
  end

endmodule

bind uk_box uk_box_watch_chk u_box_watch_chk (.*);
