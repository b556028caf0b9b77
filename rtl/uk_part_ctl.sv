// Partition control: active free-bit masks, forced-straight boxes and multicast tokens.
module uk_part_ctl
  import uk_pkg::*;
#(
    parameter  int unsigned NumPorts = 64,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // COMMAND
    input  logic [  NumPorts-1:0][AddrWidth-1:0] csr_part_free_mask_i,
    input  logic                                 csr_part_command_valid_i,
    input  logic [ AddrWidth-1:0]                csr_part_region_base_i,
    input  logic [ AddrWidth-1:0]                csr_part_region_mask_i,
    // The hold, drain and timeout sequence for commands under traffic uses these later.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [TimerWidth-1:0]                csr_part_timeout_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 part_csr_busy_o,
    output logic                                 part_csr_done_o,
    output logic                                 part_csr_error_o,
    output logic [           1:0]                part_csr_error_code_o,

    // ACTIVE CONFIGURATION
    output logic [NumPorts-1:0][AddrWidth-1:0] part_all_free_mask_o,
    output logic [  LogPorts:0][ NumBoxes-1:0] part_fabric_forced_o,

    // QUIESCE AND DRAIN
    output logic [ NumPorts-1:0] part_tx_hold_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ NumPorts-1:0] tx_part_idle_i,
    input  logic [ NumPorts-1:0] rx_part_idle_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [AddrWidth-1:0] part_fabric_region_base_o,
    output logic [AddrWidth-1:0] part_fabric_region_mask_o,
    output logic                 part_fault_region_valid_o,
    output logic                 part_fault_switch_o,  // region masks switched this cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 fabric_part_drained_i,
    input  logic                 fault_part_abort_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // MULTICAST TOKEN
    input  logic [NumPorts-1:0] tx_part_token_request_i,
    input  logic [NumPorts-1:0] tx_part_token_release_i,
    output logic [NumPorts-1:0] part_tx_token_grant_o,
    input  logic [NumPorts-1:0] fabric_part_mcast_present_i,
    input  logic [NumPorts-1:0] rx_part_mcast_present_i
);

  localparam logic [AddrWidth-1:0] AllFree = '1;
  localparam logic [1:0] ErrorInvalid = 2'd1;

  typedef enum logic [1:0] {
    COMMAND_IDLE,
    COMMAND_CHECK,
    COMMAND_APPLY
  } uk_command_state_e;

  // COMMAND SEQUENCE
  // Commands switch at once. The hold, drain and timeout steps come with switching under
  // traffic, so for now no region is held or announced to the fault manager.
  uk_command_state_e command_state_q;
  logic [AddrWidth-1:0] region_base_q;
  logic [AddrWidth-1:0] region_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_state_q <= COMMAND_IDLE;
    end else begin
      case (command_state_q)
        COMMAND_IDLE:  if (csr_part_command_valid_i) command_state_q <= COMMAND_CHECK;
        COMMAND_CHECK: command_state_q <= COMMAND_APPLY;
        COMMAND_APPLY: command_state_q <= COMMAND_IDLE;
        default:       command_state_q <= COMMAND_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_base_q <= '0;
      region_mask_q <= '0;
    end else if ((command_state_q == COMMAND_IDLE) && csr_part_command_valid_i) begin
      region_base_q <= csr_part_region_base_i;
      region_mask_q <= csr_part_region_mask_i;
    end
  end

  assign part_csr_busy_o           = (command_state_q != COMMAND_IDLE);
  assign part_fabric_region_base_o = region_base_q;
  assign part_fabric_region_mask_o = region_mask_q;
  assign part_tx_hold_o            = '0;
  assign part_fault_region_valid_o = 1'b0;
  assign part_fault_switch_o       = 1'b0;

  // REGION CHECK
  // A port of the region passes when its current and its new partition lie inside the
  // region, its new mask leaves bit 0 free, and every neighbour across a new free bit
  // carries the same new mask (so the new masks form whole partitions).
  logic [NumPorts-1:0] in_region;
  logic [NumPorts-1:0] port_ok_d;
  logic [NumPorts-1:0] port_ok_q;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic [AddrWidth-1:0] new_mask;
      logic neighbours_agree;
      int unsigned neighbour;
      new_mask = csr_part_free_mask_i[port];
      in_region[port] = (((AddrWidth'(port) ^ region_base_q) & ~region_mask_q) == '0);
      neighbours_agree = 1'b1;
      for (int unsigned bit_index = 0; bit_index < LogPorts; bit_index++) begin
        neighbour = port ^ (32'd1 << bit_index);
        if (new_mask[bit_index] && (csr_part_free_mask_i[neighbour] != new_mask)) begin
          neighbours_agree = 1'b0;
        end
      end
      port_ok_d[port] = !in_region[port] ||
          (((part_all_free_mask_o[port] & ~region_mask_q) == '0) &&
           ((new_mask & ~region_mask_q) == '0) && new_mask[0] && neighbours_agree);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ok_q <= '0;
    end else if (command_state_q == COMMAND_CHECK) begin
      port_ok_q <= port_ok_d;
    end
  end

  // ACTIVE MASKS AND FORCED BOXES
  // The shadow masks cannot change while the command is busy, because the register
  // block refuses those writes.
  logic apply;
  logic [NumPorts-1:0][AddrWidth-1:0] free_mask_d;
  logic [LogPorts:0][NumBoxes-1:0] forced_d;

  assign apply = (command_state_q == COMMAND_APPLY) && (&port_ok_q);

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      free_mask_d[port] = in_region[port] ? csr_part_free_mask_i[port] : part_all_free_mask_o[port];
    end
    forced_d = '0;
    for (int unsigned stage = 1; stage < LogPorts; stage++) begin
      for (int unsigned box = 0; box < NumBoxes; box++) begin
        forced_d[stage][box] = !free_mask_d[upper_label(stage, box)][stage];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_all_free_mask_o <= '{default: AllFree};
      part_fabric_forced_o <= '0;
    end else if (apply) begin
      part_all_free_mask_o <= free_mask_d;
      part_fabric_forced_o <= forced_d;
    end
  end

  // COMMAND RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_csr_done_o       <= 1'b0;
      part_csr_error_o      <= 1'b0;
      part_csr_error_code_o <= '0;
    end else begin
      part_csr_done_o  <= apply;
      part_csr_error_o <= (command_state_q == COMMAND_APPLY) && !(&port_ok_q);
      if (command_state_q == COMMAND_APPLY) begin
        part_csr_error_code_o <= (&port_ok_q) ? 2'd0 : ErrorInvalid;
      end
    end
  end

  // MULTICAST TOKEN
  uk_part_ctl_token #(
      .NumPorts(NumPorts)
  ) u_token (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .free_mask_i(part_all_free_mask_o),
      .request_i  (tx_part_token_request_i),
      .release_i  (tx_part_token_release_i),
      .present_i  (fabric_part_mcast_present_i | rx_part_mcast_present_i),
      .grant_o    (part_tx_token_grant_o)
  );

  // FUNCTIONS
  // Upper link of stage-i box b: bit value 0 inserted at bit position i of b.
  function automatic int unsigned upper_label(input int unsigned stage, input int unsigned box);
    return ((box >> stage) << (stage + 1)) | (box & ((32'd1 << stage) - 1));
  endfunction

endmodule
