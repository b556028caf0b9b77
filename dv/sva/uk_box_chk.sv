// Assertions for uk_box, bound to every instance.
module uk_box_chk
  import uk_pkg::*;
#(
    localparam int unsigned NumSides = 2,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned CountWidth = $clog2(DataFifoDepth + 1)
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic         [StageWidth-1:0]             stage_i,
    input uk_flit_t     [           1:0]             in_flit_i,
    input uk_link_rsp_t [           1:0]             in_rsp_o,
    input uk_flit_t     [           1:0]             out_flit_o,
    input logic                                      forced_i,
    input logic         [           1:0]             in_dead_i,
    input logic         [           1:0]             out_dead_i,
    input logic         [           1:0][NumVcs-1:0] out_hold_i,
    input logic         [           1:0]             out_resync_i,
    input logic         [TimerWidth-1:0]             watchdog_limit_i,
    input logic         [           1:0]             in_parity_error_o,
    input logic         [           1:0]             in_misroute_o,
    input logic         [           1:0]             in_overflow_o,
    input logic         [           1:0]             in_firewall_drop_o,
    input logic         [           1:0]             out_watchdog_o,
    input logic         [           1:0][NumVcs-1:0] out_worm_open_o,
    input logic         [           1:0][NumVcs-1:0] out_credits_home_o,
    input logic         [           1:0][GenWidth-1:0] in_gen_i,
    input logic         [           1:0]             in_stale_o,

    // INTERNAL
    input logic [NumSides-1:0][NumVcs-1:0][ CountWidth-1:0] fifo_count,
    input logic [NumSides-1:0][NumVcs-1:0]                  fifo_valid,
    input logic [NumSides-1:0][NumVcs-1:0]                  fifo_pop,
    input logic [NumSides-1:0][NumVcs-1:0][CreditWidth-1:0] credit_count,
    input logic [NumSides-1:0][NumVcs-1:0]                  owner_valid_q,
    input logic [NumSides-1:0][NumVcs-1:0]                  owner_q,
    input logic [NumSides-1:0][NumVcs-1:0]                  worm_open_q,
    input logic [NumSides-1:0][NumVcs-1:0][   NumSides-1:0] head_grant,
    input logic [NumSides-1:0][NumVcs-1:0]                  flit_sent,
    input logic [NumSides-1:0]                              flit_source,
    input logic [NumSides-1:0][NumVcs-1:0]                  fifo_head
);

  // Start-up values before the first reset are no state of the design, so the checks
  // start at the first clock edge seen in reset. The checker's own start-up value is the
  // point of this flag, so it is initialized.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  function automatic int depth_of(input int unsigned vc);
    return int'((vc == VcData) ? DataFifoDepth : AckFifoDepth);
  endfunction

  // The helpers read only the fields they check.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic good_parity(input uk_flit_t flit);
    return flit.frame_parity == frame_parity(flit.vc, flit.head, flit.tail, flit.poison) &&
        flit.data_parity == odd_parity32(flit.data);
  endfunction

  function automatic logic is_aborted_tail(input uk_flit_t flit);
    return flit.valid && !flit.head && flit.tail && flit.poison && flit.data == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A separate net keeps the asynchronous reset out of the synchronous assertion logic.
  logic in_reset;

  assign in_reset = !rst_ni || !reset_seen;

  // OUTPUT WORM SHADOW
  logic [NumSides-1:0][NumVcs-1:0] shadow_open_q;
  logic [NumSides-1:0][NumVcs-1:0] shadow_open_now;
  logic [NumSides-1:0][NumVcs-1:0] shadow_owner_q;

  always_comb begin
    shadow_open_now = shadow_open_q;
    for (int unsigned side = 0; side < NumSides; side++) begin
      if (out_flit_o[side].valid) begin
        if (out_flit_o[side].tail) begin
          shadow_open_now[side][out_flit_o[side].vc] = 1'b0;
        end else if (out_flit_o[side].head) begin
          shadow_open_now[side][out_flit_o[side].vc] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_open_q  <= '0;
      shadow_owner_q <= '0;
    end else begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          shadow_open_q[side][vc] <= out_resync_i[side] ? 1'b0 : shadow_open_now[side][vc];
          if (flit_sent[side][vc] && fifo_head[flit_source[side]][vc]) begin
            shadow_owner_q[side][vc] <= flit_source[side];
          end
        end
      end
    end
  end

  // INPUT CREDIT SHADOW
  // Every flit accepted into a FIFO owes its sender one credit, unless the input dies.
  logic [NumSides-1:0][NumVcs-1:0][CountWidth:0] owed_q;
  logic [NumSides-1:0][NumVcs-1:0]               owed_valid_q;
  logic [NumSides-1:0][NumVcs-1:0]               accepted;

  always_comb begin
    for (int unsigned side = 0; side < NumSides; side++) begin
      for (int unsigned vc = 0; vc < NumVcs; vc++) begin
        accepted[side][vc] = in_flit_i[side].valid && !in_dead_i[side] &&
            in_flit_i[side].vc == 1'(vc) &&
            in_flit_i[side].frame_parity == frame_parity(
            in_flit_i[side].vc, in_flit_i[side].head, in_flit_i[side].tail,
                in_flit_i[side].poison) && int'(fifo_count[side][vc]) < depth_of(vc);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      owed_valid_q <= '1;
    end else begin
      for (int unsigned side = 0; side < NumSides; side++) begin
        for (int unsigned vc = 0; vc < NumVcs; vc++) begin
          if (in_dead_i[side]) begin
            owed_q[side][vc] <= '0;
            owed_valid_q[side][vc] <= 1'b0;
          end else if (!owed_valid_q[side][vc]) begin
            owed_q[side][vc] <= '0;
            owed_valid_q[side][vc] <= fifo_count[side][vc] == '0 &&
                !in_rsp_o[side].credit[vc] && !accepted[side][vc];
          end else begin
            owed_q[side][vc] <= owed_q[side][vc] + (CountWidth + 1)'(accepted[side][vc]) -
                (CountWidth + 1)'(in_rsp_o[side].credit[vc]);
          end
        end
      end
    end
  end

  // FIREWALL WINDOW
  // The crossing check starts once forced_i has held since a moment when the box was
  // empty, because a worm admitted before the firewall closed may still leave.
  logic forced_clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forced_clean_q <= 1'b0;
    end else if (!forced_i) begin
      forced_clean_q <= 1'b0;
    end else if (fifo_count == '0 && worm_open_q == '0) begin
      forced_clean_q <= 1'b1;
    end
  end

  // PROPERTIES
  for (genvar side = 0; side < NumSides; side++) begin : g_side
    localparam logic SideBit = (side != 0);

    // Output link
    a_idle_zero :
    assert property (@(posedge clk_i) disable iff (in_reset)
        !out_flit_o[side].valid |-> out_flit_o[side] == '0);

    a_out_parity :
    assert property (@(posedge clk_i) disable iff (in_reset) out_flit_o[side].valid |-> good_parity(
        out_flit_o[side]
    ));

    a_no_send_in_resync :
    assert property (@(posedge clk_i) disable iff (in_reset)
        out_resync_i[side] |=> !out_flit_o[side].valid);

    a_dead_output_aborts_only :
    assert property (@(posedge clk_i) disable iff (in_reset)
        out_dead_i[side] |=> !out_flit_o[side].valid || is_aborted_tail(
        out_flit_o[side]
    ));

    a_forced_no_crossing :
    assert property (@(posedge clk_i) disable iff (in_reset)
        forced_clean_q && (|flit_sent[side]) |-> flit_source[side] == SideBit);

    a_in_dead_quiet :
    assert property (@(posedge clk_i) disable iff (in_reset)
        in_dead_i[side] |-> in_rsp_o[side].credit == '0 && in_rsp_o[side].empty == '1 &&
            in_rsp_o[side].blocked == '0);

    // Events follow an arriving flit or an armed watchdog
    a_parity_event_cause :
    assert property (@(posedge clk_i) disable iff (in_reset) in_parity_error_o[side] |-> $past(
        in_flit_i[side].valid && !in_dead_i[side]
    ));

    a_overflow_event_cause :
    assert property (@(posedge clk_i) disable iff (in_reset) in_overflow_o[side] |-> $past(
        in_flit_i[side].valid && !in_dead_i[side]
    ));

    a_misroute_event_cause :
    assert property (@(posedge clk_i) disable iff (in_reset) in_misroute_o[side] |-> $past(
        in_flit_i[side].valid && in_flit_i[side].head
    ));

    a_firewall_event_cause :
    assert property (@(posedge clk_i) disable iff (in_reset) in_firewall_drop_o[side] |-> $past(
        forced_i && in_flit_i[side].valid && in_flit_i[side].head
    ));

    a_watchdog_armed :
    assert property (@(posedge clk_i) disable iff (in_reset) out_watchdog_o[side] |-> $past(
        watchdog_limit_i != '0
    ));

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      localparam int Depth = int'((vc == VcData) ? DataFifoDepth : AckFifoDepth);
      localparam logic VcBit = (vc != 0);

      // Credits
      a_credit_bound :
      assert property (@(posedge clk_i) disable iff (in_reset)
          int'(credit_count[side][vc]) <= Depth);

      a_send_with_credit :
      assert property (@(posedge clk_i) disable iff (in_reset)
          out_flit_o[side].valid && out_flit_o[side].vc == VcBit |->
              $past(
          credit_count[side][vc]
      ) != '0);

      a_credits_home :
      assert property (@(posedge clk_i) disable iff (in_reset)
          out_credits_home_o[side][vc] == (int'(credit_count[side][vc]) == Depth));

      a_resync_load :
      assert property (@(posedge clk_i) disable iff (in_reset) $fell(
          out_resync_i[side]
      ) |=> int'(credit_count[side][vc]) == Depth);

      // Hold
      a_hold_no_head :
      assert property (@(posedge clk_i) disable iff (in_reset)
          out_hold_i[side][vc] |=> !(out_flit_o[side].valid && out_flit_o[side].vc == VcBit &&
              out_flit_o[side].head));

      // Worm framing on the output
      a_head_on_closed_vc :
      assert property (@(posedge clk_i) disable iff (in_reset)
          out_flit_o[side].valid && out_flit_o[side].vc == VcBit && out_flit_o[side].head |->
              !shadow_open_q[side][vc]);

      a_body_in_open_worm :
      assert property (@(posedge clk_i) disable iff (in_reset)
          out_flit_o[side].valid && out_flit_o[side].vc == VcBit && !out_flit_o[side].head &&
              !is_aborted_tail(
          out_flit_o[side]
      ) |-> shadow_open_q[side][vc]);

      a_worm_open_status :
      assert property (@(posedge clk_i) disable iff (in_reset)
          out_worm_open_o[side][vc] == shadow_open_now[side][vc]);

      a_one_owner :
      assert property (@(posedge clk_i) disable iff (in_reset)
          flit_sent[side][vc] && !fifo_head[flit_source[side]][vc] |->
              owner_valid_q[side][vc] && flit_source[side] == shadow_owner_q[side][vc]);

      a_head_grant_onehot :
      assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(head_grant[side][vc]));

      // Input FIFO and credit return
      a_fifo_bound :
      assert property (@(posedge clk_i) disable iff (in_reset) int'(fifo_count[side][vc]) <= Depth);

      a_pop_not_empty :
      assert property (@(posedge clk_i) disable iff (in_reset)
          fifo_pop[side][vc] |-> fifo_valid[side][vc]);

      a_input_credit_conservation :
      assert property (@(posedge clk_i) disable iff (in_reset)
          owed_valid_q[side][vc] && !in_dead_i[side] |->
              int'(owed_q[side][vc]) == int'(fifo_count[side][vc]) +
                  int'(in_rsp_o[side].credit[vc]));

      a_empty_status :
      assert property (@(posedge clk_i) disable iff (in_reset)
          !in_dead_i[side] |-> in_rsp_o[side].empty[vc] == (fifo_count[side][vc] == '0));
    end
  end

  // PREVIOUS-GENERATION HEADS
  // Every accepted flit is queued here with its head bit and generation, and in_stale_o
  // must report a queued head of the generation before in_gen_i, one cycle late.
  for (genvar side = 0; side < NumSides; side++) begin : g_stale
    logic [NumVcs-1:0] expected_q;

    for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
      localparam int Depth = depth_of(vc);
      logic [DataFifoDepth-1:0]               model_head_q;
      logic [DataFifoDepth-1:0][GenWidth-1:0] model_gen_q;
      int                                     model_count_q;
      logic                                   accept;
      logic                                   remove;
      logic                                   any_stale;

      assign accept = in_flit_i[side].valid && !in_dead_i[side] &&
          (in_flit_i[side].vc == 1'(vc)) && (in_flit_i[side].frame_parity == frame_parity(
          in_flit_i[side].vc, in_flit_i[side].head, in_flit_i[side].tail, in_flit_i[side].poison
      )) && (model_count_q < Depth);
      assign remove = (fifo_pop[side][vc] || in_dead_i[side]) && (model_count_q > 0);

      always_comb begin
        any_stale = 1'b0;
        for (int entry = 0; entry < Depth; entry++) begin
          if (entry < model_count_q && model_head_q[entry] &&
              model_gen_q[entry] == GenWidth'(in_gen_i[side] - 1)) begin
            any_stale = 1'b1;
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          model_head_q  <= '0;
          model_gen_q   <= '0;
          model_count_q <= 0;
          expected_q[vc] <= 1'b0;
        end else begin
          automatic logic [DataFifoDepth-1:0] heads = model_head_q;
          automatic logic [DataFifoDepth-1:0][GenWidth-1:0] gens = model_gen_q;
          automatic int count = model_count_q;
          if (remove) begin
            for (int entry = 0; entry < DataFifoDepth - 1; entry++) begin
              heads[entry] = heads[entry+1];
              gens[entry]  = gens[entry+1];
            end
            count = count - 1;
          end
          if (accept) begin
            heads[count] = in_flit_i[side].head;
            gens[count]  = in_flit_i[side].data[GenWidth-1:0];
            count = count + 1;
          end
          model_head_q   <= heads;
          model_gen_q    <= gens;
          model_count_q  <= count;
          expected_q[vc] <= any_stale;
        end
      end

      a_stale_model_count :
      assert property (@(posedge clk_i) disable iff (in_reset)
          model_count_q == int'(fifo_count[side][vc]));
    end

    a_stale_report :
    assert property (@(posedge clk_i) disable iff (in_reset) in_stale_o[side] == (|expected_q))
    else $error("stale report %0d on input %0d, expected %0d", in_stale_o[side], side, expected_q);
  end

  // Broadcast: while both data VCs are owned by one input, a data flit leaves on
  // both outputs in the same cycle or on neither.
  a_bcast_lockstep :
  assert property (@(posedge clk_i) disable iff (in_reset)
      owner_valid_q[0][VcData] && owner_valid_q[1][VcData] &&
          owner_q[0][VcData] == owner_q[1][VcData] && out_dead_i == '0 |->
          flit_sent[0][VcData] == flit_sent[1][VcData]);

  // A broadcast head at a stage below m leaves on both outputs in the same cycle.
  logic [1:0] bcast_head;

  for (genvar side = 0; side < NumSides; side++) begin : g_bcast_head
    /* verilator lint_off UNUSEDSIGNAL */
    uk_header_t head_header;
    /* verilator lint_on UNUSEDSIGNAL */

    assign head_header = uk_header_t'(out_flit_o[side].data);
    assign bcast_head[side] = out_flit_o[side].valid && out_flit_o[side].vc == 1'(VcData) &&
        out_flit_o[side].head && head_header.pkt_type == PKT_DATA &&
        32'(stage_i) < LogPorts && head_header.bcast[stage_i];
  end

  a_bcast_head_pair :
  assert property (@(posedge clk_i) disable iff (in_reset) (|bcast_head) && $past(
      out_dead_i
  ) == '0 |-> out_flit_o[0] == out_flit_o[1]);

  // The stage is a tied constant within range
  a_stage_constant :
  assert property (@(posedge clk_i) disable iff (in_reset)
      32'(stage_i) <= LogPorts && $stable(stage_i));

  // COVERAGE
  c_bcast_body :
  cover property (@(posedge clk_i) disable iff (in_reset)
      owner_valid_q[0][VcData] && owner_valid_q[1][VcData] &&
          owner_q[0][VcData] == owner_q[1][VcData] && flit_sent[0][VcData]);

  c_both_vcs_busy :
  cover property (@(posedge clk_i) disable iff (in_reset)
      out_worm_open_o[0][VcData] && out_flit_o[0].valid && out_flit_o[0].vc == 1'(VcAck));

  c_firewall :
  cover property (@(posedge clk_i) disable iff (in_reset) |in_firewall_drop_o);

  c_aborted_tail :
  cover property (@(posedge clk_i) disable iff (in_reset) is_aborted_tail(
      out_flit_o[0]
  ) || is_aborted_tail(
      out_flit_o[1]
  ));

endmodule

// A hierarchical simulation build compiles this unit as a block of its own. The parent's
// pass sees only the block's ports, so the bind is left to the block's pass.
`ifndef UK_HIER_PARENT
bind uk_box uk_box_chk u_uk_box_chk (.*);
`endif
