// Assertions for the fault manager's update sequence, table and publication.
module uk_fault_mgr_chk
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     prepare,
    input logic                                     publish,
    input logic                                     snapshot,
    input logic                                     region_update_q,
    input logic                                     dirty_q,
    input logic      [ NumPorts-1:0]                snap_region_q,
    input logic                                     switch_settled,
    input logic                                     switch_timeout,
    input logic                                     fabric_fault_switch_done_i,
    input logic                                     part_fault_region_valid_i,
    input logic                                     part_fault_switch_i,
    input logic      [AddrWidth-1:0]                part_fault_region_base_i,
    input logic      [AddrWidth-1:0]                part_fault_region_mask_i,
    input logic                                     fault_part_abort_o,
    input logic                                     fault_part_published_o,
    input logic      [ NumPorts-1:0][AddrWidth-1:0] part_fault_free_mask_i,
    input logic      [ NumPorts-1:0]                stale_any,
    input logic      [ NumPorts-1:0]                calc_bump_q,
    input logic      [ NumBoxes-1:0]                calc_enable_q,
    input logic      [ NumBoxes-1:0]                publish_enable_q,
    input uk_label_t [NumLabels-1:0]                table_labels,
    input logic      [NumLabels-1:0]                table_auto,
    input logic                                     table_overflow,
    input uk_label_t [NumLabels-1:0]                snap_labels_q,
    input logic      [   LogPorts:0][ NumPorts-1:0] snap_purge_q,
    input logic      [ NumPorts-1:0][AddrWidth-1:0] snap_masks_q,
    input logic      [ NumPorts-1:0][AddrWidth-1:0] publish_masks_q,
    input logic      [ NumBoxes-1:0]                snap_stage0_fault_q,
    input uk_label_t [NumLabels-1:0]                fault_all_labels_o,
    input logic      [ NumBoxes-1:0]                fault_all_stagem_enable_o,
    input logic      [ NumBoxes-1:0]                fault_all_stagem_active_o,
    input logic      [ NumBoxes-1:0]                fabric_fault_stagem_active_i,
    input logic      [ NumBoxes-1:0]                fault_fabric_stagem_enable_o,
    input logic      [ NumBoxes-1:0]                fault_all_stage0_bypass_o,
    input logic      [ NumPorts-1:0][ GenWidth-1:0] fault_all_gen_o,
    input logic      [   LogPorts:0][ NumPorts-1:0] fault_all_purged_o,
    input logic      [   LogPorts:0][ NumPorts-1:0] fault_fabric_dead_o,
    input logic      [ NumBoxes-1:0]                fault_fabric_stagem_fault_o,
    input logic                                     fault_csr_label_event_o,
    input logic                                     fault_csr_overflow_o,
    input logic      [          2:0]                update_state_q
);

  // Start-up values before the first reset are no state of the design, so the checks
  // start at the first clock edge seen in reset.
  // The checker's own start-up value is the point of this flag, so it is initialized.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  // Assertions are off while the asynchronous reset is asserted.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  localparam logic [2:0] StateIdle = 3'd0;
  // Switch bound of the fault manager note. A switch pulse may wait for a table update to
  // settle, then its region update waits once more for the fabric.
  localparam int unsigned SwitchBound = (1 << 14) - 1;
  localparam int unsigned PublishBound = 2 * SwitchBound + 16;
  localparam int unsigned BoundWidth = 16;
  localparam logic [AddrWidth-1:0] PortBits = AddrWidth'((1 << LogPorts) - 1);

  // REFERENCE
  // Coverage and partition membership written out link by link and port by port.
  function automatic logic covers(input uk_label_t label, input int level, input int link);
    int pair_bit;
    if (!label.valid || (int'(label.stage) != level)) return 1'b0;
    if (int'(label.link) == link) return 1'b1;
    pair_bit = (level == LogPorts) ? 0 : level;
    return label.box && ((int'(label.link) ^ (1 << pair_bit)) == link);
  endfunction

  function automatic logic same_partition(input logic [AddrWidth-1:0] port,
                                          input logic [AddrWidth-1:0] other,
                                          input logic [AddrWidth-1:0] free_mask);
    return ((port ^ other) & ~free_mask) == '0;
  endfunction

  logic [LogPorts:0][NumPorts-1:0] published_dead;
  logic [LogPorts:0][NumPorts-1:0] snapshot_dead;
  logic gen_split_published;
  logic gen_split_live;
  logic bump_while_stale;
  logic [NumPorts-1:0] purge_changed;
  logic [NumPorts-1:0] purge_touched;
  logic auto_overlap;
  logic table_full;

  always_comb begin
    published_dead = fault_all_purged_o;
    snapshot_dead = snap_purge_q;
    published_dead[0] = '0;
    for (int level = 1; level <= LogPorts; level++) begin
      for (int link = 0; link < NumPorts; link++) begin
        for (int label = 0; label < NumLabels; label++) begin
          if (covers(fault_all_labels_o[label], level, link)) published_dead[level][link] = 1'b1;
          if (covers(snap_labels_q[label], level, link)) snapshot_dead[level][link] = 1'b1;
        end
      end
    end

    gen_split_published = 1'b0;
    gen_split_live = 1'b0;
    bump_while_stale = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int other = 0; other < NumPorts; other++) begin
        if (same_partition(
                AddrWidth'(port), AddrWidth'(other), publish_masks_q[port]
            ) && (fault_all_gen_o[port] != fault_all_gen_o[other])) begin
          gen_split_published = 1'b1;
        end
        if (same_partition(
                AddrWidth'(port), AddrWidth'(other), part_fault_free_mask_i[port]
            ) && (fault_all_gen_o[port] != fault_all_gen_o[other])) begin
          gen_split_live = 1'b1;
        end
        if (calc_bump_q[port] && stale_any[other] && same_partition(
                AddrWidth'(port), AddrWidth'(other), part_fault_free_mask_i[port]
            )) begin
          bump_while_stale = 1'b1;
        end
      end
    end

    // Ports whose partition holds a link whose purge changes in this update
    for (int link = 0; link < NumPorts; link++) begin
      purge_changed[link] = 1'b0;
      for (int level = 0; level <= LogPorts; level++) begin
        if (snap_purge_q[level][link] != fault_all_purged_o[level][link]) begin
          purge_changed[link] = 1'b1;
        end
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      purge_touched[port] = 1'b0;
      for (int link = 0; link < NumPorts; link++) begin
        if (purge_changed[link] && same_partition(
                AddrWidth'(port), AddrWidth'(link), snap_masks_q[port]
            )) begin
          purge_touched[port] = 1'b1;
        end
      end
    end

    auto_overlap = 1'b0;
    table_full   = 1'b1;
    for (int label = 0; label < NumLabels; label++) begin
      if (!table_labels[label].valid) table_full = 1'b0;
      for (int other = label + 1; other < NumLabels; other++) begin
        for (int link = 0; link < NumPorts; link++) begin
          if (table_auto[label] && table_auto[other] && covers(
                  table_labels[label], int'(table_labels[label].stage), link
              ) && covers(
                  table_labels[other], int'(table_labels[label].stage), link
              )) begin
            auto_overlap = 1'b1;
          end
        end
      end
    end
  end

  // Tracks whether every mask change since the last publication came with a switch pulse,
  // in which case generations must already agree under the masks in force.
  logic masks_aligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masks_aligned_q <= 1'b1;
    end else if (publish) begin
      masks_aligned_q <= 1'b1;
    end else if ($changed(part_fault_free_mask_i) && !part_fault_switch_i) begin
      masks_aligned_q <= 1'b0;
    end
  end

  // Open from a switch pulse until the published pulse. An update whose calculation
  // started while a switch was open owes the pulse when it publishes.
  logic switch_open_q;
  logic update_fresh_q;
  logic [BoundWidth-1:0] switch_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_open_q  <= 1'b0;
      update_fresh_q <= 1'b0;
      switch_age_q   <= '0;
    end else begin
      if (part_fault_switch_i || !switch_open_q) begin
        switch_age_q <= '0;
      end else if (switch_age_q != '1) begin
        switch_age_q <= switch_age_q + 1'b1;
      end
      if (part_fault_switch_i) begin
        switch_open_q <= 1'b1;
      end else if (fault_part_published_o) begin
        switch_open_q <= 1'b0;
      end
      if (snapshot && (switch_open_q || part_fault_switch_i)) begin
        update_fresh_q <= 1'b1;
      end else if (publish) begin
        update_fresh_q <= 1'b0;
      end
    end
  end

  // DEAD LINKS
  // A table update cut short by a region update leaves its step one in place and its
  // change pending, so the marks match again once that change is published.
  a_dead_matches_when_idle :
  assert property ((update_state_q == StateIdle) && !dirty_q |->
      fault_fabric_dead_o == published_dead);
  // A region update publishes the published labels again. The dead marks stay as a
  // table update's step one left them, which may already have released a link.
  a_dead_before_label :
  assert property (publish && !region_update_q |-> (snapshot_dead & ~fault_fabric_dead_o) == '0);
  a_region_keeps_dead :
  assert property (region_update_q && $past(
      region_update_q
  ) |-> $stable(
      fault_fabric_dead_o
  ) && $stable(
      fault_fabric_stagem_fault_o
  ));
  a_enable_before_label :
  assert property (publish |-> (calc_enable_q & ~publish_enable_q & ~fault_all_stagem_enable_o)
                   == '0);

  // SEQUENCE
  a_publish_after_switch :
  assert property (publish |-> switch_settled && (fabric_fault_switch_done_i || switch_timeout));
  a_no_bump_while_stale :
  assert property (publish |-> !bump_while_stale);
  a_purge_bumps :
  assert property (publish |-> (purge_touched & ~calc_bump_q) == '0);
  a_labels_on_publish :
  assert property ($changed(fault_all_labels_o) |-> $past(publish));
  a_purged_on_publish :
  assert property ($changed(fault_all_purged_o) |-> $past(publish));
  a_purged_from_table :
  assert property ($past(publish) |-> fault_all_purged_o == $past(snap_purge_q));
  a_no_purge_at_level_0 :
  assert property (fault_all_purged_o[0] == '0);
  a_bypass_on_publish :
  assert property ($changed(fault_all_stage0_bypass_o) |-> $past(publish));
  a_enable_on_update :
  assert property ($changed(fault_all_stagem_enable_o) |-> $past(publish || prepare));
  a_stagem_fault_on_prepare :
  assert property ($changed(fault_fabric_stagem_fault_o) |-> $past(prepare));
  a_label_event_on_publish :
  assert property (fault_csr_label_event_o |-> $past(publish));

  // GENERATIONS
  for (genvar port = 0; port < NumPorts; port++) begin : g_gen
    a_gen_steps :
    assert property ($changed(
        fault_all_gen_o[port]
    ) |-> ($past(
        publish
    ) && (fault_all_gen_o[port] == $past(
        fault_all_gen_o[port]
    ) + 1'b1 || fault_all_gen_o[port] <= GenWidth'(1))) || ($past(
        part_fault_switch_i
    ) && (fault_all_gen_o[port] == '0)));
  end

  // ENABLES SEEN BY THE PORTS
  // The transmitters choose a queued head's path again only on a new generation, so an
  // enable that moved at the ports, in either step and also when it came back to its old
  // value, needs a generation change of its partition in the step two that covers it. A
  // region is drained at its switch and held until its region update is published, so a
  // move before the switch or during the hold needs none. A moved mask realigns a port to
  // 0 or 1, which stands in for the change.
  // Each box is checked at port 2b, whose partition it follows.
  logic [NumBoxes-1:0] enable_last_q;
  logic [NumBoxes-1:0] enable_moved_q;  // moved since the last covering step two
  logic [NumBoxes-1:0][GenWidth-1:0] gen_last_q;
  logic [NumBoxes-1:0] covered;  // published by this cycle's step two
  logic [NumBoxes-1:0] covered_q;
  logic [NumBoxes-1:0] switched;  // taken in by this cycle's switch
  logic [NumBoxes-1:0] held_q;  // switched, region update not published yet
  logic [NumBoxes-1:0] exempt_q;  // held or switched in the last cycle
  logic [NumBoxes-1:0] mask_moved_q;  // mask moved by the last cycle's step two

  always_comb begin
    for (int box = 0; box < NumBoxes; box++) begin
      covered[box] = publish && (!region_update_q || snap_region_q[2*box]);
      switched[box] = part_fault_switch_i && same_partition(
          AddrWidth'(2 * box), part_fault_region_base_i, part_fault_region_mask_i | ~PortBits);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_last_q  <= '0;
      enable_moved_q <= '0;
      gen_last_q     <= '0;
      covered_q      <= '0;
      held_q         <= '0;
      exempt_q       <= '0;
      mask_moved_q   <= '0;
    end else begin
      enable_last_q <= fault_all_stagem_enable_o;
      covered_q     <= covered;
      exempt_q      <= held_q | switched;
      for (int box = 0; box < NumBoxes; box++) begin
        gen_last_q[box]   <= fault_all_gen_o[2*box];
        mask_moved_q[box] <= snap_masks_q[2*box] != publish_masks_q[2*box];
        if (switched[box]) begin
          held_q[box] <= 1'b1;
        end else if (covered[box] && region_update_q) begin
          held_q[box] <= 1'b0;
        end
        if (covered_q[box] || held_q[box]) begin
          enable_moved_q[box] <= 1'b0;
        end else if (fault_all_stagem_enable_o[box] != enable_last_q[box]) begin
          enable_moved_q[box] <= 1'b1;
        end
      end
    end
  end

  for (genvar box = 0; box < NumBoxes; box++) begin : g_enable
    a_enable_move_bumps :
    assert property (covered_q[box] && !exempt_q[box] && (enable_moved_q[box] ||
        (fault_all_stagem_enable_o[box] != enable_last_q[box])) |->
        (fault_all_gen_o[2*box] != gen_last_q[box]) || mask_moved_q[box]);
  end

  a_one_gen_per_published_partition :
  assert property ((update_state_q == StateIdle) |-> !gen_split_published);
  // The switch pulse comes with the new masks, and generations follow one edge later
  // while the region is still held.
  a_one_gen_per_live_partition :
  assert property ((masks_aligned_q && !part_fault_switch_i) |-> !gen_split_live);

  // BOXES
  a_faulty_stagem_not_enabled :
  assert property ((fault_fabric_stagem_fault_o & fault_fabric_stagem_enable_o) == '0);
  a_fabric_enable_follows_ports :
  assert property (fault_fabric_stagem_enable_o ==
      (fault_all_stagem_enable_o & ~fault_fabric_stagem_fault_o));

  // ENABLES KEPT FOR THE LABELS
  // A pair that the published labels send through a stage-m box must not lose that box
  // at the ports before the labels change, so the ports' enables fall only in step two.
  // A box that the fabric cuts keeps its enable at the ports until a table update
  // publishes new labels, and its ports see it out of the path meanwhile.
  logic [NumBoxes-1:0] enable_fell;
  logic [NumBoxes-1:0] enable_rose;
  logic [NumBoxes-1:0] cut_last_q;
  logic                publish_last_q;
  logic                table_publish_last_q;

  assign enable_fell = enable_last_q & ~fault_all_stagem_enable_o;
  assign enable_rose = ~enable_last_q & fault_all_stagem_enable_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_last_q           <= '0;
      publish_last_q       <= 1'b0;
      table_publish_last_q <= 1'b0;
    end else begin
      cut_last_q           <= fault_fabric_stagem_fault_o;
      publish_last_q       <= publish;
      table_publish_last_q <= publish && !region_update_q;
    end
  end

  a_port_enable_falls_on_publish :
  assert property ((enable_fell != '0) |-> publish_last_q);
  a_cut_enable_falls_with_labels :
  assert property (((enable_fell & cut_last_q) != '0) |-> table_publish_last_q);
  a_cut_enable_never_rises :
  assert property ((enable_rose & fault_fabric_stagem_fault_o) == '0);
  a_cut_not_active_at_ports :
  assert property (fault_all_stagem_active_o ==
      (fabric_fault_stagem_active_i & ~fault_fabric_stagem_fault_o));

  a_bypass_from_table :
  assert property ($past(publish) |-> fault_all_stage0_bypass_o == $past(snap_stage0_fault_q));

  // PARTITION COMMANDS
  // The pulse comes two cycles after step two, as the ports see it through their
  // register stage, once for each switch.
  a_published_after_step_two :
  assert property (fault_part_published_o |-> $past(publish, 2));
  a_published_needs_switch :
  assert property (fault_part_published_o |-> switch_open_q);
  a_published_owed :
  assert property ((publish && update_fresh_q) |-> ##2 fault_part_published_o);
  a_published_bounded :
  assert property (switch_open_q |-> switch_age_q < BoundWidth'(PublishBound));
  a_region_bumps_region :
  assert property (publish && region_update_q |-> (calc_bump_q & ~snap_region_q) == '0);
  a_region_keeps_table :
  assert property (publish && region_update_q |-> (snap_labels_q == fault_all_labels_o) &&
      (snap_purge_q == fault_all_purged_o) && (snap_stage0_fault_q == fault_all_stage0_bypass_o));
  a_switch_starts_update :
  assert property ((switch_open_q && (update_state_q == StateIdle)) |-> snapshot);
  a_abort_needs_command :
  assert property (fault_part_abort_o |-> $past(part_fault_region_valid_i));
  a_no_switch_on_abort :
  assert property (fault_part_abort_o |-> !part_fault_switch_i);

  // TABLE
  a_auto_labels_disjoint :
  assert property (!auto_overlap);
  a_overflow_only_when_full :
  assert property (table_overflow |-> $past(table_full));
  a_overflow_passed_on :
  assert property (fault_csr_overflow_o == table_overflow);

endmodule

bind uk_fault_mgr uk_fault_mgr_chk u_fault_mgr_chk (
    .*,
    .region_update_q(u_update.region_update_q),
    .dirty_q        (u_update.dirty_q),
    .snap_region_q  (u_update.snap_region_q),
    .switch_settled (u_update.switch_settled),
    .switch_timeout (u_update.switch_timeout),
    .update_state_q (u_update.update_state_q)
);
