// Fault manager: label table, stage enables and bypasses, generations and publication.
module uk_fault_mgr
  import uk_pkg::*;
#(
    parameter  int unsigned NumPorts = 64,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned NumPairs = NumLabels * (NumLabels - 1) / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // The event counters and automatic labels read the thresholds later.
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

    // Serialization with partition commands comes with switching under traffic.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 part_fault_region_valid_i,
    input  logic [AddrWidth-1:0] part_fault_region_base_i,
    input  logic [AddrWidth-1:0] part_fault_region_mask_i,
    input  logic                 part_fault_switch_i,  // region masks switched this cycle
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 fault_part_abort_o,

    // Error events and switch progress are used once labels come from hardware.
    /* verilator lint_off UNUSEDSIGNAL */
    input uk_link_event_t [  LogPorts:0][NumPorts-1:0] fabric_fault_event_i,
    input uk_link_event_t [NumPorts-1:0]               rx_fault_event_i,
    input uk_link_event_t [NumPorts-1:0]               tx_fault_event_i,
    input logic                                        fabric_fault_switch_done_i,

    // Heads of the previous generation still held, per port label
    input logic [NumPorts-1:0] fabric_fault_stale_i,
    input logic [NumPorts-1:0] tx_fault_stale_i,
    input logic [NumPorts-1:0] rx_fault_stale_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PUBLICATION
    output uk_label_t [NumLabels-1:0]               fault_all_labels_o,
    output logic      [ NumBoxes-1:0]               fault_all_stagem_enable_o,
    output logic      [ NumBoxes-1:0]               fault_all_stage0_bypass_o,
    output logic      [ NumPorts-1:0][GenWidth-1:0] fault_all_gen_o,
    output logic      [   LogPorts:0][NumPorts-1:0] fault_fabric_dead_o,
    output logic      [ NumBoxes-1:0]               fault_fabric_stagem_fault_o,

    // STATUS
    output logic [NumPairs-1:0] fault_csr_criterion_fail_o,
    output logic                fault_csr_cube0_lost_o,
    output logic                fault_csr_overflow_o,
    output logic                fault_csr_label_event_o
);

  localparam logic [AddrWidth-1:0] PortBits = AddrWidth'((1 << LogPorts) - 1);
  localparam logic [AddrWidth-1:0] AllFree = '1;

  typedef enum logic [1:0] {
    UPDATE_IDLE,
    UPDATE_CALC,
    UPDATE_PUBLISH
  } uk_update_state_e;

  // LABEL TABLE
  uk_label_t [NumLabels-1:0] table_labels_q;
  logic      [ NumBoxes-1:0] table_stagem_fault_q;
  logic      [ NumBoxes-1:0] table_stage0_fault_q;
  logic                      table_force_q;
  logic                      commit_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_labels_q       <= '0;
      table_stagem_fault_q <= '0;
      table_stage0_fault_q <= '0;
      table_force_q        <= 1'b0;
    end else if (csr_fault_commit_i) begin
      for (int unsigned label = 0; label < NumLabels; label++) begin
        table_labels_q[label] <= normalize_label(csr_fault_labels_i[label]);
      end
      table_stagem_fault_q <= csr_fault_stagem_box_fault_i;
      table_stage0_fault_q <= csr_fault_stage0_box_fault_i;
      table_force_q        <= csr_fault_stagem_force_i;
    end
  end

  // UPDATE SEQUENCE
  // A commit or a change of the active partition map starts an update. Both are taken
  // into a snapshot first, so a change that arrives during an update runs another one.
  uk_update_state_e                                update_state_q;
  logic                                            update_start;
  logic                                            masks_moved;

  uk_label_t        [NumLabels-1:0]                snap_labels_q;
  logic             [ NumBoxes-1:0]                snap_stagem_fault_q;
  logic             [ NumBoxes-1:0]                snap_stage0_fault_q;
  logic                                            snap_force_q;
  logic             [ NumPorts-1:0][AddrWidth-1:0] snap_masks_q;

  assign masks_moved  = (part_fault_free_mask_i != snap_masks_q);
  assign update_start = (update_state_q == UPDATE_IDLE) && (commit_pending_q || masks_moved);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_state_q <= UPDATE_IDLE;
    end else begin
      case (update_state_q)
        UPDATE_IDLE:    if (update_start) update_state_q <= UPDATE_CALC;
        UPDATE_CALC:    update_state_q <= UPDATE_PUBLISH;
        UPDATE_PUBLISH: update_state_q <= UPDATE_IDLE;
        default:        update_state_q <= UPDATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
    end else if (csr_fault_commit_i || update_start) begin
      commit_pending_q <= csr_fault_commit_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_labels_q       <= '0;
      snap_stagem_fault_q <= '0;
      snap_stage0_fault_q <= '0;
      snap_force_q        <= 1'b0;
      snap_masks_q        <= '{default: AllFree};
    end else if (update_start) begin
      snap_labels_q       <= table_labels_q;
      snap_stagem_fault_q <= table_stagem_fault_q;
      snap_stage0_fault_q <= table_stage0_fault_q;
      snap_force_q        <= table_force_q;
      snap_masks_q        <= part_fault_free_mask_i;
    end
  end

  // STAGE-M ENABLES
  // Stage-m box b follows the partition of port 2b, which also holds port 2b+1.
  logic [NumPorts-1:0] port_label_here;
  logic [NumPorts-1:0] port_stage0_fault;
  logic [NumPorts-1:0] part_stage0_fault;
  logic [NumPorts-1:0] port_stagem_fault;
  logic [NumBoxes-1:0] calc_enable_d;
  logic                calc_cube0_lost_d;
  logic [NumBoxes-1:0] calc_enable_q;
  logic                calc_cube0_lost_q;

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
    end
  end

  assign part_stage0_fault = subcube_or(port_stage0_fault, snap_masks_q);

  always_comb begin
    for (int unsigned box = 0; box < NumBoxes; box++) begin
      calc_enable_d[box] = !snap_stagem_fault_q[box] &&
          (snap_force_q || port_label_here[2*box] || part_stage0_fault[2*box]);
    end
    calc_cube0_lost_d = |(port_stagem_fault & part_stage0_fault);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_enable_q     <= '0;
      calc_cube0_lost_q <= 1'b0;
    end else if (update_state_q == UPDATE_CALC) begin
      calc_enable_q     <= calc_enable_d;
      calc_cube0_lost_q <= calc_cube0_lost_d;
    end
  end

  // GENERATIONS
  // A port whose free-bit mask moved restarts at generation 0, so every port of a new
  // partition agrees. A region is quiet when its masks change, so no old packet is left.
  logic [NumLabels-1:0]                label_changed;
  logic [ NumPorts-1:0]                port_label_touched;
  logic [ NumPorts-1:0]                port_enable_changed;
  logic [ NumPorts-1:0]                port_bypass_changed;
  logic [ NumPorts-1:0]                part_box_changed;
  logic [ NumPorts-1:0][AddrWidth-1:0] publish_masks_q;
  logic [ NumPorts-1:0][ GenWidth-1:0] gen_d;

  always_comb begin
    for (int unsigned label = 0; label < NumLabels; label++) begin
      label_changed[label] = (snap_labels_q[label] != fault_all_labels_o[label]);
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_label_touched[port] = 1'b0;
      for (int unsigned label = 0; label < NumLabels; label++) begin
        logic new_here;
        logic old_here;
        new_here = label_in_partition(snap_labels_q[label], AddrWidth'(port), snap_masks_q[port]);
        old_here =
            label_in_partition(fault_all_labels_o[label], AddrWidth'(port), snap_masks_q[port]);
        if (label_changed[label] && (new_here || old_here)) begin
          port_label_touched[port] = 1'b1;
        end
      end
      port_enable_changed[port] = calc_enable_q[port/2] != fault_all_stagem_enable_o[port/2];
      port_bypass_changed[port] = snap_stage0_fault_q[port/2] != fault_all_stage0_bypass_o[port/2];
    end
  end

  assign part_box_changed = subcube_or(port_enable_changed | port_bypass_changed, snap_masks_q);

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (snap_masks_q[port] != publish_masks_q[port]) begin
        gen_d[port] = '0;
      end else if (port_label_touched[port] || part_box_changed[port]) begin
        gen_d[port] = fault_all_gen_o[port] + 1'b1;
      end else begin
        gen_d[port] = fault_all_gen_o[port];
      end
    end
  end

  // DEAD LINKS
  logic [LogPorts:0][NumPorts-1:0] dead_d;

  always_comb begin
    dead_d = '0;
    for (int unsigned level = 1; level <= LogPorts; level++) begin
      for (int unsigned link = 0; link < NumPorts; link++) begin
        for (int unsigned label = 0; label < NumLabels; label++) begin
          if (label_covers_link(snap_labels_q[label], level, AddrWidth'(link))) begin
            dead_d[level][link] = 1'b1;
          end
        end
      end
    end
  end

  // PUBLICATION
  // Labels, enables, bypasses, dead links and generations all change in one cycle.
  logic publish;

  assign publish = (update_state_q == UPDATE_PUBLISH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_all_labels_o        <= '0;
      fault_all_stagem_enable_o <= '0;
      fault_all_stage0_bypass_o <= '0;
      fault_all_gen_o           <= '0;
      fault_fabric_dead_o       <= '0;
      fault_csr_cube0_lost_o    <= 1'b0;
      publish_masks_q           <= '{default: AllFree};
    end else if (publish) begin
      fault_all_labels_o        <= snap_labels_q;
      fault_all_stagem_enable_o <= calc_enable_q;
      fault_all_stage0_bypass_o <= snap_stage0_fault_q;
      fault_all_gen_o           <= gen_d;
      fault_fabric_dead_o       <= dead_d;
      fault_csr_cube0_lost_o    <= calc_cube0_lost_q;
      publish_masks_q           <= snap_masks_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_csr_label_event_o <= 1'b0;
    end else begin
      fault_csr_label_event_o <= publish && (|label_changed);
    end
  end

  // CRITERION
  uk_fault_mgr_criterion #(
      .NumPorts(NumPorts)
  ) u_criterion (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .labels_i   (fault_all_labels_o),
      .pair_fail_o(fault_csr_criterion_fail_o)
  );

  // AUTOMATIC LABELS
  // Abort and overflow come with labels made by hardware and the ninth label.
  assign fault_part_abort_o   = 1'b0;
  assign fault_csr_overflow_o = 1'b0;

  // FUNCTIONS
  // A label outside stages 1 to m is held as invalid.
  function automatic uk_label_t normalize_label(input uk_label_t label);
    if (label.valid && (label.stage != '0) && (32'(label.stage) <= LogPorts)) begin
      return label;
    end
    return '0;
  endfunction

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

  assign fault_fabric_stagem_fault_o = '0;

endmodule
