// Fault manager: error counting, label table, enables, bypasses, generations and publication.
module uk_fault_mgr
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned NumPairs = NumLabels * (NumLabels - 1) / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the threshold and the leak period are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input uk_cfg_t csr_fault_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // SOFTWARE LABELS AND BOX FAULTS
    input logic                                     csr_fault_commit_i,
    input uk_label_t [NumLabels-1:0]                csr_fault_labels_i,
    input logic      [ NumBoxes-1:0]                csr_fault_stagem_box_fault_i,
    input logic      [ NumBoxes-1:0]                csr_fault_stage0_box_fault_i,
    input logic                                     csr_fault_stagem_force_i,
    input logic      [ NumPorts-1:0][AddrWidth-1:0] part_fault_free_mask_i,

    // PARTITION COMMANDS
    input  logic                 part_fault_region_valid_i,
    input  logic [AddrWidth-1:0] part_fault_region_base_i,
    input  logic [AddrWidth-1:0] part_fault_region_mask_i,
    input  logic                 part_fault_switch_i,        // region masks switched this cycle
    output logic                 fault_part_abort_o,
    output logic                 fault_part_abort_next_o,    // abort raised on the next edge
    output logic                 fault_part_published_o,     // update after a switch at the ports

    // LINK EVENTS
    input uk_link_event_t [  LogPorts:0][NumPorts-1:0] fabric_fault_event_i,
    input uk_link_event_t [NumPorts-1:0]               rx_fault_event_i,
    input uk_link_event_t [NumPorts-1:0]               tx_fault_event_i,
    input logic                                        fabric_fault_switch_done_i,
    input logic           [NumBoxes-1:0]               fabric_fault_stagem_active_i,

    // Heads of the previous generation still held, per port label
    input logic [NumPorts-1:0] fabric_fault_stale_i,
    input logic [NumPorts-1:0] tx_fault_stale_i,
    input logic [NumPorts-1:0] rx_fault_stale_i,

    // PUBLICATION
    output uk_label_t [NumLabels-1:0]               fault_all_labels_o,
    output logic      [ NumBoxes-1:0]               fault_all_stagem_enable_o,
    output logic      [ NumBoxes-1:0]               fault_all_stagem_active_o,     // cut boxes low
    output logic      [ NumBoxes-1:0]               fault_all_stage0_bypass_o,
    output logic      [ NumPorts-1:0][GenWidth-1:0] fault_all_gen_o,
    output logic      [   LogPorts:0][NumPorts-1:0] fault_all_purged_o,
    output logic      [   LogPorts:0][NumPorts-1:0] fault_fabric_dead_o,
    output logic      [ NumBoxes-1:0]               fault_fabric_stagem_enable_o,
    output logic      [ NumBoxes-1:0]               fault_fabric_stagem_fault_o,

    // STATUS
    output logic [NumPairs-1:0]      fault_csr_criterion_fail_o,
    output logic                     fault_csr_cube0_lost_o,
    output logic                     fault_csr_overflow_o,
    output logic                     fault_csr_label_event_o,
    output logic [NumPorts-1:0][1:0] fault_csr_port_fault_o       // {ejection, injection} over
);

  localparam logic [AddrWidth-1:0] PortBits = AddrWidth'((1 << LogPorts) - 1);
  localparam logic [AddrWidth-1:0] AllFree = '1;
  localparam int unsigned NumLevels = LogPorts + 1;
  localparam int unsigned LevelWidth = $clog2(NumLevels);
  localparam int unsigned PipeStages = 1;  // register stage in front of ports and fabric

  // LEAK TICK
  logic [TimerWidth-1:0] leak_count_q;
  logic                  leak_tick;

  assign leak_tick = (csr_fault_cfg_i.leak_period != '0) &&
      (leak_count_q >= csr_fault_cfg_i.leak_period - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_count_q <= '0;
    end else if (leak_tick || (csr_fault_cfg_i.leak_period == '0)) begin
      leak_count_q <= '0;
    end else begin
      leak_count_q <= leak_count_q + 1'b1;
    end
  end

  // EVENT CAPTURE
  // Every event kind counts once per link and cycle.
  logic [  LogPorts:0][NumPorts-1:0] link_event_q;
  logic [NumPorts-1:0]               tx_event_q;
  logic [NumPorts-1:0]               rx_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_event_q <= '0;
      tx_event_q   <= '0;
      rx_event_q   <= '0;
    end else begin
      for (int unsigned level = 0; level <= LogPorts; level++) begin
        for (int unsigned link = 0; link < NumPorts; link++) begin
          link_event_q[level][link] <= |fabric_fault_event_i[level][link];
        end
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        tx_event_q[port] <= |tx_fault_event_i[port];
        rx_event_q[port] <= |rx_fault_event_i[port];
      end
    end
  end

  // LINK COUNTERS
  typedef logic [NumLevels*NumPorts-1:0] uk_link_flat_t;
  typedef logic [LogPorts:0][NumPorts-1:0] uk_link_grid_t;
  typedef logic [2*NumPorts-1:0] uk_port_flat_t;
  typedef logic [1:0][NumPorts-1:0] uk_port_grid_t;

  logic          [LogPorts:0][NumPorts-1:0] link_over;
  logic          [LogPorts:0][NumPorts-1:0] link_clear;
  logic          [LogPorts:0][NumPorts-1:0] link_reraise;
  uk_link_flat_t                            link_over_flat;

  uk_fault_mgr_count #(
      .NumLinks(NumLevels * NumPorts),
      .Sticky  (1'b1)
  ) u_link_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .event_i    (uk_link_flat_t'(link_event_q)),
      .leak_i     (leak_tick),
      .threshold_i(csr_fault_cfg_i.fault_threshold),
      .clear_i    (uk_link_flat_t'(link_clear)),
      .set_i      (uk_link_flat_t'(link_reraise)),
      .over_o     (link_over_flat)
  );

  assign link_over = uk_link_grid_t'(link_over_flat);

  // PORT LINK COUNTERS
  logic          [1:0][NumPorts-1:0] port_over;
  uk_port_flat_t                     port_over_flat;

  uk_fault_mgr_count #(
      .NumLinks(2 * NumPorts),
      .Sticky  (1'b0)
  ) u_port_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .event_i    (uk_port_flat_t'({rx_event_q, tx_event_q})),
      .leak_i     (leak_tick),
      .threshold_i(csr_fault_cfg_i.fault_threshold),
      .clear_i    ('0),
      .set_i      ('0),
      .over_o     (port_over_flat)
  );

  assign port_over = uk_port_grid_t'(port_over_flat);

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      fault_csr_port_fault_o[port] = {port_over[1][port], port_over[0][port]};
    end
  end

  // PICK
  logic                  pick_valid;
  logic [LevelWidth-1:0] pick_level;
  logic [  LogPorts-1:0] pick_link;
  logic                  pick_taken;

  uk_fault_mgr_pick #(
      .NumLevels(NumLevels),
      .NumLinks (NumPorts)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(link_over),
      .taken_i  (pick_taken),
      .valid_o  (pick_valid),
      .level_o  (pick_level),
      .link_o   (pick_link)
  );

  always_comb begin
    link_clear = '0;
    if (pick_taken) begin
      link_clear[pick_level][pick_link] = 1'b1;
    end
  end

  // LABEL TABLE
  uk_label_t [NumLabels-1:0]               table_labels;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumLabels-1:0]               table_auto;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ NumBoxes-1:0]               table_stagem_fault;
  logic      [ NumBoxes-1:0]               table_stage0_fault;
  logic                                    table_force;
  logic      [   LogPorts:0][NumPorts-1:0] table_purge;
  logic                                    table_changed;
  logic                                    table_overflow;

  uk_fault_mgr_table u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .commit_i         (csr_fault_commit_i),
      .sw_labels_i      (csr_fault_labels_i),
      .sw_stagem_fault_i(csr_fault_stagem_box_fault_i),
      .sw_stage0_fault_i(csr_fault_stage0_box_fault_i),
      .sw_force_i       (csr_fault_stagem_force_i),
      .pick_valid_i     (pick_valid),
      .pick_level_i     (StageWidth'(pick_level)),
      .pick_link_i      (pick_link),
      .pick_taken_o     (pick_taken),
      .labels_o         (table_labels),
      .auto_o           (table_auto),
      .stagem_fault_o   (table_stagem_fault),
      .stage0_fault_o   (table_stage0_fault),
      .force_o          (table_force),
      .purge_o          (table_purge),
      .reraise_o        (link_reraise),
      .changed_o        (table_changed),
      .overflow_o       (table_overflow)
  );

  assign fault_csr_overflow_o = table_overflow;

  // REGION OF A PARTITION COMMAND
  logic [NumPorts-1:0] in_region;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      in_region[port] = (((AddrWidth'(port) ^ part_fault_region_base_i) &
                          ~part_fault_region_mask_i & PortBits) == '0);
    end
  end

  // UPDATE SEQUENCE
  logic snapshot;
  logic table_snapshot;
  logic region_update;  // update for a switched region, built from the published table
  logic [NumPorts-1:0] snap_region;  // ports of that region
  logic enable_step;
  logic bump_step;
  logic prepare;
  logic publish;
  logic update_open;
  logic stale_block;
  logic [NumPorts-1:0] stale_any;
  logic [NumPorts-1:0][AddrWidth-1:0] publish_masks_q;
  logic [NumBoxes-1:0] publish_enable_q;  // enables of the last step two
  logic publish_force_q;

  uk_label_t [NumLabels-1:0] snap_labels_q;
  logic [NumBoxes-1:0] snap_stagem_fault_q;
  logic [NumBoxes-1:0] snap_stage0_fault_q;
  logic snap_force_q;
  logic [LogPorts:0][NumPorts-1:0] snap_purge_q;
  logic [NumPorts-1:0][AddrWidth-1:0] snap_masks_q;

  logic [NumBoxes-1:0] calc_enable_q;
  logic calc_cube0_lost_q;
  logic [LogPorts:0][NumPorts-1:0] calc_dead_q;
  logic [NumPorts-1:0] calc_bump_q;

  assign stale_any   = fabric_fault_stale_i | tx_fault_stale_i | rx_fault_stale_i;
  assign stale_block = |(calc_bump_q & stale_any);

  uk_fault_mgr_update #(
      .PipeStages(PipeStages)
  ) u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .table_changed_i (table_changed),
      .free_mask_i     (part_fault_free_mask_i),
      .snap_masks_i    (snap_masks_q),
      .publish_masks_i (publish_masks_q),
      .switch_i        (part_fault_switch_i),
      .in_region_i     (in_region),
      .switch_done_i   (fabric_fault_switch_done_i),
      .stale_block_i   (stale_block),
      .snapshot_o      (snapshot),
      .table_snapshot_o(table_snapshot),
      .region_update_o (region_update),
      .region_o        (snap_region),
      .enable_step_o   (enable_step),
      .bump_step_o     (bump_step),
      .prepare_o       (prepare),
      .publish_o       (publish),
      .open_o          (update_open)
  );

  // SNAPSHOT
  // The table and the masks are taken into a snapshot, so a change that arrives later
  // runs another update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_labels_q       <= '0;
      snap_stagem_fault_q <= '0;
      snap_stage0_fault_q <= '0;
      snap_force_q        <= 1'b0;
      snap_purge_q        <= '0;
      snap_masks_q        <= '{default: AllFree};
    end else if (table_snapshot) begin
      snap_labels_q       <= table_labels;
      snap_stagem_fault_q <= table_stagem_fault;
      snap_stage0_fault_q <= table_stage0_fault;
      snap_force_q        <= table_force;
      snap_purge_q        <= table_purge;
      snap_masks_q        <= part_fault_free_mask_i;
    end else if (snapshot) begin
      // Region update: the published table, and the stage-m faults the fabric cuts now
      snap_labels_q       <= fault_all_labels_o;
      snap_stagem_fault_q <= fault_fabric_stagem_fault_o;
      snap_stage0_fault_q <= fault_all_stage0_bypass_o;
      snap_force_q        <= publish_force_q;
      snap_purge_q        <= fault_all_purged_o;
      snap_masks_q        <= part_fault_free_mask_i;
    end
  end

  // STAGE-M ENABLES
  // Stage-m box b follows the partition of port 2b, which also holds port 2b+1. The
  // enables are a function of each partition's own labels, purged links and bypasses, so
  // a partition in which none of these and no mask changed keeps its values. A region
  // update recomputes only the boxes of its region. It keeps a box that the fabric cuts,
  // because the ports' enable of such a box falls only with the labels.
  logic [NumPorts-1:0] port_label_here;
  logic [NumPorts-1:0] port_stage0_fault;
  logic [NumPorts-1:0] port_stagem_fault;
  logic [NumPorts-1:0] port_purged;
  logic [NumPorts-1:0] part_stage0_fault;
  logic [NumPorts-1:0] part_stagem_needed;
  logic [NumBoxes-1:0] calc_enable_d;
  logic                calc_cube0_lost_d;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_label_here[port] = 1'b0;
      for (int unsigned label = 0; label < NumLabels; label++) begin
        if (label_in_partition(snap_labels_q[label], AddrWidth'(port), snap_masks_q[port])) begin
          port_label_here[port] = 1'b1;
        end
      end
      port_stage0_fault[port] = snap_stage0_fault_q[port/2];
      port_stagem_fault[port] = snap_stagem_fault_q[port/2];
      port_purged[port] = 1'b0;
      for (int unsigned level = 0; level <= LogPorts; level++) begin
        port_purged[port] = port_purged[port] | snap_purge_q[level][port];
      end
    end
  end

  assign part_stage0_fault  = subcube_or(port_stage0_fault, snap_masks_q);
  assign part_stagem_needed = subcube_or(port_stage0_fault | port_purged, snap_masks_q);

  always_comb begin
    for (int unsigned box = 0; box < NumBoxes; box++) begin
      if (region_update && (!snap_region[2*box] || snap_stagem_fault_q[box])) begin
        calc_enable_d[box] = fault_all_stagem_enable_o[box];
      end else begin
        calc_enable_d[box] = !snap_stagem_fault_q[box] &&
            (snap_force_q || port_label_here[2*box] || part_stagem_needed[2*box]);
      end
    end
    calc_cube0_lost_d = |(port_stagem_fault & part_stage0_fault);
  end

  // DEAD LINKS
  logic [LogPorts:0][NumPorts-1:0] calc_dead_d;

  always_comb begin
    calc_dead_d = snap_purge_q;
    calc_dead_d[0] = '0;
    for (int unsigned level = 1; level <= LogPorts; level++) begin
      for (int unsigned link = 0; link < NumPorts; link++) begin
        for (int unsigned label = 0; label < NumLabels; label++) begin
          if (label_covers_link(snap_labels_q[label], level, AddrWidth'(link))) begin
            calc_dead_d[level][link] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_enable_q     <= '0;
      calc_cube0_lost_q <= 1'b0;
      calc_dead_q       <= '0;
    end else if (enable_step) begin
      calc_enable_q     <= calc_enable_d;
      calc_cube0_lost_q <= calc_cube0_lost_d;
      calc_dead_q       <= calc_dead_d;
    end
  end

  // GENERATION BUMPS
  // A partition is bumped when a label that lies in it, or an enable or bypass of one of
  // its boxes, changes. An enable counts as changed when it differs from its last
  // published value, or when a step one moved it since then. Step one of an update that
  // was restarted may have raised it, and the transmitters choose their path again only
  // on a bump, also when step two returns the enable to its published value.
  logic [ NumBoxes-1:0] enable_moved_q;  // moved by a step one since published or switched
  logic [NumLabels-1:0] label_changed;
  logic [ NumPorts-1:0] port_label_touched;
  logic [ NumPorts-1:0] port_box_changed;
  logic [ NumPorts-1:0] link_purge_changed;  // by link number, any level
  logic [ NumPorts-1:0] calc_bump_d;

  always_comb begin
    for (int unsigned label = 0; label < NumLabels; label++) begin
      label_changed[label] = (snap_labels_q[label] != fault_all_labels_o[label]);
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_label_touched[port] = 1'b0;
      for (int unsigned label = 0; label < NumLabels; label++) begin
        if (label_changed[label] && (label_in_partition(
                snap_labels_q[label], AddrWidth'(port), snap_masks_q[port]
            ) || label_in_partition(
                fault_all_labels_o[label], AddrWidth'(port), snap_masks_q[port]
            ))) begin
          port_label_touched[port] = 1'b1;
        end
      end
      port_box_changed[port] = (calc_enable_q[port/2] != publish_enable_q[port/2]) ||
          enable_moved_q[port/2] ||
          (snap_stage0_fault_q[port/2] != fault_all_stage0_bypass_o[port/2]);
      link_purge_changed[port] = 1'b0;
      for (int unsigned level = 0; level <= LogPorts; level++) begin
        if (snap_purge_q[level][port] != fault_all_purged_o[level][port]) begin
          link_purge_changed[port] = 1'b1;
        end
      end
    end
  end

  // A purged link lies in the partition of the port with its number, like a label. A
  // region update bumps nothing outside its region.
  assign calc_bump_d = subcube_or(
      port_label_touched | port_box_changed | link_purge_changed, snap_masks_q
  ) & (region_update ? snap_region : '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_bump_q <= '0;
    end else if (bump_step) begin
      calc_bump_q <= calc_bump_d;
    end
  end

  // STEP ONE: LINKS AND STAGE-M BOXES
  // A region update leaves the dead marks and stage-m faults as the fabric has them.
  // New dead links and new stage-m enables go out first, while the ports still route by
  // the old labels. The ports use a secondary path only once its box is in the path, so
  // publishing labels before the switch would make pairs unreachable for a while. The
  // stage-1 links into a stage-0 box that is about to be bypassed are marked dead as
  // well, so that a worm stuck in front of it is purged and the injection links reach a
  // worm boundary.
  logic [LogPorts:0][NumPorts-1:0] prepare_dead;
  logic [NumBoxes-1:0] new_stage0_fault;
  logic [NumBoxes-1:0] prepare_enable;

  assign new_stage0_fault = snap_stage0_fault_q & ~fault_all_stage0_bypass_o;
  assign prepare_enable   = fault_all_stagem_enable_o | calc_enable_q;

  always_comb begin
    prepare_dead = calc_dead_q;
    for (int unsigned link = 0; link < NumPorts; link++) begin
      if (new_stage0_fault[link/2]) prepare_dead[1][link] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_fabric_dead_o         <= '0;
      fault_fabric_stagem_fault_o <= '0;
    end else if (prepare && !region_update) begin
      fault_fabric_dead_o         <= prepare_dead;
      fault_fabric_stagem_fault_o <= snap_stagem_fault_q;
    end else if (publish && !region_update) begin
      fault_fabric_dead_o <= calc_dead_q;
    end
  end

  // STAGE-M ENABLES AND FLAGS
  // The ports' enables only rise in step one and fall in step two, with the labels. A box
  // declared faulty is dropped from the fabric's enables and cut in step one, while its
  // ports keep the enable until step two. Its flag is cleared on the way to the ports from
  // the cycle in which the fabric sees the fault, so its ports wait for it instead of
  // refusing a pair that the old labels send through it, and send nothing into it.
  logic [NumBoxes-1:0] stagem_enable_next;

  always_comb begin
    stagem_enable_next = calc_enable_q;
    if (prepare) begin
      stagem_enable_next = prepare_enable;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_all_stagem_enable_o    <= '0;
      fault_fabric_stagem_enable_o <= '0;
    end else if (prepare || publish) begin
      fault_all_stagem_enable_o    <= stagem_enable_next;
      fault_fabric_stagem_enable_o <= stagem_enable_next & ~snap_stagem_fault_q;
    end
  end

  assign fault_all_stagem_active_o = fabric_fault_stagem_active_i & ~fault_fabric_stagem_fault_o;

  // STEP TWO: LABELS, PURGED LINKS, BYPASSES AND GENERATIONS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_all_labels_o        <= '0;
      fault_all_purged_o        <= '0;
      fault_all_stage0_bypass_o <= '0;
      fault_csr_cube0_lost_o    <= 1'b0;
      publish_force_q           <= 1'b0;
    end else if (publish) begin
      fault_all_labels_o        <= snap_labels_q;
      fault_all_purged_o        <= snap_purge_q;
      fault_all_stage0_bypass_o <= snap_stage0_fault_q;
      fault_csr_cube0_lost_o    <= calc_cube0_lost_q;
      publish_force_q           <= snap_force_q;
    end
  end

  // Masks and enables as published, per port and box, so a region update keeps the
  // values of the rest.
  logic [NumPorts-1:0] publish_port;

  assign publish_port = publish ? (region_update ? snap_region : '1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      publish_masks_q <= '{default: AllFree};
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (publish_port[port]) publish_masks_q[port] <= snap_masks_q[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      publish_enable_q <= '0;
    end else begin
      for (int unsigned box = 0; box < NumBoxes; box++) begin
        if (publish_port[2*box]) publish_enable_q[box] <= calc_enable_q[box];
      end
    end
  end

  // A switch clears the mark of its region. The region is drained at the switch and held
  // until its region update is published, so no head of it was formed under the moved
  // enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_moved_q <= '0;
    end else begin
      for (int unsigned box = 0; box < NumBoxes; box++) begin
        if (publish_port[2*box] || (part_fault_switch_i && in_region[2*box])) begin
          enable_moved_q[box] <= 1'b0;
        end else if (prepare && (prepare_enable[box] != fault_all_stagem_enable_o[box])) begin
          enable_moved_q[box] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_csr_label_event_o <= 1'b0;
    end else begin
      fault_csr_label_event_o <= publish && (snap_labels_q != fault_all_labels_o);
    end
  end

  // GENERATIONS
  // The ports of a region whose masks switch restart at generation 0 in the same cycle
  // as the masks, so every port of a new partition agrees. The region is drained then.
  // A port whose mask moved without a switch pulse is realigned the same way when the
  // update that follows the move is published.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_all_gen_o <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (part_fault_switch_i && in_region[port]) begin
          fault_all_gen_o[port] <= '0;
        end else if (publish_port[port] && (snap_masks_q[port] != publish_masks_q[port])) begin
          fault_all_gen_o[port] <= GenWidth'(calc_bump_q[port]);
        end else if (publish_port[port] && calc_bump_q[port]) begin
          fault_all_gen_o[port] <= fault_all_gen_o[port] + 1'b1;
        end
      end
    end
  end

  // PARTITION COMMAND ABORT
  // A command waiting to drain is aborted while an update that touches its region is
  // between its calculation and its publication. The controller sees the condition a
  // cycle ahead of the abort, so it never switches in the cycle the abort arrives.
  assign fault_part_abort_next_o = part_fault_region_valid_i && update_open &&
      (|(calc_bump_q & in_region));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_part_abort_o <= 1'b0;
    end else begin
      fault_part_abort_o <= fault_part_abort_next_o;
    end
  end

  // PUBLISHED PULSE
  // Every region update owes the partition controller one pulse. The pulse follows step
  // two through the output register and the register stage in front of the ports, so it
  // is high in the first cycle in which the ports see it.
  logic [PipeStages:0] published_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_q <= '0;
    end else begin
      published_q <= {published_q[PipeStages-1:0], publish && region_update};
    end
  end

  assign fault_part_published_o = published_q[PipeStages];

  // CRITERION
  uk_fault_mgr_criterion u_criterion (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .labels_i   (fault_all_labels_o),
      .pair_fail_o(fault_csr_criterion_fail_o)
  );

  // FUNCTIONS
  function automatic logic [AddrWidth-1:0] box_dont_care(input logic box,
                                                         input logic [StageWidth-1:0] stage);
    if (!box) begin
      return '0;
    end
    if (32'(stage) == LogPorts) begin
      return AddrWidth'(1'b1);
    end
    return AddrWidth'(1'b1) << stage;
  endfunction

  function automatic logic label_in_partition(input uk_label_t label,
                                              input logic [AddrWidth-1:0] port,
                                              input logic [AddrWidth-1:0] free_mask);
    logic [AddrWidth-1:0] fixed;
    fixed = PortBits & ~free_mask & ~box_dont_care(label.box, label.stage);
    return label.valid && (((label.link ^ port) & fixed) == '0);
  endfunction

  function automatic logic label_covers_link(input uk_label_t label, input int unsigned level,
                                             input logic [AddrWidth-1:0] link);
    logic [AddrWidth-1:0] fixed;
    fixed = PortBits & ~box_dont_care(label.box, label.stage);
    return label.valid && (32'(label.stage) == level) && (((label.link ^ link) & fixed) == '0);
  endfunction

  // OR of a per-port vector over each port's partition, one butterfly step per free bit.
  // It relies on every port of a partition holding the same free-bit mask.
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

endmodule
