// APB address decode, registered for the access phase.
module uk_csr_decode
  import uk_pkg::*;
  import uk_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 SETUP
    input logic                    apb_psel_i,
    input logic                    apb_pwrite_i,
    input logic [ApbAddrWidth-1:0] apb_paddr_i,
    input logic                    apb_privileged_i, // PPROT[0]

    // ACCESS PHASE
    output uk_csr_reg_e                  access_reg_o,
    output logic        [IndexWidth-1:0] access_index_o,
    output logic                         access_write_o,
    output logic                         access_privileged_o
);

  // The address is decoded into flops in every selected cycle. APB holds PADDR over the
  // setup and access phases, so the access phase reads a decode of its own address.
  uk_csr_reg_e                 decode_reg;
  logic        [AddrWidth-1:0] decode_index;

  always_comb begin
    logic [ApbAddrWidth-1:0] word_addr;
    word_addr    = {apb_paddr_i[ApbAddrWidth-1:2], 2'b00};
    decode_index = AddrWidth'(apb_paddr_i[7:2]);
    decode_reg   = REG_NONE;
    case (word_addr)
      AddrId:                   decode_reg = REG_ID;
      AddrParam:                decode_reg = REG_PARAM;
      AddrVersion:              decode_reg = REG_VERSION;
      AddrWatchdogLimit:        decode_reg = REG_WATCHDOG_LIMIT;
      AddrRetransTimeout:       decode_reg = REG_RETRANS_TIMEOUT;
      AddrRetryLimit:           decode_reg = REG_RETRY_LIMIT;
      AddrFaultThreshold:       decode_reg = REG_FAULT_THRESHOLD;
      AddrLeakPeriod:           decode_reg = REG_LEAK_PERIOD;
      AddrCfgCommit:            decode_reg = REG_CFG_COMMIT;
      AddrPartCmd:              decode_reg = REG_PART_CMD;
      AddrPartStatus:           decode_reg = REG_PART_STATUS;
      AddrPartTimeout:          decode_reg = REG_PART_TIMEOUT;
      AddrFaultCommit:          decode_reg = REG_FAULT_COMMIT;
      AddrStagemForce:          decode_reg = REG_STAGEM_FORCE;
      AddrStagemBoxFault:       decode_reg = REG_STAGEM_BOX_FAULT;
      AddrStage0BoxFault:       decode_reg = REG_STAGE0_BOX_FAULT;
      AddrStagemEnable:         decode_reg = REG_STAGEM_ENABLE;
      AddrStage0Bypass:         decode_reg = REG_STAGE0_BYPASS;
      AddrStagemActive:         decode_reg = REG_STAGEM_ACTIVE;
      AddrStage0Active:         decode_reg = REG_STAGE0_ACTIVE;
      AddrCriterionFail:        decode_reg = REG_CRITERION_FAIL;
      AddrFaultStatus:          decode_reg = REG_FAULT_STATUS;
      AddrOverflowEvent:        decode_reg = REG_OVERFLOW_EVENT;
      AddrIrqStatus:            decode_reg = REG_IRQ_STATUS;
      AddrIrqEnable:            decode_reg = REG_IRQ_ENABLE;
      AddrFirewallEvent:        decode_reg = REG_FIREWALL_EVENT;
      AddrLinkEventPortsLow:    decode_reg = REG_LINK_EVENT_PORTS_LOW;
      AddrLinkEventPortsHigh:   decode_reg = REG_LINK_EVENT_PORTS_HIGH;
      AddrPortFaultLow:         decode_reg = REG_PORT_FAULT_LOW;
      AddrPortFaultHigh:        decode_reg = REG_PORT_FAULT_HIGH;
      AddrWatchdogLimitActive:  decode_reg = REG_WATCHDOG_LIMIT_ACTIVE;
      AddrRetransTimeoutActive: decode_reg = REG_RETRANS_TIMEOUT_ACTIVE;
      AddrRetryLimitActive:     decode_reg = REG_RETRY_LIMIT_ACTIVE;
      AddrFaultThresholdActive: decode_reg = REG_FAULT_THRESHOLD_ACTIVE;
      AddrLeakPeriodActive:     decode_reg = REG_LEAK_PERIOD_ACTIVE;
      default: begin
        if ((word_addr & 12'hFE0) == AddrSwLabel) begin
          decode_reg = REG_SW_LABEL;
        end else if ((word_addr & 12'hFE0) == AddrLabel) begin
          decode_reg = REG_LABEL;
        end else if (32'(decode_index) < NumPorts) begin
          case (word_addr & 12'hF00)
            AddrPartMask:       decode_reg = REG_PART_MASK;
            AddrPartMaskActive: decode_reg = REG_PART_MASK_ACTIVE;
            AddrStatusCount:    decode_reg = REG_STATUS_COUNT;
            AddrLinkEvent:      decode_reg = REG_LINK_EVENT;
            default:            decode_reg = REG_NONE;
          endcase
        end
      end
    endcase
    // Byte addresses that are not word aligned are unmapped.
    if (apb_paddr_i[1:0] != 2'b00) begin
      decode_reg = REG_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_reg_o        <= REG_NONE;
      access_index_o      <= '0;
      access_write_o      <= 1'b0;
      access_privileged_o <= 1'b0;
    end else if (apb_psel_i) begin
      access_reg_o        <= decode_reg;
      access_index_o      <= decode_index[IndexWidth-1:0];
      access_write_o      <= apb_pwrite_i;
      access_privileged_o <= apb_privileged_i;
    end
  end

endmodule
