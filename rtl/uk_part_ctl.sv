// Partition control: active free-bit masks, forced-straight boxes, reconfiguration and tokens.
module uk_part_ctl
  import uk_pkg::*;
#(
    // Consecutive quiet cycles of the held region before the switch. The fabric's drain bit
    // describes the region four and three cycles ago, so the ports must have been idle
    // since then as well.
    parameter int unsigned QuietCycles = 5,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned QuietWidth = $clog2(QuietCycles)
) (
    input logic clk_i,
    input logic rst_ni,

    // COMMAND
    input  logic [  NumPorts-1:0][AddrWidth-1:0] csr_part_free_mask_i,
    input  logic                                 csr_part_command_valid_i,
    input  logic [ AddrWidth-1:0]                csr_part_region_base_i,
    input  logic [ AddrWidth-1:0]                csr_part_region_mask_i,
    input  logic [TimerWidth-1:0]                csr_part_timeout_i,
    input  logic                                 csr_part_abort_i,
    output logic                                 part_csr_busy_o,
    output logic                                 part_csr_done_o,
    output logic                                 part_csr_error_o,
    output logic [           1:0]                part_csr_error_code_o,

    // ACTIVE CONFIGURATION
    output logic [NumPorts-1:0][AddrWidth-1:0] part_all_free_mask_o,
    output logic [  LogPorts:0][ NumBoxes-1:0] part_fabric_forced_o,

    // QUIESCE AND DRAIN
    output logic [ NumPorts-1:0] part_tx_hold_o,
    input  logic [ NumPorts-1:0] tx_part_idle_i,
    input  logic [ NumPorts-1:0] rx_part_idle_i,
    output logic [AddrWidth-1:0] part_fabric_region_base_o,
    output logic [AddrWidth-1:0] part_fabric_region_mask_o,
    output logic                 part_fault_region_valid_o,
    output logic                 part_fault_switch_o,        // region masks switched this cycle
    input  logic                 fabric_part_drained_i,
    input  logic                 fault_part_abort_i,
    input  logic                 fault_part_abort_next_i,
    input  logic                 fault_part_published_i,     // update after the switch out

    // MULTICAST TOKEN
    input  logic [NumPorts-1:0] tx_part_token_request_i,
    input  logic [NumPorts-1:0] tx_part_token_release_i,
    output logic [NumPorts-1:0] part_tx_token_grant_o,
    input  logic [NumPorts-1:0] fabric_part_mcast_present_i,
    input  logic [NumPorts-1:0] rx_part_mcast_present_i
);

  localparam logic [AddrWidth-1:0] AllFree = '1;
  localparam logic [AddrWidth-1:0] PortBits = AddrWidth'((1 << LogPorts) - 1);

  typedef enum logic [1:0] {
    ERROR_NONE    = 2'd0,
    ERROR_REGION  = 2'd1,
    ERROR_TIMEOUT = 2'd2,
    ERROR_ABORT   = 2'd3
  } uk_part_error_e;

  typedef enum logic [1:0] {
    PART_IDLE,
    PART_CHECK,
    PART_DRAIN,
    PART_PUBLISH
  } uk_part_state_e;

  // REGION
  uk_part_state_e                 state_q;
  logic           [AddrWidth-1:0] region_base_q;
  logic           [AddrWidth-1:0] region_mask_q;
  logic                           command_accept;

  assign command_accept = (state_q == PART_IDLE) && csr_part_command_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_base_q <= '0;
      region_mask_q <= '0;
    end else if (command_accept) begin
      region_base_q <= csr_part_region_base_i;
      region_mask_q <= csr_part_region_mask_i;
    end
  end

  logic [NumPorts-1:0] in_region;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      in_region[port] = (((AddrWidth'(port) ^ region_base_q) & ~region_mask_q & PortBits) == '0);
    end
  end

  // REGION CHECK
  // A port of the region passes when its current and its new partition lie inside the
  // region, its new mask leaves bit 0 free, and every neighbour across a new free bit
  // carries the same new mask, so the new masks form whole partitions. The shadow masks
  // are stable from the go to the end of the command, because the register block
  // refuses writes to them while the command is busy.
  logic [NumPorts-1:0] port_ok;
  logic                region_ok;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic [AddrWidth-1:0] new_mask;
      logic neighbours_agree;
      int unsigned neighbour;
      new_mask = csr_part_free_mask_i[port];
      neighbours_agree = 1'b1;
      for (int unsigned bit_index = 0; bit_index < LogPorts; bit_index++) begin
        neighbour = port ^ (32'd1 << bit_index);
        if (new_mask[bit_index] && (csr_part_free_mask_i[neighbour] != new_mask)) begin
          neighbours_agree = 1'b0;
        end
      end
      port_ok[port] = !in_region[port] ||
          (((part_all_free_mask_o[port] & ~region_mask_q & PortBits) == '0) &&
           ((new_mask & ~region_mask_q & PortBits) == '0) && new_mask[0] && neighbours_agree);
    end
  end

  assign region_ok = &port_ok;

  // DRAIN WAIT
  logic [  NumPorts-1:0] hold_q;
  logic [  NumPorts-1:0] token_busy;
  logic                  region_quiet;
  logic                  quiet_ready;
  logic [QuietWidth-1:0] quiet_count_q;
  logic [TimerWidth-1:0] wait_count_q;
  logic                  label_abort;
  logic                  user_abort;
  logic                  abort;
  logic                  timeout;
  logic                  switch_go;

  assign region_quiet = &(~hold_q | (tx_part_idle_i & rx_part_idle_i & ~token_busy));
  assign quiet_ready = region_quiet && (quiet_count_q == QuietWidth'(QuietCycles - 1));

  // Software may abort any command that has not switched. After the switch the old masks
  // are gone, so a late abort is ignored and the command ends with done.
  assign label_abort = (state_q == PART_DRAIN) && fault_part_abort_i;
  assign user_abort = ((state_q == PART_CHECK) || (state_q == PART_DRAIN)) && csr_part_abort_i;
  assign abort = label_abort || user_abort;
  assign timeout = (state_q == PART_DRAIN) && (csr_part_timeout_i != '0) &&
      (wait_count_q >= csr_part_timeout_i);
  assign switch_go = (state_q == PART_DRAIN) && quiet_ready && fabric_part_drained_i &&
      !abort && !timeout && !fault_part_abort_next_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
    end else if ((state_q != PART_DRAIN) || !region_quiet) begin
      quiet_count_q <= '0;
    end else if (!quiet_ready) begin
      quiet_count_q <= quiet_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
    end else if (state_q != PART_DRAIN) begin
      wait_count_q <= '0;
    end else if (wait_count_q != '1) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  // SEQUENCE
  // The region stays held from the switch until the fault manager has published the
  // update that follows it. A publication pulse in the switch cycle itself belongs to an
  // earlier update and is ignored.
  logic switch_q;
  logic publish_end;
  logic drain_start;

  assign publish_end = (state_q == PART_PUBLISH) && !switch_q && fault_part_published_i;
  assign drain_start = (state_q == PART_CHECK) && region_ok && !user_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PART_IDLE;
    end else begin
      unique case (state_q)
        PART_IDLE:    if (command_accept) state_q <= PART_CHECK;
        PART_CHECK:   state_q <= drain_start ? PART_DRAIN : PART_IDLE;
        PART_DRAIN: begin
          if (abort || timeout) begin
            state_q <= PART_IDLE;
          end else if (switch_go) begin
            state_q <= PART_PUBLISH;
          end
        end
        PART_PUBLISH: if (publish_end) state_q <= PART_IDLE;
        default:      state_q <= PART_IDLE;
      endcase
    end
  end

  // INGRESS HOLD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (drain_start) begin
      hold_q <= in_region;
    end else if (abort || timeout || publish_end) begin
      hold_q <= '0;
    end
  end

  assign part_tx_hold_o            = hold_q;
  assign part_csr_busy_o           = (state_q != PART_IDLE);
  assign part_fabric_region_base_o = region_base_q;
  assign part_fabric_region_mask_o = region_mask_q;
  assign part_fault_region_valid_o = (state_q == PART_DRAIN);

  // ACTIVE MASKS AND FORCED BOXES
  // Forced bits are recomputed for every box. A box with one link outside the region keeps
  // its value, because a valid region fixes that box's stage bit in the current and the
  // new masks of every port inside it.
  logic [NumPorts-1:0][AddrWidth-1:0] free_mask_d;
  logic [  LogPorts:0][ NumBoxes-1:0] forced_d;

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
    end else if (switch_go) begin
      part_all_free_mask_o <= free_mask_d;
      part_fabric_forced_o <= forced_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_q <= 1'b0;
    end else begin
      switch_q <= switch_go;
    end
  end

  assign part_fault_switch_o = switch_q;

  // COMMAND RESULT
  logic           reject;
  uk_part_error_e error_code_d;

  assign reject = (state_q == PART_CHECK) && !region_ok && !user_abort;

  always_comb begin
    if (reject) begin
      error_code_d = ERROR_REGION;
    end else if (abort) begin
      error_code_d = ERROR_ABORT;
    end else if (timeout) begin
      error_code_d = ERROR_TIMEOUT;
    end else begin
      error_code_d = ERROR_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_csr_done_o       <= 1'b0;
      part_csr_error_o      <= 1'b0;
      part_csr_error_code_o <= ERROR_NONE;
    end else begin
      part_csr_done_o  <= publish_end;
      part_csr_error_o <= reject || abort || timeout;
      if (publish_end || reject || abort || timeout) begin
        part_csr_error_code_o <= error_code_d;
      end
    end
  end

  // MULTICAST TOKEN
  // A held port that is idle has no multicast to send, so it takes no grant. The region
  // therefore holds no token at the switch, and no stale grant can meet a new partition.
  uk_part_ctl_token u_token (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .free_mask_i(part_all_free_mask_o),
      .request_i  (tx_part_token_request_i),
      .release_i  (tx_part_token_release_i),
      .present_i  (fabric_part_mcast_present_i | rx_part_mcast_present_i),
      .block_i    (hold_q & tx_part_idle_i),
      .grant_o    (part_tx_token_grant_o),
      .busy_o     (token_busy)
  );

  // FUNCTIONS
  // Upper link of stage-i box b: bit value 0 inserted at bit position i of b.
  function automatic int unsigned upper_label(input int unsigned stage, input int unsigned box);
    return ((box >> stage) << (stage + 1)) | (box & ((32'd1 << stage) - 1));
  endfunction

endmodule
