// Update sequence of the fault manager, from the start of an update to its publication.
module uk_fault_mgr_update
  import uk_pkg::*;
#(
    parameter int unsigned PipeStages = 1  // register stage in front of ports and fabric
) (
    input logic clk_i,
    input logic rst_ni,

    // START
    input logic                               table_changed_i,
    input logic [NumPorts-1:0][AddrWidth-1:0] free_mask_i,
    input logic [NumPorts-1:0][AddrWidth-1:0] snap_masks_i,
    input logic [NumPorts-1:0][AddrWidth-1:0] publish_masks_i,
    input logic                               switch_i,         // region masks switched
    input logic [NumPorts-1:0]                in_region_i,      // ports of the switched region

    // WAIT
    input logic switch_done_i,
    input logic stale_block_i,  // a bumped port still holds a head of the old generation

    // STEPS
    output logic                snapshot_o,
    output logic                table_snapshot_o,
    output logic                region_update_o,   // built from the published table
    output logic [NumPorts-1:0] region_o,          // ports of a region update
    output logic                enable_step_o,
    output logic                bump_step_o,
    output logic                prepare_o,
    output logic                publish_o,
    output logic                open_o             // between calculation and publication
);

  localparam int unsigned WaitWidth = 14;
  localparam int unsigned FabricWait = 4;  // cycles the fabric gets before done is trusted
  localparam logic [WaitWidth-1:0] MinWait = WaitWidth'(FabricWait + PipeStages);

  typedef enum logic [2:0] {
    UPDATE_IDLE,
    UPDATE_ENABLE,
    UPDATE_BUMP,
    UPDATE_PREPARE,
    UPDATE_SWITCH,
    UPDATE_STALE,
    UPDATE_PUBLISH,
    UPDATE_SETTLE
  } uk_update_state_e;

  // UPDATE SEQUENCE
  // A table change or a change of the active masks starts an update. The table and the
  // masks are taken into a snapshot, so a change that arrives later runs another update.
  uk_update_state_e update_state_q;
  uk_update_state_e update_state_d;
  logic snapshot;
  logic switch_start;
  logic region_update_q;  // update for a switched region, built from the published table
  logic dirty_q;
  logic [WaitWidth-1:0] wait_count_q;
  logic masks_moved;
  logic switch_pending_q;  // switch seen, no update started since
  logic [NumPorts-1:0] switch_region_q;  // ports switched since the last region update
  logic [NumPorts-1:0] snap_region_q;
  logic start;
  logic restart;
  logic switch_settled;
  logic switch_timeout;

  // A switch that has not finished after 2^14 - 1 cycles is taken as done, so one port
  // whose worm never ends cannot stop the updates of every other partition.
  assign switch_timeout = (wait_count_q == '1);
  assign switch_settled = (wait_count_q >= MinWait) && (switch_done_i || switch_timeout);

  always_comb begin
    masks_moved = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if ((update_state_q == UPDATE_IDLE) ? (free_mask_i[port] != publish_masks_i[port]) :
          (free_mask_i[port] != snap_masks_i[port])) begin
        masks_moved = 1'b1;
      end
    end
  end

  // Every switch pulse starts a region update, also when the masks end up unchanged,
  // because the partition controller holds the region until one has been published. It
  // publishes the published table again on the new masks and bumps only the region, so
  // it never waits for a stale head of another partition. A table update that waits in
  // the switch or stale state is cut short by it and runs again afterwards. Before
  // anything is published in step two, a newer table or a new partition map restarts a
  // table update, and only a switch restarts a region update.
  assign switch_start = switch_pending_q || switch_i;
  assign start = dirty_q || masks_moved || switch_start;
  assign restart = ((update_state_q == UPDATE_SWITCH) || (update_state_q == UPDATE_STALE)) &&
      (region_update_q ? switch_i : start);

  always_comb begin
    update_state_d = update_state_q;
    unique case (update_state_q)
      UPDATE_IDLE:    if (start) update_state_d = UPDATE_ENABLE;
      UPDATE_ENABLE:  update_state_d = UPDATE_BUMP;
      UPDATE_BUMP:    update_state_d = UPDATE_PREPARE;
      UPDATE_PREPARE: update_state_d = UPDATE_SWITCH;
      UPDATE_SWITCH: begin
        if (restart) update_state_d = UPDATE_ENABLE;
        else if (switch_settled) update_state_d = UPDATE_STALE;
      end
      UPDATE_STALE: begin
        if (restart) update_state_d = UPDATE_ENABLE;
        else if (!stale_block_i && switch_settled) update_state_d = UPDATE_PUBLISH;
      end
      UPDATE_PUBLISH: update_state_d = UPDATE_SETTLE;
      UPDATE_SETTLE:  if (switch_settled) update_state_d = UPDATE_IDLE;
      default:        update_state_d = UPDATE_IDLE;
    endcase
  end

  assign snapshot = (update_state_d == UPDATE_ENABLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_state_q <= UPDATE_IDLE;
    end else begin
      update_state_q <= update_state_d;
    end
  end

  // A table update cut short by a region update leaves its change pending.
  logic table_snapshot;
  logic update_cut;

  assign table_snapshot = snapshot && !switch_start;
  assign update_cut = snapshot && switch_start && (update_state_q != UPDATE_IDLE) &&
      !region_update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= 1'b0;
    end else if (table_snapshot) begin
      dirty_q <= 1'b0;
    end else if (table_changed_i || update_cut) begin
      dirty_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_update_q <= 1'b0;
    end else if (snapshot) begin
      region_update_q <= switch_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_pending_q <= 1'b0;
    end else if (snapshot || switch_i) begin
      switch_pending_q <= !snapshot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_region_q <= '0;
    end else if (snapshot) begin
      switch_region_q <= '0;
    end else if (switch_i) begin
      switch_region_q <= switch_region_q | in_region_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
    end else if ((update_state_q == UPDATE_PREPARE) || (update_state_q == UPDATE_PUBLISH)) begin
      wait_count_q <= '0;
    end else if (wait_count_q != '1) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  // A second switch before the region update is published widens its region.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_region_q <= '0;
    end else if (snapshot) begin
      snap_region_q <= switch_region_q | (switch_i ? in_region_i : '0) |
          (region_update_q && (update_state_q != UPDATE_IDLE) ? snap_region_q : '0);
    end
  end

  // STEPS OUT
  assign snapshot_o = snapshot;
  assign table_snapshot_o = table_snapshot;
  assign region_update_o = region_update_q;
  assign region_o = snap_region_q;
  assign enable_step_o = (update_state_q == UPDATE_ENABLE);
  assign bump_step_o = (update_state_q == UPDATE_BUMP);
  assign prepare_o = (update_state_q == UPDATE_PREPARE);
  assign publish_o = (update_state_q == UPDATE_PUBLISH);
  assign open_o = (update_state_q == UPDATE_PREPARE) || (update_state_q == UPDATE_SWITCH) ||
      (update_state_q == UPDATE_STALE) || (update_state_q == UPDATE_PUBLISH);

endmodule
